// tb_cim5: unit testbench of the DDR5 rules of the command integrity monitor (ard_cim_ddr5, one
// subchannel of server-ddr5). Plusarg +SEED=<n>. Function: runs sections on three timing sets per
// seed (seed 1: the test plan's DDR5-3200 set, then a random small set; other seeds: two random
// small sets; then a random small set with fields above their legal maximum, which the reference
// saturates as the DDR5 timing page says), each with blocking on and with checking only: legal
// random traffic (nothing may be flagged or blocked) with single planted violations of every rule
// (each must be flagged with its rule code and, with blocking, leave as a deselect; a column
// command behind a blocked ACT must be refused as to a closed bank). The independent reference
// (cim5_tb_ref) gives the expected verdict of every command in phase order; the bench checks every
// cycle both slots' verdicts and final commands, the report of the cycle, the first-violation
// record across random status clears, the status bits and the counters. A section with checking off
// must flag and block nothing. Then parity flips of the timing copy must each give one fault pulse
// and the status bit, and a rewrite must clear the error. The run fails unless every rule was
// planted at least N_MIN times in each mode. Prints TEST PASSED only if every check ran and held.
`timescale 1ns / 1ps
module tb_cim5;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
  import ard_ddr5_tim_pkg::*;
  import ard_cim_ddr5_pkg::*;
  import cim5_tb_pkg::*;

  localparam ddr5_cfg_t CFG = CFG_SERVER_DDR5;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned N_MIN = 3;  // plants of every rule in each mode, per seed
  localparam int unsigned SEC_CYCLES = 8000;
  localparam int unsigned TARGET_TRIES = 150;  // cycles a rule is tried before the next one

  // Rules planted (every rule code of the monitor's DDR5 rules)
  localparam cim5_rule_e ALL_RULES[27] = '{
      RULE5_ACT_OPEN,
      RULE5_COL_CLOSED,
      RULE5_SAME_PHASE,
      RULE5_CMD_CODE,
      RULE5_RANK,
      RULE5_PH_HELD,
      RULE5_PH_SPILL,
      RULE5_TRCD,
      RULE5_TRP,
      RULE5_TRAS,
      RULE5_TRC,
      RULE5_TRTP,
      RULE5_TWR,
      RULE5_TCCD_S,
      RULE5_TCCD_L,
      RULE5_TRRD_S,
      RULE5_TRRD_L,
      RULE5_TWTR_S,
      RULE5_TWTR_L,
      RULE5_TFAW,
      RULE5_TCCD_S_WR,
      RULE5_TCCD_L_WR,
      RULE5_TPPD,
      RULE5_TMRD,
      RULE5_TMRW,
      RULE5_RTW,
      RULE5_RANK_SW
  };

  // -----------------------------------------------------------------------------------------
  // DUT
  // -----------------------------------------------------------------------------------------
  logic              clk;
  logic              rst_n;
  logic              check_en;
  logic              block_en;
  logic [NR-1:0]     rank_en;
  logic              tim_wr_valid;
  d5_tim_cfg_t       tim_wr;
  logic              flip_valid;
  logic [4:0]        flip_idx;
  d5_row_cmd_t       row_in;
  d5_col_cmd_t       col_in;
  d5_row_cmd_t       row_out;
  d5_col_cmd_t       col_out;
  logic              row_viol;
  rule5_t            row_rule;
  logic              col_viol;
  rule5_t            col_rule;
  cim5_viol_t        viol;
  logic              st_clr;
  logic              st_viol;
  logic              st_blocked;
  logic              st_ovf;
  logic              st_par;
  cim5_viol_t        first;
  logic [31:0]       viol_count;
  logic [31:0]       block_count;
  logic              fault_viol;
  logic              fault_par;

  ard_cim_ddr5 #(
    .CFG(CFG)
  ) u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_check_en      (check_en),
    .i_block_en      (block_en),
    .i_rank_en       (rank_en),
    .i_tim_wr_valid  (tim_wr_valid),
    .i_tim_wr        (tim_wr),
    .i_inj_flip_valid(flip_valid),
    .i_inj_flip_idx  (flip_idx),
    .i_row_cmd       (row_in),
    .i_col_cmd       (col_in),
    .o_row_cmd       (row_out),
    .o_col_cmd       (col_out),
    .o_row_viol      (row_viol),
    .o_row_rule      (row_rule),
    .o_col_viol      (col_viol),
    .o_col_rule      (col_rule),
    .o_viol          (viol),
    .o_dly           (),
    .o_par_err       (),
    .i_st_clr        (st_clr),
    .o_st_viol       (st_viol),
    .o_st_blocked    (st_blocked),
    .o_st_viol_ovf   (st_ovf),
    .o_st_tim_par    (st_par),
    .o_first         (first),
    .o_viol_count    (viol_count),
    .o_block_count   (block_count),
    .o_fault_viol    (fault_viol),
    .o_fault_tim_par (fault_par)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  // -----------------------------------------------------------------------------------------
  // Bench state
  // -----------------------------------------------------------------------------------------
  int unsigned seed;
  int unsigned fails;
  int unsigned missing;
  int unsigned checks;
  int unsigned plants[2][64];       // [blocking][rule]
  int unsigned deps;                // column commands behind a blocked planted ACT
  int unsigned legal_cmds;
  int unsigned par_pulses;          // timing-copy parity fault pulses seen
  cim5_tb_ref  rm;
  cim5_tb_gen  gen;
  longint      cyc;
  // Model of the status, record and counters since the last reset
  bit          m_st_viol;
  bit          m_st_blocked;
  bit          m_st_ovf;
  cim5_viol_t  m_first;
  longint      m_viol_cnt;
  longint      m_block_cnt;

  function automatic void fail(string msg);
    fails++;
    if (fails <= 40) $display("%t tb_cim5 FAIL: %s", $time, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic string rname(int unsigned r);
    cim5_rule_e e;
    e = cim5_rule_e'(r);
    return (r == 999) ? "OUTSIDE_LIST" : e.name();
  endfunction

  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return lo + ($urandom() % (hi - lo + 1));
  endfunction

  // A random small timing set with the DDR5 standard's relations (CWL = CL - 2, tRC above
  // tRAS + tRP, the long values not below the short ones, tFAW above four tRRD_S) and values
  // of a few nCK, so that the checks meet every phase offset.
  function automatic d5_tim_cfg_t rand_tim();
    d5_tim_cfg_t t;
    t           = D5_TIM_3200;
    t.cl        = 16'(urand(6, 16));
    t.cwl       = t.cl - 16'd2;
    t.rcd       = 16'(urand(3, 14));
    t.rp        = 16'(urand(2, 14));
    t.ras       = 16'(urand(4, 24));
    t.rc        = t.ras + t.rp + 16'(urand(1, 4));
    t.rtp       = 16'(urand(3, 10));
    t.wr        = 16'(urand(2, 18));
    t.ccd_s     = 16'(urand(1, 10));
    t.ccd_l     = t.ccd_s + 16'(urand(0, 8));
    t.ccd_s_wr  = 16'(urand(1, 10));
    t.ccd_l_wr  = t.ccd_s_wr + 16'(urand(0, 24));
    t.wtr_s     = 16'(urand(1, 6));
    t.wtr_l     = t.wtr_s + 16'(urand(0, 10));
    t.rtw_extra = 16'(urand(0, 3));
    t.rrd_s     = 16'(urand(3, 8));
    t.rrd_l     = t.rrd_s + 16'(urand(0, 4));
    t.faw       = 16'd4 * t.rrd_s + 16'(urand(1, 10));
    t.ppd       = 16'(urand(2, 4));
    t.rtr_rd    = 16'(urand(0, 3));
    t.rtr_wr    = 16'(urand(0, 3));
    t.rfc       = 16'(urand(100, 500));
    t.rfcsb     = 16'(urand(50, 200));
    t.refsbrd   = 16'(urand(10, 60));
    t.refi      = 16'(urand(1000, 7000));
    t.mrd       = 16'(urand(3, 24));
    t.mrw       = 16'(urand(3, 10));
    t.rd_pre2   = urand(0, 1);
    t.wr_pre2   = urand(0, 1);
    return t;
  endfunction

  // A set with fields above their legal maximum (DDR5 timing engine page, "Legal ranges": 127,
  // 255 for tRAS, tRC and tFAW): tRCD, tWTR_L, CL and CWL always, every other group by chance,
  // each value the maximum + 1 or random up to 0xFFFF. A group keeps the set's relations after
  // the saturation (an _S value above its maximum takes its _L value with it, tRAS or tRP
  // takes tRC); the reference saturates as the page says.
  function automatic d5_tim_cfg_t over_max(d5_tim_cfg_t t);
    d5_tim_cfg_t o;
    o = t;
    o.cl  = over(127);
    o.cwl = over(127);
    o.rcd = over(127);
    o.wtr_l = over(127);
    if (urand(0, 1) == 0) begin
      o.ras = over(255);
      o.rc  = over(255);
    end
    if (urand(0, 1) == 0) begin
      o.rp = over(127);
      o.rc = over(255);
    end
    if (urand(0, 1) == 0) o.rtp = over(127);
    if (urand(0, 1) == 0) o.wr = over(127);
    if (urand(0, 1) == 0) begin
      o.ccd_s = over(127);
      o.ccd_l = over(127);
    end else if (urand(0, 1) == 0) begin
      o.ccd_l = over(127);
    end
    if (urand(0, 1) == 0) begin
      o.ccd_s_wr = over(127);
      o.ccd_l_wr = over(127);
    end else if (urand(0, 1) == 0) begin
      o.ccd_l_wr = over(127);
    end
    if (urand(0, 1) == 0) o.wtr_s = over(127);
    if (urand(0, 1) == 0) o.rtw_extra = over(127);
    if (urand(0, 1) == 0) begin
      o.rrd_s = over(127);
      o.rrd_l = over(127);
    end else if (urand(0, 1) == 0) begin
      o.rrd_l = over(127);
    end
    if (urand(0, 1) == 0) o.faw = over(255);
    if (urand(0, 1) == 0) o.ppd = over(127);
    if (urand(0, 1) == 0) o.rtr_rd = over(127);
    if (urand(0, 1) == 0) o.rtr_wr = over(127);
    if (urand(0, 1) == 0) o.mrd = over(127);
    if (urand(0, 1) == 0) o.mrw = over(127);
    return o;
  endfunction

  function automatic logic [15:0] over(int unsigned max);
    return (urand(0, 2) == 0) ? 16'(max + 1) : 16'(urand(max + 1, 16'hffff));
  endfunction

  // -----------------------------------------------------------------------------------------
  // One cycle: drive on the falling edge, check the combinational outputs before the rising
  // edge, then the registered status, record and counters of the cycles before.
  // -----------------------------------------------------------------------------------------
  task automatic run_cycle(cim5_tb_cmd row, cim5_tb_cmd col, bit clr);
    int unsigned er;
    int unsigned ec;
    bit          rpass;
    bit          cpass;
    bit          any;
    bit          blk;
    cim5_viol_t  ev;
    d5_row_cmd_t xr;
    d5_col_cmd_t xc;
    string       what;
    @(negedge clk);
    if (row != null) row.cyc = cyc;
    if (col != null) col.cyc = cyc;
    row_in = (row != null) ? row.to_row() : '0;
    col_in = (col != null) ? col.to_col() : '0;
    st_clr = clr;
    #0.5;
    what = $sformatf("cycle %0d: %s / %s", cyc, (row != null) ? row.str() : "-",
                     (col != null) ? col.str() : "-");
    // Registered values reflect the cycles before this one.
    check(st_viol == m_st_viol && st_blocked == m_st_blocked && st_ovf == m_st_ovf, $sformatf(
          "status %b%b%b, expected %b%b%b (%s)",
          st_viol,
          st_blocked,
          st_ovf,
          m_st_viol,
          m_st_blocked,
          m_st_ovf,
          what
          ));
    check(first == m_first, $sformatf("first record %p, expected %p (%s)", first, m_first, what));
    check(64'(viol_count) == m_viol_cnt && 64'(block_count) == m_block_cnt, $sformatf(
          "counters %0d/%0d, expected %0d/%0d", viol_count, block_count, m_viol_cnt, m_block_cnt));
    rm.process(row, col, check_en, check_en && block_en, er, ec, rpass, cpass);
    check(er != 999 && ec != 999, $sformatf("reference rule outside the priority list (%s)", what));
    check(row_viol == (er != 0) && int'(row_rule) == int'(er), $sformatf(
          "row verdict %0b %s, expected %s (%s)", row_viol, row_rule.name(), rname(er), what));
    check(col_viol == (ec != 0) && int'(col_rule) == int'(ec), $sformatf(
          "column verdict %0b %s, expected %s (%s)", col_viol, col_rule.name(), rname(ec), what));
    xr       = row_in;
    xr.valid = (row != null) && rpass;
    xc       = col_in;
    xc.valid = (col != null) && cpass;
    check(row_out == xr && col_out == xc, $sformatf(
          "final commands valid %b/%b, expected %b/%b (%s)",
          row_out.valid,
          col_out.valid,
          xr.valid,
          xc.valid,
          what
          ));
    // Report of the cycle: the violation on the earlier phase of the two
    any = (er != 0) || (ec != 0);
    blk = ((row != null) && !rpass) || ((col != null) && !cpass);
    ev  = '0;
    if (any) begin
      ev.valid = 1'b1;
      if ((er != 0) && ((ec == 0) || (row.phase <= col.phase))) begin
        ev.cmd     = row.cmd;
        ev.rule    = rule5_t'(er);
        ev.rank    = 2'(row.rank);
        ev.bg      = 3'(row.bg);
        ev.ba      = 2'(row.ba);
        ev.phase   = 2'(row.phase);
        ev.blocked = !rpass;
      end else begin
        ev.col     = 1'b1;
        ev.cmd     = col.cmd;
        ev.rule    = rule5_t'(ec);
        ev.rank    = 2'(col.rank);
        ev.bg      = 3'(col.bg);
        ev.ba      = 2'(col.ba);
        ev.phase   = 2'(col.phase);
        ev.blocked = !cpass;
      end
    end
    check(viol == ev, $sformatf("report %p, expected %p (%s)", viol, ev, what));
    check(fault_viol == any, $sformatf("violation fault pulse %b, expected %b", fault_viol, any));
    // Plants and the dependent column command
    if ((row != null) && (row.plant != 0) && check_en) begin
      check(er == row.plant, $sformatf(
            "planted %s judged %s by the reference", rname(row.plant), rname(er)));
      plants[block_en][row.plant]++;
    end
    if ((col != null) && (col.plant != 0) && check_en) begin
      check(ec == col.plant, $sformatf(
            "planted %s judged %s by the reference", rname(col.plant), rname(ec)));
      plants[block_en][col.plant]++;
    end
    if ((col != null) && col.dep && check_en) begin
      check(ec == RULE5_COL_CLOSED && !cpass, "column command behind a blocked ACT not refused");
      deps++;
    end
    if ((row != null) && (row.plant == 0) && (er == 0)) legal_cmds++;
    if ((col != null) && (col.plant == 0) && !col.dep && (ec == 0)) legal_cmds++;
    if (((row != null) && (row.plant == 0) && (er != 0)) ||
        ((col != null) && (col.plant == 0) && !col.dep && (ec != 0))) begin
      fail($sformatf("generator sent an unplanned violation (%s)", what));
    end
    // Models of the registered outputs
    if (any && !m_st_viol) m_first = ev;
    m_st_ovf     = (m_st_ovf && !clr) || (any && m_st_viol);
    m_st_viol    = (m_st_viol && !clr) || any;
    m_st_blocked = (m_st_blocked && !clr) || blk;
    if (any) m_viol_cnt++;
    if (blk) m_block_cnt++;
    cyc++;
  endtask

  task automatic idle(int unsigned n);
    repeat (n) run_cycle(null, null, 1'b0);
  endtask

  task automatic reset_dut(d5_tim_cfg_t t);
    @(negedge clk);
    rst_n        = 1'b0;
    row_in       = '0;
    col_in       = '0;
    st_clr       = 1'b0;
    tim_wr_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n        = 1'b1;
    tim_wr       = t;
    tim_wr_valid = 1'b1;
    @(negedge clk);
    tim_wr_valid = 1'b0;
    rm.reset();
    rm.set_tim(t);
    m_st_viol    = 1'b0;
    m_st_blocked = 1'b0;
    m_st_ovf     = 1'b0;
    m_first      = '0;
    m_viol_cnt   = 0;
    m_block_cnt  = 0;
    cyc          = 1000;  // keeps every reference time far from its "never" value
    idle(4);
  endtask

  // The rule with the fewest plants in this mode, from a random start among equals
  function automatic int unsigned next_target(bit blk);
    int unsigned best;
    int unsigned s;
    s    = urand(0, $size(ALL_RULES) - 1);
    best = ALL_RULES[s];
    for (int i = 0; i < $size(ALL_RULES); i++) begin
      int unsigned r = ALL_RULES[(s+i)%$size(ALL_RULES)];
      if (plants[blk][r] < plants[blk][best]) best = r;
    end
    return best;
  endfunction

  task automatic run_section(string name, d5_tim_cfg_t t, bit chk, bit blk, int unsigned n);
    int unsigned target;
    int unsigned tries;
    int unsigned gap;
    int unsigned f0;
    cim5_tb_cmd  row;
    cim5_tb_cmd  col;
    f0       = fails;
    check_en = chk;
    block_en = blk;
    reset_dut(t);
    target = next_target(blk);
    tries  = 0;
    gap    = 20;
    for (int unsigned i = 0; i < n; i++) begin
      row = null;
      col = null;
      if (gap == 0) begin
        gen.plant(cyc, target, chk && blk, row, col);
        if ((row != null) || (col != null)) begin
          gap    = urand(1, 10);
          target = next_target(blk);
          tries  = 0;
        end else if (++tries >= TARGET_TRIES) begin
          target = ALL_RULES[urand(0, $size(ALL_RULES) - 1)];
          tries  = 0;
        end
      end else begin
        gap--;
      end
      if ((row == null) && (col == null)) gen.legal(cyc, row, col);
      run_cycle(row, col, urand(0, 99) < 2);
    end
    idle(8);
    $display("tb_cim5: section %s (check %0d, block %0d): %0d cycles, %0d failed checks", name,
             chk, blk, n, fails - f0);
  endtask

  // Parity of the timing copy: each flipped word gives one fault pulse and the status bit; a
  // rewrite of the set clears the error.
  task automatic parity_test(d5_tim_cfg_t t);
    int unsigned p0;
    check_en = 1'b1;
    block_en = 1'b0;
    reset_dut(t);
    check(par_pulses == 0, $sformatf("%0d timing-copy parity pulses before any flip", par_pulses));
    for (int k = 0; k < 6; k++) begin
      p0 = par_pulses;
      @(negedge clk);
      flip_idx   = 5'(urand(0, 27));
      flip_valid = 1'b1;
      @(negedge clk);
      flip_valid = 1'b0;
      repeat (4) @(negedge clk);
      check(par_pulses == p0 + 1, $sformatf(
            "flip of word %0d: %0d fault pulses", flip_idx, par_pulses - p0));
      check(st_par && u_dut.par_err, $sformatf("flip of word %0d: no parity status", flip_idx));
      tim_wr       = t;
      tim_wr_valid = 1'b1;
      @(negedge clk);
      tim_wr_valid = 1'b0;
      st_clr       = 1'b1;
      repeat (3) @(negedge clk);
      st_clr = 1'b0;
      @(negedge clk);
      check(!st_par && !u_dut.par_err, "parity error not cleared by the rewrite");
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && fault_par) par_pulses++;
  end

  initial begin
    d5_tim_cfg_t ta;
    d5_tim_cfg_t tb;
    d5_tim_cfg_t tc;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n        = 1'b0;
    check_en     = 1'b1;
    block_en     = 1'b1;
    rank_en      = '1;
    tim_wr_valid = 1'b0;
    tim_wr       = D5_TIM_3200;
    flip_valid   = 1'b0;
    flip_idx     = '0;
    row_in       = '0;
    col_in       = '0;
    st_clr       = 1'b0;
    fails        = 0;
    missing      = 0;
    checks       = 0;
    deps         = 0;
    legal_cmds   = 0;
    par_pulses   = 0;
    for (int b = 0; b < 2; b++) for (int r = 0; r < 64; r++) plants[b][r] = 0;
    rm  = new(NR);
    gen = new(rm, NR);
    ta  = (seed == 1) ? D5_TIM_3200 : rand_tim();
    tb  = rand_tim();
    tc  = over_max(rand_tim());
    $display("tb_cim5: seed %0d, set A %p", seed, ta);
    $display("tb_cim5: set B %p", tb);
    $display("tb_cim5: set C (above the maxima) %p", tc);
    run_section("A block", ta, 1'b1, 1'b1, SEC_CYCLES);
    run_section("A flag", ta, 1'b1, 1'b0, SEC_CYCLES);
    run_section("B block", tb, 1'b1, 1'b1, SEC_CYCLES);
    run_section("B flag", tb, 1'b1, 1'b0, SEC_CYCLES);
    run_section("B off", tb, 1'b0, 1'b1, SEC_CYCLES / 4);
    run_section("C block", tc, 1'b1, 1'b1, SEC_CYCLES);
    run_section("C flag", tc, 1'b1, 1'b0, SEC_CYCLES);
    parity_test(tb);
    // Every rule planted in both modes
    for (int b = 0; b < 2; b++) begin
      foreach (ALL_RULES[i]) begin
        if (plants[b][ALL_RULES[i]] < N_MIN) begin
          missing++;
          $display("tb_cim5: MISSING %s planted %0d times with blocking %0d (minimum %0d)",
                   ALL_RULES[i].name(), plants[b][ALL_RULES[i]], b, N_MIN);
        end
      end
    end
    foreach (ALL_RULES[i]) begin
      $display("tb_cim5: plants %-18s block %4d flag %4d", ALL_RULES[i].name(),
               plants[1][ALL_RULES[i]], plants[0][ALL_RULES[i]]);
    end
    $display(
        "tb_cim5: %0d legal commands, %0d dependent column commands, %0d pair plants, %0d checks",
        legal_cmds, deps, gen.n_pair, checks);
    if (deps == 0) begin
      missing++;
      $display("tb_cim5: MISSING no column command behind a blocked ACT");
    end
    if (gen.n_pair < 20) begin
      missing++;
      $display("tb_cim5: MISSING only %0d pair plants (minimum 20)", gen.n_pair);
    end
    if (fails == 0 && missing == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failed checks, %0d checks not run", fails, missing);
    end
    $finish;
  end

endmodule
