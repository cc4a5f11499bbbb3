// ecc_ddr5_dec_env: the test of ard_ecc_dec_ddr5 on the L records, every output checked by
// ecc_ddr5_dec_checker, in three phases:
// 1. latency: one line at a time into an empty decoder, i_ready high; the added cycles must be
//    0 for a clean line and at most 8 for a line on the erasure or the slow path (the
//    architecture's decode tiers), whichever of its codewords takes it;
// 2. throughput, i_ready high: clean lines and erasure-path lines back to back must be
//    accepted one per cycle (the capture delivers one line per two cycles); slow-path lines
//    (one or both codewords) at least every 4 cycles;
// 3. random: every vector once in random order, random idle gaps and output backpressure.
// errors() is the number of failed checks; report() prints the figures.
class ecc_ddr5_dec_env;
  typedef virtual ecc_ddr5_if vif_t;
  localparam int unsigned LAT_MAX_ERASURE = 8;
  localparam int unsigned LAT_MAX_SLOW = 8;
  localparam int unsigned SLOW_ACCEPT_GAP = 4;
  localparam int unsigned N_LAT = 40;
  localparam int unsigned N_BURST = 48;
  localparam longint PHASE_CYCLES = 200000;

  vif_t                vif;
  ecc_ddr5_dec_driver  drv;
  ecc_ddr5_dec_checker chk;
  ecc_ddr5_vec         vecs[$];
  int unsigned         env_errors;
  longint              cycle;
  int unsigned         gap_max[3];
  real                 gap_avg[3];
  int unsigned         max_in_flight;

  function new(vif_t v);
    vif = v;
    drv = new(v);
    chk = new(v);
    env_errors = 0;
    cycle = 0;
    max_in_flight = 0;
  endfunction

  function void fail(string msg);
    env_errors++;
    $display("ERROR: decoder: %s", msg);
  endfunction

  function int unsigned errors();
    return env_errors + chk.errors;
  endfunction

  function void add(ecc_ddr5_vec v);
    vecs.push_back(v);
  endfunction

  task step();
    @(negedge vif.clk);
    cycle++;
    drv.sample(cycle);
    if (drv.accepted) chk.expect_line(drv.accepted_vec, drv.accepted_tag, drv.accept_cycle);
    chk.sample(cycle);
    if (chk.q.size() > max_in_flight) max_in_flight = chk.q.size();
    @(posedge vif.clk);
    drv.drive();
    chk.drive();
  endtask

  task run_until_empty(string phase);
    longint start;
    start = cycle;
    while (!(drv.idle() && chk.q.size() == 0)) begin
      if (cycle - start > PHASE_CYCLES) begin
        fail($sformatf("%s: time-out, %0d lines not delivered", phase, chk.q.size() + drv.q.size()
             ));
        chk.q.delete();
        drv.q.delete();
        return;
      end
      step();
    end
  endtask

  task phase_latency();
    int unsigned n[3];
    int p;
    ecc_ddr5_vec order[$];
    chk.ready_pct = 100;
    chk.measure = 1'b1;
    drv.gap_pct = 0;
    n = '{0, 0, 0};
    order = vecs;
    order.shuffle();
    foreach (order[i]) begin
      p = chk.path_of(order[i]);
      if (p > 2) p = 2;
      if (n[p] >= N_LAT) continue;
      n[p]++;
      drv.push(order[i]);
      run_until_empty("latency");
      repeat (2) step();
    end
    chk.measure = 1'b0;
    if (chk.lat_n[chk.PATH_CLEAN] == 0 || chk.lat_n[chk.PATH_ERASURE] == 0 ||
        chk.lat_n[chk.PATH_SLOW] == 0) begin
      fail("latency: a path has no vector");
    end
    if (chk.lat_max[chk.PATH_CLEAN] != 0) begin
      fail($sformatf(
           "latency: clean line %0d added cycles (specification: 0)", chk.lat_max[chk.PATH_CLEAN]));
    end
    if (chk.lat_max[chk.PATH_ERASURE] > int'(LAT_MAX_ERASURE)) begin
      fail($sformatf(
           "latency: erasure path %0d added cycles (specification: <= %0d)",
           chk.lat_max[chk.PATH_ERASURE],
           LAT_MAX_ERASURE
           ));
    end
    if (chk.lat_max[chk.PATH_SLOW] > int'(LAT_MAX_SLOW) ||
        chk.lat_max[chk.PATH_UE] > int'(LAT_MAX_SLOW)) begin
      fail($sformatf(
           "latency: slow path %0d / %0d added cycles (specification: <= %0d)",
           chk.lat_max[chk.PATH_SLOW],
           chk.lat_max[chk.PATH_UE],
           LAT_MAX_SLOW
           ));
    end
  endtask

  // Lines of one path back to back (0 clean, 1 erasure, 2 slow).
  task burst(int path, output int unsigned gmax, output real gavg);
    ecc_ddr5_vec order[$];
    int unsigned n;
    int p;
    longint prev;
    longint first;
    longint gap;
    chk.ready_pct = 100;
    drv.gap_pct = 0;
    n = 0;
    order = vecs;
    order.shuffle();
    foreach (order[i]) begin
      if (n >= N_BURST) break;
      p = chk.path_of(order[i]);
      if (p > 2) p = 2;
      if (p != path) continue;
      drv.push(order[i]);
      n++;
    end
    gmax = 0;
    prev = -1;
    first = -1;
    while (!drv.idle()) begin
      step();
      if (drv.accepted) begin
        if (prev >= 0) begin
          gap = drv.accept_cycle - prev;
          if (gap > longint'(gmax)) gmax = 32'(gap);
        end else begin
          first = drv.accept_cycle;
        end
        prev = drv.accept_cycle;
      end
      if (first >= 0 && cycle > first + PHASE_CYCLES) break;
    end
    gavg = (n > 1) ? real'(prev - first) / real'(n - 1) : 0.0;
    if (n < 2) fail($sformatf("throughput: path %0d has %0d vectors", path, n));
    run_until_empty("throughput");
    repeat (2) step();
  endtask

  task phase_throughput();
    burst(0, gap_max[0], gap_avg[0]);
    if (gap_max[0] != 1) begin
      fail($sformatf(
           "throughput: clean lines %0d cycles apart (specification: one per cycle)", gap_max[0]));
    end
    burst(1, gap_max[1], gap_avg[1]);
    if (gap_max[1] != 1) begin
      fail($sformatf(
           "throughput: erasure path %0d cycles apart (specification: one per cycle)", gap_max[1]));
    end
    burst(2, gap_max[2], gap_avg[2]);
    if (gap_max[2] > SLOW_ACCEPT_GAP) begin
      fail($sformatf(
           "throughput: slow path accepted a line after %0d cycles (specification: <= %0d)",
           gap_max[2],
           SLOW_ACCEPT_GAP
           ));
    end
  endtask

  task phase_random();
    ecc_ddr5_vec order[$];
    int unsigned n_before;
    order = vecs;
    order.shuffle();
    n_before = chk.n_checked;
    drv.gap_pct = 30;
    drv.gap_max = 3;
    foreach (order[i]) drv.push(order[i]);
    while (!(drv.idle() && chk.q.size() == 0)) begin
      case ((cycle / 500) % 3)
        0: chk.ready_pct = 100;
        1: chk.ready_pct = 70;
        default: chk.ready_pct = 25;
      endcase
      step();
      if (cycle > PHASE_CYCLES * 4) begin
        fail($sformatf("random: time-out, %0d lines not delivered", chk.q.size() + drv.q.size()));
        break;
      end
    end
    if (chk.n_checked - n_before != vecs.size()) begin
      fail($sformatf("random: %0d of %0d vectors checked", chk.n_checked - n_before, vecs.size()));
    end
  endtask

  task run();
    if (vecs.size() == 0) begin
      fail("no vectors");
      return;
    end
    drv.drive_idle_values();
    vif.i_ready <= 1'b1;
    while (vif.rst_n !== 1'b1) @(posedge vif.clk);
    repeat (2) @(posedge vif.clk);
    phase_latency();
    phase_throughput();
    phase_random();
    report();
  endtask

  function void report();
    string pn[4];
    string tn[3];
    pn = '{"clean", "erasure", "slow corrected", "slow UE"};
    tn = '{"clean", "erasure path", "slow path"};
    $display("decoder: %0d lines checked: CLEAN %0d CE %0d ADDR %0d POISON %0d UE %0d, %0d errors",
             chk.n_checked, chk.n_by_class[0], chk.n_by_class[1], chk.n_by_class[2],
             chk.n_by_class[3], chk.n_by_class[4], errors());
    $display("decoder: %0d lines with codewords of two different classes", chk.n_split);
    for (int p = 0; p < 4; p++) begin
      if (chk.lat_n[p] == 0) continue;
      $display("decoder: LATENCY %s: added cycles min %0d max %0d mean %0.2f over %0d lines",
               pn[p], chk.lat_min[p], chk.lat_max[p], real'(chk.lat_sum[p]) / real'(chk.lat_n[p]),
               chk.lat_n[p]);
    end
    foreach (chk.dlat_n[s]) begin
      $display("decoder: LATENCY DETAIL %s: added cycles min %0d max %0d mean %0.2f over %0d lines",
               s, chk.dlat_min[s], chk.dlat_max[s], real'(chk.dlat_sum[s]) / real'(chk.dlat_n[s]),
               chk.dlat_n[s]);
    end
    for (int p = 0; p < 3; p++) begin
      $display("decoder: THROUGHPUT %s: largest acceptance gap %0d cycles, mean %0.2f", tn[p],
               gap_max[p], gap_avg[p]);
    end
    $display("decoder: lines in flight at most %0d", max_in_flight);
    $display("decoder: MISCORRECTIONS beyond the policy: %0d of %0d codeword checks",
             chk.n_miscorrect, chk.n_beyond);
  endfunction
endclass
