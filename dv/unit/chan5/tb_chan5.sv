// tb_chan5: unit bench of the DDR5 parts of the channel module (server-ddr5): the DFI command
// adapter (ard_channel_ddr5_dfi), the timing adapter (ard_channel_ddr5_tim) and the scrub
// walker at DDR5 (ard_scrub_walk with CH_IDX 1), with the DDR4 walk of server-rdimm beside it.
// Function, one part after the other:
// 1. DFI: a random legal stream of the controller's row_cmd_t / col_cmd_t commands (every row
//    and column kind with a DDR5 form, rank commands on bank 0 of their rank, two-cycle
//    commands on any phase, phase 0 left free after a phase-3 start), random CA-parity
//    inversions, blocked-WR pulses and RESET_n changes. The DFI agent's DDR5 decoder (written
//    from the DDR5 truth table) turns the DFI phases back into commands; each is compared with
//    what was sent, with its nCK. The read data enable and its rank, the write-data mask, the
//    parity errors, o_ph0_busy and RESET_n are compared phase by phase with the bench's own
//    expectation: 8 phases from trddata_en (tphy_wrlat) phases after the command's phase.
// 2. Timing: per rank the classes without a DDR5 form are always blocked; a REFab blocks REF,
//    ACT of its rank for about tRFC and leaves the other rank free; the per-bank answers are
//    the DDR5 engine's.
// 3. Walker: random boxes and rank masks against chan5_walk_ref, at DDR5 and DDR4.
// Plusarg +SEED=<n>. Prints TEST PASSED or TEST FAILED.
`timescale 1ns / 1ps
module tb_chan5;
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import ard_ddr5_tim_pkg::*;
  import chan5_tb_pkg::*;

  localparam cfg_t CFG = CFG_SERVER_DDR5_CTRL;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned DFI_CYCLES = 8000;
  localparam int unsigned WALK_BOXES = 60;

  logic clk;
  logic rst_n;
  int   errors;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: %s", msg);
  endtask

  // -------------------------------------------------------------------------------------------
  // DUTs
  // -------------------------------------------------------------------------------------------
  dfi_cfg_t                          dfi;
  row_cmd_t                          d_row;
  col_cmd_t                          d_col;
  logic     [DFI_PHASES-1:0]         d_par_inv;
  logic                              d_wr_drop;
  logic     [PHASE_W-1:0]            d_wr_drop_phase;
  logic                              d_reset_n;
  logic                              ph0_busy;
  logic     [DFI_PHASES-1:0][D5_CA_W-1:0] dfi_ca;
  logic     [DFI_PHASES-1:0][NR-1:0] dfi_cs_n;
  logic     [DFI_PHASES-1:0]         dfi_par;
  logic     [DFI_PHASES-1:0]         dfi_reset_n;
  logic     [DFI_PHASES-1:0]         rden;
  logic     [DFI_PHASES-1:0][NR-1:0] rden_cs_n;
  logic     [DFI_PHASES-1:0]         wrm;

  ard_channel_ddr5_dfi #(
    .CFG(CFG)
  ) u_dfi (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_dfi             (dfi),
    .i_row_cmd         (d_row),
    .i_col_cmd         (d_col),
    .i_par_inv         (d_par_inv),
    .i_wr_drop         (d_wr_drop),
    .i_wr_drop_phase   (d_wr_drop_phase),
    .i_reset_n         (d_reset_n),
    .o_ph0_busy        (ph0_busy),
    .o_dfi_ca          (dfi_ca),
    .o_dfi_cs_n        (dfi_cs_n),
    .o_dfi_parity_in   (dfi_par),
    .o_dfi_reset_n     (dfi_reset_n),
    .o_dfi_rddata_en   (rden),
    .o_dfi_rddata_cs_n (rden_cs_n),
    .o_wrdata_mask     (wrm)
  );

  row_cmd_t                                   t_row;
  col_cmd_t                                   t_col;
  phase_ok_t [NB-1:0]                         t_act;
  phase_ok_t [NB-1:0]                         t_pre;
  phase_ok_t [NB-1:0]                         t_rd;
  phase_ok_t [NB-1:0]                         t_wr;
  phase_ok_t [NR-1:0][NUM_RANK_CMDS-1:0]      t_rank;

  ard_channel_ddr5_tim #(
    .CFG(CFG)
  ) u_tim (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_tim     (D5_TIM_3200),
    .i_rank_en ({NR{1'b1}}),
    .i_row_cmd (t_row),
    .i_col_cmd (t_col),
    .o_act_ok  (t_act),
    .o_pre_ok  (t_pre),
    .o_rd_ok   (t_rd),
    .o_wr_ok   (t_wr),
    .o_rank_ok (t_rank)
  );

  line_addr_t           w_start;
  line_addr_t           w_end;
  line_addr_t           w_end4;  // the DDR4 walker's end corner
  logic [MAX_RANKS-1:0] w_ranks;
  logic                 w_load;
  logic                 w_next;
  line_addr_t           w5_addr;
  logic                 w5_last;
  line_addr_t           w4_addr;
  logic                 w4_last;

  ard_scrub_walk #(
    .CFG   (CFG),
    .CH_IDX(1)
  ) u_walk5 (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_start(w_start),
    .i_end  (w_end),
    .i_ranks(w_ranks),
    .i_load (w_load),
    .i_next (w_next),
    .o_addr (w5_addr),
    .o_last (w5_last)
  );

  ard_scrub_walk #(
    .CFG(CFG_SERVER_RDIMM)
  ) u_walk4 (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_start(w_start),
    .i_end  (w_end4),
    .i_ranks(w_ranks),
    .i_load (w_load),
    .i_next (w_next),
    .o_addr (w4_addr),
    .o_last (w4_last)
  );

  // -------------------------------------------------------------------------------------------
  // Part 1: DFI command adapter
  // -------------------------------------------------------------------------------------------
  typedef struct {
    longint                t;
    ard_ddr5_decode::kind_e kind;
    int unsigned           rank;
    int unsigned           bg;
    int unsigned           ba;
    int unsigned           row;
    int unsigned           col;
    int unsigned           mra;
    int unsigned           op;
    bit                    cw;
  } exp_cmd_t;

  exp_cmd_t             exp_q[$];
  bit [NR-1:0]          exp_rden[longint];  // nCK -> ranks with the read data enable
  bit                   exp_wrm[longint];   // nCK -> write-data mask
  longint               exp_par[$];         // nCK of an inverted parity
  ard_ddr5_decode       dec;
  int unsigned          n_cmd[string];

  function automatic logic [GBANK_W-1:0] rand_gb();
    return GBANK_W'($urandom_range(NB - 1));
  endfunction

  function automatic exp_cmd_t exp_of_row(row_cmd_t c, longint t);
    exp_cmd_t e;
    logic [GBANK_W-1:0] gb;
    gb     = {c.rank, c.bg, c.ba};
    e      = '{t: t, kind: ard_ddr5_decode::D5D_NOP, default: 0};
    e.rank = gb[5];
    unique case (c.cmd)
      CMD_ACT: begin
        e.kind = ard_ddr5_decode::D5D_ACT;
        e.bg   = gb[4:2];
        e.ba   = gb[1:0];
        e.row  = c.row;
      end
      CMD_PRE: begin
        e.kind = ard_ddr5_decode::D5D_PREPB;
        e.bg   = gb[4:2];
        e.ba   = gb[1:0];
      end
      CMD_PREA: e.kind = ard_ddr5_decode::D5D_PREAB;
      CMD_REF:  e.kind = ard_ddr5_decode::D5D_REFAB;
      default: begin
        e.kind = ard_ddr5_decode::D5D_MRW;
        e.op   = c.row[7:0];
        e.mra  = c.row[15:8];
        e.cw   = c.row[16];
      end
    endcase
    return e;
  endfunction

  function automatic exp_cmd_t exp_of_col(col_cmd_t c, longint t);
    exp_cmd_t e;
    logic [GBANK_W-1:0] gb;
    gb     = gbank_of(c.addr);
    e      = '{t: t, kind: ard_ddr5_decode::D5D_NOP, default: 0};
    e.rank = gb[5];
    e.bg   = gb[4:2];
    e.ba   = gb[1:0];
    e.col  = int'(c.addr.col) << 4;
    unique case (c.cmd)
      CMD_RD:  e.kind = ard_ddr5_decode::D5D_RD;
      CMD_RDA: e.kind = ard_ddr5_decode::D5D_RDA;
      CMD_WR:  e.kind = ard_ddr5_decode::D5D_WR;
      default: e.kind = ard_ddr5_decode::D5D_WRA;
    endcase
    return e;
  endfunction

  function automatic string dec_str(ard_ddr5_decode::cmd_t d);
    string k;
    k = ard_ddr5_decode::kind_name(d.kind);
    return $sformatf(
        "%s nCK %0d rank %0d bg %0d ba %0d row %0h col %0h",
        k,
        d.t,
        d.rank,
        d.bg,
        d.ba,
        d.row,
        d.col
    );
  endfunction

  function automatic string exp_str(exp_cmd_t e);
    string k;
    k = ard_ddr5_decode::kind_name(e.kind);
    return $sformatf(
        "%s nCK %0d rank %0d bg %0d ba %0d row %0h col %0h",
        k,
        e.t,
        e.rank,
        e.bg,
        e.ba,
        e.row,
        e.col
    );
  endfunction

  // The stream: place a row command and a column command on free phases of the cycle.
  task automatic dfi_part();
    int unsigned trd;
    int unsigned twl;
    bit          spill;       // the previous cycle's command spilled into phase 0
    bit          rst_prev;
    longint      k;           // cycle of the inputs being driven
    bit [3:0]    used;
    int          n_mismatch;
    exp_cmd_t    row_exp;     // this cycle's row command, queued in DFI order with the column's
    bit          row_sent;
    dec = new(NR);
    dec.parity_en = 1'b1;
    trd = $urandom_range(10, 120);
    twl = $urandom_range(12, 72);
    dfi = '0;
    dfi.ca_parity_en = 1'b1;
    dfi.trddata_en = TIM_W'(trd);
    dfi.tphy_wrlat = TIM_W'(twl);
    $display("chan5: DFI part, trddata_en %0d, tphy_wrlat %0d phases", trd, twl);
    d_row = '0;
    d_col = '0;
    d_par_inv = '0;
    d_wr_drop = 1'b0;
    d_wr_drop_phase = '0;
    d_reset_n = 1'b0;
    rst_prev = 1'b0;
    spill = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    k = 0;
    for (int cyc = 0; cyc < DFI_CYCLES + 40; cyc++) begin
      // Outputs of this cycle: the registers of the inputs of cycle k - 1.
      if (cyc > 0) begin
        if (ph0_busy !== spill) begin
          fail($sformatf("cycle %0d: o_ph0_busy %b, expected %b", k, ph0_busy, spill));
        end
        for (int q = 0; q < DFI_PHASES; q++) begin
          longint t;
          bit [NR-1:0] er;
          t = 4 * k + q;
          dec.phase(t, 14'(dfi_ca[q]), 4'(dfi_cs_n[q]) | 4'b1100, dfi_par[q]);
          er = exp_rden.exists(t) ? exp_rden[t] : '0;
          if ((rden[q] !== (er != '0)) || (rden_cs_n[q] !== ~er)) begin
            fail($sformatf("nCK %0d: rddata_en %b cs_n %b", t, rden[q], rden_cs_n[q]));
            fail($sformatf("  expected ranks %b", er));
          end
          if (wrm[q] !== (exp_wrm.exists(t) ? 1'b1 : 1'b0)) begin
            fail($sformatf("nCK %0d: write-data mask %b", t, wrm[q]));
          end
          if (dfi_reset_n[q] !== rst_prev) fail($sformatf("nCK %0d: RESET_n", t));
        end
      end
      // Inputs of cycle k (none in the last 40 cycles: the delayed windows drain).
      used = spill ? 4'b0001 : 4'b0000;
      spill = 1'b0;
      d_row = '0;
      d_col = '0;
      d_par_inv = '0;
      d_wr_drop = 1'b0;
      row_sent = 1'b0;
      if (cyc < DFI_CYCLES) begin
        if ($urandom_range(99) < 55) begin
          row_cmd_t r;
          int unsigned p;
          int unsigned sel;
          bit two;
          r   = '0;
          sel = $urandom_range(5);
          unique case (sel)
            0, 1: r.cmd = CMD_ACT;
            2: r.cmd = CMD_PRE;
            3: r.cmd = CMD_PREA;
            4: r.cmd = CMD_REF;
            default: r.cmd = CMD_MRS;
          endcase
          two = (r.cmd == CMD_ACT) || (r.cmd == CMD_MRS);
          if ((r.cmd == CMD_ACT) || (r.cmd == CMD_PRE)) begin
            {r.rank, r.bg, r.ba} = rand_gb();
          end else begin
            {r.rank, r.bg, r.ba} = rank_gb(CFG, RANK_W'($urandom_range(NR - 1)));
          end
          r.row = (r.cmd == CMD_MRS) ? ROW_W'($urandom_range(17'h1FFFF)) :
              ROW_W'($urandom_range(18'h3FFFF));
          p = $urandom_range(3);
          if (!used[p] && (!two || (p == 3) || !used[p+1])) begin
            r.valid = 1'b1;
            r.phase = PHASE_W'(p);
            d_row = r;
            used[p] = 1'b1;
            if (two && (p < 3)) used[p+1] = 1'b1;
            if (two && (p == 3)) spill = 1'b1;
            row_exp = exp_of_row(r, 4 * (k + 1) + p);
            row_sent = 1'b1;
            n_cmd[r.cmd.name()]++;
          end
        end
        if ($urandom_range(99) < 60) begin
          col_cmd_t c;
          int unsigned p;
          int unsigned sel;
          bit free;
          logic [LINE_ADDR_W-1:0] a;
          c   = '0;
          sel = $urandom_range(3);
          unique case (sel)
            0: c.cmd = CMD_RD;
            1: c.cmd = CMD_RDA;
            2: c.cmd = CMD_WR;
            default: c.cmd = CMD_WRA;
          endcase
          a = $urandom();
          a[24] = 1'b0;
          c.addr = line_addr_t'(a);
          c.qidx = 6'($urandom_range(31));
          p = $urandom_range(3);
          // Reads one burst apart at least, so that their enables never overlap.
          free = !used[p] && ((p == 3) || !used[p+1]);
          if (is_rd_cmd(c.cmd) && exp_rden.exists(4 * (k + 1) + p + trd - 1)) free = 1'b0;
          if (free) begin
            c.valid = 1'b1;
            c.phase = PHASE_W'(p);
            d_col = c;
            used[p] = 1'b1;
            if (p < 3) used[p+1] = 1'b1;
            if (p == 3) spill = 1'b1;
            // In DFI order: the column command before a row command of a later phase.
            if (row_sent && (row_exp.t > 4 * (k + 1) + p)) begin
              exp_q.push_back(exp_of_col(c, 4 * (k + 1) + p));
              exp_q.push_back(row_exp);
            end else begin
              if (row_sent) exp_q.push_back(row_exp);
              exp_q.push_back(exp_of_col(c, 4 * (k + 1) + p));
            end
            row_sent = 1'b0;
            n_cmd[c.cmd.name()]++;
            if (is_rd_cmd(c.cmd)) begin
              for (int i = 0; i < 8; i++) begin
                longint t;
                t = 4 * (k + 1) + p + trd + i;
                exp_rden[t] = exp_rden.exists(t) ? exp_rden[t] : '0;
                exp_rden[t][gbank_of(c.addr) >> 5] = 1'b1;
              end
            end
          end
        end
        if (row_sent) exp_q.push_back(row_exp);
        for (int q = 0; q < DFI_PHASES; q++) begin
          if ($urandom_range(99) < 2) begin
            d_par_inv[q] = 1'b1;
            exp_par.push_back(4 * (k + 1) + q);
          end
        end
        if ($urandom_range(99) < 5) begin
          int unsigned p;
          p = $urandom_range(3);
          d_wr_drop = 1'b1;
          d_wr_drop_phase = PHASE_W'(p);
          for (int i = 0; i < 8; i++) exp_wrm[4*(k+1)+p+twl+i] = 1'b1;
        end
        if ($urandom_range(999) < 5) d_reset_n = !d_reset_n;
        if (cyc == 10) d_reset_n = 1'b1;
      end
      rst_prev = d_reset_n;
      @(posedge clk);
      #1;
      k++;
    end
    dec.finish(4 * k);
    // Decoded commands against the sent ones, in order.
    n_mismatch = 0;
    if (dec.cmd_q.size() != exp_q.size()) begin
      fail($sformatf("decoded %0d commands, sent %0d", dec.cmd_q.size(), exp_q.size()));
    end
    for (int i = 0; i < dec.cmd_q.size() && i < exp_q.size(); i++) begin
      ard_ddr5_decode::cmd_t d;
      exp_cmd_t e;
      bit ok;
      d  = dec.cmd_q[i];
      e  = exp_q[i];
      ok = (d.t == e.t) && (d.kind == e.kind) && (d.rank == e.rank);
      if (e.kind inside {ard_ddr5_decode::D5D_ACT, ard_ddr5_decode::D5D_PREPB,
                         ard_ddr5_decode::D5D_RD, ard_ddr5_decode::D5D_RDA,
                         ard_ddr5_decode::D5D_WR, ard_ddr5_decode::D5D_WRA}) begin
        ok &= (d.bg == e.bg) && (d.ba == e.ba);
      end
      if (e.kind == ard_ddr5_decode::D5D_ACT) ok &= (d.row == e.row);
      if (e.kind inside {ard_ddr5_decode::D5D_RD, ard_ddr5_decode::D5D_RDA,
                         ard_ddr5_decode::D5D_WR, ard_ddr5_decode::D5D_WRA}) begin
        ok &= (d.col == e.col) && d.bl_mr;
      end
      if (e.kind inside {ard_ddr5_decode::D5D_WR, ard_ddr5_decode::D5D_WRA}) ok &= !d.wr_partial;
      if (e.kind == ard_ddr5_decode::D5D_MRW) begin
        ok &= (d.mra == e.mra) && (d.op == e.op) && (d.cw == e.cw);
      end
      if (!ok) begin
        n_mismatch++;
        fail($sformatf("command %0d: decoded %s %s", i, dec_str(d), d.note));
        fail($sformatf("  sent %s", exp_str(e)));
      end
    end
    if (dec.par_err_q.size() != exp_par.size()) begin
      int unsigned nd;
      nd = dec.par_err_q.size();
      fail($sformatf("parity errors: %0d decoded, %0d inverted", nd, exp_par.size()));
    end else begin
      foreach (exp_par[i]) begin
        if (dec.par_err_q[i] != exp_par[i]) begin
          longint td;
          td = dec.par_err_q[i];
          fail($sformatf("parity error at nCK %0d, inverted at %0d", td, exp_par[i]));
        end
      end
    end
    $display("chan5: DFI part: %0d commands sent and decoded (%0d mismatches), %0d read bursts",
             exp_q.size(), n_mismatch, n_cmd["CMD_RD"] + n_cmd["CMD_RDA"]);
    foreach (n_cmd[s]) begin
      if (n_cmd[s] == 0) fail($sformatf("no %s sent", s));
    end
    if (n_cmd.size() != 9) fail($sformatf("only %0d command kinds sent", n_cmd.size()));
  endtask

  // -------------------------------------------------------------------------------------------
  // Part 2: timing adapter
  // -------------------------------------------------------------------------------------------
  // Commands reach the adapter at the clock edge after they are driven; an answer of cycle c is
  // for a command of cycle c + 2.
  task automatic tim_check_cycle(int c);
    for (int r = 0; r < NR; r++) begin
      for (int k = 0; k < NUM_RANK_CMDS; k++) begin
        if (!(k inside {RCMD_PREA, RCMD_REF, RCMD_MRS}) && !t_rank[r][k].blocked) begin
          fail($sformatf("cycle %0d: rank %0d class %0d (no DDR5 form) not blocked", c, r, k));
        end
      end
    end
    if ((t_act !== u_tim.u_timing_ddr5.o_act_ok) || (t_pre !== u_tim.u_timing_ddr5.o_pre_ok) ||
        (t_rd !== u_tim.u_timing_ddr5.o_rd_ok) || (t_wr !== u_tim.u_timing_ddr5.o_wr_ok)) begin
      fail($sformatf("cycle %0d: per-bank answers differ from the DDR5 engine's", c));
    end
  endtask

  task automatic tim_part();
    int rfc_cyc;
    int first_free;
    logic [GBANK_W-1:0] gb;
    rfc_cyc = (int'(D5_TIM_3200.rfc) + 3) / 4;
    t_row = '0;
    t_col = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int c = 0; c < 40; c++) begin
      @(posedge clk);
      #1;
      tim_check_cycle(c);
    end
    for (int r = 0; r < NR; r++) begin
      if (t_rank[r][RCMD_REF].blocked || t_rank[r][RCMD_PREA].blocked ||
          t_rank[r][RCMD_MRS].blocked) begin
        fail($sformatf("rank %0d: REF, PREA or MRS blocked on an idle subchannel", r));
      end
    end
    // REFab to rank 1 on phase 0
    t_row       = '0;
    t_row.valid = 1'b1;
    t_row.cmd   = CMD_REF;
    {t_row.rank, t_row.bg, t_row.ba} = rank_gb(CFG, RANK_W'(1));
    @(posedge clk);
    #1;
    t_row = '0;
    first_free = -1;
    gb = rank_gb(CFG, RANK_W'(1)) | GBANK_W'(7);
    for (int c = 1; c < rfc_cyc + 10; c++) begin
      tim_check_cycle(c);
      if (t_rank[0][RCMD_REF].blocked || t_act[7].blocked) begin
        fail($sformatf("cycle %0d after REFab of rank 1: rank 0 blocked", c));
      end
      if ((first_free < 0) && !t_rank[1][RCMD_REF].blocked && !t_act[gb].blocked) begin
        first_free = c;
      end
      if ((first_free >= 0) && (t_rank[1][RCMD_REF].blocked || t_act[gb].blocked)) begin
        fail($sformatf("cycle %0d: rank 1 blocked again after tRFC", c));
      end
      @(posedge clk);
      #1;
    end
    // REF, ACT of rank 1 are legal again tRFC (rounded up to cycles) after the REFab, whose
    // answer comes two cycles ahead.
    if ((first_free < rfc_cyc - 3) || (first_free > rfc_cyc)) begin
      fail($sformatf("rank 1 free %0d cycles after REFab, tRFC %0d", first_free, rfc_cyc));
    end
    $display("chan5: timing part: rank 1 free again %0d cycles after REFab (tRFC %0d cycles)",
             first_free, rfc_cyc);
  endtask

  // -------------------------------------------------------------------------------------------
  // Part 3: scrub walker
  // -------------------------------------------------------------------------------------------
  // One walker through two passes of its box (i_next on the last address returns to the
  // first), compared step by step with the reference's list.
  task automatic walk_one(bit ddr5, int b, chan5_walk_ref r, ref longint steps);
    w_load = 1'b1;
    @(posedge clk);
    #1;
    w_load = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      foreach (r.addr_q[i]) begin
        bit [31:0] a;
        bit        last;
        a    = ddr5 ? 32'(w5_addr) : 32'(w4_addr);
        last = ddr5 ? w5_last : w4_last;
        if ((a !== r.addr_q[i]) || (last !== (i == r.addr_q.size() - 1))) begin
          string pr;
          pr = ddr5 ? "DDR5" : "DDR4";
          fail($sformatf("box %0d %s pass %0d step %0d: %h last %b", b, pr, pass, i, a, last));
          fail($sformatf("  expected %h", r.addr_q[i]));
        end
        w_next = 1'b1;
        @(posedge clk);
        #1;
        w_next = 1'b0;
        steps++;
      end
    end
  endtask

  task automatic walk_part();
    chan5_walk_ref ref5;
    chan5_walk_ref ref4;
    longint        steps;
    ref5    = new(1'b1, 1, NR);
    ref4    = new(1'b0, 0, CFG_SERVER_RDIMM.NUM_RANKS);
    steps   = 0;
    w_load  = 1'b0;
    w_next  = 1'b0;
    w_start = '0;
    w_end   = '0;
    w_end4  = '0;
    w_ranks = '0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int b = 0; b < WALK_BOXES; b++) begin
      bit [31:0] s;
      bit [31:0] e;
      bit [31:0] e4;
      // Random corners (every bit random, so that the ignored bits are exercised), then small
      // spans of column, bank and row, wrapping around in some of the boxes.
      s        = $urandom();
      e        = $urandom();
      if (s[23:7] > 17'h1FFF0) s[23:7] = 17'h00100;  // no DDR4 row span across bit 17
      e[6:0]   = s[6:0] + 7'($urandom_range((b % 4 == 0) ? 127 : 5));
      e[29:25] = s[29:25] + 5'($urandom_range((b % 5 == 0) ? 31 : 4));
      e[23:7]  = s[23:7] + 17'($urandom_range(2));
      e[24]    = s[24];
      if (b % 7 == 3) e[29:25] = s[29:25];
      // Bit 24 of a corner is not part of the DDR5 row: a different value must change nothing.
      // The DDR4 walker (bit 24 is its row bit R17) gets the end corner with the start's bit 24.
      e4 = e;
      if (b % 3 == 1) e[24] = !s[24];
      w_start = line_addr_t'(s);
      w_end   = line_addr_t'(e);
      w_end4  = line_addr_t'(e4);
      w_ranks = 4'($urandom());
      ref5.build(s, e, w_ranks);
      ref4.build(s, e4, w_ranks);
      walk_one(1'b1, b, ref5, steps);
      walk_one(1'b0, b, ref4, steps);
    end
    $display("chan5: walker part: %0d boxes, %0d steps compared", WALK_BOXES, steps);
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    dfi = '0;
    t_row = '0;
    t_col = '0;
    w_start = '0;
    w_end = '0;
    w_end4 = '0;
    w_ranks = '0;
    w_load = 1'b0;
    w_next = 1'b0;
    d_row = '0;
    d_col = '0;
    d_par_inv = '0;
    d_wr_drop = 1'b0;
    d_wr_drop_phase = '0;
    d_reset_n = 1'b0;
    dfi_part();
    tim_part();
    walk_part();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
