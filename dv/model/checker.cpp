#include "checker.h"
#include "keccak_layout.h"

#include <cstdio>
#include <sstream>

namespace gw {

namespace {

// Cell positions of the round row
struct Pair {
  int group, lane;
};
constexpr Pair kA{0, 0}, kB{0, 2}, kC{0, 4}, kD{0, 6};
constexpr Pair kE{4, 0}, kF{4, 2}, kG{4, 4}, kH{4, 6};
constexpr Pair kW{12, 0}, kK{12, 2}, kNewA{12, 4}, kNewE{12, 6};
constexpr Pair kW2{20, 0}, kW7{20, 2}, kW15{20, 4}, kW16{20, 6};
constexpr Pair kBigSigma0{24, 0}, kBigSigma1{24, 2}, kCh{24, 4}, kMaj{24, 6};
constexpr Pair kSmallSigma0{46, 0}, kSmallSigma1{46, 2};
constexpr int kCarryGroup = 25;

// Limb groups of plain words
constexpr int kLimbsA = 2, kLimbsE = 6, kLimbsW15 = 8, kLimbsB = 10, kLimbsF = 14, kLimbsW2 = 16, kLimbsC = 18,
              kLimbsG = 22;

struct Split {
  int source, s, lo, hi;
};
constexpr Split kSplits[] = {{kLimbsA, 2, 1, 26},    {kLimbsA, 1, 13, 28},   {kLimbsE, 2, 3, 30},
                             {kLimbsE, 3, 17, 32},   {kLimbsE, 1, 27, 34},   {kLimbsW15, 3, 7, 36},
                             {kLimbsW15, 2, 21, 38}, {kLimbsW2, 1, 11, 40},  {kLimbsW2, 3, 23, 42},
                             {kLimbsW2, 2, 31, 44}};

// An operand of a bitwise lookup: limbs of a group, or a rotated word read
// through the split of its source
struct Operand {
  int group;      // limb group, or -1 for a rotation
  int source;     // limb group of the rotated source
  int r;          // rotate or shift amount
  bool shift;
};
constexpr Operand limbs(int group) { return {group, 0, 0, false}; }
constexpr Operand rot(int source, int r) { return {-1, source, r, false}; }
constexpr Operand shr(int source, int r) { return {-1, source, r, true}; }

enum Op { kXor, kAnd, kAndNot };
struct Bitwise {
  int group;
  Op op;
  Operand p, q;
};
constexpr Bitwise kBitwise[] = {
    {5, kAnd, limbs(kLimbsE), limbs(kLimbsF)},
    {9, kXor, limbs(kLimbsA), limbs(kLimbsB)},
    {15, kAndNot, limbs(kLimbsE), limbs(kLimbsG)},
    {19, kAnd, limbs(kLimbsA), limbs(kLimbsB)},
    {29, kAnd, limbs(kLimbsC), limbs(9)},
    {33, kXor, rot(kLimbsA, 2), rot(kLimbsA, 13)},
    {35, kXor, rot(kLimbsE, 6), rot(kLimbsE, 11)},
    {37, kXor, rot(kLimbsW15, 7), rot(kLimbsW15, 18)},
    {39, kXor, rot(kLimbsW2, 17), rot(kLimbsW2, 19)},
    {41, kXor, limbs(33), rot(kLimbsA, 22)},
    {43, kXor, limbs(35), rot(kLimbsE, 25)},
    {45, kXor, limbs(37), shr(kLimbsW15, 3)},
    {47, kXor, limbs(39), shr(kLimbsW2, 10)},
};

// Groups a finalization row may use
bool final_group(int g) { return g == 0 || g == 4 || g == 12 || g == 20 || g == 25 || g == 27 || g == kCtlGroup; }

// Row loading, padding rows and the table, common to both row kinds
class TraceChecker {
 protected:
  explicit TraceChecker(const CheckInput& input) : in_(input), cb_(input.geometry.cb()) {}

  bool fail(int64_t row, int group, int lane, const std::string& rule, const std::string& detail) {
    report_.ok = false;
    report_.row = row;
    report_.group = group;
    report_.lane = lane;
    report_.rule = rule;
    report_.detail = detail;
    return false;
  }

  static uint32_t cell(const Row& row, int group, int lane) { return row[group * kLanes + lane]; }

  bool load_row(uint64_t r, Row* row);
  bool check_padding(uint64_t first_row);
  bool check_table();
  void count(int index) { report_.recount[index]++; }

  const CheckInput& in_;
  const unsigned cb_;
  CheckReport report_;
  std::vector<uint8_t> bytes_;
};

bool TraceChecker::load_row(uint64_t r, Row* row) {
  const TraceGeometry& g = in_.geometry;
  bytes_.resize(kCells * cb_);
  if (g.layout == kRowMajor) {
    in_.memory->read(g.cell_addr(r, 0), bytes_.data(), bytes_.size());
  } else {
    for (int c = 0; c < kCells; c++) in_.memory->read(g.cell_addr(r, c), &bytes_[c * cb_], cb_);
  }
  for (int c = 0; c < kCells; c++) {
    uint64_t encoded = 0, decoded = 0;
    for (unsigned k = 0; k < cb_; k++) encoded |= uint64_t{bytes_[c * cb_ + k]} << (8 * k);
    if (!decode_cell(g.field, g.montgomery, encoded, &decoded) || decoded >= 0x10000) {
      char buf[64];
      std::snprintf(buf, sizeof buf, "encoded value 0x%llx", static_cast<unsigned long long>(encoded));
      return fail(static_cast<int64_t>(r), c / kLanes, c % kLanes, "cell range", buf);
    }
    (*row)[c] = static_cast<uint16_t>(decoded);
  }
  return true;
}

bool TraceChecker::check_padding(uint64_t first_row) {
  Row row;
  for (uint64_t r = first_row; r < in_.geometry.height; r++) {
    if (!load_row(r, &row)) return false;
    for (int c = 0; c < kCells; c++) {
      if (row[c]) {
        return fail(static_cast<int64_t>(r), c / kLanes, c % kLanes, "padding row zero",
                    "value " + std::to_string(row[c]));
      }
    }
  }
  return true;
}

// Multiplicity table against the recount
bool TraceChecker::check_table() {
  const TraceGeometry& g = in_.geometry;
  for (int i = 0; i < kTableEntries; i++) {
    uint64_t encoded = 0, written = 0;
    for (unsigned k = 0; k < cb_; k++) encoded |= uint64_t{in_.memory->byte(in_.mult_base + i * cb_ + k)} << (8 * k);
    if (!decode_cell(g.field, g.montgomery, encoded, &written)) {
      return fail(-1, -1, -1, "table entry encoding", "entry " + std::to_string(i) + " not canonical");
    }
    if (written != report_.recount[i]) {
      return fail(-1, -1, -1, "table entry against recount",
                  "entry " + std::to_string(i) + " written " + std::to_string(written) + ", recounted " +
                      std::to_string(report_.recount[i]));
    }
  }
  return true;
}

class Sha256Checker : public TraceChecker {
 public:
  explicit Sha256Checker(const CheckInput& input) : TraceChecker(input) {}
  CheckReport run();

 private:
  using TraceChecker::cell;
  static uint32_t cell(const Row& row, Pair p, int k = 0) { return cell(row, p.group, p.lane + k); }
  static uint64_t value(const Row& row, Pair p) { return cell(row, p) | uint64_t{cell(row, p, 1)} << 16; }

  bool check_control(const Row& row, uint64_t r, int round, const Row& first);
  bool check_round(const Row* rows, int t, uint64_t r0);
  bool check_final(const Row* rows, uint64_t r0);
  bool check_lookups(const Row& row, uint64_t r);
  bool check_sum(const Row& row, uint64_t r, const std::vector<Pair>& terms, Pair result, Pair carries,
                 const std::string& rule);
  bool check_halves_limbs(const Row& row, uint64_t r, Pair half, int limb_group, const std::string& rule,
                          int second_group = -1);
  bool check_block(const Row* rows, uint64_t r0);
  uint32_t rotated_limb(const Row& row, int source, int r, bool shift, int j) const;

  // Between blocks
  bool have_previous_ = false;
  Row previous_final_{};
  int64_t slot_ = -1;
  uint64_t block_index_ = 0;
};

// Lane j of ROTR or SHR of a source word, read through the source's split
uint32_t Sha256Checker::rotated_limb(const Row& row, int source, int r, bool shift, int j) const {
  const int q = r / 4, s = r % 4;
  int lo_group = -1, hi_group = -1;
  for (const Split& split : kSplits) {
    if (split.source == source && split.s == s) {
      lo_group = split.lo;
      hi_group = split.hi;
    }
  }
  const int hi_index = j + q, lo_index = j + q + 1;
  uint32_t hi = 0, lo = 0;
  if (!shift || hi_index < kLanes) hi = cell(row, hi_group, hi_index % kLanes);
  if (!shift || lo_index < kLanes) lo = cell(row, lo_group, lo_index % kLanes);
  return hi + (lo << (4 - s));
}

bool Sha256Checker::check_lookups(const Row& row, uint64_t r) {
  const int64_t rr = static_cast<int64_t>(r);
  for (const Split& split : kSplits) {
    for (int j = 0; j < kLanes; j++) {
      const uint32_t x = cell(row, split.source, j), lo = cell(row, split.lo, j), hi = cell(row, split.hi, j);
      if (x >= 16) return fail(rr, split.source, j, "limb range", "limb " + std::to_string(x));
      if (lo != (x & ((1u << split.s) - 1))) {
        return fail(rr, split.lo, j, "rotate split lookup",
                    "s=" + std::to_string(split.s) + " x=" + std::to_string(x) + " lo=" + std::to_string(lo));
      }
      if (hi != x >> split.s) {
        return fail(rr, split.hi, j, "rotate split lookup",
                    "s=" + std::to_string(split.s) + " x=" + std::to_string(x) + " hi=" + std::to_string(hi));
      }
      count(kSplitBase + 16 * (split.s - 1) + static_cast<int>(x));
    }
  }
  for (const Bitwise& b : kBitwise) {
    for (int j = 0; j < kLanes; j++) {
      const uint32_t p = b.p.group >= 0 ? cell(row, b.p.group, j) : rotated_limb(row, b.p.source, b.p.r, b.p.shift, j);
      const uint32_t q = b.q.group >= 0 ? cell(row, b.q.group, j) : rotated_limb(row, b.q.source, b.q.r, b.q.shift, j);
      const uint32_t z = cell(row, b.group, j);
      uint32_t want = 0;
      int base = 0;
      switch (b.op) {
        case kXor: want = p ^ q; base = kXorBase; break;
        case kAnd: want = p & q; base = kAndBase; break;
        case kAndNot: want = ~p & q & 15; base = kAndNotBase; break;
      }
      if (p >= 16 || q >= 16 || z != want) {
        static const char* names[] = {"XOR lookup", "AND lookup", "AND-NOT lookup"};
        return fail(rr, b.group, j, names[b.op],
                    "p=" + std::to_string(p) + " q=" + std::to_string(q) + " z=" + std::to_string(z));
      }
      count(base + static_cast<int>(16 * p + q));
    }
  }
  for (int lane = 0; lane < 6; lane++) {
    const uint32_t c = cell(row, kCarryGroup, lane);
    if (c >= 8) return fail(rr, kCarryGroup, lane, "carry range lookup", "carry " + std::to_string(c));
    count(kCarryBase + static_cast<int>(c));
  }
  return true;
}

// lo and hi halves against the limb sums of one group, or the sums of the
// limbs of two groups when second_group is given
bool Sha256Checker::check_halves_limbs(const Row& row, uint64_t r, Pair half, int limb_group, const std::string& rule,
                                 int second_group) {
  for (int k = 0; k < 2; k++) {
    uint64_t sum = 0;
    for (int j = 3; j >= 0; j--) {
      uint64_t limb = cell(row, limb_group, 4 * k + j);
      if (second_group >= 0) limb += cell(row, second_group, 4 * k + j);
      sum = sum * 16 + limb;
    }
    if (sum != cell(row, half, k)) {
      return fail(static_cast<int64_t>(r), half.group, half.lane + k, rule,
                  "half " + std::to_string(cell(row, half, k)) + " limbs give " + std::to_string(sum));
    }
  }
  return true;
}

bool Sha256Checker::check_sum(const Row& row, uint64_t r, const std::vector<Pair>& terms, Pair result, Pair carries,
                        const std::string& rule) {
  uint64_t lo = 0, hi = 0;
  for (Pair t : terms) {
    lo += cell(row, t, 0);
    hi += cell(row, t, 1);
  }
  const uint64_t carry_lo = cell(row, carries, 0), carry_hi = cell(row, carries, 1);
  if (lo != cell(row, result, 0) + (carry_lo << 16)) {
    return fail(static_cast<int64_t>(r), result.group, result.lane, rule,
                "low halves sum " + std::to_string(lo) + ", result " + std::to_string(cell(row, result, 0)) +
                    " carry " + std::to_string(carry_lo));
  }
  if (hi + carry_lo != cell(row, result, 1) + (carry_hi << 16)) {
    return fail(static_cast<int64_t>(r), result.group, result.lane + 1, rule,
                "high halves sum " + std::to_string(hi + carry_lo) + ", result " +
                    std::to_string(cell(row, result, 1)) + " carry " + std::to_string(carry_hi));
  }
  return true;
}

// Control lanes of a real row. first, last, cont and slot must match the
// block's first row.
bool Sha256Checker::check_control(const Row& row, uint64_t r, int round, const Row& first) {
  const int64_t rr = static_cast<int64_t>(r);
  const bool final_row = round == kRoundRows;
  auto expect = [&](int lane, uint32_t want, const char* rule) {
    if (cell(row, kCtlGroup, lane) == want) return true;
    return fail(rr, kCtlGroup, lane, rule,
                "value " + std::to_string(cell(row, kCtlGroup, lane)) + ", expected " + std::to_string(want));
  };
  if (!expect(kCtlReal, 1, "real row inside a block")) return false;
  if (!expect(kCtlRound, round, "round sequence")) return false;
  if (!expect(kCtlFinal, final_row, "final flag")) return false;
  if (!expect(kCtlSched, !final_row && round >= 16, "sched flag")) return false;
  for (int lane : {kCtlFirst, kCtlLast, kCtlCont}) {
    if (cell(row, kCtlGroup, lane) > 1) return fail(rr, kCtlGroup, lane, "flag range", "value above 1");
  }
  for (int lane : {kCtlFirst, kCtlLast, kCtlCont, kCtlSlot}) {
    if (!expect(lane, cell(first, kCtlGroup, lane), "control constant in block")) return false;
  }
  return true;
}

bool Sha256Checker::check_round(const Row* rows, int t, uint64_t r0) {
  const Row& row = rows[t];
  const uint64_t r = r0 + t;
  const int64_t rr = static_cast<int64_t>(r);
  if (!check_control(row, r, t, rows[0])) return false;

  // Reserved lanes
  for (int lane = 4; lane < 8; lane++) {
    if (cell(row, 46, lane)) return fail(rr, 46, lane, "reserved lane", "non-zero");
  }
  for (int lane = 6; lane < 8; lane++) {
    if (cell(row, kCarryGroup, lane)) return fail(rr, kCarryGroup, lane, "reserved lane", "non-zero");
  }

  // Halves against limbs
  if (!check_halves_limbs(row, r, kA, kLimbsA, "halves of a")) return false;
  if (!check_halves_limbs(row, r, kB, kLimbsB, "halves of b")) return false;
  if (!check_halves_limbs(row, r, kC, kLimbsC, "halves of c")) return false;
  if (!check_halves_limbs(row, r, kE, kLimbsE, "halves of e")) return false;
  if (!check_halves_limbs(row, r, kF, kLimbsF, "halves of f")) return false;
  if (!check_halves_limbs(row, r, kG, kLimbsG, "halves of g")) return false;
  if (!check_halves_limbs(row, r, kW15, kLimbsW15, "halves of w15")) return false;
  if (!check_halves_limbs(row, r, kW2, kLimbsW2, "halves of w2")) return false;

  if (!check_lookups(row, r)) return false;

  // Function halves against their limbs
  if (!check_halves_limbs(row, r, kBigSigma0, 41, "Sigma0 halves")) return false;
  if (!check_halves_limbs(row, r, kBigSigma1, 43, "Sigma1 halves")) return false;
  if (!check_halves_limbs(row, r, kSmallSigma0, 45, "sigma0 halves")) return false;
  if (!check_halves_limbs(row, r, kSmallSigma1, 47, "sigma1 halves")) return false;
  if (!check_halves_limbs(row, r, kCh, 5, "Ch halves", 15)) return false;
  if (!check_halves_limbs(row, r, kMaj, 19, "Maj halves", 29)) return false;

  // Round constant
  if (value(row, kK) != kSha256K[t]) {
    return fail(rr, kK.group, kK.lane, "round constant", "K halves do not match K[" + std::to_string(t) + "]");
  }

  // Additions
  if (!check_sum(row, r, {kD, kH, kBigSigma1, kCh, kK, kW}, kNewE, {kCarryGroup, 0}, "new_e addition")) return false;
  if (!check_sum(row, r, {kH, kBigSigma1, kCh, kK, kW, kBigSigma0, kMaj}, kNewA, {kCarryGroup, 2},
                 "new_a addition")) {
    return false;
  }
  if (t >= 16) {
    if (!check_sum(row, r, {kSmallSigma1, kW7, kSmallSigma0, kW16}, kW, {kCarryGroup, 4}, "schedule addition")) {
      return false;
    }
  } else {
    for (int lane = 0; lane < 8; lane++) {
      if (cell(row, kW2.group, lane)) return fail(rr, kW2.group, lane, "schedule inputs zero before round 16", "");
      if (cell(row, kLimbsW2, lane)) return fail(rr, kLimbsW2, lane, "schedule inputs zero before round 16", "");
      if (cell(row, kLimbsW15, lane)) return fail(rr, kLimbsW15, lane, "schedule inputs zero before round 16", "");
    }
    for (int lane = 4; lane < 6; lane++) {
      if (cell(row, kCarryGroup, lane)) return fail(rr, kCarryGroup, lane, "schedule carry zero before round 16", "");
    }
  }

  // Links to earlier rows of the block
  if (t >= 1) {
    const Row& prev = rows[t - 1];
    const std::pair<Pair, Pair> links[] = {{kA, kNewA}, {kB, kA}, {kC, kB}, {kD, kC},
                                           {kE, kNewE}, {kF, kE}, {kG, kF}, {kH, kG}};
    for (const auto& link : links) {
      for (int k = 0; k < 2; k++) {
        if (cell(row, link.first, k) != cell(prev, link.second, k)) {
          return fail(rr, link.first.group, link.first.lane + k, "state shift from previous row", "");
        }
      }
    }
  }
  if (t >= 16) {
    const std::pair<Pair, int> links[] = {{kW2, 2}, {kW7, 7}, {kW15, 15}, {kW16, 16}};
    for (const auto& link : links) {
      for (int k = 0; k < 2; k++) {
        if (cell(row, link.first, k) != cell(rows[t - link.second], kW, k)) {
          return fail(rr, link.first.group, link.first.lane + k, "schedule link",
                      "W of row " + std::to_string(r - link.second));
        }
      }
    }
  }
  return true;
}

bool Sha256Checker::check_final(const Row* rows, uint64_t r0) {
  const Row& row = rows[kRoundRows];
  const uint64_t r = r0 + kRoundRows;
  const int64_t rr = static_cast<int64_t>(r);
  if (!check_control(row, r, kRoundRows, rows[0])) return false;
  for (int g = 0; g < kGroups; g++) {
    if (final_group(g)) continue;
    for (int lane = 0; lane < kLanes; lane++) {
      if (cell(row, g, lane)) return fail(rr, g, lane, "unused group of finalization row", "non-zero");
    }
  }
  for (int g : {0, 4}) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (cell(row, g, lane) != cell(rows[0], g, lane)) {
        return fail(rr, g, lane, "H_in equals the block's first state", "");
      }
    }
  }
  for (int g : {25, 27}) {
    for (int lane = 0; lane < kLanes; lane++) {
      const uint32_t c = cell(row, g, lane);
      if (c >= 8) return fail(rr, g, lane, "carry range lookup", "carry " + std::to_string(c));
      count(kCarryBase + static_cast<int>(c));
    }
  }
  const Row& last = rows[kRoundRows - 1];
  const Pair sources[8] = {kNewA, kA, kB, kC, kNewE, kE, kF, kG};
  for (int i = 0; i < 8; i++) {
    const int lane = 2 * (i % 4);
    const Pair in{i < 4 ? 0 : 4, lane}, out{i < 4 ? 12 : 20, lane}, carry{i < 4 ? 25 : 27, lane};
    uint64_t lo = cell(row, in, 0) + cell(last, sources[i], 0);
    uint64_t hi = cell(row, in, 1) + cell(last, sources[i], 1);
    const uint64_t carry_lo = cell(row, carry, 0), carry_hi = cell(row, carry, 1);
    if (lo != cell(row, out, 0) + (carry_lo << 16) || hi + carry_lo != cell(row, out, 1) + (carry_hi << 16)) {
      return fail(rr, out.group, out.lane, "H_out addition", "word " + std::to_string(i));
    }
  }
  return true;
}

bool Sha256Checker::check_block(const Row* rows, uint64_t r0) {
  const int64_t rr = static_cast<int64_t>(r0);
  const Row& first_row = rows[0];
  const bool first = cell(first_row, kCtlGroup, kCtlFirst) == 1;
  const bool cont = cell(first_row, kCtlGroup, kCtlCont) == 1;
  const uint32_t slot = cell(first_row, kCtlGroup, kCtlSlot);

  for (int t = 0; t < kRoundRows; t++) {
    if (!check_round(rows, t, r0)) return false;
  }
  if (!check_final(rows, r0)) return false;

  // Between blocks
  if (first) {
    if (slot != static_cast<uint32_t>(slot_ + 1)) {
      return fail(rr, kCtlGroup, kCtlSlot, "slot sequence",
                  "slot " + std::to_string(slot) + ", expected " + std::to_string(slot_ + 1));
    }
    if (have_previous_ && cell(previous_final_, kCtlGroup, kCtlLast) != 1) {
      return fail(rr - 1, kCtlGroup, kCtlLast, "last flag before a first block", "");
    }
    if (!cont) {
      const Pair words[8] = {kA, kB, kC, kD, kE, kF, kG, kH};
      for (int i = 0; i < 8; i++) {
        if (value(first_row, words[i]) != kSha256Iv[i]) {
          return fail(rr, words[i].group, words[i].lane, "initial value", "word " + std::to_string(i));
        }
      }
    }
    slot_ = slot;
  } else {
    if (!have_previous_) return fail(rr, kCtlGroup, kCtlFirst, "first flag of the batch's first block", "");
    if (cell(previous_final_, kCtlGroup, kCtlLast) != 0) {
      return fail(rr, kCtlGroup, kCtlFirst, "block after a last block has first 0", "");
    }
    if (cell(previous_final_, kCtlGroup, kCtlSlot) != slot || cell(previous_final_, kCtlGroup, kCtlCont) != cont) {
      return fail(rr, kCtlGroup, kCtlSlot, "slot and cont continue from previous block", "");
    }
    for (int i = 0; i < 8; i++) {
      const int lane = 2 * (i % 4);
      const Pair state{i < 4 ? 0 : 4, lane}, out{i < 4 ? 12 : 20, lane};
      if (value(first_row, state) != value(previous_final_, out)) {
        return fail(rr, state.group, state.lane, "chaining from previous block", "word " + std::to_string(i));
      }
    }
  }

  // Values the trace leaves free, against the model
  if (in_.model_blocks) {
    if (block_index_ >= in_.model_blocks->size()) {
      return fail(rr, kCtlGroup, kCtlReal, "block count against model", "more blocks than the model");
    }
    const Block& model = (*in_.model_blocks)[block_index_];
    for (int t = 0; t < 16; t++) {
      if (value(rows[t], kW) != model.m[t]) {
        return fail(rr + t, kW.group, kW.lane, "message word against model", "W[" + std::to_string(t) + "]");
      }
    }
    if (first && cont) {
      const Pair words[8] = {kA, kB, kC, kD, kE, kF, kG, kH};
      for (int i = 0; i < 8; i++) {
        if (value(first_row, words[i]) != model.h_in[i]) {
          return fail(rr, words[i].group, words[i].lane, "chaining state against model", "word " + std::to_string(i));
        }
      }
    }
  }

  // Slot result so far
  State h_out;
  for (int i = 0; i < 8; i++) h_out[i] = static_cast<uint32_t>(value(rows[kRoundRows], {i < 4 ? 12 : 20, 2 * (i % 4)}));
  if (first) report_.results.push_back(h_out);
  report_.results.back() = h_out;

  previous_final_ = rows[kRoundRows];
  have_previous_ = true;
  block_index_++;
  return true;
}

CheckReport Sha256Checker::run() {
  const uint64_t height = in_.geometry.height;
  std::vector<Row> rows(kBlockRows);
  uint64_t r = 0;
  while (r < height) {
    if (!load_row(r, &rows[0])) return report_;
    if (cell(rows[0], kCtlGroup, kCtlReal) == 0) break;
    if (r + kBlockRows > height) {
      fail(static_cast<int64_t>(r), kCtlGroup, kCtlReal, "block within height", "block runs past the last row");
      return report_;
    }
    for (int k = 1; k < kBlockRows; k++) {
      if (!load_row(r + k, &rows[k])) return report_;
    }
    if (!check_block(rows.data(), r)) return report_;
    r += kBlockRows;
  }
  if (have_previous_ && cell(previous_final_, kCtlGroup, kCtlLast) != 1) {
    fail(static_cast<int64_t>(r) - 1, kCtlGroup, kCtlLast, "last flag of the batch's last block", "");
    return report_;
  }
  report_.blocks = r / kBlockRows;
  report_.entries = report_.results.size();

  if (!check_padding(r)) return report_;

  if (in_.model_blocks && report_.blocks != in_.model_blocks->size()) {
    fail(-1, -1, -1, "block count against model",
         std::to_string(report_.blocks) + " blocks, model " + std::to_string(in_.model_blocks->size()));
    return report_;
  }

  // Result slots
  for (size_t m = 0; m < report_.results.size(); m++) {
    uint8_t bytes[32];
    in_.memory->read(in_.result_base + 32 * m, bytes, 32);
    for (int i = 0; i < 8; i++) {
      const uint32_t written = uint32_t{bytes[4 * i]} << 24 | uint32_t{bytes[4 * i + 1]} << 16 |
                               uint32_t{bytes[4 * i + 2]} << 8 | bytes[4 * i + 3];
      if (written != report_.results[m][i]) {
        fail(-1, -1, -1, "result slot " + std::to_string(m),
             "word " + std::to_string(i) + " written " + std::to_string(written) + ", trace H_out " +
                 std::to_string(report_.results[m][i]));
        return report_;
      }
    }
  }

  check_table();
  return report_;
}

// Keccak rows

class KeccakChecker : public TraceChecker {
 public:
  explicit KeccakChecker(const CheckInput& input) : TraceChecker(input), layout_(kec_layout()) {}
  CheckReport run();

 private:
  using Limbs = std::array<uint8_t, 16>;

  // Row and group of an operation of the block
  static int op_row(int op) { return op / kKecRowOps; }
  static int op_group(int op) { return op % kKecRowOps + op % kKecRowOps / 6; }
  uint32_t group_cell(const Row* rows, int op, int lane) const { return cell(rows[op_row(op)], op_group(op), lane); }

  uint32_t operand_limb(const Row* rows, const KecLane& lane, int half, int j) const;
  Limbs lane_limbs(const Row* rows, const KecLane& lane) const;
  bool check_control(const Row* rows, uint64_t r0);
  bool check_operation(const Row* rows, uint64_t r0, int op);
  bool check_block(const Row* rows, uint64_t r0);

  const KecLayout& layout_;

  // The state the current block starts from, as limbs
  std::array<Limbs, 25> state_in_{};

  // Between blocks
  bool have_previous_ = false;
  bool previous_last_ = false;
  uint32_t previous_slot_ = 0;
  std::array<Limbs, 25> previous_output_{};
  int64_t slot_ = -1;
  uint64_t block_index_ = 0;
};

// Limb j of the .lo (half 0) or .hi (half 1) word of an operand
uint32_t KeccakChecker::operand_limb(const Row* rows, const KecLane& lane, int half, int j) const {
  const int limb = 8 * half + j;
  switch (lane.from) {
    case KecLane::kGroups: return group_cell(rows, lane.ops[half], j);
    case KecLane::kState: return state_in_[lane.index][limb];
    case KecLane::kConstant: return static_cast<uint32_t>(kRoundConstants[lane.index] >> (4 * limb)) & 15;
    case KecLane::kRotated: {
      const int n = (64 - lane.rotate) % 64, q = n / 4, s = n % 4;
      const int hi_limb = (limb + q) % 16, lo_limb = (limb + q + 1) % 16;
      if (s == 0) return group_cell(rows, lane.ops[hi_limb / 8], hi_limb % 8);
      const uint32_t hi = group_cell(rows, lane.split_hi[hi_limb / 8], hi_limb % 8);
      const uint32_t lo = group_cell(rows, lane.split_lo[lo_limb / 8], lo_limb % 8);
      return hi + (lo << (4 - s));
    }
    default: return 0;
  }
}

KeccakChecker::Limbs KeccakChecker::lane_limbs(const Row* rows, const KecLane& lane) const {
  Limbs out;
  for (int limb = 0; limb < 16; limb++) out[limb] = static_cast<uint8_t>(operand_limb(rows, lane, limb / 8, limb % 8));
  return out;
}

bool KeccakChecker::check_control(const Row* rows, uint64_t r0) {
  for (int j = 0; j < kKecBlockRows; j++) {
    const Row& row = rows[j];
    const int64_t rr = static_cast<int64_t>(r0 + j);
    const bool absorb = j < 2;
    const uint32_t want[] = {1,
                             static_cast<uint32_t>(j),
                             static_cast<uint32_t>(absorb ? 0 : (j - 2) / 7),
                             absorb,
                             cell(rows[0], kCtlGroup, kKecFirst),
                             cell(rows[0], kCtlGroup, kKecLast),
                             static_cast<uint32_t>(absorb ? j : (j - 2) % 7),
                             cell(rows[0], kCtlGroup, kKecSlot)};
    static const char* names[] = {"real", "row", "round", "absorb", "first", "last", "step", "slot"};
    for (int lane = 0; lane < kLanes; lane++) {
      const uint32_t value = cell(row, kCtlGroup, lane);
      if ((lane == kKecFirst || lane == kKecLast) && value > 1) {
        return fail(rr, kCtlGroup, lane, "Keccak control flag range", "value " + std::to_string(value));
      }
      if (value != want[lane]) {
        return fail(rr, kCtlGroup, lane, std::string("Keccak control ") + names[lane],
                    "value " + std::to_string(value) + ", expected " + std::to_string(want[lane]));
      }
    }
    for (int g : kKecZeroGroups) {
      for (int lane = 0; lane < kLanes; lane++) {
        const uint32_t value = cell(row, g, lane);
        if (value) return fail(rr, g, lane, "Keccak zero group", "value " + std::to_string(value));
      }
    }
  }
  return true;
}

bool KeccakChecker::check_operation(const Row* rows, uint64_t r0, int index) {
  static const char* names[] = {"zero", "LIMBS", "XOR", "ANDN", "SPLIT_LO", "SPLIT_HI", "control"};
  const KecOperation& op = layout_.ops[index];
  const int64_t rr = static_cast<int64_t>(r0) + op_row(index);
  for (int j = 0; j < kLanes; j++) {
    const uint32_t z = group_cell(rows, index, j);
    const uint32_t p = op.p.from == KecLane::kNone ? 0 : operand_limb(rows, op.p, op.half, j);
    uint32_t q = op.q.from == KecLane::kMemory ? z : operand_limb(rows, op.q, op.half, j);
    uint32_t want = 0;
    int lookup = -1;
    switch (op.kind) {
      case kGopLimbs: want = q; break;
      case kGopXor:
        want = p ^ q;
        lookup = kXorBase + static_cast<int>(16 * p + q);
        break;
      case kGopAndNot:
        want = ~p & q & 15;
        lookup = kAndNotBase + static_cast<int>(16 * p + q);
        break;
      case kGopSplitLo:
        want = q & ((1u << op.shift) - 1);
        lookup = kSplitBase + 16 * (op.shift - 1) + static_cast<int>(q);
        break;
      case kGopSplitHi: want = q >> op.shift; break;
      default: break;
    }
    if (p >= 16 || q >= 16 || z != want) {
      return fail(rr, op_group(index), j, std::string("Keccak ") + names[op.kind] + " group",
                  "operation " + std::to_string(index) + " p=" + std::to_string(p) + " q=" + std::to_string(q) +
                      " cell=" + std::to_string(z) + ", expected " + std::to_string(want));
    }
    if (lookup >= 0) count(lookup);
  }
  return true;
}

bool KeccakChecker::check_block(const Row* rows, uint64_t r0) {
  const int64_t rr = static_cast<int64_t>(r0);
  const bool first = cell(rows[0], kCtlGroup, kKecFirst) == 1;
  const uint32_t slot = cell(rows[0], kCtlGroup, kKecSlot);
  if (!check_control(rows, r0)) return false;

  // Between blocks
  if (first) {
    if (slot != static_cast<uint32_t>(slot_ + 1)) {
      return fail(rr, kCtlGroup, kKecSlot, "slot sequence",
                  "slot " + std::to_string(slot) + ", expected " + std::to_string(slot_ + 1));
    }
    if (have_previous_ && !previous_last_) {
      return fail(rr - 1, kCtlGroup, kKecLast, "last flag before a first block", "");
    }
    slot_ = slot;
    for (Limbs& lane : state_in_) lane.fill(0);
  } else {
    if (!have_previous_) return fail(rr, kCtlGroup, kKecFirst, "first flag of the batch's first block", "");
    if (previous_last_) return fail(rr, kCtlGroup, kKecFirst, "block after a last block has first 0", "");
    if (previous_slot_ != slot) return fail(rr, kCtlGroup, kKecSlot, "slot continues from previous block", "");
    state_in_ = previous_output_;
  }

  for (int op = 0; op < kKecBlockOps; op++) {
    if (!check_operation(rows, r0, op)) return false;
  }

  // Message lanes, which the trace leaves free, against the model
  if (in_.model_keccak_blocks) {
    if (block_index_ >= in_.model_keccak_blocks->size()) {
      return fail(rr, kCtlGroup, kKecReal, "block count against model", "more blocks than the model");
    }
    const KecBlock& model = (*in_.model_keccak_blocks)[block_index_];
    for (int i = 0; i < kKecRateLanes; i++) {
      const Limbs limbs = lane_limbs(rows, layout_.message[i]);
      uint64_t lane = 0;
      for (int limb = 15; limb >= 0; limb--) lane = lane << 4 | limbs[limb];
      if (lane != model.m[i]) {
        const int op = layout_.message[i].ops[0];
        return fail(rr + op_row(op), op_group(op), -1, "message lane against model", "M_" + std::to_string(i));
      }
    }
  }

  // Output state and the slot's result so far
  for (int i = 0; i < 25; i++) previous_output_[i] = lane_limbs(rows, layout_.output[i]);
  std::array<uint8_t, 32> digest;
  for (int k = 0; k < 32; k++) {
    const Limbs& lane = previous_output_[k / 8];
    digest[k] = static_cast<uint8_t>(lane[2 * (k % 8)] | lane[2 * (k % 8) + 1] << 4);
  }
  if (first) report_.keccak_results.push_back(digest);
  report_.keccak_results.back() = digest;

  have_previous_ = true;
  previous_last_ = cell(rows[0], kCtlGroup, kKecLast) == 1;
  previous_slot_ = slot;
  block_index_++;
  return true;
}

CheckReport KeccakChecker::run() {
  const uint64_t height = in_.geometry.height;
  std::vector<Row> rows(kKecBlockRows);
  uint64_t r = 0;
  while (r < height) {
    if (!load_row(r, &rows[0])) return report_;
    if (cell(rows[0], kCtlGroup, kKecReal) == 0) break;
    if (r + kKecBlockRows > height) {
      fail(static_cast<int64_t>(r), kCtlGroup, kKecReal, "block within height", "block runs past the last row");
      return report_;
    }
    for (int k = 1; k < kKecBlockRows; k++) {
      if (!load_row(r + k, &rows[k])) return report_;
    }
    if (!check_block(rows.data(), r)) return report_;
    r += kKecBlockRows;
  }
  if (have_previous_ && !previous_last_) {
    fail(static_cast<int64_t>(r) - 1, kCtlGroup, kKecLast, "last flag of the batch's last block", "");
    return report_;
  }
  report_.blocks = r / kKecBlockRows;
  report_.entries = report_.keccak_results.size();

  if (!check_padding(r)) return report_;

  if (in_.model_keccak_blocks && report_.blocks != in_.model_keccak_blocks->size()) {
    fail(-1, -1, -1, "block count against model",
         std::to_string(report_.blocks) + " blocks, model " + std::to_string(in_.model_keccak_blocks->size()));
    return report_;
  }

  // Result slots in FIPS 202 byte order
  for (size_t m = 0; m < report_.keccak_results.size(); m++) {
    uint8_t bytes[32];
    in_.memory->read(in_.result_base + 32 * m, bytes, 32);
    for (int k = 0; k < 32; k++) {
      if (bytes[k] != report_.keccak_results[m][k]) {
        fail(-1, -1, -1, "result slot " + std::to_string(m),
             "byte " + std::to_string(k) + " written " + std::to_string(bytes[k]) + ", trace state " +
                 std::to_string(report_.keccak_results[m][k]));
        return report_;
      }
    }
  }

  check_table();
  return report_;
}

// RIPEMD-160 rows

// Row and step-line that introduce each message word
struct Introduction {
  int row, position;
};
constexpr Introduction kIntroduced[16] = {{0, 0}, {0, 2}, {1, 0}, {1, 2}, {2, 0}, {0, 1}, {3, 0}, {1, 1},
                                          {4, 0}, {2, 1}, {5, 0}, {3, 1}, {6, 0}, {4, 1}, {0, 3}, {5, 1}};

enum RmdOperand { kOperandB, kOperandC, kOperandD, kOperandF1, kOperandNotF1 };

struct RmdFunction {
  Op first;
  RmdOperand first_p, first_q;
  Op second;
  RmdOperand second_p, second_q;
  bool sum;  // F is F1 + F2, else F2
};

constexpr RmdFunction kRmdFunctions[5] = {
    {kXor, kOperandB, kOperandC, kXor, kOperandF1, kOperandD, false},
    {kAnd, kOperandB, kOperandC, kAndNot, kOperandB, kOperandD, true},
    {kAndNot, kOperandB, kOperandC, kXor, kOperandNotF1, kOperandD, false},
    {kAnd, kOperandB, kOperandD, kAndNot, kOperandD, kOperandC, true},
    {kAndNot, kOperandC, kOperandD, kXor, kOperandNotF1, kOperandB, false},
};

class RipemdChecker : public TraceChecker {
 public:
  explicit RipemdChecker(const CheckInput& input) : TraceChecker(input) {}
  CheckReport run();

 private:
  using Limbs = std::array<uint32_t, 8>;
  struct Halves {
    uint64_t lo, hi;
  };

  static int step_row(int j) { return j / 2; }
  static int step_base(int line, int j) { return kRmdLineGroups * (2 * (j % 2) + line); }
  static Halves halves_of(const Limbs& limbs) {
    return {limbs[0] + 16 * limbs[1] + 256 * limbs[2] + 4096 * limbs[3],
            limbs[4] + 16 * limbs[5] + 256 * limbs[6] + 4096 * limbs[7]};
  }
  static Halves halves_at(const Row& row, int group, int lane) {
    return {cell(row, group, lane), cell(row, group, lane + 1)};
  }
  static Limbs group_limbs(const Row& row, int group) {
    Limbs out;
    for (int m = 0; m < kLanes; m++) out[m] = cell(row, group, m);
    return out;
  }
  static uint32_t word_of(Halves h) { return static_cast<uint32_t>(h.lo | h.hi << 16); }
  int64_t at(int k) const { return static_cast<int64_t>(r0_) + k; }

  // T_j for j >= -2 and R_j for j >= -1 as limbs, R_j for j >= -3 as halves
  Limbs t_limbs(int line, int j) const;
  Limbs r_limbs(int line, int j) const;
  Halves r_halves(int line, int j) const;
  RmdState chaining_state() const;

  bool lookup(int k, int group, int lane, Op op, uint32_t p, uint32_t q, const std::string& rule);
  bool carry_lookup(int k, int group, int lane);
  bool zero(int k, int group, int lane, const std::string& rule);
  bool addition(int k, int group, int lane, std::initializer_list<Halves> terms, Halves result, uint32_t carry_lo,
                uint32_t carry_hi, const std::string& rule);
  bool halves_match(int k, int group, int lane, Halves want, const std::string& rule);
  bool check_control();
  bool check_zero_groups();
  bool check_step(int line, int j);
  bool check_feed_forward();
  bool check_block(const Row* rows, uint64_t r0);

  const Row* rows_ = nullptr;
  uint64_t r0_ = 0;

  // Between blocks
  bool have_previous_ = false;
  Row previous_feed_{};
  int64_t slot_ = -1;
  uint64_t block_index_ = 0;
};

RipemdChecker::Limbs RipemdChecker::t_limbs(int line, int j) const {
  if (j == -1) return group_limbs(rows_[0], 41);
  if (j == -2) return group_limbs(rows_[0], 42);
  return group_limbs(rows_[step_row(j)], step_base(line, j) + 4);
}

// ROL(C_j, 10) is a rotation right by 22, so q is 5 and the split is at 2
RipemdChecker::Limbs RipemdChecker::r_limbs(int line, int j) const {
  if (j == -1) return group_limbs(rows_[0], 43);
  const Row& row = rows_[step_row(j)];
  const int base = step_base(line, j);
  Limbs out;
  for (int m = 0; m < kLanes; m++) out[m] = cell(row, base + 8, (m + 5) % 8) + 4 * cell(row, base + 7, (m + 6) % 8);
  return out;
}

RipemdChecker::Halves RipemdChecker::r_halves(int line, int j) const {
  if (j == -3) return halves_at(rows_[0], 40, 0);
  if (j == -2) return halves_at(rows_[0], 40, 2);
  return halves_of(r_limbs(line, j));
}

RmdState RipemdChecker::chaining_state() const {
  return {word_of(halves_at(rows_[0], 40, 0)), word_of(halves_of(group_limbs(rows_[0], 41))),
          word_of(halves_of(group_limbs(rows_[0], 42))), word_of(halves_of(group_limbs(rows_[0], 43))),
          word_of(halves_at(rows_[0], 40, 2))};
}

bool RipemdChecker::lookup(int k, int group, int lane, Op op, uint32_t p, uint32_t q, const std::string& rule) {
  const uint32_t z = cell(rows_[k], group, lane);
  uint32_t want = 0;
  int base = 0;
  switch (op) {
    case kXor: want = p ^ q; base = kXorBase; break;
    case kAnd: want = p & q; base = kAndBase; break;
    case kAndNot: want = ~p & q & 15; base = kAndNotBase; break;
  }
  if (p >= 16 || q >= 16 || z != want) {
    return fail(at(k), group, lane, rule,
                "p=" + std::to_string(p) + " q=" + std::to_string(q) + " z=" + std::to_string(z));
  }
  count(base + static_cast<int>(16 * p + q));
  return true;
}

bool RipemdChecker::carry_lookup(int k, int group, int lane) {
  const uint32_t c = cell(rows_[k], group, lane);
  if (c >= 8) return fail(at(k), group, lane, "carry range lookup", "carry " + std::to_string(c));
  count(kCarryBase + static_cast<int>(c));
  return true;
}

bool RipemdChecker::zero(int k, int group, int lane, const std::string& rule) {
  const uint32_t value = cell(rows_[k], group, lane);
  return value == 0 || fail(at(k), group, lane, rule, "value " + std::to_string(value));
}

bool RipemdChecker::addition(int k, int group, int lane, std::initializer_list<Halves> terms, Halves result,
                             uint32_t carry_lo, uint32_t carry_hi, const std::string& rule) {
  uint64_t lo = 0, hi = 0;
  for (const Halves& t : terms) {
    lo += t.lo;
    hi += t.hi;
  }
  if (lo != result.lo + (uint64_t{carry_lo} << 16)) {
    return fail(at(k), group, lane, rule,
                "low halves sum " + std::to_string(lo) + ", result " + std::to_string(result.lo) + " carry " +
                    std::to_string(carry_lo));
  }
  if (hi + carry_lo != result.hi + (uint64_t{carry_hi} << 16)) {
    return fail(at(k), group, lane + 1, rule,
                "high halves sum " + std::to_string(hi + carry_lo) + ", result " + std::to_string(result.hi) +
                    " carry " + std::to_string(carry_hi));
  }
  return true;
}

bool RipemdChecker::halves_match(int k, int group, int lane, Halves want, const std::string& rule) {
  const Halves seen = halves_at(rows_[k], group, lane);
  if (seen.lo == want.lo && seen.hi == want.hi) return true;
  return fail(at(k), group, lane, rule,
              "halves " + std::to_string(seen.lo) + " " + std::to_string(seen.hi) + ", limbs give " +
                  std::to_string(want.lo) + " " + std::to_string(want.hi));
}

bool RipemdChecker::check_control() {
  static const char* names[] = {"real", "row", "final", "lane 3", "first", "last", "cont", "slot"};
  for (int k = 0; k < kRmdBlockRows; k++) {
    const Row& row = rows_[k];
    const uint32_t want[kLanes] = {1,
                                   static_cast<uint32_t>(k),
                                   k == kRmdStepRows,
                                   0,
                                   cell(rows_[0], kCtlGroup, kRmdFirst),
                                   cell(rows_[0], kCtlGroup, kRmdLast),
                                   cell(rows_[0], kCtlGroup, kRmdCont),
                                   cell(rows_[0], kCtlGroup, kRmdSlot)};
    for (int lane = 0; lane < kLanes; lane++) {
      const uint32_t value = cell(row, kCtlGroup, lane);
      if ((lane == kRmdFirst || lane == kRmdLast || lane == kRmdCont) && value > 1) {
        return fail(at(k), kCtlGroup, lane, "RIPEMD control flag range", "value " + std::to_string(value));
      }
      if (value != want[lane]) {
        return fail(at(k), kCtlGroup, lane, std::string("RIPEMD control ") + names[lane],
                    "value " + std::to_string(value) + ", expected " + std::to_string(want[lane]));
      }
    }
  }
  return true;
}

// Block groups outside row 0 and every group the feed-forward row leaves unused
bool RipemdChecker::check_zero_groups() {
  for (int k = 0; k < kRmdStepRows; k++) {
    for (int g = 40; g < 48; g++) {
      for (int lane = 0; lane < kLanes; lane++) {
        const bool used = k == 0 && (g == 41 || g == 42 || g == 43 || (g == 40 && lane < 4));
        if (!used && !zero(k, g, lane, "RIPEMD block group zero")) return false;
      }
    }
  }
  for (int g = 0; g < kCtlGroup; g++) {
    for (int lane = 0; lane < kLanes; lane++) {
      const bool used = g == 0 || g == 1 || g == 5 || g == 7 || ((g == 2 || g == 3) && lane < 2);
      if (!used && !zero(kRmdStepRows, g, lane, "RIPEMD feed-forward row zero")) return false;
    }
  }
  return true;
}

bool RipemdChecker::check_step(int line, int j) {
  const int k = step_row(j), base = step_base(line, j), position = 2 * (j % 2) + line;
  const Row& row = rows_[k];
  const std::string name = std::string(line ? "right" : "left") + " step " + std::to_string(j);

  // Operands read from earlier step-lines
  const Limbs b = t_limbs(line, j - 1), c = t_limbs(line, j - 2), d = r_limbs(line, j - 1);
  const Halves a = r_halves(line, j - 3), e = r_halves(line, j - 2);

  // Function groups
  const int round = j / 16;
  const RmdFunction& function = kRmdFunctions[line ? 4 - round : round];
  Limbs f;
  for (int m = 0; m < kLanes; m++) {
    const uint32_t f1 = cell(row, base + 1, m);
    auto operand = [&](RmdOperand o) -> uint32_t {
      switch (o) {
        case kOperandB: return b[m];
        case kOperandC: return c[m];
        case kOperandD: return d[m];
        case kOperandF1: return f1;
        default: return 15 - f1;
      }
    };
    if (!lookup(k, base + 1, m, function.first, operand(function.first_p), operand(function.first_q),
                "RIPEMD F1 lookup, " + name)) {
      return false;
    }
    if (!lookup(k, base + 3, m, function.second, operand(function.second_p), operand(function.second_q),
                "RIPEMD F2 lookup, " + name)) {
      return false;
    }
    f[m] = cell(row, base + 3, m) + (function.sum ? f1 : 0);
  }

  // S range through its split, or XOR with zero when the rotation moves whole limbs
  const int n = 32 - kRipemdRotate[line][j], q = n / 4, sigma = n % 4;
  const Limbs s = group_limbs(row, base + 2);
  for (int m = 0; m < kLanes; m++) {
    if (sigma == 0) {
      if (!lookup(k, base + 5, m, kXor, s[m], 0, "RIPEMD S XOR-with-zero lookup, " + name)) return false;
      continue;
    }
    const uint32_t lo = cell(row, base + 5, m), hi = cell(row, base + 6, m);
    if (s[m] >= 16 || lo != (s[m] & ((1u << sigma) - 1)) || hi != s[m] >> sigma) {
      return fail(at(k), base + 5, m, "RIPEMD S split lookup, " + name,
                  "s=" + std::to_string(sigma) + " x=" + std::to_string(s[m]) + " lo=" + std::to_string(lo) +
                      " hi=" + std::to_string(hi));
    }
    count(kSplitBase + 16 * (sigma - 1) + static_cast<int>(s[m]));
  }

  // C split at 2
  for (int m = 0; m < kLanes; m++) {
    const uint32_t lo = cell(row, base + 7, m), hi = cell(row, base + 8, m);
    if (c[m] >= 16 || lo != (c[m] & 3) || hi != c[m] >> 2) {
      return fail(at(k), base + 7, m, "RIPEMD C split lookup, " + name,
                  "x=" + std::to_string(c[m]) + " lo=" + std::to_string(lo) + " hi=" + std::to_string(hi));
    }
    count(kSplitBase + 16 + static_cast<int>(c[m]));
  }

  for (int lane = 0; lane < 4; lane++) {
    if (!carry_lookup(k, base + 9, lane)) return false;
  }

  // Zero lanes
  for (int lane = 4; lane < kLanes; lane++) {
    if (!zero(k, base + 9, lane, "RIPEMD carry lanes 4 to 7 zero")) return false;
  }
  if (sigma == 0) {
    for (int m = 0; m < kLanes; m++) {
      if (!zero(k, base + 6, m, "RIPEMD S hi group zero without a split")) return false;
    }
  }
  const int word = kRipemdOrder[line][j];
  const Introduction& intro = kIntroduced[word];
  if (intro.row != k || intro.position != position) {
    for (int lane = 6; lane < 8; lane++) {
      if (!zero(k, base, lane, "RIPEMD X zero outside the step-line that introduces it, " + name)) return false;
    }
  }

  // Halves against limbs
  if (!halves_match(k, base, 0, halves_of(s), "RIPEMD S halves, " + name)) return false;
  if (!halves_match(k, base, 2, halves_of(group_limbs(row, base + 4)), "RIPEMD T halves, " + name)) return false;
  if (!halves_match(k, base, 4, halves_of(f), "RIPEMD F halves, " + name)) return false;

  // S = A + F + X + K, with X from the step-line that introduces it
  const uint32_t constant = kRipemdConstant[line][round];
  const Halves x = halves_at(rows_[intro.row], kRmdLineGroups * intro.position, 6);
  const Halves sum = halves_at(row, base, 0);
  if (!addition(k, base, 0, {a, halves_at(row, base, 4), x, {constant & 0xffff, constant >> 16}}, sum,
                cell(row, base + 9, 0), cell(row, base + 9, 1), "RIPEMD S addition, " + name)) {
    return false;
  }

  // T = ROL(S, s) + E, with the rotated limbs read from S or its split
  Limbs p;
  for (int m = 0; m < kLanes; m++) {
    p[m] = sigma == 0 ? s[(m + q) % 8]
                      : cell(row, base + 6, (m + q) % 8) + (cell(row, base + 5, (m + q + 1) % 8) << (4 - sigma));
  }
  return addition(k, base, 2, {halves_of(p), e}, halves_at(row, base, 2), cell(row, base + 9, 2),
                  cell(row, base + 9, 3), "RIPEMD T addition, " + name);
}

bool RipemdChecker::check_feed_forward() {
  const int k = kRmdStepRows;
  const Row& row = rows_[k];
  for (int lane = 0; lane < kLanes; lane++) {
    if (!carry_lookup(k, 1, lane)) return false;
  }
  for (int lane = 0; lane < 2; lane++) {
    if (!carry_lookup(k, 3, lane)) return false;
  }

  // T_79 of each line again, so its limbs meet a lookup
  for (int line = 0; line < 2; line++) {
    const Limbs t = t_limbs(line, kRmdSteps - 1);
    for (int m = 0; m < kLanes; m++) {
      if (!lookup(k, 5 + 2 * line, m, kXor, t[m], 0, "RIPEMD T_79 XOR-with-zero lookup")) return false;
    }
  }

  // Words of the lines after step 79: A = R_77, B = T_79, C = T_78, D = R_79, E = R_78
  Halves words[2][5];
  for (int line = 0; line < 2; line++) {
    words[line][0] = r_halves(line, 77);
    words[line][1] = halves_of(t_limbs(line, 79));
    words[line][2] = halves_of(t_limbs(line, 78));
    words[line][3] = r_halves(line, 79);
    words[line][4] = r_halves(line, 78);
  }
  const Halves h[5] = {halves_at(rows_[0], 40, 0), halves_of(group_limbs(rows_[0], 41)),
                       halves_of(group_limbs(rows_[0], 42)), halves_of(group_limbs(rows_[0], 43)),
                       halves_at(rows_[0], 40, 2)};
  const Halves (&left)[5] = words[0];
  const Halves (&right)[5] = words[1];
  const Halves terms[5][3] = {{h[1], left[2], right[3]},
                               {h[2], left[3], right[4]},
                               {h[3], left[4], right[0]},
                               {h[4], left[0], right[1]},
                               {h[0], left[1], right[2]}};
  for (int i = 0; i < 5; i++) {
    const int group = i < 4 ? 0 : 2, lane = 2 * (i % 4);
    if (!addition(k, group, lane, {terms[i][0], terms[i][1], terms[i][2]}, halves_at(row, group, lane),
                  cell(row, group + 1, lane),
                  cell(row, group + 1, lane + 1), "RIPEMD feed-forward addition h" + std::to_string(i) + "'")) {
      return false;
    }
  }
  return true;
}

bool RipemdChecker::check_block(const Row* rows, uint64_t r0) {
  rows_ = rows;
  r0_ = r0;
  const int64_t rr = static_cast<int64_t>(r0);
  const Row& first_row = rows[0];
  const bool first = cell(first_row, kCtlGroup, kRmdFirst) == 1;
  const bool cont = cell(first_row, kCtlGroup, kRmdCont) == 1;
  const uint32_t slot = cell(first_row, kCtlGroup, kRmdSlot);

  if (!check_control() || !check_zero_groups()) return false;
  for (int k = 0; k < kRmdStepRows; k++) {
    for (int position = 0; position < 4; position++) {
      if (!check_step(position % 2, 2 * k + position / 2)) return false;
    }
  }
  if (!check_feed_forward()) return false;

  // Between blocks
  const RmdState h_in = chaining_state();
  if (first) {
    if (slot != static_cast<uint32_t>(slot_ + 1)) {
      return fail(rr, kCtlGroup, kRmdSlot, "slot sequence",
                  "slot " + std::to_string(slot) + ", expected " + std::to_string(slot_ + 1));
    }
    if (have_previous_ && cell(previous_feed_, kCtlGroup, kRmdLast) != 1) {
      return fail(rr - 1, kCtlGroup, kRmdLast, "last flag before a first block", "");
    }
    if (!cont) {
      for (int i = 0; i < 5; i++) {
        if (h_in[i] != kRipemdIv[i]) return fail(rr, 40, -1, "RIPEMD initial value", "h" + std::to_string(i));
      }
    }
    slot_ = slot;
  } else {
    if (!have_previous_) return fail(rr, kCtlGroup, kRmdFirst, "first flag of the batch's first block", "");
    if (cell(previous_feed_, kCtlGroup, kRmdLast) != 0) {
      return fail(rr, kCtlGroup, kRmdFirst, "block after a last block has first 0", "");
    }
    if (cell(previous_feed_, kCtlGroup, kRmdSlot) != slot || cell(previous_feed_, kCtlGroup, kRmdCont) != cont) {
      return fail(rr, kCtlGroup, kRmdSlot, "slot and cont continue from previous block", "");
    }
    for (int i = 0; i < 5; i++) {
      const Halves out = halves_at(previous_feed_, i < 4 ? 0 : 2, 2 * (i % 4));
      if (h_in[i] != word_of(out)) {
        return fail(rr, 40, -1, "chaining from previous block", "h" + std::to_string(i));
      }
    }
  }

  // Values the trace leaves free, against the model
  if (in_.model_ripemd_blocks) {
    if (block_index_ >= in_.model_ripemd_blocks->size()) {
      return fail(rr, kCtlGroup, kRmdReal, "block count against model", "more blocks than the model");
    }
    const RmdBlock& model = (*in_.model_ripemd_blocks)[block_index_];
    for (int i = 0; i < 16; i++) {
      const Introduction& intro = kIntroduced[i];
      const int group = kRmdLineGroups * intro.position;
      if (word_of(halves_at(rows[intro.row], group, 6)) != model.x[i]) {
        return fail(rr + intro.row, group, 6, "message word against model", "X[" + std::to_string(i) + "]");
      }
    }
    if (first && cont && h_in != model.h_in) {
      return fail(rr, 40, -1, "chaining state against model", "");
    }
  }

  // Slot result so far
  const Row& feed = rows[kRmdStepRows];
  RmdState h_out;
  for (int i = 0; i < 5; i++) h_out[i] = word_of(halves_at(feed, i < 4 ? 0 : 2, 2 * (i % 4)));
  if (first) report_.ripemd_results.push_back(h_out);
  report_.ripemd_results.back() = h_out;

  previous_feed_ = feed;
  have_previous_ = true;
  block_index_++;
  return true;
}

CheckReport RipemdChecker::run() {
  const uint64_t height = in_.geometry.height;
  std::vector<Row> rows(kRmdBlockRows);
  uint64_t r = 0;
  while (r < height) {
    if (!load_row(r, &rows[0])) return report_;
    if (cell(rows[0], kCtlGroup, kRmdReal) == 0) break;
    if (r + kRmdBlockRows > height) {
      fail(static_cast<int64_t>(r), kCtlGroup, kRmdReal, "block within height", "block runs past the last row");
      return report_;
    }
    for (int k = 1; k < kRmdBlockRows; k++) {
      if (!load_row(r + k, &rows[k])) return report_;
    }
    if (!check_block(rows.data(), r)) return report_;
    r += kRmdBlockRows;
  }
  if (have_previous_ && cell(previous_feed_, kCtlGroup, kRmdLast) != 1) {
    fail(static_cast<int64_t>(r) - 1, kCtlGroup, kRmdLast, "last flag of the batch's last block", "");
    return report_;
  }
  report_.blocks = r / kRmdBlockRows;
  report_.entries = report_.ripemd_results.size();

  if (!check_padding(r)) return report_;

  if (in_.model_ripemd_blocks && report_.blocks != in_.model_ripemd_blocks->size()) {
    fail(-1, -1, -1, "block count against model",
         std::to_string(report_.blocks) + " blocks, model " + std::to_string(in_.model_ripemd_blocks->size()));
    return report_;
  }

  // Result slots: h0' to h4' little-endian, then 12 zero bytes
  for (size_t m = 0; m < report_.ripemd_results.size(); m++) {
    uint8_t bytes[32];
    in_.memory->read(in_.result_base + 32 * m, bytes, 32);
    for (int i = 0; i < 32; i++) {
      const uint8_t want = i < 20 ? static_cast<uint8_t>(report_.ripemd_results[m][i / 4] >> (8 * (i % 4))) : 0;
      if (bytes[i] != want) {
        fail(-1, -1, -1, "result slot " + std::to_string(m),
             "byte " + std::to_string(i) + " written " + std::to_string(bytes[i]) + ", trace gives " +
                 std::to_string(want));
        return report_;
      }
    }
  }

  check_table();
  return report_;
}

}  // namespace

std::string CheckReport::message() const {
  if (ok) return "trace valid";
  std::ostringstream os;
  if (row >= 0) os << "row " << row << " ";
  if (group >= 0) os << "group " << group << " ";
  if (lane >= 0) os << "lane " << lane << " ";
  os << "rule '" << rule << "'";
  if (!detail.empty()) os << ": " << detail;
  return os.str();
}

CheckReport check_trace(const CheckInput& input) {
  if (input.hash == kHashSha256) return Sha256Checker(input).run();
  if (input.hash == kHashKeccak256 || input.hash == kHashSha3_256) return KeccakChecker(input).run();
  return RipemdChecker(input).run();
}

}  // namespace gw
