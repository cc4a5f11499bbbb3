// ard_refresh_lp: DFI low-power handshake and DRAM clock disable.
// Function: when every populated rank is in power-down or self-refresh and none wants to wake,
// the unit (1) waits tCKSRE and stops the DRAM clock (dfi_dram_clk_disable) if every rank
// self-refreshes and the clock disable is enabled, then (2) raises dfi_lp_ctrl_req and
// dfi_lp_data_req with dfi_lp_wakeup of the state (self-refresh if every rank self-refreshes,
// else power-down) if the handshake is enabled for that state. A wake-up need withdraws the
// request (also before dfi_lp_ack); the exit waits for dfi_lp_ack low, starts the clock and
// waits tCKSRX before o_exit_ok allows PDX / SRX (an acknowledge low counts only from the
// second cycle after the withdrawal). No dfi_lp_ack within lp_tmo cycles
// (REF_LP[31:16], the block's only low-power timeout) pulses o_tmo (fault source tmo_lp) and
// withdraws the request; the ranks stay in low power without the handshake until they wake.
// A dfi_lp_ack still high lp_tmo cycles after the request fell pulses o_tmo_drop (the same
// fault source) once; the exit keeps waiting for the acknowledge to fall.
// Latency: o_exit_ok one cycle after the handshake is off (LP_IDLE); request two cycles after
// the last rank entered low power (one without clock disable wait).
// Handshakes: DFI 5.x low-power control interface (request held until the PHY answers or the
// controller withdraws it; wakeup stable while the request is high).
module ard_refresh_lp
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_refresh_regs_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  ref_cfg_t         i_cfg,
  input  logic [7:0]       i_cksre_cyc,     // tCKSRE in cycles
  input  logic [7:0]       i_cksrx_cyc,     // tCKSRX in cycles
  // Rank state
  input  logic             i_all_lp,        // every rank in power-down or self-refresh
  input  logic             i_all_sr,        // every rank in self-refresh
  input  logic             i_wake,          // a rank wants to leave low power
  output logic             o_exit_ok,
  // DFI low-power interface
  output logic             o_lp_req,        // dfi_lp_ctrl_req and dfi_lp_data_req
  output logic [3:0]       o_lp_wakeup,
  input  logic             i_lp_ack,
  output logic             o_clk_disable,
  // Fault and status
  output logic             o_tmo,           // pulse: no dfi_lp_ack in time
  output logic             o_tmo_drop,      // pulse: dfi_lp_ack not dropped in time
  output ref_lp_state_e    o_state,
  output logic [15:0]      o_lp_timer,
  output logic [7:0]       o_clk_timer
);

  // Cycles from the withdrawal until ack_r shows the acknowledge of the cycle after it.
  localparam logic [15:0] DROP_SEEN = 16'd2;

  ref_lp_state_e state_r;
  ref_lp_state_e state_nxt;
  logic [15:0]   tmr_r;
  logic [15:0]   tmr_nxt;
  logic [7:0]    ck_r;
  logic [7:0]    ck_nxt;
  logic          req_r;
  logic          req_nxt;
  logic [3:0]    wakeup_r;
  logic [3:0]    wakeup_nxt;
  logic          ckdis_r;
  logic          ckdis_nxt;
  logic          ack_r;
  logic          tmo_nxt;
  logic          tmo_r;
  logic          fail_r;          // this low-power period's request timed out
  logic          fail_nxt;
  logic          drop_tmo_nxt;
  logic          drop_tmo_r;
  logic          drop_flt_r;      // the acknowledge of this withdrawal was reported late
  logic          drop_flt_nxt;
  logic          hs_en;

  // The PHY's acknowledge is registered before use (it comes from another block).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
    end else begin
      ack_r <= i_lp_ack;
    end
  end

  assign hs_en = i_all_sr ? i_cfg.lp_sr_en : i_cfg.lp_pd_en;

  always_comb begin : c_state
    state_nxt  = state_r;
    tmr_nxt    = tmr_r;
    ck_nxt     = (ck_r != '0) ? ck_r - 1'b1 : '0;
    req_nxt    = req_r;
    wakeup_nxt = wakeup_r;
    ckdis_nxt  = ckdis_r;
    tmo_nxt    = 1'b0;
    fail_nxt   = fail_r && (state_r != LP_IDLE);
    drop_tmo_nxt = 1'b0;
    drop_flt_nxt = drop_flt_r && (state_r == LP_DROP);
    unique case (state_r)
      LP_IDLE: begin
        if (i_all_lp && !i_wake) begin
          state_nxt = LP_ENTRY;
          ck_nxt    = (i_all_sr && i_cfg.sr_clk_dis) ? i_cksre_cyc : '0;
        end
      end
      LP_ENTRY: begin
        if (i_wake || !i_all_lp) begin
          state_nxt = LP_IDLE;
          ck_nxt    = '0;
        end else if (ck_r == '0) begin
          ckdis_nxt  = i_all_sr && i_cfg.sr_clk_dis;
          wakeup_nxt = i_all_sr ? i_cfg.lp_wakeup_sr : i_cfg.lp_wakeup_pd;
          tmr_nxt    = '0;
          if (hs_en) begin
            state_nxt = LP_REQ;
            req_nxt   = 1'b1;
          end else begin
            state_nxt = LP_HOLD;
          end
        end
      end
      LP_REQ: begin
        tmr_nxt = (tmr_r != '1) ? tmr_r + 1'b1 : tmr_r;
        if (i_wake) begin
          state_nxt = LP_DROP;
          req_nxt   = 1'b0;
          tmr_nxt   = '0;
        end else if (ack_r) begin
          state_nxt = LP_ON;
        end else if ((i_cfg.lp_tmo != '0) && (tmr_r >= i_cfg.lp_tmo)) begin
          state_nxt = LP_DROP;
          req_nxt   = 1'b0;
          tmr_nxt   = '0;
          tmo_nxt   = 1'b1;
          fail_nxt  = 1'b1;
        end
      end
      LP_ON: begin
        if (i_wake) begin
          state_nxt = LP_DROP;
          req_nxt   = 1'b0;
          tmr_nxt   = '0;
        end
      end
      LP_DROP: begin
        // The timer counts from the withdrawal. A PHY that keeps dfi_lp_ack high may still be
        // in low power: no exit before it falls, the late acknowledge is reported once. The
        // PHY may raise the acknowledge in the cycle of the withdrawal (it answers the request
        // it saw before), or one cycle later through an input register, and ack_r shows it one
        // cycle after that: a low ack_r counts only from DROP_SEEN cycles after the withdrawal.
        tmr_nxt = (tmr_r != '1) ? tmr_r + 1'b1 : tmr_r;
        if (!ack_r) begin
          if (tmr_r >= DROP_SEEN) begin
            state_nxt = LP_HOLD;
          end
        end else if ((i_cfg.lp_tmo != '0) && (tmr_r >= i_cfg.lp_tmo) && !drop_flt_r) begin
          drop_tmo_nxt = 1'b1;
          drop_flt_nxt = 1'b1;
        end
      end
      LP_HOLD: begin
        // The handshake starts also when it is enabled during the low-power period, but not
        // again after a timeout in the same period.
        if (i_wake || !i_all_lp) begin
          state_nxt = LP_CLK_ON;
          ck_nxt    = ckdis_r ? i_cksrx_cyc : '0;
          ckdis_nxt = 1'b0;
        end else if (hs_en && !fail_r) begin
          state_nxt  = LP_REQ;
          req_nxt    = 1'b1;
          tmr_nxt    = '0;
          wakeup_nxt = i_all_sr ? i_cfg.lp_wakeup_sr : i_cfg.lp_wakeup_pd;
        end
      end
      LP_CLK_ON: begin
        if (ck_r == '0) begin
          state_nxt = LP_IDLE;
        end
      end
      default: state_nxt = LP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= LP_IDLE;
      tmr_r    <= '0;
      ck_r     <= '0;
      req_r    <= 1'b0;
      wakeup_r <= '0;
      ckdis_r  <= 1'b0;
      tmo_r    <= 1'b0;
      fail_r   <= 1'b0;
      drop_tmo_r <= 1'b0;
      drop_flt_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      tmr_r    <= tmr_nxt;
      ck_r     <= ck_nxt;
      req_r    <= req_nxt;
      wakeup_r <= wakeup_nxt;
      ckdis_r  <= ckdis_nxt;
      tmo_r    <= tmo_nxt;
      fail_r   <= fail_nxt;
      drop_tmo_r <= drop_tmo_nxt;
      drop_flt_r <= drop_flt_nxt;
    end
  end

  assign o_exit_ok     = (state_r == LP_IDLE);
  assign o_lp_req      = req_r;
  assign o_lp_wakeup   = wakeup_r;
  assign o_clk_disable = ckdis_r;
  assign o_tmo         = tmo_r;
  assign o_tmo_drop    = drop_tmo_r;
  assign o_state       = state_r;
  assign o_lp_timer    = tmr_r;
  assign o_clk_timer   = ck_r;

  // verilator lint_off UNUSEDSIGNAL
  // (the other settings are used by ard_refresh and its other submodules)
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.ref_en, i_cfg.ref_postpone_max, i_cfg.ref_pullin_max,
                        i_cfg.ref_postpone_2x, i_cfg.ref_pullin_2x, i_cfg.ref_postpone_4x,
                        i_cfg.ref_pullin_4x,
                        i_cfg.fgr_mode, i_cfg.temp_2x, i_cfg.zq_en, i_cfg.zq_srx_long,
                        i_cfg.quiesce_sr, i_cfg.zq_interval, i_cfg.pd_idle, i_cfg.sr_idle,
                        i_cfg.ref_idle, i_cfg.rfc2, i_cfg.rfc4, i_cfg.quiesce_tmo, i_cfg.xsdll};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // The wakeup time is stable while the request is high.
  a_wakeup_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_r && $past(
      req_r
  )) |-> $stable(
      wakeup_r
  ));
  // Exits are allowed only with the request and the clock disable off.
  a_exit_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exit_ok |-> (!req_r && !ckdis_r));
  // The DRAM clock is stopped only inside a low-power period.
  // The late-acknowledge report comes only while waiting for the acknowledge to fall.
  a_drop_tmo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   drop_tmo_r |-> ((state_r == LP_DROP) && !req_r));
  a_clk_lp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ckdis_r |-> (state_r inside {LP_REQ, LP_ON, LP_DROP, LP_HOLD}));
`endif

endmodule
