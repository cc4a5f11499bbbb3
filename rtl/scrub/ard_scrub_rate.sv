// ard_scrub_rate: read credits of the patrol scrub.
// Function: interval mode: one credit every SCRUB_INTERVAL cycles (every cycle for 0). Pass-time
// mode: L credits every T = SCRUB_PASS_TIME x 65536 cycles, where L is the number of lines in
// the range (columns x banks x rows x ranks, each span counted with wrap-around as the walker
// does, on the fields of the protocol's controller line address, ard_scrub_walk), by an
// accumulator without division: every second cycle acc += 2L; whenever acc >= T, acc -= T and
// one credit is added (so at most one credit per two cycles; a range with L > T/2
// runs at that ceiling). Credits saturate at CRED_MAX, so a stalled patrol catches up on at
// most CRED_MAX lines. Everything is cleared while i_run is low.
// Latency: the line count is recomputed every cycle from the registers through three register
// stages (the range registers are static while the patrol runs).
// Handshakes: o_credit / i_take (one credit per read inserted).
module ard_scrub_rate
  import ard_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_run,        // patrol running
  input  logic                 i_mode_time,  // 1: pass-time mode
  input  logic [31:0]          i_interval,   // cycles between reads
  input  logic [31:0]          i_pass_time,  // pass time in units of 65536 cycles
  // verilator lint_off UNUSEDSIGNAL
  // (only the column, bank-within-rank and row fields of the corners count)
  input  line_addr_t           i_start,
  input  line_addr_t           i_end,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [MAX_RANKS-1:0] i_ranks,      // ranks walked (populated, nonzero)
  output logic                 o_credit,
  input  logic                 i_take
);

  localparam int unsigned CRED_MAX = 4;
  localparam int unsigned CRED_W = $clog2(CRED_MAX + 1);
  localparam int unsigned ACC_W = 50;  // T < 2**48; acc < T + 2L < 2**49

  // Fields of the controller line address (ard_scrub_walk): the bank within the rank from bit
  // 25 (4 bits DDR4, 5 DDR5), the row from bit 7 (18 bits DDR4, 17 DDR5), the column [6:0].
  localparam int unsigned BANK_LSB = COL_W + ROW_W;
  localparam int unsigned RB_W = $clog2(CFG.BANKS_PER_RANK);
  localparam int unsigned ROW_LSB = COL_W;
  localparam int unsigned RW_W = (CFG.PROTO == PROTO_DDR5) ? ROW_W - 1 : ROW_W;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_scrub_rate: unsupported configuration");
  end
  if ((COL_W + RB_W > 12) || (RW_W + 2 > 21)) begin : g_span_check
    $error("ard_scrub_rate: the spans do not fit the partial products");
  end

  // ---------------------------------------------------------------------------------------------
  // Lines per pass: spans (stage 1), two partial products (stage 2), product (stage 3)
  // ---------------------------------------------------------------------------------------------
  logic [COL_W:0]     ncol_r;
  logic [RB_W:0]      nbank_r;
  logic [RW_W:0]      nrow_r;
  // verilator lint_off UNUSEDSIGNAL
  // (the corners' rank, subchannel and fixed-zero bits do not count)
  logic [LINE_ADDR_W-1:0] start_b;
  logic [LINE_ADDR_W-1:0] end_b;
  // verilator lint_on UNUSEDSIGNAL

  assign start_b = i_start;
  assign end_b   = i_end;

  logic [2:0]         nrank_r;
  logic [12:0]        p_cb_r;    // columns x banks, up to 2**11
  logic [21:0]        p_rr_r;    // rows x ranks, up to 2**20
  logic [31:0]        lines_r;   // up to 2**31

  always_ff @(posedge i_clk) begin : p_lines_regs
    if (i_mode_time) begin
      ncol_r  <= {1'b0, end_b[0+:COL_W] - start_b[0+:COL_W]} + (COL_W + 1)'(1);
      nbank_r <= {1'b0, end_b[BANK_LSB+:RB_W] - start_b[BANK_LSB+:RB_W]} + (RB_W + 1)'(1);
      nrow_r  <= {1'b0, end_b[ROW_LSB+:RW_W] - start_b[ROW_LSB+:RW_W]} + (RW_W + 1)'(1);
      nrank_r <= 3'($countones(i_ranks));
      p_cb_r  <= 13'(ncol_r) * 13'(nbank_r);
      p_rr_r  <= 22'(nrow_r) * 22'(nrank_r);
      lines_r <= 32'(35'(p_cb_r) * 35'(p_rr_r));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Credit sources
  // ---------------------------------------------------------------------------------------------
  logic [31:0]      ivl_cnt_r;
  logic             ivl_tick;
  logic             phase_r;     // accumulator step: 0 compare, 1 add
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] diff_r;
  logic             ge_r;
  logic [ACC_W-1:0] t_cycles;
  logic             time_tick;
  logic [CRED_W-1:0] cred_r;
  logic             add;

  assign ivl_tick  = (ivl_cnt_r >= i_interval - 32'd1) || (i_interval == '0);
  assign t_cycles  = ACC_W'({i_pass_time, 16'h0000});
  assign time_tick = phase_r && ge_r;

  always_ff @(posedge i_clk) begin : p_ivl_regs
    if (!i_rst_n || !i_run || i_mode_time || ivl_tick) begin
      ivl_cnt_r <= '0;
    end else begin
      ivl_cnt_r <= ivl_cnt_r + 32'd1;
    end
  end

  // Two-cycle step: compare (acc - T registered), then add 2L to the result or to acc.
  always_ff @(posedge i_clk) begin : p_acc_ctrl_regs
    if (!i_rst_n || !i_run || !i_mode_time) begin
      phase_r <= 1'b0;
      acc_r   <= '0;
      ge_r    <= 1'b0;
    end else begin
      phase_r <= !phase_r;
      if (!phase_r) begin
        ge_r <= (acc_r >= t_cycles) && (t_cycles != '0);
      end else begin
        acc_r <= (ge_r ? diff_r : acc_r) + ACC_W'({lines_r, 1'b0});
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_acc_data_regs
    if (!phase_r) begin
      diff_r <= acc_r - t_cycles;
    end
  end

  assign add = i_mode_time ? time_tick : (i_run && ivl_tick);

  always_ff @(posedge i_clk) begin : p_cred_regs
    if (!i_rst_n || !i_run) begin
      cred_r <= '0;
    end else if (add && !(i_take && o_credit)) begin
      if (cred_r != CRED_W'(CRED_MAX)) begin
        cred_r <= cred_r + CRED_W'(1);
      end
    end else if (!add && i_take && o_credit) begin
      cred_r <= cred_r - CRED_W'(1);
    end
  end

  assign o_credit = (cred_r != '0);

`ifndef SYNTHESIS
  a_cred_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cred_r <= CRED_W'(CRED_MAX));
  a_take_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_credit);
`endif

endmodule
