// ard_perf_counters: performance counters and event input register of the controller domain.
// Function: NUM_PERF 32-bit wrapping counters (cycles, DFI read and write data beats, ACT,
// PRE, RD, WR, row hits, forwarded reads) from the event struct, registered once at the
// input. With more than one channel the events of every channel are counted: the beats and
// the command counts of one cycle add. i_snap copies every counter into the snapshot registers in one cycle, so software
// reads a consistent set; i_clear zeroes counters and snapshot; i_freeze holds the counters.
// The error events of the struct leave registered on o_err_event for the interrupt status (the
// OR over the channels).
// Latency: an event is counted 2 cycles after it occurs (input register, counter register).
// Handshakes: none; i_snap and i_clear are single-cycle pulses from the register file.
module ard_perf_counters
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
#(
  parameter int unsigned NCH = 1  // channels: one event struct each
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  csr_event_t [NCH-1:0]           i_event,
  input  logic                           i_freeze,
  input  logic                           i_clear,
  input  logic                           i_snap,
  output logic       [NUM_PERF-1:0][31:0] o_snapshot,
  output logic       [NUM_EVENT_IRQ-1:0] o_err_event  // error events, registered
);

  localparam int unsigned CNT_W = 32;
  localparam int unsigned BEATS_MAX = BURST_BEATS;  // at most one burst of beats per cycle
  localparam int unsigned INC_W = $clog2(NCH * BEATS_MAX + 1);  // increment of one cycle

  if ((NCH < 1) || (NCH > MAX_CH)) begin : g_par_check
    $error("ard_perf_counters: NCH out of range");
  end

  // Counted fields of the event structs, registered at the input (per channel).
  logic [NCH-1:0][3:0] rd_beats_r;
  logic [NCH-1:0][3:0] wr_beats_r;
  logic [NCH-1:0]      act_r;
  logic [NCH-1:0]      pre_r;
  logic [NCH-1:0]      rd_r;
  logic [NCH-1:0]      wr_r;
  logic [NCH-1:0]      row_hit_r;
  logic [NCH-1:0]      fwd_r;
  logic [NUM_EVENT_IRQ-1:0] err_event_r;
  logic [NUM_EVENT_IRQ-1:0] err_event_nxt;
  logic       [NUM_PERF-1:0][CNT_W-1:0] cnt_r;
  logic       [NUM_PERF-1:0][CNT_W-1:0] cnt_nxt;
  logic       [NUM_PERF-1:0][CNT_W-1:0] snap_r;
  logic       [NUM_PERF-1:0][INC_W-1:0] inc;

  // Error events: the OR over the channels.
  always_comb begin
    err_event_nxt = '0;
    for (int c = 0; c < NCH; c++) begin
      err_event_nxt[IRQ_ECC_CE] |= i_event[c].ecc_ce;
      err_event_nxt[IRQ_ECC_UE] |= i_event[c].ecc_ue;
      err_event_nxt[IRQ_ECC_ADDR] |= i_event[c].ecc_addr;
      err_event_nxt[IRQ_WBUF_CE] |= i_event[c].wbuf_ce;
      err_event_nxt[IRQ_WBUF_UE] |= i_event[c].wbuf_ue;
      err_event_nxt[IRQ_ENC_PAR] |= i_event[c].enc_par_err;
      err_event_nxt[IRQ_PORT_PAR] |= i_event[c].port_par_err;
      err_event_nxt[IRQ_RD_VALID] |= i_event[c].rd_valid_err;
    end
  end

  // Input register: cuts the paths from the units' event logic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_beats_r  <= '0;
      wr_beats_r  <= '0;
      act_r       <= '0;
      pre_r       <= '0;
      rd_r        <= '0;
      wr_r        <= '0;
      row_hit_r   <= '0;
      fwd_r       <= '0;
      err_event_r <= '0;
    end else begin
      err_event_r <= err_event_nxt;
      for (int c = 0; c < NCH; c++) begin
        rd_beats_r[c] <= i_event[c].rd_beats;
        wr_beats_r[c] <= i_event[c].wr_beats;
        act_r[c]      <= i_event[c].act;
        pre_r[c]      <= i_event[c].pre;
        rd_r[c]       <= i_event[c].rd;
        wr_r[c]       <= i_event[c].wr;
        row_hit_r[c]  <= i_event[c].row_hit;
        fwd_r[c]      <= i_event[c].fwd;
      end
    end
  end

  // Increments of the cycle: the channels' beats and commands add (a few-bit add in front of
  // the 32-bit incrementer).
  always_comb begin
    inc              = '0;
    inc[PERF_CYCLES] = INC_W'(1);
    for (int c = 0; c < NCH; c++) begin
      inc[PERF_RD_BEATS] += INC_W'(rd_beats_r[c]);
      inc[PERF_WR_BEATS] += INC_W'(wr_beats_r[c]);
      inc[PERF_ACT] += INC_W'(act_r[c]);
      inc[PERF_PRE] += INC_W'(pre_r[c]);
      inc[PERF_RD] += INC_W'(rd_r[c]);
      inc[PERF_WR] += INC_W'(wr_r[c]);
      inc[PERF_ROW_HIT] += INC_W'(row_hit_r[c]);
      inc[PERF_FWD] += INC_W'(fwd_r[c]);
    end
  end

  // One 32-bit incrementer per counter (about 1.1 ns); clear has priority over freeze.
  always_comb begin
    for (int i = 0; i < NUM_PERF; i++) begin
      if (i_clear) begin
        cnt_nxt[i] = '0;
      end else if (i_freeze) begin
        cnt_nxt[i] = cnt_r[i];
      end else begin
        cnt_nxt[i] = cnt_r[i] + CNT_W'(inc[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r <= '0;
    end else if (i_clear) begin
      snap_r <= '0;
    end else if (i_snap) begin
      snap_r <= cnt_r;
    end
  end

  assign o_snapshot  = snap_r;
  assign o_err_event = err_event_r;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NCH; c++) begin : g_beats_chk
    a_beats_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(i_event[c].rd_beats) <= BEATS_MAX) && (int'(i_event[c].wr_beats) <= BEATS_MAX))
    else $error("ard_perf_counters: more than one burst of data beats in a cycle");
  end
  a_snap_clear_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_snap && i_clear))
  else $error("ard_perf_counters: snapshot and clear in one cycle");
  a_cycles_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_clear && !i_freeze |=> cnt_r[PERF_CYCLES] == $past(
      cnt_r[PERF_CYCLES]
  ) + 32'd1)
  else $error("ard_perf_counters: cycle counter did not advance");
`endif

endmodule
