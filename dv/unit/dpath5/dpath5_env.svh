// dpath5_env: the unit bench's environment: the write buffer, the DFI data model, the
// scoreboard and the command generator on one interface, run cycle by cycle: after the falling
// edge every component drives its inputs, a quarter cycle later every component samples the
// outputs of that cycle. Rounds of traffic run one after the other; between rounds the bench
// waits until the stages are idle and then changes the settings (latencies, enables, marks,
// injection), as software does with traffic stopped. Outputs are checked from the first cycle
// after reset.
class dpath5_env;
  vif_t        vif;
  dpath5_wbuf  wbuf;
  dpath5_dfi   dfi;
  dpath5_sb    sb;
  dpath5_gen   gen;
  dpath5_round rnd;
  longint      cyc;
  longint      max_cycles;
  bit          timed_out;
  bit          checking;      // out of reset: outputs are checked

  function new(vif_t v, bit subch, longint max_cyc);
    vif = v;
    wbuf = new(v);
    dfi = new(v);
    sb = new(v);
    gen = new(v, wbuf, dfi, sb, subch);
    cyc = 0;
    max_cycles = max_cyc;
    timed_out = 1'b0;
    checking = 1'b0;
  endfunction

  function int unsigned errors();
    return wbuf.errors + dfi.errors + sb.errors + gen.errors;
  endfunction

  task cycle(bit active);
    @(negedge vif.clk);
    cyc++;
    gen.drive(cyc, active);
    wbuf.drive();
    dfi.drive(cyc);
    sb.drive((rnd == null) ? 100 : rnd.ready_pct);
    #0.625ns;
    if (checking) begin
      wbuf.sample();
      dfi.sample(cyc);
      sb.sample(cyc);
      gen.sample(cyc);
    end
    if (cyc >= max_cycles) timed_out = 1'b1;
  endtask

  // Settings of the round, with no traffic in flight.
  task apply(dpath5_round r);
    inject_cfg_t inj;
    vif.tphy_wrlat = 16'(r.wrlat);
    vif.trddata_en = 16'(r.trddata_en);
    vif.tphy_rdlat = 16'(r.tphy_rdlat);
    vif.fold_en    = r.fold_en;
    vif.ecc_en     = r.ecc_en;
    vif.dev_mark   = r.mark;
    inj            = '0;
    vif.inject     = inj;
    repeat (2) cycle(1'b0);
    inj.en         = r.inj_en;
    inj.kind       = r.inj_kind;
    inj.pin        = 7'(r.inj_pin);
    inj.device     = 5'(r.inj_dev);
    inj.pattern    = r.inj_pattern;
    inj.once       = 1'b1;
    inj.addr_match = r.inj_addr_match;
    inj.addr       = line_addr_t'(gen.inj_addr);
    inj.skip       = 16'(r.inj_skip);
    vif.inject      = inj;
    vif.inject_half = r.inj_half;
    repeat (2) cycle(1'b0);
  endtask

  task run_round(int unsigned i);
    rnd = new(i);
    gen.start_round(rnd);
    $display("%s", rnd.sprint());
    apply(rnd);
    sb.strict_lat = (rnd.ready_pct == 100);
    while (!gen.done() && !timed_out) cycle(1'b1);
    while (!(dfi.idle(cyc) && sb.q.size() == 0) && !timed_out) cycle(1'b0);
    repeat (4) cycle(1'b0);
    if (gen.par_q.size() != 0 || gen.poison_q.size() != 0 || gen.subch_q.size() != 0) begin
      $display("ERROR: round %0d: %0d parity events, %0d poisoned writes, %0d subchannel %s", i,
               gen.par_q.size(), gen.poison_q.size(), gen.subch_q.size(), "events missing");
      gen.errors++;
      gen.par_q.delete();
      gen.poison_q.delete();
      gen.subch_q.delete();
    end
  endtask

  task run(int unsigned rounds);
    vif.rst_n = 1'b0;
    vif.subch = gen.subch;
    rnd = null;
    vif.inject = '0;
    vif.inject_half = 1'b0;
    vif.tphy_wrlat = 16'd12;
    vif.trddata_en = 16'd0;
    vif.tphy_rdlat = 16'd3;
    vif.fold_en = 1'b1;
    vif.ecc_en = 1'b1;
    vif.dev_mark = '0;
    repeat (5) cycle(1'b0);
    vif.rst_n = 1'b1;
    checking = 1'b1;
    repeat (2) cycle(1'b0);
    for (int unsigned i = 0; i < rounds && !timed_out; i++) run_round(i);
  endtask

  function void report();
    string s;
    s = "";
    foreach (gen.n_fault[k]) s = {s, $sformatf(" %s %0d,", k, gen.n_fault[k])};
    $display("summary: %0d cycles, %0d writes (%0d back to back), %0d reads (%0d back to back)",
             cyc, gen.wr_id, gen.n_b2b_wr, gen.rd_id, gen.n_b2b_rd);
    $display("write-buffer faults %0d (other subchannel %0d, not written), injected writes %0d",
             gen.n_wr_faults, gen.n_subch, gen.n_inj);
    $display("capture order faults injected %0d (each line marked, rd_valid event)", gen.n_rd_inj);
    $display("checked: %0d write bursts and %0d captured lines on the DFI, %0d decoded lines",
             dfi.n_wr_bursts, dfi.n_rd_bursts, sb.n_checked);
    $display("classes: clean %0d, CE %0d, ADDR %0d, POISON %0d, UE %0d", sb.n_by_class[0],
             sb.n_by_class[1], sb.n_by_class[2], sb.n_by_class[3], sb.n_by_class[4]);
    $display("valid faults %0d (%0d event cycles), lines with two codeword classes %0d", sb.n_verr,
             dfi.n_valid_err, sb.n_split);
    $display("clean lines out in the cycle after their last beat %0d, output not ready %0d",
             sb.n_bypass, sb.n_ready_low);
    $display("read faults:%s", s);
  endfunction
endclass
