// tb_ecc_dec: unit test of the decoder ard_ecc_dec (errors-and-erasures slow path, erasure
// path, classification) in both shipped configurations, against the vectors that
// dv/model/gen_dec_vectors.py writes with the galois package. Checks every output of every
// line, in-order delivery, output hold under backpressure, the added latency per path and the
// acceptance rate, and counts miscorrections beyond the policy. Prints TEST PASSED only when
// every vector of both configurations was checked without error, else TEST FAILED.
// Plusargs: +SEED=<n> seeds the random gaps, marks and backpressure; +ECC_VEC_DIR=<dir>.
module tb_ecc_dec;
  import ard_pkg::*;

  localparam longint TIMEOUT_CYCLES = 2_000_000;

  logic        clk;
  logic        rst_n;
  logic        srv_done;
  logic        aut_done;
  int unsigned srv_errors;
  int unsigned aut_errors;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  tb_ecc_dec_cfg #(
    .CFG     (CFG_SERVER_RDIMM),
    .VEC_FILE("dec_server_rdimm.txt"),
    .NAME    ("server_rdimm")
  ) u_server (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .o_done  (srv_done),
    .o_errors(srv_errors)
  );

  tb_ecc_dec_cfg #(
    .CFG     (CFG_AUTOMOTIVE_X8),
    .VEC_FILE("dec_automotive_x8.txt"),
    .NAME    ("automotive_x8")
  ) u_automotive (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .o_done  (aut_done),
    .o_errors(aut_errors)
  );

  initial begin
    int unsigned seed;
    longint cycles;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ecc_dec: seed %0d", seed);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    while (!(srv_done && aut_done) && (cycles < TIMEOUT_CYCLES)) begin
      @(posedge clk);
      cycles++;
    end
    if (!(srv_done && aut_done)) begin
      $display("TEST FAILED: time-out after %0d cycles", cycles);
    end else if ((srv_errors != 0) || (aut_errors != 0)) begin
      $display("TEST FAILED: %0d errors (server-rdimm %0d, automotive-x8 %0d)",
               srv_errors + aut_errors, srv_errors, aut_errors);
    end else begin
      $display("TEST PASSED: every decoder vector of both configurations checked, 0 errors");
    end
    $finish;
  end

endmodule
