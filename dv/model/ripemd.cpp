#include "ripemd.h"

#include <cstring>

namespace gw {

const int kRipemdOrder[2][kRmdSteps] = {
    {0, 1,  2,  3,  4,  5,  6,  7,  8,  9,  10, 11, 12, 13, 14, 15,
     7, 4,  13, 1,  10, 6,  15, 3,  12, 0,  9,  5,  2,  14, 11, 8,
     3, 10, 14, 4,  9,  15, 8,  1,  2,  7,  0,  6,  13, 11, 5,  12,
     1, 9,  11, 10, 0,  8,  12, 4,  13, 3,  7,  15, 14, 5,  6,  2,
     4, 0,  5,  9,  7,  12, 2,  10, 14, 1,  3,  8,  11, 6,  15, 13},
    {5,  14, 7,  0,  9,  2,  11, 4,  13, 6,  15, 8,  1,  10, 3,  12,
     6,  11, 3,  7,  0,  13, 5,  10, 14, 15, 8,  12, 4,  9,  1,  2,
     15, 5,  1,  3,  7,  14, 6,  9,  11, 8,  12, 2,  10, 0,  4,  13,
     8,  6,  4,  1,  3,  11, 15, 0,  5,  12, 2,  13, 9,  7,  10, 14,
     12, 15, 10, 4,  1,  5,  8,  7,  6,  2,  13, 14, 0,  3,  9,  11}};

const int kRipemdRotate[2][kRmdSteps] = {
    {11, 14, 15, 12, 5,  8,  7,  9,  11, 13, 14, 15, 6,  7,  9,  8,
     7,  6,  8,  13, 11, 9,  7,  15, 7,  12, 15, 9,  11, 7,  13, 12,
     11, 13, 6,  7,  14, 9,  13, 15, 14, 8,  13, 6,  5,  12, 7,  5,
     11, 12, 14, 15, 14, 15, 9,  8,  9,  14, 5,  6,  8,  6,  5,  12,
     9,  15, 5,  11, 6,  8,  13, 12, 5,  12, 13, 14, 11, 8,  5,  6},
    {8,  9,  9,  11, 13, 15, 15, 5,  7,  7,  8,  11, 14, 14, 12, 6,
     9,  13, 15, 7,  12, 8,  9,  11, 7,  7,  12, 7,  6,  15, 13, 11,
     9,  7,  15, 11, 8,  6,  6,  14, 12, 13, 5,  14, 13, 13, 7,  5,
     15, 5,  8,  11, 14, 14, 6,  14, 6,  9,  12, 9,  12, 5,  15, 8,
     8,  5,  12, 9,  12, 5,  14, 6,  8,  13, 6,  5,  15, 13, 11, 11}};

const uint32_t kRipemdConstant[2][5] = {{0x00000000, 0x5a827999, 0x6ed9eba1, 0x8f1bbcdc, 0xa953fd4e},
                                        {0x50a28be6, 0x5c4dd124, 0x6d703ef3, 0x7a6d76e9, 0x00000000}};

const RmdState kRipemdIv = {0x67452301, 0xefcdab89, 0x98badcfe, 0x10325476, 0xc3d2e1f0};

namespace {

uint32_t rol(uint32_t x, int n) { return n ? (x << n) | (x >> (32 - n)) : x; }
uint32_t limb(uint32_t x, int m) { return (x >> (4 * m)) & 15; }

struct HalfSum {
  uint32_t value, carry_lo, carry_hi;
};

HalfSum half_sum(std::initializer_list<uint32_t> terms) {
  uint64_t lo = 0, hi = 0;
  for (uint32_t t : terms) {
    lo += t & 0xffff;
    hi += t >> 16;
  }
  const uint32_t carry_lo = static_cast<uint32_t>(lo >> 16);
  hi += carry_lo;
  return {static_cast<uint32_t>((hi & 0xffff) << 16 | (lo & 0xffff)), carry_lo, static_cast<uint32_t>(hi >> 16)};
}

// Step-line that introduces each word, found by walking the step-lines in row order
struct Introductions {
  bool first[2][kRmdSteps] = {};

  Introductions() {
    bool seen[16] = {};
    for (int k = 0; k < kRmdStepRows; k++) {
      for (int position = 0; position < 4; position++) {
        const int line = position % 2, j = 2 * k + position / 2;
        const int word = kRipemdOrder[line][j];
        first[line][j] = !seen[word];
        seen[word] = true;
      }
    }
  }
};

const Introductions& introductions() {
  static const Introductions instance;
  return instance;
}

// Cells and lookups of one row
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
    for (int m = 0; m < kLanes; m++) cell(group, m, limb(word, m));
  }

  void lookup(int group, int lane, int index) {
    if (counts_) (*counts_)[index]++;
    if (lanes_) (*lanes_)[group * kLanes + lane] = static_cast<int16_t>(index);
  }

  // Limb group of z = op(p, q) keyed in the table at base
  void bitwise(int group, int base, uint32_t p, uint32_t q, uint32_t z) {
    for (int m = 0; m < kLanes; m++) {
      cell(group, m, limb(z, m));
      lookup(group, m, base + 16 * static_cast<int>(limb(p, m)) + static_cast<int>(limb(q, m)));
    }
  }

  void split(int lo_group, int hi_group, uint32_t word, int s) {
    for (int m = 0; m < kLanes; m++) {
      const uint32_t x = limb(word, m);
      cell(lo_group, m, x & ((1u << s) - 1));
      cell(hi_group, m, x >> s);
      lookup(lo_group, m, kSplitBase + 16 * (s - 1) + static_cast<int>(x));
    }
  }

  void carry(int group, int lane, uint32_t c) {
    cell(group, lane, c);
    lookup(group, lane, kCarryBase + static_cast<int>(c));
  }

  void control(int row, bool final_row, const BlockControl& ctl) {
    cell(kCtlGroup, kRmdReal, 1);
    cell(kCtlGroup, kRmdRow, row);
    cell(kCtlGroup, kRmdFinal, final_row);
    cell(kCtlGroup, kRmdFirst, ctl.first);
    cell(kCtlGroup, kRmdLast, ctl.last);
    cell(kCtlGroup, kRmdCont, ctl.cont);
    cell(kCtlGroup, kRmdSlot, ctl.slot);
  }

 private:
  Row& row_;
  Counts* counts_;
  LaneIndex* lanes_;
};

// The two function groups of a step
void function_groups(RowWriter& row, int base, const RmdStep& step) {
  const uint32_t b = step.b, c = step.c, d = step.d;
  switch (step.function) {
    case 1: {
      const uint32_t f1 = b ^ c;
      row.bitwise(base + 1, kXorBase, b, c, f1);
      row.bitwise(base + 3, kXorBase, f1, d, f1 ^ d);
      break;
    }
    case 2:
      row.bitwise(base + 1, kAndBase, b, c, b & c);
      row.bitwise(base + 3, kAndNotBase, b, d, ~b & d);
      break;
    case 3: {
      const uint32_t f1 = ~b & c;
      row.bitwise(base + 1, kAndNotBase, b, c, f1);
      row.bitwise(base + 3, kXorBase, ~f1, d, ~f1 ^ d);
      break;
    }
    case 4:
      row.bitwise(base + 1, kAndBase, b, d, b & d);
      row.bitwise(base + 3, kAndNotBase, d, c, ~d & c);
      break;
    default: {
      const uint32_t f1 = ~c & d;
      row.bitwise(base + 1, kAndNotBase, c, d, f1);
      row.bitwise(base + 3, kXorBase, ~f1, b, ~f1 ^ b);
      break;
    }
  }
}

void step_line(RowWriter& row, int base, const RmdStep& step) {
  row.halves(base, 0, step.sum);
  row.halves(base, 2, step.t);
  row.halves(base, 4, step.f);
  if (step.introduces) row.halves(base, 6, step.x);

  function_groups(row, base, step);
  row.limbs(base + 2, step.sum);
  row.limbs(base + 4, step.t);

  // A rotation by a whole number of limbs has no split, so the lo group
  // range-checks S by XOR with zero instead
  const int sigma = (32 - step.rotate) % 4;
  if (sigma == 0) {
    row.bitwise(base + 5, kXorBase, step.sum, 0, step.sum);
  } else {
    row.split(base + 5, base + 6, step.sum, sigma);
  }
  row.split(base + 7, base + 8, step.c, 2);

  row.carry(base + 9, 0, step.carry_s_lo);
  row.carry(base + 9, 1, step.carry_s_hi);
  row.carry(base + 9, 2, step.carry_t_lo);
  row.carry(base + 9, 3, step.carry_t_hi);
}

}  // namespace

int ripemd_function(int line, int j) { return line == 0 ? j / 16 + 1 : 5 - j / 16; }

uint32_t ripemd_f(int function, uint32_t b, uint32_t c, uint32_t d) {
  switch (function) {
    case 1: return b ^ c ^ d;
    case 2: return (b & c) | (~b & d);
    case 3: return (b | ~c) ^ d;
    case 4: return (b & d) | (c & ~d);
    default: return b ^ (c | ~d);
  }
}

RmdState ripemd_compress(const RmdState& h, const RmdWords& x) {
  uint32_t out[2][5];
  for (int line = 0; line < 2; line++) {
    uint32_t a = h[0], b = h[1], c = h[2], d = h[3], e = h[4];
    for (int j = 0; j < kRmdSteps; j++) {
      const uint32_t sum = a + ripemd_f(ripemd_function(line, j), b, c, d) + x[kRipemdOrder[line][j]] +
                           kRipemdConstant[line][j / 16];
      const uint32_t t = rol(sum, kRipemdRotate[line][j]) + e;
      a = e;
      e = d;
      d = rol(c, 10);
      c = b;
      b = t;
    }
    out[line][0] = a;
    out[line][1] = b;
    out[line][2] = c;
    out[line][3] = d;
    out[line][4] = e;
  }

  // Feed-forward
  const uint32_t(&l)[5] = out[0];
  const uint32_t(&r)[5] = out[1];
  return {h[1] + l[2] + r[3], h[2] + l[3] + r[4], h[3] + l[4] + r[0], h[4] + l[0] + r[1], h[0] + l[1] + r[2]};
}

std::vector<RmdWords> ripemd_pad(const uint8_t* message, uint64_t length) {
  const uint64_t blocks = (length + 72) / 64;
  std::vector<uint8_t> padded(64 * blocks, 0);
  if (length) std::memcpy(padded.data(), message, length);
  padded[length] = 0x80;
  const uint64_t bit_length = length * 8;
  for (int k = 0; k < 8; k++) padded[64 * blocks - 8 + k] = static_cast<uint8_t>(bit_length >> (8 * k));

  std::vector<RmdWords> out(blocks);
  for (uint64_t n = 0; n < blocks; n++) {
    for (int i = 0; i < 16; i++) {
      const uint8_t* p = &padded[64 * n + 4 * i];
      out[n][i] = uint32_t{p[0]} | uint32_t{p[1]} << 8 | uint32_t{p[2]} << 16 | uint32_t{p[3]} << 24;
    }
  }
  return out;
}

std::array<uint8_t, 20> ripemd_digest(const uint8_t* message, uint64_t length) {
  RmdState h = kRipemdIv;
  for (const RmdWords& block : ripemd_pad(message, length)) h = ripemd_compress(h, block);
  std::array<uint8_t, 20> out;
  for (int i = 0; i < 20; i++) out[i] = static_cast<uint8_t>(h[i / 4] >> (8 * (i % 4)));
  return out;
}

std::array<uint8_t, 32> ripemd_slot_bytes(const RmdState& h) {
  std::array<uint8_t, 32> out{};
  for (int i = 0; i < 20; i++) out[i] = static_cast<uint8_t>(h[i / 4] >> (8 * (i % 4)));
  return out;
}

void ripemd_block_steps(const RmdState& h_in, const RmdWords& x, RmdBlockSteps* steps, const RmdForce* force) {
  const Introductions& intro = introductions();
  uint32_t out[2][5];
  for (int line = 0; line < 2; line++) {
    uint32_t a = h_in[0], b = h_in[1], c = h_in[2], d = h_in[3], e = h_in[4];
    for (int j = 0; j < kRmdSteps; j++) {
      RmdStep& step = steps->line[line][j];
      const bool forced = force && force->line == line && force->step == j;
      step.a = a;
      step.b = b;
      step.c = c;
      step.d = d;
      step.e = e;
      step.function = ripemd_function(line, j);
      step.f = ripemd_f(step.function, b, c, d);
      step.word = kRipemdOrder[line][j];
      step.x = x[step.word];
      step.introduces = intro.first[line][j];
      if (forced && force->force_x) {
        step.x = force->x;
        step.introduces = true;
      }
      step.k = kRipemdConstant[line][j / 16];
      step.rotate = kRipemdRotate[line][j];

      const HalfSum s = half_sum({a, step.f, step.x, step.k});
      step.sum = s.value;
      step.carry_s_lo = s.carry_lo;
      step.carry_s_hi = s.carry_hi;
      const HalfSum t = half_sum({rol(step.sum, step.rotate), e});
      step.t = forced && force->force_t ? force->t : t.value;
      step.carry_t_lo = t.carry_lo;
      step.carry_t_hi = t.carry_hi;

      a = e;
      e = d;
      d = rol(c, 10);
      c = b;
      b = step.t;
    }
    out[line][0] = a;
    out[line][1] = b;
    out[line][2] = c;
    out[line][3] = d;
    out[line][4] = e;
  }

  // Feed-forward
  const uint32_t(&l)[5] = out[0];
  const uint32_t(&r)[5] = out[1];
  const HalfSum sums[5] = {half_sum({h_in[1], l[2], r[3]}), half_sum({h_in[2], l[3], r[4]}),
                           half_sum({h_in[3], l[4], r[0]}), half_sum({h_in[4], l[0], r[1]}),
                           half_sum({h_in[0], l[1], r[2]})};
  for (int i = 0; i < 5; i++) {
    steps->h_out[i] = sums[i].value;
    steps->feed_carry_lo[i] = sums[i].carry_lo;
    steps->feed_carry_hi[i] = sums[i].carry_hi;
  }
}

RmdState ripemd_block_rows(const RmdBlock& block, Row* rows, Counts* counts, const RmdForce* force,
                           LaneIndex* lanes) {
  RmdBlockSteps steps;
  ripemd_block_steps(block.h_in, block.x, &steps, force);

  for (int k = 0; k < kRmdStepRows; k++) {
    RowWriter row(rows[k], counts, lanes ? &lanes[k] : nullptr);
    for (int position = 0; position < 4; position++) {
      const int line = position % 2, j = 2 * k + position / 2;
      step_line(row, kRmdLineGroups * position, steps.line[line][j]);
    }

    // Block groups
    if (k == 0) {
      row.halves(40, 0, block.h_in[0]);
      row.halves(40, 2, block.h_in[4]);
      row.limbs(41, block.h_in[1]);
      row.limbs(42, block.h_in[2]);
      row.limbs(43, block.h_in[3]);
    }
    row.control(k, false, block.control);
  }

  // Feed-forward row
  RowWriter row(rows[kRmdStepRows], counts, lanes ? &lanes[kRmdStepRows] : nullptr);
  for (int i = 0; i < 5; i++) {
    const int group = i < 4 ? 0 : 2, lane = 2 * (i % 4);
    row.halves(group, lane, steps.h_out[i]);
    row.carry(group + 1, lane, steps.feed_carry_lo[i]);
    row.carry(group + 1, lane + 1, steps.feed_carry_hi[i]);
  }
  row.bitwise(5, kXorBase, steps.line[0][kRmdSteps - 1].t, 0, steps.line[0][kRmdSteps - 1].t);
  row.bitwise(7, kXorBase, steps.line[1][kRmdSteps - 1].t, 0, steps.line[1][kRmdSteps - 1].t);
  row.control(kRmdStepRows, true, block.control);
  return steps.h_out;
}

}  // namespace gw
