// ard_scoreboard: checks every AXI response of every port against the C++ transaction model.
// Writes: each strobed byte enters the model when its W beat is seen (the write is open from
// its AW handshake); at B the response is checked (OKAY, SLVERR for an address or W parity
// error, DECERR outside the window), in same-ID order, after the last W beat, and the write is
// closed in the model (poisoned lines recorded). Reads: RID in same-ID order, no interleaving
// of R streams on a port, beat count and RLAST, RDATA parity, RRESP, and each active byte lane
// against the model's candidates for the read's AR handshake time: the latest value of every
// write whose B came before the AR, or the old or new value of a write in flight then. A read
// of a poisoned, unwritten or reset-cut line may be answered with SLVERR; while a fault is
// injected (fault_window) SLVERR is accepted for any read. OKAY with a byte that matches no
// candidate is always an error.
// Decoder classes: with read faults announced by the test (add_rd_fault) and the marked devices
// (set_marks), every line of a read is predicted at its AR by the C++ model's decoder on the
// burst the device model holds with the faults applied: CLEAN or CE must be answered OKAY with
// correct data, POISON with SLVERR, ADDR and UE with SLVERR when the fault persists over the
// retries. Writes issued while wr_at_risk is set (a command/address error on WR) may have missed
// their line: their old values stay candidates, and an OKAY read of such a line that does not
// return the written data is counted as a write escape (printed). A port-parity injection
// announced by the test (inj_wpar_skip) makes the chosen W beat a parity error: its line is
// recorded poisoned and the write must be answered SLVERR.
// Fail-safe (failsafe_enter, announced by the test at the fatal fault with the programmed
// drain time): the C++ model gives each response its class: a transaction accepted after the
// drain must be answered SLVERR on every beat or on B; one accepted before it and answered
// after the fault may have its normal response (OKAY only with correct data) or SLVERR, beat
// by beat; a write answered SLVERR may or may not have been stored. failsafe_release (the
// software re-initialization) makes every line's contents unknown until it is written again.
// Exclusive accesses (AxLOCK): a burst that breaks the AXI exclusive rules (ard_axi_txn::
// excl_legal) must be answered SLVERR without a memory access; a legal exclusive read must be
// answered EXOKAY on its clean beats and is recorded in the C++ model at its last beat; a legal
// exclusive write holds its bytes until its B, whose answer the model predicts (EXOKAY, OKAY or
// either, from the handshake times): with EXOKAY the bytes are written, with OKAY none is.
// Secure regions (set_sec, set_region, written from the architecture page's rule): a denied
// request must be answered with the programmed SLVERR or DECERR, reads with zero data, and
// writes leave memory unchanged.
// server-ddr5: lines are 64 bytes at line addresses of the DDR5 map (ddr5_line_addr_t layout,
// subchannel in bit 30); the prediction reads the line's burst from its subchannel's device
// model, applies the DDR5 read faults the test announces (add_rd5_fault, add_rd5_swap) and
// decodes both codewords with the C++ model (the line's class is the worse of the two).
class ard_scoreboard extends ard_axi_listener;

  localparam int unsigned DATA_W = ard_tb_cfg_pkg::TB_DATA_W;
  localparam int unsigned STRB_W = ard_tb_cfg_pkg::TB_STRB_W;
  localparam int unsigned LINE_BYTES = ard_tb_cfg_pkg::TB_LINE_BYTES;
  localparam int unsigned NP = ard_tb_cfg_pkg::TB_NUM_PORTS;

  typedef ard_sb_rec rec_q_t[$];
  // server-ddr5: one BL16 burst of a subchannel (bit beat * D5_PINS + pin, DQ0..DQ31 then
  // CB0..CB7), as the DDR5 device model stores it.
  localparam int unsigned D5_PINS = 40;
  localparam int unsigned D5_DQ = 32;
  localparam int unsigned D5_BEATS = 16;
  typedef logic [D5_BEATS*ard_tb_cfg_pkg::TB_NUM_PINS-1:0] burst5_t;
  localparam int unsigned D5_SUBCH_BIT = 30;

  rec_q_t      wr_pend[NP];
  rec_q_t      rd_pend[NP];
  ard_sb_rec   r_active[NP];

  int unsigned errors;
  int unsigned max_errors_printed = 20;
  int unsigned fault_window;       // > 0 while a read fault is injected
  // Statistics.
  int unsigned n_wr;
  int unsigned n_rd;
  int unsigned n_r_beats;
  int unsigned n_b_by_resp[4];
  int unsigned n_r_by_resp[4];
  int unsigned n_err_accepted;     // error responses accepted under an injected fault
  int unsigned n_bytes_checked;
  // Decoder class prediction.
  typedef struct {
    bit          is_device;
    int unsigned index;
    bit [7:0]    pattern;
  } rd_fault_t;
  ard_ddr4_model_t ddr;            // device model storage (set by the test)
  rd_fault_t   rd_faults[$];
  // server-ddr5 read faults as given to ard_ddr5_model::inject_data_fault (kind: 0 flip, 1
  // stuck at 0, 2 stuck at 1), on the subchannel of the line read.
  typedef struct {
    int          kind;
    bit          is_device;
    int unsigned index;
    bit [15:0]   beats;
  } rd5_fault_t;
  ard_ddr5_rdimm_t ddr5;           // server-ddr5 device storage (set by the environment)
  rd5_fault_t  rd5_faults[$];
  bit          rd5_swap;           // the halves are swapped
  bit          pred_en;
  bit          pred_persistent;
  bit [1:0]    mark_valid;
  int unsigned mark_dev[2];
  int unsigned n_pred[5];          // predicted lines per class (read beats' lines)
  int unsigned n_pred_checked;     // beats checked against a prediction
  // Writes with a command/address error.
  int unsigned wr_at_risk;         // > 0: writes now are at risk
  bit [7:0]    risk_val[int][int]; // line, byte offset -> value written by an at-risk write
  int unsigned n_wr_escapes;       // reads of at-risk lines that returned stale data with OKAY
  int unsigned n_wr_risk_lines;
  // Port-parity injection (INJ_CTRL kind 6): W beats of port p still to pass before the one the
  // port takes as having a parity error (-1: none announced). That beat's line is written
  // poisoned and its write answered SLVERR.
  int          inj_wpar_skip[NP];
  // Responses per line (read beats), for directed tests.
  int unsigned line_okay[int];
  int unsigned line_slverr[int];
  // Fail-safe: transactions answered SLVERR while it applied, and those that must have been.
  int unsigned n_fs_answered;
  int unsigned n_fs_only;
  // ECC coverage of predicted lines: source and shape of the injected error (set by the test).
  ard_cov      cov;
  int          cov_src;
  int          cov_shape;
  // Secure-region settings as the test programs them.
  typedef struct {
    bit        en;
    bit [27:0] base;
    bit [27:0] limit;
    bit [3:0]  perm;   // {ns_wr, ns_rd, s_wr, s_rd}
    bit [3:0]  ports;
  } sec_rgn_t;
  bit          sec_en;
  bit          sec_decerr;
  bit [3:0]    sec_bg;
  sec_rgn_t    sec_rgn[8];
  int unsigned n_denied;
  int unsigned n_excl_resp[3];     // exclusive writes: OKAY, EXOKAY, illegal (SLVERR)
  int unsigned n_excl_pred[3];     // predicted fail, pass, either
  int unsigned n_excl_rd;

  function new();
    errors = 0;
    fault_window = 0;
    n_wr = 0;
    n_rd = 0;
    n_r_beats = 0;
    n_err_accepted = 0;
    n_bytes_checked = 0;
    foreach (n_b_by_resp[i]) n_b_by_resp[i] = 0;
    foreach (n_r_by_resp[i]) n_r_by_resp[i] = 0;
    foreach (r_active[p]) r_active[p] = null;
    foreach (inj_wpar_skip[p]) inj_wpar_skip[p] = -1;
    ddr = null;
    ddr5 = null;
    rd5_swap = 1'b0;
    pred_en = 1'b0;
    pred_persistent = 1'b1;
    mark_valid = '0;
    mark_dev = '{0, 0};
    foreach (n_pred[i]) n_pred[i] = 0;
    n_pred_checked = 0;
    wr_at_risk = 0;
    n_wr_escapes = 0;
    n_wr_risk_lines = 0;
    cov = null;
    cov_src = 0;
    cov_shape = 0;
    n_fs_answered = 0;
    n_fs_only = 0;
    sec_en = 1'b0;
    sec_decerr = 1'b0;
    sec_bg = 4'hf;
    foreach (sec_rgn[r]) sec_rgn[r] = '{default: 0};
    n_denied = 0;
    n_excl_resp = '{0, 0, 0};
    n_excl_pred = '{0, 0, 0};
    n_excl_rd = 0;
    ard_model_pkg::ard_model_excl_init(int'(ard_tb_cfg_pkg::TB_EXCL_ENTRIES));
  endfunction

  // The fatal fault was seen at t_fault (ps); drain and margin in ps (see the class header).
  function void failsafe_enter(longint t_fault, longint drain, longint margin);
    n_fs_answered = 0;
    n_fs_only = 0;
    ard_model_pkg::ard_model_failsafe_enter(t_fault, drain, margin);
  endfunction

  function void failsafe_release();
    ard_model_pkg::ard_model_failsafe_release(longint'($time));
  endfunction

  function int fs_class(ard_sb_rec r);
    return ard_model_pkg::ard_model_failsafe_resp(r.t_addr, longint'($time));
  endfunction

  // Secure-region settings (the test mirrors what it programs).
  function void set_sec(bit en, bit decerr, bit [3:0] bg);
    sec_en = en;
    sec_decerr = decerr;
    sec_bg = bg;
  endfunction

  function void set_region(int r, bit en, bit [27:0] base, bit [27:0] limit, bit [3:0] perm,
                           bit [3:0] ports);
    sec_rgn[r] = '{en: en, base: base, limit: limit, perm: perm, ports: ports};
  endfunction

  // The architecture page's rule: the lowest-numbered enabled region of the port that holds
  // the 4 KB page decides, else the background; AxPROT[1] = 1 is non-secure.
  function bit sec_denied(int unsigned port, ard_axi_txn t);
    bit [3:0]  perm;
    bit [27:0] page;
    int        bitn;
    if (!sec_en) return 1'b0;
    page = t.addr[39:12];
    perm = sec_bg;
    for (int r = 0; r < int'(ard_tb_cfg_pkg::TB_SEC_REGIONS); r++) begin
      if (sec_rgn[r].en && sec_rgn[r].ports[port] && page >= sec_rgn[r].base &&
          page <= sec_rgn[r].limit) begin
        perm = sec_rgn[r].perm;
        break;
      end
    end
    bitn = (t.prot[1] ? 2 : 0) + (t.is_write ? 1 : 0);
    return !perm[bitn];
  endfunction

  // Exclusive-rule check, window, filter and attributes of a new transaction.
  function void classify_txn(int unsigned port, ard_sb_rec r);
    r.proto = r.t.lock && !r.t.excl_legal();
    r.denied = !r.proto && r.mapped && !(r.addr_par && !r.t.is_write) && sec_denied(port, r.t);
    r.excl = r.t.lock && !r.proto && r.mapped && !r.denied && !r.addr_par;
    if (r.denied) n_denied++;
  endfunction

  // Prediction of the decoder class with no injected read fault (poisoned or marked lines).
  function void enable_pred(bit persistent = 1'b1);
    pred_en = 1'b1;
    pred_persistent = persistent;
  endfunction

  function int unsigned num_marks();
    return int'(mark_valid[0]) + ((ard_tb_cfg_pkg::TB_DEV_W == 4) ? int'(mark_valid[1]) : 0);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Decoder class prediction
  // -------------------------------------------------------------------------------------------
  // Read faults of the device model that the test injects (same arguments as
  // inject_data_fault); prediction is on while at least one is announced.
  function void add_rd_fault(bit is_device, int unsigned index, bit [7:0] pattern, bit persistent);
    rd_fault_t f;
    f.is_device = is_device;
    f.index = index;
    f.pattern = pattern;
    rd_faults.push_back(f);
    pred_en = 1'b1;
    pred_persistent = persistent;
  endfunction

  function void clear_rd_faults();
    rd_faults.delete();
    rd5_faults.delete();
    rd5_swap = 1'b0;
    pred_en = 1'b0;
  endfunction

  // server-ddr5: a read fault of ard_ddr5_model (same arguments as inject_data_fault) and
  // swapped halves (inject_swap_halves); prediction is on while one is announced.
  function void add_rd5_fault(int kind, bit is_device, int unsigned index, bit [15:0] beats,
                              bit persistent);
    rd5_fault_t f;
    f.kind = kind;
    f.is_device = is_device;
    f.index = index;
    f.beats = beats;
    rd5_faults.push_back(f);
    pred_en = 1'b1;
    pred_persistent = persistent;
  endfunction

  function void add_rd5_swap(bit persistent);
    rd5_swap = 1'b1;
    pred_en = 1'b1;
    pred_persistent = persistent;
  endfunction

  // server-ddr5 line layout: the subchannel of a line address, and a line (bit beat * 32 + dq,
  // beats 0-15) with its check symbols (byte 8h + k: CB k of half h, bit b = beat 8h + b)
  // packed into a burst and back.
  static function int unsigned subch_of(int la);
    return int'(la[D5_SUBCH_BIT]);
  endfunction

  static function burst5_t d5_pack(ard_model_pkg::model_line_t line,
                                   ard_model_pkg::model_ddr5_check_t chk);
    burst5_t b;
    b = '0;
    for (int beat = 0; beat < int'(D5_BEATS); beat++) begin
      for (int dq = 0; dq < int'(D5_DQ); dq++) b[beat*D5_PINS+dq] = line[beat*D5_DQ+dq];
      for (int k = 0; k < 8; k++) begin
        b[beat*D5_PINS+D5_DQ+k] = chk[((beat/8)*8+k)*8+(beat%8)];
      end
    end
    return b;
  endfunction

  static function void d5_unpack(burst5_t b, output ard_model_pkg::model_line_t line,
                                 output ard_model_pkg::model_ddr5_check_t chk);
    line = '0;
    chk  = '0;
    for (int beat = 0; beat < int'(D5_BEATS); beat++) begin
      for (int dq = 0; dq < int'(D5_DQ); dq++) line[beat*D5_DQ+dq] = b[beat*D5_PINS+dq];
      for (int k = 0; k < 8; k++) begin
        chk[((beat/8)*8+k)*8+(beat%8)] = b[beat*D5_PINS+D5_DQ+k];
      end
    end
  endfunction

  // Class of server-ddr5 line la as its subchannel would return it now, with the announced
  // faults, decoded by the C++ model with the marked devices.
  function int predict_line5(int la);
    burst5_t raw;
    ard_model_pkg::model_line_t line;
    ard_model_pkg::model_ddr5_check_t chk;
    int unsigned c;
    int unsigned first;
    int unsigned width;
    int cls0;
    int cls1;
    c = subch_of(la);
    void'(ddr5.sc[c].peek(ddr5.sc[c].line_key(la), raw));
    foreach (rd5_faults[k]) begin
      first = rd5_faults[k].is_device ? rd5_faults[k].index * 4 : rd5_faults[k].index;
      width = rd5_faults[k].is_device ? 4 : 1;
      for (int unsigned pin = first; pin < first + width && pin < D5_PINS; pin++) begin
        for (int beat = 0; beat < int'(D5_BEATS); beat++) begin
          if (!rd5_faults[k].beats[beat]) continue;
          case (rd5_faults[k].kind)
            0: raw[beat*D5_PINS+pin] = !raw[beat*D5_PINS+pin];
            1: raw[beat*D5_PINS+pin] = 1'b0;
            default: raw[beat*D5_PINS+pin] = 1'b1;
          endcase
        end
      end
    end
    if (rd5_swap) begin
      raw[D5_BEATS*D5_PINS-1:0] = {
        raw[D5_BEATS/2*D5_PINS-1:0], raw[D5_BEATS*D5_PINS-1:D5_BEATS/2*D5_PINS]
      };
    end
    d5_unpack(raw, line, chk);
    return ard_model_pkg::ard_model_ddr5_decode(
        line, chk, la, int'(mark_valid), int'(mark_dev[0]), int'(mark_dev[1]), cls0, cls1
    );
  endfunction

  function void set_marks(bit [1:0] valid, int unsigned dev0, int unsigned dev1);
    mark_valid = valid;
    mark_dev[0] = dev0;
    mark_dev[1] = dev1;
    ard_model_pkg::ard_model_set_marks(int'(valid), int'(dev0), int'(dev1));
  endfunction

  // The decoder's marks from the C++ model's marking policy: the marked devices of its bitmap,
  // lowest first (DEV_MARK_STATUS order), as the error log gives them to the decoder.
  function void marks_from_policy();
    bit [31:0] b;
    bit [1:0] v;
    int unsigned d[2];
    int k;
    b = 32'(ard_model_pkg::ard_model_mark_bits());
    v = '0;
    d = '{0, 0};
    k = 0;
    for (int i = 0; i < 32 && k < 2; i++) begin
      if (b[i]) begin
        v[k] = 1'b1;
        d[k] = i;
        k++;
      end
    end
    set_marks(v, d[0], d[1]);
  endfunction

  // Class of line la as the device would return it now, with the announced faults.
  function int predict_line(int la);
    logic [ard_tb_cfg_pkg::TB_NUM_PINS*8-1:0] raw;
    ard_model_pkg::model_burst_t burst;
    ard_model_pkg::model_line_t  line;
    int unsigned first;
    int unsigned width;
    int arx;
    if (ard_tb_cfg_pkg::TB_IS_DDR5) return predict_line5(la);
    void'(ddr.peek(la, raw));
    foreach (rd_faults[k]) begin
      first = rd_faults[k].is_device ? rd_faults[k].index * ard_tb_cfg_pkg::TB_DEV_W :
          rd_faults[k].index;
      width = rd_faults[k].is_device ? ard_tb_cfg_pkg::TB_DEV_W : 1;
      for (int unsigned pin = first; pin < first + width; pin++) begin
        for (int beat = 0; beat < 8; beat++) begin
          raw[beat*ard_tb_cfg_pkg::TB_NUM_PINS+pin] ^= rd_faults[k].pattern[beat];
        end
      end
    end
    burst = '0;
    burst[ard_tb_cfg_pkg::TB_NUM_PINS*8-1:0] = raw;
    return ard_model_pkg::ard_model_decode(burst, la, line, arx);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_errors_printed) $display("ERROR: SCOREBOARD: %s", msg);
  endfunction

  // Line address and byte offset of the first byte lane of beat i of t.
  static function bit beat_line(ard_axi_txn t, int unsigned i, output int line, output int offs);
    bit [39:0] a;
    int        la;
    bit        ok;
    a = t.beat_addr(i) & ~40'(STRB_W - 1);
    ok = (ard_model_pkg::ard_model_map(longint'(a), la) != 0);
    line = la;
    offs = int'(a % 40'(LINE_BYTES));
    return ok;
  endfunction

  static function bit [STRB_W-1:0] parity_of(bit [DATA_W-1:0] d);
    bit [STRB_W-1:0] p;
    for (int b = 0; b < STRB_W; b++) p[b] = ^d[b*8+:8];
    return p;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Writes
  // -------------------------------------------------------------------------------------------
  virtual function void on_aw(int unsigned port, ard_axi_txn t);
    ard_sb_rec r;
    int        line;
    int        offs;
    r = new(t);
    r.at_risk = (wr_at_risk > 0);
    r.h = ard_model_pkg::ard_model_wr_begin(longint'($time));
    r.mapped = beat_line(t, 0, line, offs);
    classify_txn(port, r);
    if (r.mapped && !r.proto && !r.denied) begin
      for (int unsigned i = 0; i < t.num_beats(); i++) begin
        void'(beat_line(t, i, line, offs));
        ard_model_pkg::ard_model_wr_touch(r.h, line);
      end
    end
    wr_pend[port].push_back(r);
    n_wr++;
  endfunction

  virtual function void on_w(int unsigned port, ard_axi_txn t, int unsigned beat,
                             bit [DATA_W-1:0] data, bit [STRB_W-1:0] strb, bit [STRB_W-1:0] par);
    ard_sb_rec r;
    int        line;
    int        offs;
    bit [STRB_W-1:0] bad;
    r = null;
    foreach (wr_pend[port][k]) begin
      if (wr_pend[port][k].t == t) begin
        r = wr_pend[port][k];
        break;
      end
    end
    if (r == null) begin
      fail($sformatf("port %0d: W beat for a write that is not outstanding", port));
      return;
    end
    r.beats++;
    if (!r.mapped || r.proto || r.denied) return;
    void'(beat_line(t, beat, line, offs));
    bad = (par ^ parity_of(data)) & strb;
    if (inj_wpar_skip[port] == 0) bad = '1;
    if (inj_wpar_skip[port] >= 0) inj_wpar_skip[port]--;
    if (bad != '0) begin
      r.wpar = 1'b1;
      r.wpar_lines.push_back(line);
    end
    for (int unsigned b = 0; b < STRB_W; b++) begin
      if (strb[b] && r.excl) begin
        r.xb_line.push_back(line);
        r.xb_offs.push_back(offs + int'(b));
        r.xb_val.push_back(int'(data[b*8+:8]));
      end else if (strb[b]) begin
        ard_model_pkg::ard_model_wr_byte(r.h, line, offs + int'(b), int'(data[b*8+:8]));
        if (r.at_risk) begin
          if (!risk_val.exists(line)) n_wr_risk_lines++;
          risk_val[line][offs+int'(b)] = data[b*8+:8];
        end else if (risk_val.exists(line)) begin
          risk_val.delete(line);
        end
      end
    end
  endfunction

  virtual function void on_b(int unsigned port, bit [15:0] id, bit [1:0] resp);
    ard_sb_rec r;
    int        xpred;
    int        idx;
    bit        ok;
    int        line;
    int        offs;
    int        fs;
    idx = -1;
    foreach (wr_pend[port][k]) begin
      if (wr_pend[port][k].t.id == id) begin
        idx = k;
        break;
      end
    end
    n_b_by_resp[resp]++;
    if (idx < 0) begin
      fail($sformatf("port %0d: B id=%0h with no write outstanding on that ID", port, id));
      return;
    end
    r = wr_pend[port][idx];
    wr_pend[port].delete(idx);
    if (r.beats < r.t.num_beats()) begin
      fail($sformatf(
           "port %0d: B before the last W beat (%0d of %0d) of %s",
           port,
           r.beats,
           r.t.num_beats(),
           r.t.sprint()
           ));
    end
    fs = fs_class(r);
    xpred = -1;
    if (fs == ard_model_pkg::MODEL_FS_SLVERR) ok = (resp == 2'b10);
    else if (r.proto) ok = (resp == 2'b10);
    else if (!r.mapped) ok = (resp == 2'b11) || (r.addr_par && resp == 2'b10);
    else if (r.denied) ok = (resp == (sec_decerr ? 2'b11 : 2'b10));
    else if (r.addr_par || r.wpar) ok = (resp == 2'b10);
    else if (r.excl) begin
      xpred = ard_model_pkg::ard_model_excl_write(
          int'(port),
          int'(r.t.id),
          longint'(r.t.addr),
          int'(r.t.size),
          int'(r.t.len),
          r.h,
          r.t_addr,
          longint'($time)
      );
      n_excl_pred[xpred]++;
      case (xpred)
        ard_model_pkg::MODEL_EXCL_FAIL: ok = (resp == 2'b00);
        ard_model_pkg::MODEL_EXCL_PASS: ok = (resp == 2'b01);
        default: ok = (resp == 2'b00) || (resp == 2'b01);
      endcase
    end else ok = (resp == 2'b00);
    // The fail-safe may answer SLVERR in place of any response the model allows (an exclusive
    // write whose B waited for the monitor's answer included; a denied one too, whatever error
    // the filter is programmed to give).
    if (fs != ard_model_pkg::MODEL_FS_NORMAL && resp == 2'b10 && !r.addr_par && !r.wpar) begin
      ok = 1'b1;
      r.fs_err = 1'b1;
      n_fs_answered++;
      if (fs == ard_model_pkg::MODEL_FS_SLVERR) n_fs_only++;
    end
    if (r.t.lock && r.proto) n_excl_resp[2]++;
    else if (r.excl && resp == 2'b01) n_excl_resp[1]++;
    else if (r.excl) n_excl_resp[0]++;
    // An exclusive write's bytes are written with EXOKAY only (with a W parity error, SLVERR,
    // it is not known whether it passed: its bytes may or may not be written; nor when the
    // fail-safe answered it: its lines may have been granted before the fatal fault).
    if (r.excl && (resp == 2'b01 || r.wpar || r.fs_err)) begin
      foreach (r.xb_line[k]) begin
        ard_model_pkg::ard_model_wr_byte(r.h, r.xb_line[k], r.xb_offs[k], r.xb_val[k]);
      end
    end
    if (r.excl && r.wpar) ok = ok && (resp == 2'b10);
    if (!ok) begin
      fail($sformatf(
           "port %0d: BRESP=%0d for %s (mapped=%0b addr_par_err=%0b w_par_err=%0b excl=%0b/%0d)",
           port,
           resp,
           r.t.sprint(),
           r.mapped,
           r.addr_par,
           r.wpar,
           r.excl,
           xpred
           ));
    end
    if (r.mapped && !r.proto && !r.denied) begin
      if (r.addr_par) begin
        for (int unsigned i = 0; i < r.t.num_beats(); i++) begin
          void'(beat_line(r.t, i, line, offs));
          ard_model_pkg::ard_model_wr_poison(r.h, line);
        end
      end
      foreach (r.wpar_lines[k]) ard_model_pkg::ard_model_wr_poison(r.h, r.wpar_lines[k]);
    end
    // A write at risk may have missed its line: the old values stay candidates; so may a write
    // that the fail-safe answered.
    ard_model_pkg::ard_model_wr_end(r.h, longint'($time),
                                    int'(ok && !r.at_risk && !(r.excl && r.wpar) && !r.fs_err));
  endfunction

  // -------------------------------------------------------------------------------------------
  // Reads
  // -------------------------------------------------------------------------------------------
  virtual function void on_ar(int unsigned port, ard_axi_txn t);
    ard_sb_rec r;
    int        line;
    int        offs;
    r = new(t);
    r.mapped = beat_line(t, 0, line, offs);
    classify_txn(port, r);
    r.slverr_ok = (fault_window > 0);
    if (pred_en && r.mapped && (ddr != null || ddr5 != null) && !t.corrupt_addr_par) begin
      r.pred_persistent = pred_persistent;
      for (int unsigned i = 0; i < t.num_beats(); i++) begin
        void'(beat_line(t, i, line, offs));
        if (!r.pred_cls.exists(line)) begin
          r.pred_cls[line] = predict_line(line);
          if (r.pred_cls[line] >= 0 && r.pred_cls[line] < 5) n_pred[r.pred_cls[line]]++;
          if (cov != null) cov.sample_ecc(r.pred_cls[line], cov_src, cov_shape, num_marks());
        end
      end
    end
    rd_pend[port].push_back(r);
    n_rd++;
  endfunction

  virtual function void on_r(int unsigned port, bit [15:0] id, bit [DATA_W-1:0] data,
                             bit [STRB_W-1:0] par, bit [1:0] resp, bit last);
    ard_sb_rec       r;
    int              idx;
    int unsigned     beat;
    bit [STRB_W-1:0] lanes;
    int              line;
    int              offs;
    int              flags;
    bit              all_match;
    bit              err_ok;
    int              bad_lane;
    int              exp_val;
    int              fs;
    n_r_beats++;
    n_r_by_resp[resp]++;
    r = r_active[port];
    if (r != null && r.t.id != id) begin
      fail($sformatf("port %0d: R id=%0h interleaved into the burst of %s", port, id, r.t.sprint()
           ));
      r = null;
    end
    if (r == null) begin
      idx = -1;
      foreach (rd_pend[port][k]) begin
        if (rd_pend[port][k].t.id == id && rd_pend[port][k].beats == 0) begin
          idx = k;
          break;
        end
      end
      if (idx < 0) begin
        fail($sformatf("port %0d: R id=%0h with no read outstanding on that ID", port, id));
        return;
      end
      r = rd_pend[port][idx];
      r_active[port] = r;
    end
    beat = r.beats;
    r.beats++;
    if (par != parity_of(data)) begin
      fail($sformatf(
           "port %0d: RDATA parity %h, expected %h, beat %0d of %s",
           port,
           par,
           parity_of(
               data
           ),
           beat,
           r.t.sprint()
           ));
    end
    if (last != (beat == r.t.num_beats() - 1)) begin
      fail($sformatf("port %0d: RLAST=%0b on beat %0d of %s", port, last, beat, r.t.sprint()));
    end
    // Fail-safe: SLVERR where the model requires it, accepted where it allows it.
    fs = fs_class(r);
    if (fs != ard_model_pkg::MODEL_FS_NORMAL && resp == 2'b10 && !r.fs_err) begin
      r.fs_err = 1'b1;
      n_fs_answered++;
      if (fs == ard_model_pkg::MODEL_FS_SLVERR) n_fs_only++;
    end
    if (fs == ard_model_pkg::MODEL_FS_SLVERR && resp != 2'b10) begin
      fail($sformatf(
           "port %0d: RRESP=%0d after the fail-safe's drain, beat %0d of %s",
           port,
           resp,
           beat,
           r.t.sprint()
           ));
    end
    if (last || r.beats >= r.t.num_beats()) begin
      foreach (rd_pend[port][k]) begin
        if (rd_pend[port][k] == r) begin
          rd_pend[port].delete(k);
          break;
        end
      end
      r_active[port] = null;
    end
    if (beat >= r.t.num_beats()) return;
    if (fs != ard_model_pkg::MODEL_FS_NORMAL && resp == 2'b10) return;
    if (fs == ard_model_pkg::MODEL_FS_EITHER && !r.mapped && resp == 2'b11) return;
    if (r.proto && !r.addr_par) begin
      if (resp != 2'b10) begin
        fail($sformatf(
             "port %0d: RRESP=%0d for an illegal exclusive read, %s", port, resp, r.t.sprint()));
      end
      return;
    end
    if (r.denied) begin
      if (resp != (sec_decerr ? 2'b11 : 2'b10) || data != '0) begin
        fail($sformatf(
             "port %0d: RRESP=%0d data %0h for a denied read, %s", port, resp, data, r.t.sprint()));
      end
      return;
    end
    if (r.excl && r.mapped && !r.addr_par && (last || r.beats >= r.t.num_beats())) begin
      n_excl_rd++;
      ard_model_pkg::ard_model_excl_read(int'(port), int'(r.t.id), longint'(r.t.addr),
                                         int'(r.t.size), int'(r.t.len), r.t_addr, longint'($time));
    end
    // An exclusive read's clean beats are EXOKAY, every other read's OKAY.
    if (r.excl && resp == 2'b01) resp = 2'b00;
    else if (r.excl && resp == 2'b00) resp = 2'b01;
    if (!r.mapped) begin
      if (!(resp == 2'b11 || (r.addr_par && resp == 2'b10))) begin
        fail($sformatf("port %0d: RRESP=%0d outside the mapped window, %s", port, resp, r.t.sprint()
             ));
      end
      return;
    end
    if (r.addr_par) begin
      if (resp != 2'b10) begin
        fail($sformatf("port %0d: RRESP=%0d for an AR parity error, %s", port, resp, r.t.sprint()));
      end
      return;
    end
    lanes = r.t.beat_lanes(beat);
    void'(beat_line(r.t, beat, line, offs));
    all_match = 1'b1;
    err_ok = r.slverr_ok || (fault_window > 0);
    if (r.pred_cls.exists(line) && r.pred_cls[line] >= ard_model_pkg::MODEL_ERR_ADDR) err_ok = 1'b1;
    bad_lane = -1;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      if (!lanes[b]) continue;
      n_bytes_checked++;
      if (ard_model_pkg::ard_model_check_byte(
              line, offs + int'(b), int'(data[b*8+:8]), r.t_addr, longint'($time), flags
          ) == 0) begin
        if (all_match) bad_lane = int'(b);
        all_match = 1'b0;
      end
      if ((flags & ard_model_pkg::FLAG_ERR_OK) != 0) err_ok = 1'b1;
    end
    case (resp)
      2'b00: begin
        if (!all_match) begin
          exp_val = ard_model_pkg::ard_model_expect_byte(line, offs + bad_lane, r.t_addr,
                                                         longint'($time));
          fail({
               $sformatf(
                   "port %0d: OKAY with wrong data: beat %0d lane %0d ", port, beat, bad_lane
               ),
               $sformatf(
                   "line %08h byte %0d read %02h expected %0h (%s)",
                   line,
                   offs + bad_lane,
                   data[bad_lane*8+:8],
                   exp_val,
                   r.t.sprint()
               )
               });
          if (errors <= max_errors_printed) begin
            $display("  read: AR at %0t, checked at %0t", r.t_addr, $time);
            ard_model_pkg::ard_model_dump_byte(line, offs + bad_lane);
          end
        end
      end
      2'b10: begin
        if (!err_ok) begin
          fail($sformatf(
               "port %0d: SLVERR on a clean line %08h, beat %0d of %s",
               port,
               line,
               beat,
               r.t.sprint()
               ));
        end else if (r.slverr_ok || fault_window > 0) begin
          n_err_accepted++;
        end
      end
      default: begin
        fail($sformatf(
             "port %0d: RRESP=%0d (%s) inside the mapped window, %s",
             port,
             resp,
             r.excl ? "EXOKAY and OKAY swapped for an exclusive read" : "as received",
             r.t.sprint()
             ));
      end
    endcase
    if (r.pred_cls.exists(line)) check_pred(port, r, line, beat, resp);
    if (resp == 2'b00) line_okay[line] = line_okay.exists(line) ? line_okay[line] + 1 : 1;
    if (resp == 2'b10) line_slverr[line] = line_slverr.exists(line) ? line_slverr[line] + 1 : 1;
    if (resp == 2'b00 && risk_val.exists(line)) check_risk(line, offs, lanes, data);
  endfunction

  // The response of one beat against the class the model predicted for its line.
  function void check_pred(int unsigned port, ard_sb_rec r, int line, int unsigned beat,
                           bit [1:0] resp);
    int  c;
    bit  ok;
    c = r.pred_cls[line];
    n_pred_checked++;
    case (c)
      ard_model_pkg::MODEL_ERR_NONE, ard_model_pkg::MODEL_ERR_CE: ok = (resp == 2'b00);
      ard_model_pkg::MODEL_ERR_POISON: ok = (resp == 2'b10);
      default: ok = (resp == 2'b10) || !r.pred_persistent;
    endcase
    if (!ok) begin
      fail($sformatf(
           "port %0d: RRESP=%0d where the model predicts class %0d (line %08h, beat %0d of %s)",
           port,
           resp,
           c,
           line,
           beat,
           r.t.sprint()
           ));
    end
  endfunction

  // OKAY read of a line written by an at-risk write: stale data is a write escape.
  function void check_risk(int line, int offs, bit [STRB_W-1:0] lanes, bit [DATA_W-1:0] data);
    bit stale;
    stale = 1'b0;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      if (lanes[b] && risk_val[line].exists(
              offs + int'(b)
          ) && risk_val[line][offs+int'(b)] != data[b*8+:8]) begin
        stale = 1'b1;
      end
    end
    if (stale) begin
      // Counted once: the line's old value is accepted from now on like any other candidate.
      risk_val.delete(line);
      n_wr_escapes++;
      $display("SCOREBOARD: write escape: line %08h read OKAY with data older than its last write",
               line);
    end
  endfunction

  // A port reset drops its transactions; writes in flight may or may not have been stored.
  virtual function void on_reset(int unsigned port);
    wr_pend[port].delete();
    rd_pend[port].delete();
    r_active[port] = null;
    ard_model_pkg::ard_model_abandon_open(longint'($time));
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    for (int p = 0; p < NP; p++) n += wr_pend[p].size() + rd_pend[p].size();
    return n;
  endfunction

  // End of test: nothing may still wait for its response.
  function void check_drained();
    for (int p = 0; p < NP; p++) begin
      if (wr_pend[p].size() != 0) begin
        fail($sformatf(
             "port %0d: %0d writes without B, first %s",
             p,
             wr_pend[p].size(),
             wr_pend[p][0].t.sprint()
             ));
      end
      if (rd_pend[p].size() != 0) begin
        fail($sformatf(
             "port %0d: %0d reads without RLAST, first %s",
             p,
             rd_pend[p].size(),
             rd_pend[p][0].t.sprint()
             ));
      end
    end
  endfunction

  function void report();
    $display("SCOREBOARD: %0d writes, %0d reads, %0d R beats, %0d bytes checked", n_wr, n_rd,
             n_r_beats, n_bytes_checked);
    $display("SCOREBOARD: B OKAY/SLVERR/DECERR %0d/%0d/%0d, R OKAY/SLVERR/DECERR %0d/%0d/%0d",
             n_b_by_resp[0], n_b_by_resp[2], n_b_by_resp[3], n_r_by_resp[0], n_r_by_resp[2],
             n_r_by_resp[3]);
    $display("SCOREBOARD: error responses under injected faults %0d, errors %0d", n_err_accepted,
             errors);
    $display("SCOREBOARD: predicted lines CLEAN/CE/ADDR/POISON/UE %0d/%0d/%0d/%0d/%0d, %0d beats",
             n_pred[0], n_pred[1], n_pred[2], n_pred[3], n_pred[4], n_pred_checked);
    $display("SCOREBOARD: write escapes %0d (reads of %0d lines written under a CA error)",
             n_wr_escapes, n_wr_risk_lines);
    if (n_fs_answered != 0) begin
      $display("SCOREBOARD: fail-safe: %0d transactions answered SLVERR, %0d after the drain",
               n_fs_answered, n_fs_only);
    end
    // Two calls with literal formats: Verilator prints a concatenated format as a number.
    $write("SCOREBOARD: exclusive reads %0d, writes OKAY/EXOKAY/illegal %0d/%0d/%0d, ", n_excl_rd,
           n_excl_resp[0], n_excl_resp[1], n_excl_resp[2]);
    $display("predicted fail/pass/either %0d/%0d/%0d, denied %0d", n_excl_pred[0], n_excl_pred[1],
             n_excl_pred[2], n_denied);
  endfunction

endclass
