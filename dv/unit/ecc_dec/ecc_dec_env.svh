// ecc_dec_env: the unit test of one ard_ecc_dec configuration. Reads the decoder vectors, then
// runs three phases, every output checked by ecc_dec_checker:
// 1. latency: one line at a time into an empty decoder, i_ready high, lines of each path drawn
//    at random; the added cycles must be 0 (clean), <= 8 (erasure path, marks only) and <= 8
//    (slow path, corrected lines);
// 2. throughput, i_ready high: erasure-only lines back to back must be accepted one per cycle;
//    slow-path lines back to back must be accepted at least every 4 cycles;
// 3. random: every vector once in random order (classes and marks mixed), random idle gaps and
//    random output backpressure.
// The result (errors, counts, latencies, acceptance gaps, miscorrections beyond the policy) is
// printed; errors() is the number of failed checks.
class ecc_dec_env #(
  int unsigned NUM_DQ = 64,
  int unsigned DEV_W  = 4
);
  localparam int unsigned LINE_W = NUM_DQ * 8;
  localparam int unsigned LAT_MAX_ERASURE = 8;
  localparam int unsigned LAT_MAX_SLOW = 8;
  localparam int unsigned SLOW_ACCEPT_GAP = 4;
  localparam int unsigned N_LAT = 40;  // lines per path in the latency phase
  localparam int unsigned N_BURST = 48;  // lines per throughput run
  localparam longint PHASE_CYCLES = 200000;
  typedef ecc_dec_vec#(NUM_DQ, DEV_W) vec_t;
  typedef virtual ecc_dec_if #(
    .LINE_W(LINE_W),
    .TAG_W(8)
  ) vif_t;

  string name;
  vif_t vif;
  ecc_dec_driver #(NUM_DQ, DEV_W) drv;
  ecc_dec_checker #(NUM_DQ, DEV_W) chk;
  vec_t vecs[$];
  int unsigned env_errors;
  longint cycle;
  int unsigned erasure_gap_max;
  int unsigned slow_gap_max;
  real slow_gap_avg;
  int unsigned max_in_flight;

  function new(string n, vif_t v);
    name = n;
    vif = v;
    drv = new(v);
    chk = new(n, v);
    env_errors = 0;
    cycle = 0;
    erasure_gap_max = 0;
    slow_gap_max = 0;
    max_in_flight = 0;
  endfunction

  function void fail(string msg);
    env_errors++;
    $display("ERROR: %s: %s", name, msg);
  endfunction

  function int unsigned errors();
    return env_errors + chk.errors;
  endfunction

  function void read_vectors(string path);
    int fd;
    string line;
    vec_t v;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("%s: cannot open the vector file", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      v = new();
      if (!v.parse(line)) begin
        fail($sformatf("%s: malformed record: %s", path, line));
        continue;
      end
      vecs.push_back(v);
    end
    $fclose(fd);
    if (vecs.size() == 0) fail($sformatf("%s: no vectors", path));
    $display("%s: %s: %0d vectors", name, path, vecs.size());
  endfunction

  // One clock cycle: sample both sides after the falling edge (inputs and combinational outputs
  // settled), then drive the next cycle's inputs at the rising edge.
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

  // Runs until every queued line has been delivered, or the cycle budget is spent.
  task run_until_empty(string phase);
    longint start;
    start = cycle;
    while (!(drv.idle() && chk.q.size() == 0)) begin
      if (cycle - start > PHASE_CYCLES) begin
        if (chk.q.size() > 0) $display("  oldest line in the decoder: %s", chk.q[0].v.sprint());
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
    vec_t order[$];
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
    if (chk.lat_max[chk.PATH_SLOW] > int'(LAT_MAX_SLOW)) begin
      fail($sformatf(
           "latency: slow path %0d added cycles to a corrected line (specification: <= %0d)",
           chk.lat_max[chk.PATH_SLOW],
           LAT_MAX_SLOW
           ));
    end
  endtask

  // Lines of one path back to back; returns the largest and the mean acceptance gap.
  task burst(bit erasure, output int unsigned gap_max, output real gap_avg);
    vec_t order[$];
    int unsigned n;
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
      if (erasure ? !order[i].erasure_only() :
          (order[i].cls == ard_pkg::ERR_NONE || order[i].erasure_only()))
        continue;
      drv.push(order[i]);
      n++;
    end
    gap_max = 0;
    prev = -1;
    first = -1;
    while (!drv.idle()) begin
      step();
      if (drv.accepted) begin
        if (prev >= 0) begin
          gap = drv.accept_cycle - prev;
          if (gap > longint'(gap_max)) gap_max = 32'(gap);
        end else begin
          first = drv.accept_cycle;
        end
        prev = drv.accept_cycle;
      end
      if (cycle > first + PHASE_CYCLES && first >= 0) break;
    end
    gap_avg = (n > 1) ? real'(prev - first) / real'(n - 1) : 0.0;
    run_until_empty("throughput");
    repeat (2) step();
  endtask

  task phase_throughput();
    real avg;
    burst(1'b1, erasure_gap_max, avg);
    if (erasure_gap_max != 1) begin
      fail($sformatf(
           "throughput: erasure path: %0d cycles between lines (specification: one per cycle)",
           erasure_gap_max
           ));
    end
    burst(1'b0, slow_gap_max, slow_gap_avg);
    if (slow_gap_max > SLOW_ACCEPT_GAP) begin
      fail($sformatf(
           "throughput: slow path accepted a new line after %0d cycles (specification: <= %0d)",
           slow_gap_max,
           SLOW_ACCEPT_GAP
           ));
    end
  endtask

  task phase_random();
    vec_t order[$];
    int unsigned n_before;
    order = vecs;
    order.shuffle();
    n_before = chk.n_checked;
    drv.gap_pct = 30;
    drv.gap_max = 3;
    foreach (order[i]) begin
      drv.push(order[i]);
    end
    // Backpressure changes over the run: always ready, mostly ready, mostly stalled.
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

  task run(string path);
    read_vectors(path);
    if (vecs.size() == 0) return;
    drv.drive_idle_values();
    vif.i_ready <= 1'b1;
    // The reset must be seen low first: with random initial values rst_n may read 1 at time 0.
    while (vif.rst_n !== 1'b0) @(vif.rst_n);
    while (vif.rst_n !== 1'b1) @(vif.rst_n);
    repeat (2) @(posedge vif.clk);
    phase_latency();
    phase_throughput();
    phase_random();
    report();
  endtask

  function void report();
    string pn[4];
    pn = '{"clean", "erasure", "slow corrected", "slow UE"};
    $display("%s: %0d lines checked: CLEAN %0d CE %0d ADDR %0d POISON %0d UE %0d, %0d errors",
             name, chk.n_checked, chk.n_by_class[0], chk.n_by_class[1], chk.n_by_class[2],
             chk.n_by_class[3], chk.n_by_class[4], errors());
    for (int p = 0; p < 4; p++) begin
      if (chk.lat_n[p] == 0) continue;
      $display("%s: LATENCY %s: added cycles min %0d max %0d mean %0.2f over %0d lines", name,
               pn[p], chk.lat_min[p], chk.lat_max[p], real'(chk.lat_sum[p]) / real'(chk.lat_n[p]),
               chk.lat_n[p]);
    end
    $display("%s: THROUGHPUT erasure path: largest acceptance gap %0d cycles", name,
             erasure_gap_max);
    $display("%s: THROUGHPUT slow path: largest acceptance gap %0d cycles, mean %0.2f", name,
             slow_gap_max, slow_gap_avg);
    $display("%s: lines in flight at most %0d", name, max_in_flight);
    $display("%s: MISCORRECTIONS beyond the policy: %0d of %0d beyond-capacity line checks", name,
             chk.n_miscorrect, chk.n_beyond);
    $display("%s: MISCORRECTIONS with 8 erasures (silent wrong data): %0d of %0d line checks",
             name, chk.n_miscorrect_f8, chk.n_beyond_f8);
  endfunction
endclass
