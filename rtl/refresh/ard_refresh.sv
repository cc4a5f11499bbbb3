// ard_refresh: refresh and power manager.
// Function: one refresh interval counter per rank (tREFI of the applied mode: /2 in 2x, /4 in
// 4x fine-granularity refresh, /2 again at high temperature), started a quarter (two ranks:
// half) of the interval apart and standing still while its rank is in self-refresh; the
// periodic ZQCS timer; per-rank queue occupancy (registered OR over the entries' valid and
// rank); per rank the debt, ZQ and power state (ard_refresh_rank); the refresh mode change
// (pending, hold while software writes MR3 once every rank is ready, the monitor's recovery is
// idle and no REF lies within an alert window, applied on REF_CMD.mode_done); one maintenance
// request at a time to the scheduler's MNT_REFRESH requester (urgent ranks first, then the
// lowest rank); the DFI low-power handshake and DRAM clock disable (ard_refresh_lp), started
// only by entries that passed the command monitor to the DFI; the quiesce handshake
// (ard_refresh_quiesce); the unit's registers (ard_refresh_regs); the CKE
// level, the rank block and the power-down / self-refresh state per rank and the tRFC of the
// mode for the timing engine.
// Nothing is requested and no tick counts until i_dram_ready (DRAM initialized); it is expected
// to rise once after reset.
// Latency: a rank's request reaches o_mnt_valid one cycle after the rank raised it (a rank
// may withdraw or change its request until it is picked); occupancy one cycle behind.
// Handshakes: o_mnt_valid / o_mnt_cmd held until i_mnt_ack, low in the cycle after it; DFI
// low-power request / acknowledge; quiesce request / acknowledge (four-phase).
module ard_refresh
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_refresh_regs_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  // Settings
  input  ref_cfg_t                             i_cfg,
  // verilator lint_off UNUSEDSIGNAL
  // (refresh, ZQ and clock-enable times are used; the bank and column times are not)
  input  tim_cfg_t                             i_tim,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CFG.NUM_RANKS-1:0]             i_rank_en,
  input  logic                                 i_dram_ready,    // DRAM initialized
  // Queue view
  input  logic [CFG.RDQ_DEPTH-1:0]             i_rq_valid,
  input  line_addr_t [CFG.RDQ_DEPTH-1:0]       i_rq_addr,
  input  logic [CFG.WRQ_DEPTH-1:0]             i_wq_valid,
  input  line_addr_t [CFG.WRQ_DEPTH-1:0]       i_wq_addr,
  // Ports (controller clock domain)
  input  logic [CFG.NUM_PORTS-1:0]             i_port_busy,
  input  logic [CFG.NUM_PORTS-1:0]             i_port_quiet,    // port has stopped (synced)
  output logic                                 o_port_gate,     // ports stop taking requests
  // Maintenance request (scheduler requester MNT_REFRESH)
  output logic                                 o_mnt_valid,
  output row_cmd_t                             o_mnt_cmd,
  output logic                                 o_mnt_urgent,
  input  logic                                 i_mnt_ack,
  // CKE per rank and tRFC of the refresh mode (nCK)
  output logic [CFG.NUM_RANKS-1:0]             o_cke,
  output logic [TIM_W-1:0]                     o_rfc,
  // Ranks that left self-refresh and have not had their REFs and ZQ yet, or whose tXSDLL
  // (REF_XSDLL, from the SRX's acknowledge) has not passed: no ACT or column command may reach
  // them, so no RD or WR comes before the DLL has locked
  output logic [CFG.NUM_RANKS-1:0]             o_rank_block,
  // Ranks in precharge power-down or self-refresh (every bank closed; they take no command but
  // their exit, which waits for this unit's maintenance requester)
  output logic [CFG.NUM_RANKS-1:0]             o_rank_pd_sr,
  // Command integrity monitor's recovery: pulse per rank, a REF of the rank in the alert
  // window was re-issued, so its REF count since the last SRX or mode change is uncertain
  input  logic [CFG.NUM_RANKS-1:0]             i_ref_unsure,
  // Command integrity monitor's recovery in progress (its halt): no mode-change hold begins
  input  logic                                 i_rec_busy,
  // The row command that goes to the DFI command stage, after the command integrity monitor
  // (valid low for a blocked command): the power-down and self-refresh entries and exits that
  // reach the DRAM
  // verilator lint_off UNUSEDSIGNAL
  // (its valid, code and rank are used; phase, row and bank fields are not): also the REFs
  // that reach the DRAM, the recovery's re-issues included
  input  row_cmd_t                             i_dfi_row_cmd,
  // verilator lint_on UNUSEDSIGNAL
  // DFI low-power interface
  output logic                                 o_dfi_lp_ctrl_req,
  output logic                                 o_dfi_lp_data_req,
  output logic [3:0]                           o_dfi_lp_wakeup,
  input  logic                                 i_dfi_lp_ack,
  output logic                                 o_dfi_dram_clk_disable,
  // Quiesce handshake
  input  logic                                 i_quiesce_req,
  output logic                                 o_quiesce_ack,
  // Faults (pulses, to the fault collector)
  output logic                                 o_fault_tmo_lp,
  output logic                                 o_fault_tmo_quiesce,
  // Registers
  input  logic                                 i_reg_wr_valid,
  input  reg_addr_t                            i_reg_wr_addr,
  input  reg_data_t                            i_reg_wr_data,
  input  reg_strb_t                            i_reg_wr_strb,
  input  reg_addr_t                            i_ureg_addr,
  output reg_data_t                            o_reg_rdata
);

  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NRW = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned NR_SHIFT = $clog2(NR);
  localparam logic [TIM_W-1:0] CYC_NCK = TIM_W'(4);  // nCK per controller cycle
  // Cycles since a rank's last REF, against the longest alert window of the command monitor
  // (CIM_ALERT_WIN's 8-bit fields)
  localparam int unsigned REF_AGE_W = 9;
  localparam logic [REF_AGE_W-1:0] ALERT_WIN_MAX = 9'd255;
  localparam logic [REF_AGE_W-1:0] REF_AGE_MAX = '1;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_refresh: unsupported configuration");
  end

  // nCK to cycles, rounded up
  function automatic logic [TIM_W-1:0] to_cyc(input logic [TIM_W-1:0] nck);
    return TIM_W'(({2'b0, nck} + (TIM_W + 2)'(3)) >> 2);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Times in cycles and the refresh interval of the mode (registered: settings are static)
  // ---------------------------------------------------------------------------------------------
  logic [TIM_W-1:0] rfc_r;
  logic [TIM_W-1:0] rfc_cyc_r;
  logic [TIM_W-1:0] zq_cyc_r;
  logic [TIM_W-1:0] zql_cyc_r;
  logic [TIM_W-1:0] xsdll_cyc_r;
  logic [7:0]       cksre_cyc_r;
  logic [7:0]       cksrx_cyc_r;
  logic [TIM_W-1:0] tick_period_r;  // nCK of the stagger between two ranks' intervals
  logic [TIM_W-1:0] rfc_sel;
  logic [1:0]       cfg_shift;     // mode of REF_CTRL: 0 1x, 1 2x, 2 4x
  logic [1:0]       rfc_shift;     // tRFC: the coarser of the two while a change is pending
  logic [1:0]       app_shift_r;
  logic [1:0]       app_shift_nxt;
  logic [1:0]       ready_shift_r; // mode applied when the DRAM became ready (stagger unit)
  logic             mode_apply;    // the pending mode is applied at this edge
  logic             mode_pend;
  logic             mode_hold_r;
  logic             mode_done;     // REF_CMD: the devices' MR3 is written
  logic             all_ready;

  always_comb begin : c_mode
    unique case (i_cfg.fgr_mode)
      FGR_2X:  cfg_shift = 2'd1;
      FGR_4X:  cfg_shift = 2'd2;
      default: cfg_shift = 2'd0;
    endcase
    rfc_shift = (cfg_shift < app_shift_r) ? cfg_shift : app_shift_r;
    unique case (rfc_shift)
      2'd1:    rfc_sel = i_cfg.rfc2;
      2'd2:    rfc_sel = i_cfg.rfc4;
      default: rfc_sel = i_tim.rfc;
    endcase
    mode_pend = (cfg_shift != app_shift_r);
  end

  // Refresh mode change (doc/units/refresh.rst): a REF_CTRL mode other than the applied one
  // makes every rank pay and align its REF count; once all are ready they hold their REFs
  // (REF_STATUS.mode_hold) until software has written the devices' MR3 and REF_CMD.mode_done.
  // Before the DRAM is initialized the mode is applied at once (no REF is due).
  // REF_CTRL and REF_CMD are APB writes many cycles apart, so the new mode's interval registers
  // below (loaded from REF_CTRL every cycle) are settled when mode_done comes.
  assign mode_apply    = mode_pend && (!i_dram_ready || (mode_hold_r && mode_done));
  assign app_shift_nxt = mode_apply ? cfg_shift : app_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_shift_r   <= '0;
      ready_shift_r <= '0;
      mode_hold_r   <= 1'b0;
    end else begin
      mode_hold_r <= mode_pend && i_dram_ready && (mode_hold_r || all_ready);
      app_shift_r <= app_shift_nxt;
      if (!i_dram_ready) begin
        ready_shift_r <= app_shift_nxt;
      end
    end
  end

  logic [TIM_W-1:0] cksre_c;
  logic [TIM_W-1:0] cksrx_c;

  assign cksre_c = to_cyc(i_tim.cksre);
  assign cksrx_c = to_cyc(i_tim.cksrx);

  always_ff @(posedge i_clk) begin
    rfc_r         <= rfc_sel;
    rfc_cyc_r     <= to_cyc(rfc_r);
    zq_cyc_r      <= to_cyc(i_tim.zqcs);
    zql_cyc_r     <= to_cyc(i_tim.zqcl);
    xsdll_cyc_r   <= to_cyc(i_cfg.xsdll);
    cksre_cyc_r   <= (cksre_c > TIM_W'(255)) ? 8'd255 : cksre_c[7:0];
    cksrx_cyc_r   <= (cksrx_c > TIM_W'(255)) ? 8'd255 : cksrx_c[7:0];
    tick_period_r <= i_tim.refi >> (int'(app_shift_nxt) + int'(i_cfg.temp_2x) + NR_SHIFT);
  end

  assign o_rfc = rfc_r;

  // ---------------------------------------------------------------------------------------------
  // Refresh ticks (one counter per rank, staggered over the ranks) and the ZQ timer
  // ---------------------------------------------------------------------------------------------
  // A rank's counter stands still while the rank is in self-refresh, so the part of an interval
  // spent before SRE is kept after SRX (DDR4: the postponed and pulled-in counts do not change
  // in self-refresh). With one shared counter a rank would lose or keep a whole tick depending
  // on where its self-refresh fell, and repeated short self-refreshes could drift its count
  // without bound. The counters start a stagger apart: rank r after (r + 1) / NR interval.
  // REF_CTRL.ref_en stops the REF requests, not the counters.
  logic [TIM_W-1:0]          period_r;   // nCK of one interval of a rank
  logic [TIM_W+1:0]          period2_r;  // two and three intervals (mode change to a coarser one)
  logic [TIM_W+1:0]          period3_r;
  logic [TIM_W-1:0]          new1_r;     // one to three intervals of the REF_CTRL mode
  logic [TIM_W+1:0]          new2_r;
  logic [TIM_W+1:0]          new3_r;
  logic [NR-1:0][TIM_W-1:0]  tick_cnt_r;
  logic [NR-1:0][TIM_W-1:0]  apply_cnt;  // counter after a mode change
  logic [NR-1:0]             apply_tick; // the counter's tick of the old mode in the apply cycle
  logic [NR-1:0][1:0]        apply_elapsed;
  logic [NR-1:0][1:0]        apply_rem;
  logic [NR-1:0][1:0]        lead_old;
  logic [NR-1:0][1:0]        lead_new;
  logic [NR-1:0]             tick_r;
  logic [NR-1:0]             rank_in_sr;
  logic [31:0]               zq_cnt_r;
  logic                      zq_due_r;

  always_ff @(posedge i_clk) begin
    period_r  <= i_tim.refi >> (int'(app_shift_nxt) + int'(i_cfg.temp_2x));
    period2_r <= (TIM_W + 2)'(period_r) << 1;
    period3_r <= ((TIM_W + 2)'(period_r) << 1) + (TIM_W + 2)'(period_r);
    new1_r    <= i_tim.refi >> (int'(cfg_shift) + int'(i_cfg.temp_2x));
    new2_r    <= (TIM_W + 2)'(new1_r) << 1;
    new3_r    <= ((TIM_W + 2)'(new1_r) << 1) + (TIM_W + 2)'(new1_r);
  end

  // Stagger lead of rank r in whole intervals of a mode: its intervals start (NR - 1 - r) / NR
  // of an interval of the mode at i_dram_ready before the DRAM's; in a finer mode that is up
  // to three whole intervals (four ranks, 1x to 4x).
  function automatic logic [1:0] stagger_lead(input int unsigned r, input logic [1:0] shift,
                                              input logic [1:0] shift0);
    logic [1:0] lead;
    lead = '0;
    if (shift == shift0 + 2'd1) begin
      lead = 2'(((NR - 1 - r) * 2) >> NR_SHIFT);
    end else if (shift == shift0 + 2'd2) begin
      lead = 2'(((NR - 1 - r) * 4) >> NR_SHIFT);
    end
    return lead;
  endfunction

  for (genvar r = 0; r < NR; r++) begin : g_tick
    logic [TIM_W-1:0] start;
    logic [TIM_W+1:0] rem;      // nCK to the next tick of the old mode, after this cycle
    logic [TIM_W+1:0] back;     // to a finer mode: intervals of the new mode not yet begun
    logic [TIM_W+1:0] fwd;      // to a coarser mode: owed part of the new interval
    logic [1:0]       ahead;    // whole intervals of the new mode still ahead in the old one
    assign start = TIM_W'(tick_period_r * TIM_W'(r + 1));
    assign lead_old[r] = stagger_lead(r, app_shift_r, ready_shift_r);
    assign lead_new[r] = stagger_lead(r, cfg_shift, ready_shift_r);

    // Mode change (applied only while the rank is active and holds its REFs): the counter keeps
    // its phase. To a finer mode the intervals of the new mode already elapsed in the current
    // interval count in the debt (apply_elapsed) and the counter runs to the next boundary of
    // the new mode; to a coarser mode the owed remainder of the debt (apply_rem intervals of
    // the old mode) brings the next tick forward.
    always_comb begin : c_apply_cnt
      apply_tick[r] = (tick_cnt_r[r] <= CYC_NCK);
      rem = apply_tick[r] ? (TIM_W + 2)'(tick_cnt_r[r]) + (TIM_W + 2)'(period_r) -
          (TIM_W + 2)'(CYC_NCK) : (TIM_W + 2)'(tick_cnt_r[r]) - (TIM_W + 2)'(CYC_NCK);
      ahead = '0;
      if (cfg_shift > app_shift_r) begin
        ahead = 2'(rem > (TIM_W + 2)'(new1_r));
        if (cfg_shift - app_shift_r == 2'd2) begin
          ahead = 2'(rem > (TIM_W + 2)'(new1_r)) + 2'(rem > new2_r) + 2'(rem > new3_r);
        end
      end
      apply_elapsed[r] = (cfg_shift - app_shift_r == 2'd2) ? 2'd3 - ahead :
          ((cfg_shift - app_shift_r == 2'd1) ? 2'd1 - ahead : 2'd0);
      unique case (ahead)
        2'd1:    back = (TIM_W + 2)'(new1_r);
        2'd2:    back = new2_r;
        2'd3:    back = new3_r;
        default: back = '0;
      endcase
      fwd = '0;
      if (cfg_shift < app_shift_r) begin
        // 2^j - 1 - remainder intervals of the old mode
        unique case ((app_shift_r - cfg_shift == 2'd2) ? 2'd3 - apply_rem[r] : 2'd1 - apply_rem[r])
          2'd1:    fwd = (TIM_W + 2)'(period_r);
          2'd2:    fwd = period2_r;
          2'd3:    fwd = period3_r;
          default: fwd = '0;
        endcase
      end
      apply_cnt[r] = TIM_W'(rem - back + fwd);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tick_cnt_r[r] <= '0;
        tick_r[r]     <= 1'b0;
      end else begin
        tick_r[r] <= 1'b0;
        // The counters run from the DRAM's initialization on, also while REF_CTRL.ref_en is
        // off: the DRAM's refresh need does not stop, and a counter restarted at ref_en gave
        // its rank a tick a stagger after the restart, a second one in the same interval of
        // the DRAM (a ninth pulled-in REF on an idle rank).
        if (!i_dram_ready) begin
          tick_cnt_r[r] <= start;
        end else if (mode_apply) begin
          // The tick of this cycle, if any, is counted in the conversion (apply_tick).
          tick_cnt_r[r] <= apply_cnt[r];
        end else if (rank_in_sr[r]) begin
          tick_cnt_r[r] <= tick_cnt_r[r];
        end else if (tick_cnt_r[r] > period_r) begin
          // A change to a shorter interval (2x, 4x, temp_2x) takes effect at once: the count
          // of the longer one would leave the DRAM up to four new intervals without a tick.
          tick_cnt_r[r] <= period_r;
        end else if (tick_cnt_r[r] <= CYC_NCK) begin
          // Keep the remainder, so that the average interval is exact.
          tick_cnt_r[r] <= tick_cnt_r[r] + period_r - CYC_NCK;
          tick_r[r]     <= 1'b1;
        end else begin
          tick_cnt_r[r] <= tick_cnt_r[r] - CYC_NCK;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zq_cnt_r <= '0;
      zq_due_r <= 1'b0;
    end else begin
      zq_due_r <= 1'b0;
      if (!i_cfg.zq_en || (i_cfg.zq_interval == '0) || !i_dram_ready) begin
        zq_cnt_r <= '0;
      end else if (zq_cnt_r >= i_cfg.zq_interval - 1) begin
        zq_cnt_r <= '0;
        zq_due_r <= 1'b1;
      end else begin
        zq_cnt_r <= zq_cnt_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Rank occupancy and drain state (registered)
  // ---------------------------------------------------------------------------------------------
  logic [NR-1:0] occ;
  logic [NR-1:0] occ_r;
  logic          drained_r;

  // The rank of an entry is that of its global bank (gb_rank: the rank field at DDR4, the top
  // bit of the global bank index at DDR5).
  always_comb begin : c_occ
    occ = '0;
    for (int r = 0; r < NR; r++) begin
      for (int i = 0; i < CFG.RDQ_DEPTH; i++) begin
        occ[r] |= i_rq_valid[i] &&
            ((NR == 1) || (gb_rank(CFG, gbank_of(i_rq_addr[i])) == RANK_W'(r)));
      end
      for (int i = 0; i < CFG.WRQ_DEPTH; i++) begin
        occ[r] |= i_wq_valid[i] &&
            ((NR == 1) || (gb_rank(CFG, gbank_of(i_wq_addr[i])) == RANK_W'(r)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r     <= '0;
      drained_r <= 1'b0;
    end else begin
      occ_r     <= occ;
      drained_r <= (i_rq_valid == '0) && (i_wq_valid == '0) && (i_port_busy == '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ranks
  // ---------------------------------------------------------------------------------------------
  logic [NR-1:0]         rank_req;
  cmd_e [NR-1:0]         rank_cmd;
  logic [NR-1:0]         rank_urgent;
  logic [NR-1:0]         rank_ack;
  logic [NR-1:0]         rank_hold;
  logic [NR-1:0]         rank_lp;
  logic [NR-1:0]         rank_sr;
  logic [NR-1:0]         rank_wake;
  logic [NR-1:0]         rank_closed;
  logic [NR-1:0]         rank_mode_ready;
  logic [NR-1:0][31:0]   rank_state;
  logic [NR-1:0][23:0]   rank_idle;
  logic [NR-1:0][31:0]   rank_ref_cnt;
  logic [NR-1:0][15:0]   rank_busy;
  logic [NR-1:0][15:0]   rank_sr_cnt;
  logic [NR-1:0]         sw_ref;
  logic [NR-1:0]         sw_zq;
  logic                  sw_sr_req;
  logic [NR-1:0]         reg_sw_zq;      // REF_CMD ZQ requests
  logic                  reg_sw_sr_req;  // REF_CMD self-refresh request
  logic                  lp_exit_ok;
  logic                  q_close;
  logic                  q_sr;

  for (genvar r = 0; r < NR; r++) begin : g_rank
    ard_refresh_rank u_rank (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_rank_en   (i_rank_en[r] && i_dram_ready),
      .i_rfc_cyc   (rfc_cyc_r),
      .i_zq_cyc    (zq_cyc_r),
      .i_zql_cyc   (zql_cyc_r),
      .i_xsdll_cyc (xsdll_cyc_r),
      .i_mode_pend (mode_pend && i_dram_ready),
      .i_mode_hold (mode_hold_r),
      .i_apply     (mode_apply),
      .i_new_shift (cfg_shift),
      .i_apply_tick (apply_tick[r] && i_dram_ready),
      .i_apply_elapsed (apply_elapsed[r]),
      .i_lead_old  (lead_old[r]),
      .i_lead_new  (lead_new[r]),
      .o_apply_rem (apply_rem[r]),
      .i_tick      (tick_r[r]),
      .i_zq_due    (zq_due_r),
      .i_sw_ref    (sw_ref[r]),
      .i_sw_zq     (sw_zq[r]),
      .i_ref_unsure (i_ref_unsure[r]),
      .i_occupied  (occ_r[r]),
      .i_sr_hold   (sw_sr_req),
      .i_q_close   (q_close),
      .i_q_sr      (q_sr),
      .i_exit_ok   (lp_exit_ok),
      .o_req       (rank_req[r]),
      .o_cmd       (rank_cmd[r]),
      .o_urgent    (rank_urgent[r]),
      .i_hold      (rank_hold[r]),
      .i_ack       (rank_ack[r]),
      .o_lp        (rank_lp[r]),
      .o_sr        (rank_sr[r]),
      .o_wake      (rank_wake[r]),
      .o_closed    (rank_closed[r]),
      .o_cke       (o_cke[r]),
      .o_post_srx  (o_rank_block[r]),
      .o_mode_ready (rank_mode_ready[r]),
      .o_state_reg (rank_state[r]),
      .o_idle_cnt  (rank_idle[r]),
      .o_ref_cnt   (rank_ref_cnt[r]),
      .o_busy_cnt  (rank_busy[r]),
      .o_sr_cnt    (rank_sr_cnt[r])
    );
  end

  // The hold begins only while the monitor's recovery is idle and once more than the longest
  // alert window (CIM_ALERT_WIN, 8 bits: 255 cycles) has passed since each rank's last REF, from
  // its acknowledge here or its cycle on the DFI, whichever is later (a REF is acknowledged a few
  // cycles before it reaches the DFI). A recovery that starts in the hold then has no REF in its
  // window and re-issues none: the REF count at the MR3 writes, the MR3 that a recovery
  // re-issues included, is the same whether or not the DRAM executed the window's commands. A
  // recovery before the hold that re-issued a REF makes the rank's count uncertain (i_ref_unsure)
  // while the rank is not yet ready, and the rank restarts its count (ard_refresh_rank).
  logic [RANK_W-1:0] dfi_rank;  // rank of the DFI's row command

  assign dfi_rank = gb_rank(CFG, {i_dfi_row_cmd.rank, i_dfi_row_cmd.bg, i_dfi_row_cmd.ba});

  logic [NR-1:0][REF_AGE_W-1:0] ref_age_r;    // cycles since the rank's last REF, saturating
  logic [NR-1:0]                ref_clear;    // more than the longest alert window since then
  logic                         dfi_ref;      // the DFI's row command is a REF (of dfi_rank)

  assign dfi_ref = i_dfi_row_cmd.valid && (i_dfi_row_cmd.cmd == CMD_REF);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_age_r <= '0;
    end else begin
      for (int r = 0; r < NR; r++) begin
        if ((rank_ack[r] && (rank_cmd[r] == CMD_REF)) ||
            (dfi_ref && (dfi_rank == RANK_W'(r)))) begin
          ref_age_r[r] <= '0;
        end else if (ref_age_r[r] != REF_AGE_MAX) begin
          ref_age_r[r] <= ref_age_r[r] + 1'b1;
        end
      end
    end
  end

  always_comb begin : c_ref_clear
    for (int r = 0; r < NR; r++) begin
      ref_clear[r] = ref_age_r[r] > ALERT_WIN_MAX;
    end
  end

  assign all_ready = (&(rank_mode_ready & ref_clear)) && !i_rec_busy;

  // Self-refresh state of every rank for its interval counter; power state for the units that
  // ask for rank commands (a PREA before a PHY update is not issued to such a rank)
  always_comb begin : c_in_sr
    for (int r = 0; r < NR; r++) begin
      rank_in_sr[r]   = (rank_state[r][REF_RS_PWR_LSB+:2] == PWR_SR);
      o_rank_pd_sr[r] = (rank_state[r][REF_RS_PWR_LSB+:2] != PWR_ACTIVE);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // One request at a time to the scheduler: urgent ranks first, then the lowest rank. The
  // request is loaded one cycle after the previous acknowledge at the earliest, so valid is
  // low in the cycle after an acknowledge.
  // ---------------------------------------------------------------------------------------------
  logic           mnt_valid_r;
  logic [NRW-1:0] mnt_rank_r;
  cmd_e           mnt_cmd_r;
  logic           pick_found;
  logic [NRW-1:0] pick_rank;

  always_comb begin : c_pick
    pick_found = 1'b0;
    pick_rank  = '0;
    for (int r = NR - 1; r >= 0; r--) begin
      if (rank_req[r]) begin
        pick_found = 1'b1;
        pick_rank  = NRW'(r);
      end
    end
    for (int r = NR - 1; r >= 0; r--) begin
      if (rank_req[r] && rank_urgent[r]) begin
        pick_rank = NRW'(r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_valid_r <= 1'b0;
      mnt_rank_r  <= '0;
      mnt_cmd_r   <= CMD_NOP;
    end else if (mnt_valid_r) begin
      mnt_valid_r <= !i_mnt_ack;
    end else if (pick_found) begin
      mnt_valid_r <= 1'b1;
      mnt_rank_r  <= pick_rank;
      mnt_cmd_r   <= rank_cmd[pick_rank];
    end
  end

  always_comb begin : c_mnt_out
    o_mnt_valid      = mnt_valid_r;
    o_mnt_cmd        = '0;
    o_mnt_cmd.valid  = mnt_valid_r;
    o_mnt_cmd.cmd    = mnt_cmd_r;
    // A rank command names bank 0 of its rank (rank_gb: the rank field at DDR4, the top bit of
    // the global bank index at DDR5).
    {o_mnt_cmd.rank, o_mnt_cmd.bg, o_mnt_cmd.ba} = rank_gb(CFG, RANK_W'(mnt_rank_r));
    o_mnt_urgent     = mnt_valid_r && rank_urgent[mnt_rank_r];
    for (int r = 0; r < NR; r++) begin
      // Taken: held by the request register, or picked into it at this edge.
      rank_hold[r] = (mnt_valid_r && (mnt_rank_r == NRW'(r))) ||
                     (!mnt_valid_r && pick_found && (pick_rank == NRW'(r)));
      rank_ack[r]  = i_mnt_ack && mnt_valid_r && (mnt_rank_r == NRW'(r));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Power state of the DRAM, from the entries and exits that reach the DFI
  // ---------------------------------------------------------------------------------------------
  // A rank's power state above changes at the acknowledge of its PDE, PDX, SRE or SRX, cycles
  // before the command passes the command integrity monitor, which may block it; the monitor's
  // recovery re-issues a blocked entry only after its drain and PREA steps. The low-power
  // handshake and the clock stop start only when the DRAM is in the state as well: this copy
  // takes the commands after the monitor. An exit lowers rank_lp when it is requested, before
  // it reaches the DFI, so the handshake is off before any exit goes out.
  logic [NR-1:0] dram_pd_r;
  logic [NR-1:0] dram_sr_r;
  logic [NR-1:0] dram_lp;      // in power-down or self-refresh on the DFI (or not populated)
  logic [NR-1:0] dram_in_sr;   // in self-refresh on the DFI (or not populated)
  logic          dfi_pwr_cmd;  // the DFI's row command is a PDE, PDX, SRE or SRX

  assign dfi_pwr_cmd = i_dfi_row_cmd.valid &&
      (i_dfi_row_cmd.cmd inside {CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX});
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dram_pd_r <= '0;
      dram_sr_r <= '0;
    end else begin
      for (int r = 0; r < NR; r++) begin
        if (dfi_pwr_cmd && (dfi_rank == RANK_W'(r))) begin
          dram_pd_r[r] <= (i_dfi_row_cmd.cmd == CMD_PDE);
          dram_sr_r[r] <= (i_dfi_row_cmd.cmd == CMD_SRE);
        end
      end
    end
  end

  assign dram_lp    = ~i_rank_en | dram_pd_r | dram_sr_r;
  assign dram_in_sr = ~i_rank_en | dram_sr_r;

  // ---------------------------------------------------------------------------------------------
  // DFI low-power handshake and quiesce
  // ---------------------------------------------------------------------------------------------
  logic          lp_req;
  logic          lp_tmo;
  logic          lp_tmo_drop;
  ref_lp_state_e lp_state;
  logic [15:0]   lp_timer;
  logic [7:0]    clk_timer;
  logic          q_tmo;
  ref_q_state_e  q_state;
  logic [31:0]   q_timer;

  ard_refresh_lp u_lp (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_cksre_cyc   (cksre_cyc_r),
    .i_cksrx_cyc   (cksrx_cyc_r),
    .i_all_lp      ((&rank_lp) && (&dram_lp) && i_dram_ready),
    .i_all_sr      ((&rank_sr) && (&dram_in_sr)),
    .i_wake        (|rank_wake),
    .o_exit_ok     (lp_exit_ok),
    .o_lp_req      (lp_req),
    .o_lp_wakeup   (o_dfi_lp_wakeup),
    .i_lp_ack      (i_dfi_lp_ack),
    .o_clk_disable (o_dfi_dram_clk_disable),
    .o_tmo         (lp_tmo),
    .o_tmo_drop    (lp_tmo_drop),
    .o_state       (lp_state),
    .o_lp_timer    (lp_timer),
    .o_clk_timer   (clk_timer)
  );

  assign o_dfi_lp_ctrl_req = lp_req;
  assign o_dfi_lp_data_req = lp_req;

  // With quiesce_sr the close is done only when every rank is in self-refresh on the DFI as
  // well: a rank's own state takes an SRE as entered at its acknowledge, before the command
  // monitor, which may block it and re-issue it later. q_sr is high through the close, and the
  // copy changes the cycle after the SRE passes the monitor, so a blocked SRE (not valid there)
  // leaves the close waiting.
  logic q_closed;

  assign q_closed = (&rank_closed) && (!q_sr || (&dram_in_sr));

  ard_refresh_quiesce u_quiesce (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_quiesce_sr  (i_cfg.quiesce_sr),
    .i_tmo         (i_cfg.quiesce_tmo),
    .i_quiesce_req (i_quiesce_req),
    .o_quiesce_ack (o_quiesce_ack),
    .o_port_gate   (o_port_gate),
    .i_ports_quiet (&i_port_quiet),
    .i_ports_open  (i_port_quiet == '0),
    .i_drained     (drained_r),
    .o_close       (q_close),
    .o_sr          (q_sr),
    .i_closed      (q_closed),
    .o_tmo         (q_tmo),
    .o_state       (q_state),
    .o_timer       (q_timer)
  );

  // Both low-power acknowledge timeouts (no acknowledge, no drop) are fault source tmo_lp.
  assign o_fault_tmo_lp      = lp_tmo || lp_tmo_drop;
  assign o_fault_tmo_quiesce = q_tmo;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  reg_data_t status;
  reg_data_t tick_reg;
  reg_data_t lp_timer_reg;

  always_comb begin : c_status
    status = '0;
    status[REF_ST_Q_STATE_LSB+:3]  = q_state;
    status[REF_ST_Q_ACK_BIT]       = o_quiesce_ack;
    status[REF_ST_LP_STATE_LSB+:3] = lp_state;
    status[REF_ST_LP_REQ_BIT]      = lp_req;
    status[REF_ST_LP_ACK_BIT]      = i_dfi_lp_ack;
    status[REF_ST_CLK_DIS_BIT]     = o_dfi_dram_clk_disable;
    status[REF_ST_PORT_GATE_BIT]   = o_port_gate;
    status[REF_ST_PORTS_QUIET_BIT] = &i_port_quiet;
    status[REF_ST_MODE_PEND_BIT]   = mode_pend;
    status[REF_ST_MODE_HOLD_BIT]   = mode_hold_r;
    for (int r = 0; r < NR; r++) begin
      status[REF_ST_PD_LSB+r]      = (rank_state[r][REF_RS_PWR_LSB+:2] == PWR_PD);
      status[REF_ST_SR_LSB+r]      = (rank_state[r][REF_RS_PWR_LSB+:2] == PWR_SR);
      status[REF_ST_CKE_LOW_LSB+r] = !o_cke[r];
      status[REF_ST_OCC_LSB+r]     = occ_r[r];
    end
    tick_reg                       = '0;
    tick_reg[TIM_W-1:0]            = tick_cnt_r[0];
    lp_timer_reg                   = {8'd0, clk_timer, lp_timer};
  end

  ard_refresh_regs #(
    .NR(NR)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_reg_wr_valid (i_reg_wr_valid),
    .i_reg_wr_addr  (i_reg_wr_addr),
    .i_reg_wr_data  (i_reg_wr_data),
    .i_reg_wr_strb  (i_reg_wr_strb),
    .i_ureg_addr    (i_ureg_addr),
    .o_reg_rdata    (o_reg_rdata),
    .o_sw_ref       (sw_ref),
    .o_sw_zq        (reg_sw_zq),
    .o_sr_req       (reg_sw_sr_req),
    .o_mode_done    (mode_done),
    .i_flt_lp_tmo   (lp_tmo),
    .i_flt_lp_drop  (lp_tmo_drop),
    .i_flt_q_tmo    (q_tmo),
    .i_status       (status),
    .i_tick         (tick_reg),
    .i_zq_timer     (zq_cnt_r),
    .i_lp_timer     (lp_timer_reg),
    .i_q_timer      (q_timer),
    .i_rank_state   (rank_state),
    .i_rank_idle    (rank_idle),
    .i_rank_ref_cnt (rank_ref_cnt),
    .i_rank_busy    (rank_busy),
    .i_rank_sr_cnt  (rank_sr_cnt)
  );

  // DDR5 in this release has no ZQ calibration and no self-refresh command: software's ZQ and
  // self-refresh requests of REF_CMD are not served (the register bits have no effect).
  if (CFG.PROTO == PROTO_DDR5) begin : g_sw_ddr5
    assign sw_zq     = '0;
    assign sw_sr_req = 1'b0;
    // verilator lint_off UNUSEDSIGNAL
    // (the requests that a DDR5 channel does not serve)
    logic unused_sw;
    assign unused_sw = ^{reg_sw_zq, reg_sw_sr_req};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_sw_ddr4
    assign sw_zq     = reg_sw_zq;
    assign sw_sr_req = reg_sw_sr_req;
  end

`ifndef SYNTHESIS
  // The low-power request only with every rank in power-down or self-refresh on the DFI, the
  // DRAM clock stopped only with every rank in self-refresh there.
  a_lp_req_dram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lp_req |-> (&dram_lp));
  a_clk_dis_dram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dfi_dram_clk_disable |-> (&dram_in_sr));
  // With quiesce_sr the quiesce acknowledge only with every rank in self-refresh on the DFI,
  // while the request is held (after the release the acknowledge stays high while the ranks
  // leave self-refresh and the ports reopen).
  a_q_ack_sr_dram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_quiesce_ack && i_quiesce_req && q_sr) |-> (&dram_in_sr));
  // Requester protocol of the scheduler's maintenance port.
  a_mnt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_mnt_valid && !i_mnt_ack) |=> (o_mnt_valid && $stable(
      o_mnt_cmd
  )));
  a_mnt_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_ack |=> !o_mnt_valid);
  a_mnt_ack_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_ack |-> o_mnt_valid);
  // The held request belongs to a rank that still holds it.
  a_mnt_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mnt_valid |-> rank_req[mnt_rank_r]);
  a_ack_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rank_ack));
  // No REF reaches the DFI while the ranks hold for the MR3 writes (none of the ranks' own, and
  // no re-issue: a recovery in the hold has no REF in its alert window).
  a_hold_no_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_hold_r |-> !dfi_ref);
  // The applied mode changes only from the hold (or before the DRAM is initialized).
  a_mode_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (app_shift_r != $past(
      app_shift_r
  )) |-> ($past(
      mode_hold_r
  ) || !$past(
      i_dram_ready
  )));
`endif

endmodule
