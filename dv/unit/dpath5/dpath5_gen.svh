// dpath5_gen: the column-command stream of one subchannel, one command per cycle at most. Each
// round writes its lines (random addresses, data, poison and write-buffer faults) and reads
// back lines whose bursts the DFI data model holds, with read faults. A command's first data
// phase is its cycle's phase at the data latency; a WR (RD) may start no earlier than the end
// of the previous write (read) burst, so back-to-back bursts come every two cycles (tCCD
// 8 nCK); a command takes its earliest phase with probability dense_pct, else a random
// possible one, and a possible command is left out with probability gap_pct. A command on
// phase 3 takes phase 0 of the next cycle with its second CA word. A RD needs one of the
// RD_RET_CREDITS read-return credits. The diagnostic injection is predicted here: it fires on
// the write (kinds 0 to 2) or the read of this subchannel (kind INJ_RD_ORDER, `device` = the
// subchannel; another subchannel's setting hits nothing) that the arming rules pick (skip
// eligible commands, then once). A write whose stored line names the other subchannel is not
// written: no burst is expected for it, only an o_subch_err pulse.
class dpath5_gen;
  vif_t        vif;
  dpath5_round rnd;
  dpath5_wbuf  wbuf;
  dpath5_dfi   dfi;
  dpath5_sb    sb;
  dpath5_wr    wr_q[$];
  int unsigned n_rd_left;
  int unsigned wr_id;
  int unsigned rd_id;
  longint      wr_free;          // first phase the write data bus is free
  longint      rd_free;
  bit          prev_ph3;
  int unsigned inj_elig_cnt;
  bit          inj_done;
  bit          subch;
  bit [31:0]   inj_addr;         // the line whose column and bank the injection matches
  int unsigned n_b2b_wr;
  int unsigned n_b2b_rd;
  int unsigned n_fault[string];
  int unsigned n_inj;
  int unsigned n_wr_faults;
  int unsigned errors;
  dpath5_wr    par_q[$];         // writes expected to raise o_enc_par_err, in order
  dpath5_wr    poison_q[$];      // writes expected to be written poisoned, in order
  dpath5_wr    subch_q[$];       // writes expected to pulse o_subch_err, in order
  int unsigned n_subch;
  int unsigned n_rd_inj;

  function new(vif_t v, dpath5_wbuf w, dpath5_dfi d, dpath5_sb s, bit sc);
    vif = v;
    wbuf = w;
    dfi = d;
    sb = s;
    subch = sc;
    wr_id = 0;
    rd_id = 0;
    wr_free = 0;
    rd_free = 0;
    prev_ph3 = 1'b0;
    n_b2b_wr = 0;
    n_b2b_rd = 0;
    n_inj = 0;
    n_rd_inj = 0;
    n_subch = 0;
    n_wr_faults = 0;
    errors = 0;
  endfunction

  function ddr5_line_addr_t new_addr();
    bit [31:0] a;
    do begin
      a                    = $urandom();
      a[ard_ecc_pkg::DDR5_CW_HALF_BIT]  = 1'b0;
      a[ard_ecc_pkg::DDR5_CW_SUBCH_BIT] = subch;
    end while (dfi.mem.exists(
        a
    ) || in_wr_q(
        a
    ));
    return a;
  endfunction

  function bit in_wr_q(ddr5_line_addr_t a);
    foreach (wr_q[i]) if (wr_q[i].addr == a) return 1'b1;
    return 1'b0;
  endfunction

  function void start_round(dpath5_round r);
    rnd = r;
    wr_q.delete();
    for (int i = 0; i < int'(rnd.n_wr); i++) begin
      dpath5_wr w;
      int unsigned f;
      bit [6:0] col_flip;
      w          = new();
      w.addr     = new_addr();
      w.buf_addr = w.addr;
      w.data     = {16{$urandom()}};
      w.poison   = ($urandom_range(99) < rnd.poison_pct);
      if ($urandom_range(99) < rnd.wr_fault_pct) begin
        f = $urandom_range(3);
        w.par_fault   = (f == 0);
        w.apar_fault  = (f == 1);
        w.mismatch    = (f == 2);
        w.wrong_subch = (f == 3);
        col_flip = 7'($urandom_range(127, 1));
        if (w.mismatch) w.buf_addr.col = w.buf_addr.col ^ col_flip;
        // The other subchannel's line, its address parity intact (the write buffer model
        // computes the parity of the stored address).
        if (w.wrong_subch) w.buf_addr.subch = !w.buf_addr.subch;
        n_wr_faults++;
      end else if (rnd.idx == 2 && i == 0) begin
        // Round 2 always has one line of the other subchannel.
        w.wrong_subch     = 1'b1;
        w.buf_addr.subch  = !w.buf_addr.subch;
        n_wr_faults++;
      end
      wr_q.push_back(w);
    end
    n_rd_left = rnd.n_rd;
    // Capture order injection: this subchannel in round 2 and in three of four other rounds,
    // else the other subchannel (which must hit nothing here).
    if (rnd.inj_kind == INJ_RD_ORDER) begin
      rnd.inj_dev = ((rnd.idx == 2) || ($urandom_range(99) < 75)) ? int'(subch) : int'(!subch);
    end
    inj_addr = wr_q[$urandom_range(wr_q.size()-1)].addr;
    if (rnd.inj_addr_match) rnd.inj_skip = 0;
    inj_elig_cnt = 0;
    inj_done = 1'b0;
  endfunction

  function bit done();
    return (wr_q.size() == 0) && (n_rd_left == 0);
  endfunction

  // Lowest phase of this cycle whose data start lands at or after the bus's free phase, or
  // 4 when none does (one more constraint: no phase 0 after a phase-3 command).
  function int unsigned first_ph(longint cyc, int unsigned lat, longint free_ph);
    for (int unsigned ph = (prev_ph3 ? 1 : 0); ph < 4; ph++) begin
      if (4 * (cyc + 1) + ph + lat >= free_ph) return ph;
    end
    return 4;
  endfunction

  function int unsigned pick_ph(int unsigned lo);
    if ($urandom_range(99) < rnd.dense_pct) return lo;
    return $urandom_range(3, lo);
  endfunction

  function bit inj_eligible(dpath5_wr w);
    ddr5_line_addr_t m;
    m = ddr5_line_addr_t'(inj_addr);
    return !rnd.inj_addr_match || ((w.addr.rank == m.rank) && (w.addr.bg == m.bg) &&
                                   (w.addr.ba == m.ba) && (w.addr.col == m.col));
  endfunction

  function void issue_wr(longint cyc, int unsigned ph);
    dpath5_wr w;
    d5_col_cmd_t cmd;
    w = wr_q.pop_front();
    w.id  = wr_id++;
    w.idx = 5'(w.id % WBUF_DEPTH);
    w.c   = cyc;
    w.ph  = ph;
    w.a   = 4 * (cyc + 1) + ph + rnd.wrlat;
    if (w.a == wr_free) n_b2b_wr++;
    wr_free = w.a + BURST_PHASES;
    if (rnd.inj_en && rnd.inj_kind != INJ_RD_ORDER && !inj_done && inj_eligible(w)) begin
      if (inj_elig_cnt == rnd.inj_skip) begin
        w.inj = 1'b1;
        inj_done = 1'b1;
        n_inj++;
      end else begin
        inj_elig_cnt++;
      end
    end
    w.make_expected(rnd);
    wbuf.put(w);
    if (w.wrong_subch) begin
      subch_q.push_back(w);
      n_subch++;
    end else begin
      dfi.expect_write(w);
    end
    if (w.exp_par_err()) par_q.push_back(w);
    if (w.exp_poison()) poison_q.push_back(w);
    cmd       = d5_col_cmd_t'({$urandom(), $urandom()});
    cmd.valid = 1'b1;
    cmd.cmd   = $urandom_range(1) ? D5_WR : D5_WRA;
    cmd.phase = 2'(ph);
    cmd.rank  = 2'(w.addr.rank);
    cmd.bg    = w.addr.bg;
    cmd.ba    = w.addr.ba;
    cmd.col   = w.addr.col;
    vif.col_cmd    = cmd;
    vif.col_wq_idx = w.idx;
  endfunction

  // XOR pattern pat onto the symbol of pin p in half h (bit b: beat 8h + b).
  function void flip_sym(dpath5_rd r, int h, int unsigned p, bit [7:0] pat);
    for (int b = 0; b < 8; b++) r.burst[(8*h+b)*40+p] ^= pat[b];
  endfunction

  // The burst that the read gets back, with the read's fault.
  function void apply_fault(dpath5_rd r, longint cyc);
    int unsigned f;
    int unsigned p;
    int unsigned d0;
    int unsigned d1;
    int unsigned halves;
    r.fault = "none";
    if ($urandom_range(99) >= rnd.rd_fault_pct) return;
    f = $urandom_range(7);
    halves = $urandom_range(3, 1);
    case (f)
      0: begin
        r.fault = "pin";
        p = $urandom_range(39);
        for (int h = 0; h < 2; h++) begin
          if (halves[h]) flip_sym(r, h, p, 8'($urandom_range(255, 1)));
        end
      end
      1, 2: begin
        r.fault = (f == 1) ? "device" : "device, all pins";
        d0 = $urandom_range(NUM_DEV - 1);
        for (int h = 0; h < 2; h++) begin
          if (!halves[h]) continue;
          // f = 1: random symbols (some may stay correct); f = 2: all four pins wrong.
          for (int i = 0; i < 4; i++) begin
            flip_sym(r, h, 4 * d0 + i, (f == 2) ? 8'($urandom_range(255, 1)) : 8'($urandom()));
          end
        end
      end
      3: begin
        r.fault = "two devices";
        d0 = $urandom_range(NUM_DEV - 1);
        d1 = (d0 + $urandom_range(NUM_DEV - 1, 1)) % NUM_DEV;
        for (int h = 0; h < 2; h++) begin
          if (!halves[h]) continue;
          for (int i = 0; i < 4; i++) begin
            flip_sym(r, h, 4 * d0 + i, 8'($urandom_range(255, 1)));
            flip_sym(r, h, 4 * d1 + i, 8'($urandom_range(255, 1)));
          end
        end
      end
      4: begin
        if (dfi.lines.size() > 1) begin
          bit [31:0] other;
          do other = dfi.lines[$urandom_range(dfi.lines.size()-1)]; while (other == r.addr);
          r.fault = "other address";
          r.burst = dfi.mem[other];
        end
      end
      5: begin
        r.fault = "swapped halves";
        r.burst = {r.burst[319:0], r.burst[639:320]};
      end
      6: begin
        r.fault = "dropped valid";
        r.drop = 1'b1;
        r.drop_phase = $urandom_range(BURST_PHASES - 1);
      end
      default: begin
        if (!dfi.rd_phase_busy(r.a - 1)) begin
          r.fault = "extra valid";
          r.extra = 1'b1;
        end
      end
    endcase
    if (!n_fault.exists(r.fault)) n_fault[r.fault] = 0;
    n_fault[r.fault]++;
  endfunction

  function void issue_rd(longint cyc, int unsigned ph);
    dpath5_rd r;
    d5_col_cmd_t cmd;
    r = new();
    r.id     = rd_id++;
    r.rq_idx = 5'($urandom());
    r.kind   = rd_kind_e'($urandom_range(2));
    r.addr   = dfi.lines[$urandom_range(dfi.lines.size() - 1)];
    r.c      = cyc;
    r.ph     = ph;
    r.a      = 4 * (cyc + 1) + ph + rnd.trddata_en + rnd.tphy_rdlat;
    if (r.a == rd_free) n_b2b_rd++;
    rd_free  = r.a + BURST_PHASES;
    r.burst  = dfi.mem[r.addr];
    apply_fault(r, cyc);
    if (rnd.inj_en && rnd.inj_kind == INJ_RD_ORDER && rnd.inj_dev == int'(subch) && !inj_done) begin
      if (inj_elig_cnt == rnd.inj_skip) begin
        r.order_inj = 1'b1;
        inj_done = 1'b1;
        n_rd_inj++;
      end else begin
        inj_elig_cnt++;
      end
    end
    r.make_expected(rnd);
    dfi.expect_read(r);
    sb.expect_line(r);
    n_rd_left--;
    cmd       = d5_col_cmd_t'({$urandom(), $urandom()});
    cmd.valid = 1'b1;
    cmd.cmd   = $urandom_range(1) ? D5_RD : D5_RDA;
    cmd.phase = 2'(ph);
    cmd.rank  = 2'(r.addr.rank);
    cmd.bg    = r.addr.bg;
    cmd.ba    = r.addr.ba;
    cmd.col   = r.addr.col;
    vif.col_cmd    = cmd;
    vif.col_rq_idx = r.rq_idx;
    vif.col_kind   = r.kind;
    vif.col_addr   = r.addr;
  endfunction

  function void drive(longint cyc, bit active);
    int unsigned wr_ph;
    int unsigned rd_ph;
    bit can_wr;
    bit can_rd;
    d5_col_cmd_t idle_cmd;
    // Idle values: random fields with valid low.
    idle_cmd        = d5_col_cmd_t'({$urandom(), $urandom()});
    idle_cmd.valid  = 1'b0;
    vif.col_cmd     = idle_cmd;
    vif.col_wq_idx  = 5'($urandom());
    vif.col_rq_idx  = 5'($urandom());
    vif.col_kind    = rd_kind_e'($urandom_range(2));
    vif.col_addr    = $urandom();
    if (!active || done()) begin
      prev_ph3 = 1'b0;
      return;
    end
    wr_ph  = first_ph(cyc, rnd.wrlat, wr_free);
    rd_ph  = first_ph(cyc, rnd.trddata_en + rnd.tphy_rdlat, rd_free);
    can_wr = (wr_q.size() > 0) && (wr_ph < 4);
    can_rd = (n_rd_left > 0) && (rd_ph < 4) && (dfi.lines.size() > 0)
          && (sb.in_flight() < RD_RET_CREDITS);
    prev_ph3 = 1'b0;
    if (!(can_wr || can_rd) || ($urandom_range(99) < rnd.gap_pct)) return;
    if (can_rd && (!can_wr || $urandom_range(99) < rnd.rd_pct)) begin
      rd_ph = pick_ph(rd_ph);
      issue_rd(cyc, rd_ph);
      prev_ph3 = (rd_ph == 3);
    end else begin
      wr_ph = pick_ph(wr_ph);
      issue_wr(cyc, wr_ph);
      prev_ph3 = (wr_ph == 3);
    end
  endfunction

  // Poison, parity and subchannel events of the write stage, in write order.
  function void sample (longint cyc);
    if (vif.subch_err === 1'b1) begin
      if (subch_q.size() == 0) begin
        $display("ERROR: cycle %0d: o_subch_err without a line of the other subchannel", cyc);
        errors++;
      end else begin
        void'(subch_q.pop_front());
      end
    end else if (vif.subch_err !== 1'b0) begin
      $display("ERROR: cycle %0d: o_subch_err unknown", cyc);
      errors++;
    end
    if (vif.enc_par_err === 1'b1) begin
      if (par_q.size() == 0) begin
        $display("ERROR: cycle %0d: o_enc_par_err without a faulty write-buffer line", cyc);
        errors++;
      end else begin
        void'(par_q.pop_front());
      end
    end
    if (vif.poison_set_valid === 1'b1) begin
      dpath5_wr w;
      if (poison_q.size() == 0) begin
        $display("ERROR: cycle %0d: o_poison_set for index %0d unexpected", cyc,
                 vif.poison_set_idx);
        errors++;
      end else begin
        w = poison_q.pop_front();
        if (vif.poison_set_idx !== w.idx) begin
          $display("ERROR: cycle %0d: o_poison_set index %0d, expected %0d (write %0d)", cyc,
                   vif.poison_set_idx, w.idx, w.id);
          errors++;
        end
      end
    end
  endfunction
endclass
