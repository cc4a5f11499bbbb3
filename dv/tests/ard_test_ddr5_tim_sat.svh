// ard_test_ddr5_tim_sat: server-ddr5 timing registers written above their legal maximum (the
// DDR5 timing engine's page, "Legal ranges": saturated to the maximum, never wrapped) act at
// the maximum in the scheduler, the DDR5 timing engine and the refresh manager, and read back
// saturated (doc/registers.rst, "DDR5 timing"). The values chosen differ from the maximum in
// every truncation to 7 to 9 bits (0x01C0: 64 at 7 bits, 192 at 8, 448 at 9; 0xFFFF as
// written). Closed-page policy; rounds of 16 reads, one to a new row of each of 16 banks of
// rank 0 of subchannel 0, over the ports at once. An observer decodes subchannel 0's DFI
// command bus with the DFI agent's DDR5 command decoder and takes the nCK (first cycle) of
// every command to rank 0. Phases:
// - D5_D5_TIM_FAW = 0x01C0, then 0xFFFF (tFAW 255): in each round the fifth ACT of every window
//   of five lies 255 to 255 + SLACK nCK after the first;
// - D5_TIM_RRD_S = D5_TIM_RRD_L = D5_TIM_RCD = 0x01C0 (127): consecutive ACTs 127 to
//   127 + SLACK apart, and the read of each bank 127 to 127 + SLACK after its ACT;
// - D5_TIM_RFC = 0xFFFF (tRFC 2047): after a REFab of rank 0 the refresh manager's busy time
//   (REF_RANK0_BUSY[15:0] of subchannel 0) is at most ceil(2047 / 4) cycles, and a read of
//   rank 0 sent at the REFab has its ACT 2047 to 2047 + SLACK nCK after the last REFab.
// Only windows whose reads were all queued at the round's start count, and none around a rank
// command of rank 0 (REFab, PREab, MRW). The device models keep the test plan's DDR5-3200
// timing (the controller's saturated values are longer) and check every command; the command
// monitor's violation count is printed, not judged.
class ard_test_ddr5_tim_sat extends ard_test_ddr5_base;

  localparam int unsigned NR = ard_tb_cfg_pkg::TB_NUM_RANKS;
  localparam int unsigned NB = 16;  // banks of a round (of the 32 of a rank)
  localparam int unsigned NBANKS = 32;
  // Legal maxima of the DDR5 timing page ("Legal ranges"), typed here
  localparam int unsigned MAX_FAW = 255;
  localparam int unsigned MAX_SHORT = 127;  // tRCD, tRRD_S, tRRD_L
  localparam int unsigned MAX_RFC = 2047;
  localparam int unsigned OVER_MAX = 32'h01C0;
  localparam int unsigned OVER_ALL = 32'hFFFF;
  // Scheduling slack (nCK): the earliest legal phase is taken within a cycle or two
  localparam int unsigned SLACK = 8;
  // Registers (doc/registers.rst), typed here
  localparam bit [11:0] A_TIM_RCD = 12'hE08;
  localparam bit [11:0] A_TIM_RRD_S = 12'hE3C;
  localparam bit [11:0] A_TIM_RRD_L = 12'hE40;
  localparam bit [11:0] A_TIM_FAW = 12'hE44;
  localparam bit [11:0] A_TIM_RFC = 12'hE54;
  localparam bit [11:0] A_REF_RANK0_BUSY = 12'h62C;  // of the channel of CTRL.UNIT_CH (0)
  localparam bit [11:0] A_CIM_VIOL_COUNT = 12'h8D0;  // of the channel of CTRL.UNIT_CH (0)
  // Rounds per setting: until MIN_ROUNDS rounds' worth of gaps are measured, at most MAX_ROUNDS
  localparam int unsigned MIN_ROUNDS = 2;
  localparam int unsigned MAX_ROUNDS = 8;

  typedef enum int {
    CK_FAW,   // fifth ACT after the first of four
    CK_RRD,   // ACT after the previous ACT
    CK_RCD    // read after its bank's ACT
  } check_e;

  bit          obs_stop;
  longint      cyc;
  // Commands of rank 0 in nCK
  longint      act_t[$];
  int unsigned act_b[$];
  longint      rd_t[$];
  int unsigned rd_b[$];
  longint      rk_t[$];  // REF, PREA and other rank commands
  longint      ref_t[$];
  // Rows used per bank, to give each round new rows
  int unsigned last_row[NBANKS];
  typedef ard_dfi_agent_pkg::ard_ddr5_decode dec_t;
  typedef dec_t::cmd_t cmd_t;
  dec_t        dec;
  // Results per check
  int unsigned n_meas[3];
  int unsigned n_bad[3];
  longint      gap_min[3];
  longint      gap_max[3];

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task program_extra();
    env.regs.set_field("page_policy", 1);
  endtask

  // Port reads that the read queue holds at once: its entries less the reset reservations of
  // SCHED_CTRL (RMW 2 with 16 entries or more, else 1; scrub 1).
  function int unsigned n_fit();
    int unsigned d;
    d = ard_tb_cfg_pkg::TB_CFG.RDQ_DEPTH;
    return d - ((d >= 16) ? 2 : 1) - 1;
  endfunction

  // Gaps of a round that count: between the ACTs of reads queued from the round's start, lag
  // ACTs apart.
  function int unsigned per_round(int unsigned lag);
    return ((NB < n_fit()) ? NB : n_fit()) - lag;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DFI observer: commands of rank 0 (nCK = 4 x cycle + phase)
  // ---------------------------------------------------------------------------------------------
  task observe();
    bit started;
    dec = new(NR);
    cyc = 0;
    started = 1'b0;
    while (!obs_stop) begin
      @(posedge env.dfi5_vif[0].clk);
      cyc++;
      if (!started && (env.dfi5_vif[0].dfi_cs_n !== '1)) continue;
      started = 1'b1;
      for (int q = 0; q < 4; q++) begin
        bit [3:0] cs_n4;
        cs_n4 = '1;
        for (int r = 0; r < int'(NR); r++) cs_n4[r] = env.dfi5_vif[0].dfi_cs_n[q][r];
        dec.phase(4 * cyc + q, env.dfi5_vif[0].dfi_address[q], cs_n4,
                  env.dfi5_vif[0].dfi_parity_in[q]);
      end
      while (dec.cmd_q.size() > 0) record(dec.cmd_q.pop_front());
    end
  endtask

  function void record(cmd_t c);
    if (c.rank != 0) return;
    case (c.kind)
      dec_t::D5D_ACT: begin
        act_t.push_back(c.t);
        act_b.push_back(4 * c.bg + c.ba);
      end
      dec_t::D5D_RD, dec_t::D5D_RDA: begin
        rd_t.push_back(c.t);
        rd_b.push_back(4 * c.bg + c.ba);
      end
      dec_t::D5D_REFAB: begin
        rk_t.push_back(c.t);
        ref_t.push_back(c.t);
      end
      dec_t::D5D_PREAB, dec_t::D5D_MRW:
      rk_t.push_back(c.t);
      default: ;
    endcase
  endfunction

  function longint now_nck();
    return 4 * cyc;
  endfunction

  // A rank command of rank 0 inside [t0, t1]
  function bit rank_cmd_in(longint t0, longint t1);
    foreach (rk_t[i]) if (rk_t[i] >= t0 && rk_t[i] <= t1) return 1'b1;
    return 1'b0;
  endfunction

  function void measure(check_e k, longint gap, longint lo, longint hi, string what);
    n_meas[k]++;
    if (gap < gap_min[k]) gap_min[k] = gap;
    if (gap > gap_max[k]) gap_max[k] = gap;
    if (gap < lo || gap > hi) begin
      n_bad[k]++;
      fail($sformatf("%s: %0d nCK, expected %0d to %0d", what, gap, lo, hi));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  task write_tim(bit [11:0] a, int unsigned v, int unsigned max, string what);
    bit e;
    bit ok;
    env.apb.write(a, v, e);
    if (e) fail($sformatf("PSLVERR on the write of %s", what));
    env.apb.check(a, (v > max) ? max : v, 32'hffff_ffff, ok, {what, " read back saturated"});
    if (!ok) fail($sformatf("%s written %0h: read back not %0d", what, v, (v > max) ? max : v));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------------------------
  // One AXI address for each of NB banks of rank 0 of subchannel 0 (the first NB banks met),
  // each at a row not used by the bank before; a[k] for the k-th bank met.
  function void pick_lines(output bit [39:0] a[NB]);
    bit [NBANKS-1:0] got;
    int la;
    int unsigned n;
    int unsigned b;
    int unsigned row;
    bit [39:0] x;
    got = '0;
    n = 0;
    for (int k = 0; k < 200000 && n < NB; k++) begin
      x = 40'($urandom_range(32'h3FFF_FFFF)) & ~40'(LINE_BYTES - 1);
      la = line_of(x);
      // ddr5_line_addr_t: subchannel [30], rank [29], bank group [28:26], bank [25:24]
      if (la[30] != 1'b0 || la[29] != 1'b0) continue;
      b = 4 * int'(la[28:26]) + int'(la[25:24]);
      row = int'(la[23:7]);
      if (got[b] || row == last_row[b]) continue;
      got[b] = 1'b1;
      a[n] = x;
      n++;
      last_row[b] = row;
    end
    if (n != NB) fail("no address found for 16 banks of rank 0 of subchannel 0");
  endfunction

  // Sixteen reads at once over the ports, drained; returns the index of the round's first ACT,
  // read and the nCK of its start.
  task round(output int unsigned act0, output int unsigned rd0);
    bit [39:0] a[NB];
    pick_lines(a);
    foreach (a[b]) env.preload_range(a[b], 1);
    wait_cycles(20);
    act0 = act_t.size();
    rd0  = rd_t.size();
    for (int b = 0; b < int'(NB); b++) begin
      env.drv[b%NP].submit(make_txn(1'b0, 16'(b), a[b], LINE_BYTES / STRB_W - 1));
    end
    env.drain(drain_cycles);
    wait_cycles(20);
    // A rank command inside the round (a REF closes the banks) may add ACTs; the gaps around
    // it are not measured.
    if (act_t.size() - act0 < NB) begin
      fail($sformatf("%0d ACTs to rank 0 for %0d reads of distinct banks", act_t.size() - act0, NB
           ));
    end else if (act_t.size() - act0 > NB) begin
      $display("%s: %0d ACTs to rank 0 for %0d reads (rank commands in the round)", name,
               act_t.size() - act0, NB);
    end
  endtask

  // Windows of five ACTs: the fifth tFAW after the first.
  task faw_rounds(int unsigned reg_val);
    int unsigned act0;
    int unsigned rd0;
    int unsigned n0;
    int unsigned want;
    int unsigned lim;
    write_tim(A_TIM_FAW, reg_val, MAX_FAW, "D5_TIM_FAW");
    n0 = n_meas[CK_FAW];
    want = n0 + MIN_ROUNDS * per_round(4);
    for (int r = 0; r < int'(MAX_ROUNDS) && n_meas[CK_FAW] < want; r++) begin
      round(act0, rd0);
      lim = per_round(0);
      for (int unsigned i = act0 + 4; i < act0 + lim && i < act_t.size(); i++) begin
        if (rank_cmd_in(act_t[i-4] - SLACK, act_t[i])) continue;
        measure(
            CK_FAW, act_t[i] - act_t[i-4], MAX_FAW, MAX_FAW + SLACK, $sformatf(
            "D5_TIM_FAW %0h: ACT %0d of the round after ACT %0d", reg_val, i - act0, i - act0 - 4));
      end
      if (n_bad[CK_FAW] != 0) break;
    end
  endtask

  function bit rrd_rcd_done();
    return (n_meas[CK_RRD] >= MIN_ROUNDS * per_round(1)) && (n_meas[CK_RCD] >= MIN_ROUNDS * NB);
  endfunction

  // Consecutive ACTs tRRD apart, reads tRCD after their ACT.
  task rrd_rcd_rounds();
    int unsigned act0;
    int unsigned rd0;
    int unsigned lim;
    write_tim(A_TIM_RRD_S, OVER_MAX, MAX_SHORT, "D5_TIM_RRD_S");
    write_tim(A_TIM_RRD_L, OVER_MAX, MAX_SHORT, "D5_TIM_RRD_L");
    write_tim(A_TIM_RCD, OVER_MAX, MAX_SHORT, "D5_TIM_RCD");
    for (int r = 0; r < int'(MAX_ROUNDS) && !rrd_rcd_done(); r++) begin
      round(act0, rd0);
      lim = per_round(0);
      for (int unsigned i = act0 + 1; i < act0 + lim && i < act_t.size(); i++) begin
        if (rank_cmd_in(act_t[i-1] - SLACK, act_t[i])) continue;
        measure(CK_RRD, act_t[i] - act_t[i-1], MAX_SHORT, MAX_SHORT + SLACK, $sformatf(
                "D5_TIM_RRD 0x%0h: ACT %0d of the round after the previous", OVER_MAX, i - act0));
      end
      // Each read of the round against the last ACT of its bank before it.
      for (int unsigned j = rd0; j < rd_t.size(); j++) begin
        longint ta;
        ta = -1;
        for (int unsigned i = act0; i < act_t.size(); i++) begin
          if (act_b[i] == rd_b[j] && act_t[i] < rd_t[j]) ta = act_t[i];
        end
        if (ta < 0) begin
          fail($sformatf("read of bank %0d without an ACT in its round", rd_b[j]));
          continue;
        end
        if (rank_cmd_in(ta - SLACK, rd_t[j])) continue;
        measure(CK_RCD, rd_t[j] - ta, MAX_SHORT, MAX_SHORT + SLACK, $sformatf(
                "D5_TIM_RCD 0x%0h: read of bank %0d after its ACT", OVER_MAX, rd_b[j]));
      end
      if (n_bad[CK_RRD] + n_bad[CK_RCD] != 0) break;
    end
    write_tim(A_TIM_RRD_S, env.d5_tim.rrd_s, MAX_SHORT, "D5_TIM_RRD_S");
    write_tim(A_TIM_RRD_L, env.d5_tim.rrd_l, MAX_SHORT, "D5_TIM_RRD_L");
    write_tim(A_TIM_RCD, env.d5_tim.rcd, MAX_SHORT, "D5_TIM_RCD");
  endtask

  // tRFC: the refresh manager's busy time and the next ACT after a REF.
  task rfc_check();
    bit [39:0] a[NB];
    int unsigned n_ref0;
    int unsigned n_act0;
    longint t_ref;
    longint t_act;
    longint t_end;
    bit [31:0] busy;
    bit e;
    write_tim(A_TIM_RFC, OVER_ALL, MAX_RFC, "D5_TIM_RFC");
    pick_lines(a);
    env.preload_range(a[0], 1);
    // The next REF of rank 0 (one per tREFI), then a read of rank 0 and the busy time.
    n_ref0 = ref_t.size();
    t_end = now_nck() + 4 * longint'(env.d5_tim.refi) + 4 * MAX_RFC;
    while (ref_t.size() == n_ref0 && now_nck() < t_end) wait_cycles(1);
    if (ref_t.size() == n_ref0) begin
      fail("no REFab of rank 0 within two refresh intervals");
      return;
    end
    n_act0 = act_t.size();
    env.drv[0].submit(make_txn(1'b0, 16'h7, a[0], LINE_BYTES / STRB_W - 1));
    env.apb.read(A_REF_RANK0_BUSY, busy, e);
    $display("ddr5_tim_sat: REF_RANK0_BUSY %0d cycles left %0d nCK after the REF", busy[15:0],
             now_nck() - ref_t[n_ref0]);
    if (e) fail("PSLVERR on the read of REF_RANK0_BUSY");
    if (int'(busy[15:0]) > (MAX_RFC + 3) / 4) begin
      fail($sformatf(
           "D5_TIM_RFC 0x%0h: refresh manager busy %0d cycles after a REF (at most %0d)",
           OVER_ALL,
           busy[15:0],
           (MAX_RFC + 3) / 4
           ));
    end
    env.drain(drain_cycles);
    if (act_t.size() == n_act0) begin
      fail("the read of rank 0 after the REF got no ACT");
    end else begin
      t_act = act_t[n_act0];
      t_ref = ref_t[n_ref0];
      foreach (ref_t[i]) if (ref_t[i] < t_act && ref_t[i] > t_ref) t_ref = ref_t[i];
      $display("ddr5_tim_sat: ACT %0d nCK after the last REF of rank 0", t_act - t_ref);
      if (t_act - t_ref < longint'(MAX_RFC) || t_act - t_ref > longint'(MAX_RFC + SLACK)) begin
        fail($sformatf(
             "D5_TIM_RFC 0x%0h: ACT %0d nCK after a REF, expected %0d to %0d",
             OVER_ALL,
             t_act - t_ref,
             MAX_RFC,
             MAX_RFC + SLACK
             ));
      end
    end
    write_tim(A_TIM_RFC, env.d5_tim.rfc, MAX_RFC, "D5_TIM_RFC");
  endtask

  virtual task body();
    string names[3];
    bit [31:0] viol;
    bit e;
    names = '{"tFAW window", "ACT to ACT (tRRD)", "ACT to read (tRCD)"};
    for (int k = 0; k < 3; k++) begin
      n_meas[k] = 0;
      n_bad[k] = 0;
      gap_min[k] = 64'sd1 <<< 40;
      gap_max[k] = 0;
    end
    foreach (last_row[b]) last_row[b] = '1;
    obs_stop = 1'b0;
    fork
      observe();
    join_none
    wait_cycles(10);
    faw_rounds(OVER_MAX);
    faw_rounds(OVER_ALL);
    write_tim(A_TIM_FAW, env.d5_tim.faw, MAX_FAW, "D5_TIM_FAW");
    rrd_rcd_rounds();
    rfc_check();
    obs_stop = 1'b1;
    for (int k = 0; k < 3; k++) begin
      $display("ddr5_tim_sat: %s: %0d measured, %0d out of range, %0d to %0d nCK", names[k],
               n_meas[k], n_bad[k], (n_meas[k] != 0) ? gap_min[k] : 0, gap_max[k]);
    end
    env.apb.read(A_CIM_VIOL_COUNT, viol, e);
    $display("ddr5_tim_sat: command monitor violations counted %0d (not judged here)", viol);
    // Each setting measured over at least MIN_ROUNDS rounds' worth of gaps (unless it failed).
    if (n_meas[CK_FAW] < 2 * MIN_ROUNDS * per_round(4) && n_bad[CK_FAW] == 0)
      fail($sformatf("only %0d tFAW windows measured", n_meas[CK_FAW]));
    if (n_meas[CK_RRD] < MIN_ROUNDS * per_round(1) && n_bad[CK_RRD] == 0)
      fail($sformatf("only %0d ACT-to-ACT gaps measured", n_meas[CK_RRD]));
    if (n_meas[CK_RCD] < MIN_ROUNDS * NB && n_bad[CK_RCD] == 0)
      fail($sformatf("only %0d ACT-to-read gaps measured", n_meas[CK_RCD]));
  endtask

endclass
