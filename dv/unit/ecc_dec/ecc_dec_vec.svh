// ecc_dec_vec: one decoder vector of dv/model/gen_dec_vectors.py (a V record): the received
// line, its syndromes, expected address and marks, and the expected outputs that galois and the
// decoder policy give: class, delivered data, reconstructed address, corrected positions and
// values, device, marks used, and the injected positions (to count miscorrections beyond the
// policy). parse() fills it from one record; exp_data() applies the corrections to the data.
class ecc_dec_vec #(
  int unsigned NUM_DQ = 64,
  int unsigned DEV_W  = 4
);
  localparam int unsigned LINE_W = NUM_DQ * 8;
  localparam int unsigned CODE_N = NUM_DQ + 12;
  localparam int unsigned NO_DEV = 31;

  int unsigned                  idx;
  string                        kind;
  bit                           inpol;      // inside the policy: no miscorrection allowed
  bit [1:0]                     mvalid;
  int unsigned                  mdev[2];
  bit [31:0]                    addr;
  bit [LINE_W-1:0]              data;
  bit [63:0]                    check;
  bit [63:0]                    syn;        // [8j+7:8j] = S_(j+1)
  int unsigned                  cls;
  bit [31:0]                    addr_rx;
  bit [ard_pkg::MAX_CODE_LEN-1:0] err_pos;
  bit [63:0]                    corr;
  int unsigned                  err_dev;    // CE: located device, or first changed marked one
  bit [1:0]                     mark_used;
  bit [ard_pkg::MAX_CODE_LEN-1:0] inj_pos;

  // One V record; 0 when it is malformed.
  function bit parse(string line);
    string tag;
    int n;
    int i_idx, i_inpol, i_m0, i_m1, i_cls, i_dev;
    n = $sscanf(
        line,
        "%s %d %s %d %h %d %d %h %h %h %h %d %h %h %h %d %h %h",
        tag,
        i_idx,
        kind,
        i_inpol,
        mvalid,
        i_m0,
        i_m1,
        addr,
        data,
        check,
        syn,
        i_cls,
        addr_rx,
        err_pos,
        corr,
        i_dev,
        mark_used,
        inj_pos
    );
    if (n != 18 || tag != "V") return 1'b0;
    idx = i_idx;
    inpol = (i_inpol != 0);
    mdev[0] = i_m0;
    mdev[1] = i_m1;
    cls = i_cls;
    err_dev = i_dev;
    return 1'b1;
  endfunction

  // Data delivered for CLEAN and CE: the corrections at data positions applied (DQi at 8 + i,
  // symbol bit b = beat b, line bit b * NUM_DQ + i); the received line for the other classes.
  function bit [LINE_W-1:0] exp_data();
    bit [LINE_W-1:0] d;
    int unsigned k;
    d = data;
    if (cls != ard_pkg::ERR_NONE && cls != ard_pkg::ERR_CE) return d;
    k = 0;
    for (int unsigned p = 0; p < CODE_N; p++) begin
      if (!err_pos[p]) continue;
      if (p >= 8 && p < 8 + NUM_DQ) begin
        for (int b = 0; b < 8; b++) d[b*NUM_DQ+(p-8)] ^= corr[8*k+b];
      end
      k++;
    end
    return d;
  endfunction

  // Erasure path: marks set and every correction inside the marked devices (no located error).
  function bit erasure_only();
    bit [ard_pkg::MAX_CODE_LEN-1:0] m;
    m = '0;
    for (int k = 0; k < 2; k++) begin
      if (!mark_used[k]) continue;
      for (int pin = int'(mdev[k] * DEV_W); pin < int'((mdev[k] + 1) * DEV_W); pin++) begin
        m[(pin<int'(NUM_DQ))?pin+8 : pin-int'(NUM_DQ)] = 1'b1;
      end
    end
    return (mark_used != 0) && (cls == ard_pkg::ERR_CE) && ((err_pos & ~m) == '0);
  endfunction

  function string sprint();
    return $sformatf(
        "vector %0d (%s) addr %08h marks %b/%0d/%0d class %0d",
        idx,
        kind,
        addr,
        mvalid,
        mdev[0],
        mdev[1],
        cls
    );
  endfunction
endclass
