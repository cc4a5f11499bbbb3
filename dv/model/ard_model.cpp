// ard_model: C++ transaction model of Arbor-DDRC (see ard_model.h) and its DPI-C entry points
// (imported by ard_model_pkg). Written from the block specification: the address map and the
// codeword layout of the architecture document, sections "The line and the codeword" and
// "Ports".
#include "ard_model.h"

#include <cstdio>
#include <cstring>
#include <fstream>
#include <set>
#include <sstream>

#include "svdpi.h"

namespace ard {

// ---------------------------------------------------------------------------------------------
// GF(2^8)
// ---------------------------------------------------------------------------------------------
Gf256::Gf256() {
  int x = 1;
  for (int i = 0; i < 255; ++i) {
    exp_[i] = static_cast<uint8_t>(x);
    log_[x] = i;
    x <<= 1;
    if (x & 0x100) x ^= 0x11D;
  }
  for (int i = 255; i < 512; ++i) exp_[i] = exp_[i - 255];
  log_[0] = -1;
}

uint8_t Gf256::mul(uint8_t a, uint8_t b) const {
  if (a == 0 || b == 0) return 0;
  return exp_[log_[a] + log_[b]];
}

uint8_t Gf256::pow_alpha(int e) const {
  int m = e % 255;
  if (m < 0) m += 255;
  return exp_[m];
}

uint8_t Gf256::inv(uint8_t a) const { return a == 0 ? 0 : exp_[255 - log_[a]]; }

// ---------------------------------------------------------------------------------------------
// RS codec
// ---------------------------------------------------------------------------------------------
RsCodec::RsCodec() : num_dq_(64), dev_w_(4) {
  // g(x) = (x - alpha^1)...(x - alpha^8), coefficients lowest degree first.
  gen_.assign(1, 1);
  for (int j = 1; j <= NUM_CHECK; ++j) {
    std::vector<uint8_t> next(gen_.size() + 1, 0);
    uint8_t root = gf_.pow_alpha(j);
    for (size_t k = 0; k < gen_.size(); ++k) {
      next[k + 1] ^= gen_[k];
      next[k] ^= gf_.mul(gen_[k], root);
    }
    gen_ = next;
  }
}

void RsCodec::configure(int num_dq, int dev_w) {
  num_dq_ = num_dq;
  dev_w_ = dev_w;
}

// Device d covers bus pins d*W .. d*W+W-1 of DQ0..DQn-1, CB0..CB7; DQi is at position 8 + i,
// CBk at k.
std::vector<int> RsCodec::device_positions(int d) const {
  std::vector<int> out;
  for (int pin = d * dev_w_; pin < (d + 1) * dev_w_; ++pin) {
    out.push_back(pin < num_dq_ ? NUM_CHECK + pin : pin - num_dq_);
  }
  return out;
}

int RsCodec::device_of(int pos) const {
  if (pos < NUM_CHECK) return (num_dq_ + pos) / dev_w_;
  if (pos < NUM_CHECK + num_dq_) return (pos - NUM_CHECK) / dev_w_;
  return -1;
}

std::vector<uint8_t> RsCodec::remainder(const std::vector<uint8_t>& msg_high_first) const {
  std::vector<uint8_t> r(NUM_CHECK, 0);
  for (uint8_t m : msg_high_first) {
    uint8_t fb = m ^ r[NUM_CHECK - 1];
    for (int k = NUM_CHECK - 1; k > 0; --k) r[k] = r[k - 1] ^ gf_.mul(fb, gen_[k]);
    r[0] = gf_.mul(fb, gen_[0]);
  }
  return r;
}

// Positions: CB7..CB0 at 7..0, DQi at 8 + i, address byte k at NUM_PINS + k.
std::vector<uint8_t> RsCodec::encode_symbols(const std::vector<uint8_t>& line,
                                             uint32_t fold) const {
  const int n = code_n();
  std::vector<uint8_t> sym(n, 0);
  for (int dq = 0; dq < num_dq_; ++dq) {
    uint8_t s = 0;
    for (int beat = 0; beat < 8; ++beat) {
      int bit = beat * num_dq_ + dq;
      if ((line[bit / 8] >> (bit % 8)) & 1) s |= static_cast<uint8_t>(1u << beat);
    }
    sym[NUM_CHECK + dq] = s;
  }
  for (int k = 0; k < NUM_ADDR; ++k) sym[num_pins() + k] = (fold >> (8 * k)) & 0xFF;
  std::vector<uint8_t> msg;
  for (int pos = n - 1; pos >= NUM_CHECK; --pos) msg.push_back(sym[pos]);
  std::vector<uint8_t> r = remainder(msg);
  for (int k = 0; k < NUM_CHECK; ++k) sym[k] = r[k];
  return sym;
}

std::vector<uint8_t> RsCodec::syndromes(const std::vector<uint8_t>& sym) const {
  std::vector<uint8_t> s(NUM_CHECK, 0);
  for (int j = 1; j <= NUM_CHECK; ++j) {
    uint8_t acc = 0;
    for (size_t pos = 0; pos < sym.size(); ++pos) {
      acc ^= gf_.mul(sym[pos], gf_.pow_alpha(static_cast<int>(j * pos)));
    }
    s[j - 1] = acc;
  }
  return s;
}

std::vector<uint8_t> RsCodec::burst_to_symbols(const std::vector<uint8_t>& burst_bits,
                                               uint32_t fold) const {
  const int np = num_pins();
  std::vector<uint8_t> sym(code_n(), 0);
  for (int pin = 0; pin < np; ++pin) {
    uint8_t s = 0;
    for (int beat = 0; beat < 8; ++beat) {
      int bit = beat * np + pin;
      if ((burst_bits[bit / 8] >> (bit % 8)) & 1) s |= static_cast<uint8_t>(1u << beat);
    }
    int pos = (pin < num_dq_) ? NUM_CHECK + pin : pin - num_dq_;
    sym[pos] = s;
  }
  for (int k = 0; k < NUM_ADDR; ++k) sym[np + k] = (fold >> (8 * k)) & 0xFF;
  return sym;
}

std::vector<uint8_t> RsCodec::symbols_to_burst(const std::vector<uint8_t>& sym) const {
  const int np = num_pins();
  std::vector<uint8_t> bits((8 * np + 7) / 8, 0);
  for (int pin = 0; pin < np; ++pin) {
    int pos = (pin < num_dq_) ? NUM_CHECK + pin : pin - num_dq_;
    for (int beat = 0; beat < 8; ++beat) {
      if ((sym[pos] >> beat) & 1) {
        int bit = beat * np + pin;
        bits[bit / 8] |= static_cast<uint8_t>(1u << (bit % 8));
      }
    }
  }
  return bits;
}

// Polynomials are coefficient vectors, lowest degree first.
static int poly_degree(const std::vector<uint8_t>& p) {
  for (int i = static_cast<int>(p.size()) - 1; i >= 0; --i) {
    if (p[i] != 0) return i;
  }
  return -1;
}

bool RsCodec::solve(const std::vector<uint8_t>& syn, const std::vector<int>& erasures,
                    std::map<int, uint8_t>* values) const {
  const int two_t = NUM_CHECK;
  const int f = static_cast<int>(erasures.size());
  const int n = code_n();
  if (f > two_t) return false;
  // Erasure locator Gamma(x) = prod (1 - X_i x), X_i = alpha^pos.
  std::vector<uint8_t> gamma(1, 1);
  for (int p : erasures) {
    std::vector<uint8_t> next(gamma.size() + 1, 0);
    uint8_t x = gf_.pow_alpha(p);
    for (size_t k = 0; k < gamma.size(); ++k) {
      next[k] ^= gamma[k];
      next[k + 1] ^= gf_.mul(gamma[k], x);
    }
    gamma = next;
  }
  // Berlekamp-Massey for errors and erasures: starts from Gamma with length f and processes the
  // syndromes S_(f+1) .. S_8; the result is the errata locator Psi = Gamma * Lambda.
  std::vector<uint8_t> lam = gamma;
  std::vector<uint8_t> b = gamma;
  lam.resize(two_t + 2, 0);
  b.resize(two_t + 2, 0);
  int len = f;
  for (int r = f + 1; r <= two_t; ++r) {
    uint8_t delta = 0;
    for (int j = 0; j < r; ++j) {
      if (r - j >= 1) delta ^= gf_.mul(lam[j], syn[r - j - 1]);
    }
    std::vector<uint8_t> xb(two_t + 2, 0);
    for (int k = 0; k + 1 < two_t + 2; ++k) xb[k + 1] = b[k];
    if (delta == 0) {
      b = xb;
      continue;
    }
    std::vector<uint8_t> t = lam;
    for (int k = 0; k < two_t + 2; ++k) t[k] ^= gf_.mul(delta, xb[k]);
    if (2 * len <= r + f - 1) {
      uint8_t dinv = gf_.inv(delta);
      for (int k = 0; k < two_t + 2; ++k) b[k] = gf_.mul(dinv, lam[k]);
      len = r + f - len;
    } else {
      b = xb;
    }
    lam = t;
  }
  // The policy's checks use the degree of the errata locator (its highest nonzero coefficient),
  // which can be below the register length len; every locator is a multiple of Gamma, so the
  // degree is at least f.
  const int deg = poly_degree(lam);
  const int e = deg - f;
  if (e < 0 || 2 * e + f > two_t) return false;  // locator degree beyond the capacity
  // Chien search over the positions of the shortened code: Psi(alpha^-pos) = 0.
  std::vector<int> roots;
  for (int pos = 0; pos < n; ++pos) {
    uint8_t xinv = gf_.pow_alpha(-pos);
    uint8_t v = 0;
    uint8_t xp = 1;
    for (int k = 0; k <= len; ++k) {
      v ^= gf_.mul(lam[k], xp);
      xp = gf_.mul(xp, xinv);
    }
    if (v == 0) roots.push_back(pos);
  }
  if (static_cast<int>(roots.size()) != deg) return false;
  // Omega(x) = S(x) Psi(x) mod x^8, S(x) = S_1 + S_2 x + ... ; Forney with first root alpha^1:
  // value at X = alpha^pos is Omega(X^-1) / Psi'(X^-1).
  std::vector<uint8_t> omega(two_t, 0);
  for (int i = 0; i < two_t; ++i) {
    for (int k = 0; k <= i && k <= len; ++k) omega[i] ^= gf_.mul(lam[k], syn[i - k]);
  }
  std::vector<int> eras_sorted(erasures.begin(), erasures.end());
  values->clear();
  for (int pos : roots) {
    uint8_t xinv = gf_.pow_alpha(-pos);
    uint8_t num = 0;
    uint8_t xp = 1;
    for (int i = 0; i < two_t; ++i) {
      num ^= gf_.mul(omega[i], xp);
      xp = gf_.mul(xp, xinv);
    }
    // Formal derivative: only odd powers remain in characteristic 2.
    uint8_t den = 0;
    xp = 1;
    for (int k = 1; k <= len; ++k) {
      if (k & 1) den ^= gf_.mul(lam[k], xp);
      xp = gf_.mul(xp, xinv);
    }
    if (den == 0) return false;
    uint8_t val = gf_.mul(num, gf_.inv(den));
    bool is_erasure = false;
    for (int q : eras_sorted) is_erasure |= (q == pos);
    if (!is_erasure && val == 0) return false;  // a located error with a zero value
    if (val != 0) (*values)[pos] = val;
  }
  return true;
}

DecResult RsCodec::decode_word(const std::vector<uint8_t>& sym, uint32_t addr,
                               const std::vector<int>& marks) const {
  return decode_syndromes(syndromes(sym), addr, marks);
}

DecResult RsCodec::decode_syndromes(const std::vector<uint8_t>& s, uint32_t addr,
                                    const std::vector<int>& marks) const {
  DecResult res;
  res.addr_rx = addr;
  bool zero = true;
  for (uint8_t v : s) zero &= (v == 0);
  if (zero) return res;
  std::vector<int> erasures;
  for (int d : marks) {
    for (int p : device_positions(d)) erasures.push_back(p);
  }
  std::map<int, uint8_t> vals;
  if (!solve(s, erasures, &vals)) {
    res.cls = ERR_UE;
    return res;
  }
  const int addr_lo = num_pins();
  std::vector<int> located;
  bool eras_nonzero = false;
  for (const auto& kv : vals) {
    bool is_erasure = false;
    for (int q : erasures) is_erasure |= (q == kv.first);
    if (is_erasure) {
      eras_nonzero = true;
    } else {
      located.push_back(kv.first);
    }
  }
  res.num_located = static_cast<int>(located.size());
  uint32_t addr_rx = addr;
  bool any_addr = false;
  bool all_ff = true;
  int n_addr = 0;
  for (int p : located) {
    if (p >= addr_lo) {
      any_addr = true;
      ++n_addr;
      all_ff &= (vals[p] == 0xFF);
      addr_rx ^= static_cast<uint32_t>(vals[p]) << (8 * (p - addr_lo));
    }
  }
  if (any_addr) {
    res.corr = vals;
    res.addr_rx = addr_rx;
    bool poison = (n_addr == NUM_ADDR) && all_ff && located.size() == NUM_ADDR && !eras_nonzero;
    res.cls = poison ? ERR_POISON : ERR_ADDR;
    return res;
  }
  int dev = -1;
  for (int p : located) {
    int d = device_of(p);
    if (dev >= 0 && d != dev) {
      res.cls = ERR_UE;
      return res;
    }
    dev = d;
  }
  // An erasure-only correction names the first marked device whose symbols changed.
  for (size_t k = 0; dev < 0 && k < marks.size(); ++k) {
    for (int p : device_positions(marks[k])) {
      if (vals.count(p) != 0) dev = marks[k];
    }
  }
  res.cls = ERR_CE;
  res.corr = vals;
  res.err_dev = dev;
  return res;
}

std::vector<int> RsCodec::applied_marks(int valid, int dev0, int dev1) const {
  std::vector<int> m;
  bool use0 = (valid & 1) && dev0 >= 0 && dev0 < num_dev();
  bool use1 = (valid & 2) && dev_w_ == 4 && dev1 >= 0 && dev1 < num_dev() &&
              !(use0 && dev1 == dev0);
  if (use0) m.push_back(dev0);
  if (use1) m.push_back(dev1);
  return m;
}

int RsCodec::classify(const std::vector<uint8_t>& burst_bits, uint32_t addr, bool fold_en,
                      const std::vector<int>& marks) const {
  uint32_t fold = fold_en ? addr : 0;
  return decode_word(burst_to_symbols(burst_bits, fold), fold, marks).cls;
}

// ---------------------------------------------------------------------------------------------
// DDR5 codeword: two codewords of the 32-pin x4 code per BL16 line
// ---------------------------------------------------------------------------------------------
Ddr5Codec::Ddr5Codec() : subch_sel(0), subch_xor(0) { codec_.configure(32, 4); }

uint32_t Ddr5Codec::fold(uint32_t line_addr, int half, bool poison) {
  uint32_t a = (line_addr & 0x7FFFFFFFu) | (static_cast<uint32_t>(half & 1) << HALF_BIT);
  return poison ? ~a : a;
}

int Ddr5Codec::rank(int cls) {
  switch (cls) {
    case ERR_NONE: return 0;
    case ERR_CE: return 1;
    case ERR_POISON: return 2;
    case ERR_ADDR: return 3;
    case ERR_UE: return 4;
    default: return 5;
  }
}

std::vector<uint8_t> Ddr5Codec::encode_half(const std::vector<uint8_t>& line, int h,
                                            uint32_t addr, bool poison, bool fold_en) const {
  std::vector<uint8_t> half(line.begin() + h * HALF_BYTES, line.begin() + (h + 1) * HALF_BYTES);
  std::vector<uint8_t> sym = codec_.encode_symbols(half, fold_en ? fold(addr, h, poison) : 0);
  return std::vector<uint8_t>(sym.begin(), sym.begin() + RsCodec::NUM_CHECK);
}

std::vector<uint8_t> Ddr5Codec::received_half(const std::vector<uint8_t>& line, int h,
                                              const std::vector<uint8_t>& check, uint32_t addr,
                                              bool fold_en) const {
  std::vector<uint8_t> half(line.begin() + h * HALF_BYTES, line.begin() + (h + 1) * HALF_BYTES);
  // The encoder places the data and address symbols; the received check symbols replace its.
  std::vector<uint8_t> sym = codec_.encode_symbols(half, fold_en ? fold(addr, h, false) : 0);
  for (int k = 0; k < RsCodec::NUM_CHECK; ++k) sym[k] = check[k];
  return sym;
}

Ddr5Codec::LineResult Ddr5Codec::decode(const std::vector<uint8_t>& line,
                                        const std::vector<uint8_t> check[HALVES],
                                        uint32_t addr, bool fold_en,
                                        const std::vector<int>& marks) const {
  LineResult r;
  for (int h = 0; h < HALVES; ++h) {
    r.half[h] = codec_.decode_word(received_half(line, h, check[h], addr, fold_en),
                                   fold(addr, h, false), marks);
  }
  r.worse = rank(r.half[1].cls) > rank(r.half[0].cls) ? 1 : 0;
  r.cls = r.half[r.worse].cls;
  return r;
}

int Ddr5Codec::subchannel(uint64_t line_index) const {
  int b = static_cast<int>((line_index >> subch_sel) & 1u);
  uint64_t x = line_index & subch_xor;
  while (x != 0) {
    b ^= static_cast<int>(x & 1u);
    x >>= 1;
  }
  return b;
}

// ---------------------------------------------------------------------------------------------
// DDR5 address map
// ---------------------------------------------------------------------------------------------
Ddr5Map::Coord Ddr5Map::map(uint64_t axi_addr) const {
  Coord c;
  const uint64_t idx = axi_addr >> LINE_OFFS_W;
  int b = static_cast<int>((idx >> sel) & 1u);
  uint32_t x = static_cast<uint32_t>(idx) & hash;
  while (x != 0) {
    b ^= static_cast<int>(x & 1u);
    x >>= 1;
  }
  c.subch = b;
  // The remaining index bits, bit `sel` taken out.
  const uint64_t low = idx & ((uint64_t{1} << sel) - 1);
  const uint64_t rest = low | ((idx >> (sel + 1)) << sel);
  c.bg = static_cast<int>(rest & 0x7);
  c.col = static_cast<int>((rest >> 3) & 0x7F);
  c.ba = static_cast<int>((rest >> 10) & 0x3);
  c.rank = static_cast<int>((rest >> 12) & 0x1);
  c.row = static_cast<uint32_t>((rest >> 13) & 0x1FFFF);
  c.mapped = (idx >> INDEX_W) == 0;
  // Bank hashing with the row: each field bit flips by the parity of the row under its mask.
  auto row_par = [&](uint32_t mask) {
    uint32_t v = c.row & mask;
    int p = 0;
    while (v != 0) {
      p ^= static_cast<int>(v & 1u);
      v >>= 1;
    }
    return p;
  };
  for (int b = 0; b < 3; ++b) c.bg ^= row_par(bg_xor[b]) << b;
  for (int b = 0; b < 2; ++b) c.ba ^= row_par(ba_xor[b]) << b;
  c.rank ^= row_par(rank_xor);
  return c;
}

uint32_t Ddr5Map::line_addr(uint64_t axi_addr) const {
  Coord c = map(axi_addr);
  return static_cast<uint32_t>(c.col) | (c.row << 7) | (static_cast<uint32_t>(c.ba) << 24) |
         (static_cast<uint32_t>(c.bg) << 26) | (static_cast<uint32_t>(c.rank) << 29) |
         (static_cast<uint32_t>(c.subch) << 30);
}

// ---------------------------------------------------------------------------------------------
// Address map
// ---------------------------------------------------------------------------------------------
AddrMap::AddrMap() : win_base(0), win_limit(0xFFFFF), offs_w(6) {
  for (int i = 0; i < 31; ++i) sel[i] = 63;
  bg_xor[0] = bg_xor[1] = 0;
  rank_xor[0] = rank_xor[1] = 0;
  ba_xor[0] = ba_xor[1] = 0;
}

static int parity32(uint32_t v) {
  v ^= v >> 16;
  v ^= v >> 8;
  v ^= v >> 4;
  v ^= v >> 2;
  v ^= v >> 1;
  return static_cast<int>(v & 1);
}

bool AddrMap::map(uint64_t axi_addr, uint32_t* line_addr) const {
  uint32_t mb = static_cast<uint32_t>((axi_addr >> 20) & 0xFFFFF);
  uint32_t la = 0;
  for (int i = 0; i < 31; ++i) {
    if (sel[i] < 40 && ((axi_addr >> sel[i]) & 1)) la |= 1u << i;
  }
  uint32_t row = (la >> 7) & 0x3FFFF;
  for (int b = 0; b < 2; ++b) {
    if (parity32(row & bg_xor[b])) la ^= 1u << (27 + b);
    if (parity32(row & rank_xor[b])) la ^= 1u << (29 + b);
    if (parity32(row & ba_xor[b])) la ^= 1u << (25 + b);
  }
  *line_addr = la;
  return mb >= win_base && mb <= win_limit;
}

// ---------------------------------------------------------------------------------------------
// Memory
// ---------------------------------------------------------------------------------------------
Model::Model() { init(64, 4, 4); }

void MarkPolicy::init(int num_dev, int dev_w, int num_ranks) {
  num_dev_ = num_dev;
  dev_w_ = dev_w;
  threshold_ = 0;
  nomargin_en_ = false;
  bits_ = 0;
  cnt_.assign(static_cast<size_t>(num_dev * num_ranks), 0);
  clear_refused();
  refused_dev_ = 0;
  refused_rank_ = 0;
}

int MarkPolicy::num_marks() const {
  int n = 0;
  for (int d = 0; d < num_dev_; ++d) n += (bits_ >> d) & 1u;
  return n;
}

int MarkPolicy::ce(int rank, int dev) {
  if (dev < 0 || dev >= num_dev_ || ((bits_ >> dev) & 1u)) return EV_NONE;
  int& c = cnt_[rank * num_dev_ + dev];
  if (c == 255) return EV_NONE;
  ++c;
  if (threshold_ == 0 || c != threshold_) return EV_NONE;
  if (num_marks() >= max_marks()) return EV_NO_FREE;
  if (num_marks() + 1 >= max_marks() && !nomargin_en_) {
    refused_ = true;
    refused_dev_ = dev;
    refused_rank_ = rank;
    if (refused_count_ < 255) ++refused_count_;
    return EV_REFUSED;
  }
  bits_ |= 1u << dev;
  return EV_MARKED;
}

bool MarkPolicy::sw_write(uint32_t bits) {
  bits &= (num_dev_ >= 32) ? 0xFFFFFFFFu : ((1u << num_dev_) - 1u);
  int n = 0;
  for (int d = 0; d < num_dev_; ++d) n += (bits >> d) & 1u;
  if (n > max_marks()) return false;
  if (n >= max_marks() && !nomargin_en_ && (bits & ~bits_) != 0) return false;
  bits_ = bits;
  return true;
}

void MarkPolicy::clear_counters() {
  for (int& c : cnt_) c = 0;
}

void Model::init(int num_dq, int dev_w, int num_ranks) {
  ddr5 = false;
  d5map = Ddr5Map();
  codec.configure(num_dq, dev_w);
  mark_policy.init(codec.num_dev(), dev_w, num_ranks < 1 ? 1 : num_ranks);
  marks.clear();
  amap = AddrMap();
  amap.offs_w = (num_dq == 64) ? 6 : 5;
  writes_.clear();
  mem_.clear();
  line_list_.clear();
}

void Model::init_ddr5(int num_ranks) {
  init(32, 4, num_ranks);
  ddr5 = true;
}

bool Model::map_line(uint64_t axi_addr, uint32_t* line_addr) const {
  if (!ddr5) return amap.map(axi_addr, line_addr);
  if (!d5map.map(axi_addr).mapped) return false;
  *line_addr = d5map.line_addr(axi_addr);
  return true;
}

LineState& Model::line_state(uint32_t line) {
  auto it = mem_.find(line);
  if (it == mem_.end()) {
    LineState ls;
    ls.base.assign(line_bytes(), VAL_UNWRITTEN);
    it = mem_.emplace(line, ls).first;
    line_list_.push_back(line);
  }
  return it->second;
}

void Model::preload(uint32_t line, const std::vector<uint8_t>& data) {
  LineState& ls = line_state(line);
  for (int b = 0; b < line_bytes(); ++b) ls.base[b] = data[b];
}

int Model::wr_begin(int64_t t) {
  WriteRec w;
  w.t_aw = t;
  writes_.push_back(w);
  return static_cast<int>(writes_.size()) - 1;
}

void Model::wr_touch(int h, uint32_t line) {
  WriteRec& w = writes_[h];
  if (w.lines.count(line) == 0) {
    LineEffect e;
    e.val.assign(line_bytes(), -1);
    w.lines[line] = e;
    line_state(line).writes.push_back(h);
  }
}

void Model::wr_byte(int h, uint32_t line, int offs, int val) {
  wr_touch(h, line);
  LineEffect& e = writes_[h].lines[line];
  if (e.val[offs] >= 0) e.older[offs].push_back(e.val[offs]);
  e.val[offs] = static_cast<int16_t>(val & 0xFF);
}

void Model::wr_poison(int h, uint32_t line) {
  wr_touch(h, line);
  writes_[h].lines[line].poison = true;
}

void Model::wr_end(int h, int64_t t, bool definite) {
  WriteRec& w = writes_[h];
  // A partial line is merged with the old line read back; an old line that may be bad
  // (unwritten, poisoned, unknown) makes the merged line poisoned.
  for (auto& kv : w.lines) {
    LineEffect& e = kv.second;
    if (e.poison) continue;
    bool full = true;
    bool any = false;
    for (int b = 0; b < line_bytes(); ++b) {
      full &= (e.val[b] >= 0);
      any |= (e.val[b] >= 0);
    }
    if (full || !any) continue;
    for (int b = 0; b < line_bytes() && !e.maybe_poison; ++b) {
      if (e.val[b] >= 0) continue;
      for (int v : candidates(kv.first, b, t, t)) {
        if (v >= VAL_POISON) {
          e.maybe_poison = true;
          break;
        }
      }
    }
  }
  w.t_b = t;
  w.open = false;
  w.abandoned = !definite;
}

// A reset cuts every open write (its lines may hold anything) and may also lose posted writes
// whose response came shortly before it (still in the controller's write queue): those stay
// candidates but no longer order anything.
static const int64_t kPostedWindowPs = 40000000;  // 40 us

void Model::abandon_open(int64_t t) {
  for (WriteRec& w : writes_) {
    if (!w.open && w.t_b > t - kPostedWindowPs) w.abandoned = true;
    if (!w.open) continue;
    w.open = false;
    w.abandoned = true;
    w.t_b = t;
    for (auto& kv : w.lines) kv.second.unknown = true;
  }
}

// Does write x certainly overwrite byte offs of the line?
static bool definite_on(const WriteRec& x, const LineEffect& e, int offs) {
  if (x.abandoned || x.open) return false;
  return e.poison || e.val[offs] >= 0;
}

std::vector<int> Model::candidates(uint32_t line, int offs, int64_t t_ar,
                                   int64_t t_now) const {
  std::set<int> out;
  auto it = mem_.find(line);
  if (it == mem_.end()) return std::vector<int>(1, VAL_UNWRITTEN);
  const LineState& ls = it->second;
  bool base_dominated = false;
  for (int xh : ls.writes) {
    const WriteRec& x = writes_[xh];
    const LineEffect& ex = x.lines.at(line);
    if (definite_on(x, ex, offs) && x.t_b < t_ar) base_dominated = true;
  }
  if (!base_dominated) out.insert(ls.base[offs]);
  for (int wh : ls.writes) {
    const WriteRec& w = writes_[wh];
    const LineEffect& e = w.lines.at(line);
    bool affects = e.poison || e.maybe_poison || e.unknown || e.val[offs] >= 0;
    if (!affects || w.t_aw > t_now) continue;
    bool dominated = false;
    if (!w.open) {
      for (int xh : ls.writes) {
        if (xh == wh) continue;
        const WriteRec& x = writes_[xh];
        const LineEffect& ex = x.lines.at(line);
        if (definite_on(x, ex, offs) && x.t_b < t_ar && x.t_aw > w.t_b) {
          dominated = true;
          break;
        }
      }
    }
    if (dominated) continue;
    if (e.unknown) out.insert(VAL_UNKNOWN);
    if (e.poison || e.maybe_poison) out.insert(VAL_POISON);
    if (!e.poison && e.val[offs] >= 0) out.insert(e.val[offs]);
    // A write not certainly complete before the read may show its earlier values of the byte.
    bool before_read = !w.open && !w.abandoned && w.t_b < t_ar;
    auto old_it = e.older.find(offs);
    if (!e.poison && !before_read && old_it != e.older.end()) {
      for (int16_t v : old_it->second) out.insert(v);
    }
  }
  return std::vector<int>(out.begin(), out.end());
}


void Model::failsafe_enter(int64_t t_fault, int64_t drain, int64_t margin) {
  fs_on_ = true;
  fs_fault_ = t_fault;
  fs_entry_ = t_fault + drain;
  fs_margin_ = margin;
}

int Model::failsafe_resp(int64_t t_acc, int64_t t_resp) const {
  if (!fs_on_ || t_resp < fs_fault_ - fs_margin_) return FS_NORMAL;
  if (t_acc > fs_entry_ + fs_margin_) return FS_SLVERR;
  return FS_EITHER;
}

void Model::failsafe_release(int64_t t) {
  (void)t;
  fs_on_ = false;
  // The soft reset of the back end clears the exclusive monitor with the arbiter.
  excl_.clear();
  for (auto& kv : mem_) {
    LineState& ls = kv.second;
    for (auto& b : ls.base) b = VAL_UNKNOWN;
    ls.base_live = true;
    ls.writes.clear();
  }
}

void Model::dump_byte(uint32_t line, int offs) const {
  auto it = mem_.find(line);
  if (it == mem_.end()) {
    std::printf("  line %08x byte %d: never written\n", line, offs);
    return;
  }
  const LineState& ls = it->second;
  std::printf("  line %08x byte %d: base %d\n", line, offs, ls.base[offs]);
  for (int wh : ls.writes) {
    const WriteRec& w = writes_[wh];
    const LineEffect& e = w.lines.at(line);
    std::printf("  write %d: aw %lld b %lld%s%s value %d%s%s%s\n", wh,
                static_cast<long long>(w.t_aw),
                static_cast<long long>(w.open ? -1 : w.t_b), w.open ? " (open)" : "",
                w.abandoned ? " (not definite)" : "", e.val[offs], e.poison ? " poison" : "",
                e.maybe_poison ? " maybe-poison" : "", e.unknown ? " unknown" : "");
  }
}

}  // namespace ard

// ---------------------------------------------------------------------------------------------
// DPI-C entry points
// ---------------------------------------------------------------------------------------------
namespace ard {

std::vector<uint32_t> Model::excl_lines(uint64_t addr, int size, int len) const {
  std::vector<uint32_t> out;
  uint64_t total = static_cast<uint64_t>(len + 1) << size;
  uint64_t lb = static_cast<uint64_t>(line_bytes());
  for (uint64_t a = addr & ~(lb - 1); a < addr + total; a += lb) {
    uint32_t la = 0;
    if (map_line(a, &la)) out.push_back(la);
  }
  return out;
}

void Model::excl_read(int port, int id, uint64_t addr, int size, int len, int64_t t_ar,
                      int64_t t_r) {
  ExclRead r;
  r.addr = addr;
  r.size = size;
  r.len = len;
  r.lines = excl_lines(addr, size, len);
  r.t_ar = t_ar;
  r.t_r = t_r;
  excl_[std::make_pair(port, id)] = r;
}

int Model::excl_write(int port, int id, uint64_t addr, int size, int len, int h, int64_t t_aw,
                      int64_t t_b) {
  auto key = std::make_pair(port, id);
  auto it = excl_.find(key);
  if (it == excl_.end()) return EXCL_FAIL;
  ExclRead r = it->second;
  bool live_over = static_cast<int>(excl_.size()) > excl_entries;
  excl_.erase(it);
  // A write with another shape or address does not match the recorded read.
  if (r.addr != addr || r.size != size || r.len != len) return EXCL_FAIL;
  // A read whose data had not all returned before the write's address handshake may be
  // ordered after the write.
  bool certain = (r.t_r < t_aw) && !live_over;
  for (uint32_t line : r.lines) {
    auto ms = mem_.find(line);
    if (ms == mem_.end()) continue;
    for (int wh : ms->second.writes) {
      if (wh == h) continue;
      const WriteRec& w = writes_[wh];
      if (w.abandoned) {
        certain = false;
        continue;
      }
      const LineEffect& e = w.lines.at(line);
      bool effect = e.poison || e.unknown;
      for (int16_t v : e.val) effect |= (v >= 0);
      // An open write may still write the line (an exclusive one adds its bytes at its B).
      if (!effect && !w.open) continue;
      // Ordered between the read's grant and the write's: certainly, or possibly.
      if (!w.open && w.t_aw > r.t_r && w.t_b < t_aw) return EXCL_FAIL;
      if (w.t_b > r.t_ar && w.t_aw < t_b) certain = false;
    }
  }
  return certain ? EXCL_PASS : EXCL_EITHER;
}

}  // namespace ard

static ard::Model g_model;

static std::vector<uint8_t> vec_to_bytes(const svBitVecVal* v, int nbytes) {
  std::vector<uint8_t> out(nbytes, 0);
  for (int i = 0; i < nbytes; ++i) out[i] = (v[i / 4] >> (8 * (i % 4))) & 0xFF;
  return out;
}

static void bytes_to_vec(const std::vector<uint8_t>& b, svBitVecVal* v, int nwords) {
  for (int w = 0; w < nwords; ++w) v[w] = 0;
  for (size_t i = 0; i < b.size() && static_cast<int>(i / 4) < nwords; ++i) {
    v[i / 4] |= static_cast<uint32_t>(b[i]) << (8 * (i % 4));
  }
}

// Hex string, most significant byte first, to bytes least significant first.
static std::vector<uint8_t> hex_bytes_msb_first(const std::string& h) {
  std::vector<uint8_t> out;
  for (int i = static_cast<int>(h.size()) - 2; i >= 0; i -= 2) {
    out.push_back(static_cast<uint8_t>(std::stoul(h.substr(i, 2), nullptr, 16)));
  }
  return out;
}

static const int LINE_WORDS = 16;   // bit [511:0]
static const int BURST_WORDS = 18;  // bit [575:0]

extern "C" {

void ard_model_init(int num_dq, int dev_w, int num_ranks) {
  g_model.init(num_dq, dev_w, num_ranks);
}

void ard_model_set_sel(int bit, int sel) { g_model.amap.sel[bit] = sel; }

void ard_model_set_xor(int which, int mask) {
  if (which < 2) {
    g_model.amap.bg_xor[which] = static_cast<uint32_t>(mask);
  } else if (which < 4) {
    g_model.amap.rank_xor[which - 2] = static_cast<uint32_t>(mask);
  } else {
    g_model.amap.ba_xor[which - 4] = static_cast<uint32_t>(mask);
  }
}

void ard_model_set_window(int base, int limit) {
  g_model.amap.win_base = static_cast<uint32_t>(base);
  g_model.amap.win_limit = static_cast<uint32_t>(limit);
}

void ard_model_set_fold(int en) { g_model.fold_en = en != 0; }

// Server-ddr5: the memory model keeps 64-byte lines, ard_model_map follows the DDR5 map (the
// subchannel select bit and hash mask of ard_model_ddr5_set_map).
void ard_model_init_ddr5(int num_ranks) { g_model.init_ddr5(num_ranks); }

void ard_model_ddr5_set_map(int sel, int hash) {
  g_model.d5map.sel = sel;
  g_model.d5map.hash = static_cast<uint32_t>(hash);
}

int ard_model_map(long long axi_addr, int* line_addr) {
  uint32_t la = 0;
  bool ok = g_model.map_line(static_cast<uint64_t>(axi_addr), &la);
  *line_addr = static_cast<int>(la);
  return ok ? 1 : 0;
}

void ard_model_encode(const svBitVecVal* line, int line_addr, int poison, svBitVecVal* burst) {
  std::vector<uint8_t> data = vec_to_bytes(line, g_model.line_bytes());
  uint32_t fold = g_model.fold_en ? static_cast<uint32_t>(line_addr) : 0;
  if (poison) fold = ~static_cast<uint32_t>(line_addr);
  std::vector<uint8_t> sym = g_model.codec.encode_symbols(data, fold);
  bytes_to_vec(g_model.codec.symbols_to_burst(sym), burst, BURST_WORDS);
}

void ard_model_syndromes(const svBitVecVal* burst, int line_addr, svBitVecVal* syn) {
  int nb = (8 * g_model.codec.num_pins()) / 8;
  std::vector<uint8_t> bits = vec_to_bytes(burst, nb);
  uint32_t fold = g_model.fold_en ? static_cast<uint32_t>(line_addr) : 0;
  std::vector<uint8_t> s = g_model.codec.syndromes(g_model.codec.burst_to_symbols(bits, fold));
  bytes_to_vec(s, syn, 2);
}

int ard_model_classify(const svBitVecVal* burst, int line_addr) {
  std::vector<uint8_t> bits = vec_to_bytes(burst, g_model.codec.num_pins());
  return g_model.codec.classify(bits, static_cast<uint32_t>(line_addr), g_model.fold_en,
                                g_model.marks);
}

// Marked devices the model's decoder applies, from the decoder's mark input (mark k valid when
// bit k of valid is set): RsCodec::applied_marks.
void ard_model_set_marks(int valid, int dev0, int dev1) {
  g_model.marks = g_model.codec.applied_marks(valid, dev0, dev1);
}

void ard_model_mark_cfg(int threshold, int nomargin_en) {
  g_model.mark_policy.set_threshold(threshold);
  g_model.mark_policy.set_nomargin_en(nomargin_en != 0);
}

int ard_model_mark_ce(int rank, int dev) { return g_model.mark_policy.ce(rank, dev); }

int ard_model_mark_sw(int bits) {
  return g_model.mark_policy.sw_write(static_cast<uint32_t>(bits)) ? 1 : 0;
}

void ard_model_mark_clear_counters() { g_model.mark_policy.clear_counters(); }

void ard_model_mark_clear_refused() { g_model.mark_policy.clear_refused(); }

int ard_model_mark_bits() { return static_cast<int>(g_model.mark_policy.bits()); }

int ard_model_mark_margin() { return g_model.mark_policy.margin(); }

int ard_model_mark_counter(int rank, int dev) { return g_model.mark_policy.counter(rank, dev); }

int ard_model_mark_refused(int* dev, int* rank, int* count) {
  *dev = g_model.mark_policy.refused_dev();
  *rank = g_model.mark_policy.refused_rank();
  *count = g_model.mark_policy.refused_count();
  return g_model.mark_policy.refused() ? 1 : 0;
}

// Decodes a received burst read at line_addr with the model's marks: returns the class, the
// delivered line (corrected for CLEAN and CE, as received otherwise) and the reconstructed
// received address (ADDR, POISON; line_addr otherwise).
int ard_model_decode(const svBitVecVal* burst, int line_addr, svBitVecVal* line, int* addr_rx) {
  const int nd = g_model.codec.num_dq();
  std::vector<uint8_t> bits = vec_to_bytes(burst, g_model.codec.num_pins());
  uint32_t fold = g_model.fold_en ? static_cast<uint32_t>(line_addr) : 0;
  std::vector<uint8_t> sym = g_model.codec.burst_to_symbols(bits, fold);
  ard::DecResult r = g_model.codec.decode_word(sym, fold, g_model.marks);
  if (r.cls == ard::ERR_CE) {
    for (const auto& kv : r.corr) sym[kv.first] ^= kv.second;
  }
  std::vector<uint8_t> out(nd, 0);
  for (int dq = 0; dq < nd; ++dq) {
    for (int beat = 0; beat < 8; ++beat) {
      if ((sym[8 + dq] >> beat) & 1) {
        int bit = beat * nd + dq;
        out[bit / 8] |= static_cast<uint8_t>(1u << (bit % 8));
      }
    }
  }
  bytes_to_vec(out, line, LINE_WORDS);
  *addr_rx = g_model.fold_en ? static_cast<int>(r.addr_rx) : line_addr;
  return r.cls;
}

// Prediction of the decoder fields of one error-log record for a received burst read at
// line_addr with the model's marks (doc/registers.rst, "Error log"): returns the class;
// addr_rx gets the reconstructed received address (ADDR, POISON; else line_addr), err_dev the
// device of the located errors (CE with located errors; else -1), pos the code positions with
// a nonzero correction (bit p: position p; empty for UE and CLEAN), syn the syndromes S_1..S_8
// with the expected address folded ([7:0] S_1), num_located the errors outside the erasures.
int ard_model_decode_rec(const svBitVecVal* burst, int line_addr, int* addr_rx, int* err_dev,
                         svBitVecVal* pos, svBitVecVal* syn, int* num_located) {
  std::vector<uint8_t> bits = vec_to_bytes(burst, g_model.codec.num_pins());
  uint32_t fold = g_model.fold_en ? static_cast<uint32_t>(line_addr) : 0;
  std::vector<uint8_t> sym = g_model.codec.burst_to_symbols(bits, fold);
  std::vector<uint8_t> s = g_model.codec.syndromes(sym);
  ard::DecResult r = g_model.codec.decode_syndromes(s, fold, g_model.marks);
  bytes_to_vec(s, syn, 2);
  for (int w = 0; w < 3; ++w) pos[w] = 0;
  if (r.cls != ard::ERR_UE) {
    for (const auto& kv : r.corr) {
      if (kv.second != 0 && kv.first < 96) pos[kv.first / 32] |= 1u << (kv.first % 32);
    }
  }
  *addr_rx = g_model.fold_en ? static_cast<int>(r.addr_rx) : line_addr;
  *err_dev = (r.cls == ard::ERR_CE) ? r.err_dev : -1;
  *num_located = r.num_located;
  return r.cls;
}

// Data-pin bits of a burst as a line (line bit = beat * NUM_DQ + dq).
void ard_model_extract(const svBitVecVal* burst, svBitVecVal* line) {
  const int np = g_model.codec.num_pins();
  const int nd = g_model.codec.num_dq();
  std::vector<uint8_t> bits = vec_to_bytes(burst, np);
  std::vector<uint8_t> out(nd, 0);
  for (int beat = 0; beat < 8; ++beat) {
    for (int dq = 0; dq < nd; ++dq) {
      int src = beat * np + dq;
      int dst = beat * nd + dq;
      if ((bits[src / 8] >> (src % 8)) & 1) out[dst / 8] |= static_cast<uint8_t>(1u << (dst % 8));
    }
  }
  bytes_to_vec(out, line, LINE_WORDS);
}

void ard_model_preload(int line_addr, const svBitVecVal* line) {
  g_model.preload(static_cast<uint32_t>(line_addr), vec_to_bytes(line, g_model.line_bytes()));
}

int ard_model_wr_begin(long long t) { return g_model.wr_begin(t); }
void ard_model_wr_touch(int h, int line) { g_model.wr_touch(h, static_cast<uint32_t>(line)); }
void ard_model_wr_byte(int h, int line, int offs, int val) {
  g_model.wr_byte(h, static_cast<uint32_t>(line), offs, val);
}
void ard_model_wr_poison(int h, int line) { g_model.wr_poison(h, static_cast<uint32_t>(line)); }
void ard_model_wr_end(int h, long long t, int definite) {
  g_model.wr_end(h, t, definite != 0);
}
void ard_model_abandon_open(long long t) { g_model.abandon_open(t); }
void ard_model_failsafe_enter(long long t_fault, long long drain, long long margin) {
  g_model.failsafe_enter(t_fault, drain, margin);
}
int ard_model_failsafe_resp(long long t_acc, long long t_resp) {
  return g_model.failsafe_resp(t_acc, t_resp);
}
void ard_model_failsafe_release(long long t) { g_model.failsafe_release(t); }

// Exclusive accesses (Model::excl_read, Model::excl_write).
void ard_model_excl_init(int entries) { g_model.excl_entries = entries; }
void ard_model_excl_read(int port, int id, long long addr, int size, int len, long long t_ar,
                         long long t_r) {
  g_model.excl_read(port, id, static_cast<uint64_t>(addr), size, len, t_ar, t_r);
}
int ard_model_excl_write(int port, int id, long long addr, int size, int len, int h,
                         long long t_aw, long long t_b) {
  return g_model.excl_write(port, id, static_cast<uint64_t>(addr), size, len, h, t_aw, t_b);
}

// Byte check: 1 if val may be the byte's value; *flags gets bit 0: an error response is
// acceptable (poisoned, unknown or unwritten), bit 1: some data value is possible.
int ard_model_check_byte(int line, int offs, int val, long long t_ar, long long t_now,
                         int* flags) {
  std::vector<int> c = g_model.candidates(static_cast<uint32_t>(line), offs, t_ar, t_now);
  int f = 0;
  int ok = 0;
  for (int v : c) {
    if (v >= ard::VAL_POISON) f |= 1;
    if (v < ard::VAL_POISON) f |= 2;
    if (v == val || v == ard::VAL_UNKNOWN) ok = 1;
  }
  *flags = f;
  return ok;
}

// Expected byte for messages: the first candidate (or -1 for none, 256+ for a line state).
int ard_model_expect_byte(int line, int offs, long long t_ar, long long t_now) {
  std::vector<int> c = g_model.candidates(static_cast<uint32_t>(line), offs, t_ar, t_now);
  return c.empty() ? -1 : c[0];
}

void ard_model_dump_byte(int line, int offs) {
  g_model.dump_byte(static_cast<uint32_t>(line), offs);
}

int ard_model_num_lines() { return g_model.num_lines(); }
int ard_model_line_at(int i) { return static_cast<int>(g_model.lines()[i]); }

// Codec self-check against a vector file; returns the number of failing vectors, or -1 when
// the file is missing or holds no vector.
int ard_model_rs_selfcheck(const char* path, int num_dq) {
  std::ifstream in(path);
  if (!in) {
    std::printf("RS self-check: cannot open %s\n", path);
    return -1;
  }
  ard::RsCodec codec;
  codec.configure(num_dq);
  const int n = codec.code_n();
  int vectors = 0;
  int fails = 0;
  std::vector<uint8_t> last_sym;  // symbols of the last E or S record, for its C or R record
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ss(line);
    std::string kind;
    int idx = 0;
    ss >> kind >> idx;
    bool ok = true;
    if (kind == "E" || kind == "S") {
      int fold = 0;
      std::string addr_s, data_s, check_s;
      ss >> fold >> addr_s >> data_s >> check_s;
      uint32_t addr = static_cast<uint32_t>(std::stoul(addr_s, nullptr, 16));
      std::vector<uint8_t> data = hex_bytes_msb_first(data_s);
      std::vector<uint8_t> check = hex_bytes_msb_first(check_s);  // check[0] = CB0
      if (static_cast<int>(data.size()) != num_dq || check.size() != 8) {
        ok = false;
      } else if (kind == "E") {
        last_sym = codec.encode_symbols(data, fold ? addr : 0);
        for (int k = 0; k < 8; ++k) ok &= (last_sym[k] == check[k]);
      } else {
        // Received word: data and check as read, the expected address folded in.
        last_sym = codec.encode_symbols(data, fold ? addr : 0);
        for (int k = 0; k < 8; ++k) last_sym[k] = check[k];
        int nerr = 0;
        std::string syn_s;
        ss >> nerr >> syn_s;
        std::vector<uint8_t> exp_syn = hex_bytes_msb_first(syn_s);  // exp_syn[0] = S_1
        std::vector<uint8_t> syn = codec.syndromes(last_sym);
        for (int k = 0; k < 8; ++k) ok &= (syn[k] == exp_syn[k]);
        bool zero = true;
        for (uint8_t v : syn) zero &= (v == 0);
        ok &= (nerr == 0) == zero;
      }
      ++vectors;
    } else if (kind == "C" || kind == "R") {
      std::string word_s;
      ss >> word_s;
      std::vector<uint8_t> word = hex_bytes_msb_first(word_s);  // word[0] = position 0
      ok = (static_cast<int>(word.size()) == n) && (static_cast<int>(last_sym.size()) == n);
      for (int k = 0; ok && k < n; ++k) ok &= (word[k] == last_sym[k]);
      ++vectors;
    } else {
      ok = false;
    }
    if (!ok) {
      ++fails;
      if (fails <= 5) std::printf("RS self-check %s: mismatch: %s\n", path, line.c_str());
    }
  }
  std::printf("RS self-check %s: %d records, %d failing\n", path, vectors, fails);
  return vectors == 0 ? -1 : fails;
}

// Decoder self-check against a decoder vector file (dv/model/gen_dec_vectors.py): class,
// corrected positions and values, device and reconstructed address of every V record. Returns
// the number of failing vectors, or -1 when the file is missing or holds no vector.
int ard_model_dec_selfcheck(const char* path, int num_dq, int dev_w) {
  std::ifstream in(path);
  if (!in) {
    std::printf("decoder self-check: cannot open %s\n", path);
    return -1;
  }
  ard::RsCodec codec;
  codec.configure(num_dq, dev_w);
  const int n = codec.code_n();
  int vectors = 0;
  int fails = 0;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ss(line);
    std::string kind, name, mvalid_s, addr_s, data_s, check_s, syn_s, addr_rx_s, pos_s, corr_s;
    std::string mused_s, inj_s;
    int idx = 0, inpol = 0, mdev0 = 0, mdev1 = 0, cls = 0, err_dev = 0;
    ss >> kind >> idx >> name >> inpol >> mvalid_s >> mdev0 >> mdev1 >> addr_s >> data_s >>
        check_s >> syn_s >> cls >> addr_rx_s >> pos_s >> corr_s >> err_dev >> mused_s >> inj_s;
    bool ok = (kind == "V") && !ss.fail();
    if (ok) {
      int mvalid = static_cast<int>(std::stoul(mvalid_s, nullptr, 16));
      uint32_t addr = static_cast<uint32_t>(std::stoul(addr_s, nullptr, 16));
      std::vector<uint8_t> data = hex_bytes_msb_first(data_s);
      std::vector<uint8_t> check = hex_bytes_msb_first(check_s);  // check[0] = CB0
      std::vector<uint8_t> syn_exp = hex_bytes_msb_first(syn_s);  // [0] = S_1
      std::vector<uint8_t> corr_v = hex_bytes_msb_first(corr_s);  // [k] = k-th correction
      std::vector<uint8_t> pos_b = hex_bytes_msb_first("0" + pos_s);
      std::vector<int> marks = codec.applied_marks(mvalid, mdev0, mdev1);
      std::vector<uint8_t> sym = codec.encode_symbols(data, addr);
      for (int k = 0; k < 8; ++k) sym[k] = check[k];
      std::vector<uint8_t> syn = codec.syndromes(sym);
      for (int k = 0; k < 8; ++k) ok &= (syn[k] == syn_exp[k]);
      ard::DecResult r = codec.decode_word(sym, addr, marks);
      ok &= (r.cls == cls);
      std::map<int, uint8_t> exp_corr;
      int k = 0;
      for (int p = 0; p < n; ++p) {
        if (p / 8 < static_cast<int>(pos_b.size()) && ((pos_b[p / 8] >> (p % 8)) & 1)) {
          exp_corr[p] = k < static_cast<int>(corr_v.size()) ? corr_v[k] : 0;
          ++k;
        }
      }
      std::map<int, uint8_t> got = (r.cls == ard::ERR_UE) ? std::map<int, uint8_t>() : r.corr;
      ok &= (got == exp_corr);
      ok &= (r.addr_rx == static_cast<uint32_t>(std::stoul(addr_rx_s, nullptr, 16)));
      int dev = (r.cls == ard::ERR_CE && r.err_dev >= 0) ? r.err_dev : 31;
      ok &= (dev == err_dev);
    }
    ++vectors;
    if (!ok) {
      ++fails;
      if (fails <= 5) std::printf("decoder self-check %s: mismatch: %.120s\n", path, line.c_str());
    }
  }
  std::printf("decoder self-check %s: %d vectors, %d failing\n", path, vectors, fails);
  return vectors == 0 ? -1 : fails;
}

// DDR5 codeword self-check against dv/model/gen_ddr5_vectors.py's file: the check symbols of
// both halves of every E record; for every L record the syndromes, class, corrected positions
// and values, reconstructed address and device of each half and the line's class and worse
// half. Returns the number of failing records, or -1 when the file is missing or holds none.
int ard_model_ddr5_selfcheck(const char* path) {
  std::ifstream in(path);
  if (!in) {
    std::printf("DDR5 codeword self-check: cannot open %s\n", path);
    return -1;
  }
  ard::Ddr5Codec d5;
  const int n = d5.codec().code_n();
  int records = 0;
  int fails = 0;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ss(line);
    std::string kind;
    int idx = 0;
    ss >> kind >> idx;
    bool ok = !ss.fail();
    if (kind == "E") {
      int fo = 0, po = 0;
      std::string addr_s, data_s, c0_s, c1_s;
      ss >> fo >> po >> addr_s >> data_s >> c0_s >> c1_s;
      ok &= !ss.fail();
      if (ok) {
        uint32_t addr = static_cast<uint32_t>(std::stoul(addr_s, nullptr, 16));
        std::vector<uint8_t> data = hex_bytes_msb_first(data_s);
        std::vector<uint8_t> chk[2] = {hex_bytes_msb_first(c0_s), hex_bytes_msb_first(c1_s)};
        ok &= data.size() == 64;
        for (int h = 0; ok && h < 2; ++h) {
          ok &= d5.encode_half(data, h, addr, po != 0, fo != 0) == chk[h];
        }
      }
    } else if (kind == "L") {
      std::string name, mvalid_s, addr_s, data_s, c_s[2], syn_s[2];
      int inpol = 0, fo = 0, mdev0 = 0, mdev1 = 0, lcls = 0, whalf = 0;
      ss >> name >> inpol >> fo >> mvalid_s >> mdev0 >> mdev1 >> addr_s >> data_s >> c_s[0] >>
          c_s[1] >> syn_s[0] >> syn_s[1] >> lcls >> whalf;
      int cls[2] = {0, 0}, err_dev[2] = {0, 0};
      std::string addr_rx_s[2], pos_s[2], corr_s[2], mused_s[2], inj_s[2];
      for (int h = 0; h < 2; ++h) {
        ss >> cls[h] >> addr_rx_s[h] >> pos_s[h] >> corr_s[h] >> err_dev[h] >> mused_s[h] >>
            inj_s[h];
      }
      ok &= !ss.fail();
      if (ok) {
        int mvalid = static_cast<int>(std::stoul(mvalid_s, nullptr, 16));
        uint32_t addr = static_cast<uint32_t>(std::stoul(addr_s, nullptr, 16));
        std::vector<uint8_t> data = hex_bytes_msb_first(data_s);
        std::vector<uint8_t> chk[2] = {hex_bytes_msb_first(c_s[0]), hex_bytes_msb_first(c_s[1])};
        std::vector<int> marks = d5.codec().applied_marks(mvalid, mdev0, mdev1);
        ard::Ddr5Codec::LineResult r = d5.decode(data, chk, addr, fo != 0, marks);
        ok &= (r.cls == lcls) && (r.worse == whalf);
        for (int h = 0; h < 2; ++h) {
          std::vector<uint8_t> syn =
              d5.codec().syndromes(d5.received_half(data, h, chk[h], addr, fo != 0));
          ok &= syn == hex_bytes_msb_first(syn_s[h]);
          const ard::DecResult& x = r.half[h];
          ok &= (x.cls == cls[h]);
          std::vector<uint8_t> pos_b = hex_bytes_msb_first("0" + pos_s[h]);
          std::vector<uint8_t> corr_v = hex_bytes_msb_first(corr_s[h]);
          std::map<int, uint8_t> exp_corr;
          int k = 0;
          for (int p = 0; p < n; ++p) {
            if (p / 8 < static_cast<int>(pos_b.size()) && ((pos_b[p / 8] >> (p % 8)) & 1)) {
              exp_corr[p] = k < static_cast<int>(corr_v.size()) ? corr_v[k] : 0;
              ++k;
            }
          }
          std::map<int, uint8_t> got = (x.cls == ard::ERR_UE) ? std::map<int, uint8_t>() : x.corr;
          ok &= (got == exp_corr);
          ok &= (x.addr_rx == static_cast<uint32_t>(std::stoul(addr_rx_s[h], nullptr, 16)));
          int dev = (x.cls == ard::ERR_CE && x.err_dev >= 0) ? x.err_dev : 31;
          ok &= (x.cls != ard::ERR_CE) || (dev == err_dev[h]);
        }
      }
    } else {
      ok = false;
    }
    ++records;
    if (!ok) {
      ++fails;
      if (fails <= 5) std::printf("DDR5 codeword self-check: mismatch: %.120s\n", line.c_str());
    }
  }
  std::printf("DDR5 codeword self-check %s: %d records, %d failing\n", path, records, fails);
  return records == 0 ? -1 : fails;
}

// Subchannel of a line index under the select bit and XOR mask (the model's DDR5 mapping).
int ard_model_ddr5_subch(long long line_index, int sel, long long xor_mask) {
  ard::Ddr5Codec d5;
  d5.subch_sel = sel;
  d5.subch_xor = static_cast<uint64_t>(xor_mask);
  return d5.subchannel(static_cast<uint64_t>(line_index));
}

// DDR5 address map: the line address (ddr5_line_addr_t layout) of an AXI address under the
// subchannel select bit and hash mask; -1 for an address outside the map.
int ard_model_ddr5_map(long long axi_addr, int sel, int hash) {
  ard::Ddr5Map m;
  m.sel = sel;
  m.hash = static_cast<uint32_t>(hash);
  if (!m.map(static_cast<uint64_t>(axi_addr)).mapped) return -1;
  return static_cast<int>(m.line_addr(static_cast<uint64_t>(axi_addr)));
}

// DDR5 two-codeword line: check symbols of both halves of a 64-byte line (bytes 0..31 half 0,
// 32..63 half 1) with the line address folded in with the half index; check bytes 0..7 are
// CB0..CB7 of half 0, bytes 8..15 those of half 1.
void ard_model_ddr5_encode(const svBitVecVal* line, int line_addr, int poison,
                           svBitVecVal* check) {
  ard::Ddr5Codec d5;
  std::vector<uint8_t> data = vec_to_bytes(line, 64);
  std::vector<uint8_t> out;
  for (int h = 0; h < ard::Ddr5Codec::HALVES; ++h) {
    std::vector<uint8_t> c = d5.encode_half(data, h, static_cast<uint32_t>(line_addr), poison != 0,
                                            true);
    out.insert(out.end(), c.begin(), c.end());
  }
  bytes_to_vec(out, check, 4);
}

// Decoding of both codewords of a received line against the expected line address, with up
// to two marked x4 devices (mvalid bit i: mark i in force, devices mdev0, mdev1); the class of
// each half in cls0 and cls1, and the line's class (the worse) as the result.
int ard_model_ddr5_decode(const svBitVecVal* line, const svBitVecVal* check, int line_addr,
                          int mvalid, int mdev0, int mdev1, int* cls0, int* cls1) {
  ard::Ddr5Codec d5;
  std::vector<uint8_t> data = vec_to_bytes(line, 64);
  std::vector<uint8_t> cb = vec_to_bytes(check, 16);
  std::vector<uint8_t> chk[2] = {std::vector<uint8_t>(cb.begin(), cb.begin() + 8),
                                 std::vector<uint8_t>(cb.begin() + 8, cb.end())};
  std::vector<int> marks = d5.codec().applied_marks(mvalid, mdev0, mdev1);
  ard::Ddr5Codec::LineResult r =
      d5.decode(data, chk, static_cast<uint32_t>(line_addr), true, marks);
  *cls0 = r.half[0].cls;
  *cls1 = r.half[1].cls;
  return r.cls;
}

// Self-test of the DDR5 address map and two-codeword line, from the specification's rules:
// sequential lines alternate subchannels by default; each coordinate field comes from the
// index bits named on the units page; single row bits flip the bank fields the page names; a
// hash mask flips the subchannel by the parity of its bits; a moved select bit leaves the other fields in order; a clean line decodes clean; an x4
// device error in one half is CE of that half; errors in both halves give CE; a poisoned line
// is POISON; swapped halves and a line of the other subchannel are ADDR. Returns the number of
// failed checks.
int ard_model_ddr5_line_selftest() {
  int fails = 0;
  auto expect = [&](bool ok, const char* what) {
    if (!ok) {
      ++fails;
      std::printf("DDR5 line self-test: FAILED: %s\n", what);
    }
  };
  ard::Ddr5Map m;
  for (uint64_t i = 0; i < 64; ++i) {
    expect(m.map(i << 6).subch == static_cast<int>(i & 1), "sequential lines alternate");
  }
  // Default layout: subchannel AXI bit 6, bank group 9:7, column 16:10, bank 18:17, rank 19,
  // row 36:20. Row 0x1B3C5 has an even number of set bits under each of the three hash masks
  // (odd bits 7, 9, 13, 15; even bits 0, 2, 6, 8, 12, 16; R0, R1, R4, R5, .. bits 0, 8, 9, 12,
  // 13, 16), so it leaves the bank fields as selected.
  const uint64_t a = (uint64_t{5} << 7) | (uint64_t{0x5A} << 10) | (uint64_t{2} << 17) |
                     (uint64_t{1} << 19) | (uint64_t{0x1B3C5} << 20) | (uint64_t{1} << 6);
  ard::Ddr5Map::Coord c = m.map(a);
  expect(c.subch == 1 && c.col == 0x5A && c.bg == 5 && c.ba == 2 && c.rank == 1 &&
             c.row == 0x1B3C5 && c.mapped,
         "field positions of the default map");
  expect(m.line_addr(a) == ((1u << 30) | (1u << 29) | (5u << 26) | (2u << 24) |
                            (0x1B3C5u << 7) | 0x5Au),
         "line address layout");
  // Row R4 alone (even, and in the R0, R1, R4, R5 mask): BG1, BG2 and BA0 flip; R5 alone (odd,
  // in that mask): BG0, BG2 and BA1 flip; the rank is not hashed.
  const uint64_t a4 = (uint64_t{5} << 7) | (uint64_t{2} << 17) | (uint64_t{1} << 24);
  c = m.map(a4);
  expect(c.bg == 3 && c.ba == 3 && c.rank == 0 && c.row == 0x10, "bank hashing by row bit R4");
  const uint64_t a5 = (uint64_t{5} << 7) | (uint64_t{2} << 17) | (uint64_t{1} << 25);
  c = m.map(a5);
  expect(c.bg == 0 && c.ba == 0 && c.rank == 0 && c.row == 0x20, "bank hashing by row bit R5");
  expect(!m.map(uint64_t{1} << (6 + ard::Ddr5Map::INDEX_W)).mapped, "address outside the map");
  m.hash = 0x00000300u;  // index bits 8 and 9
  expect(m.map(uint64_t{1} << (6 + 8)).subch == 1, "hash: one masked bit flips the subchannel");
  expect(m.map(uint64_t{3} << (6 + 8)).subch == 0, "hash: two masked bits cancel");
  m.hash = 0;
  m.sel = 3;
  // Index bits 4..0 = 11111 with the select bit 3: the remaining bits 0..2 and 4 close up to
  // 1111, bank group 7 and column 1.
  c = m.map((uint64_t{1} << (6 + 3)) | (uint64_t{0x7} << 6) | (uint64_t{1} << (6 + 4)));
  expect(c.subch == 1 && c.bg == 7 && c.col == 1, "moved select bit: the other bits close up");
  // Two-codeword line.
  ard::Ddr5Codec d5;
  std::vector<uint8_t> line(64);
  uint32_t rng = 0x1234567u;
  for (auto& b : line) {
    rng = rng * 1103515245u + 12345u;
    b = static_cast<uint8_t>(rng >> 16);
  }
  const uint32_t addr = 0x2345678u | (1u << 30);
  std::vector<uint8_t> chk[2];
  for (int h = 0; h < 2; ++h) chk[h] = d5.encode_half(line, h, addr, false, true);
  std::vector<int> none;
  ard::Ddr5Codec::LineResult r = d5.decode(line, chk, addr, true, none);
  expect(r.cls == ard::ERR_NONE, "clean line");
  std::vector<uint8_t> bad = line;
  // Line bit beat * 32 + dq of half h is pin DQdq on beat 8h + beat of the burst.
  auto flip = [&](int h, int dq, int beat) {
    const int bit = 256 * h + beat * 32 + dq;
    bad[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
  };
  for (int dq = 4; dq < 8; ++dq) {
    for (int beat = 0; beat < 8; beat += 1 + (dq % 2)) flip(0, dq, beat);  // device 1, half 0
  }
  r = d5.decode(bad, chk, addr, true, none);
  expect(r.half[0].cls == ard::ERR_CE && r.half[1].cls == ard::ERR_NONE && r.cls == ard::ERR_CE &&
             r.worse == 0 && r.half[0].err_dev == 1,
         "x4 device error in half 0");
  for (int dq = 16; dq < 20; ++dq) flip(1, dq, dq % 8);  // device 4, half 1
  r = d5.decode(bad, chk, addr, true, none);
  expect(r.half[0].cls == ard::ERR_CE && r.half[1].cls == ard::ERR_CE && r.cls == ard::ERR_CE,
         "x4 device errors in both halves");
  std::vector<uint8_t> swapped(line.begin() + 32, line.end());
  swapped.insert(swapped.end(), line.begin(), line.begin() + 32);
  std::vector<uint8_t> chk_sw[2] = {chk[1], chk[0]};
  r = d5.decode(swapped, chk_sw, addr, true, none);
  expect(r.half[0].cls == ard::ERR_ADDR && r.half[1].cls == ard::ERR_ADDR && r.cls == ard::ERR_ADDR,
         "swapped halves");
  r = d5.decode(line, chk, addr ^ (1u << 30), true, none);
  expect(r.cls == ard::ERR_ADDR && r.half[0].addr_rx == addr, "line of the other subchannel");
  std::vector<uint8_t> chk_p[2];
  for (int h = 0; h < 2; ++h) chk_p[h] = d5.encode_half(line, h, addr, true, true);
  r = d5.decode(line, chk_p, addr, true, none);
  expect(r.cls == ard::ERR_POISON, "poisoned line");
  std::printf("DDR5 line self-test: %d failed checks\n", fails);
  return fails;
}

}  // extern "C"
