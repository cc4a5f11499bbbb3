// wrrd5_env: the environment of the write-path and read-return-path bench; it plays the
// arbiter, the queues and the scheduler around the two units. Each round (wrrd5_round) starts
// activities on a pool of lines until its count is reached, then drains: a line write (a whole
// line, or a partial line of a stored line completed by an RMW read, or a line with a
// byte-parity fault, or the one line of the round with the address injection) takes a free
// write-buffer row, its operation is credited (WBUF_OP_CREDITS), its WR is issued once the row
// is whole and the row is retired after the burst has left and its forwards are done; a read
// (port or scrub) of a stored line takes a free read-queue entry and a read-return credit per
// attempt and is re-issued while the read return path retries it; forwards of whole rows are
// requested while they are held (FWD_CREDITS). Commands: one per cycle, RDs at least 8 phases
// apart and WRs at least 8 phases apart (tCCD of BL16), on the earliest phase or a later one.
// A line is never read and written at once. The settings change only between rounds, when
// everything has drained, in the cycle after the last hand-off.
class wrrd5_env;
  vif_t        vif;
  wrrd5_dfi    dfi;
  wrrd5_sb     sb;
  wrrd5_round  rnd;
  longint      cyc;
  bit          timed_out;
  int unsigned n_env_err;
  int unsigned seed;
  // resources
  wrrd5_wr     row_wr[WBUF_DEPTH];
  wrrd5_req    ent_req[RQ_DEPTH];
  bit          slot_busy[4][64];
  // work
  wrrd5_wr     op_q[$];
  wrrd5_wr     op_wait_q[$];
  wrrd5_wr     wr_ready_q[$];
  wrrd5_wr     retire_q[$];
  wrrd5_wr     fwd_row_q[$];
  bit [1:0]    fwd_port_q[$];
  bit [5:0]    fwd_slot_q[$];
  wrrd5_req    rd_q[$];
  int unsigned rd_in_flight;
  longint      last_rd_p;
  longint      last_wr_p;
  // lines
  line_addr_t  lines[$];
  bit          line_busy[line_addr_t];
  bit          line_stored[line_addr_t];
  // injection of the round: 0 no line chosen, 1 chosen, 2 armed with its WR, 3 done
  int unsigned inj_state;
  wrrd5_wr     inj_wr;
  // counters
  int unsigned act_started;
  int unsigned n_wr;
  int unsigned n_rd;
  int unsigned n_att;
  int unsigned n_partial;
  int unsigned n_par_fault;
  int unsigned n_enc_par_err;
  int unsigned n_inj;
  int unsigned n_fwd_req;
  int unsigned n_whole_set;
  int unsigned n_rmw_done;
  int unsigned n_faults[NUM_FAULTS];
  bit          subch;
  bit          debug;
  bit          cfg_due;  // the settings of the new round are applied in the next cycle

  function new(vif_t v, int unsigned s);
    vif = v;
    seed = s;
    dfi = new(v);
    sb = new(v);
    cyc = 0;
    timed_out = 1'b0;
    n_env_err = 0;
    act_started = 0;
    n_wr = 0;
    n_rd = 0;
    n_att = 0;
    n_partial = 0;
    n_par_fault = 0;
    n_enc_par_err = 0;
    n_inj = 0;
    n_fwd_req = 0;
    n_whole_set = 0;
    n_rmw_done = 0;
    rd_in_flight = 0;
    last_rd_p = -100;
    last_wr_p = -100;
    subch = 1'(s % 2);
    debug = $test$plusargs("DEBUG");
    cfg_due = 1'b0;
    foreach (n_faults[i]) n_faults[i] = 0;
  endfunction

  function void env_fail(string s);
    if (n_env_err < 20) $display("ERROR: environment: %s", s);
    n_env_err++;
  endfunction

  function int unsigned errors();
    return dfi.errors + sb.errors + n_env_err;
  endfunction

  function bit drained();
    return sb.idle() && dfi.idle() && (op_q.size() == 0) && (op_wait_q.size() == 0) &&
        (wr_ready_q.size() == 0) && (retire_q.size() == 0) && (rd_q.size() == 0) &&
        (fwd_row_q.size() == 0) && (rd_in_flight == 0) && !line_busy_any();
  endfunction

  // Every request answered, and every kind of traffic seen.
  function bit all_answered();
    return drained() && (sb.n_reports > 0) && (dfi.n_wr_bursts > 0) && (sb.n_fwd > 0) &&
        (sb.n_rmw > 0) && (n_inj > 0);
  endfunction

  // A fresh line address of this subchannel: random bank, row and column, bit 24 zero.
  function line_addr_t new_addr();
    bit [31:0] a;
    do begin
      a = $urandom();
      a[31] = subch;
      a[24] = 1'b0;
    end while (line_busy.exists(
        line_addr_t'(a)
    ) || line_stored.exists(
        line_addr_t'(a)
    ));
    return line_addr_t'(a);
  endfunction

  function int free_row();
    for (int i = 0; i < WBUF_DEPTH; i++) if (row_wr[i] == null) return i;
    return -1;
  endfunction

  function int free_entry();
    int k;
    k = $urandom_range(RQ_DEPTH - 1);
    for (int i = 0; i < RQ_DEPTH; i++)
    if (ent_req[(k+i)%RQ_DEPTH] == null) return (k + i) % RQ_DEPTH;
    return -1;
  endfunction

  function int free_slot(int port);
    int k;
    k = $urandom_range(63);
    for (int i = 0; i < 64; i++) if (!slot_busy[port][(k+i)%64]) return (k + i) % 64;
    return -1;
  endfunction

  // Every port has a free reorder slot.
  function bit slots_free();
    for (int p = 0; p < 4; p++) if (free_slot(p) < 0) return 1'b0;
    return 1'b1;
  endfunction

  function int pick_idle_stored();
    int cand[$];
    foreach (lines[i]) begin
      if (line_stored[lines[i]] && !line_busy[lines[i]]) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function wrrd5_req make_req(int e, rd_kind_e kind, line_addr_t addr);
    wrrd5_req q;
    q = new();
    q.id = n_rd++;
    q.qidx = 5'(e);
    q.kind = kind;
    q.addr = addr;
    q.port = 2'($urandom_range(3));
    q.slot = '0;
    if (kind == RD_KIND_PORT) begin
      int s;
      s = free_slot(q.port);
      if (s < 0) env_fail("no free reorder slot");
      else slot_busy[q.port][s] = 1'b1;
      q.slot = 6'(s);
    end
    q.persist = ($urandom_range(99) < rnd.persist_pct);
    q.fault_kind = -1;
    q.ecc_cnt = 0;
    q.verr_cnt = 0;
    q.attempts = 0;
    ent_req[e] = q;
    return q;
  endfunction

  // Starts a read or a write on an idle line, when resources allow.
  function void start_activity();
    bit want_rd;
    int li;
    int e;
    want_rd = ($urandom_range(99) < rnd.rd_pct);
    li = pick_idle_stored();
    if (want_rd) begin
      rd_kind_e kind;
      if (li < 0) return;
      e = free_entry();
      if (e < 0) return;
      kind = ($urandom_range(99) < rnd.scrub_pct) ? RD_KIND_SCRUB : RD_KIND_PORT;
      if (kind == RD_KIND_PORT && !slots_free()) return;
      line_busy[lines[li]] = 1'b1;
      rd_q.push_back(make_req(e, kind, lines[li]));
      act_started++;
    end else begin
      wrrd5_wr w;
      int r;
      bit reuse;
      r = free_row();
      if (r < 0) return;
      e = free_entry();
      if (e < 0) return;
      reuse = (li >= 0) && ($urandom_range(99) < 50);
      w = new();
      w.id = n_wr++;
      w.row = 5'(r);
      w.addr = reuse ? lines[li] : new_addr();
      w.data = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                $urandom(), $urandom(), $urandom(), $urandom()};
      w.mask = '1;
      w.partial = reuse && ($urandom_range(99) < rnd.rmw_pct);
      if (w.partial) begin
        do w.mask = {$urandom(), $urandom()}; while (w.mask == '0 || w.mask == '1);
        for (int k = 0; k < 64; k++) if (!w.mask[k]) w.data[8*k+:8] = '0;
        n_partial++;
      end
      w.par_fault = !w.partial && ($urandom_range(99) < rnd.par_fault_pct);
      w.inj = !w.partial && !w.par_fault && rnd.inj_en && (inj_state == 0) &&
          ($urandom_range(99) < 10);
      if (w.inj) begin
        n_inj++;
        inj_state = 1;
      end
      if (w.par_fault) n_par_fault++;
      w.line = w.data;
      w.poison = w.par_fault;
      row_wr[r] = w;
      if (!reuse) begin
        lines.push_back(w.addr);
        line_stored[w.addr] = 1'b0;
      end
      line_busy[w.addr] = 1'b1;
      if (w.partial) begin
        wrrd5_req q;
        q = make_req(e, RD_KIND_RMW, w.addr);
        q.wr = w;
      end
      op_q.push_back(w);
      act_started++;
    end
  endfunction

  // The earliest phase of this cycle at least 8 phases after `last`, or -1.
  function int pick_phase(longint last);
    longint p0;
    int ph;
    p0 = (last + 8 > 4 * cyc) ? last + 8 : 4 * cyc;
    if (p0 > 4 * cyc + 3) return -1;
    ph = int'(p0 - 4 * cyc);
    if ($urandom_range(99) >= rnd.dense_pct) ph = $urandom_range(3, ph);
    return ph;
  endfunction

  function void issue_rd(wrrd5_req q, int ph);
    wrrd5_rd r;
    int k;
    int oi;
    bit [639:0] other;
    r = new();
    r.id = n_att++;
    r.req = q;
    r.c = cyc;
    r.ph = ph;
    r.burst = dfi.mem[q.addr];
    r.fault = "none";
    r.fault_kind = -1;
    k = -1;
    if (q.attempts == 0) begin
      if ($urandom_range(99) < rnd.rd_fault_pct) k = $urandom_range(NUM_FAULTS - 1);
      q.fault_kind = k;
    end else if (q.persist) begin
      k = q.fault_kind;
    end
    other = '0;
    if (k == 4) begin
      oi = -1;
      foreach (lines[i]) if (lines[i] != q.addr && dfi.mem.exists(lines[i])) oi = i;
      if (oi < 0) k = 0;
      else other = dfi.mem[lines[oi]];
    end
    if (k >= 0) begin
      r.apply_fault(k, other, rnd.mark);
      n_faults[k]++;
    end
    q.attempts++;
    if (debug) begin
      $display("debug: cycle %0d RD read %0d entry %0d request %0d attempt %0d %s", cyc, r.id,
               q.qidx, q.id, q.attempts, r.fault);
    end
    r.a = 4 * (cyc + 1) + ph + rnd.trddata_en + rnd.tphy_rdlat;
    r.en_a = 4 * (cyc + 1) + ph + rnd.trddata_en;
    r.make_expected(rnd);
    dfi.expect_read(r);
    sb.expect_attempt(r);
    rd_in_flight++;
    vif.col_cmd.valid = 1'b1;
    vif.col_cmd.cmd = $urandom_range(1) ? CMD_RD : CMD_RDA;
    vif.col_cmd.phase = 2'(ph);
    vif.col_cmd.qidx = 6'(q.qidx);
    vif.col_cmd.addr = q.addr;
    vif.lookup_kind = q.kind;
    vif.lookup_port = q.port;
    vif.lookup_slot = q.slot;
    vif.lookup_wq_idx = (q.kind == RD_KIND_RMW) ? q.wr.row : 5'($urandom_range(31));
    vif.lookup_addr_par = line_addr_par(q.addr) ^ {3'b000, r.apar};
    last_rd_p = 4 * cyc + ph;
  endfunction

  function void issue_wr(wrrd5_wr w, int ph);
    vif.col_cmd.valid = 1'b1;
    vif.col_cmd.cmd = $urandom_range(1) ? CMD_WR : CMD_WRA;
    vif.col_cmd.phase = 2'(ph);
    vif.col_cmd.qidx = 6'(w.row);
    vif.col_cmd.addr = w.addr;
    w.a = 4 * (cyc + 1) + ph + rnd.wrlat;
    w.make_expected(rnd);
    w.wr_sent = 1'b1;
    dfi.expect_write(w);
    retire_q.push_back(w);
    last_wr_p = 4 * cyc + ph;
  endfunction

  function void drive_cycle();
    vif.op_valid = 1'b0;
    vif.fwd_valid = 1'b0;
    vif.retire_valid = 1'b0;
    vif.col_cmd = '0;
    vif.lookup_kind = RD_KIND_PORT;
    vif.lookup_port = '0;
    vif.lookup_slot = '0;
    vif.lookup_wq_idx = '0;
    vif.lookup_addr_par = '0;
    if (act_started < rnd.n_act && $urandom_range(99) < 45) start_activity();
    // Write-buffer operation
    if (op_q.size() != 0 && op_wait_q.size() < WBUF_OP_CREDITS) begin
      wrrd5_wr w;
      w = op_q.pop_front();
      vif.op_valid = 1'b1;
      vif.op_idx = w.row;
      vif.op_merge = 1'b0;
      vif.op_data = w.data;
      vif.op_mask = w.mask;
      vif.op_par = w.op_par();
      vif.op_addr_par = line_addr_par(w.addr);
      vif.op_poison = 1'b0;
      w.op_sent = 1'b1;
      op_wait_q.push_back(w);
    end
    // Forward of a whole row that stays held
    if (fwd_row_q.size() < FWD_CREDITS && $urandom_range(99) < rnd.fwd_pct) begin
      wrrd5_wr cand[$];
      foreach (row_wr[i]) begin
        if (row_wr[i] != null && row_wr[i].whole && !row_wr[i].par_fault && !row_wr[i].poison
            && !row_wr[i].burst_done) begin
          cand.push_back(row_wr[i]);
        end
      end
      if (cand.size() != 0) begin
        wrrd5_wr w;
        int p;
        int s;
        w = cand[$urandom_range(cand.size() - 1)];
        p = $urandom_range(3);
        s = free_slot(p);
        if (s >= 0) begin
          slot_busy[p][s] = 1'b1;
          vif.fwd_valid = 1'b1;
          vif.fwd_idx = w.row;
          vif.fwd_port = 2'(p);
          vif.fwd_slot = 6'(s);
          w.fwd_pending++;
          fwd_row_q.push_back(w);
          fwd_port_q.push_back(2'(p));
          fwd_slot_q.push_back(6'(s));
          sb.expect_fwd(w, 2'(p), 6'(s));
          n_fwd_req++;
        end
      end
    end
    // Retire of a row whose burst has left and whose forwards are done
    foreach (retire_q[i]) begin
      wrrd5_wr w;
      w = retire_q[i];
      if (w.burst_done && w.fwd_pending == 0 && cyc >= w.done_cyc + 2) begin
        vif.retire_valid = 1'b1;
        vif.retire_idx = w.row;
        row_wr[w.row] = null;
        line_stored[w.addr] = 1'b1;
        line_busy[w.addr] = 1'b0;
        retire_q.delete(i);
        break;
      end
    end
    // Column command: a WR or a RD
    begin
      bit can_wr;
      bit can_rd;
      int ph_wr;
      int ph_rd;
      ph_wr = pick_phase(last_wr_p);
      ph_rd = pick_phase(last_rd_p);
      can_wr = (wr_ready_q.size() != 0) && (ph_wr >= 0) && (inj_state != 2);
      if (can_wr && wr_ready_q[0].inj) can_wr = (dfi.wr_q.size() == 0);
      can_rd = (rd_q.size() != 0) && (ph_rd >= 0) && (rd_in_flight < RD_RET_CREDITS);
      if (can_wr && (!can_rd || $urandom_range(1))) begin
        wrrd5_wr w;
        w = wr_ready_q.pop_front();
        if (w.inj) begin
          inj_state = 2;
          inj_wr = w;
          vif.inject.en = 1'b1;
        end
        issue_wr(w, ph_wr);
      end else if (can_rd) begin
        issue_rd(rd_q.pop_front(), ph_rd);
      end
    end
    dfi.drive(cyc);
  endfunction

  function void sample_cycle();
    wrrd5_rd r;
    dfi.sample(cyc);
    r = sb.sample(cyc);
    if (vif.op_done === 1'b1) begin
      wrrd5_wr w;
      if (op_wait_q.size() == 0) begin
        env_fail($sformatf("cycle %0d: operation done with none outstanding", cyc));
      end else begin
        w = op_wait_q.pop_front();
        w.op_done = 1'b1;
        if (!w.partial) begin
          w.whole = 1'b1;
          wr_ready_q.push_back(w);
        end else begin
          rd_q.push_back(ent_req[find_rmw_entry(w)]);
        end
      end
    end
    // The RMW merge takes the old line (rmw_done); the row is whole and its WR eligible once
    // the merged row is written (whole_set, as the write queue takes it).
    if (vif.rmw_done_valid === 1'b1) begin
      wrrd5_wr w;
      w = row_wr[vif.rmw_done_idx];
      n_rmw_done++;
      if (w == null || !w.partial || w.rmw_sent || w.whole) begin
        env_fail($sformatf(
                 "cycle %0d: RMW merge done for row %0d with no RMW line due", cyc, vif.rmw_done_idx
                 ));
      end else begin
        w.rmw_sent = 1'b1;
      end
    end
    if (vif.whole_set_valid === 1'b1) begin
      wrrd5_wr w;
      w = row_wr[vif.whole_set_idx];
      n_whole_set++;
      if (w == null || !w.partial || !w.rmw_sent || w.whole) begin
        env_fail(
            $sformatf(
            "cycle %0d: whole line set for row %0d with no RMW merge due", cyc, vif.whole_set_idx));
      end else begin
        w.whole = 1'b1;
        wr_ready_q.push_back(w);
      end
    end
    if (vif.fwd_done === 1'b1) begin
      if (fwd_row_q.size() == 0) env_fail($sformatf("cycle %0d: forward done, none due", cyc));
      else begin
        wrrd5_wr w;
        w = fwd_row_q.pop_front();
        w.fwd_pending--;
        begin
          bit [1:0] fp;
          bit [5:0] fs;
          fp = fwd_port_q.pop_front();
          fs = fwd_slot_q.pop_front();
          slot_busy[fp][fs] = 1'b0;
        end
      end
    end
    if (vif.enc_par_err === 1'b1) n_enc_par_err++;
    if (vif.subch_err !== 1'b0) begin
      env_fail($sformatf(
               "cycle %0d: o_subch_err %b for a line of this subchannel", cyc, vif.subch_err));
    end
    if (vif.wbuf_ce !== 1'b0 || vif.wbuf_ue !== 1'b0) begin
      env_fail($sformatf("cycle %0d: write-buffer SEC-DED event without a fault", cyc));
    end
    if (inj_state == 2 && inj_wr.burst_done) begin
      inj_state = 3;
      vif.inject.en = 1'b0;
    end
    if (r != null) begin
      wrrd5_req q;
      q = r.req;
      if (debug) begin
        $display("debug: cycle %0d report read %0d entry %0d request %0d: class %0d retry %b", cyc,
                 r.id, q.qidx, q.id, r.rep_cls, r.retry);
      end
      rd_in_flight--;
      if (r.retry) begin
        if (r.drop) q.verr_cnt++;
        else q.ecc_cnt++;
        rd_q.push_back(q);
      end else begin
        ent_req[q.qidx] = null;
        if (q.kind == RD_KIND_PORT) slot_busy[q.port][q.slot] = 1'b0;
        if (q.kind == RD_KIND_RMW) q.wr.merge(r.exp_data, r.fail);
        else line_busy[q.addr] = 1'b0;
      end
    end
  endfunction

  function int find_rmw_entry(wrrd5_wr w);
    foreach (ent_req[i]) begin
      if (ent_req[i] != null && ent_req[i].kind == RD_KIND_RMW && ent_req[i].wr == w) return i;
    end
    env_fail("RMW read of a partial write not found");
    return 0;
  endfunction

  // A new round's settings are applied at the drive point of the cycle after the drain, never
  // in the cycle of the last hand-off: retry_max reaches the read return path's retry decision
  // without a register, so a change before that cycle's clock edge would turn the retire the
  // scoreboard has checked into a retry.
  task automatic tick();
    @(negedge vif.clk);
    if (cfg_due) begin
      configure();
      cfg_due = 1'b0;
    end
    drive_cycle();
    #625ps;
    sample_cycle();
    cyc++;
  endtask

  task automatic configure();
    if (vif.rst_n === 1'b1 && vif.dec_report.valid !== 1'b0) begin
      env_fail($sformatf("cycle %0d: settings changed in a hand-off cycle", cyc));
    end
    vif.dfi = '0;
    vif.dfi.tphy_wrlat = 16'(rnd.wrlat);
    vif.dfi.trddata_en = 16'(rnd.trddata_en);
    vif.dfi.tphy_rdlat = 16'(rnd.tphy_rdlat);
    vif.dfi.rank_en = '1;
    vif.ecc = '0;
    vif.ecc.ecc_en = 1'b1;
    vif.ecc.addr_fold_en = rnd.fold_en;
    vif.ecc.retry_max = 4'(rnd.retry_max);
    vif.dev_mark = rnd.mark;
    vif.inject = '0;
    vif.inject.kind = INJ_ADDR;
    vif.inject.pin = {rnd.inj_half, 4'b0000, 2'(rnd.inj_byte)};
    vif.inject.pattern = rnd.inj_pattern;
    vif.inject.once = 1'b1;
    inj_state = 0;
  endtask

  task automatic run(int unsigned rounds);
    vif.rst_n = 1'b0;
    vif.subch = subch;
    vif.op_valid = 1'b0;
    vif.fwd_valid = 1'b0;
    vif.retire_valid = 1'b0;
    vif.col_cmd = '0;
    vif.dfi_rddata = '0;
    vif.dfi_rddata_valid = '0;
    rnd = new(0);
    configure();
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    for (int i = 0; i < rounds; i++) begin
      longint start;
      if (i > 0) begin
        // The read data enable's delay line (ard_rdret_rden_ddr5) holds each RD's enable window
        // for 16 cycles: trddata_en may change only 16 cycles after the last RD (a change inside
        // that time would replay or drop the window; the setting is static during traffic).
        while (4 * cyc < last_rd_p + 4 * (RDEN_HISTORY + 1)) tick();
        rnd = new(i);
        cfg_due = 1'b1;
        repeat (3) tick();
      end
      $display("tb_wrrd5: %s", rnd.str());
      act_started = 0;
      start = cyc;
      while (act_started < rnd.n_act || !drained()) begin
        tick();
        if (cyc - start > 40000) begin
          timed_out = 1'b1;
          $display("ERROR: round %0d did not drain: %0d attempts, %0d forwards, %0d writes due", i,
                   sb.att_q.size(), sb.fwd_wr_q.size(), dfi.wr_q.size());
          return;
        end
      end
      // a round's lines are not read in later rounds (folding may change)
      lines.delete();
      line_busy.delete();
      line_stored.delete();
      dfi.mem.delete();
      free_slots();
    end
    repeat (20) tick();
  endtask

  function bit line_busy_any();
    foreach (line_busy[a]) if (line_busy[a]) return 1'b1;
    return 1'b0;
  endfunction

  function void free_slots();
    foreach (slot_busy[p, s]) slot_busy[p][s] = 1'b0;
  endfunction

  function void report();
    $display("tb_wrrd5: %0d cycles, %0d line writes, %0d write bursts", cyc, n_wr, dfi.n_wr_bursts);
    $display("tb_wrrd5: writes: %0d partial with RMW, %0d with a parity fault, %0d injected",
             n_partial, n_par_fault, n_inj);
    $display("tb_wrrd5: %0d read requests, %0d attempts (%0d retried, %0d failed)", n_rd,
             sb.n_reports, sb.n_retry, sb.n_fail);
    $display("tb_wrrd5: %0d reorder writes, %0d RMW lines, %0d forwards (%0d requested)", sb.n_rob,
             sb.n_rmw, sb.n_fwd, n_fwd_req);
    $display("tb_wrrd5: reported classes: clean %0d, CE %0d, ADDR %0d, POISON %0d, UE %0d",
             sb.n_by_class[0], sb.n_by_class[1], sb.n_by_class[2], sb.n_by_class[3],
             sb.n_by_class[4]);
    $display("tb_wrrd5: %0d lines with codewords of different class", sb.n_split);
    $display("tb_wrrd5: %0d clean lines checked to leave in the cycle after their last data",
             sb.n_bypass);
    $display("tb_wrrd5: faults: pin %0d, device %0d, two devices %0d, swapped halves %0d",
             n_faults[0], n_faults[1], n_faults[2], n_faults[3]);
    $display("tb_wrrd5: faults: other line %0d, dropped valid %0d, address parity %0d, %s %0d",
             n_faults[4], n_faults[5], n_faults[6], "device and pin", n_faults[7]);
    if (n_enc_par_err != n_par_fault) begin
      env_fail(
          $sformatf(
          "%0d encoder parity events for %0d lines with a parity fault", n_enc_par_err, n_par_fault
          ));
    end
    if (n_whole_set != n_partial || n_rmw_done != n_partial) begin
      env_fail($sformatf(
               "%0d whole-line and %0d RMW-done notifications for %0d partial lines",
               n_whole_set,
               n_rmw_done,
               n_partial
               ));
    end
  endfunction
endclass
