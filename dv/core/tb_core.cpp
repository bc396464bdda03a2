// Testbench for gw_sched, gw_round and gw_result against a row model of the trace layout
#define OPENSSL_SUPPRESS_DEPRECATED
#include <openssl/ripemd.h>
#include <openssl/sha.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <initializer_list>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_core.h"
#include "verilated.h"

namespace {

using State = std::array<uint32_t, 8>;
using Words = std::array<uint32_t, 16>;
using Digest = std::array<uint8_t, 32>;

constexpr State kIv = {0x6a09e667, 0xbb67ae85, 0x3c6ef372, 0xa54ff53a,
                       0x510e527f, 0x9b05688c, 0x1f83d9ab, 0x5be0cd19};

constexpr uint32_t kK[64] = {
    0x428a2f98, 0x71374491, 0xb5c0fbcf, 0xe9b5dba5, 0x3956c25b, 0x59f111f1, 0x923f82a4,
    0xab1c5ed5, 0xd807aa98, 0x12835b01, 0x243185be, 0x550c7dc3, 0x72be5d74, 0x80deb1fe,
    0x9bdc06a7, 0xc19bf174, 0xe49b69c1, 0xefbe4786, 0x0fc19dc6, 0x240ca1cc, 0x2de92c6f,
    0x4a7484aa, 0x5cb0a9dc, 0x76f988da, 0x983e5152, 0xa831c66d, 0xb00327c8, 0xbf597fc7,
    0xc6e00bf3, 0xd5a79147, 0x06ca6351, 0x14292967, 0x27b70a85, 0x2e1b2138, 0x4d2c6dfc,
    0x53380d13, 0x650a7354, 0x766a0abb, 0x81c2c92e, 0x92722c85, 0xa2bfe8a1, 0xa81a664b,
    0xc24b8b70, 0xc76c51a3, 0xd192e819, 0xd6990624, 0xf40e3585, 0x106aa070, 0x19a4c116,
    0x1e376c08, 0x2748774c, 0x34b0bcb5, 0x391c0cb3, 0x4ed8aa4a, 0x5b9cca4f, 0x682e6ff3,
    0x748f82ee, 0x78a5636f, 0x84c87814, 0x8cc70208, 0x90befffa, 0xa4506ceb, 0xbef9a3f7,
    0xc67178f2};

// Word slots and carry slots of a row record
enum : int { kA = 0, kE = 4, kW = 8, kK_ = 9, kNewA = 10, kNewE = 11 };
enum : int { kW2 = 12, kW7 = 13, kW15 = 14, kW16 = 15, kHIn = 0, kHOut = 8 };
enum : int { kCeLo = 0, kCeHi = 1, kCaLo = 2, kCaHi = 3, kCwLo = 4, kCwHi = 5 };

constexpr unsigned kHashSha256 = 0;
constexpr unsigned kHashRipemd160 = 3;

// Bit positions of row_rec_t
constexpr int kCtrlBits = 32;
constexpr int kWordBase = kCtrlBits;
constexpr int kCarryBase = kWordBase + 16 * 32;

uint32_t rotr(uint32_t x, int r) { return (x >> r) | (x << (32 - r)); }
uint32_t big_sigma0(uint32_t x) { return rotr(x, 2) ^ rotr(x, 13) ^ rotr(x, 22); }
uint32_t big_sigma1(uint32_t x) { return rotr(x, 6) ^ rotr(x, 11) ^ rotr(x, 25); }
uint32_t small_sigma0(uint32_t x) { return rotr(x, 7) ^ rotr(x, 18) ^ (x >> 3); }
uint32_t small_sigma1(uint32_t x) { return rotr(x, 17) ^ rotr(x, 19) ^ (x >> 10); }
uint32_t choose(uint32_t e, uint32_t f, uint32_t g) { return (e & f) ^ (~e & g); }
uint32_t majority(uint32_t a, uint32_t b, uint32_t c) { return (a & b) ^ (a & c) ^ (b & c); }

// Record kinds, for the consumer that paces itself like the decomposer
enum class Kind { kSha, kStep, kTail, kFeed };

struct RowRecord {
  Kind kind = Kind::kSha;
  uint32_t word[16] = {};
  uint32_t carry[16] = {};
  unsigned func = 0;
  unsigned split = 0;
  bool final_row = false;
  unsigned round = 0;
  bool first = false;
  bool last = false;
  bool cont = false;
  bool batch_last = false;
  unsigned slot = 0;
};

struct Flags {
  bool first;
  bool last;
  bool cont;
  bool batch_last;
  unsigned slot;
};

// A sum of words held as 16-bit halves, with the carry cell of each half
struct HalfSum {
  uint32_t sum;
  uint32_t carry_lo;
  uint32_t carry_hi;
};

HalfSum half_sum(std::initializer_list<uint32_t> terms) {
  uint32_t lo = 0;
  uint32_t hi = 0;
  for (uint32_t t : terms) {
    lo += t & 0xffff;
    hi += t >> 16;
  }
  HalfSum r;
  r.carry_lo = lo >> 16;
  hi += r.carry_lo;
  r.carry_hi = hi >> 16;
  r.sum = ((hi & 0xffff) << 16) | (lo & 0xffff);
  return r;
}

// The 65 rows of one block; returns H_out
State model_block(const State& h_in, const Words& m, const Flags& flags,
                  std::vector<RowRecord>& rows) {
  uint32_t w[64];
  uint32_t cw_lo[64] = {};
  uint32_t cw_hi[64] = {};
  for (int t = 0; t < 16; t++) w[t] = m[t];
  for (int t = 16; t < 64; t++) {
    HalfSum s = half_sum({small_sigma1(w[t - 2]), w[t - 7], small_sigma0(w[t - 15]), w[t - 16]});
    w[t] = s.sum;
    cw_lo[t] = s.carry_lo;
    cw_hi[t] = s.carry_hi;
  }

  State s = h_in;
  for (int t = 0; t < 64; t++) {
    RowRecord r;
    for (int i = 0; i < 8; i++) r.word[kA + i] = s[i];
    const uint32_t a = s[0], b = s[1], c = s[2], d = s[3];
    const uint32_t e = s[4], f = s[5], g = s[6], h = s[7];
    HalfSum ne = half_sum({d, h, big_sigma1(e), choose(e, f, g), kK[t], w[t]});
    HalfSum na = half_sum(
        {h, big_sigma1(e), choose(e, f, g), kK[t], w[t], big_sigma0(a), majority(a, b, c)});
    r.word[kW] = w[t];
    r.word[kK_] = kK[t];
    r.word[kNewA] = na.sum;
    r.word[kNewE] = ne.sum;
    if (t >= 16) {
      r.word[kW2] = w[t - 2];
      r.word[kW7] = w[t - 7];
      r.word[kW15] = w[t - 15];
      r.word[kW16] = w[t - 16];
    }
    r.carry[kCeLo] = ne.carry_lo;
    r.carry[kCeHi] = ne.carry_hi;
    r.carry[kCaLo] = na.carry_lo;
    r.carry[kCaHi] = na.carry_hi;
    r.carry[kCwLo] = cw_lo[t];
    r.carry[kCwHi] = cw_hi[t];
    r.round = t;
    r.first = flags.first;
    r.last = flags.last;
    r.cont = flags.cont;
    r.batch_last = flags.batch_last;
    r.slot = flags.slot;
    rows.push_back(r);
    s = {na.sum, a, b, c, ne.sum, e, f, g};
  }

  RowRecord fin;
  State h_out;
  for (int i = 0; i < 8; i++) {
    HalfSum hs = half_sum({h_in[i], s[i]});
    h_out[i] = hs.sum;
    fin.word[kHIn + i] = h_in[i];
    fin.word[kHOut + i] = hs.sum;
    fin.carry[2 * i] = hs.carry_lo;
    fin.carry[2 * i + 1] = hs.carry_hi;
  }
  fin.final_row = true;
  fin.round = 0;
  fin.first = flags.first;
  fin.last = flags.last;
  fin.cont = flags.cont;
  fin.batch_last = flags.batch_last;
  fin.slot = flags.slot;
  rows.push_back(fin);
  return h_out;
}

// RIPEMD-160 tables (Dobbertin, Bosselaers and Preneel)
using Chain = std::array<uint32_t, 5>;

constexpr Chain kRmdIv = {0x67452301, 0xefcdab89, 0x98badcfe, 0x10325476, 0xc3d2e1f0};
constexpr uint32_t kRmdKLeft[5] = {0x00000000, 0x5a827999, 0x6ed9eba1, 0x8f1bbcdc, 0xa953fd4e};
constexpr uint32_t kRmdKRight[5] = {0x50a28be6, 0x5c4dd124, 0x6d703ef3, 0x7a6d76e9, 0x00000000};

constexpr int kRmdWordLeft[80] = {
    0, 1,  2,  3,  4,  5,  6,  7,  8, 9,  10, 11, 12, 13, 14, 15, 7,  4,  13, 1,
    10, 6,  15, 3,  12, 0,  9,  5,  2, 14, 11, 8,  3,  10, 14, 4,  9,  15, 8,  1,
    2,  7,  0,  6,  13, 11, 5,  12, 1, 9,  11, 10, 0,  8,  12, 4,  13, 3,  7,  15,
    14, 5,  6,  2,  4,  0,  5,  9,  7, 12, 2,  10, 14, 1,  3,  8,  11, 6,  15, 13};
constexpr int kRmdWordRight[80] = {
    5,  14, 7,  0, 9, 2,  11, 4,  13, 6,  15, 8,  1,  10, 3,  12, 6,  11, 3,  7,
    0,  13, 5,  10, 14, 15, 8,  12, 4, 9,  1,  2,  15, 5,  1,  3,  7,  14, 6,  9,
    11, 8,  12, 2,  10, 0,  4,  13, 8, 6,  4,  1,  3,  11, 15, 0,  5,  12, 2,  13,
    9,  7,  10, 14, 12, 15, 10, 4,  1, 5,  8,  7,  6,  2,  13, 14, 0,  3,  9,  11};
constexpr int kRmdShiftLeft[80] = {
    11, 14, 15, 12, 5,  8,  7,  9,  11, 13, 14, 15, 6,  7,  9,  8,  7,  6,  8,  13,
    11, 9,  7,  15, 7,  12, 15, 9,  11, 7,  13, 12, 11, 13, 6,  7,  14, 9,  13, 15,
    14, 8,  13, 6,  5,  12, 7,  5,  11, 12, 14, 15, 14, 15, 9,  8,  9,  14, 5,  6,
    8,  6,  5,  12, 9,  15, 5,  11, 6,  8,  13, 12, 5,  12, 13, 14, 11, 8,  5,  6};
constexpr int kRmdShiftRight[80] = {
    8,  9,  9,  11, 13, 15, 15, 5,  7,  7,  8,  11, 14, 14, 12, 6,  9,  13, 15, 7,
    12, 8,  9,  11, 7,  7,  12, 7,  6,  15, 13, 11, 9,  7,  15, 11, 8,  6,  6,  14,
    12, 13, 5,  14, 13, 13, 7,  5,  15, 5,  8,  11, 14, 14, 6,  14, 6,  9,  12, 9,
    12, 5,  15, 8,  8,  5,  12, 9,  12, 5,  14, 6,  8,  13, 6,  5,  15, 13, 11, 11};

// Step-lines that introduce a word
constexpr int kIntroLeft[] = {0, 1, 2, 3, 4, 6, 8, 10, 12};
constexpr int kIntroRight[] = {0, 1, 2, 4, 6, 8, 10};

uint32_t rotl(uint32_t x, int n) { return n == 0 ? x : (x << n) | (x >> (32 - n)); }

uint32_t rmd_function(unsigned f, uint32_t b, uint32_t c, uint32_t d) {
  switch (f) {
    case 0: return b ^ c ^ d;
    case 1: return (b & c) | (~b & d);
    case 2: return (b | ~c) ^ d;
    case 3: return (b & d) | (c & ~d);
    default: return b ^ (c | ~d);
  }
}

struct Line {
  uint32_t a, b, c, d, e;
};

// Words of the block's 41 rows in record order; returns the next chaining state
Chain model_rmd_block(const Chain& h, const Words& x, const Flags& flags,
                      std::vector<RowRecord>& rows) {
  auto stamp = [&](RowRecord& r, unsigned row) {
    r.round = row;
    r.first = flags.first;
    r.last = flags.last;
    r.cont = flags.cont;
    r.batch_last = flags.batch_last;
    r.slot = flags.slot;
  };

  Line line[2] = {{h[0], h[1], h[2], h[3], h[4]}, {h[0], h[1], h[2], h[3], h[4]}};
  bool seen[16] = {};
  for (unsigned k = 0; k < 40; k++) {
    for (int n = 0; n < 4; n++) {
      const int side = n & 1;
      const int j = 2 * int(k) + (n >> 1);
      const int round = j / 16;
      const unsigned func = side == 0 ? round : 4 - round;
      const int word = side == 0 ? kRmdWordLeft[j] : kRmdWordRight[j];
      const int shift = side == 0 ? kRmdShiftLeft[j] : kRmdShiftRight[j];
      const uint32_t constant = side == 0 ? kRmdKLeft[round] : kRmdKRight[round];
      Line& l = line[side];

      RowRecord r;
      r.kind = Kind::kStep;
      const uint32_t f = rmd_function(func, l.b, l.c, l.d);
      const bool intro = !seen[word];
      seen[word] = true;
      const uint32_t x_cell = intro ? x[word] : 0;
      HalfSum s = half_sum({l.a, f, x[word], constant});
      HalfSum t = half_sum({rotl(s.sum, shift), l.e});
      r.word[0] = s.sum;
      r.word[1] = t.sum;
      r.word[2] = f;
      r.word[3] = x_cell;
      r.word[4] = l.b;
      r.word[5] = l.c;
      r.word[6] = l.d;
      r.carry[0] = s.carry_lo;
      r.carry[1] = s.carry_hi;
      r.carry[2] = t.carry_lo;
      r.carry[3] = t.carry_hi;
      r.func = func;
      r.split = (32 - shift) % 4;
      stamp(r, k);
      rows.push_back(r);
      l = {l.e, t.sum, l.b, rotl(l.c, 10), l.d};
    }

    RowRecord tail;
    tail.kind = Kind::kTail;
    if (k == 0) {
      tail.word[0] = h[0];
      tail.word[1] = h[4];
      tail.word[4] = h[1];
      tail.word[5] = h[2];
      tail.word[6] = h[3];
    }
    stamp(tail, k);
    rows.push_back(tail);
  }

  const Line& left = line[0];
  const Line& right = line[1];
  const uint32_t terms[5][3] = {{h[1], left.c, right.d},
                                {h[2], left.d, right.e},
                                {h[3], left.e, right.a},
                                {h[4], left.a, right.b},
                                {h[0], left.b, right.c}};
  RowRecord feed;
  feed.kind = Kind::kFeed;
  Chain out;
  for (int i = 0; i < 5; i++) {
    HalfSum hs = half_sum({terms[i][0], terms[i][1], terms[i][2]});
    out[i] = hs.sum;
    feed.word[i] = hs.sum;
    feed.carry[2 * i] = hs.carry_lo;
    feed.carry[2 * i + 1] = hs.carry_hi;
  }
  feed.word[5] = left.b;
  feed.word[6] = right.b;
  feed.final_row = true;
  stamp(feed, 40);
  rows.push_back(feed);
  return out;
}

Digest state_bytes(const State& s) {
  Digest d;
  for (int i = 0; i < 8; i++)
    for (int j = 0; j < 4; j++) d[4 * i + j] = (s[i] >> (24 - 8 * j)) & 0xff;
  return d;
}

std::string hex(const Digest& d) {
  std::string out;
  char buf[3];
  for (uint8_t b : d) {
    snprintf(buf, sizeof buf, "%02x", b);
    out += buf;
  }
  return out;
}

// One message or continuation entry of a batch
struct Entry {
  std::string name;
  bool ripemd = false;
  bool cont = false;
  std::vector<uint32_t> chain;
  std::vector<Words> blocks;
  Digest expect{};
};

Words block_words(const uint8_t* bytes) {
  Words w;
  for (int t = 0; t < 16; t++)
    w[t] = (uint32_t(bytes[4 * t]) << 24) | (uint32_t(bytes[4 * t + 1]) << 16) |
           (uint32_t(bytes[4 * t + 2]) << 8) | uint32_t(bytes[4 * t + 3]);
  return w;
}

Entry message_entry(const std::string& name, const std::vector<uint8_t>& msg) {
  Entry e;
  e.name = name;
  e.chain.assign(kIv.begin(), kIv.end());
  std::vector<uint8_t> padded = msg;
  padded.push_back(0x80);
  while (padded.size() % 64 != 56) padded.push_back(0);
  const uint64_t bits = uint64_t(msg.size()) * 8;
  for (int i = 7; i >= 0; i--) padded.push_back((bits >> (8 * i)) & 0xff);
  for (size_t off = 0; off < padded.size(); off += 64) e.blocks.push_back(block_words(&padded[off]));
  SHA256(msg.data(), msg.size(), e.expect.data());
  return e;
}

// OpenSSL carries the chaining state through whole blocks
Entry continuation_entry(const std::string& name, const State& chain,
                         const std::vector<std::vector<uint8_t>>& blocks) {
  Entry e;
  e.name = name;
  e.cont = true;
  e.chain.assign(chain.begin(), chain.end());
  SHA256_CTX ctx;
  SHA256_Init(&ctx);
  for (int i = 0; i < 8; i++) ctx.h[i] = chain[i];
  for (const auto& b : blocks) {
    e.blocks.push_back(block_words(b.data()));
    SHA256_Transform(&ctx, b.data());
  }
  State out;
  for (int i = 0; i < 8; i++) out[i] = ctx.h[i];
  e.expect = state_bytes(out);
  return e;
}

Words block_words_le(const uint8_t* bytes) {
  Words w;
  for (int t = 0; t < 16; t++)
    w[t] = uint32_t(bytes[4 * t]) | (uint32_t(bytes[4 * t + 1]) << 8) |
           (uint32_t(bytes[4 * t + 2]) << 16) | (uint32_t(bytes[4 * t + 3]) << 24);
  return w;
}

// h0' to h4' little-endian, then 12 zero bytes
Digest chain_bytes(const Chain& h) {
  Digest d{};
  for (int i = 0; i < 5; i++)
    for (int j = 0; j < 4; j++) d[4 * i + j] = (h[i] >> (8 * j)) & 0xff;
  return d;
}

Entry rmd_message_entry(const std::string& name, const std::vector<uint8_t>& msg) {
  Entry e;
  e.name = name;
  e.ripemd = true;
  e.chain.assign(kRmdIv.begin(), kRmdIv.end());
  std::vector<uint8_t> padded = msg;
  padded.push_back(0x80);
  while (padded.size() % 64 != 56) padded.push_back(0);
  const uint64_t bits = uint64_t(msg.size()) * 8;
  for (int i = 0; i < 8; i++) padded.push_back((bits >> (8 * i)) & 0xff);
  for (size_t off = 0; off < padded.size(); off += 64)
    e.blocks.push_back(block_words_le(&padded[off]));
  RIPEMD160(msg.data(), msg.size(), e.expect.data());
  return e;
}

Entry rmd_continuation_entry(const std::string& name, const Chain& chain,
                             const std::vector<std::vector<uint8_t>>& blocks) {
  Entry e;
  e.name = name;
  e.ripemd = true;
  e.cont = true;
  e.chain.assign(chain.begin(), chain.end());
  RIPEMD160_CTX ctx;
  RIPEMD160_Init(&ctx);
  ctx.A = chain[0];
  ctx.B = chain[1];
  ctx.C = chain[2];
  ctx.D = chain[3];
  ctx.E = chain[4];
  for (const auto& b : blocks) {
    e.blocks.push_back(block_words_le(b.data()));
    RIPEMD160_Transform(&ctx, b.data());
  }
  e.expect = chain_bytes({ctx.A, ctx.B, ctx.C, ctx.D, ctx.E});
  return e;
}

Chain rmd_prefix_state(const std::vector<uint8_t>& prefix) {
  RIPEMD160_CTX ctx;
  RIPEMD160_Init(&ctx);
  for (size_t off = 0; off + 64 <= prefix.size(); off += 64) RIPEMD160_Transform(&ctx, &prefix[off]);
  return {ctx.A, ctx.B, ctx.C, ctx.D, ctx.E};
}

State openssl_prefix_state(const std::vector<uint8_t>& prefix) {
  SHA256_CTX ctx;
  SHA256_Init(&ctx);
  for (size_t off = 0; off + 64 <= prefix.size(); off += 64) SHA256_Transform(&ctx, &prefix[off]);
  State s;
  for (int i = 0; i < 8; i++) s[i] = ctx.h[i];
  return s;
}

struct BlkWord {
  bool chain;
  uint32_t word;
  Flags flags;
};

struct Result {
  uint64_t addr;
  Digest data;
  std::string name;
};

// Probabilities of valid or ready per port. A non-zero decomp_rate takes rows
// like the decomposer, one every that many cycles with one in reserve, and
// beat_rows holds each result beat until up to that many further rows have
// gone, as the writer does when trace bursts were issued ahead of it. With
// paced set, records are taken as the decomposer takes RIPEMD-160 records at
// one group a cycle: each is read in place for its first group and taken
// with its second, and the next must be valid when the last group of the
// record before has gone.
struct Knobs {
  double blk = 1.0;
  double row = 1.0;
  double cmd = 1.0;
  double data = 1.0;
  unsigned decomp_rate = 0;
  unsigned beat_rows = 0;
  bool paced = false;
};

struct Options {
  uint32_t seed = 1;
  std::string mode = "rows";
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, uint32_t seed) : ctx_(ctx), rng_(seed) {
    top_ = std::make_unique<Vtb_core>(ctx_);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->cfg_start = 0;
    top_->cfg_stop = 0;
    top_->cfg_hash = kHashSha256;
    top_->blk_valid = 0;
    top_->row_ready = 0;
    top_->res_cmd_ready = 0;
    top_->res_ready = 0;
  }

  ~Harness() { top_->final(); }

  bool failed() const { return errors_ != 0 || ctx_->gotError(); }
  uint64_t cycle() const { return cycle_; }
  unsigned bubbles() const { return bubbles_; }
  unsigned feed_waits() const { return feed_waits_; }
  unsigned max_gap() const { return max_gap_; }
  uint64_t rows_checked() const { return rows_checked_; }
  uint64_t results_checked() const { return results_checked_; }

  void reset(int cycles) {
    top_->rst_n = 0;
    clear_queues();
    for (int i = 0; i < cycles; i++) step();
    top_->rst_n = 1;
  }

  // Queue a batch: block words in, row records and results out
  void load(const std::vector<Entry>& entries, uint64_t result_base) {
    started_ = false;
    top_->cfg_hash = !entries.empty() && entries.front().ripemd ? kHashRipemd160 : kHashSha256;
    top_->cfg_result_base = result_base;
    top_->cfg_start = 1;
    step();
    top_->cfg_start = 0;
    for (size_t n = 0; n < entries.size(); n++) {
      const Entry& e = entries[n];
      State h{};
      Chain rh{};
      if (e.ripemd)
        std::copy(e.chain.begin(), e.chain.end(), rh.begin());
      else
        std::copy(e.chain.begin(), e.chain.end(), h.begin());
      for (size_t k = 0; k < e.blocks.size(); k++) {
        Flags f{k == 0, k + 1 == e.blocks.size(), e.cont, n + 1 == entries.size(), unsigned(n)};
        if (k == 0)
          for (uint32_t c : e.chain) blk_q_.push_back({true, c, f});
        for (uint32_t m : e.blocks[k]) blk_q_.push_back({false, m, f});
        std::vector<RowRecord> rows;
        if (e.ripemd)
          rh = model_rmd_block(rh, e.blocks[k], f, rows);
        else
          h = model_block(h, e.blocks[k], f, rows);
        for (const auto& r : rows) row_q_.push_back(r);
        blocks_due_++;
      }

      // The model must agree with OpenSSL before it judges the design
      const Digest model = e.ripemd ? chain_bytes(rh) : state_bytes(h);
      if (model != e.expect) {
        printf("FAIL model digest of %s: %s, OpenSSL %s\n", e.name.c_str(), hex(model).c_str(),
               hex(e.expect).c_str());
        errors_++;
      }
      res_q_.push_back({result_base + 32 * n, e.expect, e.name});
    }
  }

  bool drained() const {
    return blk_q_.empty() && row_q_.empty() && res_q_.empty() && top_->sched_empty &&
           top_->round_empty && top_->result_empty;
  }

  // Run until the batch is drained, failing at the watchdog limit
  bool run(const Knobs& knobs, uint64_t limit) {
    knobs_ = knobs;
    const uint64_t end = cycle_ + limit;
    while (!drained()) {
      if (cycle_ >= end) {
        printf("FAIL watchdog at cycle %llu: %zu words, %zu rows, %zu results left\n",
               (unsigned long long)cycle_, blk_q_.size(), row_q_.size(), res_q_.size());
        errors_++;
        return false;
      }
      step();
      if (failed()) return false;
    }

    // One block_done pulse per block
    if (blocks_done_ != blocks_due_) {
      printf("FAIL %u block_done pulses for %u blocks\n", blocks_done_, blocks_due_);
      errors_++;
    }
    blocks_done_ = 0;
    blocks_due_ = 0;
    return true;
  }

  // Run a number of cycles of the current batch, or until it drains
  bool advance(const Knobs& knobs, uint64_t cycles) {
    knobs_ = knobs;
    for (uint64_t i = 0; i < cycles && !drained(); i++) {
      step();
      if (failed()) return false;
    }
    return true;
  }

  // Run until an output event of the given kind, or until the batch drains
  bool advance_to(const Knobs& knobs, unsigned event, uint64_t limit) {
    knobs_ = knobs;
    for (uint64_t i = 0; i < limit && !drained(); i++) {
      top_->clk = 0;
      top_->eval();
      const bool hit = (event == 0 && top_->res_cmd_valid) || (event == 1 && top_->res_valid) ||
                       (event == 2 && top_->row_valid && read_record().final_row) ||
                       (event == 3 && top_->blk_valid && top_->blk_kind && top_->blk_ready);
      if (hit) return true;
      step();
      if (failed()) return false;
    }
    return true;
  }

  // Hold batch stop and check that every unit drops everything
  bool interrupt(unsigned stop_cycles) {
    top_->cfg_stop = 1;
    stopping_ = true;
    clear_queues();
    for (unsigned i = 0; i < stop_cycles; i++) {
      step();
      if (failed()) return false;
    }
    if (!top_->sched_empty || !top_->round_empty || !top_->result_empty) {
      printf("FAIL not empty after %u cycles of batch stop\n", stop_cycles);
      errors_++;
    }
    top_->cfg_stop = 0;
    stopping_ = false;
    top_->blk_valid = 0;
    step();
    return !failed();
  }

 private:
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  void clear_queues() {
    blk_q_.clear();
    row_q_.clear();
    res_q_.clear();
    cmd_seen_ = false;
    top_->blk_valid = 0;
    blocks_done_ = 0;
    blocks_due_ = 0;
    decomp_left_ = 0;
    decomp_pending_ = false;
    first_loaded_ = false;
    next_first_ = 0;
    started_ = false;
    since_row_ = 0;
  }

  uint32_t rec_bits(int lo, int width) const {
    uint32_t v = 0;
    for (int b = 0; b < width; b++) {
      const int bit = lo + b;
      if ((top_->row_rec[bit / 32] >> (bit % 32)) & 1) v |= 1u << b;
    }
    return v;
  }

  RowRecord read_record() const {
    RowRecord r;
    r.slot = rec_bits(0, 16);
    r.batch_last = rec_bits(16, 1);
    r.cont = rec_bits(17, 1);
    r.last = rec_bits(18, 1);
    r.first = rec_bits(19, 1);
    r.round = rec_bits(20, 6);
    r.final_row = rec_bits(26, 1);
    r.split = rec_bits(27, 2);
    r.func = rec_bits(29, 3);
    for (int k = 0; k < 16; k++) r.word[k] = rec_bits(kWordBase + 32 * k, 32);
    for (int k = 0; k < 16; k++) r.carry[k] = rec_bits(kCarryBase + 3 * k, 3);
    return r;
  }

  void check_row() {
    if (row_q_.empty()) {
      printf("FAIL cycle %llu: row record with none expected\n", (unsigned long long)cycle_);
      errors_++;
      return;
    }
    const RowRecord want = row_q_.front();
    row_q_.pop_front();
    last_kind_ = want.kind;
    const RowRecord got = read_record();
    bool ok = got.final_row == want.final_row && got.round == want.round &&
              got.func == want.func && got.split == want.split &&
              got.first == want.first && got.last == want.last && got.cont == want.cont &&
              got.batch_last == want.batch_last && got.slot == want.slot;
    for (int k = 0; k < 16; k++) ok = ok && got.word[k] == want.word[k];
    for (int k = 0; k < 16; k++) ok = ok && got.carry[k] == want.carry[k];
    rows_checked_++;
    if (ok) return;
    errors_++;
    printf("FAIL cycle %llu: row slot %u round %u final %d kind %d differs\n",
           (unsigned long long)cycle_, want.slot, want.round, want.final_row, int(want.kind));
    printf("  ctrl got  final %d round %u first %d last %d cont %d batch_last %d slot %u"
           " func %u split %u\n",
           got.final_row, got.round, got.first, got.last, got.cont, got.batch_last, got.slot,
           got.func, got.split);
    printf("  ctrl want final %d round %u first %d last %d cont %d batch_last %d slot %u"
           " func %u split %u\n",
           want.final_row, want.round, want.first, want.last, want.cont, want.batch_last,
           want.slot, want.func, want.split);
    for (int k = 0; k < 16; k++)
      if (got.word[k] != want.word[k])
        printf("  word %2d got %08x want %08x\n", k, got.word[k], want.word[k]);
    for (int k = 0; k < 16; k++)
      if (got.carry[k] != want.carry[k])
        printf("  carry %2d got %u want %u\n", k, got.carry[k], want.carry[k]);
  }

  void check_cmd() {
    if (res_q_.empty() || cmd_seen_) {
      printf("FAIL cycle %llu: unexpected result command\n", (unsigned long long)cycle_);
      errors_++;
      return;
    }
    const Result& want = res_q_.front();
    if (top_->res_cmd_addr != want.addr || top_->res_cmd_beats != 1) {
      printf("FAIL cycle %llu: result command for %s at %llx, %u beats, want %llx\n",
             (unsigned long long)cycle_, want.name.c_str(),
             (unsigned long long)top_->res_cmd_addr, top_->res_cmd_beats,
             (unsigned long long)want.addr);
      errors_++;
    }
    cmd_seen_ = true;
    rows_since_cmd_ = 0;
    beat_hold_ = knobs_.beat_rows ? rng_() % (knobs_.beat_rows + 1) : 0;
  }

  void check_data() {
    if (res_q_.empty() || !cmd_seen_) {
      printf("FAIL cycle %llu: result beat without its command\n", (unsigned long long)cycle_);
      errors_++;
      return;
    }
    const Result want = res_q_.front();
    res_q_.pop_front();
    cmd_seen_ = false;
    Digest got;
    for (int k = 0; k < 32; k++) got[k] = (top_->res_data[k / 4] >> (8 * (k % 4))) & 0xff;
    bool strb_ok = top_->res_strb == 0xffffffffu;
    results_checked_++;
    if (got != want.data || !strb_ok) {
      printf("FAIL cycle %llu: result of %s is %s, want %s, strb %08x\n",
             (unsigned long long)cycle_, want.name.c_str(), hex(got).c_str(),
             hex(want.data).c_str(), top_->res_strb);
      errors_++;
    }
  }

  void drive_blk() {
    if (stopping_) {
      // Upstream may still offer words during batch stop, and they must be dropped
      top_->blk_valid = uniform() < 0.5;
      top_->blk_kind = uniform() < 0.3;
      top_->blk_word = rng_();
      return;
    }
    if (top_->blk_valid || blk_q_.empty()) return;
    if (uniform() >= knobs_.blk) return;
    const BlkWord& b = blk_q_.front();
    top_->blk_valid = 1;
    top_->blk_kind = b.chain;
    top_->blk_word = b.word;
    top_->blk_first = b.flags.first;
    top_->blk_last = b.flags.last;
    top_->blk_cont = b.flags.cont;
    top_->blk_batch_last = b.flags.batch_last;
    top_->blk_slot = b.flags.slot;
  }

  void step() {
    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(5);

    const bool blk_fire = top_->blk_valid && top_->blk_ready;
    const bool row_fire = top_->row_valid && top_->row_ready;
    const bool cmd_fire = top_->res_cmd_valid && top_->res_cmd_ready;
    const bool data_fire = top_->res_valid && top_->res_ready;
    if (top_->rst_n && !stopping_) {
      if (top_->block_done) blocks_done_++;
      if (row_fire) check_row();
      if (cmd_fire) check_cmd();
      if (data_fire) check_data();
    }
    if (stopping_ && (top_->row_valid || top_->res_cmd_valid || top_->res_valid)) {
      printf("FAIL cycle %llu: output valid during batch stop\n", (unsigned long long)cycle_);
      errors_++;
    }

    if (knobs_.paced) pace(row_fire);

    // Record gaps seen by a consumer that takes rows at the decomposer rate
    if (row_fire) {
      rows_since_cmd_++;
      started_ = true;
      if (since_row_ > max_gap_) max_gap_ = since_row_;
      since_row_ = 0;
    } else if (started_ && !top_->row_valid) {
      since_row_++;
    }

    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(5);
    cycle_++;

    if (blk_fire) {
      if (!stopping_ && top_->rst_n) blk_q_.pop_front();
      top_->blk_valid = 0;
    }
    drive_blk();

    if (knobs_.paced) {
      top_->row_ready = first_loaded_;
    } else if (knobs_.decomp_rate != 0) {
      if (row_fire) decomp_pending_ = true;
      if (decomp_left_ > 0) decomp_left_--;
      if (decomp_left_ == 0 && decomp_pending_) {
        decomp_pending_ = false;
        decomp_left_ = knobs_.decomp_rate;
      } else if (decomp_left_ == 0 && started_ && !row_q_.empty()) {
        bubbles_++;
      }
      top_->row_ready = !decomp_pending_;
    } else {
      top_->row_ready = uniform() < knobs_.row;
    }
    top_->res_cmd_ready = uniform() < knobs_.cmd;
    top_->res_ready =
        uniform() < knobs_.data && (rows_since_cmd_ >= beat_hold_ || row_q_.empty());
  }

  static unsigned record_groups(Kind kind) {
    switch (kind) {
      case Kind::kStep: return 10;
      case Kind::kTail: return 9;
      default: return 49;
    }
  }

  // Waits next to a feed-forward record are counted apart from waits inside a block
  void pace(bool row_fire) {
    if (row_fire) {
      first_loaded_ = false;
      next_first_ = cycle_ + record_groups(last_kind_) - 1;
      return;
    }
    if (first_loaded_ || cycle_ < next_first_) return;
    if (top_->row_valid) {
      first_loaded_ = true;
    } else if (started_ && !row_q_.empty()) {
      if (last_kind_ == Kind::kFeed || row_q_.front().kind == Kind::kFeed)
        feed_waits_++;
      else
        bubbles_++;
    }
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_core> top_;
  std::mt19937 rng_;
  Knobs knobs_;
  uint64_t cycle_ = 0;
  std::deque<BlkWord> blk_q_;
  std::deque<RowRecord> row_q_;
  std::deque<Result> res_q_;
  bool cmd_seen_ = false;
  bool stopping_ = false;
  unsigned decomp_left_ = 0;
  bool decomp_pending_ = false;
  bool started_ = false;
  unsigned since_row_ = 0;
  unsigned rows_since_cmd_ = 0;
  unsigned beat_hold_ = 0;
  unsigned max_gap_ = 0;
  unsigned bubbles_ = 0;
  unsigned feed_waits_ = 0;
  unsigned blocks_done_ = 0;
  unsigned blocks_due_ = 0;
  Kind last_kind_ = Kind::kSha;
  bool first_loaded_ = false;
  uint64_t next_first_ = 0;
  unsigned errors_ = 0;
  uint64_t rows_checked_ = 0;
  uint64_t results_checked_ = 0;
};

std::vector<uint8_t> bytes_of(const std::string& s) { return {s.begin(), s.end()}; }

std::vector<uint8_t> random_bytes(std::mt19937& rng, size_t n) {
  std::vector<uint8_t> v(n);
  for (auto& b : v) b = rng() & 0xff;
  return v;
}

State random_state(std::mt19937& rng) {
  State s;
  for (auto& w : s) w = rng();
  return s;
}

// SHA-256 test vectors (FIPS 180-2, appendix B)
bool known_vectors(std::vector<Entry>& out) {
  struct Vector {
    const char* name;
    const char* msg;
    const char* digest;
  };
  const Vector vectors[] = {
      {"abc", "abc", "ba7816bf8f01cfea414140de5dae2223b00361a396177a9cb410ff61f20015ad"},
      {"empty", "", "e3b0c44298fc1c149afbf4c8996fb92427ae41e4649b934ca495991b7852b855"},
      {"448-bit", "abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq",
       "248d6a61d20638b8e5c026930c3e6039a33ce45964ff2167f6ecedd419db06c1"},
  };
  bool ok = true;
  for (const auto& v : vectors) {
    Entry e = message_entry(v.name, bytes_of(v.msg));
    if (hex(e.expect) != v.digest) {
      printf("FAIL OpenSSL digest of %s is %s\n", v.name, hex(e.expect).c_str());
      ok = false;
    }
    out.push_back(e);
  }
  return ok;
}

// Hash-specific pieces of a random batch
template <typename Chaining>
struct EntryMaker {
  Entry (*message)(const std::string&, const std::vector<uint8_t>&);
  Entry (*continuation)(const std::string&, const Chaining&, const std::vector<std::vector<uint8_t>>&);
  bool (*vectors)(std::vector<Entry>&);
  Chaining (*prefix_state)(const std::vector<uint8_t>&);
  Chaining (*random_chaining)(std::mt19937&);
};

// Known answers, edge blocks and lengths, then random entries: messages,
// continuations of a message hashed in part, and continuations from a
// random chaining state
template <typename Chaining>
std::vector<Entry> random_entries(const EntryMaker<Chaining>& make, std::mt19937& rng, size_t count,
                                  bool with_vectors, bool& ok) {
  std::vector<Entry> entries;
  if (with_vectors) {
    ok = make.vectors(entries) && ok;
    entries.push_back(make.message("zeros-64", std::vector<uint8_t>(64, 0x00)));
    entries.push_back(make.message("ones-64", std::vector<uint8_t>(64, 0xff)));
    entries.push_back(make.continuation("cont-zero", Chaining{}, {std::vector<uint8_t>(64, 0x00)}));
    Chaining ones;
    ones.fill(0xffffffff);
    entries.push_back(make.continuation(
        "cont-ones", ones, {std::vector<uint8_t>(64, 0xff), std::vector<uint8_t>(64, 0xff)}));
    for (size_t len : {55, 56, 63, 64, 119, 120})
      entries.push_back(make.message("len-" + std::to_string(len), random_bytes(rng, len)));
  }
  while (entries.size() < count) {
    const unsigned pick = rng() % 4;
    const std::string name = "random-" + std::to_string(entries.size());
    if (pick == 0) {
      const std::vector<uint8_t> prefix = random_bytes(rng, 64 * (1 + rng() % 3));
      std::vector<std::vector<uint8_t>> blocks(1 + rng() % 3);
      for (auto& b : blocks) b = random_bytes(rng, 64);
      entries.push_back(make.continuation(name, make.prefix_state(prefix), blocks));
    } else if (pick == 1) {
      std::vector<std::vector<uint8_t>> blocks(1 + rng() % 2);
      for (auto& b : blocks) b = random_bytes(rng, 64);
      entries.push_back(make.continuation(name, make.random_chaining(rng), blocks));
    } else {
      entries.push_back(make.message(name, random_bytes(rng, rng() % 300)));
    }
  }
  return entries;
}

std::vector<Entry> random_batch(std::mt19937& rng, size_t count, bool with_vectors, bool& ok) {
  const EntryMaker<State> make{message_entry, continuation_entry, known_vectors, openssl_prefix_state,
                               random_state};
  return random_entries(make, rng, count, with_vectors, ok);
}

// RIPEMD-160 test vectors (Dobbertin, Bosselaers and Preneel)
bool rmd_known_vectors(std::vector<Entry>& out) {
  struct Vector {
    const char* name;
    const char* msg;
    const char* digest;
  };
  const Vector vectors[] = {
      {"empty", "", "9c1185a5c5e9fc54612808977ee8f548b2258d31"},
      {"abc", "abc", "8eb208f7e05d987a9b044a8e98c6b087f15a0bfc"},
      {"message digest", "message digest", "5d0689ef49d2fae572b881b123a85ffa21595f36"},
      {"448-bit", "abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq",
       "12a053384a9c0c88e405a06c27dcf49ada62eb2b"},
  };
  bool ok = true;
  for (const auto& v : vectors) {
    Entry e = rmd_message_entry(v.name, bytes_of(v.msg));
    const std::string want = std::string(v.digest) + std::string(24, '0');
    if (hex(e.expect) != want) {
      printf("FAIL OpenSSL digest of %s is %s\n", v.name, hex(e.expect).c_str());
      ok = false;
    }
    out.push_back(e);
  }
  return ok;
}

// First-use X cells of the model against the listed step-lines
bool rmd_intro_table() {
  std::vector<RowRecord> rows;
  Words x;
  for (int i = 0; i < 16; i++) x[i] = 0x01010101u * (i + 1);
  model_rmd_block(kRmdIv, x, Flags{true, true, false, true, 0}, rows);
  bool want[2][80] = {};
  for (int j : kIntroLeft) want[0][j] = true;
  for (int j : kIntroRight) want[1][j] = true;
  bool ok = true;
  for (const auto& r : rows) {
    if (r.kind != Kind::kStep) continue;
    const size_t at = &r - rows.data();
    const int line = int(at % 5) & 1;
    const int j = 2 * int(r.round) + int(at % 5) / 2;
    if ((r.word[3] != 0) != want[line][j]) {
      printf("FAIL model X cell of %s step %d\n", line ? "right" : "left", j);
      ok = false;
    }
  }
  return ok;
}

Chain random_chain(std::mt19937& rng) {
  Chain c;
  for (auto& w : c) w = rng();
  return c;
}

std::vector<Entry> rmd_random_batch(std::mt19937& rng, size_t count, bool with_vectors, bool& ok) {
  const EntryMaker<Chain> make{rmd_message_entry, rmd_continuation_entry, rmd_known_vectors, rmd_prefix_state,
                               random_chain};
  return random_entries(make, rng, count, with_vectors, ok);
}

size_t block_count(const std::vector<Entry>& entries) {
  size_t n = 0;
  for (const auto& e : entries) n += e.blocks.size();
  return n;
}

// Result bases near a 2 MiB boundary, so the slot offset carries into the top bits
uint64_t random_base(std::mt19937& rng) {
  const uint64_t high = (uint64_t(rng() & 0xffff) << 32) | (rng() & 0xffe00000u);
  return high + 0x200000 - 32 * (rng() % 16);
}

Options parse(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) o.seed = std::strtoul(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+mode=", 0) == 0) o.mode = arg.substr(6);
  }
  return o;
}

}  // namespace

int main(int argc, char** argv) {
  const Options opt = parse(argc, argv);
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  ctx->randSeed(opt.seed);
  ctx->commandArgs(argc, argv);
  printf("tb_core mode %s seed %u\n", opt.mode.c_str(), opt.seed);

  std::mt19937 rng(opt.seed);
  bool ok = true;
  {
    Harness h(ctx.get(), opt.seed ^ 0x5eed);
    h.reset(4);

    if (opt.mode == "rows") {
      // Backpressure from nothing to heavy, on every port
      const Knobs phases[] = {
          {1.0, 1.0, 1.0, 1.0, 0, 0},     {0.5, 0.3, 0.5, 0.5, 0, 0},
          {0.2, 0.9, 0.1, 0.2, 0, 0},     {1.0, 0.05, 1.0, 1.0, 0, 0},
          {0.8, 0.6, 0.05, 0.05, 0, 0},   {1.0, 0.5, 0.5, 1.0, 0, 12},
          {1.0, 1.0, 0.002, 0.002, 0, 0},
      };
      for (size_t p = 0; p < sizeof phases / sizeof phases[0] && ok; p++) {
        std::vector<Entry> entries = random_batch(rng, p == 0 ? 24 : 16, p < 2, ok);
        const size_t blocks = block_count(entries);
        h.load(entries, random_base(rng));
        ok = h.run(phases[p], 200000 + blocks * 65 * 200) && ok;
        printf("phase %zu: %zu entries, %zu blocks, cycle %llu\n", p, entries.size(), blocks,
               (unsigned long long)h.cycle());
      }
    } else if (opt.mode == "stream") {
      // A consumer at the decomposer's pace must never wait for a record
      for (unsigned rate : {49u, 98u}) {
        std::vector<Entry> entries = random_batch(rng, 12, rate == 49, ok);
        const size_t blocks = block_count(entries);
        h.load(entries, random_base(rng));
        const unsigned before = h.bubbles();
        ok = h.run({1.0, 1.0, 0.1, 0.1, rate, 10}, 100000 + blocks * 65 * rate * 2) && ok;
        printf("rate %u: %zu blocks, %u idle cycles, longest wait for a record %u\n", rate,
               blocks, h.bubbles() - before, h.max_gap());
      }
      if (h.bubbles() != 0) {
        printf("FAIL the consumer waited %u cycles for records\n", h.bubbles());
        ok = false;
      }
      // The next record must be ready within one row of the decomposer
      if (h.max_gap() >= 49) {
        printf("FAIL a record took %u cycles after the previous one\n", h.max_gap());
        ok = false;
      }
    } else if (opt.mode == "stop") {
      // Batch stop or reset at random points, each followed by a clean batch.
      // Every fifth break waits for a result, a finalization row or a
      // chaining word first.
      const Knobs knobs{0.7, 0.5, 0.3, 0.3, 0, 4};
      for (int trial = 0; trial < 40 && ok; trial++) {
        std::vector<Entry> broken = random_batch(rng, 6, false, ok);
        h.load(broken, random_base(rng));
        if (trial % 5 == 4) {
          ok = h.advance(knobs, rng() % 3000) && ok;
          ok = h.advance_to(knobs, rng() % 4, 100000) && ok;
        } else {
          ok = h.advance(knobs, rng() % (block_count(broken) * 65 * 30)) && ok;
        }
        if (trial % 4 == 3) {
          h.reset(1 + rng() % 4);
        } else {
          ok = h.interrupt(3 + rng() % 40) && ok;
        }
        std::vector<Entry> clean = random_batch(rng, 5, false, ok);
        h.load(clean, random_base(rng));
        ok = h.run(knobs, 100000 + block_count(clean) * 65 * 100) && ok;
      }
    } else if (opt.mode == "rmd_rows") {
      // Stalls on every port, and a SHA-256 batch between RIPEMD-160 batches
      ok = rmd_intro_table() && ok;
      const Knobs phases[] = {
          {1.0, 1.0, 1.0, 1.0, 0, 0},     {0.5, 0.3, 0.5, 0.5, 0, 0},
          {0.2, 0.9, 0.1, 0.2, 0, 0},     {1.0, 0.05, 1.0, 1.0, 0, 0},
          {0.8, 0.6, 0.05, 0.05, 0, 0},   {1.0, 0.5, 0.5, 1.0, 0, 12},
          {1.0, 1.0, 0.002, 0.002, 0, 0},
      };
      for (size_t p = 0; p < sizeof phases / sizeof phases[0] && ok; p++) {
        std::vector<Entry> entries = p == 3 ? random_batch(rng, 6, false, ok)
                                            : rmd_random_batch(rng, p == 0 ? 24 : 16, p < 2, ok);
        const size_t blocks = block_count(entries);
        h.load(entries, random_base(rng));
        ok = h.run(phases[p], 200000 + blocks * 65 * 200) && ok;
        printf("phase %zu: %s, %zu entries, %zu blocks, cycle %llu\n", p,
               entries.front().ripemd ? "RIPEMD-160" : "SHA-256", entries.size(), blocks,
               (unsigned long long)h.cycle());
      }
    } else if (opt.mode == "rmd_stream") {
      // A consumer at one group a cycle must not wait inside a block, and
      // only briefly next to a feed-forward record
      const unsigned feed_allowance = 16;
      std::vector<Entry> entries = rmd_random_batch(rng, 16, true, ok);
      std::vector<uint8_t> long_message = random_bytes(rng, 4096);
      entries.push_back(rmd_message_entry("long", long_message));
      const size_t blocks = block_count(entries);
      h.load(entries, random_base(rng));
      Knobs knobs{1.0, 1.0, 0.1, 0.1, 0, 10};
      knobs.paced = true;
      ok = h.run(knobs, 100000 + blocks * 41 * 49 * 2) && ok;
      printf("%zu blocks, %u cycles waited inside blocks, %u next to feed-forward records\n",
             blocks, h.bubbles(), h.feed_waits());
      if (h.bubbles() != 0) {
        printf("FAIL the consumer waited %u cycles for records inside blocks\n", h.bubbles());
        ok = false;
      }
      if (h.feed_waits() > feed_allowance * blocks) {
        printf("FAIL %u cycles waited next to feed-forward records, allowance %zu\n",
               h.feed_waits(), feed_allowance * blocks);
        ok = false;
      }
    } else if (opt.mode == "rmd_stop") {
      const Knobs knobs{0.7, 0.5, 0.3, 0.3, 0, 4};
      for (int trial = 0; trial < 30 && ok; trial++) {
        std::vector<Entry> broken = rmd_random_batch(rng, 6, false, ok);
        h.load(broken, random_base(rng));
        if (trial % 5 == 4) {
          ok = h.advance(knobs, rng() % 3000) && ok;
          ok = h.advance_to(knobs, rng() % 4, 100000) && ok;
        } else {
          ok = h.advance(knobs, rng() % (block_count(broken) * 41 * 60)) && ok;
        }
        if (trial % 4 == 3) {
          h.reset(1 + rng() % 4);
        } else {
          ok = h.interrupt(3 + rng() % 40) && ok;
        }
        std::vector<Entry> clean = trial % 3 == 2 ? random_batch(rng, 4, false, ok)
                                                  : rmd_random_batch(rng, 5, false, ok);
        h.load(clean, random_base(rng));
        ok = h.run(knobs, 100000 + block_count(clean) * 65 * 100) && ok;
      }
    } else {
      printf("FAIL unknown mode %s\n", opt.mode.c_str());
      ok = false;
    }

    ok = ok && !h.failed();
    printf("%llu rows and %llu results checked in %llu cycles\n",
           (unsigned long long)h.rows_checked(), (unsigned long long)h.results_checked(),
           (unsigned long long)h.cycle());
  }
  printf("%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
