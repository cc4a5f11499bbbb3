// ard_refresh_rank: refresh, ZQ and power state of one rank.
// Function: the refresh debt in REFs of the mode (+1 per interval, -1 per REF), intervals
// since the last REF, pending software REF / ZQCS, the idle timer, the power state (active,
// precharge power-down, self-refresh) and the one maintenance command asked for next. While
// active: urgent REF (debt at the postponement limit, or 8 intervals without REF), after SRX
// the extra REFs of 2x / 4x (also when a recovery left the REF count uncertain), the
// postponed REFs and the ZQ (ACT and column commands blocked until that ZQ and tXSDLL),
// quiesce close (PREA or SRE), software REF, ZQCS, self-refresh entry (one REF after an SRX
// first), idle REF (postponed, then pulled in), power-down entry. Power-down: postponed REFs
// wait; a queue entry, urgent REF, ZQ, software or self-refresh request wakes the rank.
// Self-refresh: debt and interval count stand still; a queue entry wakes the rank unless
// software or a quiesce holds it. A pending mode change: the rank wakes, restarts an uncertain
// REF count of 2x / 4x by SRE and SRX (recovery), pays its postponed REFs and a pending
// software REF, completes its REF count of the mode (multiple of 2 / 4), holds its REFs with
// the other ranks (i_mode_hold), and converts debt and interval count when the new mode is
// applied (i_apply), elapsed part of the interval included.
// Latency: o_req / o_cmd registered, in the cycle after the condition; state after i_ack.
// Handshakes: until taken (i_hold) the request follows its condition; once taken, o_req and
// o_cmd are held until i_ack (a pulse), o_req low in the cycle after. Exits (PDX, SRX) only
// while i_exit_ok (the DFI low-power handshake is off).
module ard_refresh_rank
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_refresh_regs_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // Settings
  input  ref_cfg_t             i_cfg,
  input  logic                 i_rank_en,      // rank populated
  input  logic [TIM_W-1:0]     i_rfc_cyc,      // tRFC of the mode, in cycles
  input  logic [TIM_W-1:0]     i_zq_cyc,       // tZQCS, in cycles
  input  logic [TIM_W-1:0]     i_zql_cyc,      // tZQCL, in cycles
  input  logic [TIM_W-1:0]     i_xsdll_cyc,    // tXSDLL, in cycles
  input  logic                 i_mode_pend,    // REF_CTRL asks for another mode
  input  logic                 i_mode_hold,    // every rank ready: no REF until it is applied
  // Mode change, in the cycle it is applied (ard_refresh): the new mode, a tick of the old mode
  // that falls in this cycle, whole intervals of the new mode already elapsed in the current
  // interval of the old one (to a finer mode), and the stagger lead of the rank's intervals
  // in whole intervals of the old and the new mode
  input  logic                 i_apply,
  input  logic [1:0]           i_new_shift,    // 0 1x, 1 2x, 2 4x
  input  logic                 i_apply_tick,
  input  logic [1:0]           i_apply_elapsed,
  input  logic [1:0]           i_lead_old,
  input  logic [1:0]           i_lead_new,
  output logic [1:0]           o_apply_rem,    // to a coarser mode: owed part not converted
  // Events
  input  logic                 i_tick,         // one refresh interval of this rank elapsed
  input  logic                 i_zq_due,       // periodic ZQCS interval elapsed
  input  logic                 i_sw_ref,       // software REF (pulse)
  input  logic                 i_sw_zq,        // software ZQCS (pulse)
  input  logic                 i_ref_unsure,   // pulse: the REF count of the mode is uncertain
  input  logic                 i_occupied,     // the rank has queue entries (registered)
  input  logic                 i_sr_hold,      // software self-refresh request (level)
  input  logic                 i_q_close,      // quiesce: close the banks
  input  logic                 i_q_sr,         // quiesce: enter and hold self-refresh
  input  logic                 i_exit_ok,      // low-power handshake allows PDX / SRX
  // Maintenance request
  output logic                 o_req,
  output cmd_e                 o_cmd,
  output logic                 o_urgent,
  input  logic                 i_hold,         // the request is taken (held until i_ack)
  input  logic                 i_ack,
  // State for the low-power handshake and quiesce
  output logic                 o_lp,           // in power-down or self-refresh, no exit asked
  output logic                 o_sr,           // as o_lp, in self-refresh
  output logic                 o_wake,         // in power-down or self-refresh, exit wanted
  output logic                 o_closed,       // quiesce: banks closed (or self-refresh)
  output logic                 o_cke,          // CKE level from this unit
  output logic                 o_post_srx,     // out of self-refresh: before its ZQ or tXSDLL
  output logic                 o_mode_ready,   // mode change: REF count aligned, nothing owed
  // Status
  output logic [31:0]          o_state_reg,
  output logic [23:0]          o_idle_cnt,
  output logic [31:0]          o_ref_cnt,
  output logic [15:0]          o_busy_cnt,
  output logic [15:0]          o_sr_cnt
);

  // The debt is counted in REFs of the mode: DDR4 allows 8 postponed and 8 pulled in at 1x, 16 at
  // 2x and 32 at 4x (the same refresh time); a conversion at a mode change adds at most one.
  localparam int unsigned DEBT_W = 7;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned GRP_W = 2;  // REFs since the last SRX or mode change, modulo 4
  localparam int unsigned EXTRA_W = 3;  // extra REFs after SRX, 0..4
  localparam logic signed [DEBT_W-1:0] DEBT_LIMIT = 7'sd8;  // DDR4 at 1x: at most 8 either way
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = 7'sd60;  // saturation (refresh disabled)
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = -7'sd40;
  localparam logic [GAP_W-1:0] GAP_URGENT_1X = 6'd8;  // 9 x tREFI between two REFs at most
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam logic [3:0] GAP_REG_MAX = '1;
  localparam logic [23:0] IDLE_MAX = '1;
  localparam logic [1:0] SHIFT_2X = 2'd1;
  localparam logic [1:0] SHIFT_4X = 2'd2;

  // Debt at a mode change. The rank's intervals lead the DRAM's by its stagger; `lead` is that
  // lead in whole intervals of a mode, which the debt leaves out (a stagger longer than an
  // interval of a finer mode would otherwise count up to three intervals that the DRAM has not
  // yet begun). In the rank's own intervals (debt + lead) the conversion is exact: to a finer
  // mode times 2 or 4 plus the intervals of the new mode already elapsed in the current one; to
  // a coarser mode rounded down, the remainder (o_apply_rem) moves the next tick earlier.
  function automatic logic signed [DEBT_W+2:0] own_debt(input logic signed [DEBT_W-1:0] d,
                                                        input logic tick, input logic [1:0] lead);
    return (DEBT_W + 3)'(d) + $signed({(DEBT_W + 2)'(0), tick}) + $signed({(DEBT_W + 1)'(0), lead});
  endfunction

  function automatic logic signed [DEBT_W-1:0] convert_debt(
      input logic signed [DEBT_W+2:0] own, input logic [1:0] from_shift, input logic [1:0] to_shift,
      input logic [1:0] elapsed, input logic [1:0] lead_new);
    logic signed [DEBT_W+2:0] w;
    w = own;
    if (to_shift > from_shift) begin
      w = (w <<< (to_shift - from_shift)) + $signed({(DEBT_W + 1)'(0), elapsed});
    end else if (to_shift < from_shift) begin
      w = w >>> (from_shift - to_shift);
    end
    w = w - $signed({(DEBT_W + 1)'(0), lead_new});
    if (w > (DEBT_W + 3)'(DEBT_MAX)) begin
      w = (DEBT_W + 3)'(DEBT_MAX);
    end else if (w < (DEBT_W + 3)'(DEBT_MIN)) begin
      w = (DEBT_W + 3)'(DEBT_MIN);
    end
    return DEBT_W'(w);
  endfunction

  // Intervals since the last REF in intervals of another mode (elapsed intervals of the new
  // mode included; to a coarser mode rounded up), saturating.
  function automatic logic [GAP_W-1:0] rescale_gap(
      input logic [GAP_W-1:0] g, input logic [1:0] from_shift, input logic [1:0] to_shift,
      input logic [1:0] elapsed);
    logic [GAP_W+1:0] w;
    w = {2'b00, g};
    if (to_shift > from_shift) begin
      w = (w << (to_shift - from_shift)) + (GAP_W + 2)'(elapsed);
    end else if (to_shift < from_shift) begin
      w = (w + ((GAP_W + 2)'(1) << (from_shift - to_shift)) - (GAP_W + 2)'(1)) >>
          (from_shift - to_shift);
    end
    return (w > (GAP_W + 2)'(GAP_MAX)) ? GAP_MAX : GAP_W'(w);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  ref_pwr_e                   pwr_r;
  ref_pwr_e                   pwr_nxt;
  logic signed [DEBT_W-1:0]   debt_r;
  logic signed [DEBT_W-1:0]   debt_nxt;
  logic [GAP_W-1:0]           gap_r;
  logic [GAP_W-1:0]           gap_nxt;
  logic                       req_r;
  logic                       req_nxt;
  cmd_e                       cmd_r;
  cmd_e                       cmd_nxt;
  logic                       sw_ref_r;
  logic                       sw_ref_nxt;
  logic                       zq_pend_r;
  logic                       zq_pend_nxt;
  logic                       srx_zq_r;
  logic                       srx_zq_nxt;
  logic                       srx_pay_r;       // pay the debt before anything else
  logic                       srx_pay_nxt;
  logic [EXTRA_W-1:0]         extra_r;         // extra REFs of 2x / 4x after SRX, not in the debt
  logic [EXTRA_W-1:0]         extra_nxt;
  logic [GRP_W-1:0]           grp_r;           // REFs since the last SRX or mode change, mod 4
  logic [GRP_W-1:0]           grp_nxt;
  logic                       unsure_r;        // grp_r may not be the DRAM's count (recovery)
  logic                       unsure_nxt;
  logic                       srx_ref_r;       // SRX since the last REF: no SRE before a REF
  logic                       srx_ref_nxt;
  logic [TIM_W-1:0]           dll_r;           // cycles of tXSDLL left after SRX
  logic [TIM_W-1:0]           dll_nxt;
  logic [1:0]                 shift_r;         // mode the debt and the interval count are in
  logic                       apply_tick;      // a tick of the old mode in the apply cycle
  logic signed [DEBT_W+2:0]   apply_own;       // debt in the rank's own intervals, old mode
  logic                       grp_open;        // REF count of the mode not a multiple of 2 / 4
  logic                       grp_unsure;      // REF count of 2x / 4x uncertain (recovery)
  logic                       sr_restart;      // mode change: SRE and SRX still needed
  logic                       align_ref;       // mode change: a REF still needed
  logic                       closed_r;
  logic                       closed_nxt;
  logic [23:0]                idle_r;
  logic [23:0]                idle_nxt;
  logic [15:0]                busy_r;
  logic [15:0]                busy_nxt;
  logic [31:0]                ref_cnt_r;
  logic [15:0]                sr_cnt_r;
  logic                       cke_r;

  // Limits of the mode, clamped to the standard's (8, 16, 32)
  logic signed [DEBT_W-1:0]   mode_max;
  logic [GAP_W-1:0]           gap_urgent;
  logic [5:0]                 post_cfg;
  logic [5:0]                 pull_cfg;
  logic signed [DEBT_W-1:0]   post_lim;
  logic signed [DEBT_W-1:0]   pull_lim;
  logic                       urgent_ref;
  logic                       can_pull;
  logic                       idle_ref;
  logic                       idle_pd;
  logic                       idle_sr;
  logic                       sr_want;
  logic                       exit_cmd_r;      // the held request is PDX or SRX
  logic                       wake;
  logic                       ack_ref;

  always_comb begin : c_limits
    // DDR4: at most 8 REFs of 1x, 16 of 2x, 32 of 4x postponed or pulled in, and at most 9, 17
    // or 33 intervals of the mode between two REFs.
    mode_max   = DEBT_LIMIT <<< shift_r;
    gap_urgent = GAP_URGENT_1X << shift_r;
    unique case (shift_r)
      SHIFT_2X: begin
        post_cfg = {1'b0, i_cfg.ref_postpone_2x};
        pull_cfg = {1'b0, i_cfg.ref_pullin_2x};
      end
      SHIFT_4X: begin
        post_cfg = i_cfg.ref_postpone_4x;
        pull_cfg = i_cfg.ref_pullin_4x;
      end
      default: begin
        post_cfg = {2'b00, i_cfg.ref_postpone_max};
        pull_cfg = {2'b00, i_cfg.ref_pullin_max};
      end
    endcase
    post_lim   = ($signed({1'b0, post_cfg}) > mode_max) ? mode_max : $signed({1'b0, post_cfg});
    pull_lim   = ($signed({1'b0, pull_cfg}) > mode_max) ? mode_max : $signed({1'b0, pull_cfg});
    // The REF of the interval bound never passes the pull-in limit: the debt rises with every
    // interval since the last REF, so a rank at the limit has had a REF within the last few
    // intervals; only the rounding of the interval count at mode changes (up, so that the
    // bound is never missed) can make the count claim otherwise.
    urgent_ref = i_cfg.ref_en &&
        ((debt_r >= post_lim) || ((gap_r >= gap_urgent) && (debt_r > -mode_max)));
    can_pull   = debt_r > -pull_lim;
    idle_ref   = !i_occupied && (idle_r >= 24'(i_cfg.ref_idle));
    idle_pd    = !i_occupied && (i_cfg.pd_idle != '0) && (idle_r >= 24'(i_cfg.pd_idle));
    idle_sr    = !i_occupied && (i_cfg.sr_idle != '0) && (idle_r >= i_cfg.sr_idle);
    // The idle timer asks for no self-refresh while a quiesce closes the ranks (as for the
    // power-down entry): without quiesce_sr only REF and ZQCS may follow the close. A rank
    // already in self-refresh stays there (its exit below still looks at idle_sr alone).
    sr_want    = i_sr_hold || i_q_sr || (idle_sr && !i_q_close);
    exit_cmd_r = req_r && ((cmd_r == CMD_PDX) || (cmd_r == CMD_SRX));
    grp_open   = ((shift_r == SHIFT_2X) && grp_r[0]) || ((shift_r == SHIFT_4X) && (grp_r != '0));
    // After a recovery that re-issued a REF of the rank the DRAM's count is grp_r or one more
    // (i_ref_unsure), so no number of REFs aligns it for a mode change; a self-refresh exit
    // restarts it, and the extra REFs that follow it complete the DRAM's count in either case.
    grp_unsure = (unsure_r || i_ref_unsure) && (shift_r != '0);
    sr_restart = i_mode_pend && grp_unsure;
    align_ref  = i_mode_pend && (grp_open || (debt_r > 7'sd0));
  end

  // Wake-up need in power-down and self-refresh
  always_comb begin : c_wake
    wake = 1'b0;
    if (pwr_r == PWR_PD) begin
      wake = i_occupied || urgent_ref || sw_ref_r || zq_pend_r || sr_want || i_mode_pend;
    end else if (pwr_r == PWR_SR) begin
      wake = !i_sr_hold && !i_q_sr && (i_occupied || !idle_sr || i_mode_pend);
    end
    wake = wake && i_rank_en;
  end

  // ---------------------------------------------------------------------------------------------
  // Next request (only while none is held)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : c_request
    logic quiet;  // no REF/ZQ busy time left: non-urgent commands may start
    quiet   = (busy_r == '0);
    req_nxt = req_r && !i_ack;
    cmd_nxt = cmd_r;
    if (!(req_r && i_hold) && i_rank_en) begin
      req_nxt = 1'b1;
      unique case (pwr_r)
        PWR_PD: begin
          cmd_nxt = CMD_PDX;
          req_nxt = wake && i_exit_ok;
        end
        PWR_SR: begin
          cmd_nxt = CMD_SRX;
          req_nxt = wake && i_exit_ok;
        end
        default: begin
          if (i_mode_hold) begin
            // The devices' MR3 is being written: no REF (the REF count at the MRS is aligned),
            // no low-power entry.
            req_nxt = 1'b0;
          end else if (urgent_ref || (extra_r != '0)) begin
            cmd_nxt = CMD_REF;
          end else if (srx_pay_r && (debt_r > 7'sd0)) begin
            cmd_nxt = CMD_REF;
          end else if (srx_zq_r) begin
            cmd_nxt = i_cfg.zq_srx_long ? CMD_ZQCL : CMD_ZQCS;
          end else if (sr_restart && srx_ref_r) begin
            // DDR4: at least one REF between a self-refresh exit and the next entry.
            cmd_nxt = CMD_REF;
            req_nxt = can_pull;
          end else if (sr_restart) begin
            // The pending mode change wakes the rank at once (c_wake); the SRX clears the
            // uncertainty and asks for the extra REFs of the mode.
            cmd_nxt = CMD_SRE;
          end else if (align_ref) begin
            // Pays the postponed REFs and completes the count of the mode; at the pull-in limit
            // the next REF waits for the next interval (at most 3 intervals of 4x). An aligning
            // REF also serves a pending software REF.
            cmd_nxt = CMD_REF;
            req_nxt = can_pull || (debt_r > 7'sd0);
          end else if (i_mode_pend && sw_ref_r) begin
            // A software REF still pending with the count aligned: issued as outside a change
            // (at the pull-in limit it waits for the next interval), then the count is completed
            // again; the rank is not ready while it is pending.
            cmd_nxt = CMD_REF;
            req_nxt = quiet && can_pull;
          end else if (i_mode_pend) begin
            req_nxt = 1'b0;
          end else if (i_q_close && !closed_r && !i_occupied && !(i_q_sr && srx_ref_r)) begin
            cmd_nxt = i_q_sr ? CMD_SRE : CMD_PREA;
          end else if ((sr_want || (i_q_close && i_q_sr)) && !i_occupied && srx_ref_r) begin
            // DDR4: at least one REF between a self-refresh exit and the next entry.
            cmd_nxt = CMD_REF;
            req_nxt = can_pull;
          end else if (!quiet) begin
            req_nxt = 1'b0;
          end else if (sw_ref_r && can_pull) begin
            cmd_nxt = CMD_REF;
          end else if (zq_pend_r) begin
            cmd_nxt = CMD_ZQCS;
          end else if (sr_want && !i_occupied) begin
            cmd_nxt = CMD_SRE;
          end else if (idle_ref && i_cfg.ref_en && can_pull) begin
            cmd_nxt = CMD_REF;
          end else if (idle_pd && !i_q_close) begin
            cmd_nxt = CMD_PDE;
          end else begin
            req_nxt = 1'b0;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Effects of an acknowledged command, refresh intervals and timers
  // ---------------------------------------------------------------------------------------------
  assign ack_ref = i_ack && (cmd_r == CMD_REF);

  always_comb begin : c_power
    pwr_nxt     = pwr_r;
    srx_zq_nxt  = srx_zq_r;
    srx_pay_nxt = srx_pay_r && (debt_r > 7'sd0);
    srx_ref_nxt = srx_ref_r && !ack_ref;
    dll_nxt     = (dll_r != '0) ? dll_r - 1'b1 : '0;
    if (i_ack) begin
      unique case (cmd_r)
        CMD_PDE: pwr_nxt = PWR_PD;
        CMD_SRE: pwr_nxt = PWR_SR;
        CMD_PDX: pwr_nxt = PWR_ACTIVE;
        CMD_SRX: begin
          pwr_nxt     = PWR_ACTIVE;
          srx_zq_nxt  = 1'b1;
          srx_pay_nxt = 1'b1;
          srx_ref_nxt = 1'b1;
          dll_nxt     = i_xsdll_cyc;
        end
        CMD_ZQCS, CMD_ZQCL: srx_zq_nxt = 1'b0;
        default: ;
      endcase
    end
  end

  // An acknowledged REF pays an extra REF after SRX first (not counted in the debt), else one
  // of the debt.
  always_comb begin : c_debt
    logic tick_en;
    logic pay;
    // With refresh disabled (ref_en) the debt keeps counting the intervals that pass, up to
    // one beyond the postponement limit (the DRAM's retention is then no longer ensured).
    tick_en  = i_tick && (pwr_r != PWR_SR) && i_rank_en &&
               (i_cfg.ref_en || (debt_r <= mode_max));
    pay      = ack_ref && (extra_r == '0);
    debt_nxt = debt_r;
    if (i_apply && i_rank_en) begin
      debt_nxt = convert_debt(apply_own, shift_r, i_new_shift, i_apply_elapsed, i_lead_new);
    end else if (tick_en && !pay && (debt_r < DEBT_MAX)) begin
      debt_nxt = debt_r + 7'sd1;
    end else if (pay && !tick_en) begin
      debt_nxt = debt_r - 7'sd1;
    end
    gap_nxt = gap_r;
    if (i_apply && i_rank_en) begin
      gap_nxt = rescale_gap(gap_r + GAP_W'(apply_tick), shift_r, i_new_shift, i_apply_elapsed);
    end else if (ack_ref || (i_ack && (cmd_r == CMD_SRX))) begin
      gap_nxt = '0;
    end else if (tick_en && (gap_r != '1)) begin
      gap_nxt = gap_r + 1'b1;
    end
  end

  // JEDEC DDR4 fine granularity refresh, self-refresh entry and exit: in 2x (4x) mode a REF
  // count since the last SRX or mode change that is not a multiple of 2 (4) at SRE asks for
  // 2 (4) extra REFs of the mode after the exit, outside the average refresh interval. The
  // count is that of the acknowledged REFs; a recovery of the command integrity monitor
  // re-issues a REF of its alert window through its own requester, and the DRAM may have
  // executed the first one as well (i_ref_unsure): until the count restarts it is uncertain,
  // and the exit is followed by the extra REFs, as for a count that is not a multiple; a mode
  // change first restarts it by SRE and SRX (c_request).
  // Mode change: the old mode's ticks of this cycle (the registered one and the counter's own)
  // are counted before the conversion. A REF is never acknowledged in this cycle (the ranks
  // hold their REFs until the mode is applied).
  always_comb begin : c_apply
    apply_tick  = (i_tick || i_apply_tick) && i_rank_en && (i_cfg.ref_en || (debt_r <= mode_max));
    apply_own   = own_debt(debt_r, apply_tick, i_lead_old);
    o_apply_rem = '0;
    if (i_new_shift < shift_r) begin
      o_apply_rem = (shift_r - i_new_shift == 2'd1) ? {1'b0, apply_own[0]} : apply_own[1:0];
    end
  end

  always_comb begin : c_group
    logic unsure;
    unsure     = unsure_r || i_ref_unsure;
    grp_nxt    = grp_r;
    extra_nxt  = extra_r;
    unsure_nxt = unsure;
    if (i_apply) begin
      grp_nxt    = '0;
      unsure_nxt = 1'b0;
    end else if (ack_ref) begin
      grp_nxt = grp_r + 1'b1;
    end
    if (ack_ref && (extra_r != '0)) begin
      extra_nxt = extra_r - 1'b1;
    end
    if (i_ack && (cmd_r == CMD_SRX)) begin
      grp_nxt    = '0;
      unsure_nxt = 1'b0;
      if ((shift_r == SHIFT_2X) && (grp_r[0] || unsure)) begin
        extra_nxt = EXTRA_W'(2);
      end else if ((shift_r == SHIFT_4X) && ((grp_r != '0) || unsure)) begin
        extra_nxt = EXTRA_W'(4);
      end else begin
        extra_nxt = '0;
      end
    end
  end

  always_comb begin : c_pending
    sw_ref_nxt  = (sw_ref_r || i_sw_ref) && !ack_ref;
    zq_pend_nxt = zq_pend_r || i_sw_zq || (i_zq_due && i_cfg.zq_en);
    if (i_ack && ((cmd_r == CMD_ZQCS) || (cmd_r == CMD_ZQCL) || (cmd_r == CMD_SRX))) begin
      zq_pend_nxt = i_sw_zq;  // a ZQ after self-refresh exit follows anyway
    end
    closed_nxt = i_q_close && (closed_r || (i_ack && ((cmd_r == CMD_PREA) || (cmd_r == CMD_SRE))));
  end

  always_comb begin : c_timers
    idle_nxt = i_occupied ? '0 : ((idle_r == IDLE_MAX) ? idle_r : idle_r + 1'b1);
    busy_nxt = (busy_r != '0) ? busy_r - 1'b1 : '0;
    if (i_ack) begin
      unique case (cmd_r)
        CMD_REF:  busy_nxt = i_rfc_cyc;
        CMD_ZQCS: busy_nxt = i_zq_cyc;
        CMD_ZQCL: busy_nxt = i_zql_cyc;
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwr_r     <= PWR_ACTIVE;
      debt_r    <= '0;
      gap_r     <= '0;
      req_r     <= 1'b0;
      cmd_r     <= CMD_NOP;
      sw_ref_r  <= 1'b0;
      zq_pend_r <= 1'b0;
      srx_zq_r  <= 1'b0;
      srx_pay_r <= 1'b0;
      extra_r   <= '0;
      grp_r     <= '0;
      unsure_r  <= 1'b0;
      srx_ref_r <= 1'b0;
      dll_r     <= '0;
      shift_r   <= '0;
      closed_r  <= 1'b0;
      idle_r    <= '0;
      busy_r    <= '0;
      ref_cnt_r <= '0;
      sr_cnt_r  <= '0;
      cke_r     <= 1'b1;
    end else begin
      pwr_r     <= pwr_nxt;
      debt_r    <= debt_nxt;
      gap_r     <= gap_nxt;
      req_r     <= req_nxt;
      cmd_r     <= cmd_nxt;
      sw_ref_r  <= sw_ref_nxt;
      zq_pend_r <= zq_pend_nxt;
      srx_zq_r  <= srx_zq_nxt;
      srx_pay_r <= srx_pay_nxt;
      extra_r   <= extra_nxt;
      grp_r     <= grp_nxt;
      unsure_r  <= unsure_nxt;
      srx_ref_r <= srx_ref_nxt;
      dll_r     <= dll_nxt;
      if (i_apply) begin
        shift_r <= i_new_shift;
      end
      closed_r  <= closed_nxt;
      idle_r    <= idle_nxt;
      busy_r    <= busy_nxt;
      if (ack_ref) begin
        ref_cnt_r <= ref_cnt_r + 1'b1;
      end
      if (i_ack && (cmd_r == CMD_SRE)) begin
        sr_cnt_r <= sr_cnt_r + 1'b1;
      end
      // CKE from this unit: low in power-down and self-refresh until an exit is requested (the
      // DFI command stage moves CKE on the command's own phase; this level only holds it low).
      cke_r <= (pwr_r == PWR_ACTIVE) || exit_cmd_r;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign o_req      = req_r;
  assign o_cmd      = cmd_r;
  assign o_urgent   = req_r && (cmd_r == CMD_REF) && urgent_ref;
  assign o_lp       = !i_rank_en || ((pwr_r != PWR_ACTIVE) && !exit_cmd_r);
  assign o_sr       = !i_rank_en || ((pwr_r == PWR_SR) && !exit_cmd_r);
  assign o_wake     = wake;
  assign o_post_srx = srx_zq_r || (dll_r != '0);
  // Ready for the MR3 write: active, the REF count certain, nothing owed or asked for that would
  // issue a REF, neither the request held now nor the one loaded at this edge (a REF raised in
  // the cycle in which the hold starts would reach the bus in the hold, counted in the old mode).
  assign o_mode_ready = !i_rank_en || ((pwr_r == PWR_ACTIVE) && !align_ref && !srx_zq_r &&
                                       !grp_unsure && (extra_r == '0) && !sw_ref_r &&
                                       !(req_r && (cmd_r == CMD_REF)) &&
                                       !(req_nxt && (cmd_nxt == CMD_REF)));
  assign o_closed   = !i_rank_en || (i_q_sr ? (pwr_r == PWR_SR) :
                                      (closed_r || (pwr_r != PWR_ACTIVE)));
  assign o_cke      = cke_r;
  assign o_idle_cnt = idle_r;
  assign o_ref_cnt  = ref_cnt_r;
  assign o_busy_cnt = busy_r;
  assign o_sr_cnt   = sr_cnt_r;

  always_comb begin : c_state_reg
    o_state_reg = '0;
    o_state_reg[REF_RS_PWR_LSB+:2]     = pwr_r;
    o_state_reg[REF_RS_REQ_BIT]        = req_r;
    o_state_reg[REF_RS_CMD_LSB+:4]     = cmd_r;
    o_state_reg[REF_RS_DEBT_LSB+:DEBT_W] = debt_r;
    o_state_reg[REF_RS_GAP_LSB+:4]     = (gap_r > GAP_W'(GAP_REG_MAX)) ? GAP_REG_MAX : gap_r[3:0];
    o_state_reg[REF_RS_URGENT_BIT]     = o_urgent;
    o_state_reg[REF_RS_ZQ_PEND_BIT]    = zq_pend_r;
    o_state_reg[REF_RS_SRX_ZQ_BIT]     = srx_zq_r;
    o_state_reg[REF_RS_SW_REF_BIT]     = sw_ref_r;
    o_state_reg[REF_RS_CLOSED_BIT]     = closed_r;
    o_state_reg[REF_RS_GRP_LSB+:GRP_W] = grp_r;
    o_state_reg[REF_RS_EXTRA_LSB+:EXTRA_W] = extra_r;
    o_state_reg[REF_RS_SRX_REF_BIT]    = srx_ref_r;
    o_state_reg[REF_RS_DLL_BIT]        = (dll_r != '0);
  end

  // verilator lint_off UNUSEDSIGNAL
  // (the other settings are used by ard_refresh and its other submodules)
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.fgr_mode, i_cfg.temp_2x, i_cfg.sr_clk_dis, i_cfg.lp_pd_en,
                        i_cfg.lp_sr_en, i_cfg.quiesce_sr, i_cfg.zq_interval, i_cfg.rfc2,
                        i_cfg.rfc4, i_cfg.lp_wakeup_pd, i_cfg.lp_wakeup_sr, i_cfg.lp_tmo,
                        i_cfg.quiesce_tmo, i_cfg.xsdll};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // A taken request (i_hold) is held until its acknowledge and dropped in the cycle after; before
  // it is taken it follows its condition (see the header).
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req && i_hold && !i_ack) |=> (o_req && $stable(
      o_cmd
  )));
  a_req_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |=> !o_req);
  a_ack_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> (o_req && i_hold));
  // The debt register's range (the standard's limits of 4x and a conversion's rounding).
  a_debt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (debt_r <= DEBT_MAX) && (debt_r >= DEBT_MIN));
  // DDR4 pull-in limit of the mode (8, 16 or 32 REFs beyond the regular one): no REF that
  // counts in the debt is acknowledged at the limit (dv/formal/ard_refresh_rank_props.sv
  // proves it).
  a_pull_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (ack_ref && (extra_r == '0)) |-> (debt_r > -mode_max));
  // Outside a mode change the debt stays within the mode's limits once it is inside them.
  a_debt_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!i_apply && !i_mode_pend && i_cfg.ref_en && (gap_r < gap_urgent) &&
                    (debt_r <= mode_max + 7'sd1) && (debt_r >= -mode_max))
                   |=> (debt_r <= mode_max + 7'sd1) && (debt_r >= -mode_max));
  // No REF is acknowledged while the ranks hold for the MR3 write.
  a_mode_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mode_hold |-> !ack_ref);
  // At most 4 extra REFs after SRX.
  a_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) extra_r <= EXTRA_W'(4));
  // Only the exit is requested in power-down or self-refresh.
  a_lp_exit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_req && (pwr_r != PWR_ACTIVE)) |-> exit_cmd_r);
`endif

endmodule
