// ard_cim_rec: ALERT_n and block recovery of the command integrity monitor.
// Function: measures every ALERT_n pulse (a pulse of at least i_pw_min cycles is a CA parity
// alert, a shorter one a write-CRC alert; a pulse longer than i_timeout is fatal) and runs the
// recovery on an alert or a monitor block: halt the scheduler's queue commands, let the write
// data in flight leave (DRAIN), wait for ALERT_n to rise (WAIT), PREA through MNT_RECOVERY every
// populated rank that neither the monitor nor the scheduler (kept here from its row commands)
// holds in power-down or self-refresh (PREA, then i_prea_wait cycles), then walk the history
// from its oldest entry (REPLAY, frozen), in order: a write of the alert window or a blocked one
// goes back to pending, a REF/MRS/ZQ of the window or a blocked one is re-issued through
// MNT_RECOVERY, a blocked PDE/PDX/SRE/SRX that both views allow on the monitor's own row input
// (o_row); then the history is cleared and the halt released (DONE). The alert window is
// [alert start - i_par_win or i_crc_win by the pulse class, replay]; one that the history does
// not cover, or that reaches further back than the write retire delay, is a gap. More than i_limit
// recoveries without i_quiet quiet cycles between them, and an ALERT_n timeout, are fatal.
// Latency: a trigger in cycle c raises o_halt in c (from registered inputs); one cycle per
// history entry plus the handshakes; after an own re-issue, until its rank's power timing ends.
// Handshakes: MNT_RECOVERY valid/ack and o_row/i_row_take (valid and command held until taken,
// low in the cycle after); o_repend_valid is a pulse.
module ard_cim_rec
  import ard_pkg::*;
  import ard_cim_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [TS_W-1:0]         i_now,
  // Triggers (registered in ard_cim)
  input  logic                    i_alert_low,   // ALERT_n low on a phase of the last cycle
  input  logic                    i_block,       // a command was blocked in the last cycle
  // Settings
  input  logic                    i_rec_off,     // ALERT_n: count only, no recovery
  input  logic [7:0]              i_par_win,
  input  logic [7:0]              i_crc_win,
  input  logic [7:0]              i_pw_min,
  input  logic [15:0]             i_timeout,
  input  logic [7:0]              i_limit,       // 0: no limit
  input  logic [15:0]             i_quiet,
  input  logic [TIM_W-1:0]        i_tphy_wrlat,
  input  logic [11:0]             i_retire_dly,
  input  logic [MAX_RANKS-1:0]    i_rank_en,
  input  logic [CFG.NUM_RANKS-1:0] i_rank_idle_pwr, // not in power-down or self-refresh
  input  logic [7:0]              i_prea_wait,   // cycles from the last PREA to the replay
  // The monitor's rank state: PDE, PDX, SRE, SRX allowed (by cmd[1:0]), and their timing or
  // that of the commands after an exit still running
  input  logic [CFG.NUM_RANKS-1:0][3:0] i_rank_pwr_ok,
  input  logic [CFG.NUM_RANKS-1:0] i_rank_pwr_busy,
  // verilator lint_off UNUSEDSIGNAL
  // (the scheduler's row command of this cycle, before the injection: its rank and code)
  input  row_cmd_t                i_sched_row,
  // verilator lint_on UNUSEDSIGNAL
  // History
  output logic [HIST_IDX_W-1:0]   o_hist_idx,
  input  hist_ent_t               i_ent,
  input  logic [HIST_IDX_W-1:0]   i_oldest,
  input  logic [HIST_IDX_W:0]     i_count,
  input  logic                    i_lost_valid,
  input  logic [TS_W-1:0]         i_lost_ts,
  input  logic                    i_lost_blocked,
  output logic                    o_freeze,
  output logic                    o_clear,
  output logic                    o_lost_ack,    // the replay has taken the loss flags
  // Scheduler and write queue
  output logic                    o_halt,
  output logic                    o_mnt_valid,
  output row_cmd_t                o_mnt_cmd,
  input  logic                    i_mnt_ack,
  output logic                    o_repend_valid,
  output logic [5:0]              o_repend_idx,
  output logic                    o_retire_hold,
  // Re-issue of a blocked PDE, PDX, SRE or SRX on the monitor's row input
  output row_cmd_t                o_row,
  input  logic                    i_row_take,
  // Events (pulses) and state
  output logic                    o_alert_start,
  output logic                    o_ca_alert,
  output logic                    o_crc_alert,
  output logic                    o_gap,
  output logic                    o_limit,
  output logic                    o_tmo,
  output logic                    o_done,        // a recovery finished
  output logic                    o_done_alert,  // ... one that an alert started
  output logic                    o_repend_evt,
  output logic                    o_mnt_replay,  // a REF/MRS/ZQ re-issue was acknowledged
  output logic [CFG.NUM_RANKS-1:0] o_ref_unsure, // with o_done: REF count of the rank unknown
  output logic [2:0]              o_state,
  output logic [7:0]              o_consec
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_cim_rec: unsupported configuration");
  end

  localparam int unsigned NR = CFG.NUM_RANKS;
  // Phases from the start of the last WR's cycle to the end of its write data beyond the write
  // latency: 3 (its phase) + 5 (BL8 with write CRC), or 4 more per further burst cycle (BL16).
  localparam int unsigned DRAIN_PH = 8 + 4 * (CFG.BURST_CYCLES - 1);

  typedef enum logic [2:0] {
    REC_IDLE   = 3'd0,
    REC_DRAIN  = 3'd1,
    REC_WAIT   = 3'd2,
    REC_PREA   = 3'd3,
    REC_REPLAY = 3'd4,
    REC_DONE   = 3'd5,
    REC_FATAL  = 3'd6
  } rec_state_e;

  // ---------------------------------------------------------------------------------------------
  // ALERT_n pulses: start, end, length, class, timeout
  // ---------------------------------------------------------------------------------------------
  logic        low_prev_r;
  logic [15:0] len_r;
  logic        a_start;
  logic        a_end;
  logic        a_par;        // class of the pulse that ends now
  logic        tmo_r;

  always_comb begin
    a_start = i_alert_low && !low_prev_r;
    a_end   = !i_alert_low && low_prev_r;
    a_par   = (len_r >= 16'(i_pw_min));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_prev_r <= 1'b0;
      len_r      <= '0;
      tmo_r      <= 1'b0;
    end else begin
      low_prev_r <= i_alert_low;
      if (a_start) begin
        len_r <= 16'd1;
      end else if (i_alert_low && (len_r != '1)) begin
        len_r <= len_r + 16'd1;
      end
      if (a_start) begin
        tmo_r <= 1'b0;
      end else if (i_alert_low && (len_r >= i_timeout)) begin
        tmo_r <= 1'b1;
      end
    end
  end

  assign o_alert_start = a_start;
  assign o_ca_alert    = a_end && a_par;
  assign o_crc_alert   = a_end && !a_par;
  assign o_tmo         = i_alert_low && (len_r >= i_timeout) && !tmo_r;

  // ---------------------------------------------------------------------------------------------
  // Recovery state
  // ---------------------------------------------------------------------------------------------
  rec_state_e            state_r;
  rec_state_e            state_nxt;
  logic                  alert_mode_r;   // this recovery includes an alert
  logic                  cls_valid_r;    // its pulse has ended
  logic                  cls_par_r;
  logic [TS_W-1:0]       alert_ts_r;     // cycle of its ALERT_n start
  logic                  again_r;        // an alert started after the window was fixed
  logic                  again_cls_r;    // ... and has ended
  logic                  again_par_r;
  logic                  again_blk_r;    // a command was blocked during the replay
  logic [7:0]            drain_r;
  logic [RANK_W:0]       prea_rank_r;
  logic [7:0]            prea_wait_r;    // cycles left until the replay may start
  logic                  mnt_valid_r;
  row_cmd_t              mnt_cmd_r;
  logic                  mnt_own_r;      // the request is a re-issue on the monitor's row input
  logic                  mnt_done;       // the request is taken (ack, or i_row_take)
  logic                  pwr_wait_r;     // after an own re-issue: its rank's power timing runs
  logic [NR-1:0]         sched_pd_r;     // the scheduler's view: power-down
  logic [NR-1:0]         sched_sr_r;     // ... self-refresh
  logic [HIST_IDX_W:0]   walk_r;         // history entries walked
  logic [HIST_IDX_W:0]   walk_n_r;       // entries to walk (snapshot)
  logic [HIST_IDX_W-1:0] walk_base_r;    // oldest entry (snapshot)
  logic [7:0]            consec_r;
  logic [15:0]           quiet_r;
  logic                  trig;
  logic                  alert_trig;
  logic                  limit_hit;
  logic [TS_W-1:0]       win_start;
  logic [7:0]            win_len;
  logic                  gap_now;
  logic                  ent_need;
  logic                  ent_own;        // the entry is re-issued on the monitor's row input
  logic                  own_ok;         // ... and the two views allow it
  logic                  own_busy_ent;   // ... its rank's timing still runs
  logic                  prea_skip;
  logic [7:0]            drain_len;

  function automatic logic ts_after(input logic [TS_W-1:0] ts, input logic [TS_W-1:0] start);
    logic [TS_W-1:0] d;
    d = ts - start;
    return !d[TS_W-1];
  endfunction

  always_comb begin
    alert_trig = (a_start || again_r) && !i_rec_off;
    trig       = alert_trig || i_block || again_blk_r;
    limit_hit  = (i_limit != '0) && (consec_r >= i_limit);
    win_len    = cls_par_r ? i_par_win : i_crc_win;
    win_start  = alert_ts_r - TS_W'(win_len);
    // Write data of the commands still in the scheduler's pipeline: WL - 2 phases plus the
    // burst after the last WR (10 beats of BL8 with write CRC: 5 phases; BL16: 8 phases), which
    // is in the scheduler's output at most two cycles after the halt; two cycles of margin.
    drain_len  = 8'd4 + ((i_tphy_wrlat > TIM_W'(240)) ? 8'd62 :
                         8'((i_tphy_wrlat + TIM_W'(DRAIN_PH)) >> 2));
    gap_now    = i_lost_blocked ||
                 (alert_mode_r && i_lost_valid && ts_after(i_lost_ts, win_start)) ||
                 (alert_mode_r && (12'(win_len) > i_retire_dly));
    ent_need   = i_ent.valid &&
                 (i_ent.blocked || (alert_mode_r && ts_after(i_ent.ts, win_start)));
    ent_own    = !i_ent.col && is_pwr_cmd(i_ent.row.cmd);
    prea_skip  = 1'b0;
    for (int r = 0; r < NR; r++) begin
      if (prea_rank_r == (RANK_W + 1)'(r)) begin
        prea_skip = !(i_rank_en[r] && i_rank_idle_pwr[r] && !sched_pd_r[r] && !sched_sr_r[r]);
      end
    end
  end

  // A blocked PDE, PDX, SRE or SRX is re-issued when the scheduler's view of its rank is the
  // state that the command enters and the monitor's state allows the command (it does not when
  // the scheduler's view moved on, or for a command that stays illegal: a repeated entry, an
  // SRE with a bank open or a REF owed, a command in MPR mode); otherwise the entry is passed
  // over. The re-issue waits until the rank's power-state timing has passed (a re-issue that
  // the monitor blocked again would be lost, the history being frozen). The entry stays the
  // walk's current one while its request is held, so the condition is that of the request: a
  // power-down or self-refresh exit of the scheduler in the meantime (maintenance passes the
  // halt) can withdraw it.
  always_comb begin
    logic [RANK_W-1:0] er;
    logic              tgt_pd;
    logic              tgt_sr;
    er           = gb_rank(CFG, {i_ent.row.rank, i_ent.row.bg, i_ent.row.ba});
    tgt_pd       = (i_ent.row.cmd == CMD_PDE);
    tgt_sr       = (i_ent.row.cmd == CMD_SRE);
    own_ok       = 1'b0;
    own_busy_ent = 1'b0;
    for (int r = 0; r < NR; r++) begin
      if (er == RANK_W'(r)) begin
        own_ok       = i_rank_en[r] && (sched_pd_r[r] == tgt_pd) && (sched_sr_r[r] == tgt_sr) &&
                       i_rank_pwr_ok[r][i_ent.row.cmd[1:0]];
        own_busy_ent = i_rank_pwr_busy[r];
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      REC_IDLE: begin
        if (trig) begin
          state_nxt = limit_hit ? REC_FATAL : REC_DRAIN;
        end
      end
      REC_DRAIN: begin
        if (o_tmo) begin
          state_nxt = REC_FATAL;
        end else if (drain_r == '0) begin
          state_nxt = REC_WAIT;
        end
      end
      REC_WAIT: begin
        if (o_tmo) begin
          state_nxt = REC_FATAL;
        end else if (!alert_mode_r || (cls_valid_r && !i_alert_low)) begin
          state_nxt = REC_PREA;
        end
      end
      REC_PREA: begin
        if ((prea_rank_r >= (RANK_W + 1)'(NR)) && (prea_wait_r == '0)) begin
          state_nxt = REC_REPLAY;
        end
      end
      REC_REPLAY: begin
        if ((walk_r >= walk_n_r) && !mnt_valid_r && !pwr_wait_r) begin
          state_nxt = REC_DONE;
        end
      end
      REC_DONE:  state_nxt = REC_IDLE;
      REC_FATAL: state_nxt = REC_FATAL;
      default:   state_nxt = REC_FATAL;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REC_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Alert of this recovery: first start, class at its end. An alert that starts after the
  // window was fixed (PREA, REPLAY, DONE), or a block during the replay (the history is
  // frozen), starts another recovery.
  logic late;

  assign late = (state_r == REC_PREA) || (state_r == REC_REPLAY) || (state_r == REC_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_mode_r <= 1'b0;
      cls_valid_r  <= 1'b0;
      cls_par_r    <= 1'b0;
      alert_ts_r   <= '0;
      again_r      <= 1'b0;
      again_cls_r  <= 1'b0;
      again_par_r  <= 1'b0;
      again_blk_r  <= 1'b0;
    end else begin
      if ((state_r == REC_IDLE) && trig) begin
        alert_mode_r <= alert_trig;
        cls_valid_r  <= again_r && again_cls_r;
        cls_par_r    <= again_par_r;
        again_r      <= 1'b0;
        again_cls_r  <= 1'b0;
        again_blk_r  <= 1'b0;
        if (alert_trig && !again_r) begin
          alert_ts_r <= i_now;
        end
      end else if (((state_r == REC_DRAIN) || (state_r == REC_WAIT)) && a_start &&
                   !i_rec_off && !alert_mode_r) begin
        alert_mode_r <= 1'b1;
        alert_ts_r   <= i_now;
      end else if (late && a_start && !i_rec_off) begin
        again_r     <= 1'b1;
        again_cls_r <= 1'b0;
        alert_ts_r  <= i_now;
      end
      if (late && a_end && again_r) begin
        again_cls_r <= 1'b1;
        again_par_r <= a_par;
      end
      if (((state_r == REC_REPLAY) || (state_r == REC_DONE)) && i_block) begin
        again_blk_r <= 1'b1;
      end
      if (((state_r == REC_DRAIN) || (state_r == REC_WAIT)) && a_end && !cls_valid_r) begin
        cls_valid_r <= 1'b1;
        cls_par_r   <= a_par;
      end
    end
  end

  // Drain counter, PREA rank, history walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r     <= '0;
      prea_rank_r <= '0;
      prea_wait_r <= '0;
      walk_r      <= '0;
      walk_n_r    <= '0;
      walk_base_r <= '0;
    end else begin
      if ((state_r == REC_IDLE) && trig) begin
        drain_r <= drain_len;
      end else if ((state_r == REC_DRAIN) && (drain_r != '0)) begin
        drain_r <= drain_r - 8'd1;
      end
      if (state_r != REC_PREA) begin
        prea_rank_r <= '0;
      end else if (prea_skip || mnt_done) begin
        prea_rank_r <= prea_rank_r + (RANK_W + 1)'(1);
      end
      // The replay's first command waits i_prea_wait cycles after the cycle in which the last
      // PREA was issued (its ack): tRP where the monitor's rules do not check it before a
      // refresh or a mode-register write (0: the scheduler's timing alone).
      if (state_r != REC_PREA) begin
        prea_wait_r <= '0;
      end else if (mnt_done) begin
        prea_wait_r <= i_prea_wait;
      end else if (prea_wait_r != '0) begin
        prea_wait_r <= prea_wait_r - 8'd1;
      end
      if (state_r == REC_PREA) begin
        walk_r      <= '0;
        walk_n_r    <= i_count;
        walk_base_r <= i_oldest;
      end else if ((state_r == REC_REPLAY) && (walk_r < walk_n_r) && !mnt_valid_r &&
                   !pwr_wait_r) begin
        // One entry per cycle; a re-issue holds the walk until it is taken.
        if (!(ent_need && !i_ent.col) || (ent_own && !own_ok)) begin
          walk_r <= walk_r + (HIST_IDX_W + 1)'(1);
        end
      end else if ((state_r == REC_REPLAY) && mnt_done) begin
        walk_r <= walk_r + (HIST_IDX_W + 1)'(1);
      end
    end
  end

  assign o_hist_idx = walk_base_r + walk_r[HIST_IDX_W-1:0];

  // Maintenance request: PREA of a rank, or the re-issue of a history entry. A PDE, PDX, SRE or
  // SRX is not sent to MNT_RECOVERY: the scheduler and the refresh manager took the blocked one
  // as issued, so their timing refuses it again; it goes to the monitor's own row input, where
  // ard_cim takes it in a cycle in which the scheduler sends nothing, and its checks see it.
  assign mnt_done = mnt_valid_r && (mnt_own_r ? (i_row_take || !own_ok) : i_mnt_ack);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_valid_r <= 1'b0;
      mnt_own_r   <= 1'b0;
      mnt_cmd_r   <= '0;
    end else if (mnt_valid_r) begin
      if (mnt_done) begin
        mnt_valid_r <= 1'b0;
      end
    end else if ((state_r == REC_PREA) && (prea_rank_r < (RANK_W + 1)'(NR)) && !prea_skip) begin
      // A rank command names bank 0 of its rank in the global bank index {rank, bg, ba}.
      mnt_valid_r                                    <= 1'b1;
      mnt_own_r                                      <= 1'b0;
      mnt_cmd_r                                      <= '0;
      mnt_cmd_r.cmd                                  <= CMD_PREA;
      {mnt_cmd_r.rank, mnt_cmd_r.bg, mnt_cmd_r.ba} <= rank_gb(CFG, prea_rank_r[RANK_W-1:0]);
    end else if ((state_r == REC_REPLAY) && (walk_r < walk_n_r) && !pwr_wait_r && ent_need &&
                 !i_ent.col && (!ent_own || (own_ok && !own_busy_ent))) begin
      mnt_valid_r <= 1'b1;
      mnt_own_r   <= ent_own;
      mnt_cmd_r   <= i_ent.row;
    end
  end

  // After an own re-issue the scheduler's timing counts from the blocked command, which came
  // earlier: the walk and the halt wait until the monitor's tCKE, tXP, tXS and tXSDLL of the
  // rank have passed (the shadow state takes the command at the edge after it is taken).
  logic [RANK_W-1:0] own_rank;
  logic [RANK_W-1:0] sched_rank;
  logic              own_busy;

  always_comb begin
    own_rank   = gb_rank(CFG, {mnt_cmd_r.rank, mnt_cmd_r.bg, mnt_cmd_r.ba});
    sched_rank = gb_rank(CFG, {i_sched_row.rank, i_sched_row.bg, i_sched_row.ba});
    own_busy   = 1'b0;
    for (int r = 0; r < NR; r++) begin
      if (own_rank == RANK_W'(r)) begin
        own_busy = i_rank_pwr_busy[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwr_wait_r <= 1'b0;
    end else if (mnt_valid_r && mnt_own_r && i_row_take) begin
      pwr_wait_r <= 1'b1;
    end else if (!own_busy) begin
      pwr_wait_r <= 1'b0;
    end
  end

  // The scheduler's power state of each rank, kept from its own row commands before the
  // injection: the state in which its timing engine and the refresh manager hold the rank. The
  // scheduler sends no PREA to a rank in power-down or self-refresh, whatever the monitor's view.
  // At DDR5 these commands have no form and never reach the DRAM (the DDR5 channel issues none).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_pd_r <= '0;
      sched_sr_r <= '0;
    end else if (CFG.PROTO != PROTO_DDR5) begin
      for (int r = 0; r < NR; r++) begin
        if (i_sched_row.valid && is_pwr_cmd(i_sched_row.cmd) && (sched_rank == RANK_W'(r))) begin
          sched_pd_r[r] <= (i_sched_row.cmd == CMD_PDE);
          sched_sr_r[r] <= (i_sched_row.cmd == CMD_SRE);
        end
      end
    end
  end

  // mnt_cmd_r.valid is set with the request (the scheduler ignores the phase)
  always_comb begin
    o_mnt_cmd       = mnt_cmd_r;
    o_mnt_cmd.valid = mnt_valid_r && !mnt_own_r;
    o_mnt_cmd.phase = '0;
  end

  assign o_mnt_valid = mnt_valid_r && !mnt_own_r;
  assign o_mnt_replay = mnt_valid_r && !mnt_own_r && i_mnt_ack && (state_r == REC_REPLAY);

  always_comb begin
    o_row       = mnt_cmd_r;
    o_row.valid = mnt_valid_r && mnt_own_r && own_ok && !own_busy_ent;
    o_row.phase = '0;
  end

  // Write re-pend, one per cycle while walking
  always_comb begin
    o_repend_valid = (state_r == REC_REPLAY) && (walk_r < walk_n_r) && !mnt_valid_r &&
                     !pwr_wait_r && ent_need && i_ent.col;
    o_repend_idx   = i_ent.qidx;
  end

  assign o_repend_evt = o_repend_valid;

  // Consecutive recoveries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consec_r <= '0;
      quiet_r  <= '0;
    end else begin
      if ((state_r == REC_IDLE) && trig) begin
        consec_r <= (consec_r != '1) ? consec_r + 8'd1 : consec_r;
        quiet_r  <= '0;
      end else if (state_r == REC_IDLE) begin
        if (quiet_r >= i_quiet) begin
          consec_r <= '0;
        end else begin
          quiet_r <= quiet_r + 16'd1;
        end
      end
    end
  end

  // REF counts. A REF of the alert window that reached the bus may or may not have been
  // executed by the DRAM (DDR4 SDRAM standard, "Command/Address Parity": the commands around
  // the failing one), and its re-issue is: the rank's count of REFs since its last SRX or mode
  // change is then uncertain, which matters for the extra REFs of the 2x / 4x mode after
  // the next SRX (the monitor's state and the refresh manager take o_ref_unsure). A blocked
  // REF never reached the bus and its re-issue is its only execution. A history entry lost
  // from the window, or a lost blocked entry, may have been a REF of any rank.
  logic [NR-1:0] unsure_r;
  logic          lost_in_win;
  logic          unsure_lost;

  assign lost_in_win = alert_mode_r && i_lost_valid && ts_after(i_lost_ts, win_start);
  assign unsure_lost = i_lost_blocked || lost_in_win;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsure_r <= '0;
    end else if ((state_r == REC_IDLE) || (state_r == REC_DONE)) begin
      unsure_r <= '0;
    end else if (o_lost_ack && unsure_lost) begin
      unsure_r <= '1;
    end else if ((state_r == REC_REPLAY) && (walk_r < walk_n_r) && !mnt_valid_r && ent_need &&
                 !i_ent.col && !i_ent.blocked && (i_ent.row.cmd == CMD_REF)) begin
      for (int r = 0; r < NR; r++) begin
        if (gb_rank(CFG, {i_ent.row.rank, i_ent.row.bg, i_ent.row.ba}) == RANK_W'(r)) begin
          unsure_r[r] <= 1'b1;
        end
      end
    end
  end

  assign o_ref_unsure = (state_r == REC_DONE) ? unsure_r : '0;

  assign o_limit      = (state_r == REC_IDLE) && trig && limit_hit;
  assign o_gap        = (state_r == REC_PREA) && (state_nxt == REC_REPLAY) && gap_now;
  assign o_done       = (state_r == REC_DONE);
  assign o_done_alert = (state_r == REC_DONE) && alert_mode_r;
  assign o_lost_ack   = (state_r == REC_PREA) && (state_nxt == REC_REPLAY);
  assign o_freeze     = (state_r == REC_REPLAY);
  assign o_clear      = (state_r == REC_DONE);
  assign o_halt       = (state_r != REC_IDLE) || trig;
  assign o_retire_hold = (state_r != REC_IDLE) || trig || i_alert_low;
  assign o_state      = state_r;
  assign o_consec     = consec_r;

`ifndef SYNTHESIS
  // The maintenance request is held until acknowledged, and an ack only answers a request.
  a_mnt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_mnt_valid && !i_mnt_ack) |=> o_mnt_valid && $stable(
      o_mnt_cmd
  ));
  a_mnt_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_ack |-> o_mnt_valid);
  // Queue commands stay halted while a write is re-pended or a command is re-issued.
  a_halt_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_repend_valid || o_mnt_valid || o_row.valid) |-> o_halt);
  // The own row command is a power-down or self-refresh entry or exit of the replay, unchanged
  // until taken or withdrawn, and never taken when not requested.
  a_row_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row.valid |-> (is_pwr_cmd(
      o_row.cmd
  ) && (state_r == REC_REPLAY)));
  a_row_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_row.valid && !i_row_take) |=> (!o_row.valid || $stable(
      o_row
  )));
  a_row_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_take |-> o_row.valid);
`endif

endmodule
