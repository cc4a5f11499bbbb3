// ard_model: C++ transaction model of Arbor-DDRC for the testbench (reached over DPI-C).
// - Address map: AXI byte address to line address by per-bit selection, bank-group and rank
//   XOR hashing with row-bit masks, and the mapped window (outside it: DECERR).
// - RS codec over GF(2^8) (x^8+x^4+x^3+x^2+1, roots alpha^1..alpha^8), shortened systematic
//   RS(NUM_PINS + 4, NUM_PINS - 4) with the line address folded in at the four positions above
//   the data pins: encoder, syndromes, and the decoder of the block's correction policy:
//   errors-and-erasures Berlekamp-Massey (marked devices as erasures), Chien search over the
//   positions of the shortened code, Forney error values, then the classification CLEAN / CE /
//   ADDR / POISON / UE with the corrected line and the reconstructed received address.
// - DDR5 codeword (server-ddr5): the two codewords of a BL16 line of one subchannel with the
//   half index and the subchannel folded in, the line's class the worse of the two, and the
//   subchannel of a line index (select bit with XOR hashing); checked against galois vectors.
// - Memory contents at line granularity, as the set of values that each byte may hold: every
//   write is a record with its address-handshake and response times; a record whose value may
//   be the latest one for a read (no other write certainly ordered between it and the read) is
//   a candidate. Poisoned and unknown line states are candidates too.
// - Device marking policy: per (rank, device) CE counters with their threshold, the marked
//   devices, and the margin rule of the architecture page ("Errors and faults"): a mark set that
//   erases all 8 check symbols is taken only with software's enable.
// - Exclusive accesses (the AXI exclusive-access rules and the controller's monitor): the
//   answer of an exclusive write from the handshake times of its exclusive read, of itself and
//   of every write of the lines in between: EXOKAY when no write can have been ordered between
//   the read and the write, OKAY when one certainly was (or no matching read exists), either
//   when the order is not known from the AXI side.
#ifndef ARD_MODEL_H
#define ARD_MODEL_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace ard {

// GF(2^8) with primitive polynomial 0x11D.
class Gf256 {
 public:
  Gf256();
  uint8_t mul(uint8_t a, uint8_t b) const;
  uint8_t pow_alpha(int e) const;  // alpha^e, any integer e
  uint8_t inv(uint8_t a) const;
 private:
  uint8_t exp_[512];
  int log_[256];
};

// Error classes, numbered as ard_pkg::err_class_e.
enum ErrClass { ERR_NONE = 0, ERR_CE = 1, ERR_ADDR = 2, ERR_POISON = 3, ERR_UE = 4 };

// Result of decoding one received word.
struct DecResult {
  int cls = ERR_NONE;
  std::map<int, uint8_t> corr;   // position -> nonzero correction value (empty for UE)
  int err_dev = -1;              // CE: device of the located errors; with none located, the
                                 // first marked device whose symbols changed
  uint32_t addr_rx = 0;          // reconstructed received address (ADDR, POISON), else expected
  int num_located = 0;           // located errors outside the erasures
};

class RsCodec {
 public:
  static const int NUM_CHECK = 8;
  static const int NUM_ADDR = 4;
  RsCodec();
  void configure(int num_dq, int dev_w = 4);
  int num_dq() const { return num_dq_; }
  int dev_w() const { return dev_w_; }
  int num_dev() const { return num_pins() / dev_w_; }
  // Code positions of device d, and the device of a position (-1 for an address position).
  std::vector<int> device_positions(int d) const;
  int device_of(int pos) const;
  int num_pins() const { return num_dq_ + NUM_CHECK; }
  int code_n() const { return num_pins() + NUM_ADDR; }
  // Codeword symbols (index = position) of a line with its address folded in.
  std::vector<uint8_t> encode_symbols(const std::vector<uint8_t>& line, uint32_t fold) const;
  // Remainder of m(x) x^8 mod g(x), m given highest position first.
  std::vector<uint8_t> remainder(const std::vector<uint8_t>& msg_high_first) const;
  std::vector<uint8_t> syndromes(const std::vector<uint8_t>& sym) const;
  // Burst (beat-major bits, beat * NUM_PINS + pin) to and from code symbols.
  std::vector<uint8_t> burst_to_symbols(const std::vector<uint8_t>& burst_bits,
                                        uint32_t fold) const;
  std::vector<uint8_t> symbols_to_burst(const std::vector<uint8_t>& sym) const;
  // The marks the decoder applies from a dev_mark_t value: mark k when valid and naming a
  // device of the channel; at x8 only mark 0; mark 1 not when it names mark 0's device.
  std::vector<int> applied_marks(int valid, int dev0, int dev1) const;
  // Class of a received burst read at line address addr with the marked devices `marks`.
  int classify(const std::vector<uint8_t>& burst_bits, uint32_t addr, bool fold_en,
               const std::vector<int>& marks = std::vector<int>()) const;
  // Errors-and-erasures decoding and classification of a received word (symbols by position,
  // the expected address folded in) with the marked devices' positions as erasures.
  DecResult decode_word(const std::vector<uint8_t>& sym, uint32_t addr,
                        const std::vector<int>& marks) const;
  // The same from the syndromes S_1..S_8 of the word (what the decoder receives).
  DecResult decode_syndromes(const std::vector<uint8_t>& syn, uint32_t addr,
                             const std::vector<int>& marks) const;
  const Gf256& gf() const { return gf_; }
  const std::vector<uint8_t>& generator() const { return gen_; }
 private:
  // Errata values by position of a word with syndromes syn (S_1..S_8) and the erasure
  // positions; false on a decoder failure (locator degree beyond 8 - f over 2, roots in the
  // shortened code other than its degree (the degree of the polynomial, highest nonzero
  // coefficient), a zero value at a located position).
  bool solve(const std::vector<uint8_t>& syn, const std::vector<int>& erasures,
             std::map<int, uint8_t>* values) const;
  Gf256 gf_;
  std::vector<uint8_t> gen_;  // g[0..8], g[8] = 1
  int num_dq_;
  int dev_w_;
};

// DDR5 codeword (server-ddr5): a 64-byte line is one BL16 burst of a 40-bit subchannel of x4
// devices and carries two codewords of the 32-data-pin code (half 0 = beats 0-7, line bytes
// 0..31; half 1 = beats 8-15, bytes 32..63), each with the line address folded in with the
// half index in bit 31 (subchannel in bit 30), complemented for a poisoned line. The class of
// a line is the worse of its codewords' (CLEAN < CE < POISON < ADDR < UE). The subchannel of a
// line is bit `subch_sel` of its line index XOR the parity of the index bits in `subch_xor`
// (default: bit 0, no hashing, so sequential lines alternate).
class Ddr5Codec {
 public:
  static const int HALVES = 2;
  static const int HALF_BYTES = 32;
  static const int HALF_BIT = 31;
  static const int SUBCH_BIT = 30;
  struct LineResult {
    DecResult half[HALVES];
    int cls = ERR_NONE;   // the worse of the two
    int worse = 0;        // the half with the worse class (0 on a tie)
  };
  Ddr5Codec();
  static uint32_t fold(uint32_t line_addr, int half, bool poison);
  static int rank(int cls);
  // Check symbols CB0..CB7 of half h of a line (64 bytes).
  std::vector<uint8_t> encode_half(const std::vector<uint8_t>& line, int h, uint32_t addr,
                                   bool poison, bool fold_en) const;
  // Symbols by position of received half h (its 32 data bytes, check symbols CB0..CB7) with
  // the expected address folded in (zero when fold_en is false).
  std::vector<uint8_t> received_half(const std::vector<uint8_t>& line, int h,
                                     const std::vector<uint8_t>& check, uint32_t addr,
                                     bool fold_en) const;
  // Decoding of both halves and the line's class; check[h] = CB0..CB7 of half h.
  LineResult decode(const std::vector<uint8_t>& line, const std::vector<uint8_t> check[HALVES],
                    uint32_t addr, bool fold_en, const std::vector<int>& marks) const;
  int subchannel(uint64_t line_index) const;
  const RsCodec& codec() const { return codec_; }
  int subch_sel;
  uint64_t subch_xor;
 private:
  RsCodec codec_;
};

// DDR5 address map (server-ddr5, doc/units/ddr5.rst, "Address map"): the line index is the AXI
// address above the 64-byte line offset. The subchannel is line-index bit `sel` XOR the parity
// of the line-index bits under `hash` (32 bits: index bits 31..0; default bit 0, no hashing).
// The other index bits, from bit 0 upward with bit `sel` taken out, give bank group (3), column
// C10..C4 (7), bank (2), rank (1) and row R16..R0 (17); higher bits are outside the map. Then
// the bank fields are hashed with the row: bank-group bit b ^= parity(row & bg_xor[b]), bank
// bit b ^= parity(row & ba_xor[b]), rank ^= parity(row & rank_xor) (defaults: the reset masks of
// the page). line_addr() packs the result in the layout of ddr5_line_addr_t (half bit 0).
struct Ddr5Map {
  static const int LINE_OFFS_W = 6;
  static const int INDEX_W = 1 + 3 + 7 + 2 + 1 + 17;  // mapped line-index bits
  struct Coord {
    int subch = 0;
    int rank = 0;
    int bg = 0;
    int ba = 0;
    uint32_t row = 0;
    int col = 0;       // C10..C4
    bool mapped = true;  // false: index bits above INDEX_W set
  };
  int sel = 0;
  uint32_t hash = 0;
  uint32_t bg_xor[3] = {0x0AAAAu, 0x15555u, 0x13333u};
  uint32_t ba_xor[2] = {0x15555u, 0x0AAAAu};
  uint32_t rank_xor = 0;
  Coord map(uint64_t axi_addr) const;
  uint32_t line_addr(uint64_t axi_addr) const;
};

struct AddrMap {
  int sel[31];
  uint32_t bg_xor[2];
  uint32_t rank_xor[2];
  uint32_t ba_xor[2];
  uint32_t win_base;
  uint32_t win_limit;
  int offs_w;
  AddrMap();
  bool map(uint64_t axi_addr, uint32_t* line_addr) const;
};

// Value kinds of a byte candidate.
enum { VAL_POISON = 256, VAL_UNKNOWN = 257, VAL_UNWRITTEN = 258 };

struct LineEffect {
  std::vector<int16_t> val;   // per byte: -1 not written by this write, else 0..255 (last)
  // Earlier values of bytes that one write stores more than once (FIXED bursts): a read that
  // overlaps the write may see any of them.
  std::map<int, std::vector<int16_t>> older;
  bool poison = false;        // the whole line is written poisoned
  bool maybe_poison = false;  // partial write over a line that may be bad: may be poisoned
  bool unknown = false;       // the write was cut by a reset: the line may hold anything
};

struct WriteRec {
  int64_t t_aw = 0;
  int64_t t_b = INT64_MAX;    // INT64_MAX while open
  bool open = true;
  bool abandoned = false;     // cut by a reset: never orders anything
  std::map<uint32_t, LineEffect> lines;
};

struct LineState {
  std::vector<int16_t> base;  // value before any recorded write (VAL_UNWRITTEN if none)
  bool base_live = true;      // base may still be the latest value
  std::vector<int> writes;    // write handles touching the line, in address-handshake order
};

// The error log's device marking (doc/units/scrub.rst, "Device CE counters and marks" and
// "Margin policy"; doc/registers.rst DEV_MARK, DEV_MARK_CTRL, DEV_MARK_MARGIN), written from the
// specification: a CE line counts in the counter of (rank, device) unless the device is marked;
// the count that reaches the threshold requests a mark; a mark set whose erasures use up the 8
// check symbols (two x4 devices, one x8 device) leaves no margin for detection and is applied
// only with the enable, otherwise the request is refused and recorded.
class MarkPolicy {
 public:
  enum Event { EV_NONE = 0, EV_MARKED = 1, EV_REFUSED = 2, EV_NO_FREE = 3 };
  void init(int num_dev, int dev_w, int num_ranks);
  void set_threshold(int t) { threshold_ = t; }
  void set_nomargin_en(bool en) { nomargin_en_ = en; }
  // One CE line whose corrected symbols lie in device dev, read at rank rank.
  int ce(int rank, int dev);
  // A DEV_MARK write of the whole bitmap; false: refused (marks unchanged).
  bool sw_write(uint32_t bits);
  void clear_counters();
  void clear_refused() { refused_ = false; refused_count_ = 0; }
  uint32_t bits() const { return bits_; }
  int max_marks() const { return 8 / dev_w_; }
  int num_marks() const;
  bool degraded() const { return num_marks() >= max_marks(); }
  int margin() const { return 8 - num_marks() * dev_w_; }
  int counter(int rank, int dev) const { return cnt_[rank * num_dev_ + dev]; }
  bool refused() const { return refused_; }
  int refused_dev() const { return refused_dev_; }
  int refused_rank() const { return refused_rank_; }
  int refused_count() const { return refused_count_; }
 private:
  int num_dev_ = 18;
  int dev_w_ = 4;
  int threshold_ = 0;
  bool nomargin_en_ = false;
  uint32_t bits_ = 0;
  std::vector<int> cnt_;
  bool refused_ = false;
  int refused_dev_ = 0;
  int refused_rank_ = 0;
  int refused_count_ = 0;
};

// An exclusive read as the monitor records it (the latest one of its port and ID).
struct ExclRead {
  uint64_t addr = 0;
  int size = 0;
  int len = 0;
  std::vector<uint32_t> lines;
  int64_t t_ar = 0;
  int64_t t_r = 0;         // its last R beat
};

// Answers of an exclusive write.
enum { EXCL_FAIL = 0, EXCL_PASS = 1, EXCL_EITHER = 2 };

class Model {
 public:
  Model();
  void init(int num_dq, int dev_w, int num_ranks);
  RsCodec codec;
  AddrMap amap;
  // server-ddr5 (init_ddr5): lines of 64 bytes (two codewords of the 32-pin code) mapped by
  // d5map; line addresses in the layout of ddr5_line_addr_t. The memory model, the byte
  // candidates and the exclusive monitor are the same for both protocols.
  bool ddr5 = false;
  Ddr5Map d5map;
  void init_ddr5(int num_ranks);
  // Line address of an AXI address under the protocol's map; false outside the map.
  bool map_line(uint64_t axi_addr, uint32_t* line_addr) const;
  bool fold_en = true;
  std::vector<int> marks;     // devices marked failed (erasures), as the decoder applies them
  MarkPolicy mark_policy;     // the error log's marking, predicted from the specification
  int line_bytes() const { return ddr5 ? 2 * Ddr5Codec::HALF_BYTES : codec.num_dq(); }
  // Memory.
  void preload(uint32_t line, const std::vector<uint8_t>& data);
  int wr_begin(int64_t t);
  void wr_touch(int h, uint32_t line);
  void wr_byte(int h, uint32_t line, int offs, int val);
  void wr_poison(int h, uint32_t line);
  // definite = 0: the write may or may not have taken effect (an unexpected response).
  void wr_end(int h, int64_t t, bool definite);
  void abandon_open(int64_t t);
  // Candidate values of a byte for a read whose address handshake was at t_ar, checked at
  // t_now (writes started up to t_now count, as AXI orders no read after a write).
  std::vector<int> candidates(uint32_t line, int offs, int64_t t_ar, int64_t t_now) const;
  const std::vector<uint32_t>& lines() const { return line_list_; }
  // Prints the history of one byte (every write record that touches it), for error messages.
  void dump_byte(uint32_t line, int offs) const;
  int num_lines() const { return static_cast<int>(mem_.size()); }
  // Fail-safe of the specification (architecture, "Errors and faults", any fatal fault): from
  // the fatal fault at t_fault, after the programmed drain time, every accepted and unanswered
  // transaction and every new one is answered SLVERR without DRAM access. Response classes of
  // a transaction accepted (address handshake) at t_acc and answered at t_resp: FS_NORMAL
  // (answered before the fault, or no fail-safe), FS_EITHER (accepted before the end of the
  // drain: its normal response, OKAY only with correct data, or SLVERR), FS_SLVERR (accepted
  // after it: SLVERR on every beat or on B). margin widens the uncertain interval on both
  // sides for the latency between the fault and its output pin and the AXI clock crossing.
  enum { FS_NORMAL = 0, FS_EITHER = 1, FS_SLVERR = 2 };
  void failsafe_enter(int64_t t_fault, int64_t drain, int64_t margin);
  int failsafe_resp(int64_t t_acc, int64_t t_resp) const;
  // The software re-initialization: the DRAM is brought up from reset, every line's contents
  // become unknown until written again; responses follow the normal rules from t on.
  void failsafe_release(int64_t t);
  // Exclusive accesses. excl_entries: the monitor's entries (more live reads: either answer).
  int excl_entries = 16;
  // Lines of the aligned block of (len + 1) << size bytes at addr (mapped), in address order.
  std::vector<uint32_t> excl_lines(uint64_t addr, int size, int len) const;
  void excl_read(int port, int id, uint64_t addr, int size, int len, int64_t t_ar, int64_t t_r);
  // Answer of the exclusive write with write handle h (its own record is not a conflict);
  // consumes the read of its port and ID.
  int excl_write(int port, int id, uint64_t addr, int size, int len, int h, int64_t t_aw,
                 int64_t t_b);
 private:
  bool fs_on_ = false;
  int64_t fs_fault_ = 0;
  int64_t fs_entry_ = 0;
  int64_t fs_margin_ = 0;
  std::map<std::pair<int, int>, ExclRead> excl_;
  LineState& line_state(uint32_t line);
  std::vector<WriteRec> writes_;
  std::map<uint32_t, LineState> mem_;
  std::vector<uint32_t> line_list_;
};

}  // namespace ard

#endif
