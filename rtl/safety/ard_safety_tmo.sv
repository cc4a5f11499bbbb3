// ard_safety_tmo: handshake timeouts and watchdogs of the safety supervisor.
// Function: counts, on the DFI pins and the scheduler's command outputs themselves (not on the
// sequencer's state): dfi_init_start without dfi_init_complete (TMO_INIT), dfi_ctrlupd_req
// without dfi_ctrlupd_ack (TMO_CTRLUPD), dfi_phyupd_req without dfi_phyupd_ack
// (TMO_PHYUPD_RESP) and a PHY update held past the limit of its type (TMO_PHYUPD0..3); per
// rank, cycles without a REF (self-refresh excluded) beyond 9 x tREFI plus WDOG_REFRESH; cycles
// with queued requests, issue not held by the sequencer and no command (WDOG_PROGRESS); and it
// generates the port watchdogs' age step every WDOG_PORT / 8 cycles. Each timeout pulses once
// when its count reaches its limit; a limit of 0 disables it. Limits use bits [23:0]. A fall
// of dfi_init_complete while dfi_init_start is low (the PHY lost its initialization) pulses
// tmo_init at once, whatever TMO_INIT holds. Channels (CFG.NUM_CH): the update timeouts run
// per channel on its own handshake; the refresh watchdog per rank of every channel, on that
// channel's row commands (the rank of a DDR5 command is gb_rank of its bank fields); the
// forward-progress watchdog over all channels (no command on any channel while a request is
// queued or a port is busy and no channel is held) and, with more than one channel, per
// channel (no command on a channel while it has a queued request and is not held). Each
// event output is the OR over its channels.
// Latency: inputs are registered; a pulse follows the count by one cycle (a loss of
// dfi_init_complete: 3 cycles after the pin falls).
// Handshakes: none (pulses to the fault collector).
module ard_safety_tmo
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // Limits (registers of ard_safety)
  input  logic [23:0]              i_tmo_init,
  input  logic [23:0]              i_tmo_ctrlupd,
  input  logic [3:0][23:0]         i_tmo_phyupd,      // per PHY update type
  input  logic [23:0]              i_tmo_phyupd_resp,
  input  logic [23:0]              i_wdog_port,
  input  logic [23:0]              i_wdog_refresh,
  input  logic [23:0]              i_wdog_progress,
  input  logic [TIM_W-1:0]         i_refi,            // tREFI in nCK
  input  logic [CFG.NUM_RANKS-1:0] i_rank_en,         // populated ranks
  // DFI handshake pins
  input  logic                     i_dfi_init_start,
  input  logic                     i_dfi_init_complete,
  input  logic [CFG.NUM_CH-1:0]    i_dfi_ctrlupd_req,
  input  logic [CFG.NUM_CH-1:0]    i_dfi_ctrlupd_ack,
  input  logic [CFG.NUM_CH-1:0]    i_dfi_phyupd_req,
  input  logic [CFG.NUM_CH-1:0][1:0] i_dfi_phyupd_type,
  input  logic [CFG.NUM_CH-1:0]    i_dfi_phyupd_ack,
  // Command streams and queue state of each channel
  // verilator lint_off UNUSEDSIGNAL
  // (only the command, its bank fields and valid are watched)
  input  row_cmd_t [CFG.NUM_CH-1:0] i_row_cmd,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CFG.NUM_CH-1:0]    i_col_valid,
  input  logic                     i_queued,          // a request is queued or a port is busy
  input  logic [CFG.NUM_CH-1:0]    i_ch_queued,       // a request is pending in the channel
  input  logic [CFG.NUM_CH-1:0]    i_seq_hold,        // issue of the channel is held
  input  logic                     i_init_done,
  // Events
  output logic                     o_tmo_init,
  output logic                     o_tmo_ctrlupd,
  output logic                     o_tmo_phyupd,
  output logic                     o_wdog_refresh,
  output logic                     o_wdog_progress,
  output logic                     o_port_tick
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_safety_tmo: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NCH = CFG.NUM_CH;
  localparam int unsigned CNT_W = 25;  // one bit more than a limit: never saturates at it
  localparam int unsigned REF_W = 26;  // 2.25 x tREFI plus a 24-bit margin
  localparam int unsigned TICK_W = 21;  // WDOG_PORT / 8
  // Counters: the initialization, the forward progress over all channels, then per channel
  // the controller-update, PHY-update response and PHY-update hold timeouts, then the forward
  // progress of each channel (its limit is 0, off, with one channel: the watchdog over all
  // channels is that channel's).
  localparam int unsigned NUM_TMO = 2 + 4 * NCH;
  localparam int unsigned T_INIT = 0;
  localparam int unsigned T_PROGRESS = 1;
  localparam int unsigned T_CH_BASE = 2;  // + 3c: controller update, PHY response, PHY hold
  localparam int unsigned T_PROG_CH_BASE = 2 + 3 * NCH;  // + c: progress of channel c

  // Registered inputs
  logic                       init_start_r;
  logic                       init_cpl_r;
  logic                       init_cpl_d_r;
  logic                       init_lost_r;
  logic [NCH-1:0]             ctrlupd_req_r;
  logic [NCH-1:0]             ctrlupd_ack_r;
  logic [NCH-1:0]             phyupd_req_r;
  logic [NCH-1:0][1:0]        phyupd_type_r;
  logic [NCH-1:0]             phyupd_ack_r;
  logic [NCH-1:0]             row_valid_r;
  cmd_e [NCH-1:0]             row_op_r;
  logic [NCH-1:0][RANK_W-1:0] row_rank_r;
  logic [NCH-1:0]             col_r;
  logic                       queued_r;
  logic [NCH-1:0]             ch_queued_r;
  logic [NCH-1:0]             hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_start_r  <= 1'b0;
      init_cpl_r    <= 1'b0;
      init_cpl_d_r  <= 1'b0;
      init_lost_r   <= 1'b0;
      ctrlupd_req_r <= '0;
      ctrlupd_ack_r <= '0;
      phyupd_req_r  <= '0;
      phyupd_type_r <= '0;
      phyupd_ack_r  <= '0;
      row_valid_r   <= '0;
      row_op_r      <= {NCH{CMD_NOP}};
      row_rank_r    <= '0;
      col_r         <= '0;
      queued_r      <= 1'b0;
      ch_queued_r   <= '0;
      hold_r        <= '1;
    end else begin
      init_start_r  <= i_dfi_init_start;
      init_cpl_r    <= i_dfi_init_complete;
      init_cpl_d_r  <= init_cpl_r;
      // The PHY may drop dfi_init_complete only in answer to dfi_init_start (a new handshake);
      // a fall without it means the PHY can no longer carry commands.
      init_lost_r   <= init_cpl_d_r && !init_cpl_r && !init_start_r;
      ctrlupd_req_r <= i_dfi_ctrlupd_req;
      ctrlupd_ack_r <= i_dfi_ctrlupd_ack;
      phyupd_req_r  <= i_dfi_phyupd_req;
      phyupd_type_r <= i_dfi_phyupd_type;
      phyupd_ack_r  <= i_dfi_phyupd_ack;
      col_r         <= i_col_valid;
      queued_r      <= i_queued;
      ch_queued_r   <= i_ch_queued;
      hold_r        <= i_seq_hold;
      for (int c = 0; c < NCH; c++) begin
        row_valid_r[c] <= i_row_cmd[c].valid;
        row_op_r[c]    <= i_row_cmd[c].cmd;
        // A rank command names bank 0 of its rank at DDR5: the rank of the bank fields.
        row_rank_r[c]  <= gb_rank(CFG, {i_row_cmd[c].rank, i_row_cmd[c].bg, i_row_cmd[c].ba});
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Handshake timeouts and the forward-progress watchdogs: count while the condition holds
  // ---------------------------------------------------------------------------------------------
  logic [NUM_TMO-1:0]             cond;
  logic [NUM_TMO-1:0][23:0]       limit;
  logic [NUM_TMO-1:0][CNT_W-1:0]  cnt_r;
  logic [NUM_TMO-1:0]             fire_r;
  logic                           any_cmd;  // a command on any channel

  assign any_cmd = (row_valid_r != '0) || (col_r != '0);

  always_comb begin
    cond              = '0;
    limit             = '0;
    cond[T_INIT]      = init_start_r && !init_cpl_r;
    limit[T_INIT]     = i_tmo_init;
    cond[T_PROGRESS]  = i_init_done && queued_r && (hold_r == '0) && !any_cmd;
    limit[T_PROGRESS] = i_wdog_progress;
    for (int c = 0; c < NCH; c++) begin
      cond[T_CH_BASE+3*c]    = ctrlupd_req_r[c] && !ctrlupd_ack_r[c];
      cond[T_CH_BASE+3*c+1]  = phyupd_req_r[c] && !phyupd_ack_r[c];
      cond[T_CH_BASE+3*c+2]  = phyupd_req_r[c] && phyupd_ack_r[c];
      limit[T_CH_BASE+3*c]   = i_tmo_ctrlupd;
      limit[T_CH_BASE+3*c+1] = i_tmo_phyupd_resp;
      limit[T_CH_BASE+3*c+2] = i_tmo_phyupd[phyupd_type_r[c]];
    end
    for (int c = 0; c < NCH; c++) begin
      cond[T_PROG_CH_BASE+c]  = i_init_done && ch_queued_r[c] && !hold_r[c] &&
          !row_valid_r[c] && !col_r[c];
      limit[T_PROG_CH_BASE+c] = (NCH > 1) ? i_wdog_progress : '0;
    end
  end

  for (genvar t = 0; t < NUM_TMO; t++) begin : g_tmo
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cnt_r[t]  <= '0;
        fire_r[t] <= 1'b0;
      end else begin
        if (!cond[t]) begin
          cnt_r[t] <= '0;
        end else if (cnt_r[t] != '1) begin
          cnt_r[t] <= cnt_r[t] + 1'b1;
        end
        fire_r[t] <= cond[t] && (limit[t] != '0) && (cnt_r[t] == CNT_W'(limit[t]));
      end
    end
  end

  always_comb begin
    o_tmo_ctrlupd   = 1'b0;
    o_tmo_phyupd    = 1'b0;
    o_wdog_progress = fire_r[T_PROGRESS];
    for (int c = 0; c < NCH; c++) begin
      o_tmo_ctrlupd = o_tmo_ctrlupd || fire_r[T_CH_BASE+3*c];
      o_tmo_phyupd  = o_tmo_phyupd || fire_r[T_CH_BASE+3*c+1] || fire_r[T_CH_BASE+3*c+2];
    end
    for (int c = 0; c < NCH; c++) begin
      o_wdog_progress = o_wdog_progress || fire_r[T_PROG_CH_BASE+c];
    end
  end

  assign o_tmo_init = fire_r[T_INIT] || init_lost_r;

  // ---------------------------------------------------------------------------------------------
  // Refresh-overdue watchdog per rank of each channel, on the channel's row commands
  // ---------------------------------------------------------------------------------------------
  // Limit in cycles: 9 x tREFI nCK / 4 = 2.25 x tREFI, plus the margin (two register stages).
  logic [REF_W-1:0]                  refi_x225_r;
  logic [REF_W-1:0]                  ref_limit_r;
  logic [NCH-1:0][NR-1:0]            in_sr_r;
  logic [NCH-1:0][NR-1:0][REF_W-1:0] ref_cnt_r;
  logic [NCH-1:0][NR-1:0]            ref_fire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refi_x225_r <= '0;
      ref_limit_r <= '0;
    end else begin
      refi_x225_r <= (REF_W'(i_refi) << 1) + REF_W'(i_refi >> 2);
      ref_limit_r <= refi_x225_r + REF_W'(i_wdog_refresh);
    end
  end

  for (genvar c = 0; c < NCH; c++) begin : g_ch
    for (genvar r = 0; r < NR; r++) begin : g_ref
      logic is_rank;
      logic ref_seen;
      logic watch;
      assign is_rank  = row_valid_r[c] && (row_rank_r[c] == RANK_W'(r));
      assign ref_seen = is_rank && (row_op_r[c] == CMD_REF);
      // Refresh disabled by REF_CTRL.ref_en does not stop the watchdog: the rank loses its
      // data whatever the reason; software that disables refresh on purpose writes
      // WDOG_REFRESH = 0.
      assign watch    = i_init_done && i_rank_en[r] && (i_wdog_refresh != '0) && !in_sr_r[c][r];
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          in_sr_r[c][r]    <= 1'b0;
          ref_cnt_r[c][r]  <= '0;
          ref_fire_r[c][r] <= 1'b0;
        end else begin
          if (is_rank && (row_op_r[c] == CMD_SRE)) begin
            in_sr_r[c][r] <= 1'b1;
          end else if (is_rank && (row_op_r[c] == CMD_SRX)) begin
            in_sr_r[c][r] <= 1'b0;
          end
          if (!watch || ref_seen) begin
            ref_cnt_r[c][r] <= '0;
          end else if (ref_cnt_r[c][r] != '1) begin
            ref_cnt_r[c][r] <= ref_cnt_r[c][r] + 1'b1;
          end
          ref_fire_r[c][r] <= watch && !ref_seen && (ref_cnt_r[c][r] == ref_limit_r);
        end
      end
    end
  end

  assign o_wdog_refresh = |ref_fire_r;

  // ---------------------------------------------------------------------------------------------
  // Age step of the port watchdogs
  // ---------------------------------------------------------------------------------------------
  logic [TICK_W-1:0] tick_cnt_r;
  logic [TICK_W-1:0] tick_period;
  logic              tick_r;

  assign tick_period = i_wdog_port[23:3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_cnt_r <= '0;
      tick_r     <= 1'b0;
    end else begin
      tick_r <= 1'b0;
      if (i_wdog_port == '0) begin
        tick_cnt_r <= '0;
      end else if (tick_cnt_r + 1'b1 >= tick_period) begin
        tick_cnt_r <= '0;
        tick_r     <= 1'b1;
      end else begin
        tick_cnt_r <= tick_cnt_r + 1'b1;
      end
    end
  end

  assign o_port_tick = tick_r;

`ifndef SYNTHESIS
  // Each timeout pulses once per occurrence: never in two consecutive cycles.
  a_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire_r != '0) |=> ((fire_r & $past(
      fire_r
  )) == '0));
`endif

endmodule
