// ard_sched_adm: admission throttle of the read and write queues.
// Function: counts the pending (not yet issued) entries of both queues and holds the admission
// of new line requests while their sum has reached the admission limit, a quarter of the
// starvation cap (at least ADM_MIN, at most the two queues' depth), divided by COL_CYCLES, the
// data-bus cycles of one column command (1 at DDR4, 2 for the BL16 lines of DDR5, where a
// channel serves at most half as many lines per cycle). The queue wait of a line is
// then bounded by the entries ahead of it, served at the random-access rate, instead of by the
// queue depth: with the cap at 128, at most about 32 lines wait (about 90 cycles at 0.35
// column commands per cycle) instead of 128 (about 365 cycles).
// Latency: pending vectors of cycle c to o_hold in cycle c+2 (count register, hold register);
// the arbiter's grant pipeline adds its own cycles, so the waiting entries may exceed the
// limit by a few lines (the queues' depth still bounds them).
// Handshakes: none; o_hold gates the queues' allocate-ok towards the arbiter.
module ard_sched_adm #(
  parameter int unsigned RD      = 64,  // read-queue depth
  parameter int unsigned WD      = 64,  // write-queue depth
  parameter int unsigned CAP_W   = 12,  // starvation cap width
  parameter int unsigned ADM_MIN = 8,  // smallest admission limit
  parameter int unsigned COL_CYCLES = 1,  // data-bus cycles of one line (1 or 2)
  parameter int unsigned CNT_W   = $clog2(RD + WD + 1)  // count of both queues
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [CAP_W-1:0] i_starve_cap,  // quasi-static setting
  input  logic [   RD-1:0] i_rq_pending,
  input  logic [   WD-1:0] i_wq_pending,
  output logic [ CNT_W-1:0] o_rq_pend_cnt,  // pending reads (registered)
  output logic [ CNT_W-1:0] o_wq_pend_cnt,  // pending writes (registered)
  output logic             o_hold          // no new queue entries (registered)
);

  localparam int unsigned LIM_MAX = RD + WD;
  localparam int unsigned LIM_SHIFT = 2 + $clog2(COL_CYCLES);  // a quarter per data cycle

  logic [CNT_W-1:0] rq_cnt_nxt;
  logic [CNT_W-1:0] wq_cnt_nxt;
  logic [CNT_W-1:0] lim_r;
  logic [CNT_W-1:0] lim_nxt;
  logic [  CNT_W:0] sum;
  logic             hold_nxt;

  // Pending counts (population counts of the queues' registered pending vectors)
  always_comb begin
    rq_cnt_nxt = '0;
    wq_cnt_nxt = '0;
    for (int i = 0; i < RD; i++) begin
      rq_cnt_nxt = rq_cnt_nxt + CNT_W'(i_rq_pending[i]);
    end
    for (int i = 0; i < WD; i++) begin
      wq_cnt_nxt = wq_cnt_nxt + CNT_W'(i_wq_pending[i]);
    end
  end

  // Admission limit: a quarter of the starvation cap per data-bus cycle of a line, clamped to
  // [ADM_MIN, RD + WD]
  always_comb begin
    logic [CAP_W-1:0] quarter;
    quarter = i_starve_cap >> LIM_SHIFT;
    if (quarter < CAP_W'(ADM_MIN)) begin
      lim_nxt = CNT_W'(ADM_MIN);
    end else if (quarter > CAP_W'(LIM_MAX)) begin
      lim_nxt = CNT_W'(LIM_MAX);
    end else begin
      lim_nxt = CNT_W'(quarter);
    end
  end

  // Hold from the registered counts (one cycle behind the pending vectors)
  always_comb begin
    sum      = {1'b0, o_rq_pend_cnt} + {1'b0, o_wq_pend_cnt};
    hold_nxt = sum >= {1'b0, lim_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rq_pend_cnt <= '0;
      o_wq_pend_cnt <= '0;
      lim_r         <= CNT_W'(LIM_MAX);
      o_hold        <= 1'b0;
    end else begin
      o_rq_pend_cnt <= rq_cnt_nxt;
      o_wq_pend_cnt <= wq_cnt_nxt;
      lim_r         <= lim_nxt;
      o_hold        <= hold_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if ((RD < 1) || (WD < 1) || (ADM_MIN < 1) || (ADM_MIN > RD + WD)) begin : g_param_check
    $error("ard_sched_adm: queue depths and ADM_MIN must be positive, ADM_MIN <= RD + WD");
  end
  if ((COL_CYCLES != 1) && (COL_CYCLES != 2)) begin : g_col_cycles_check
    $error("ard_sched_adm: COL_CYCLES must be 1 or 2");
  end
  if (CNT_W < $clog2(RD + WD + 1)) begin : g_cnt_w_check
    $error("ard_sched_adm: CNT_W too narrow for RD + WD");
  end

`ifndef SYNTHESIS
  a_cnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rq_pend_cnt <= CNT_W'(RD)) && (o_wq_pend_cnt <= CNT_W'(WD)))
  else $error("ard_sched_adm: pending count out of range");
`endif

endmodule
