// Row decomposer testbench: SHA-256 row records in, cells and lookups checked
// against the trace layout and its within-block constraints, and in the builds
// with the Keccak or RIPEMD-160 path, their group operations or records too.
// Builds with the logUp path also run logUp passes and check the helper groups.
#include <openssl/ripemd.h>
#include <openssl/sha.h>

#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_decomp.h"
#include "verilated.h"

namespace {

constexpr int kGroups = 49;
constexpr int kLanes = 8;
constexpr int kLastGroup = kGroups - 1;
constexpr int kLookupEntries = 824;
constexpr unsigned kFieldBabyBear = 0;
constexpr unsigned kFieldGoldilocks = 2;
constexpr uint64_t kWatchdogCycles = 4000000;
constexpr uint64_t kStallCycles = 20000;

// Record word and carry slots
enum : int { kA, kB, kC, kD, kE, kF, kG, kH, kW, kK, kNewA, kNewE, kW2, kW7, kW15, kW16 };
enum : int { kCeLo, kCeHi, kCaLo, kCaHi, kCwLo, kCwHi };

// Lookup table bases
constexpr unsigned kXorBase = 0;
constexpr unsigned kAndBase = 256;
constexpr unsigned kAndNotBase = 512;
constexpr unsigned kSplitBase = 768;
constexpr unsigned kCarryBase = 816;

int g_errors = 0;

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void fail(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::fputs("ERROR: ", stdout);
  std::vprintf(fmt, args);
  std::fputs("\n", stdout);
  va_end(args);
  if (++g_errors >= 20) {
    std::printf("too many errors, stopping\n");
    std::exit(1);
  }
}

// ---------------------------------------------------------------------------
// SHA-256 model producing row records

constexpr std::array<uint32_t, 8> kIv = {0x6a09e667, 0xbb67ae85, 0x3c6ef372, 0xa54ff53a,
                                         0x510e527f, 0x9b05688c, 0x1f83d9ab, 0x5be0cd19};

constexpr std::array<uint32_t, 64> kRoundK = {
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

uint32_t rotr(uint32_t x, unsigned r) { return (x >> r) | (x << (32 - r)); }
uint32_t big_sigma0(uint32_t x) { return rotr(x, 2) ^ rotr(x, 13) ^ rotr(x, 22); }
uint32_t big_sigma1(uint32_t x) { return rotr(x, 6) ^ rotr(x, 11) ^ rotr(x, 25); }
uint32_t small_sigma0(uint32_t x) { return rotr(x, 7) ^ rotr(x, 18) ^ (x >> 3); }
uint32_t small_sigma1(uint32_t x) { return rotr(x, 17) ^ rotr(x, 19) ^ (x >> 10); }

struct Record {
  std::array<uint32_t, 16> word{};
  std::array<uint8_t, 16> carry{};
  bool final_row = false;
  unsigned round = 0;
  bool first = false;
  bool last = false;
  bool cont = false;
  bool batch_last = false;
  uint16_t slot = 0;
  unsigned func = 0;
  unsigned split = 0;
};

// Sum of words by 16-bit halves, with the carry out of each half
struct HalfSum {
  uint32_t value;
  unsigned carry_lo;
  unsigned carry_hi;
};

HalfSum add_halves(std::initializer_list<uint32_t> terms) {
  uint64_t lo = 0;
  uint64_t hi = 0;
  for (uint32_t term : terms) {
    lo += term & 0xffff;
    hi += term >> 16;
  }
  hi += lo >> 16;
  return {static_cast<uint32_t>(((hi & 0xffff) << 16) | (lo & 0xffff)),
          static_cast<unsigned>(lo >> 16), static_cast<unsigned>(hi >> 16)};
}

struct BlockFlags {
  bool first;
  bool last;
  bool cont;
  bool batch_last;
  uint16_t slot;
};

using State = std::array<uint32_t, 8>;
using BlockWords = std::array<uint32_t, 16>;

// Appends the 65 records of one block and returns the new chaining state.
// Slots a record does not use get junk when junk is set.
State block_records(const State& h_in, const BlockWords& block, const BlockFlags& flags,
                    std::mt19937_64& rng, bool junk, std::vector<Record>& out) {
  std::array<uint32_t, 64> w{};
  State s = h_in;
  for (unsigned t = 0; t < 64; t++) {
    Record rec;
    rec.round = t;
    rec.first = flags.first;
    rec.last = flags.last;
    rec.cont = flags.cont;
    rec.batch_last = flags.batch_last;
    rec.slot = flags.slot;
    for (int i = 0; i < 8; i++) rec.word[kA + i] = s[i];

    HalfSum sched{0, 0, 0};
    if (t < 16) {
      w[t] = block[t];
    } else {
      sched = add_halves({small_sigma1(w[t - 2]), w[t - 7], small_sigma0(w[t - 15]), w[t - 16]});
      w[t] = sched.value;
      rec.word[kW2] = w[t - 2];
      rec.word[kW7] = w[t - 7];
      rec.word[kW15] = w[t - 15];
      rec.word[kW16] = w[t - 16];
    }
    const uint32_t a = s[0], b = s[1], c = s[2], d = s[3];
    const uint32_t e = s[4], f = s[5], g = s[6], h = s[7];
    const uint32_t ch = (e & f) ^ (~e & g);
    const uint32_t maj = (a & b) ^ (a & c) ^ (b & c);
    const HalfSum new_e = add_halves({d, h, big_sigma1(e), ch, kRoundK[t], w[t]});
    const HalfSum new_a =
        add_halves({h, big_sigma1(e), ch, kRoundK[t], w[t], big_sigma0(a), maj});

    rec.word[kW] = w[t];
    rec.word[kK] = kRoundK[t];
    rec.word[kNewA] = new_a.value;
    rec.word[kNewE] = new_e.value;
    rec.carry[kCeLo] = new_e.carry_lo;
    rec.carry[kCeHi] = new_e.carry_hi;
    rec.carry[kCaLo] = new_a.carry_lo;
    rec.carry[kCaHi] = new_a.carry_hi;
    rec.carry[kCwLo] = sched.carry_lo;
    rec.carry[kCwHi] = sched.carry_hi;
    if (junk) {
      for (int i = kCwHi + 1; i < 16; i++) rec.carry[i] = rng() & 7;
    }
    out.push_back(rec);

    s = {new_a.value, a, b, c, new_e.value, e, f, g};
  }

  Record fin;
  fin.final_row = true;
  fin.round = junk ? static_cast<unsigned>(rng() & 63) : 0;
  fin.first = flags.first;
  fin.last = flags.last;
  fin.cont = flags.cont;
  fin.batch_last = flags.batch_last;
  fin.slot = flags.slot;
  State h_out{};
  for (int i = 0; i < 8; i++) {
    const HalfSum sum = add_halves({h_in[i], s[i]});
    h_out[i] = sum.value;
    fin.word[i] = h_in[i];
    fin.word[8 + i] = sum.value;
    fin.carry[2 * i] = sum.carry_lo;
    fin.carry[2 * i + 1] = sum.carry_hi;
  }
  out.push_back(fin);
  return h_out;
}

// A message entry (padded here) or a continuation entry (whole blocks)
struct Entry {
  std::string name;
  bool cont = false;
  std::vector<uint8_t> bytes;
  State chain{};
  std::string digest;  // known digest in hex, empty when none
};

std::vector<BlockWords> to_blocks(const std::vector<uint8_t>& bytes) {
  std::vector<BlockWords> blocks(bytes.size() / 64);
  for (size_t i = 0; i < bytes.size(); i++) {
    blocks[i / 64][(i % 64) / 4] |= static_cast<uint32_t>(bytes[i]) << (24 - 8 * (i % 4));
  }
  return blocks;
}

std::vector<uint8_t> pad_message(const std::vector<uint8_t>& message) {
  std::vector<uint8_t> padded = message;
  padded.push_back(0x80);
  while (padded.size() % 64 != 56) padded.push_back(0);
  const uint64_t bits = static_cast<uint64_t>(message.size()) * 8;
  for (int i = 7; i >= 0; i--) padded.push_back(static_cast<uint8_t>(bits >> (8 * i)));
  return padded;
}

std::string hex_state(const State& s) {
  std::string text;
  char buf[9];
  for (uint32_t word : s) {
    std::snprintf(buf, sizeof(buf), "%08x", word);
    text += buf;
  }
  return text;
}

struct Batch {
  std::vector<Record> records;
  unsigned blocks = 0;
};

// Builds the records of a batch and checks the model's digests against
// OpenSSL and the known test vectors.
Batch build_batch(const std::vector<Entry>& entries, std::mt19937_64& rng) {
  Batch batch;
  for (size_t slot = 0; slot < entries.size(); slot++) {
    const Entry& entry = entries[slot];
    const std::vector<BlockWords> blocks =
        to_blocks(entry.cont ? entry.bytes : pad_message(entry.bytes));
    State h = entry.cont ? entry.chain : kIv;
    for (size_t k = 0; k < blocks.size(); k++) {
      BlockFlags flags{k == 0, k + 1 == blocks.size(), entry.cont,
                       slot + 1 == entries.size() && k + 1 == blocks.size(),
                       static_cast<uint16_t>(slot)};
      h = block_records(h, blocks[k], flags, rng, (rng() & 3) == 0, batch.records);
      batch.blocks++;
    }
    if (!entry.cont) {
      std::array<uint8_t, SHA256_DIGEST_LENGTH> digest{};
      SHA256(entry.bytes.data(), entry.bytes.size(), digest.data());
      State expected{};
      for (int i = 0; i < 32; i++) expected[i / 4] |= static_cast<uint32_t>(digest[i]) << (24 - 8 * (i % 4));
      if (expected != h) {
        fail("model digest of %s is %s, OpenSSL gives %s", entry.name.c_str(), hex_state(h).c_str(),
             hex_state(expected).c_str());
      }
    }
    if (!entry.digest.empty() && hex_state(h) != entry.digest) {
      fail("model digest of %s is %s, expected %s", entry.name.c_str(), hex_state(h).c_str(),
           entry.digest.c_str());
    }
  }
  return batch;
}

// ---------------------------------------------------------------------------
// Expected groups from the trace layout

struct Group {
  std::array<uint16_t, kLanes> cell{};
  uint8_t lanes = 0;  // lanes that make a lookup
  std::array<uint16_t, kLanes> idx{};
};

using Row = std::array<Group, kGroups>;
using Limbs = std::array<unsigned, kLanes>;

Limbs limbs_of(uint32_t x) {
  Limbs l{};
  for (int j = 0; j < kLanes; j++) l[j] = (x >> (4 * j)) & 15;
  return l;
}

uint32_t word_of(const Limbs& l) {
  uint32_t x = 0;
  for (int j = 0; j < kLanes; j++) x |= static_cast<uint32_t>(l[j]) << (4 * j);
  return x;
}

struct Split {
  Limbs lo{};
  Limbs hi{};
};

Split split_of(const Limbs& x, unsigned s) {
  Split sp;
  for (int j = 0; j < kLanes; j++) {
    sp.lo[j] = x[j] % (1u << s);
    sp.hi[j] = x[j] >> s;
  }
  return sp;
}

// Rotated or shifted word by r = 4q + s, assembled from the split limbs
Limbs shifted(const Split& sp, unsigned q, unsigned s, bool rotate) {
  Limbs r{};
  for (unsigned j = 0; j < kLanes; j++) {
    unsigned hi_index = j + q;
    unsigned lo_index = j + q + 1;
    unsigned hi = 0;
    unsigned lo = 0;
    if (rotate) {
      hi = sp.hi[hi_index % 8];
      lo = sp.lo[lo_index % 8];
    } else {
      hi = hi_index < 8 ? sp.hi[hi_index] : 0;
      lo = lo_index < 8 ? sp.lo[lo_index] : 0;
    }
    r[j] = hi + (lo << (4 - s));
  }
  return r;
}

Group packed_halves(uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3) {
  Group g;
  const uint32_t words[4] = {w0, w1, w2, w3};
  for (int i = 0; i < 4; i++) {
    g.cell[2 * i] = words[i] & 0xffff;
    g.cell[2 * i + 1] = words[i] >> 16;
  }
  return g;
}

Group plain_limbs(const Limbs& l) {
  Group g;
  for (int j = 0; j < kLanes; j++) g.cell[j] = l[j];
  return g;
}

Group split_lookup(const Limbs& source, unsigned s) {
  Group g = plain_limbs(split_of(source, s).lo);
  g.lanes = 0xff;
  for (int j = 0; j < kLanes; j++) g.idx[j] = kSplitBase + 16 * (s - 1) + source[j];
  return g;
}

enum class Op { kXor, kAnd, kAndNot };

Group bitwise_lookup(Op op, const Limbs& p, const Limbs& q) {
  Group g;
  g.lanes = 0xff;
  for (int j = 0; j < kLanes; j++) {
    unsigned base = kXorBase;
    switch (op) {
      case Op::kXor:
        g.cell[j] = p[j] ^ q[j];
        break;
      case Op::kAnd:
        g.cell[j] = p[j] & q[j];
        base = kAndBase;
        break;
      case Op::kAndNot:
        g.cell[j] = ~p[j] & q[j] & 15;
        base = kAndNotBase;
        break;
    }
    g.idx[j] = base + 16 * p[j] + q[j];
  }
  return g;
}

Group carry_lookup(const std::array<unsigned, kLanes>& carries, uint8_t lanes) {
  Group g;
  g.lanes = lanes;
  for (int j = 0; j < kLanes; j++) {
    g.cell[j] = carries[j];
    g.idx[j] = kCarryBase + carries[j];
  }
  return g;
}

Group control_group(const Record& rec) {
  Group g;
  g.cell[0] = 1;
  g.cell[1] = rec.final_row ? 64 : rec.round;
  g.cell[2] = rec.final_row;
  g.cell[3] = !rec.final_row && rec.round >= 16;
  g.cell[4] = rec.first;
  g.cell[5] = rec.last;
  g.cell[6] = rec.cont;
  g.cell[7] = rec.slot;
  return g;
}

Row expected_row(const Record& rec) {
  Row row{};
  const auto& w = rec.word;
  if (rec.final_row) {
    row[0] = packed_halves(w[0], w[1], w[2], w[3]);
    row[4] = packed_halves(w[4], w[5], w[6], w[7]);
    row[12] = packed_halves(w[8], w[9], w[10], w[11]);
    row[20] = packed_halves(w[12], w[13], w[14], w[15]);
    std::array<unsigned, kLanes> lo{}, hi{};
    for (int j = 0; j < kLanes; j++) {
      lo[j] = rec.carry[j];
      hi[j] = rec.carry[8 + j];
    }
    row[25] = carry_lookup(lo, 0xff);
    row[27] = carry_lookup(hi, 0xff);
    row[48] = control_group(rec);
    return row;
  }

  const Limbs a = limbs_of(w[kA]), b = limbs_of(w[kB]), c = limbs_of(w[kC]);
  const Limbs e = limbs_of(w[kE]), f = limbs_of(w[kF]), g = limbs_of(w[kG]);
  const Limbs w2 = limbs_of(w[kW2]), w15 = limbs_of(w[kW15]);
  const Split a1 = split_of(a, 1), a2 = split_of(a, 2);
  const Split e1 = split_of(e, 1), e2 = split_of(e, 2), e3 = split_of(e, 3);
  const Split w15s2 = split_of(w15, 2), w15s3 = split_of(w15, 3);
  const Split w2s1 = split_of(w2, 1), w2s2 = split_of(w2, 2), w2s3 = split_of(w2, 3);

  row[0] = packed_halves(w[kA], w[kB], w[kC], w[kD]);
  row[1] = split_lookup(a, 2);
  row[2] = plain_limbs(a);
  row[3] = split_lookup(e, 2);
  row[4] = packed_halves(w[kE], w[kF], w[kG], w[kH]);
  row[5] = bitwise_lookup(Op::kAnd, e, f);
  row[6] = plain_limbs(e);
  row[7] = split_lookup(w15, 3);
  row[8] = plain_limbs(w15);
  row[9] = bitwise_lookup(Op::kXor, a, b);
  row[10] = plain_limbs(b);
  row[11] = split_lookup(w2, 1);
  row[12] = packed_halves(w[kW], w[kK], w[kNewA], w[kNewE]);
  row[13] = split_lookup(a, 1);
  row[14] = plain_limbs(f);
  row[15] = bitwise_lookup(Op::kAndNot, e, g);
  row[16] = plain_limbs(w2);
  row[17] = split_lookup(e, 3);
  row[18] = plain_limbs(c);
  row[19] = bitwise_lookup(Op::kAnd, a, b);
  row[20] = packed_halves(w[kW2], w[kW7], w[kW15], w[kW16]);
  row[21] = split_lookup(w15, 2);
  row[22] = plain_limbs(g);
  row[23] = split_lookup(w2, 3);

  Limbs a_xor_b{};
  for (int j = 0; j < kLanes; j++) a_xor_b[j] = a[j] ^ b[j];
  const Group l16 = bitwise_lookup(Op::kXor, shifted(a2, 0, 2, true), shifted(a1, 3, 1, true));
  const Group l17 = bitwise_lookup(Op::kXor, shifted(e2, 1, 2, true), shifted(e3, 2, 3, true));
  const Group l18 = bitwise_lookup(Op::kXor, shifted(w15s3, 1, 3, true), shifted(w15s2, 4, 2, true));
  const Group l19 = bitwise_lookup(Op::kXor, shifted(w2s1, 4, 1, true), shifted(w2s3, 4, 3, true));
  auto cells_limbs = [](const Group& grp) {
    Limbs l{};
    for (int j = 0; j < kLanes; j++) l[j] = grp.cell[j];
    return l;
  };
  const Group l20 = bitwise_lookup(Op::kXor, cells_limbs(l16), shifted(a2, 5, 2, true));
  const Group l21 = bitwise_lookup(Op::kXor, cells_limbs(l17), shifted(e1, 6, 1, true));
  const Group l22 = bitwise_lookup(Op::kXor, cells_limbs(l18), shifted(w15s3, 0, 3, false));
  const Group l23 = bitwise_lookup(Op::kXor, cells_limbs(l19), shifted(w2s2, 2, 2, false));

  uint32_t ch = 0, maj = 0;
  const Group l14 = bitwise_lookup(Op::kAnd, c, a_xor_b);
  for (int j = 0; j < kLanes; j++) {
    ch += static_cast<uint32_t>(row[5].cell[j] + bitwise_lookup(Op::kAndNot, e, g).cell[j]) << (4 * j);
    maj += static_cast<uint32_t>(row[19].cell[j] + l14.cell[j]) << (4 * j);
  }
  const uint32_t s0 = word_of(cells_limbs(l20)), s1 = word_of(cells_limbs(l21));
  const uint32_t ss0 = word_of(cells_limbs(l22)), ss1 = word_of(cells_limbs(l23));
  if (s0 != big_sigma0(w[kA]) || s1 != big_sigma1(w[kE]) || ss0 != small_sigma0(w[kW15]) ||
      ss1 != small_sigma1(w[kW2])) {
    fail("layout model: sigma from limbs disagrees with the direct form (round %u)", rec.round);
  }

  row[24] = packed_halves(s0, s1, ch, maj);
  row[25] = carry_lookup({rec.carry[kCeLo], rec.carry[kCeHi], rec.carry[kCaLo], rec.carry[kCaHi],
                          rec.carry[kCwLo], rec.carry[kCwHi], 0, 0},
                         0x3f);
  row[26] = plain_limbs(a2.hi);
  row[27] = split_lookup(e, 1);
  row[28] = plain_limbs(a1.hi);
  row[29] = l14;
  row[30] = plain_limbs(e2.hi);
  row[31] = split_lookup(w2, 2);
  row[32] = plain_limbs(e3.hi);
  row[33] = l16;
  row[34] = plain_limbs(e1.hi);
  row[35] = l17;
  row[36] = plain_limbs(w15s3.hi);
  row[37] = l18;
  row[38] = plain_limbs(w15s2.hi);
  row[39] = l19;
  row[40] = plain_limbs(w2s1.hi);
  row[41] = l20;
  row[42] = plain_limbs(w2s3.hi);
  row[43] = l21;
  row[44] = plain_limbs(w2s2.hi);
  row[45] = l22;
  row[46] = packed_halves(ss0, ss1, 0, 0);
  row[47] = l23;
  row[48] = control_group(rec);
  return row;
}

// ---------------------------------------------------------------------------
// Keccak group operations and the groups the operations table makes of them

enum : unsigned { kHashSha256 = 0, kHashKeccak256 = 1, kHashSha3_256 = 2, kHashRipemd160 = 3 };
enum : unsigned { kGopZero, kGopLimbs, kGopXor, kGopAndNot, kGopSplitLo, kGopSplitHi, kGopControl };

struct KecControl {
  uint16_t slot = 0;
  unsigned row = 0;
  unsigned round = 0;
  unsigned step = 0;
  bool absorb = false;
  bool first = false;
  bool last = false;
};

struct Operation {
  unsigned kind = kGopZero;
  unsigned shift = 0;
  uint32_t p = 0;
  uint32_t q = 0;
  KecControl ctl;
  bool last = false;
};

// The control fields as the packed kec_ctl_t of the interface
uint64_t pack_control(const KecControl& c) {
  return static_cast<uint64_t>(c.slot) << 19 | static_cast<uint64_t>(c.row & 0xff) << 11 |
         static_cast<uint64_t>(c.round & 0x1f) << 6 | static_cast<uint64_t>(c.step & 7) << 3 |
         static_cast<uint64_t>(c.absorb) << 2 | static_cast<uint64_t>(c.first) << 1 | static_cast<uint64_t>(c.last);
}

Group operation_group(const Operation& op) {
  const Limbs p = limbs_of(op.p), q = limbs_of(op.q);
  Group g;
  switch (op.kind) {
    case kGopLimbs:
      return plain_limbs(q);
    case kGopXor:
      return bitwise_lookup(Op::kXor, p, q);
    case kGopAndNot:
      return bitwise_lookup(Op::kAndNot, p, q);
    case kGopSplitLo:
      return split_lookup(q, op.shift);
    case kGopSplitHi:
      return plain_limbs(split_of(q, op.shift).hi);
    case kGopControl:
      g.cell = {1, static_cast<uint16_t>(op.ctl.row), static_cast<uint16_t>(op.ctl.round), op.ctl.absorb, op.ctl.first,
                op.ctl.last, static_cast<uint16_t>(op.ctl.step), op.ctl.slot};
      return g;
    default:
      return g;
  }
}

// Random rows in the Keccak row shape: zero groups at 6, 13, 20, 27, 34 and
// 41, the control group at 48 and random operations elsewhere. Fields that an
// operation does not use carry junk, so that a wrong operand shows.
std::vector<Operation> keccak_rows(std::mt19937_64& rng, unsigned rows) {
  static const unsigned kKinds[] = {kGopLimbs, kGopXor, kGopAndNot, kGopSplitLo, kGopSplitHi};
  static const uint32_t kEdges[] = {0, 0xffffffff, 0x0f0f0f0f, 0xf0f0f0f0, 0x76543210};
  auto operand = [&]() { return rng() % 8 == 0 ? kEdges[rng() % 5] : static_cast<uint32_t>(rng()); };
  std::vector<Operation> ops;
  for (unsigned r = 0; r < rows; r++) {
    for (int g = 0; g < kGroups; g++) {
      Operation op;
      op.shift = rng() % 4;
      op.p = operand();
      op.q = operand();
      op.ctl.slot = static_cast<uint16_t>(rng());
      op.ctl.row = rng() % 170;
      op.ctl.round = rng() % 24;
      op.ctl.step = rng() % 7;
      op.ctl.absorb = rng() & 1;
      op.ctl.first = rng() & 1;
      op.ctl.last = rng() & 1;
      if (g == kLastGroup) {
        op.kind = kGopControl;
      } else if (g % 7 == 6) {
        op.kind = kGopZero;
      } else {
        op.kind = kKinds[rng() % 5];
        if (op.kind == kGopSplitLo || op.kind == kGopSplitHi) op.shift = 1 + rng() % 3;
      }
      ops.push_back(op);
    }
  }
  if (!ops.empty()) ops.back().last = true;
  return ops;
}

// ---------------------------------------------------------------------------
// Helper slots of a logUp pass (Trace layout, Helper row): the group of each
// slot in slot order

std::vector<int> slot_groups(unsigned hash) {
  std::vector<int> groups;
  if (hash == kHashSha256) {
    for (int g = 1; g <= 47; g += 2) groups.push_back(g);
  } else if (hash == kHashRipemd160) {
    for (int g = 1; g <= 39; g += 2) groups.push_back(g);
  } else {
    for (int k = 0; k < 42; k++) groups.push_back(k + k / 6);
  }
  return groups;
}

// ---------------------------------------------------------------------------
// RIPEMD-160 records and the rows the layout makes of them

constexpr std::array<uint32_t, 5> kRmdIv = {0x67452301, 0xefcdab89, 0x98badcfe, 0x10325476, 0xc3d2e1f0};
constexpr uint32_t kRmdConstant[2][5] = {{0x00000000, 0x5a827999, 0x6ed9eba1, 0x8f1bbcdc, 0xa953fd4e},
                                         {0x50a28be6, 0x5c4dd124, 0x6d703ef3, 0x7a6d76e9, 0x00000000}};
constexpr int kRmdOrder[2][80] = {
    {0,  1, 2,  3,  4,  5,  6,  7,  8,  9,  10, 11, 12, 13, 14, 15, 7,  4,  13, 1,
     10, 6, 15, 3,  12, 0,  9,  5,  2,  14, 11, 8,  3,  10, 14, 4,  9,  15, 8,  1,
     2,  7, 0,  6,  13, 11, 5,  12, 1,  9,  11, 10, 0,  8,  12, 4,  13, 3,  7,  15,
     14, 5, 6,  2,  4,  0,  5,  9,  7,  12, 2,  10, 14, 1,  3,  8,  11, 6,  15, 13},
    {5,  14, 7,  0,  9,  2,  11, 4,  13, 6,  15, 8,  1,  10, 3,  12, 6,  11, 3,  7,
     0,  13, 5,  10, 14, 15, 8,  12, 4,  9,  1,  2,  15, 5,  1,  3,  7,  14, 6,  9,
     11, 8,  12, 2,  10, 0,  4,  13, 8,  6,  4,  1,  3,  11, 15, 0,  5,  12, 2,  13,
     9,  7,  10, 14, 12, 15, 10, 4,  1,  5,  8,  7,  6,  2,  13, 14, 0,  3,  9,  11}};
constexpr unsigned kRmdRotate[2][80] = {
    {11, 14, 15, 12, 5,  8,  7,  9,  11, 13, 14, 15, 6,  7,  9,  8,  7,  6,  8,  13,
     11, 9,  7,  15, 7,  12, 15, 9,  11, 7,  13, 12, 11, 13, 6,  7,  14, 9,  13, 15,
     14, 8,  13, 6,  5,  12, 7,  5,  11, 12, 14, 15, 14, 15, 9,  8,  9,  14, 5,  6,
     8,  6,  5,  12, 9,  15, 5,  11, 6,  8,  13, 12, 5,  12, 13, 14, 11, 8,  5,  6},
    {8,  9,  9,  11, 13, 15, 15, 5,  7,  7,  8,  11, 14, 14, 12, 6,  9,  13, 15, 7,
     12, 8,  9,  11, 7,  7,  12, 7,  6,  15, 13, 11, 9,  7,  15, 11, 8,  6,  6,  14,
     12, 13, 5,  14, 13, 13, 7,  5,  15, 5,  8,  11, 14, 14, 6,  14, 6,  9,  12, 9,
     12, 5,  15, 8,  8,  5,  12, 9,  12, 5,  14, 6,  8,  13, 6,  5,  15, 13, 11, 11}};

using Chain = std::array<uint32_t, 5>;

uint32_t rotl(uint32_t x, unsigned n) { return n == 0 ? x : (x << n) | (x >> (32 - n)); }

uint32_t rmd_function(unsigned f, uint32_t b, uint32_t c, uint32_t d) {
  switch (f) {
    case 0: return b ^ c ^ d;
    case 1: return (b & c) | (~b & d);
    case 2: return (b | ~c) ^ d;
    case 3: return (b & d) | (c & ~d);
    default: return b ^ (c | ~d);
  }
}

Limbs lanes_of(const Group& g) {
  Limbs l{};
  for (int j = 0; j < kLanes; j++) l[j] = g.cell[j];
  return l;
}

Limbs complement(const Limbs& l) {
  Limbs r{};
  for (int j = 0; j < kLanes; j++) r[j] = 15 - l[j];
  return r;
}

Group zero_xor_lookup(const Limbs& l) { return bitwise_lookup(Op::kXor, l, Limbs{}); }

// The ten groups of one step-line, from the step's own words
void step_line_groups(const Record& rec, Row& row, int base) {
  const auto& w = rec.word;
  const Limbs b = limbs_of(w[4]), c = limbs_of(w[5]), d = limbs_of(w[6]);
  const Limbs s = limbs_of(w[0]);
  Group f1, f2;
  switch (rec.func) {
    case 0:
      f1 = bitwise_lookup(Op::kXor, b, c);
      f2 = bitwise_lookup(Op::kXor, lanes_of(f1), d);
      break;
    case 1:
      f1 = bitwise_lookup(Op::kAnd, b, c);
      f2 = bitwise_lookup(Op::kAndNot, b, d);
      break;
    case 2:
      f1 = bitwise_lookup(Op::kAndNot, b, c);
      f2 = bitwise_lookup(Op::kXor, complement(lanes_of(f1)), d);
      break;
    case 3:
      f1 = bitwise_lookup(Op::kAnd, b, d);
      f2 = bitwise_lookup(Op::kAndNot, d, c);
      break;
    default:
      f1 = bitwise_lookup(Op::kAndNot, c, d);
      f2 = bitwise_lookup(Op::kXor, complement(lanes_of(f1)), b);
      break;
  }

  row[base] = packed_halves(w[0], w[1], w[2], w[3]);
  row[base + 1] = f1;
  row[base + 2] = plain_limbs(s);
  row[base + 3] = f2;
  row[base + 4] = plain_limbs(limbs_of(w[1]));
  if (rec.split == 0) {
    row[base + 5] = zero_xor_lookup(s);
  } else {
    row[base + 5] = split_lookup(s, rec.split);
    row[base + 6] = plain_limbs(split_of(s, rec.split).hi);
  }
  row[base + 7] = split_lookup(c, 2);
  row[base + 8] = plain_limbs(split_of(c, 2).hi);
  row[base + 9] = carry_lookup({rec.carry[0], rec.carry[1], rec.carry[2], rec.carry[3], 0, 0, 0, 0}, 0x0f);
}

Group rmd_control(const Record& rec) {
  Group g;
  g.cell[0] = 1;
  g.cell[1] = rec.final_row ? 40 : rec.round;
  g.cell[2] = rec.final_row;
  g.cell[4] = rec.first;
  g.cell[5] = rec.last;
  g.cell[6] = rec.cont;
  g.cell[7] = rec.slot;
  return g;
}

// Step rows from four step records and a tail record, and the feed-forward row
Row rmd_step_row(const Record* steps, const Record& tail) {
  Row row{};
  for (int i = 0; i < 4; i++) step_line_groups(steps[i], row, 10 * i);
  const auto& w = tail.word;
  row[40] = packed_halves(w[0], w[1], 0, 0);
  row[41] = plain_limbs(limbs_of(w[4]));
  row[42] = plain_limbs(limbs_of(w[5]));
  row[43] = plain_limbs(limbs_of(w[6]));
  row[48] = rmd_control(tail);
  return row;
}

Row rmd_feed_row(const Record& rec) {
  Row row{};
  const auto& w = rec.word;
  const auto& c = rec.carry;
  row[0] = packed_halves(w[0], w[1], w[2], w[3]);
  row[1] = carry_lookup({c[0], c[1], c[2], c[3], c[4], c[5], c[6], c[7]}, 0xff);
  row[2] = packed_halves(w[4], 0, 0, 0);
  row[3] = carry_lookup({c[8], c[9], 0, 0, 0, 0, 0, 0}, 0x03);
  row[5] = zero_xor_lookup(limbs_of(w[5]));
  row[7] = zero_xor_lookup(limbs_of(w[6]));
  row[48] = rmd_control(rec);
  return row;
}

// Appends one block's 201 records, four step records and a tail record for
// each step row and then the feed-forward record. Returns the next chaining state.
Chain rmd_block_records(const Chain& h, const BlockWords& x, const BlockFlags& flags, std::vector<Record>& out) {
  auto stamp = [&](Record& r, unsigned row) {
    r.round = row;
    r.first = flags.first;
    r.last = flags.last;
    r.cont = flags.cont;
    r.batch_last = flags.batch_last;
    r.slot = flags.slot;
  };

  struct Line {
    uint32_t a, b, c, d, e;
  };
  Line line[2] = {{h[0], h[1], h[2], h[3], h[4]}, {h[0], h[1], h[2], h[3], h[4]}};
  bool seen[16] = {};
  for (unsigned k = 0; k < 40; k++) {
    for (int n = 0; n < 4; n++) {
      const int side = n & 1;
      const int j = 2 * static_cast<int>(k) + n / 2;
      const int round = j / 16;
      const int word = kRmdOrder[side][j];
      const unsigned shift = kRmdRotate[side][j];
      Line& l = line[side];
      Record r;
      r.func = side == 0 ? round : 4 - round;
      r.split = (32 - shift) % 4;
      const uint32_t f = rmd_function(r.func, l.b, l.c, l.d);
      const HalfSum sum = add_halves({l.a, f, x[word], kRmdConstant[side][round]});
      const HalfSum t = add_halves({rotl(sum.value, shift), l.e});
      r.word[0] = sum.value;
      r.word[1] = t.value;
      r.word[2] = f;
      r.word[3] = seen[word] ? 0 : x[word];
      r.word[4] = l.b;
      r.word[5] = l.c;
      r.word[6] = l.d;
      r.carry[0] = sum.carry_lo;
      r.carry[1] = sum.carry_hi;
      r.carry[2] = t.carry_lo;
      r.carry[3] = t.carry_hi;
      seen[word] = true;
      stamp(r, k);
      out.push_back(r);
      l = {l.e, t.value, l.b, rotl(l.c, 10), l.d};
    }
    Record tail;
    if (k == 0) {
      tail.word[0] = h[0];
      tail.word[1] = h[4];
      tail.word[4] = h[1];
      tail.word[5] = h[2];
      tail.word[6] = h[3];
    }
    stamp(tail, k);
    out.push_back(tail);
  }

  const Line& left = line[0];
  const Line& right = line[1];
  const uint32_t terms[5][3] = {{h[1], left.c, right.d},
                                {h[2], left.d, right.e},
                                {h[3], left.e, right.a},
                                {h[4], left.a, right.b},
                                {h[0], left.b, right.c}};
  Record feed;
  Chain next{};
  for (int i = 0; i < 5; i++) {
    const HalfSum sum = add_halves({terms[i][0], terms[i][1], terms[i][2]});
    next[i] = sum.value;
    feed.word[i] = sum.value;
    feed.carry[2 * i] = sum.carry_lo;
    feed.carry[2 * i + 1] = sum.carry_hi;
  }
  feed.word[5] = left.b;
  feed.word[6] = right.b;
  feed.final_row = true;
  stamp(feed, 40);
  out.push_back(feed);
  return next;
}

struct RmdEntry {
  std::string name;
  bool cont = false;
  std::vector<uint8_t> bytes;
  Chain chain{};
  std::string digest;
};

struct RmdBatch {
  std::vector<Record> records;
  std::vector<Row> rows;
  std::vector<bool> row_batch_last;
  unsigned blocks = 0;
};

std::vector<BlockWords> to_words_le(const std::vector<uint8_t>& bytes) {
  std::vector<BlockWords> blocks(bytes.size() / 64);
  for (size_t i = 0; i < bytes.size(); i++) {
    blocks[i / 64][(i % 64) / 4] |= static_cast<uint32_t>(bytes[i]) << (8 * (i % 4));
  }
  return blocks;
}

std::vector<uint8_t> rmd_pad(const std::vector<uint8_t>& message) {
  std::vector<uint8_t> padded = message;
  padded.push_back(0x80);
  while (padded.size() % 64 != 56) padded.push_back(0);
  const uint64_t bits = static_cast<uint64_t>(message.size()) * 8;
  for (int i = 0; i < 8; i++) padded.push_back(static_cast<uint8_t>(bits >> (8 * i)));
  return padded;
}

std::string hex_chain(const Chain& h) {
  std::string text;
  char buf[3];
  for (uint32_t word : h)
    for (int i = 0; i < 4; i++) {
      std::snprintf(buf, sizeof(buf), "%02x", (word >> (8 * i)) & 0xff);
      text += buf;
    }
  return text;
}

// Records and rows of a batch, with the model's digests checked against OpenSSL
RmdBatch build_ripemd_batch(const std::vector<RmdEntry>& entries) {
  RmdBatch batch;
  for (size_t slot = 0; slot < entries.size(); slot++) {
    const RmdEntry& entry = entries[slot];
    const std::vector<BlockWords> blocks = to_words_le(entry.cont ? entry.bytes : rmd_pad(entry.bytes));
    Chain h = entry.cont ? entry.chain : kRmdIv;
    for (size_t k = 0; k < blocks.size(); k++) {
      BlockFlags flags{k == 0, k + 1 == blocks.size(), entry.cont,
                       slot + 1 == entries.size() && k + 1 == blocks.size(), static_cast<uint16_t>(slot)};
      const size_t at = batch.records.size();
      h = rmd_block_records(h, blocks[k], flags, batch.records);
      for (int row = 0; row < 40; row++) {
        const Record* first = &batch.records[at + 5 * row];
        batch.rows.push_back(rmd_step_row(first, first[4]));
        batch.row_batch_last.push_back(false);
      }
      batch.rows.push_back(rmd_feed_row(batch.records.back()));
      batch.row_batch_last.push_back(flags.batch_last);
      batch.blocks++;
    }

    std::string expected = entry.digest;
    if (!entry.cont) {
      std::array<uint8_t, RIPEMD160_DIGEST_LENGTH> digest{};
      RIPEMD160(entry.bytes.data(), entry.bytes.size(), digest.data());
      char buf[3];
      std::string text;
      for (uint8_t byte : digest) {
        std::snprintf(buf, sizeof(buf), "%02x", byte);
        text += buf;
      }
      if (!expected.empty() && text != expected) {
        fail("OpenSSL digest of %s is %s, expected %s", entry.name.c_str(), text.c_str(), expected.c_str());
      }
      expected = text;
    } else {
      RIPEMD160_CTX ctx;
      RIPEMD160_Init(&ctx);
      ctx.A = entry.chain[0];
      ctx.B = entry.chain[1];
      ctx.C = entry.chain[2];
      ctx.D = entry.chain[3];
      ctx.E = entry.chain[4];
      for (size_t off = 0; off < entry.bytes.size(); off += 64) RIPEMD160_Transform(&ctx, &entry.bytes[off]);
      expected = hex_chain({ctx.A, ctx.B, ctx.C, ctx.D, ctx.E});
    }
    if (hex_chain(h) != expected) {
      fail("model digest of %s is %s, expected %s", entry.name.c_str(), hex_chain(h).c_str(), expected.c_str());
    }
  }
  return batch;
}

// ---------------------------------------------------------------------------
// Constraint checker on the emitted cells of one block

using Cells = std::array<std::array<uint16_t, kLanes>, kGroups>;

class BlockChecker {
 public:
  // Checks one emitted row, with the rows of its block before it
  void check(const Cells& row, uint64_t row_number) {
    row_number_ = row_number;
    const bool final_row = row[48][2] == 1;
    if (final_row) {
      check_final(row);
    } else {
      check_round(row);
    }
    if (rows_.empty() && !final_row) check_block_start(row);
    rows_.push_back(row);
    if (final_row) {
      prev_final_ = row;
      have_prev_final_ = true;
      rows_.clear();
    }
  }

  // Quiet mode counts violations without failing the test
  void set_quiet(bool quiet) { quiet_ = quiet; }
  uint64_t violations() const { return violations_; }

  void start_batch() {
    rows_.clear();
    have_prev_final_ = false;
    next_slot_ = 0;
  }

 private:
  void violation(int group, int lane, const char* rule) {
    violations_++;
    if (!quiet_) fail("row %" PRIu64 " group %d lane %d violates %s", row_number_, group, lane, rule);
  }

  static uint32_t half_word(const Cells& r, int group, int lane) {
    return r[group][lane] | (static_cast<uint32_t>(r[group][lane + 1]) << 16);
  }

  uint32_t limb_word(const Cells& r, int group) {
    uint32_t x = 0;
    for (int j = 0; j < kLanes; j++) {
      if (r[group][j] > 15) violation(group, j, "limb range");
      x |= static_cast<uint32_t>(r[group][j] & 15) << (4 * j);
    }
    return x;
  }

  void check_halves_limbs(const Cells& r, int packed, int lane, int limbs, const char* name) {
    if (half_word(r, packed, lane) != limb_word(r, limbs)) violation(packed, lane, name);
  }

  // Split of a source limb group into lo and hi groups
  void check_split(const Cells& r, int source, int lo, int hi, unsigned s) {
    for (int j = 0; j < kLanes; j++) {
      const unsigned x = r[source][j], l = r[lo][j], h = r[hi][j];
      if (l >= (1u << s) || h >= (1u << (4 - s)) || x != l + (h << s)) violation(hi, j, "rotate split");
    }
  }

  // Limbs of ROTR or SHR by 4q + s from the split groups
  static Limbs shifted_cells(const Cells& r, int lo, int hi, unsigned q, unsigned s, bool rotate) {
    Limbs out{};
    for (unsigned j = 0; j < kLanes; j++) {
      unsigned hi_index = j + q, lo_index = j + q + 1;
      unsigned h = 0, l = 0;
      if (rotate) {
        h = r[hi][hi_index % 8];
        l = r[lo][lo_index % 8];
      } else {
        h = hi_index < 8 ? r[hi][hi_index] : 0;
        l = lo_index < 8 ? r[lo][lo_index] : 0;
      }
      out[j] = h + (l << (4 - s));
    }
    return out;
  }

  static Limbs group_limbs(const Cells& r, int group) {
    Limbs l{};
    for (int j = 0; j < kLanes; j++) l[j] = r[group][j];
    return l;
  }

  void check_xor(const Cells& r, int group, const Limbs& p, const Limbs& q) {
    for (int j = 0; j < kLanes; j++) {
      if (p[j] > 15 || q[j] > 15 || r[group][j] != (p[j] ^ q[j])) violation(group, j, "XOR lookup");
    }
  }

  void check_addition(std::initializer_list<uint32_t> terms, uint32_t result,
                      unsigned carry_lo, unsigned carry_hi, int group, int lane, const char* rule) {
    uint64_t lo = 0, hi = 0;
    for (uint32_t t : terms) {
      lo += t & 0xffff;
      hi += t >> 16;
    }
    if (lo != (result & 0xffff) + (static_cast<uint64_t>(carry_lo) << 16) ||
        hi + carry_lo != (result >> 16) + (static_cast<uint64_t>(carry_hi) << 16)) {
      violation(group, lane, rule);
    }
  }

  void check_round(const Cells& r) {
    // Control
    const unsigned round = r[48][1];
    const bool sched = r[48][3] == 1;
    if (r[48][0] != 1) violation(48, 0, "real");
    if (round >= 64) violation(48, 1, "round range");
    if (r[48][3] != (round >= 16 ? 1 : 0)) violation(48, 3, "sched");
    for (int lane = 4; lane < 7; lane++) {
      if (r[48][lane] > 1) violation(48, lane, "flag range");
    }
    for (int lane = 4; lane < 8; lane++) {
      if (r[46][lane] != 0) violation(46, lane, "reserved lane");
    }
    for (int lane = 6; lane < 8; lane++) {
      if (r[25][lane] != 0) violation(25, lane, "reserved lane");
    }
    for (int lane = 0; lane < 6; lane++) {
      if (r[25][lane] >= 8) violation(25, lane, "carry range");
    }

    // Halves against limbs
    check_halves_limbs(r, 0, 0, 2, "a halves");
    check_halves_limbs(r, 0, 2, 10, "b halves");
    check_halves_limbs(r, 0, 4, 18, "c halves");
    check_halves_limbs(r, 4, 0, 6, "e halves");
    check_halves_limbs(r, 4, 2, 14, "f halves");
    check_halves_limbs(r, 4, 4, 22, "g halves");
    check_halves_limbs(r, 20, 4, 8, "w15 halves");
    check_halves_limbs(r, 20, 0, 16, "w2 halves");

    // Splits: a s=2, 1; e s=2, 3, 1; w15 s=3, 2; w2 s=1, 3, 2
    check_split(r, 2, 1, 26, 2);
    check_split(r, 2, 13, 28, 1);
    check_split(r, 6, 3, 30, 2);
    check_split(r, 6, 17, 32, 3);
    check_split(r, 6, 27, 34, 1);
    check_split(r, 8, 7, 36, 3);
    check_split(r, 8, 21, 38, 2);
    check_split(r, 16, 11, 40, 1);
    check_split(r, 16, 23, 42, 3);
    check_split(r, 16, 31, 44, 2);

    // Bitwise lookups
    const Limbs a = group_limbs(r, 2), b = group_limbs(r, 10), c = group_limbs(r, 18);
    const Limbs e = group_limbs(r, 6), f = group_limbs(r, 14), g = group_limbs(r, 22);
    for (int j = 0; j < kLanes; j++) {
      if (r[5][j] != (e[j] & f[j])) violation(5, j, "AND lookup");
      if (r[15][j] != (~e[j] & g[j] & 15)) violation(15, j, "AND-NOT lookup");
      if (r[19][j] != (a[j] & b[j])) violation(19, j, "AND lookup");
      if (r[29][j] != (c[j] & r[9][j])) violation(29, j, "AND lookup");
    }
    check_xor(r, 9, a, b);
    check_xor(r, 33, shifted_cells(r, 1, 26, 0, 2, true), shifted_cells(r, 13, 28, 3, 1, true));
    check_xor(r, 35, shifted_cells(r, 3, 30, 1, 2, true), shifted_cells(r, 17, 32, 2, 3, true));
    check_xor(r, 37, shifted_cells(r, 7, 36, 1, 3, true), shifted_cells(r, 21, 38, 4, 2, true));
    check_xor(r, 39, shifted_cells(r, 11, 40, 4, 1, true), shifted_cells(r, 23, 42, 4, 3, true));
    check_xor(r, 41, group_limbs(r, 33), shifted_cells(r, 1, 26, 5, 2, true));
    check_xor(r, 43, group_limbs(r, 35), shifted_cells(r, 27, 34, 6, 1, true));
    check_xor(r, 45, group_limbs(r, 37), shifted_cells(r, 7, 36, 0, 3, false));
    check_xor(r, 47, group_limbs(r, 39), shifted_cells(r, 31, 44, 2, 2, false));

    // Sigma, Ch and Maj halves
    check_halves_limbs(r, 24, 0, 41, "Sigma0 halves");
    check_halves_limbs(r, 24, 2, 43, "Sigma1 halves");
    check_halves_limbs(r, 46, 0, 45, "sigma0 halves");
    check_halves_limbs(r, 46, 2, 47, "sigma1 halves");
    uint32_t ch = 0, maj = 0;
    for (int j = 0; j < kLanes; j++) {
      ch += static_cast<uint32_t>(r[5][j] + r[15][j]) << (4 * j);
      maj += static_cast<uint32_t>(r[19][j] + r[29][j]) << (4 * j);
    }
    if (half_word(r, 24, 4) != ch) violation(24, 4, "Ch halves");
    if (half_word(r, 24, 6) != maj) violation(24, 6, "Maj halves");

    // Round constant and additions
    if (round < 64 && half_word(r, 12, 2) != kRoundK[round]) violation(12, 2, "K halves");
    const uint32_t d = half_word(r, 0, 6), h = half_word(r, 4, 6);
    const uint32_t w = half_word(r, 12, 0), k = half_word(r, 12, 2);
    const uint32_t s0 = half_word(r, 24, 0), s1 = half_word(r, 24, 2);
    check_addition({d, h, s1, ch, k, w}, half_word(r, 12, 6), r[25][0], r[25][1], 12, 6, "new_e sum");
    check_addition({h, s1, ch, k, w, s0, maj}, half_word(r, 12, 4), r[25][2], r[25][3], 12, 4,
                   "new_a sum");
    if (sched) {
      check_addition({half_word(r, 46, 2), half_word(r, 20, 2), half_word(r, 46, 0), half_word(r, 20, 6)},
                     w, r[25][4], r[25][5], 12, 0, "W sum");
    } else {
      for (int lane = 0; lane < kLanes; lane++) {
        if (r[20][lane] != 0 || r[8][lane] != 0 || r[16][lane] != 0) violation(20, lane, "early schedule zero");
      }
      if (r[25][4] != 0 || r[25][5] != 0) violation(25, 4, "early schedule carry");
    }

    // Between rows of the block
    if (rows_.empty()) {
      if (round != 0) violation(48, 1, "first round");
      return;
    }
    const Cells& prev = rows_.back();
    const Cells& first = rows_.front();
    if (round != static_cast<unsigned>(prev[48][1]) + 1) violation(48, 1, "round sequence");
    for (int lane = 4; lane < 8; lane++) {
      if (r[48][lane] != first[48][lane]) violation(48, lane, "block flags");
    }
    const uint32_t expect_state[8] = {half_word(prev, 12, 4), half_word(prev, 0, 0), half_word(prev, 0, 2),
                                      half_word(prev, 0, 4),  half_word(prev, 12, 6), half_word(prev, 4, 0),
                                      half_word(prev, 4, 2),  half_word(prev, 4, 4)};
    for (int i = 0; i < 8; i++) {
      if (half_word(r, i < 4 ? 0 : 4, 2 * (i % 4)) != expect_state[i]) violation(i < 4 ? 0 : 4, 2 * (i % 4), "state chain");
    }
    if (round >= 16) {
      const int back[4] = {2, 7, 15, 16};
      for (int i = 0; i < 4; i++) {
        const Cells& source = rows_[rows_.size() - back[i]];
        if (half_word(r, 20, 2 * i) != half_word(source, 12, 0)) violation(20, 2 * i, "schedule inputs");
      }
    }
  }

  void check_final(const Cells& r) {
    static const int kUsed[] = {0, 4, 12, 20, 25, 27, 48};
    for (int group = 0; group < kGroups; group++) {
      bool used = false;
      for (int u : kUsed) used |= group == u;
      for (int lane = 0; lane < kLanes && !used; lane++) {
        if (r[group][lane] != 0) violation(group, lane, "zero group of the finalization row");
      }
    }
    if (r[48][0] != 1 || r[48][1] != 64 || r[48][2] != 1 || r[48][3] != 0) violation(48, 0, "final control");
    for (int lane = 0; lane < kLanes; lane++) {
      if (r[25][lane] >= 8) violation(25, lane, "carry range");
      if (r[27][lane] >= 8) violation(27, lane, "carry range");
    }
    if (rows_.size() != 64) {
      violation(48, 1, "finalization row after 64 rounds");
      return;
    }
    const Cells& prev = rows_.back();
    const Cells& first = rows_.front();
    const uint32_t sum[8] = {half_word(prev, 12, 4), half_word(prev, 0, 0), half_word(prev, 0, 2),
                             half_word(prev, 0, 4),  half_word(prev, 12, 6), half_word(prev, 4, 0),
                             half_word(prev, 4, 2),  half_word(prev, 4, 4)};
    for (int i = 0; i < 8; i++) {
      const int in_group = i < 4 ? 0 : 4, out_group = i < 4 ? 12 : 20, carry_group = i < 4 ? 25 : 27;
      const int lane = 2 * (i % 4);
      if (half_word(r, in_group, lane) != half_word(first, in_group, lane)) violation(in_group, lane, "H_in");
      check_addition({half_word(r, in_group, lane), sum[i]}, half_word(r, out_group, lane),
                     r[carry_group][lane], r[carry_group][lane + 1], out_group, lane, "H_out sum");
    }
    for (int lane = 4; lane < 8; lane++) {
      if (r[48][lane] != first[48][lane]) violation(48, lane, "block flags");
    }
  }

  // Between blocks: chaining from the previous block or the IV, and slots
  void check_block_start(const Cells& r) {
    const bool first = r[48][4] == 1, cont = r[48][6] == 1;
    const unsigned slot = r[48][7];
    if (have_prev_final_) {
      if (!first) {
        for (int i = 0; i < 8; i++) {
          const int group = i < 4 ? 0 : 4, lane = 2 * (i % 4);
          if (half_word(r, group, lane) != half_word(prev_final_, i < 4 ? 12 : 20, lane)) violation(group, lane, "chaining");
        }
        if (slot != prev_final_[48][7] || cont != (prev_final_[48][6] == 1) || prev_final_[48][5] != 0) {
          violation(48, 7, "continued entry");
        }
      } else if (prev_final_[48][5] != 1) {
        violation(48, 5, "last before first");
      }
    }
    if (first && !cont) {
      for (int i = 0; i < 8; i++) {
        if (half_word(r, i < 4 ? 0 : 4, 2 * (i % 4)) != kIv[i]) violation(i < 4 ? 0 : 4, 2 * (i % 4), "initial value");
      }
    }
    if (first) {
      if (slot != next_slot_) violation(48, 7, "slot order");
      next_slot_ = slot + 1;
    }
  }

  std::vector<Cells> rows_;
  Cells prev_final_{};
  bool have_prev_final_ = false;
  unsigned next_slot_ = 0;
  uint64_t row_number_ = 0;
  uint64_t violations_ = 0;
  bool quiet_ = false;
};

// Lookup keys of an emitted row, from its cells per the layout
void count_row_lookups(const Cells& r, std::array<uint64_t, kLookupEntries>& counts) {
  const bool final_row = r[48][2] == 1;
  if (final_row) {
    for (int lane = 0; lane < kLanes; lane++) {
      counts[kCarryBase + (r[25][lane] & 7)]++;
      counts[kCarryBase + (r[27][lane] & 7)]++;
    }
    return;
  }
  struct SplitRef {
    int source, lo;
    unsigned s;
  };
  static const SplitRef kSplits[] = {{2, 1, 2},  {6, 3, 2},   {8, 7, 3},   {16, 11, 1}, {2, 13, 1},
                                     {6, 17, 3}, {8, 21, 2},  {16, 23, 3}, {6, 27, 1},  {16, 31, 2}};
  for (const SplitRef& sp : kSplits) {
    for (int j = 0; j < kLanes; j++) counts[kSplitBase + 16 * (sp.s - 1) + (r[sp.source][j] & 15)]++;
  }
  struct Bitwise {
    int group, p, q;
    unsigned base;
  };
  static const Bitwise kBitwise[] = {{5, 6, 14, kAndBase},   {9, 2, 10, kXorBase},
                                     {15, 6, 22, kAndNotBase}, {19, 2, 10, kAndBase},
                                     {29, 18, 9, kAndBase}};
  for (const Bitwise& bw : kBitwise) {
    for (int j = 0; j < kLanes; j++) counts[bw.base + 16 * (r[bw.p][j] & 15) + (r[bw.q][j] & 15)]++;
  }
  // XOR groups whose operands are rotated words: rebuild them from the splits
  auto rot = [&](int lo, int hi, unsigned q, unsigned s, bool rotate) {
    Limbs out{};
    for (unsigned j = 0; j < kLanes; j++) {
      unsigned hi_index = j + q, lo_index = j + q + 1;
      unsigned h = rotate ? r[hi][hi_index % 8] : (hi_index < 8 ? r[hi][hi_index] : 0);
      unsigned l = rotate ? r[lo][lo_index % 8] : (lo_index < 8 ? r[lo][lo_index] : 0);
      out[j] = (h + (l << (4 - s))) & 15;
    }
    return out;
  };
  auto cells = [&](int group) {
    Limbs l{};
    for (int j = 0; j < kLanes; j++) l[j] = r[group][j] & 15;
    return l;
  };
  const std::pair<Limbs, Limbs> xors[] = {
      {rot(1, 26, 0, 2, true), rot(13, 28, 3, 1, true)},  {rot(3, 30, 1, 2, true), rot(17, 32, 2, 3, true)},
      {rot(7, 36, 1, 3, true), rot(21, 38, 4, 2, true)},  {rot(11, 40, 4, 1, true), rot(23, 42, 4, 3, true)},
      {cells(33), rot(1, 26, 5, 2, true)},                {cells(35), rot(27, 34, 6, 1, true)},
      {cells(37), rot(7, 36, 0, 3, false)},               {cells(39), rot(31, 44, 2, 2, false)}};
  for (const auto& x : xors) {
    for (int j = 0; j < kLanes; j++) counts[kXorBase + 16 * x.first[j] + x.second[j]]++;
  }
  for (int lane = 0; lane < 6; lane++) counts[kCarryBase + (r[25][lane] & 7)]++;
}

// The checker must pass a clean block from the layout model and reject the
// same block with any one cell of its first, a scheduled and its final row
// changed.
void checker_self_test(std::mt19937_64& rng) {
  std::vector<Record> records;
  BlockWords words{};
  for (auto& w : words) w = static_cast<uint32_t>(rng());
  block_records(kIv, words, BlockFlags{true, true, false, true, 0}, rng, false, records);
  std::vector<Cells> block(records.size());
  for (size_t r = 0; r < records.size(); r++) {
    const Row row = expected_row(records[r]);
    for (int g = 0; g < kGroups; g++) {
      for (int j = 0; j < kLanes; j++) block[r][g][j] = row[g].cell[j];
    }
  }
  auto run = [&](const std::vector<Cells>& rows) {
    BlockChecker checker;
    checker.set_quiet(true);
    checker.start_batch();
    for (size_t r = 0; r < rows.size(); r++) checker.check(rows[r], r);
    return checker.violations();
  };
  if (run(block) != 0) fail("constraint checker rejects a clean block");
  unsigned missed = 0;
  for (size_t r : {size_t{0}, size_t{20}, size_t{64}}) {
    for (int g = 0; g < kGroups; g++) {
      for (int j = 0; j < kLanes; j++) {
        std::vector<Cells> bad = block;
        bad[r][g][j] ^= 1;
        if (run(bad) == 0) {
          fail("constraint checker misses a change of row %zu group %d lane %d", r, g, j);
          missed++;
        }
      }
    }
  }
  std::printf("constraint checker self-test: %u changed cells missed\n", missed);
}

// ---------------------------------------------------------------------------
// Harness

struct ExpectedLookup {
  bool last_marker;
  Group group;
  uint64_t row;
  int group_index;
};

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_decomp>(context_.get());
  }

  ~Harness() { top_->final(); }

  void reset() {
    top_->rst_n = 0;
    top_->cfg_start = 0;
    top_->cfg_stop = 0;
    top_->cfg_field = kFieldBabyBear;
    top_->row_valid = 0;
    top_->gop_valid = 0;
    top_->cfg_hash = kHashSha256;
    top_->cfg_logup = 0;
    top_->cfg_real_rows = 0;
    top_->cell_ready = rng_() & 1;
    top_->lkp_ready = rng_() & 1;
    top_->hlkp_ready = rng_() & 1;
    for (int i = 0; i < 5; i++) {
      top_->eval();
      if (top_->gop_ready) fail("operation input ready during reset");
      tick();
    }
    top_->rst_n = 1;
    top_->eval();
    if (!top_->empty) fail("not empty after reset");
    if (top_->cell_valid || top_->lkp_valid || top_->hlkp_valid) fail("output valid after reset");
  }

  struct Phase {
    const char* name;
    unsigned field;
    bool backpressure;   // random ready on both outputs
    unsigned max_gap;    // producer delay after each record, 0 for none
    bool measure_rate;   // check one group a cycle (two for Goldilocks)
    uint64_t stop_after; // cell handshakes before a batch stop, 0 for none
    bool reset;          // a reset in place of the batch stop
    bool latest = false; // RIPEMD-160 records offered as late as full rate allows
    bool logup = false;  // a logUp pass: helper groups, no cells
  };

  bool keccak_build() { return top_->keccak_build; }
  bool ripemd_build() { return top_->ripemd_build; }
  bool logup_build() { return top_->logup_build; }

  void run_ripemd_phase(const Phase& phase, const std::vector<RmdEntry>& entries) {
    const RmdBatch batch = build_ripemd_batch(entries);
    std::printf("phase %s: %zu entries, %u blocks, %zu records, field %u\n", phase.name, entries.size(),
                batch.blocks, batch.records.size(), phase.field);
    if (batch.rows.size() != 41ull * batch.blocks) fail("model produced %zu rows", batch.rows.size());
    start_batch(phase, kHashRipemd160, batch.rows.size());

    uint64_t lookup_total = 0;
    for (size_t i = 0; i < batch.rows.size(); i++) {
      lookup_total += expect_row(batch.rows[i], i);
      if (batch.row_batch_last[i]) expected_lookups_.push_back({true, {}, i, kLastGroup});
    }
    if (phase.stop_after == 0 && lookup_total != 5786ull * batch.blocks) {
      fail("layout model makes %" PRIu64 " lookups for %u blocks", lookup_total, batch.blocks);
    }
    run_stream(phase, batch.records, {});
  }

  void run_phase(const Phase& phase, const std::vector<Entry>& entries) {
    const Batch batch = build_batch(entries, rng_);
    std::printf("phase %s: %zu entries, %u blocks, %zu rows, field %u\n", phase.name, entries.size(),
                batch.blocks, batch.records.size(), phase.field);
    if (batch.records.size() != 65ull * batch.blocks) fail("model produced %zu rows", batch.records.size());
    start_batch(phase, kHashSha256, batch.records.size());

    // Expected streams
    uint64_t lookup_total = 0;
    for (size_t i = 0; i < batch.records.size(); i++) {
      lookup_total += expect_row(expected_row(batch.records[i]), i);
      if (batch.records[i].final_row && batch.records[i].batch_last) {
        expected_lookups_.push_back({true, {}, i, kLastGroup});
      }
    }
    if (phase.stop_after == 0 && lookup_total != 12176ull * batch.blocks) {
      fail("layout model makes %" PRIu64 " lookups for %u blocks", lookup_total, batch.blocks);
    }
    run_stream(phase, batch.records, {});
  }

  void run_keccak_phase(const Phase& phase, unsigned hash, const std::vector<Operation>& ops) {
    std::printf("phase %s: %zu Keccak rows, hash %u, field %u\n", phase.name, ops.size() / kGroups, hash,
                phase.field);
    start_batch(phase, hash, ops.size() / kGroups);
    for (size_t i = 0; i < ops.size(); i += kGroups) {
      Row row{};
      for (int g = 0; g < kGroups; g++) row[g] = operation_group(ops[i + g]);
      expect_row(row, i / kGroups);
      if (ops[i + kLastGroup].last) expected_lookups_.push_back({true, {}, i / kGroups, kLastGroup});
    }
    run_stream(phase, {}, ops);
  }

  // A batch without real rows: a logUp pass sends its end alone, a trace
  // pass sends nothing
  void run_empty_batch(unsigned hash, bool logup) {
    std::printf("phase empty %s batch, hash %u\n", logup ? "logUp" : "trace", hash);
    Phase phase{"empty", kFieldBabyBear, true, 0, false, 0, false};
    phase.logup = logup;
    start_batch(phase, hash, 0);
    unsigned markers = 0;
    for (int i = 0; i < 200; i++) {
      top_->hlkp_ready = rng_() % 4 == 0;
      top_->cell_ready = rng_() & 1;
      top_->lkp_ready = rng_() & 1;
      top_->eval();
      if (top_->cell_valid || top_->lkp_valid) fail("output valid in a batch without rows");
      if (top_->hlkp_valid && top_->hlkp_ready) {
        if (!logup) fail("helper group in a trace pass");
        if (!top_->hlkp_batch_end || top_->hlkp_row_last || top_->hlkp_lane_valid != 0) {
          fail("batch end of an empty batch: batch_end %d row_last %d lanes %02x", top_->hlkp_batch_end,
               top_->hlkp_row_last, top_->hlkp_lane_valid);
        }
        markers++;
      }
      tick();
    }
    top_->eval();
    if (markers != (logup ? 1u : 0u)) fail("%u batch ends in an empty batch", markers);
    if (!top_->empty) fail("not empty after an empty batch");
  }

 private:
  void start_batch(const Phase& phase, unsigned hash, uint64_t rows) {
    top_->cfg_field = phase.field;
    top_->cfg_hash = hash;
    top_->cfg_logup = phase.logup;
    top_->cfg_real_rows = static_cast<uint32_t>(rows);
    top_->cfg_start = 1;
    top_->eval();
    tick();
    top_->cfg_start = 0;
    expected_cells_.clear();
    expected_lookups_.clear();
    expected_counts_.fill(0);
    logup_ = phase.logup;
    helper_groups_ = slot_groups(hash);
    helper_rows_ = rows;
    helper_row_ = 0;
    helper_slot_ = 0;
    helper_count_ = 0;
    helper_pending_.clear();
    seen_lookups_.clear();
    lookup_position_ = -1;
  }

  // Queues the groups and lookups of one row and returns its lookup count
  uint64_t expect_row(const Row& row, uint64_t row_number) {
    uint64_t lookups = 0;
    for (int g = 0; g < kGroups; g++) {
      if (!logup_) expected_cells_.push_back(row[g]);
      if (row[g].lanes != 0) {
        expected_lookups_.push_back({false, row[g], row_number, g});
        for (int j = 0; j < kLanes; j++) {
          if (row[g].lanes >> j & 1) {
            expected_counts_[row[g].idx[j]]++;
            lookups++;
          }
        }
      }
    }
    return lookups;
  }

  // Feeds row records or group operations, whichever is given, and checks
  // what comes out. Keccak rows have no within-row constraints to check here,
  // so only SHA-256 rows of a trace pass go through the block checker and the
  // recount.
  void run_stream(const Phase& phase, const std::vector<Record>& records, const std::vector<Operation>& ops) {
    const bool recounted = top_->cfg_hash == kHashSha256 && !logup_;
    const std::array<uint64_t, kLookupEntries>& expected_counts = expected_counts_;
    counts_.fill(0);
    recount_.fill(0);
    checker_.start_batch();
    cell_count_ = 0;
    row_count_ = 0;
    size_t next_record = 0;
    size_t next_op = 0;
    uint64_t producer_wait = 0;
    uint64_t first_cell_cycle = 0, last_cell_cycle = 0;
    uint64_t first_helper_cycle = 0, last_helper_cycle = 0;
    uint64_t idle = 0;
    bool stopped = false;
    const uint64_t total_cells = expected_cells_.size();

    while (true) {
      // Inputs for this cycle
      if (!top_->row_valid && !top_->gop_valid) {
        if (producer_wait > 0) {
          producer_wait--;
        } else if (next_record < records.size()) {
          drive_record(records[next_record]);
          top_->row_valid = 1;
        } else if (next_op < ops.size()) {
          drive_operation(ops[next_op]);
          top_->gop_valid = 1;
        }
      }
      if (phase.backpressure) {
        top_->cell_ready = ready_draw(cell_ready_level_, cell_ready_hold_);
        top_->lkp_ready = ready_draw(lkp_ready_level_, lkp_ready_hold_);
        top_->hlkp_ready = ready_draw(helper_ready_level_, helper_ready_hold_);
      } else {
        top_->cell_ready = 1;
        top_->lkp_ready = 1;
        top_->hlkp_ready = 1;
      }
      const bool raise_stop =
          phase.stop_after != 0 && !stopped && cell_count_ + helper_count_ >= phase.stop_after;
      if (raise_stop) {
        stopped = true;
        if (phase.reset) {
          run_reset();
        } else {
          run_stop();
        }
        break;
      }
      top_->eval();

      // Handshakes seen before the edge
      const bool row_fire = top_->row_valid && top_->row_ready;
      const bool gop_fire = top_->gop_valid && top_->gop_ready;
      const bool cell_fire = top_->cell_valid && top_->cell_ready;
      const bool lkp_fire = top_->lkp_valid && top_->lkp_ready;
      const bool helper_fire = top_->hlkp_valid && top_->hlkp_ready;
      if (logup_ && top_->cell_valid) fail("cell group offered in a logUp pass at cycle %" PRIu64, cycle_);
      if (!logup_ && top_->hlkp_valid) fail("helper group offered in a trace pass at cycle %" PRIu64, cycle_);
      if (cell_fire) {
        if (cell_count_ == 0) first_cell_cycle = cycle_;
        last_cell_cycle = cycle_;
        check_cells();
      }
      if (lkp_fire) check_lookups();
      if (helper_fire) {
        if (helper_count_ == 0) first_helper_cycle = cycle_;
        last_helper_cycle = cycle_;
        check_helper();
      }
      tick();

      if (row_fire) {
        top_->row_valid = 0;
        producer_wait = phase.latest ? latest_wait(next_record) : phase.max_gap ? rng_() % (phase.max_gap + 1) : 0;
        next_record++;
      }
      if (gop_fire) {
        top_->gop_valid = 0;
        next_op++;
        producer_wait = phase.max_gap && rng_() % 8 == 0 ? rng_() % (phase.max_gap + 1) : 0;
      }
      idle = (cell_fire || lkp_fire || helper_fire) ? 0 : idle + 1;
      if (idle > kStallCycles) {
        fail("phase %s: no progress for %" PRIu64 " cycles at group %" PRIu64 " of %" PRIu64, phase.name,
             idle, cell_count_, total_cells);
        return;
      }
      if (cycle_ > kWatchdogCycles) {
        fail("watchdog: %" PRIu64 " cycles", cycle_);
        std::exit(1);
      }
      if (cell_count_ == total_cells && expected_lookups_.empty() && top_->empty &&
          (!logup_ || helper_row_ == helper_rows_)) {
        break;
      }
      if (g_errors) return;
    }

    if (stopped) return;

    resolve_helpers();
    if (!helper_pending_.empty()) fail("%zu helper groups left unmatched", helper_pending_.size());

    // Counts against the layout model and against the emitted cells
    for (int i = 0; i < kLookupEntries; i++) {
      if (counts_[i] != expected_counts[i]) {
        fail("lookup entry %d counted %" PRIu64 " times, expected %" PRIu64, i, counts_[i], expected_counts[i]);
      }
      if (recounted && counts_[i] != recount_[i]) {
        fail("lookup entry %d counted %" PRIu64 " times, emitted cells give %" PRIu64, i, counts_[i],
             recount_[i]);
      }
    }
    if (phase.measure_rate && logup_) {
      // One group a cycle, the row's last slot group leaving one cycle
      // after the row's last group
      const uint64_t span = last_helper_cycle - first_helper_cycle;
      const uint64_t expect = kGroups * (helper_rows_ - 1) + kLastGroup - helper_groups_.front();
      std::printf("  %" PRIu64 " helper groups in %" PRIu64 " cycles (expected %" PRIu64 ")\n", helper_count_,
                  span + 1, expect + 1);
      if (span != expect) fail("phase %s: helper stream has gaps", phase.name);
    } else if (phase.measure_rate) {
      const uint64_t span = last_cell_cycle - first_cell_cycle;
      const uint64_t expect = (phase.field == kFieldGoldilocks ? 2 : 1) * (total_cells - 1);
      std::printf("  %" PRIu64 " groups in %" PRIu64 " cycles (expected %" PRIu64 ")\n", total_cells, span + 1,
                  expect + 1);
      if (span != expect) fail("phase %s: group stream has gaps", phase.name);
    }
    if (logup_) {
      std::printf("  %" PRIu64 " rows, %" PRIu64 " helper groups checked, %" PRIu64 " cycles so far\n",
                  helper_row_, helper_count_, cycle_);
    } else {
      std::printf("  %" PRIu64 " rows, %" PRIu64 " groups checked, %" PRIu64 " cycles so far\n", row_count_,
                  cell_count_, cycle_);
    }
  }

 private:
  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
    if (context_->gotFinish()) {
      fail("simulation finished (assertion) at cycle %" PRIu64, cycle_);
      std::exit(1);
    }
  }

  // A record is taken with its second group, and the next one must be on
  // offer for the cycle after its last group: 10 groups for a step record, 9
  // for a tail record and 49 for the feed-forward record.
  static uint64_t latest_wait(size_t record) {
    const size_t position = record % 201;
    if (position == 200) return 49 - 2;
    return position % 5 == 4 ? 9 - 2 : 10 - 2;
  }

  bool ready_draw(unsigned& level, unsigned& hold) {
    static const unsigned kLevels[] = {100, 90, 50, 15};
    if (hold == 0) {
      level = kLevels[rng_() % 4];
      hold = 20 + rng_() % 400;
    }
    hold--;
    return rng_() % 100 < level;
  }

  void drive_record(const Record& rec) {
    for (int i = 0; i < 16; i++) top_->row_word[i] = rec.word[i];
    uint64_t carries = 0;
    for (int i = 0; i < 16; i++) carries |= static_cast<uint64_t>(rec.carry[i] & 7) << (3 * i);
    top_->row_carry = carries;
    top_->row_final = rec.final_row;
    top_->row_round = rec.round;
    top_->row_first = rec.first;
    top_->row_last = rec.last;
    top_->row_cont = rec.cont;
    top_->row_batch_last = rec.batch_last;
    top_->row_slot = rec.slot;
    top_->row_func = rec.func;
    top_->row_split = rec.split;
  }

  void drive_operation(const Operation& op) {
    top_->gop_kind = op.kind;
    top_->gop_shift = op.shift;
    top_->gop_p = op.p;
    top_->gop_q = op.q;
    top_->gop_ctl = pack_control(op.ctl);
    top_->gop_last = op.last;
  }

  void check_cells() {
    if (expected_cells_.empty()) {
      fail("unexpected group at cycle %" PRIu64, cycle_);
      return;
    }
    const Group expect = expected_cells_.front();
    expected_cells_.pop_front();
    const int group = static_cast<int>(cell_count_ % kGroups);
    if (top_->cell_mask != 0xff) fail("row %" PRIu64 " group %d: mask %02x", row_count_, group, top_->cell_mask);
    if (top_->cell_row_end != (group == kLastGroup)) {
      fail("row %" PRIu64 " group %d: row_end %d", row_count_, group, top_->cell_row_end);
    }
    for (int j = 0; j < kLanes; j++) {
      const uint16_t seen = static_cast<uint16_t>(top_->cell_cells[j / 2] >> (16 * (j % 2)));
      row_cells_[group][j] = seen;
      if (seen != expect.cell[j]) {
        fail("row %" PRIu64 " group %d lane %d: cell %u, expected %u", row_count_, group, j, seen, expect.cell[j]);
      }
    }
    cell_count_++;
    if (group == kLastGroup) {
      if (top_->cfg_hash == kHashSha256) {
        checker_.check(row_cells_, row_count_);
        count_row_lookups(row_cells_, recount_);
      }
      row_count_++;
    }
  }

  void check_lookups() {
    const unsigned lanes = top_->lkp_lane_valid;
    const bool last = top_->lkp_last;
    if (lanes == 0 && !last) return;  // an idle beat is allowed
    if (lanes != 0) {
      if (expected_lookups_.empty() || expected_lookups_.front().last_marker) {
        fail("unexpected lookup beat (lanes %02x) at cycle %" PRIu64, lanes, cycle_);
        return;
      }
      const ExpectedLookup expect = expected_lookups_.front();
      expected_lookups_.pop_front();
      record_lookup(expect.row, expect.group_index, lanes);
      if (lanes != expect.group.lanes) {
        fail("row %" PRIu64 " group %d: lookup lanes %02x, expected %02x", expect.row, expect.group_index, lanes,
             expect.group.lanes);
      }
      for (int j = 0; j < kLanes; j++) {
        if (!(lanes >> j & 1)) continue;
        const unsigned idx = index_lane(j);
        counts_[idx < kLookupEntries ? idx : 0]++;
        if (idx != expect.group.idx[j]) {
          fail("row %" PRIu64 " group %d lane %d: lookup %u, expected %u", expect.row, expect.group_index, j, idx,
               expect.group.idx[j]);
        }
      }
    }
    if (last) {
      if (expected_lookups_.empty() || !expected_lookups_.front().last_marker) {
        fail("lookup last at cycle %" PRIu64 " before the end of the batch's last row", cycle_);
        return;
      }
      lookup_position_ = position(expected_lookups_.front().row, expected_lookups_.front().group_index);
      expected_lookups_.pop_front();
      resolve_helpers();
    }
  }

  static int64_t position(uint64_t row, int group) { return static_cast<int64_t>(row) * 64 + group; }

  // The lookups seen toward gw_mult are the record that helper groups are
  // checked against. Every lookup group of a logUp pass must own a slot.
  void record_lookup(uint64_t row, int group, unsigned lanes) {
    lookup_position_ = position(row, group);
    if (!logup_) return;
    bool has_slot = false;
    for (int g : helper_groups_) has_slot = has_slot || g == group;
    if (!has_slot) fail("row %" PRIu64 " group %d: lookups at a position without a helper slot", row, group);
    Group seen;
    seen.lanes = static_cast<uint8_t>(lanes);
    for (int j = 0; j < kLanes; j++) seen.idx[j] = static_cast<uint16_t>(index_lane(j));
    seen_lookups_[lookup_position_] = seen;
    resolve_helpers();
  }

  // A helper group must hold every slot of its row in order, the row's last
  // slot marked, and the batch end on the last row
  void check_helper() {
    const unsigned lanes = top_->hlkp_lane_valid;
    const unsigned slot = top_->hlkp_slot;
    const bool row_last = top_->hlkp_row_last;
    const bool batch_end = top_->hlkp_batch_end;
    helper_count_++;
    if (helper_row_ >= helper_rows_) {
      fail("helper group (slot %u) after the batch's last row at cycle %" PRIu64, slot, cycle_);
      return;
    }
    const bool last_slot = helper_slot_ + 1 == helper_groups_.size();
    const bool last_row = helper_row_ + 1 == helper_rows_;
    if (slot != helper_slot_ || row_last != last_slot || batch_end != (last_slot && last_row)) {
      fail("helper row %" PRIu64 ": slot %u row_last %d batch_end %d, expected slot %u row_last %d batch_end %d",
           helper_row_, slot, row_last, batch_end, helper_slot_, last_slot, last_slot && last_row);
    }
    HelperGroup group;
    group.row = helper_row_;
    group.group_index = helper_groups_[helper_slot_];
    group.lanes = static_cast<uint8_t>(lanes);
    for (int j = 0; j < kLanes; j++) group.idx[j] = static_cast<uint16_t>(helper_index_lane(j));
    helper_pending_.push_back(group);
    if (last_slot) {
      helper_row_++;
      helper_slot_ = 0;
    } else {
      helper_slot_++;
    }
    resolve_helpers();
  }

  // A helper group is compared once the lookup stream has passed its
  // position: it must carry the lanes and indices seen toward gw_mult, or
  // no lane where that position made no lookup.
  void resolve_helpers() {
    while (!helper_pending_.empty() &&
           position(helper_pending_.front().row, helper_pending_.front().group_index) <= lookup_position_) {
      const HelperGroup got = helper_pending_.front();
      helper_pending_.pop_front();
      const int64_t at = position(got.row, got.group_index);
      const auto seen = seen_lookups_.find(at);
      const Group expect = seen == seen_lookups_.end() ? Group{} : seen->second;
      if (seen != seen_lookups_.end()) seen_lookups_.erase(seen);
      if (got.lanes != expect.lanes) {
        fail("helper row %" PRIu64 " group %d: lanes %02x, toward gw_mult %02x", got.row, got.group_index, got.lanes,
             expect.lanes);
        continue;
      }
      for (int j = 0; j < kLanes; j++) {
        if ((got.lanes >> j & 1) && got.idx[j] != expect.idx[j]) {
          fail("helper row %" PRIu64 " group %d lane %d: index %u, toward gw_mult %u", got.row, got.group_index, j,
               got.idx[j], expect.idx[j]);
        }
      }
    }
  }

  // Reset in mid-stream: no valid or ready while it is low, empty after it
  void run_reset() {
    std::printf("  reset after %" PRIu64 " groups\n", cell_count_ + helper_count_);
    top_->rst_n = 0;
    for (int i = 0; i < 4; i++) {
      top_->row_valid = rng_() & 1;
      top_->gop_valid = rng_() & 1;
      top_->cell_ready = rng_() & 1;
      top_->lkp_ready = rng_() & 1;
      top_->hlkp_ready = rng_() & 1;
      top_->eval();
      if (top_->row_ready) fail("row input ready during reset");
      if (top_->gop_ready) fail("operation input ready during reset");
      if (i > 0 && (top_->cell_valid || top_->lkp_valid || top_->hlkp_valid)) fail("output valid during reset");
      tick();
    }
    top_->row_valid = 0;
    top_->gop_valid = 0;
    top_->rst_n = 1;
    for (int i = 0; i < 10; i++) {
      top_->eval();
      if (top_->cell_valid || top_->lkp_valid || top_->hlkp_valid || !top_->empty) {
        fail("batch data left after reset");
      }
      tick();
    }
  }

  // Ten-bit lookup index of one lane from an 80-bit port
  static unsigned lane_of(const uint32_t* port, int lane) {
    unsigned value = 0;
    for (int bit = 0; bit < 10; bit++) {
      const int pos = 10 * lane + bit;
      value |= ((port[pos / 32] >> (pos % 32)) & 1u) << bit;
    }
    return value;
  }
  unsigned index_lane(int lane) const { return lane_of(top_->lkp_idx.data(), lane); }
  unsigned helper_index_lane(int lane) const { return lane_of(top_->hlkp_idx.data(), lane); }

  // Batch stop in mid-stream: outputs drop, input is taken and dropped, the
  // unit reports empty, and nothing of the batch comes out afterwards.
  void run_stop() {
    std::printf("  batch stop after %" PRIu64 " groups\n", cell_count_ + helper_count_);
    top_->cfg_stop = 1;
    for (int i = 0; i < 30; i++) {
      if (!top_->row_valid) {
        Record junk;
        junk.round = rng_() & 63;
        for (auto& w : junk.word) w = static_cast<uint32_t>(rng_());
        drive_record(junk);
        top_->row_valid = rng_() & 1;
      }
      if (!top_->gop_valid) {
        drive_operation(keccak_rows(rng_, 1)[rng_() % kGroups]);
        top_->gop_valid = rng_() & 1;
      }
      top_->cell_ready = rng_() & 1;
      top_->lkp_ready = rng_() & 1;
      top_->hlkp_ready = rng_() & 1;
      top_->eval();
      if (!top_->row_ready) fail("row input not taken during batch stop");
      if (keccak_build() && !top_->gop_ready) fail("operation input not taken during batch stop");
      if (i > 0 && (top_->cell_valid || top_->lkp_valid || top_->hlkp_valid)) fail("output valid during batch stop");
      if (i > 0 && !top_->empty) fail("not empty during batch stop");
      tick();
      if (top_->row_valid && top_->row_ready) top_->row_valid = 0;
      if (top_->gop_valid && top_->gop_ready) top_->gop_valid = 0;
    }
    top_->row_valid = 0;
    top_->gop_valid = 0;
    top_->cfg_stop = 0;
    top_->eval();
    for (int i = 0; i < 10; i++) {
      top_->eval();
      if (top_->cell_valid || top_->lkp_valid || top_->hlkp_valid || !top_->empty) {
        fail("batch data left after stop");
      }
      tick();
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_decomp> top_;
  uint64_t cycle_ = 0;
  std::deque<Group> expected_cells_;
  std::deque<ExpectedLookup> expected_lookups_;
  std::array<uint64_t, kLookupEntries> expected_counts_{};
  std::array<uint64_t, kLookupEntries> counts_{};
  std::array<uint64_t, kLookupEntries> recount_{};
  BlockChecker checker_;
  Cells row_cells_{};
  uint64_t cell_count_ = 0;
  uint64_t row_count_ = 0;
  unsigned cell_ready_level_ = 100, cell_ready_hold_ = 0;
  unsigned lkp_ready_level_ = 100, lkp_ready_hold_ = 0;

  // logUp pass
  struct HelperGroup {
    uint64_t row = 0;
    int group_index = 0;
    uint8_t lanes = 0;
    std::array<uint16_t, kLanes> idx{};
  };
  bool logup_ = false;
  std::vector<int> helper_groups_;
  uint64_t helper_rows_ = 0;
  uint64_t helper_row_ = 0;
  unsigned helper_slot_ = 0;
  uint64_t helper_count_ = 0;
  std::deque<HelperGroup> helper_pending_;
  std::unordered_map<int64_t, Group> seen_lookups_;
  int64_t lookup_position_ = -1;
  unsigned helper_ready_level_ = 100, helper_ready_hold_ = 0;
};

// ---------------------------------------------------------------------------
// Stimulus

std::vector<uint8_t> text_bytes(const char* text) {
  return std::vector<uint8_t>(text, text + std::strlen(text));
}

Entry message(const std::string& name, std::vector<uint8_t> bytes, const std::string& digest = "") {
  Entry e;
  e.name = name;
  e.bytes = std::move(bytes);
  e.digest = digest;
  return e;
}

Entry continuation(const std::string& name, const State& chain, std::vector<uint8_t> blocks) {
  Entry e;
  e.name = name;
  e.cont = true;
  e.chain = chain;
  e.bytes = std::move(blocks);
  return e;
}

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t n) {
  std::vector<uint8_t> bytes(n);
  for (auto& b : bytes) b = static_cast<uint8_t>(rng());
  return bytes;
}

State random_state(std::mt19937_64& rng) {
  State s{};
  for (auto& w : s) w = static_cast<uint32_t>(rng());
  return s;
}

// Test vectors, edge blocks and random entries
std::vector<Entry> vector_batch(std::mt19937_64& rng) {
  std::vector<Entry> entries;
  entries.push_back(message("empty", {}, "e3b0c44298fc1c149afbf4c8996fb92427ae41e4649b934ca495991b7852b855"));
  entries.push_back(message("abc", text_bytes("abc"),
                            "ba7816bf8f01cfea414140de5dae2223b00361a396177a9cb410ff61f20015ad"));
  entries.push_back(continuation("zero block, zero state", State{}, std::vector<uint8_t>(64, 0)));
  entries.push_back(message("448-bit", text_bytes("abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq"),
                            "248d6a61d20638b8e5c026930c3e6039a33ce45964ff2167f6ecedd419db06c1"));
  State ones{};
  ones.fill(0xffffffff);
  entries.push_back(continuation("ones block, ones state", ones, std::vector<uint8_t>(64, 0xff)));
  entries.push_back(message("64 zero bytes", std::vector<uint8_t>(64, 0)));
  entries.push_back(message("64 0xff bytes", std::vector<uint8_t>(64, 0xff)));
  entries.push_back(message("random 55", random_bytes(rng, 55)));
  return entries;
}

std::vector<Entry> random_batch(std::mt19937_64& rng, unsigned count) {
  std::vector<Entry> entries;
  for (unsigned i = 0; i < count; i++) {
    if (rng() % 4 == 0) {
      entries.push_back(continuation("random continuation " + std::to_string(i), random_state(rng),
                                     random_bytes(rng, 64 * (1 + rng() % 3))));
    } else {
      entries.push_back(message("random message " + std::to_string(i), random_bytes(rng, rng() % 200)));
    }
  }
  return entries;
}

// RIPEMD-160 vectors (Dobbertin, Bosselaers and Preneel), continuations and edge lengths
std::vector<RmdEntry> ripemd_vector_batch(std::mt19937_64& rng) {
  auto message = [](const std::string& name, std::vector<uint8_t> bytes, const std::string& digest = "") {
    RmdEntry e;
    e.name = name;
    e.bytes = std::move(bytes);
    e.digest = digest;
    return e;
  };
  auto continuation = [](const std::string& name, const Chain& chain, std::vector<uint8_t> blocks) {
    RmdEntry e;
    e.name = name;
    e.cont = true;
    e.chain = chain;
    e.bytes = std::move(blocks);
    return e;
  };
  std::vector<RmdEntry> entries;
  entries.push_back(message("empty", {}, "9c1185a5c5e9fc54612808977ee8f548b2258d31"));
  entries.push_back(message("abc", text_bytes("abc"), "8eb208f7e05d987a9b044a8e98c6b087f15a0bfc"));
  entries.push_back(continuation("zero block, zero state", Chain{}, std::vector<uint8_t>(64, 0)));
  entries.push_back(message("448-bit", text_bytes("abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq"),
                            "12a053384a9c0c88e405a06c27dcf49ada62eb2b"));
  Chain ones{};
  ones.fill(0xffffffff);
  entries.push_back(continuation("ones block, ones state", ones, std::vector<uint8_t>(64, 0xff)));
  entries.push_back(message("64 zero bytes", std::vector<uint8_t>(64, 0)));
  entries.push_back(message("random 55", random_bytes(rng, 55)));
  entries.push_back(message("random 56", random_bytes(rng, 56)));
  return entries;
}

std::vector<RmdEntry> ripemd_random_batch(std::mt19937_64& rng, unsigned count) {
  std::vector<RmdEntry> entries;
  for (unsigned i = 0; i < count; i++) {
    RmdEntry e;
    if (rng() % 4 == 0) {
      e.name = "random continuation " + std::to_string(i);
      e.cont = true;
      for (auto& w : e.chain) w = static_cast<uint32_t>(rng());
      e.bytes = random_bytes(rng, 64 * (1 + rng() % 3));
    } else {
      e.name = "random message " + std::to_string(i);
      e.bytes = random_bytes(rng, rng() % 200);
    }
    entries.push_back(e);
  }
  return entries;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);

  std::mt19937_64 stimulus(seed);
  Harness harness(seed ^ 0x5eed);
  harness.reset();
  const char* name = harness.logup_build()
                         ? (harness.keccak_build() ? "decomp_logup_keccak"
                            : harness.ripemd_build() ? "decomp_logup_rmd" : "decomp_logup")
                     : harness.keccak_build() ? "decomp_keccak"
                     : harness.ripemd_build() ? "decomp_rmd" : "decomp_rows";
  std::printf("%s seed %" PRIu64 "\n", name, seed);

  checker_self_test(stimulus);

  using Phase = Harness::Phase;
  const std::vector<std::pair<Phase, std::vector<Entry>>> phases = {
      {Phase{"babybear full rate", kFieldBabyBear, false, 0, true, 0, false}, vector_batch(stimulus)},
      {Phase{"babybear backpressure", kFieldBabyBear, true, 80, false, 0, false}, random_batch(stimulus, 12)},
      {Phase{"babybear stop", kFieldBabyBear, true, 30, false, 3000, false}, random_batch(stimulus, 4)},
      {Phase{"goldilocks full rate", kFieldGoldilocks, false, 0, true, 0, false}, random_batch(stimulus, 4)},
      {Phase{"goldilocks backpressure", kFieldGoldilocks, true, 120, false, 0, false}, vector_batch(stimulus)},
      {Phase{"goldilocks stop", kFieldGoldilocks, true, 0, false, 5000, false}, random_batch(stimulus, 3)},
      {Phase{"babybear after stop", kFieldBabyBear, true, 60, false, 0, false}, random_batch(stimulus, 6)},
      {Phase{"babybear reset", kFieldBabyBear, true, 20, false, 4000, true}, random_batch(stimulus, 3)},
      {Phase{"goldilocks after reset", kFieldGoldilocks, true, 40, false, 0, false}, random_batch(stimulus, 4)}};
  for (const auto& phase : phases) {
    if (g_errors) break;
    harness.run_phase(phase.first, phase.second);
  }

  // Keccak operations, with a SHA-256 batch between two Keccak batches
  if (harness.keccak_build() && !g_errors) {
    std::mt19937_64 operations(seed ^ 0x6b656363);
    struct KeccakPhase {
      Phase phase;
      unsigned hash;
      unsigned rows;
    };
    const std::vector<KeccakPhase> keccak_phases = {
        {Phase{"keccak babybear full rate", kFieldBabyBear, false, 0, true, 0, false}, kHashKeccak256, 40},
        {Phase{"keccak babybear backpressure", kFieldBabyBear, true, 6, false, 0, false}, kHashSha3_256, 60},
        {Phase{"keccak babybear stop", kFieldBabyBear, true, 4, false, 1500, false}, kHashKeccak256, 60},
        {Phase{"keccak goldilocks full rate", kFieldGoldilocks, false, 0, true, 0, false}, kHashSha3_256, 30},
        {Phase{"keccak goldilocks backpressure", kFieldGoldilocks, true, 6, false, 0, false}, kHashKeccak256, 40},
        {Phase{"keccak goldilocks stop", kFieldGoldilocks, true, 0, false, 800, false}, kHashSha3_256, 40},
        {Phase{"keccak babybear reset", kFieldBabyBear, true, 3, false, 1000, true}, kHashKeccak256, 40},
        {Phase{"keccak after reset", kFieldBabyBear, true, 5, false, 0, false}, kHashSha3_256, 30}};
    for (size_t i = 0; i < keccak_phases.size() && !g_errors; i++) {
      const KeccakPhase& k = keccak_phases[i];
      harness.run_keccak_phase(k.phase, k.hash, keccak_rows(operations, k.rows));
      if (i == 2 && !g_errors) {
        harness.run_phase(Phase{"babybear after keccak", kFieldBabyBear, true, 60, false, 0, false},
                          random_batch(stimulus, 3));
      }
    }
  }

  // RIPEMD-160 records, with a SHA-256 batch between two RIPEMD-160 batches
  if (harness.ripemd_build() && !g_errors) {
    std::mt19937_64 ripemd(seed ^ 0x726d64);
    const std::vector<std::pair<Phase, std::vector<RmdEntry>>> ripemd_phases = {
        {Phase{"ripemd babybear full rate", kFieldBabyBear, false, 0, true, 0, false}, ripemd_vector_batch(ripemd)},
        {Phase{"ripemd babybear latest records", kFieldBabyBear, false, 0, true, 0, false, true},
         ripemd_random_batch(ripemd, 6)},
        {Phase{"ripemd babybear backpressure", kFieldBabyBear, true, 12, false, 0, false},
         ripemd_random_batch(ripemd, 10)},
        {Phase{"ripemd babybear stop", kFieldBabyBear, true, 6, false, 3000, false}, ripemd_random_batch(ripemd, 4)},
        {Phase{"ripemd goldilocks full rate", kFieldGoldilocks, false, 0, true, 0, false},
         ripemd_random_batch(ripemd, 4)},
        {Phase{"ripemd goldilocks backpressure", kFieldGoldilocks, true, 20, false, 0, false},
         ripemd_vector_batch(ripemd)},
        {Phase{"ripemd goldilocks stop", kFieldGoldilocks, true, 0, false, 5000, false}, ripemd_random_batch(ripemd, 3)},
        {Phase{"ripemd babybear reset", kFieldBabyBear, true, 3, false, 2500, true}, ripemd_random_batch(ripemd, 3)},
        {Phase{"ripemd after reset", kFieldBabyBear, true, 8, false, 0, false}, ripemd_random_batch(ripemd, 5)}};
    for (size_t i = 0; i < ripemd_phases.size() && !g_errors; i++) {
      harness.run_ripemd_phase(ripemd_phases[i].first, ripemd_phases[i].second);
      if (i == 2 && !g_errors) {
        harness.run_phase(Phase{"babybear after ripemd", kFieldBabyBear, true, 60, false, 0, false},
                          random_batch(stimulus, 3));
      }
    }
  }

  // logUp passes of each hash the build has, between trace passes, with stop
  // and reset in mid-pass and batches without rows
  if (harness.logup_build() && !g_errors) {
    std::mt19937_64 logup(seed ^ 0x6c6f67);
    auto logup_phase = [](Phase phase) {
      phase.logup = true;
      return phase;
    };
    const std::vector<std::pair<Phase, std::vector<Entry>>> logup_phases = {
        {logup_phase(Phase{"logup full rate", kFieldBabyBear, false, 0, true, 0, false}), vector_batch(logup)},
        {logup_phase(Phase{"logup backpressure", kFieldBabyBear, true, 80, false, 0, false}),
         random_batch(logup, 12)},
        {logup_phase(Phase{"logup stop", kFieldBabyBear, true, 30, false, 2000, false}), random_batch(logup, 4)},
        {Phase{"trace after logup stop", kFieldBabyBear, true, 60, false, 0, false}, random_batch(logup, 4)},
        {logup_phase(Phase{"logup after trace", kFieldBabyBear, true, 0, false, 0, false}), random_batch(logup, 6)},
        {logup_phase(Phase{"logup reset", kFieldBabyBear, true, 20, false, 1500, true}), random_batch(logup, 3)},
        {logup_phase(Phase{"logup after reset", kFieldBabyBear, true, 40, false, 0, false}),
         random_batch(logup, 5)}};
    for (const auto& phase : logup_phases) {
      if (g_errors) break;
      harness.run_phase(phase.first, phase.second);
    }
    if (!g_errors) harness.run_empty_batch(kHashSha256, true);
    if (!g_errors) harness.run_empty_batch(kHashSha256, false);
    if (!g_errors) {
      harness.run_phase(logup_phase(Phase{"logup after empty", kFieldBabyBear, true, 10, false, 0, false}),
                        random_batch(logup, 3));
    }

    if (harness.keccak_build()) {
      struct KeccakPhase {
        Phase phase;
        unsigned hash;
        unsigned rows;
      };
      const std::vector<KeccakPhase> keccak_phases = {
          {logup_phase(Phase{"keccak logup full rate", kFieldBabyBear, false, 0, true, 0, false}), kHashKeccak256,
           40},
          {logup_phase(Phase{"keccak logup backpressure", kFieldBabyBear, true, 6, false, 0, false}),
           kHashSha3_256, 60},
          {logup_phase(Phase{"keccak logup stop", kFieldBabyBear, true, 4, false, 900, false}), kHashKeccak256, 40},
          {Phase{"keccak trace after logup", kFieldBabyBear, true, 5, false, 0, false}, kHashSha3_256, 20},
          {logup_phase(Phase{"keccak logup reset", kFieldBabyBear, true, 3, false, 700, true}), kHashSha3_256, 30},
          {logup_phase(Phase{"keccak logup after reset", kFieldBabyBear, true, 5, false, 0, false}),
           kHashKeccak256, 30}};
      for (const KeccakPhase& k : keccak_phases) {
        if (g_errors) break;
        harness.run_keccak_phase(k.phase, k.hash, keccak_rows(logup, k.rows));
      }
      if (!g_errors) harness.run_empty_batch(kHashKeccak256, true);
    }

    if (harness.ripemd_build()) {
      const std::vector<std::pair<Phase, std::vector<RmdEntry>>> ripemd_phases = {
          {logup_phase(Phase{"ripemd logup full rate", kFieldBabyBear, false, 0, true, 0, false}),
           ripemd_vector_batch(logup)},
          {logup_phase(Phase{"ripemd logup latest records", kFieldBabyBear, false, 0, true, 0, false, true}),
           ripemd_random_batch(logup, 4)},
          {logup_phase(Phase{"ripemd logup backpressure", kFieldBabyBear, true, 12, false, 0, false}),
           ripemd_random_batch(logup, 8)},
          {logup_phase(Phase{"ripemd logup stop", kFieldBabyBear, true, 6, false, 1500, false}),
           ripemd_random_batch(logup, 4)},
          {Phase{"ripemd trace after logup", kFieldBabyBear, true, 8, false, 0, false}, ripemd_random_batch(logup, 3)},
          {logup_phase(Phase{"ripemd logup reset", kFieldBabyBear, true, 3, false, 1200, true}),
           ripemd_random_batch(logup, 3)},
          {logup_phase(Phase{"ripemd logup after reset", kFieldBabyBear, true, 8, false, 0, false}),
           ripemd_random_batch(logup, 4)}};
      for (const auto& phase : ripemd_phases) {
        if (g_errors) break;
        harness.run_ripemd_phase(phase.first, phase.second);
      }
      if (!g_errors) harness.run_empty_batch(kHashRipemd160, true);
    }
  }

  if (g_errors) {
    std::printf("FAIL %s (%d errors)\n", name, g_errors);
    return 1;
  }
  std::printf("PASS %s\n", name);
  return 0;
}
