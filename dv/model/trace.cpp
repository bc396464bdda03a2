#include "trace.h"

namespace gw {

const uint32_t kSha256K[64] = {
    0x428a2f98, 0x71374491, 0xb5c0fbcf, 0xe9b5dba5, 0x3956c25b, 0x59f111f1, 0x923f82a4, 0xab1c5ed5,
    0xd807aa98, 0x12835b01, 0x243185be, 0x550c7dc3, 0x72be5d74, 0x80deb1fe, 0x9bdc06a7, 0xc19bf174,
    0xe49b69c1, 0xefbe4786, 0x0fc19dc6, 0x240ca1cc, 0x2de92c6f, 0x4a7484aa, 0x5cb0a9dc, 0x76f988da,
    0x983e5152, 0xa831c66d, 0xb00327c8, 0xbf597fc7, 0xc6e00bf3, 0xd5a79147, 0x06ca6351, 0x14292967,
    0x27b70a85, 0x2e1b2138, 0x4d2c6dfc, 0x53380d13, 0x650a7354, 0x766a0abb, 0x81c2c92e, 0x92722c85,
    0xa2bfe8a1, 0xa81a664b, 0xc24b8b70, 0xc76c51a3, 0xd192e819, 0xd6990624, 0xf40e3585, 0x106aa070,
    0x19a4c116, 0x1e376c08, 0x2748774c, 0x34b0bcb5, 0x391c0cb3, 0x4ed8aa4a, 0x5b9cca4f, 0x682e6ff3,
    0x748f82ee, 0x78a5636f, 0x84c87814, 0x8cc70208, 0x90befffa, 0xa4506ceb, 0xbef9a3f7, 0xc67178f2};

const State kSha256Iv = {0x6a09e667, 0xbb67ae85, 0x3c6ef372, 0xa54ff53a,
                         0x510e527f, 0x9b05688c, 0x1f83d9ab, 0x5be0cd19};

namespace {

uint32_t rotr(uint32_t x, int r) { return (x >> r) | (x << (32 - r)); }
uint32_t big_sigma0(uint32_t x) { return rotr(x, 2) ^ rotr(x, 13) ^ rotr(x, 22); }
uint32_t big_sigma1(uint32_t x) { return rotr(x, 6) ^ rotr(x, 11) ^ rotr(x, 25); }
uint32_t small_sigma0(uint32_t x) { return rotr(x, 7) ^ rotr(x, 18) ^ (x >> 3); }
uint32_t small_sigma1(uint32_t x) { return rotr(x, 17) ^ rotr(x, 19) ^ (x >> 10); }
uint32_t limb(uint32_t x, int j) { return (x >> (4 * j)) & 15; }

// Writes the cells of one row and counts its lookups
class RowWriter {
 public:
  RowWriter(Row& row, Counts* counts, LaneIndex* lanes) : row_(row), counts_(counts), lanes_(lanes) {
    row_.fill(0);
    if (lanes_) lanes_->fill(-1);
  }

  void cell(int group, int lane, uint32_t value) { row_[group * kLanes + lane] = static_cast<uint16_t>(value); }

  void halves(int group, int lane, uint32_t word) {
    cell(group, lane, word & 0xffff);
    cell(group, lane + 1, word >> 16);
  }

  void limbs(int group, uint32_t word) {
    for (int j = 0; j < kLanes; j++) cell(group, j, limb(word, j));
  }

  void lookup(int group, int lane, int index) {
    if (counts_) (*counts_)[index]++;
    if (lanes_) (*lanes_)[group * kLanes + lane] = static_cast<int16_t>(index);
  }

  // Split at bit s: lo limbs in group lo_group with lookups, hi limbs without
  void split(int lo_group, int hi_group, uint32_t word, int s) {
    for (int j = 0; j < kLanes; j++) {
      uint32_t x = limb(word, j);
      cell(lo_group, j, x & ((1u << s) - 1));
      cell(hi_group, j, x >> s);
      lookup(lo_group, j, kSplitBase + 16 * (s - 1) + static_cast<int>(x));
    }
  }

  // Limbs of the bitwise result z = op(p, q) looked up in the table at base
  void bitwise(int group, int base, uint32_t p, uint32_t q, uint32_t z) {
    for (int j = 0; j < kLanes; j++) {
      cell(group, j, limb(z, j));
      lookup(group, j, base + 16 * static_cast<int>(limb(p, j)) + static_cast<int>(limb(q, j)));
    }
  }

  void carry(int group, int lane, uint32_t c) {
    cell(group, lane, c);
    lookup(group, lane, kCarryBase + static_cast<int>(c));
  }

  void control(int round, bool final_row, bool sched, const BlockControl& ctl) {
    cell(kCtlGroup, kCtlReal, 1);
    cell(kCtlGroup, kCtlRound, round);
    cell(kCtlGroup, kCtlFinal, final_row);
    cell(kCtlGroup, kCtlSched, sched);
    cell(kCtlGroup, kCtlFirst, ctl.first);
    cell(kCtlGroup, kCtlLast, ctl.last);
    cell(kCtlGroup, kCtlCont, ctl.cont);
    cell(kCtlGroup, kCtlSlot, ctl.slot);
  }

 private:
  Row& row_;
  Counts* counts_;
  LaneIndex* lanes_;
};

// Sum of 32-bit terms by halves, giving the two carries
struct HalfSum {
  uint32_t value, carry_lo, carry_hi;
};

template <size_t N>
HalfSum half_sum(const uint32_t (&terms)[N]) {
  uint64_t lo = 0, hi = 0;
  for (uint32_t t : terms) {
    lo += t & 0xffff;
    hi += t >> 16;
  }
  uint32_t carry_lo = static_cast<uint32_t>(lo >> 16);
  hi += carry_lo;
  uint32_t carry_hi = static_cast<uint32_t>(hi >> 16);
  return {static_cast<uint32_t>((hi & 0xffff) << 16 | (lo & 0xffff)), carry_lo, carry_hi};
}

}  // namespace

State block_rows(const Block& block, Row* rows, Counts* counts, LaneIndex* lanes) {
  uint32_t w[64];
  State s = block.h_in;

  for (int t = 0; t < kRoundRows; t++) {
    RowWriter row(rows[t], counts, lanes ? &lanes[t] : nullptr);
    const uint32_t a = s[0], b = s[1], c = s[2], d = s[3], e = s[4], f = s[5], g = s[6], h = s[7];
    const bool sched = t >= 16;
    const uint32_t w2 = sched ? w[t - 2] : 0;
    const uint32_t w7 = sched ? w[t - 7] : 0;
    const uint32_t w15 = sched ? w[t - 15] : 0;
    const uint32_t w16 = sched ? w[t - 16] : 0;
    const uint32_t s0 = small_sigma0(w15), s1 = small_sigma1(w2);

    HalfSum cw{0, 0, 0};
    if (sched) {
      const uint32_t terms[] = {s1, w7, s0, w16};
      cw = half_sum(terms);
      w[t] = cw.value;
    } else {
      w[t] = block.m[t];
    }

    const uint32_t bs0 = big_sigma0(a), bs1 = big_sigma1(e);
    const uint32_t ef = e & f, neg_eg = ~e & g, ch = ef | neg_eg;
    const uint32_t ab = a & b, axb = a ^ b, c_axb = c & axb, maj = ab | c_axb;
    const uint32_t k = kSha256K[t];
    const uint32_t e_terms[] = {d, h, bs1, ch, k, w[t]};
    const uint32_t a_terms[] = {h, bs1, ch, k, w[t], bs0, maj};
    const HalfSum ce = half_sum(e_terms), ca = half_sum(a_terms);

    // Packed groups
    row.halves(0, 0, a);
    row.halves(0, 2, b);
    row.halves(0, 4, c);
    row.halves(0, 6, d);
    row.halves(4, 0, e);
    row.halves(4, 2, f);
    row.halves(4, 4, g);
    row.halves(4, 6, h);
    row.halves(12, 0, w[t]);
    row.halves(12, 2, k);
    row.halves(12, 4, ca.value);
    row.halves(12, 6, ce.value);
    row.halves(20, 0, w2);
    row.halves(20, 2, w7);
    row.halves(20, 4, w15);
    row.halves(20, 6, w16);
    row.halves(24, 0, bs0);
    row.halves(24, 2, bs1);
    row.halves(24, 4, ch);
    row.halves(24, 6, maj);
    row.halves(46, 0, s0);
    row.halves(46, 2, s1);

    // Plain limbs
    row.limbs(2, a);
    row.limbs(6, e);
    row.limbs(8, w15);
    row.limbs(10, b);
    row.limbs(14, f);
    row.limbs(16, w2);
    row.limbs(18, c);
    row.limbs(22, g);

    // Rotate splits
    row.split(1, 26, a, 2);
    row.split(13, 28, a, 1);
    row.split(3, 30, e, 2);
    row.split(17, 32, e, 3);
    row.split(27, 34, e, 1);
    row.split(7, 36, w15, 3);
    row.split(21, 38, w15, 2);
    row.split(11, 40, w2, 1);
    row.split(23, 42, w2, 3);
    row.split(31, 44, w2, 2);

    // Bitwise groups
    row.bitwise(5, kAndBase, e, f, ef);
    row.bitwise(9, kXorBase, a, b, axb);
    row.bitwise(15, kAndNotBase, e, g, neg_eg);
    row.bitwise(19, kAndBase, a, b, ab);
    row.bitwise(29, kAndBase, c, axb, c_axb);
    const uint32_t r2_13 = rotr(a, 2) ^ rotr(a, 13);
    const uint32_t r6_11 = rotr(e, 6) ^ rotr(e, 11);
    const uint32_t r7_18 = rotr(w15, 7) ^ rotr(w15, 18);
    const uint32_t r17_19 = rotr(w2, 17) ^ rotr(w2, 19);
    row.bitwise(33, kXorBase, rotr(a, 2), rotr(a, 13), r2_13);
    row.bitwise(35, kXorBase, rotr(e, 6), rotr(e, 11), r6_11);
    row.bitwise(37, kXorBase, rotr(w15, 7), rotr(w15, 18), r7_18);
    row.bitwise(39, kXorBase, rotr(w2, 17), rotr(w2, 19), r17_19);
    row.bitwise(41, kXorBase, r2_13, rotr(a, 22), bs0);
    row.bitwise(43, kXorBase, r6_11, rotr(e, 25), bs1);
    row.bitwise(45, kXorBase, r7_18, w15 >> 3, s0);
    row.bitwise(47, kXorBase, r17_19, w2 >> 10, s1);

    // Carries
    row.carry(25, 0, ce.carry_lo);
    row.carry(25, 1, ce.carry_hi);
    row.carry(25, 2, ca.carry_lo);
    row.carry(25, 3, ca.carry_hi);
    row.carry(25, 4, cw.carry_lo);
    row.carry(25, 5, cw.carry_hi);

    row.control(t, false, sched, block.control);

    s = {ca.value, a, b, c, ce.value, e, f, g};
  }

  // Finalization row
  RowWriter row(rows[kRoundRows], counts, lanes ? &lanes[kRoundRows] : nullptr);
  State h_out;
  for (int i = 0; i < 8; i++) {
    const uint32_t terms[] = {block.h_in[i], s[i]};
    const HalfSum sum = half_sum(terms);
    h_out[i] = sum.value;
    const int in_group = i < 4 ? 0 : 4, out_group = i < 4 ? 12 : 20, carry_group = i < 4 ? 25 : 27;
    const int lane = 2 * (i % 4);
    row.halves(in_group, lane, block.h_in[i]);
    row.halves(out_group, lane, h_out[i]);
    row.carry(carry_group, lane, sum.carry_lo);
    row.carry(carry_group, lane + 1, sum.carry_hi);
  }
  row.control(kRoundRows, true, false, block.control);
  return h_out;
}

// Field encodings

uint64_t field_prime(int field) {
  switch (field) {
    case kBabyBear: return 0x78000001;
    case kKoalaBear: return 0x7f000001;
    default: return 0xffffffff00000001ull;
  }
}

unsigned cell_bytes(int field) { return field == kGoldilocks ? 8 : 4; }

namespace {

uint64_t mul_mod(uint64_t a, uint64_t b, uint64_t p) {
  return static_cast<uint64_t>(static_cast<unsigned __int128>(a) * b % p);
}

uint64_t pow_mod(uint64_t a, uint64_t e, uint64_t p) {
  uint64_t r = 1;
  for (a %= p; e; e >>= 1, a = mul_mod(a, a, p)) {
    if (e & 1) r = mul_mod(r, a, p);
  }
  return r;
}

}  // namespace

uint64_t encode_cell(int field, bool montgomery, uint64_t value) {
  const uint64_t p = field_prime(field);
  if (!montgomery || field == kGoldilocks) return value % p;
  return mul_mod(value, uint64_t{1} << 32, p);
}

bool decode_cell(int field, bool montgomery, uint64_t encoded, uint64_t* value) {
  const uint64_t p = field_prime(field);
  if (encoded >= p) return false;
  if (!montgomery || field == kGoldilocks) {
    *value = encoded;
    return true;
  }
  // R^-1 = R^(p-2) by Fermat
  static const uint64_t inverse[2] = {pow_mod(uint64_t{1} << 32, field_prime(kBabyBear) - 2, field_prime(kBabyBear)),
                                      pow_mod(uint64_t{1} << 32, field_prime(kKoalaBear) - 2, field_prime(kKoalaBear))};
  *value = mul_mod(encoded, inverse[field], p);
  return true;
}

}  // namespace gw
