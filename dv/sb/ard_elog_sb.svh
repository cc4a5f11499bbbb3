// ard_elog_sb: error-log scoreboard. Predicts the record that the error log (ELOG_FIRST_* /
// ELOG_LAST_*, doc/registers.rst "Error log") keeps for an error the test injected, and
// compares it with the record read over APB.
// Decoder classes (CE, ADDR, POISON, UE): the C++ model decodes the burst the device model holds
// for the line (with the announced read faults applied by the caller and the model's marks):
// class, expected and reconstructed address, syndromes, corrected code positions and their
// lowest one, device of the located errors (CE), mark used; the test gives the source, port,
// retry number and last flag. Other classes: class, source 3 (not a decoded line), and the
// device (class 12) or port (class 8). Fields that the specification leaves open are not
// compared: the device of ADDR, POISON and UE records, the positions of UE records, the reorder
// slot and read-queue entry.
class ard_elog_sb;

  localparam int unsigned NUM_PINS = ard_tb_cfg_pkg::TB_NUM_PINS;

  localparam bit [11:0] FIRST_BASE = 12'h820;  // ADDR, SYN0, SYN1, INFO
  localparam bit [11:0] FIRST_BASE2 = 12'h848;  // ADDR_RX, POS0..2, TIME, SRC
  localparam bit [11:0] LAST_BASE = 12'h830;
  localparam bit [11:0] LAST_BASE2 = 12'h860;
  localparam bit [11:0] OVERFLOW = 12'h840;

  // Record classes and sources (ELOG_*_INFO).
  localparam int LOG_CE = 1;
  localparam int LOG_ADDR = 2;
  localparam int LOG_POISON = 3;
  localparam int LOG_UE = 4;
  localparam int LOG_WBUF_CE = 5;
  localparam int LOG_WBUF_UE = 6;
  localparam int LOG_ENC_PAR = 7;
  localparam int LOG_PORT_PAR = 8;
  localparam int LOG_DEV_MARK = 12;
  localparam int SRC_PORT = 0;
  localparam int SRC_RMW = 1;
  localparam int SRC_SCRUB = 2;
  localparam int SRC_OTHER = 3;

  typedef struct {
    bit          valid;
    int          cls;
    int          src;
    int          port;
    int          dev;
    bit          dev_valid;
    bit          last;
    bit          mark_used;
    int          low_pos;
    int          retry;
    bit [31:0]   addr;
    bit [31:0]   addr_rx;
    bit [63:0]   syn;
    bit [95:0]   pos;
    bit [31:0]   time_stamp;
    bit [31:0]   src_reg;
    // Prediction only: which fields are compared.
    bit          chk_dec;      // address, syndromes
    bit          chk_pos;      // positions and the lowest one
    bit          chk_dev;      // device and device valid
    bit          chk_port;
  } rec_t;

  ard_apb_driver apb;
  int unsigned   errors;
  int unsigned   n_compared;

  function new(ard_apb_driver apb_drv);
    apb = apb_drv;
    errors = 0;
    n_compared = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR: ELOG SCOREBOARD: %s", msg);
  endfunction

  task rd(bit [11:0] a, output bit [31:0] d);
    bit e;
    apb.read(a, d, e);
    if (e) fail($sformatf("PSLVERR on a read of %03h", a));
  endtask

  // The record as software reads it.
  task read_rec(bit first, output rec_t r);
    bit [11:0] b;
    bit [11:0] b2;
    bit [31:0] d;
    b  = first ? FIRST_BASE : LAST_BASE;
    b2 = first ? FIRST_BASE2 : LAST_BASE2;
    r = '{default: '0};
    rd(b + 12'h0, r.addr);
    rd(b + 12'h4, d);
    r.syn[31:0] = d;
    rd(b + 12'h8, d);
    r.syn[63:32] = d;
    rd(b + 12'hC, d);
    r.cls       = int'(d[3:0]);
    r.src       = int'(d[5:4]);
    r.port      = int'(d[7:6]);
    r.dev       = int'(d[12:8]);
    r.dev_valid = d[13];
    r.last      = d[14];
    r.mark_used = d[15];
    r.low_pos   = int'(d[22:16]);
    r.retry     = int'(d[27:24]);
    r.valid     = d[31];
    rd(b2 + 12'h0, r.addr_rx);
    rd(b2 + 12'h4, d);
    r.pos[31:0] = d;
    rd(b2 + 12'h8, d);
    r.pos[63:32] = d;
    rd(b2 + 12'hC, d);
    r.pos[95:64] = {20'h0, d[11:0]};
    rd(b2 + 12'h10, r.time_stamp);
    rd(b2 + 12'h14, r.src_reg);
  endtask

  task read_overflow(output bit [31:0] n);
    rd(OVERFLOW, n);
  endtask

  // Decoder record of line la as stored in the device model, with the faults flipped in by the
  // caller (raw is the burst the decoder receives).
  function rec_t predict_dec(logic [8*NUM_PINS-1:0] raw, bit [31:0] la, int src, int port,
                             int retry, bit last, bit marks_on);
    ard_model_pkg::model_burst_t burst;
    rec_t r;
    int arx;
    int dev;
    int nloc;
    bit [95:0] pos;
    bit [63:0] syn;
    r = '{default: '0};
    burst = '0;
    burst[8*NUM_PINS-1:0] = raw;
    r.cls = ard_model_pkg::ard_model_decode_rec(burst, int'(la), arx, dev, pos, syn, nloc);
    r.valid = 1'b1;
    r.src = src;
    r.port = port;
    r.retry = retry;
    r.last = last;
    r.mark_used = marks_on;
    r.addr = la;
    r.addr_rx = 32'(arx);
    r.syn = syn;
    r.pos = pos;
    r.low_pos = 0;
    for (int p = 95; p >= 0; p--) if (pos[p]) r.low_pos = p;
    r.chk_dec = 1'b1;
    r.chk_pos = (r.cls != LOG_UE);
    r.chk_dev = (r.cls == LOG_CE) && (dev >= 0);
    r.dev = dev;
    r.dev_valid = (dev >= 0);
    r.chk_port = (src == SRC_PORT);
    return r;
  endfunction

  // Record of an error that is not a decoded line.
  function rec_t predict_other(int cls, int dev = -1, int port = -1);
    rec_t r;
    r = '{default: '0};
    r.valid = 1'b1;
    r.cls = cls;
    r.src = SRC_OTHER;
    r.chk_dev = (dev >= 0);
    r.dev = dev;
    r.dev_valid = (dev >= 0);
    r.chk_port = (port >= 0);
    r.port = port;
    return r;
  endfunction

  function string sprint(rec_t r);
    return $sformatf(
        {
          "valid %0b class %0d src %0d port %0d dev %0d/%0b last %0b mark %0b retry %0d low %0d",
          " addr %08h rx %08h syn %016h pos %019h"
        },
        r.valid,
        r.cls,
        r.src,
        r.port,
        r.dev,
        r.dev_valid,
        r.last,
        r.mark_used,
        r.retry,
        r.low_pos,
        r.addr,
        r.addr_rx,
        r.syn,
        r.pos[75:0]
    );
  endfunction

  // Compares a record read over APB with the prediction; returns 1 when they agree.
  function bit compare(rec_t exp, rec_t got, string what);
    string m;
    m = "";
    n_compared++;
    if (got.valid != exp.valid) m = {m, " valid"};
    if (got.cls != exp.cls) m = {m, " class"};
    if (got.src != exp.src) m = {m, " source"};
    if (exp.chk_port && got.port != exp.port) m = {m, " port"};
    if (exp.chk_dev && (got.dev != exp.dev || !got.dev_valid)) m = {m, " device"};
    if (exp.chk_dec) begin
      if (got.addr != exp.addr) m = {m, " address"};
      if (got.addr_rx != exp.addr_rx) m = {m, " received-address"};
      if (got.syn != exp.syn) m = {m, " syndromes"};
      if (got.retry != exp.retry) m = {m, " retry"};
      if (got.last != exp.last) m = {m, " last"};
      if (got.mark_used != exp.mark_used) m = {m, " mark-used"};
    end
    if (exp.chk_pos) begin
      if (got.pos[75:0] != exp.pos[75:0]) m = {m, " positions"};
      if (got.low_pos != exp.low_pos) m = {m, " lowest-position"};
    end
    if (m != "") begin
      fail($sformatf("%s: fields differ:%s", what, m));
      $display("  expected %s", sprint(exp));
      $display("  read     %s", sprint(got));
      return 1'b0;
    end
    $display("ELOG: %s: %s", what, sprint(got));
    return 1'b1;
  endfunction

  task check(bit first, rec_t exp, string what);
    rec_t got;
    read_rec(first, got);
    void'(compare(exp, got, {what, first ? " (first record)" : " (latest record)"}));
  endtask

  // Both records empty and the overflow count zero (after ELOG_CTRL[0]).
  task check_empty(string what);
    rec_t got;
    bit [31:0] n;
    for (int f = 0; f < 2; f++) begin
      read_rec(f[0], got);
      if (got.valid || got.cls != 0 || got.addr != 0 || got.syn != 0 || got.pos != 0)
        fail($sformatf("%s: %s record not empty: %s", what, f ? "first" : "latest", sprint(got)));
    end
    read_overflow(n);
    if (n != 0) fail($sformatf("%s: ELOG_OVERFLOW = %0d, expected 0", what, n));
  endtask

endclass
