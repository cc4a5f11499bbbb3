// tb_xcheck_loop: the reset sequence, check loop and verdict shared by the start-from-X benches
// (tb_xcheck and tb_xcheck_<unit>), included in the bench module after its localparams.
// The bench defines before the include: NUM_CTRL (control outputs checked), NUM_DATA (data
// entries counted, at least 1), XBITS_W (the widest vector given to xbits), CLK_HALF_PS (half
// period of clk), RESET_CYCLES (clk cycles with the resets low), SETTLE_CYCLES (clk cycles
// between the release and the first sample); and after it the tasks set_resets(level) (drive
// every reset of the bench), bench_setup (names of the entries, initial values of the driven
// inputs), bench_sample (note_ctrl and note_data for each entry), bench_cycle(n) (after the
// n-th sample) and bench_report (lines before the verdict).
// Sequence: clk runs from time 0; the resets are low for RESET_CYCLES cycles (+XCHECK_NO_RESET:
// high from time 0, never applied) and rise at a falling edge of clk, away from the capturing
// edge; after SETTLE_CYCLES more cycles every falling edge of clk samples the outputs for
// +CYCLES=<n> cycles (default 2000). A control entry with an unknown (X or Z) bit in any sample
// fails; data entries are counted and printed, not checked.
// Result: one line 'TEST PASSED' or 'TEST FAILED' (first X time and bit count per entry).

localparam integer NAME_CHARS = 32;

reg clk;
reg no_reset;

initial clk = 1'b0;
always #(CLK_HALF_PS) clk = ~clk;

// Unknown (X or Z) bits among the low `width` bits of value.
function integer xbits(input [XBITS_W-1:0] value, input integer width);
  integer i;
  begin
    xbits = 0;
    for (i = 0; i < width; i = i + 1) begin
      if (value[i] === 1'bx || value[i] === 1'bz) xbits = xbits + 1;
    end
  end
endfunction

reg     [8*NAME_CHARS-1:0] ctrl_name    [0:NUM_CTRL-1];
integer                    ctrl_xbits   [0:NUM_CTRL-1];  // most unknown bits at one sample
integer                    ctrl_first_x [0:NUM_CTRL-1];  // -1: never unknown in the window
reg     [8*NAME_CHARS-1:0] data_name    [0:NUM_DATA-1];
integer                    data_xbits   [0:NUM_DATA-1];  // most unknown bits at one sample

// One sample of control entry idx with n unknown bits.
task automatic note_ctrl(input integer idx, input integer n);
  begin
    if (n > ctrl_xbits[idx]) ctrl_xbits[idx] = n;
    if (n != 0 && ctrl_first_x[idx] < 0) ctrl_first_x[idx] = $time;
  end
endtask

// One sample of data entry idx with n unknown bits.
task automatic note_data(input integer idx, input integer n);
  begin
    if (n > data_xbits[idx]) data_xbits[idx] = n;
  end
endtask

integer cycles;
integer checked;
integer failures;
integer xk;

initial begin
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 2000;
  no_reset = $test$plusargs("XCHECK_NO_RESET");
  for (xk = 0; xk < NUM_CTRL; xk = xk + 1) begin
    ctrl_name[xk]    = "";
    ctrl_xbits[xk]   = 0;
    ctrl_first_x[xk] = -1;
  end
  for (xk = 0; xk < NUM_DATA; xk = xk + 1) begin
    data_name[xk]  = "";
    data_xbits[xk] = 0;
  end
  checked = 0;
  bench_setup;
  set_resets(no_reset);
  if (no_reset) $display("XCHECK control run: no reset is applied");
  repeat (RESET_CYCLES) @(posedge clk);
  @(negedge clk);
  set_resets(1'b1);
  $display("XCHECK reset released at %0t ps", $time);
  repeat (SETTLE_CYCLES) @(negedge clk);
  @(negedge clk);
  $display("XCHECK checking %0d cycles of i_clk from %0t ps", cycles, $time);
  repeat (cycles) begin
    bench_sample;
    checked = checked + 1;
    bench_cycle(checked);
    @(negedge clk);
  end
  failures = 0;
  for (xk = 0; xk < NUM_CTRL; xk = xk + 1) begin
    if (ctrl_first_x[xk] >= 0) begin
      failures = failures + 1;
      $display("XCHECK %0s: X on %0d bit(s), first at %0t ps", ctrl_name[xk], ctrl_xbits[xk],
               ctrl_first_x[xk]);
    end else begin
      $display("XCHECK %0s: known", ctrl_name[xk]);
    end
  end
  for (xk = 0; xk < NUM_DATA; xk = xk + 1) begin
    $display("XCHECK %0s: at most %0d unknown bit(s) at one sample (not checked)", data_name[xk],
             data_xbits[xk]);
  end
  bench_report;
  if (checked != cycles) begin
    $display("TEST FAILED: %0d of %0d cycles checked", checked, cycles);
  end else if (failures != 0) begin
    $display("TEST FAILED: %0d of %0d control outputs unknown after reset", failures, NUM_CTRL);
  end else begin
    $display("TEST PASSED: %0d control outputs known for %0d cycles after reset", NUM_CTRL, cycles);
  end
  $finish;
end
