// tb_sched: unit testbench of the scheduler with its queues, both shipped configurations side
// by side (sched_env): random line requests, read returns, REF requests, halts and timing
// answers from the reference timing engine sched_tim_ref, which checks every command against
// the DDR4 rules and the bank state; sched_env checks entries, age order, halt, work
// conservation, the drain and, apart, the starvation bound. Plusarg +SEED=<n>. Prints two
// verdicts: "CHECK starve PASSED" or "CHECK starve FAILED: ..." for the starvation bound, then
// "TEST PASSED" or "TEST FAILED: ..." for every other check (dv/run_tests.py reports them as
// unit.sched.s<n>.starve and unit.sched.s<n>). A run that does not end fails both.
`timescale 1ns / 1ps
module tb_sched;

  logic clk;
  logic rst_n;
  logic start;
  logic done_srv;
  logic done_auto;
  int   err_srv;
  int   err_auto;
  int   starve_srv;
  int   starve_auto;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  sched_env #(
    .CFG (ard_pkg::CFG_SERVER_RDIMM),
    .NAME("server-rdimm")
  ) u_env_srv (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_start (start),
    .o_done         (done_srv),
    .o_errors       (err_srv),
    .o_starve_errors(starve_srv)
  );

  sched_env #(
    .CFG  (ard_pkg::CFG_AUTOMOTIVE_X8),
    .NAME ("automotive-x8"),
    .N_REQ(3000)
  ) u_env_auto (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_start (start),
    .o_done         (done_auto),
    .o_errors       (err_auto),
    .o_starve_errors(starve_auto)
  );

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb_sched: seed %0d", seed);
    process::self().srandom(seed);
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    start = 1'b1;
    fork
      wait (done_srv && done_auto);
      begin
        repeat (400000) @(posedge clk);
        $display("tb_sched: time-out");
      end
    join_any
    if (done_srv && done_auto && (starve_srv == 0) && (starve_auto == 0)) begin
      $display("CHECK starve PASSED");
    end else begin
      if (done_srv && done_auto) begin
        $display("CHECK starve FAILED: %0d waits over the bound (server-rdimm), %0d %s",
                 starve_srv, starve_auto, "(automotive-x8)");
      end else begin
        $display("CHECK starve FAILED: the run did not end (%0d and %0d waits over the bound)",
                 starve_srv, starve_auto);
      end
    end
    if (done_srv && done_auto && (err_srv == 0) && (err_auto == 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors (server-rdimm), %0d (automotive-x8)", err_srv, err_auto);
    end
    $finish;
  end

endmodule
