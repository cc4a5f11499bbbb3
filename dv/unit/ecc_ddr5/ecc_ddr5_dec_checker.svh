// ecc_ddr5_dec_checker: checks the output side of ard_ecc_dec_ddr5. Accepted lines are queued
// with their tag and acceptance cycle; every output transfer (o_valid and i_ready) must be the
// oldest line (in-order delivery, tag) with the line's class (the worse of its two codewords),
// the worse half, the delivered data (both halves corrected for CLEAN and CE), and per
// codeword the class, reconstructed folded address, corrected positions and their count,
// device (CE), marks used and syndromes. While o_valid is high and i_ready low the outputs must
// hold. With `measure` set, the added latency (output transfer cycle - acceptance cycle, with
// i_ready high) is recorded per path of the line: clean (both codewords clean), erasure (no
// codeword on the slow path, one at least on the erasure path), slow corrected and slow UE,
// and for the report per detailed path (detail_of: how many codewords take the erasure or the
// slow path, and how many marks the line carries).
// Beyond the policy a decoded codeword with positions other than the injected ones is a
// miscorrection (counted). i_ready is random with ready_pct percent high.
class ecc_ddr5_dec_checker;
  typedef virtual ecc_ddr5_if vif_t;
  typedef struct {
    ecc_ddr5_vec v;
    bit [7:0]    tag;
    longint      cycle;
  } exp_t;

  localparam int PATH_CLEAN = 0;
  localparam int PATH_ERASURE = 1;
  localparam int PATH_SLOW = 2;
  localparam int PATH_UE = 3;

  vif_t        vif;
  exp_t        q[$];
  int unsigned ready_pct;
  bit          measure;
  int unsigned errors;
  int unsigned n_checked;
  int unsigned n_by_class[8];
  int unsigned n_split;            // lines whose two codewords have different classes
  int unsigned n_miscorrect;
  int unsigned n_beyond;
  int          lat_max[4];
  int          lat_min[4];
  int unsigned lat_n[4];
  longint      lat_sum[4];
  int          dlat_max[string];
  int          dlat_min[string];
  int unsigned dlat_n[string];
  longint      dlat_sum[string];
  bit          hold;
  bit [511:0]  h_data;
  int unsigned h_cls;
  bit [63:0]   h_addr;
  bit [7:0]    h_tag;

  function new(vif_t v);
    vif = v;
    ready_pct = 100;
    measure = 1'b0;
    errors = 0;
    n_checked = 0;
    n_split = 0;
    n_miscorrect = 0;
    n_beyond = 0;
    hold = 1'b0;
    foreach (n_by_class[i]) n_by_class[i] = 0;
    for (int p = 0; p < 4; p++) begin
      lat_max[p] = -1;
      lat_min[p] = 1 << 30;
      lat_n[p]   = 0;
      lat_sum[p] = 0;
    end
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: decoder: %s", msg);
  endfunction

  function void expect_line(ecc_ddr5_vec v, bit [7:0] tag, longint cycle);
    exp_t e;
    e.v = v;
    e.tag = tag;
    e.cycle = cycle;
    q.push_back(e);
  endfunction

  static function int path_of(ecc_ddr5_vec v);
    if (v.lcls == ard_pkg::ERR_NONE && v.syn[0] == '0 && v.syn[1] == '0) return PATH_CLEAN;
    if (!v.slow(0) && !v.slow(1)) return PATH_ERASURE;
    if (v.lcls == ard_pkg::ERR_UE) return PATH_UE;
    return PATH_SLOW;
  endfunction

  // The detailed path of a line, for the latency report.
  static function string detail_of(ecc_ddr5_vec v);
    int unsigned n_slow;
    int unsigned n_dirty;
    string s;
    if (path_of(v) == PATH_CLEAN) return "clean";
    n_slow  = int'(v.slow(0)) + int'(v.slow(1));
    n_dirty = int'(v.syn[0] != '0) + int'(v.syn[1] != '0);
    if (n_slow == 0) return $sformatf("erasure path in %0d codeword(s)", n_dirty);
    s = $sformatf("slow path in %0d codeword(s), %0d mark(s)", n_slow, $countones(v.mvalid));
    if (v.lcls == ard_pkg::ERR_UE) s = {s, ", UE"};
    return s;
  endfunction

  function void check_hold();
    if (!hold) return;
    if (vif.o_valid !== 1'b1) begin
      fail("o_valid fell while i_ready was low");
    end else if (vif.o_data !== h_data || int'(vif.o_class) != h_cls ||
                 vif.o_addr_rx !== h_addr || vif.o_tag !== h_tag) begin
      fail($sformatf("outputs changed while i_ready was low (tag %0d)", h_tag));
    end
  endfunction

  function void check_line(exp_t e);
    ecc_ddr5_vec v;
    bit [ard_pkg::MAX_CODE_LEN-1:0] mask;
    string what;
    v = e.v;
    what = "";
    mask = '0;
    for (int p = 0; p < 44; p++) mask[p] = 1'b1;
    if (vif.o_tag !== e.tag) what = {what, $sformatf(" tag %0d (expected %0d)", vif.o_tag, e.tag)};
    if (vif.o_class !== ard_pkg::err_class_e'(v.lcls)) begin
      what = {what, $sformatf(" line class %0d (expected %0d)", vif.o_class, v.lcls)};
    end
    if (vif.o_worse_half !== v.whalf) begin
      what = {what, $sformatf(" worse half %0d (expected %0d)", vif.o_worse_half, v.whalf)};
    end
    if (vif.o_data !== v.exp_data()) what = {what, " data"};
    for (int h = 0; h < 2; h++) begin
      if (vif.o_cw_class[h] !== ard_pkg::err_class_e'(v.cls[h])) begin
        what = {what, $sformatf(" cw%0d class %0d (expected %0d)", h, vif.o_cw_class[h], v.cls[h])};
      end
      if (vif.o_addr_rx[h] !== v.addr_rx[h]) begin
        what = {
          what, $sformatf(" cw%0d addr_rx %08h (expected %08h)", h, vif.o_addr_rx[h], v.addr_rx[h])
        };
      end
      if (vif.o_err_pos[h] !== v.err_pos[h]) begin
        what = {
          what,
          $sformatf(" cw%0d err_pos %019h (expected %019h)", h, vif.o_err_pos[h], v.err_pos[h])
        };
      end
      if (vif.o_err_num[h] !== 4'($countones(v.err_pos[h]))) begin
        what = {what, $sformatf(" cw%0d err_num %0d", h, vif.o_err_num[h])};
      end
      if (v.cls[h] == ard_pkg::ERR_CE && (v.err_dev[h] == ecc_ddr5_vec::NO_DEV ||
                                          vif.o_err_dev[h] !== 5'(v.err_dev[h]))) begin
        what = {
          what, $sformatf(" cw%0d err_dev %0d (expected %0d)", h, vif.o_err_dev[h], v.err_dev[h])
        };
      end
      if (vif.o_mark_used[h] !== v.mark_used[h]) begin
        what = {
          what,
          $sformatf(" cw%0d mark_used %b (expected %b)", h, vif.o_mark_used[h], v.mark_used[h])
        };
      end
      if (vif.o_syndrome[h] !== v.syn[h]) what = {what, $sformatf(" cw%0d syndrome", h)};
      if ((vif.o_err_pos[h] & ~mask) != '0) what = {what, " err_pos beyond the code length"};
      if (!v.inpol) begin
        n_beyond++;
        if ((vif.o_cw_class[h] == ard_pkg::ERR_CE || vif.o_cw_class[h] == ard_pkg::ERR_ADDR ||
             vif.o_cw_class[h] == ard_pkg::ERR_POISON) && vif.o_err_pos[h] !== v.inj_pos[h]) begin
          n_miscorrect++;
        end
      end
    end
    if (what != "") fail($sformatf("%s:%s", v.sprint(), what));
    n_checked++;
    if (v.cls[0] != v.cls[1]) n_split++;
    if (vif.o_class <= ard_pkg::ERR_UE) n_by_class[vif.o_class]++;
  endfunction

  function void sample (longint cycle);
    exp_t e;
    int lat;
    int p;
    string s;
    check_hold();
    hold = 1'b0;
    if (vif.o_valid === 1'b1 && q.size() == 0) fail("o_valid without a line in the decoder");
    if (vif.o_valid !== 1'b1 || q.size() == 0) return;
    if (vif.i_ready !== 1'b1) begin
      hold   = 1'b1;
      h_data = vif.o_data;
      h_cls  = int'(vif.o_class);
      h_addr = vif.o_addr_rx;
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
      s = detail_of(e.v);
      if (!dlat_n.exists(s)) begin
        dlat_n[s]   = 0;
        dlat_sum[s] = 0;
        dlat_max[s] = lat;
        dlat_min[s] = lat;
      end
      if (lat > dlat_max[s]) dlat_max[s] = lat;
      if (lat < dlat_min[s]) dlat_min[s] = lat;
      dlat_n[s]++;
      dlat_sum[s] += lat;
    end
  endfunction

  function void drive();
    vif.i_ready <= ($urandom_range(99) < ready_pct);
  endfunction
endclass
