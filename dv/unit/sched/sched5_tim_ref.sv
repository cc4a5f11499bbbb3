// sched5_tim_ref: reference DDR5 bank state, timing and command placement of the scheduler unit
// bench at server-ddr5 (one subchannel), written from the DDR5 rules and the DDR5 page's
// definitions (global bank index {rank, bg[2:0], ba[1:0]}: rank = index / 32, bank group =
// (index / 4) % 8; a rank command names bank 0 of its rank; two-cycle commands), not from the
// scheduler's code. It plays the DDR5 timing engine: every cycle c it answers, per global bank
// (ACT, PRE, RD, WR) and per rank (REF, PREA; every other class blocked, as the channel maps
// them), the earliest legal phase of cycle c+2 from the commands that were in the scheduler's
// output register up to cycle c-1, with probability BLOCK_PCT percent per answer blocking an
// answer that is legal. It plays the DFI command stage's phase-0 flag (o_ph0_busy: set in the
// cycle after a two-cycle command on phase 3). It checks every command in the output register:
// bank state (ACT to a closed bank, PRE and column commands to an open bank and its row),
// rank commands named by bank 0 of a rank and only REF and PREA, every DDR5 timing rule against
// all earlier commands (the two in flight included), the answer given two cycles before, and
// the CA placement: ACT and the column commands take two phases, PRE, PREA and REF one; the
// phases of the two slots do not overlap; after a two-cycle command on phase 3, phase 0 of the
// next cycle is free. Times are absolute nCK from a command's first cycle: 4 x cycle + phase.
module sched5_tim_ref
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_tim_pkg::*;
#(
  parameter cfg_t        CFG       = CFG_SERVER_RDIMM,
  parameter string       NAME      = "",
  parameter int unsigned BLOCK_PCT = 5
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  d5_tim_cfg_t                                    i_tim,
  input  row_cmd_t                                       i_row_cmd,
  input  col_cmd_t                                       i_col_cmd,
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                 o_act_ok,
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                 o_pre_ok,
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                 o_rd_ok,
  output phase_ok_t [CFG.NUM_GBANKS-1:0]                 o_wr_ok,
  output phase_ok_t [CFG.NUM_RANKS-1:0][NUM_RANK_CMDS-1:0] o_rank_ok,
  output logic                                           o_ph0_busy,
  // Reference bank state for the bench's checks (after the commands of this cycle)
  output logic [CFG.NUM_GBANKS-1:0]                      o_open,
  output logic [CFG.NUM_GBANKS-1:0][ROW_W-1:0]           o_row,
  output int                                             o_errors
);

  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned BPR = 32;  // banks of a DDR5 rank
  localparam int unsigned NG = 8;  // bank groups of a DDR5 rank
  localparam longint BL = 8;  // BL16 burst on the data bus, nCK
  localparam longint NEVER = -100000;

  longint t_act[NB];
  longint t_rd[NB];
  longint t_wr[NB];
  longint t_pre[NB];
  bit     open_b[NB];
  logic [ROW_W-1:0] row_b[NB];
  longint t_act4[NR][4];
  longint t_ref[NR];
  longint t_pre_r[NR];  // last precharge command (PRE or PREA) of the rank
  longint t_rd_g[NR][NG];
  longint t_wr_g[NR][NG];
  longint t_rd_r[NR];
  longint t_wr_r[NR];
  longint t_act_g[NR][NG];
  longint cyc;
  int     errors;
  bit     spill;  // the previous cycle's output held a two-cycle command on phase 3
  phase_ok_t act_ans[3][NB];
  phase_ok_t pre_ans[3][NB];
  phase_ok_t rd_ans[3][NB];
  phase_ok_t wr_ans[3][NB];
  phase_ok_t rank_ans[3][NR][NUM_RANK_CMDS];

  function automatic longint mx(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint v(input logic [D5_TIM_W-1:0] x);
    return longint'(x);
  endfunction

  function automatic longint pre_n(input logic p);
    return p ? 1 : 0;
  endfunction

  // Write recovery: from the end of the write burst (WR + CWL + BL) by tWR
  function automatic longint wr_rec();
    return v(i_tim.cwl) + BL + v(i_tim.wr);
  endfunction

  function automatic longint e_act(input int unsigned b);
    int     r;
    int     g;
    longint e;
    r = b / BPR;
    g = (b % BPR) / 4;
    e = mx(t_pre[b] + v(i_tim.rp), t_act[b] + v(i_tim.rc));
    for (int k = 0; k < NG; k++) begin
      e = mx(e, t_act_g[r][k] + ((k == g) ? v(i_tim.rrd_l) : v(i_tim.rrd_s)));
    end
    e = mx(e, t_act4[r][3] + v(i_tim.faw));
    e = mx(e, t_ref[r] + v(i_tim.rfc));
    return e;
  endfunction

  function automatic longint e_pre(input int unsigned b);
    longint e;
    e = mx(t_act[b] + v(i_tim.ras), t_rd[b] + v(i_tim.rtp));
    e = mx(e, t_wr[b] + wr_rec());
    return e;
  endfunction

  function automatic longint e_pre_cmd(input int unsigned b);
    return mx(e_pre(b), t_pre_r[b/BPR] + v(i_tim.ppd));
  endfunction

  // Column command to bank b: tRCD, the bank-group, rank and data-bus rules
  function automatic longint e_col(input int unsigned b, input bit is_wr);
    int     r;
    int     g;
    longint e;
    r = b / BPR;
    g = (b % BPR) / 4;
    e = t_act[b] + v(i_tim.rcd);
    // A read may be an RDA, whose internal precharge must not start inside the write recovery
    // of the bank: the DDR5 timing engine answers RD and RDA alike and holds every read of the
    // bank until WR + CWL + BL + tWR - tRTP (doc/units/timing_ddr5.rst)
    if (!is_wr) begin
      e = mx(e, t_wr[b] + wr_rec() - v(i_tim.rtp));
    end
    for (int q = 0; q < NR; q++) begin
      if (q == r) begin
        for (int k = 0; k < NG; k++) begin
          if (!is_wr) begin
            e = mx(e, t_rd_g[q][k] + mx(BL, (k == g) ? v(i_tim.ccd_l) : v(i_tim.ccd_s)));
            e = mx(e, t_wr_g[q][k] + v(i_tim.cwl) + BL +
                   ((k == g) ? v(i_tim.wtr_l) : v(i_tim.wtr_s)));
          end else begin
            e = mx(e, t_wr_g[q][k] + mx(BL, (k == g) ? v(i_tim.ccd_l_wr) : v(i_tim.ccd_s_wr)));
          end
        end
      end else begin
        if (!is_wr) begin
          e = mx(e, t_rd_r[q] + BL + v(i_tim.rtr_rd) + pre_n(i_tim.rd_pre2));
          // Read data of this rank after the write data of the other: the write burst ends at
          // WR + CWL + BL, the read data starts at RD + CL
          e = mx(e, t_wr_r[q] + mx(BL, v(i_tim.cwl) + BL + v(i_tim.rtr_rd) +
                                       pre_n(i_tim.rd_pre2) - v(i_tim.cl)));
        end else begin
          e = mx(e, t_wr_r[q] + BL + v(i_tim.rtr_wr) + pre_n(i_tim.wr_pre2));
        end
      end
      // Write after a read of any rank: RL + BL + 2 - WL, the extra gap and the preambles
      if (is_wr) begin
        longint rtw;
        rtw = v(i_tim.cl) + BL + 2 + v(i_tim.rtw_extra) + pre_n(i_tim.rd_pre2);
        rtw = rtw + pre_n(i_tim.wr_pre2) - v(i_tim.cwl);
        e   = mx(e, t_rd_r[q] + mx(BL, rtw));
      end
    end
    return e;
  endfunction

  function automatic longint e_ref(input int r);
    longint e;
    e = t_ref[r] + v(i_tim.rfc);
    for (int k = 0; k < BPR; k++) begin
      e = mx(e, t_pre[r*BPR+k] + v(i_tim.rp));
    end
    return e;
  endfunction

  function automatic longint e_prea(input int r);
    longint e;
    e = t_pre_r[r] + v(i_tim.ppd);
    for (int k = 0; k < BPR; k++) begin
      if (open_b[r*BPR+k]) begin
        e = mx(e, e_pre(r * BPR + k));
      end
    end
    return e;
  endfunction

  function automatic phase_ok_t answer(input longint e, input longint tc);
    phase_ok_t a;
    a.blocked = e > 4 * tc + 3;
    a.phase   = (e <= 4 * tc) ? 2'd0 : PHASE_W'(e - 4 * tc);
    if (a.blocked) a.phase = 2'd0;
    if (!a.blocked && ($urandom_range(99) < BLOCK_PCT)) a.blocked = 1'b1;
    return a;
  endfunction

  function automatic void err(input string msg);
    errors++;
    if (errors <= 20) $display("%s ERROR cycle %0d: %s", NAME, cyc, msg);
  endfunction

  function automatic void check_ans(input phase_ok_t a, input int phase, input string what);
    if (a.blocked || (phase < int'(a.phase))) begin
      err($sformatf(
          "%s on phase %0d against the timing answer (blocked %0d, phase %0d)",
          what,
          phase,
          a.blocked,
          a.phase
          ));
    end
  endfunction

  // CA phases of a row-slot command: PRE (PREpb), PREA (PREab) and REF (REFab) one, ACT two
  function automatic int row_width(input cmd_e cmd);
    return ((cmd == CMD_PRE) || (cmd == CMD_PREA) || (cmd == CMD_REF)) ? 1 : 2;
  endfunction

  function automatic void do_row(input row_cmd_t c, input int slot);
    longint t;
    int     r;
    int     b;
    t = 4 * cyc + longint'(c.phase);
    b = int'({c.rank, c.bg, c.ba});
    r = b / BPR;
    if (b >= NB) begin
      err($sformatf("row command to global bank %0d", b));
      return;
    end
    case (c.cmd)
      CMD_ACT: begin
        if (open_b[b]) err($sformatf("ACT to open bank %0d", b));
        if (t < e_act(b)) err($sformatf("ACT bank %0d at %0d before %0d", b, t, e_act(b)));
        check_ans(act_ans[slot][b], int'(c.phase), $sformatf("ACT bank %0d", b));
        open_b[b] = 1'b1;
        row_b[b]  = c.row;
        t_act[b]  = t;
        t_act_g[r][(b%BPR)/4] = t;
        for (int k = 3; k > 0; k--) t_act4[r][k] = t_act4[r][k-1];
        t_act4[r][0] = t;
      end
      CMD_PRE: begin
        if (!open_b[b]) err($sformatf("PRE to closed bank %0d", b));
        if (t < e_pre_cmd(b)) begin
          err($sformatf("PRE bank %0d at %0d before %0d", b, t, e_pre_cmd(b)));
        end
        check_ans(pre_ans[slot][b], int'(c.phase), $sformatf("PRE bank %0d", b));
        open_b[b]  = 1'b0;
        t_pre[b]   = t;
        t_pre_r[r] = t;
      end
      CMD_PREA: begin
        if ((b % BPR) != 0) err($sformatf("PREA names bank %0d, not bank 0 of a rank", b));
        if (t < e_prea(r)) err($sformatf("PREA rank %0d at %0d before %0d", r, t, e_prea(r)));
        check_ans(rank_ans[slot][r][RCMD_PREA], int'(c.phase), $sformatf("PREA rank %0d", r));
        for (int k = 0; k < BPR; k++) begin
          if (open_b[r*BPR+k]) begin
            open_b[r*BPR+k] = 1'b0;
            t_pre[r*BPR+k]  = t;
          end
        end
        t_pre_r[r] = t;
      end
      CMD_REF: begin
        if ((b % BPR) != 0) err($sformatf("REF names bank %0d, not bank 0 of a rank", b));
        for (int k = 0; k < BPR; k++) begin
          if (open_b[r*BPR+k]) err($sformatf("REF rank %0d with bank %0d open", r, k));
        end
        if (t < e_ref(r)) err($sformatf("REF rank %0d at %0d before %0d", r, t, e_ref(r)));
        check_ans(rank_ans[slot][r][RCMD_REF], int'(c.phase), $sformatf("REF rank %0d", r));
        t_ref[r] = t;
      end
      default: err($sformatf("unexpected row command %0d", c.cmd));
    endcase
  endfunction

  function automatic void do_col(input col_cmd_t c, input int slot);
    longint t;
    int     r;
    int     g;
    int     b;
    bit     wr;
    t  = 4 * cyc + longint'(c.phase);
    b  = int'(gbank_of(c.addr));
    r  = b / BPR;
    g  = (b % BPR) / 4;
    wr = (c.cmd == CMD_WR) || (c.cmd == CMD_WRA);
    if (b >= NB) begin
      err($sformatf("column command to global bank %0d", b));
      return;
    end
    if (!open_b[b]) err($sformatf("column command to closed bank %0d", b));
    else if (row_b[b] != c.addr.row)
      err($sformatf("column command to bank %0d row %0h, open %0h", b, c.addr.row, row_b[b]));
    if (t < e_col(b, wr))
      err($sformatf("%s bank %0d at %0d before %0d", wr ? "WR" : "RD", b, t, e_col(b, wr)));
    check_ans(wr ? wr_ans[slot][b] : rd_ans[slot][b], int'(c.phase), $sformatf(
              "%s bank %0d", wr ? "WR" : "RD", b));
    if ((c.cmd == CMD_RDA) || (c.cmd == CMD_WRA)) begin
      longint tp;
      // The auto-precharge starts at tRTP after the RDA (not before tRAS after the ACT) or at
      // the write recovery after the WRA; it must respect the write recovery of earlier writes
      tp = wr ? (t + wr_rec()) : mx(t + v(i_tim.rtp), t_act[b] + v(i_tim.ras));
      if (!wr && (tp < t_wr[b] + wr_rec())) begin
        err($sformatf(
            "RDA bank %0d: auto-precharge at %0d inside the write recovery to %0d",
            b,
            tp,
            t_wr[b] + wr_rec()
            ));
      end
      open_b[b] = 1'b0;
      t_pre[b]  = tp;
    end
    if (wr) begin
      t_wr[b] = t;
      t_wr_g[r][g] = t;
      t_wr_r[r] = t;
    end else begin
      t_rd[b] = t;
      t_rd_g[r][g] = t;
      t_rd_r[r] = t;
    end
  endfunction

  // CA placement of the output register's two commands
  function automatic void check_place();
    int rp;
    int rw;
    int cp;
    int rb;
    int cb;
    rp = int'(i_row_cmd.phase);
    rw = row_width(i_row_cmd.cmd);
    cp = int'(i_col_cmd.phase);
    if (spill && ((i_row_cmd.valid && (rp == 0)) || (i_col_cmd.valid && (cp == 0)))) begin
      err("phase 0 used after a two-cycle command on phase 3");
    end
    if (i_row_cmd.valid && i_col_cmd.valid && (rp < cp + 2) && (cp < rp + rw)) begin
      err($sformatf(
          "row command on phases %0d..%0d overlaps the column command on %0d..%0d",
          rp,
          rp + rw - 1,
          cp,
          cp + 1
          ));
    end
    rb = int'({i_row_cmd.rank, i_row_cmd.bg, i_row_cmd.ba});
    cb = int'(gbank_of(i_col_cmd.addr));
    if (i_row_cmd.valid && i_col_cmd.valid && (i_row_cmd.cmd != CMD_REF) &&
        (i_row_cmd.cmd != CMD_PREA) && (rb == cb)) begin
      err("row and column command to one bank");
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cyc <= 0;
      errors = 0;
      spill = 1'b0;
      o_ph0_busy <= 1'b0;
      for (int b = 0; b < NB; b++) begin
        t_act[b] = NEVER;
        t_rd[b] = NEVER;
        t_wr[b] = NEVER;
        t_pre[b] = NEVER;
        open_b[b] = 1'b0;
        row_b[b] = '0;
      end
      for (int r = 0; r < NR; r++) begin
        t_ref[r] = NEVER;
        t_pre_r[r] = NEVER;
        t_rd_r[r] = NEVER;
        t_wr_r[r] = NEVER;
        for (int k = 0; k < 4; k++) t_act4[r][k] = NEVER;
        for (int k = 0; k < NG; k++) begin
          t_rd_g[r][k] = NEVER;
          t_wr_g[r][k] = NEVER;
          t_act_g[r][k] = NEVER;
        end
      end
      for (int s = 0; s < 3; s++) begin
        for (int b = 0; b < NB; b++) begin
          act_ans[s][b] = '{blocked: 1'b1, phase: '0};
          pre_ans[s][b] = '{blocked: 1'b1, phase: '0};
          rd_ans[s][b]  = '{blocked: 1'b1, phase: '0};
          wr_ans[s][b]  = '{blocked: 1'b1, phase: '0};
        end
        for (int r = 0; r < NR; r++) begin
          for (int k = 0; k < NUM_RANK_CMDS; k++) rank_ans[s][r][k] = '{blocked: 1'b1, phase: '0};
        end
      end
    end else begin
      int slot;
      slot = int'(cyc % 3);
      check_place();
      // The earlier phase first (the windows do not overlap when the placement is legal)
      if (i_row_cmd.valid && (!i_col_cmd.valid || (i_row_cmd.phase < i_col_cmd.phase))) begin
        do_row(i_row_cmd, slot);
        if (i_col_cmd.valid) do_col(i_col_cmd, slot);
      end else begin
        if (i_col_cmd.valid) do_col(i_col_cmd, slot);
        if (i_row_cmd.valid) do_row(i_row_cmd, slot);
      end
      // The DFI command stage: the second CA word of a two-cycle command on phase 3 takes
      // phase 0 of the next cycle
      spill = (i_row_cmd.valid && (row_width(i_row_cmd.cmd) == 2) && (i_row_cmd.phase == 2'd3)) ||
          (i_col_cmd.valid && (i_col_cmd.phase == 2'd3));
      o_ph0_busy <= spill;
      begin
        int ns;
        ns = int'((cyc + 3) % 3);
        for (int b = 0; b < NB; b++) begin
          act_ans[ns][b] = answer(e_act(b), cyc + 3);
          pre_ans[ns][b] = answer(e_pre_cmd(b), cyc + 3);
          rd_ans[ns][b]  = answer(e_col(b, 1'b0), cyc + 3);
          wr_ans[ns][b]  = answer(e_col(b, 1'b1), cyc + 3);
          o_act_ok[b]    <= act_ans[ns][b];
          o_pre_ok[b]    <= pre_ans[ns][b];
          o_rd_ok[b]     <= rd_ans[ns][b];
          o_wr_ok[b]     <= wr_ans[ns][b];
        end
        for (int r = 0; r < NR; r++) begin
          for (int k = 0; k < NUM_RANK_CMDS; k++) begin
            rank_ans[ns][r][k] = '{blocked: 1'b1, phase: '0};
          end
          rank_ans[ns][r][RCMD_REF]  = answer(e_ref(r), cyc + 3);
          rank_ans[ns][r][RCMD_PREA] = answer(e_prea(r), cyc + 3);
          for (int k = 0; k < NUM_RANK_CMDS; k++) o_rank_ok[r][k] <= rank_ans[ns][r][k];
        end
      end
      cyc <= cyc + 1;
    end
  end

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      o_open[b] = open_b[b];
      o_row[b]  = row_b[b];
    end
  end

  assign o_errors = errors;

endmodule
