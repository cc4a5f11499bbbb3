// ecc_dec_checker: checks the output side of ard_ecc_dec. Accepted lines are queued with their
// tag and acceptance cycle (expect()); every output transfer (o_valid and i_ready) must be the
// oldest one (in-order delivery, tag) with the vector's class, delivered data, reconstructed
// address, corrected positions and their count, device (every CE: the device of the located
// errors, or for an erasure-only correction the first marked device whose symbols changed),
// marks used (zero for CLEAN) and syndromes. While o_valid is high and i_ready low the outputs must
// hold. With `measure` set, the added latency (output transfer cycle - acceptance cycle, with
// i_ready high) is recorded per path: clean, erasure only, slow path corrected (CE, ADDR,
// POISON) and UE. Beyond the policy a decoded class with positions other than the injected ones
// is a miscorrection (counted, and separately with 8 erasures, where any pattern is solved into
// the marked devices). i_ready is random with ready_pct percent high.
class ecc_dec_checker #(
  int unsigned NUM_DQ = 64,
  int unsigned DEV_W  = 4
);
  localparam int unsigned LINE_W = NUM_DQ * 8;
  typedef ecc_dec_vec#(NUM_DQ, DEV_W) vec_t;
  typedef virtual ecc_dec_if #(
    .LINE_W(LINE_W),
    .TAG_W(8)
  ) vif_t;
  typedef struct {
    vec_t     v;
    bit [7:0] tag;
    longint   cycle;
  } exp_t;

  // Latency paths.
  localparam int PATH_CLEAN = 0;
  localparam int PATH_ERASURE = 1;
  localparam int PATH_SLOW = 2;
  localparam int PATH_UE = 3;

  string       name;
  vif_t        vif;
  exp_t        q[$];
  int unsigned ready_pct;
  bit          measure;
  int unsigned errors;
  int unsigned n_checked;
  int unsigned n_by_class[8];
  int unsigned n_miscorrect;       // beyond the policy
  int unsigned n_beyond;
  int unsigned n_miscorrect_f8;    // beyond the policy with 8 erasures (f = 8)
  int unsigned n_beyond_f8;
  int          lat_max[4];
  int          lat_min[4];
  int unsigned lat_n[4];
  longint      lat_sum[4];
  // Output hold check
  bit          hold;
  bit [LINE_W-1:0] h_data;
  int unsigned h_cls;
  bit [31:0]   h_addr;
  bit [ard_pkg::MAX_CODE_LEN-1:0] h_pos;
  bit [7:0]    h_tag;

  function new(string n, vif_t v);
    name = n;
    vif = v;
    ready_pct = 100;
    measure = 1'b0;
    errors = 0;
    n_checked = 0;
    n_miscorrect = 0;
    n_beyond = 0;
    n_miscorrect_f8 = 0;
    n_beyond_f8 = 0;
    hold = 1'b0;
    foreach (n_by_class[i]) n_by_class[i] = 0;
    for (int p = 0; p < 4; p++) begin
      lat_max[p] = -1;
      lat_min[p] = 1 << 30;
      lat_n[p] = 0;
      lat_sum[p] = 0;
    end
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: %s: %s", name, msg);
  endfunction

  function void expect_line(vec_t v, bit [7:0] tag, longint cycle);
    exp_t e;
    e.v = v;
    e.tag = tag;
    e.cycle = cycle;
    q.push_back(e);
  endfunction

  static function int path_of(vec_t v);
    if (v.cls == ard_pkg::ERR_NONE) return PATH_CLEAN;
    if (v.erasure_only()) return PATH_ERASURE;
    if (v.cls == ard_pkg::ERR_UE) return PATH_UE;
    return PATH_SLOW;
  endfunction

  function void check_hold();
    if (!hold) return;
    if (vif.o_valid !== 1'b1) begin
      fail("o_valid fell while i_ready was low");
    end else if (vif.o_data !== h_data || int'(vif.o_class) != h_cls ||
                 vif.o_addr_rx !== h_addr || vif.o_err_pos !== h_pos || vif.o_tag !== h_tag) begin
      fail($sformatf("outputs changed while i_ready was low (tag %0d)", h_tag));
    end
  endfunction

  function void check_line(exp_t e);
    vec_t v;
    bit [ard_pkg::MAX_CODE_LEN-1:0] mask;
    bit [LINE_W-1:0] d;
    string what;
    v = e.v;
    what = "";
    mask = '0;
    for (int p = 0; p < int'(NUM_DQ + 12); p++) mask[p] = 1'b1;
    d = v.exp_data();
    if (vif.o_tag !== e.tag) what = {what, $sformatf(" tag %0d (expected %0d)", vif.o_tag, e.tag)};
    if (vif.o_class !== ard_pkg::err_class_e'(v.cls)) begin
      what = {what, $sformatf(" class %0d (expected %0d)", vif.o_class, v.cls)};
    end
    if (vif.o_data !== d) what = {what, " data"};
    if (vif.o_addr_rx !== v.addr_rx) begin
      what = {what, $sformatf(" addr_rx %08h (expected %08h)", vif.o_addr_rx, v.addr_rx)};
    end
    if (vif.o_err_pos !== v.err_pos) begin
      what = {what, $sformatf(" err_pos %019h (expected %019h)", vif.o_err_pos, v.err_pos)};
    end
    if (vif.o_err_num !== 4'($countones(v.err_pos))) begin
      what = {what, $sformatf(" err_num %0d (expected %0d)", vif.o_err_num, $countones(v.err_pos))};
    end
    if (v.cls == ard_pkg::ERR_CE && (v.err_dev == vec_t::NO_DEV || vif.o_err_dev !== 5'(v.err_dev)))
    begin
      what = {what, $sformatf(" err_dev %0d (expected %0d)", vif.o_err_dev, v.err_dev)};
    end
    if (vif.o_mark_used !== v.mark_used) begin
      what = {what, $sformatf(" mark_used %b (expected %b)", vif.o_mark_used, v.mark_used)};
    end
    if (vif.o_syndrome !== v.syn) what = {what, " syndrome"};
    if ((vif.o_err_pos & ~mask) != '0) what = {what, " err_pos beyond the code length"};
    if (what != "") fail($sformatf("%s:%s", v.sprint(), what));
    n_checked++;
    if (vif.o_class <= ard_pkg::ERR_UE) n_by_class[vif.o_class]++;
    if (!v.inpol) begin
      bit mis;
      bit f8;
      mis = (vif.o_class == ard_pkg::ERR_CE || vif.o_class == ard_pkg::ERR_ADDR ||
             vif.o_class == ard_pkg::ERR_POISON) && vif.o_err_pos !== v.inj_pos;
      f8 = ($countones(v.mark_used) * DEV_W) == 8;
      n_beyond++;
      n_miscorrect += mis;
      n_beyond_f8 += f8;
      n_miscorrect_f8 += (mis && f8);
    end
  endfunction

  function void sample (longint cycle);
    exp_t e;
    int lat;
    int p;
    check_hold();
    hold = 1'b0;
    if (vif.o_valid === 1'b1 && q.size() == 0) fail("o_valid without a line in the decoder");
    if (vif.o_valid !== 1'b1 || q.size() == 0) return;
    if (vif.i_ready !== 1'b1) begin
      hold   = 1'b1;
      h_data = vif.o_data;
      h_cls  = int'(vif.o_class);
      h_addr = vif.o_addr_rx;
      h_pos  = vif.o_err_pos;
      h_tag  = vif.o_tag;
      return;
    end
    e = q.pop_front();
    check_line(e);
    if (measure) begin
      lat = int'(cycle - e.cycle);
      p = path_of(e.v);
      if (lat > lat_max[p]) lat_max[p] = lat;
      if (lat < lat_min[p]) lat_min[p] = lat;
      lat_n[p]++;
      lat_sum[p] += lat;
    end
  endfunction

  function void drive();
    vif.i_ready <= ($urandom_range(99) < ready_pct);
  endfunction
endclass
