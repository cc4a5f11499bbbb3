// tb_sched5: unit testbench of the scheduler with its queues at server-ddr5, one subchannel
// (CFG_SERVER_DDR5_CTRL: two ranks of 32 banks in 8 bank groups, 32-entry queues, BL16 over
// two controller cycles), with the bench of tb_sched (sched_env): random line requests, read
// returns, REF requests, halts, and the DDR5 reference sched5_tim_ref, which gives the timing
// answers and the DFI command stage's phase-0 flag and checks every command against the DDR5
// rules, the 64-bank indexing, the rank commands and the two-cycle command placement.
// Plusarg +SEED=<n>. Prints two verdicts, as tb_sched: "CHECK starve PASSED" or "CHECK starve
// FAILED: ..." for the starvation bound, then "TEST PASSED" or "TEST FAILED: ..." for every
// other check (unit.sched5.s<n>.starve and unit.sched5.s<n>). A run that does not end fails both.
`timescale 1ns / 1ps
module tb_sched5;

  logic clk;
  logic rst_n;
  logic start;
  logic done;
  int   errors;
  int   starve_errors;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  sched_env #(
    .CFG  (ard_ddr5_pkg::CFG_SERVER_DDR5_CTRL),
    .NAME ("server-ddr5"),
    .N_REQ(4000)
  ) u_env (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_start (start),
    .o_done         (done),
    .o_errors       (errors),
    .o_starve_errors(starve_errors)
  );

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb_sched5: seed %0d", seed);
    process::self().srandom(seed);
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    start = 1'b1;
    fork
      wait (done);
      begin
        repeat (400000) @(posedge clk);
        $display("tb_sched5: time-out");
      end
    join_any
    if (done && (starve_errors == 0)) begin
      $display("CHECK starve PASSED");
    end else begin
      if (done)
        $display("CHECK starve FAILED: %0d waits over the bound (server-ddr5)", starve_errors);
      else
        $display(
            "CHECK starve FAILED: the run did not end (%0d waits over the bound)", starve_errors
        );
    end
    if (done && (errors == 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors (server-ddr5)", errors);
    end
    $finish;
  end

endmodule
