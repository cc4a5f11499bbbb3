// ard_dfi_seq_upd: PHY and controller update handshakes of the DFI sequencer.
// Function: on dfi_phyupd_req (after initialization) it holds queue issue (o_hold), waits for
// a safe point (no column command for the drain time, so no burst is in flight, and, when
// UPD_CTRL selects it for the request's type, every populated rank that is not in power-down
// or self-refresh precharged through o_prea_req), raises dfi_phyupd_ack and keeps issue held
// until the PHY drops the request.
// A controller update (dfi_ctrlupd_req) is requested every ctrlupd_interval cycles (0: never)
// and after each self-refresh exit seen on the row commands (UPD_CTRL.srx); it waits for the
// same idle point, holds dfi_ctrlupd_req until dfi_ctrlupd_ack (or the supervisor's timeout)
// and withdraws it; issue resumes when the acknowledge has dropped (seen low from the second
// cycle after the withdrawal: a PHY may answer in that cycle). The two updates never
// overlap: a PHY request waits for a controller update in progress to end and the reverse.
// Latency: the drain time is max(trddata_en + tphy_rdlat, tphy_wrlat) + 12 phases, rounded up
// to cycles, plus 2 cycles of command pipeline; acknowledge and request are registered.
// Handshakes: DFI update interfaces; o_prea_req is held until i_prea_done.
module ard_dfi_seq_upd
  import ard_pkg::*;
  import ard_csr_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic            i_clk,
  input  logic            i_rst_n,
  // Configuration
  // verilator lint_off UNUSEDSIGNAL
  // (only the DFI latencies are used here)
  input  dfi_cfg_t        i_dfi,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [3:0]      i_prea_type,        // UPD_CTRL: precharge first for PHY update type
  input  logic            i_upd_srx,          // UPD_CTRL: controller update after SRX
  input  logic [31:0]     i_ctrlupd_interval, // cycles between controller updates, 0 = off
  input  logic            i_enable,           // initialization done
  // Command observation (the scheduler's registered outputs)
  input  logic            i_row_srx,          // SRX in the row slot
  input  logic            i_col_valid,        // column command in the column slot
  // DFI update interfaces
  input  logic            i_dfi_phyupd_req,
  input  logic [1:0]      i_dfi_phyupd_type,
  output logic            o_dfi_phyupd_ack,
  output logic            o_dfi_ctrlupd_req,
  input  logic            i_dfi_ctrlupd_ack,
  input  logic            i_ctrlupd_tmo,      // supervisor: acknowledge timeout, withdraw
  // Precharge of every rank before a PHY update
  output logic            o_prea_req,
  input  logic            i_prea_done,
  // Status
  output logic            o_hold,             // hold queue issue
  output logic            o_safe,             // no column command for the drain time
  output logic            o_phyupd_active,
  output logic            o_ctrlupd_active
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_dfi_seq_upd: unsupported configuration");
  end

  localparam int unsigned DRAIN_W = 8;
  localparam int unsigned DRAIN_PH_EXTRA = 12;  // burst phases plus margin
  localparam int unsigned DRAIN_PIPE = 2;  // scheduler output to DFI command register
  // Cycles from the withdrawal of dfi_ctrlupd_req until ctl_ack_r shows the acknowledge of the
  // cycle after it: a PHY may raise the acknowledge in the cycle of a withdrawal at the
  // timeout (it answers the request it saw before), or one cycle later through an input
  // register.
  localparam logic [1:0] END_SEEN = 2'd2;

  typedef enum logic [2:0] {
    U_IDLE = 3'd0,
    U_PHY_DRAIN = 3'd1,  // PHY update: waiting for the safe point
    U_PHY_PREA = 3'd2,  // PHY update: precharging every rank
    U_PHY_ACK = 3'd3,  // PHY update: acknowledged, until the request drops
    U_CTL_DRAIN = 3'd4,  // controller update: waiting for the idle point
    U_CTL_REQ = 3'd5,  // controller update: request until acknowledge
    U_CTL_END = 3'd6  // controller update: request withdrawn, until acknowledge drops
  } upd_state_e;

  upd_state_e         state_r;
  upd_state_e         state_nxt;
  logic               phy_req_r;
  logic [1:0]         phy_type_r;
  logic               ctl_ack_r;
  logic [TIM_W-3:0]   drain_ph_r;  // drain time in phases / 4
  logic [DRAIN_W-1:0] drain_cyc_r;
  logic [DRAIN_W-1:0] idle_cnt_r;
  logic [DRAIN_W-1:0] idle_cnt_nxt;
  logic               safe;
  logic [31:0]        intv_cnt_r;
  logic [31:0]        intv_cnt_nxt;
  logic               ctl_pend_r;
  logic               ctl_pend_nxt;
  logic               ctl_start;
  logic [1:0]         end_cnt_r;   // cycles in U_CTL_END, saturating

  // verilator lint_off UNUSEDSIGNAL
  // (the two low bits of the sum are rounded off: one more cycle is added below)
  function automatic logic [TIM_W-3:0] drain_phases(
      input logic [TIM_W-1:0] rden, input logic [TIM_W-1:0] rdlat, input logic [TIM_W-1:0] wrlat);
    logic [TIM_W-1:0] ph;
    if ((rden + rdlat) > wrlat) begin
      ph = rden + rdlat + TIM_W'(DRAIN_PH_EXTRA);
    end else begin
      ph = wrlat + TIM_W'(DRAIN_PH_EXTRA);
    end
    return ph[TIM_W-1:2];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Drain time from the programmed DFI latencies (static configuration, two register stages:
  // the compare and the add are not in one cycle).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_ph_r  <= '0;
      drain_cyc_r <= '1;
    end else begin
      drain_ph_r <= drain_phases(i_dfi.trddata_en, i_dfi.tphy_rdlat, i_dfi.tphy_wrlat);
      if (drain_ph_r > (TIM_W - 2)'((1 << DRAIN_W) - 1 - DRAIN_PIPE - 1)) begin
        drain_cyc_r <= '1;
      end else begin
        drain_cyc_r <= DRAIN_W'(drain_ph_r) + DRAIN_W'(DRAIN_PIPE + 1);
      end
    end
  end

  // Cycles since the last column command, saturating.
  always_comb begin
    if (i_col_valid) begin
      idle_cnt_nxt = '0;
    end else if (idle_cnt_r != '1) begin
      idle_cnt_nxt = idle_cnt_r + 1'b1;
    end else begin
      idle_cnt_nxt = idle_cnt_r;
    end
  end
  assign safe = (idle_cnt_r >= drain_cyc_r) && !i_col_valid;

  // Controller update requests: interval counter and self-refresh exits.
  always_comb begin
    intv_cnt_nxt = intv_cnt_r;
    ctl_pend_nxt = ctl_pend_r;
    if (!i_enable || (i_ctrlupd_interval == '0)) begin
      intv_cnt_nxt = '0;
    end else if (intv_cnt_r >= i_ctrlupd_interval - 1'b1) begin
      intv_cnt_nxt = '0;
      ctl_pend_nxt = 1'b1;
    end else begin
      intv_cnt_nxt = intv_cnt_r + 1'b1;
    end
    if (i_enable && i_upd_srx && i_row_srx) begin
      ctl_pend_nxt = 1'b1;
    end
    if (ctl_start) begin
      ctl_pend_nxt = 1'b0;
    end
    if (!i_enable) begin
      ctl_pend_nxt = 1'b0;
    end
  end

  // Update state
  always_comb begin
    state_nxt = state_r;
    ctl_start = 1'b0;
    unique case (state_r)
      U_IDLE: begin
        if (i_enable && phy_req_r) begin
          state_nxt = U_PHY_DRAIN;
        end else if (i_enable && ctl_pend_r) begin
          state_nxt = U_CTL_DRAIN;
          ctl_start = 1'b1;
        end
      end
      U_PHY_DRAIN: begin
        if (!phy_req_r) begin
          state_nxt = U_IDLE;  // request withdrawn before the acknowledge
        end else if (safe) begin
          state_nxt = i_prea_type[phy_type_r] ? U_PHY_PREA : U_PHY_ACK;
        end
      end
      U_PHY_PREA: begin
        if (i_prea_done) begin
          state_nxt = U_PHY_ACK;
        end
      end
      U_PHY_ACK: begin
        if (!phy_req_r) begin
          state_nxt = U_IDLE;
        end
      end
      U_CTL_DRAIN: begin
        if (safe) begin
          state_nxt = U_CTL_REQ;
        end
      end
      U_CTL_REQ: begin
        if (ctl_ack_r || i_ctrlupd_tmo) begin
          state_nxt = U_CTL_END;
        end
      end
      U_CTL_END: begin
        if (!ctl_ack_r && (end_cnt_r >= END_SEEN)) begin
          state_nxt = U_IDLE;
        end
      end
      default: state_nxt = U_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= U_IDLE;
      phy_req_r  <= 1'b0;
      phy_type_r <= '0;
      ctl_ack_r  <= 1'b0;
      idle_cnt_r <= '0;
      intv_cnt_r <= '0;
      ctl_pend_r <= 1'b0;
      end_cnt_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r != U_CTL_END) begin
        end_cnt_r <= '0;
      end else if (end_cnt_r != '1) begin
        end_cnt_r <= end_cnt_r + 1'b1;
      end
      phy_req_r  <= i_dfi_phyupd_req;
      ctl_ack_r  <= i_dfi_ctrlupd_ack;
      idle_cnt_r <= idle_cnt_nxt;
      intv_cnt_r <= intv_cnt_nxt;
      ctl_pend_r <= ctl_pend_nxt;
      if (state_r == U_IDLE) begin
        phy_type_r <= i_dfi_phyupd_type;
      end
    end
  end

  assign o_dfi_phyupd_ack  = (state_r == U_PHY_ACK);
  assign o_dfi_ctrlupd_req = (state_r == U_CTL_REQ);
  assign o_prea_req        = (state_r == U_PHY_PREA);
  assign o_hold            = (state_r != U_IDLE);
  assign o_safe            = safe;
  assign o_phyupd_active   = (state_r == U_PHY_ACK);
  assign o_ctrlupd_active  = (state_r == U_CTL_REQ) || (state_r == U_CTL_END);

`ifndef SYNTHESIS
  // The acknowledge rises only for a request, issue is held while it is given, and it drops
  // in the cycle after the request is seen low.
  a_ack_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_dfi_phyupd_ack) |-> phy_req_r);
  a_ack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dfi_phyupd_ack |-> o_hold);
  a_ack_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dfi_phyupd_ack && !phy_req_r) |=> !o_dfi_phyupd_ack);
  // The two updates never overlap.
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_dfi_phyupd_ack && o_dfi_ctrlupd_req));
  // No column command while an update holds the bus.
  a_no_col_in_upd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dfi_phyupd_ack || o_dfi_ctrlupd_req) |-> !i_col_valid);
`endif

endmodule
