// ard_perf_counters: performance counters and event input register of the controller domain.
// Function: NUM_PERF 32-bit wrapping counters (cycles, DFI read and write data beats, ACT,
// PRE, RD, WR, row hits, forwarded reads) from the event struct, registered once at the
// input. i_snap copies every counter into the snapshot registers in one cycle, so software
// reads a consistent set; i_clear zeroes counters and snapshot; i_freeze holds the counters.
// The error events of the struct leave registered on o_err_event for the interrupt status.
// Latency: an event is counted 2 cycles after it occurs (input register, counter register).
// Handshakes: none; i_snap and i_clear are single-cycle pulses from the register file.
module ard_perf_counters
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  csr_event_t                     i_event,
  input  logic                           i_freeze,
  input  logic                           i_clear,
  input  logic                           i_snap,
  output logic       [NUM_PERF-1:0][31:0] o_snapshot,
  output logic       [NUM_EVENT_IRQ-1:0] o_err_event  // error events, registered
);

  localparam int unsigned CNT_W = 32;
  localparam int unsigned BEATS_MAX = BURST_BEATS;  // at most one burst of beats per cycle

  // Counted fields of the event struct, registered at the input.
  logic [3:0] rd_beats_r;
  logic [3:0] wr_beats_r;
  logic       act_r;
  logic       pre_r;
  logic       rd_r;
  logic       wr_r;
  logic       row_hit_r;
  logic       fwd_r;
  logic [NUM_EVENT_IRQ-1:0] err_event_r;
  logic       [NUM_PERF-1:0][CNT_W-1:0] cnt_r;
  logic       [NUM_PERF-1:0][CNT_W-1:0] cnt_nxt;
  logic       [NUM_PERF-1:0][CNT_W-1:0] snap_r;
  logic       [NUM_PERF-1:0][      3:0] inc;

  // Input register: cuts the paths from the units' event logic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_beats_r <= '0;
      wr_beats_r <= '0;
      act_r      <= 1'b0;
      pre_r      <= 1'b0;
      rd_r       <= 1'b0;
      wr_r       <= 1'b0;
      row_hit_r  <= 1'b0;
      fwd_r      <= 1'b0;
      err_event_r <= '0;
    end else begin
      err_event_r[IRQ_ECC_CE]   <= i_event.ecc_ce;
      err_event_r[IRQ_ECC_UE]   <= i_event.ecc_ue;
      err_event_r[IRQ_ECC_ADDR] <= i_event.ecc_addr;
      err_event_r[IRQ_WBUF_CE]  <= i_event.wbuf_ce;
      err_event_r[IRQ_WBUF_UE]  <= i_event.wbuf_ue;
      err_event_r[IRQ_ENC_PAR]  <= i_event.enc_par_err;
      err_event_r[IRQ_PORT_PAR] <= i_event.port_par_err;
      err_event_r[IRQ_RD_VALID] <= i_event.rd_valid_err;
      rd_beats_r <= i_event.rd_beats;
      wr_beats_r <= i_event.wr_beats;
      act_r      <= i_event.act;
      pre_r      <= i_event.pre;
      rd_r       <= i_event.rd;
      wr_r       <= i_event.wr;
      row_hit_r  <= i_event.row_hit;
      fwd_r      <= i_event.fwd;
    end
  end

  always_comb begin
    inc                = '0;
    inc[PERF_CYCLES]   = 4'd1;
    inc[PERF_RD_BEATS] = rd_beats_r;
    inc[PERF_WR_BEATS] = wr_beats_r;
    inc[PERF_ACT]      = {3'd0, act_r};
    inc[PERF_PRE]      = {3'd0, pre_r};
    inc[PERF_RD]       = {3'd0, rd_r};
    inc[PERF_WR]       = {3'd0, wr_r};
    inc[PERF_ROW_HIT]  = {3'd0, row_hit_r};
    inc[PERF_FWD]      = {3'd0, fwd_r};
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
  a_beats_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(i_event.rd_beats) <= BEATS_MAX) && (int'(i_event.wr_beats) <= BEATS_MAX))
  else $error("ard_perf_counters: more than one burst of data beats in a cycle");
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
