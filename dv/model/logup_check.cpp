// Keys and selectors as polynomials in a row's cells, and the logUp checker
#include <algorithm>
#include <cstdint>
#include <cstdio>

#include "keccak_layout.h"
#include "logup.h"

namespace gw {
namespace logup {

namespace {

Poly cell(int group, int lane) { return Poly::var(group * kLanes + lane); }
// The same cell of the row back rows before this one (-1 for the next row)
Poly cell_back(int back, int group, int lane) { return Poly::var(kCells * back + group * kLanes + lane); }
Poly k(uint32_t value) { return Poly::constant(value); }
Poly k_neg(uint32_t value) { return Poly::constant(kPrime - value); }

// SHA-256 round row, from the trace layout's group table

constexpr int kLimbsA = 2, kLimbsE = 6, kLimbsW15 = 8, kLimbsB = 10, kLimbsF = 14, kLimbsW2 = 16, kLimbsC = 18,
              kLimbsG = 22;

struct ShaSplit {
  int lo, hi, source, s;
};
constexpr ShaSplit kShaSplits[] = {{1, 26, kLimbsA, 2},   {3, 30, kLimbsE, 2},    {7, 36, kLimbsW15, 3},
                                   {11, 40, kLimbsW2, 1}, {13, 28, kLimbsA, 1},   {17, 32, kLimbsE, 3},
                                   {21, 38, kLimbsW15, 2}, {23, 42, kLimbsW2, 3}, {27, 34, kLimbsE, 1},
                                   {31, 44, kLimbsW2, 2}};

// Operand of a bitwise lookup: a limb group, or a rotation or shift of a
// source word formed from its split cells
struct ShaOperand {
  int group;
  int source, r;
  bool shift;
};
constexpr ShaOperand limbs(int group) { return {group, 0, 0, false}; }
constexpr ShaOperand rotr(int source, int r) { return {-1, source, r, false}; }
constexpr ShaOperand shr(int source, int r) { return {-1, source, r, true}; }

struct ShaBitwise {
  int group, base;
  ShaOperand p, q;
};
constexpr ShaBitwise kShaBitwise[] = {
    {5, kAndBase, limbs(kLimbsE), limbs(kLimbsF)},
    {9, kXorBase, limbs(kLimbsA), limbs(kLimbsB)},
    {15, kAndNotBase, limbs(kLimbsE), limbs(kLimbsG)},
    {19, kAndBase, limbs(kLimbsA), limbs(kLimbsB)},
    {29, kAndBase, limbs(kLimbsC), limbs(9)},
    {33, kXorBase, rotr(kLimbsA, 2), rotr(kLimbsA, 13)},
    {35, kXorBase, rotr(kLimbsE, 6), rotr(kLimbsE, 11)},
    {37, kXorBase, rotr(kLimbsW15, 7), rotr(kLimbsW15, 18)},
    {39, kXorBase, rotr(kLimbsW2, 17), rotr(kLimbsW2, 19)},
    {41, kXorBase, limbs(33), rotr(kLimbsA, 22)},
    {43, kXorBase, limbs(35), rotr(kLimbsE, 25)},
    {45, kXorBase, limbs(37), shr(kLimbsW15, 3)},
    {47, kXorBase, limbs(39), shr(kLimbsW2, 10)},
};

Poly sha_operand(const ShaOperand& o, int j) {
  if (o.group >= 0) return cell(o.group, j);
  const int q = o.r / 4, s = o.r % 4;
  const ShaSplit* split = nullptr;
  for (const ShaSplit& x : kShaSplits) {
    if (x.source == o.source && x.s == s) split = &x;
  }
  Poly limb;
  const int hi = j + q, lo = j + q + 1;
  if (!o.shift || hi < kLanes) limb = limb + cell(split->hi, hi % kLanes);
  if (!o.shift || lo < kLanes) limb = limb + k(1u << (4 - s)) * cell(split->lo, lo % kLanes);
  return limb;
}

std::vector<SlotForms> sha256_forms() {
  const Poly real = cell(kCtlGroup, kCtlReal), final_row = cell(kCtlGroup, kCtlFinal);
  std::vector<SlotForms> out;
  for (int position : slot_positions(kHashSha256)) {
    SlotForms slot;
    slot.position = position;
    for (int j = 0; j < kLanes; j++) {
      LaneForm& f = slot.lane[j];
      f.selector = real - final_row;
      const Poly own = k(1024) * cell(position, j);
      for (const ShaSplit& x : kShaSplits) {
        if (x.lo != position) continue;
        f.key = k(kSplitBase + 16 * (x.s - 1)) + cell(x.source, j) + own + k(16384) * cell(x.hi, j);
      }
      for (const ShaBitwise& b : kShaBitwise) {
        if (b.group != position) continue;
        f.key = k(b.base) + k(16) * sha_operand(b.p, j) + sha_operand(b.q, j) + own;
      }
    }

    // Carries in round rows, and the finalization row's carries of H_out
    if (position == 25) {
      for (int j = 0; j < kLanes; j++) {
        slot.lane[j].key = k(kCarryBase) + k(1024) * cell(25, j);
        slot.lane[j].selector = j < 6 ? real : final_row;
      }
    }
    if (position == 27) {
      for (int j = 0; j < kLanes; j++) {
        slot.lane[j].key = k(kSplitBase) + k(48) * final_row + cell(kLimbsE, j) + k(1024) * cell(27, j) +
                           k(16384) * cell(34, j);
        slot.lane[j].selector = real;
      }
    }
    out.push_back(slot);
  }
  return out;
}

// RIPEMD-160 rows, by place in the block

struct RmdOperands {
  Poly b, c, d;
};

// B, C and D of lane m of step-line i, from the words of earlier step-lines
RmdOperands rmd_operands(int line_slot, int m) {
  const auto at = [](int group, int lane) { return cell(group, lane % kLanes); };
  const auto before = [](int group, int lane) { return cell_back(1, group, lane % kLanes); };
  switch (line_slot) {
    case 0:
      return {before(24, m) + at(41, m), before(4, m) + at(42, m),
              before(28, m + 5) + k(4) * before(27, m + 6) + at(43, m)};
    case 1:
      return {before(34, m) + at(41, m), before(14, m) + at(42, m),
              before(38, m + 5) + k(4) * before(37, m + 6) + at(43, m)};
    case 2:
      return {at(4, m), before(24, m) + at(41, m), at(8, m + 5) + k(4) * at(7, m + 6)};
    default:
      return {at(14, m), before(34, m) + at(41, m), at(18, m + 5) + k(4) * at(17, m + 6)};
  }
}

std::vector<SlotForms> ripemd_forms(int place) {
  const Poly real = cell(kCtlGroup, kRmdReal), final_row = cell(kCtlGroup, kRmdFinal);
  std::vector<SlotForms> out;
  for (int position : slot_positions(kHashRipemd160)) {
    SlotForms slot;
    slot.position = position;
    const int b = position / 10 * 10, offset = position % 10;
    for (int m = 0; m < kLanes; m++) {
      LaneForm& f = slot.lane[m];
      const Poly own = k(1024) * cell(position, m);

      // Selectors
      if (position == 1 || position == 5 || position == 7) {
        f.selector = real;
      } else if (position == 3) {
        f.selector = m < 2 ? real : real - final_row;
      } else if (offset == 9) {
        f.selector = m < 4 ? real - final_row : Poly();
      } else {
        f.selector = real - final_row;
      }

      // Carries and the split of C have one form in every row
      const RmdOperands o = rmd_operands(b / 10, m);
      if (offset == 9) {
        f.key = k(kCarryBase) + own;
        continue;
      }
      if (offset == 7 && place < kRmdStepRows) {
        f.key = k(784) + o.c + own + k(16384) * cell(b + 8, m);
        continue;
      }

      // Feed-forward row
      if (place == kRmdStepRows) {
        if (position == 1 || position == 3) f.key = k(kCarryBase) + own;
        if (position == 5) f.key = k(16) * cell_back(1, 24, m) + own;
        if (position == 7) f.key = k(16) * cell_back(1, 34, m) + own;
        if (offset == 7 && position != 7) f.key = k(784) + o.c + own + k(16384) * cell(b + 8, m);
        continue;
      }

      // Function and split groups of the step in this place
      const int line = (b / 10) % 2, j = 2 * place + b / 20;
      const int function = ripemd_function(line, j);
      const int sigma = (32 - kRipemdRotate[line][j]) % 4;
      const Poly f1 = cell(b + 1, m);
      if (offset == 1) {
        switch (function) {
          case 1: f.key = k(16) * o.b + o.c; break;
          case 2: f.key = k(256) + k(16) * o.b + o.c; break;
          case 3: f.key = k(512) + k(16) * o.b + o.c; break;
          case 4: f.key = k(256) + k(16) * o.b + o.d; break;
          default: f.key = k(512) + k(16) * o.c + o.d; break;
        }
        f.key = f.key + own;
      } else if (offset == 3) {
        switch (function) {
          case 1: f.key = k(16) * f1 + o.d; break;
          case 2: f.key = k(512) + k(16) * o.b + o.d; break;
          case 3: f.key = k(240) + k_neg(16) * f1 + o.d; break;
          case 4: f.key = k(512) + k(16) * o.d + o.c; break;
          default: f.key = k(240) + k_neg(16) * f1 + o.b; break;
        }
        f.key = f.key + own;
      } else if (offset == 5) {
        f.key = sigma ? k(kSplitBase + 16 * (sigma - 1)) + cell(b + 2, m) + own + k(16384) * cell(b + 6, m)
                      : k(16) * cell(b + 2, m) + own;
      }
    }
    out.push_back(slot);
  }
  return out;
}

// Keccak rows, by place in the block and by first or later block

// Limb l (0 to 15) of an operand lane, as a form in the cells of the row at
// place j of the block and the rows before it
Poly kec_operand(const KecLayout& layout, const KecLane& lane, int l, int j, bool first) {
  const auto group_cell = [&](int op, int lane_cell, int rows_back) {
    const int k = op % kKecRowOps;
    return cell_back(j - op / kKecRowOps + rows_back, k + k / 6, lane_cell);
  };
  switch (lane.from) {
    case KecLane::kGroups: return group_cell(lane.ops[l / 8], l % 8, 0);
    case KecLane::kState: {
      if (first) return Poly();
      const KecLane& out = layout.output[lane.index];
      return group_cell(out.ops[l / 8], l % 8, kKecBlockRows);
    }
    case KecLane::kConstant: return k(static_cast<uint32_t>(kRoundConstants[lane.index] >> (4 * l)) & 15);
    case KecLane::kRotated: {
      const int n = (64 - lane.rotate) % 64, q = n / 4, s = n % 4;
      const int hi = (l + q) % 16, lo = (l + q + 1) % 16;
      if (s == 0) return group_cell(lane.ops[hi / 8], hi % 8, 0);
      return group_cell(lane.split_hi[hi / 8], hi % 8, 0) +
             k(1u << (4 - s)) * group_cell(lane.split_lo[lo / 8], lo % 8, 0);
    }
    default: return Poly();
  }
}

std::vector<SlotForms> keccak_forms(int j, bool first) {
  const KecLayout& layout = kec_layout();
  const Poly real = cell(kCtlGroup, kKecReal);
  std::vector<SlotForms> out;
  for (int k_op = 0; k_op < kKecRowOps; k_op++) {
    SlotForms slot;
    slot.position = k_op + k_op / 6;
    const int index = kKecRowOps * j + k_op;
    const KecOperation& op = layout.ops[index];
    for (int m = 0; m < kLanes; m++) {
      LaneForm& f = slot.lane[m];
      const int l = 8 * op.half + m;
      const Poly own = k(1024) * cell(slot.position, m);
      switch (op.kind) {
        case kGopXor:
        case kGopAndNot:
          f.key = k(op.kind == kGopXor ? kXorBase : kAndNotBase) + k(16) * kec_operand(layout, op.p, l, j, first) +
                  kec_operand(layout, op.q, l, j, first) + own;
          f.selector = real;
          break;
        case kGopSplitLo: {
          // The paired SPLIT_HI of the same half is two operations on
          const int hi_op = index + 2, hi_k = hi_op % kKecRowOps;
          f.key = k(kSplitBase + 16 * (op.shift - 1)) + kec_operand(layout, op.q, l, j, first) + own +
                  k(16384) * cell_back(j - hi_op / kKecRowOps, hi_k + hi_k / 6, m);
          f.selector = real;
          break;
        }
        default: break;
      }
    }
    out.push_back(slot);
  }
  return out;
}

// Forms of every place in the block and, where the hash needs it, of an
// entry's first block and of a later one
struct HashForms {
  int places = 1;
  bool by_first = false;
  int back = 0;  // most rows before the current one a form reads
  std::vector<std::vector<SlotForms>> forms;

  const std::vector<SlotForms>& at(int place, bool first) const {
    return forms[by_first ? 2 * place + (first ? 1 : 0) : place];
  }
};

int var_back(int v) { return v >= 0 ? v / kCells : -1; }

HashForms build_forms(int hash) {
  HashForms h;
  if (hash == kHashSha256) {
    h.forms.push_back(sha256_forms());
  } else if (hash == kHashRipemd160) {
    h.places = kRmdBlockRows;
    for (int place = 0; place < kRmdBlockRows; place++) h.forms.push_back(ripemd_forms(place));
  } else {
    h.places = kKecBlockRows;
    h.by_first = true;
    for (int place = 0; place < kKecBlockRows; place++) {
      h.forms.push_back(keccak_forms(place, false));
      h.forms.push_back(keccak_forms(place, true));
    }
  }
  for (const auto& forms : h.forms) {
    for (const SlotForms& slot : forms) {
      for (const LaneForm& f : slot.lane) {
        for (const Poly* p : {&f.key, &f.selector}) {
          for (const Poly::Term& t : p->terms()) {
            for (int v : t.vars) h.back = std::max(h.back, var_back(v));
          }
        }
      }
    }
  }
  return h;
}

const HashForms& hash_forms(int hash) {
  static const HashForms sha256 = build_forms(kHashSha256);
  static const HashForms ripemd = build_forms(kHashRipemd160);
  static const HashForms keccak = build_forms(kHashKeccak256);
  switch (hash) {
    case kHashSha256: return sha256;
    case kHashRipemd160: return ripemd;
    default: return keccak;
  }
}

// Base-field value of a polynomial with base coefficients, with rows[b + 1]
// the cells of the row b rows back
uint32_t eval_cells(const Poly& p, const uint32_t* const* rows) {
  uint32_t sum = 0;
  for (const Poly::Term& t : p.terms()) {
    uint32_t product = t.coefficient.c[0];
    for (int v : t.vars) {
      const int back = var_back(v);
      product = base_mul(product, rows[back + 1][v - kCells * back]);
    }
    sum = base_add(sum, product);
  }
  return sum;
}

// Degree of a pair constraint from the degrees of its factors
int factor_degree(const LaneForm& a, const LaneForm& b) {
  const int k0 = std::max(a.key.degree(), 0), k1 = std::max(b.key.degree(), 0);
  int degree = 1 + k0 + k1;
  if (a.selector.degree() >= 0) degree = std::max(degree, a.selector.degree() + k1);
  if (b.selector.degree() >= 0) degree = std::max(degree, b.selector.degree() + k0);
  return degree;
}

bool same_forms(const LaneForm& a, const LaneForm& b) { return a.key == b.key && a.selector == b.selector; }

// Keys of every entry, table by table
std::array<uint32_t, kTableEntries> table_keys() {
  std::array<uint32_t, kTableEntries> keys{};
  for (uint32_t p = 0; p < 16; p++) {
    for (uint32_t q = 0; q < 16; q++) {
      keys[kXorBase + 16 * p + q] = kXorBase + 16 * p + q + 1024 * (p ^ q);
      keys[kAndBase + 16 * p + q] = kAndBase + 16 * p + q + 1024 * (p & q);
      keys[kAndNotBase + 16 * p + q] = kAndNotBase + 16 * p + q + 1024 * (~p & q & 15);
    }
  }
  for (uint32_t s = 1; s <= 3; s++) {
    for (uint32_t x = 0; x < 16; x++) {
      const uint32_t lo = x % (1u << s), hi = x >> s;
      keys[kSplitBase + 16 * (s - 1) + x] = kSplitBase + 16 * (s - 1) + x + 1024 * lo + 16384 * hi;
    }
  }
  for (uint32_t c = 0; c < 8; c++) keys[kCarryBase + c] = kCarryBase + 1024 * c;
  return keys;
}

class HelperChecker {
 public:
  HelperChecker(const CheckInput& trace, const HelperInput& helpers)
      : trace_(trace), helpers_(helpers), hash_(trace.hash), forms_(hash_forms(hash_)), width_(helper_width(hash_)) {}

  CheckReport run();

 private:
  static constexpr int kWindow = 64;

  bool fail(int64_t row, int group, int lane, const std::string& rule, const std::string& detail) {
    report_.ok = false;
    report_.row = row;
    report_.group = group;
    report_.lane = lane;
    report_.rule = rule;
    report_.detail = detail;
    return false;
  }

  bool read_ext(const Memory& memory, uint64_t addr, Ext* value, int64_t row, int group, int lane,
                const std::string& what);
  const uint32_t* trace_row(int64_t r);
  bool check_row(uint64_t r);
  bool check_side(const Counts& counts);

  const CheckInput& trace_;
  const HelperInput& helpers_;
  const int hash_;
  const HashForms& forms_;
  const unsigned width_;
  std::array<std::array<uint32_t, kCells>, kWindow> window_{};
  std::array<int64_t, kWindow> window_row_{};
  Ext z_;
  CheckReport report_;
};

bool HelperChecker::read_ext(const Memory& memory, uint64_t addr, Ext* value, int64_t row, int group, int lane,
                             const std::string& what) {
  for (int c = 0; c < kDegree; c++) {
    const uint64_t encoded = memory.word(addr + 4 * c);
    uint64_t decoded = 0;
    if (!decode_cell(kBabyBear, helpers_.montgomery, encoded, &decoded)) {
      char buf[64];
      std::snprintf(buf, sizeof buf, "encoded value 0x%llx", static_cast<unsigned long long>(encoded));
      return fail(row, group, lane, what + " encoding", buf);
    }
    value->c[c] = static_cast<uint32_t>(decoded);
  }
  return true;
}

// Decoded cells of a trace row. Rows before row 0 and after the last wrap
// around the trace, and the trace checker has already found every cell in
// range. The window is tagged by the unwrapped index, so the rows one pair
// equation reads never share a place in it.
const uint32_t* HelperChecker::trace_row(int64_t unwrapped) {
  const int64_t height = static_cast<int64_t>(trace_.geometry.height);
  const int64_t r = (unwrapped % height + height) % height;
  const int k = static_cast<int>((unwrapped % kWindow + kWindow) % kWindow);
  if (window_row_[k] != unwrapped) {
    const TraceGeometry& g = trace_.geometry;
    for (int c = 0; c < kCells; c++) {
      uint64_t decoded = 0;
      decode_cell(g.field, g.montgomery, trace_.memory->word(g.cell_addr(static_cast<uint64_t>(r), c)), &decoded);
      window_[k][c] = static_cast<uint32_t>(decoded);
    }
    window_row_[k] = unwrapped;
  }
  return window_[k].data();
}

bool HelperChecker::check_row(uint64_t r) {
  const int64_t rr = static_cast<int64_t>(r);
  const uint64_t base = helpers_.helper_base + 4ull * width_ * r;
  const uint32_t* cells = trace_row(rr);
  const bool padding = cells[kCtlGroup * kLanes + kCtlReal] == 0;
  const int place = static_cast<int>(r % static_cast<uint64_t>(forms_.places));
  const std::vector<SlotForms>& forms = forms_.at(place, cells[kCtlGroup * kLanes + kCtlFirst] != 0);

  // rows[b + 1] is the row b rows back, -1 being the next row
  std::vector<const uint32_t*> rows(forms_.back + 2);
  rows[1] = cells;
  for (int b = -1; b <= forms_.back; b++) {
    if (b != 0) rows[b + 1] = trace_row(rr - b);
  }

  const Ext& alpha = helpers_.alpha;
  Ext sum;
  for (size_t slot = 0; slot < forms.size(); slot++) {
    const SlotForms& f = forms[slot];
    for (int j = 0; j < kLanes / 2; j++) {
      Ext h;
      if (!read_ext(*helpers_.memory, base + 4 * (kSlotCells * slot + kDegree * j), &h, rr, f.position, 2 * j,
                    "helper cell")) {
        return false;
      }
      const LaneForm& a = f.lane[2 * j];
      const LaneForm& b = f.lane[2 * j + 1];
      const uint32_t s0 = eval_cells(a.selector, rows.data()), s1 = eval_cells(b.selector, rows.data());
      const uint32_t v0 = eval_cells(a.key, rows.data()), v1 = eval_cells(b.key, rows.data());
      const Ext d0 = sub(alpha, ext(v0)), d1 = sub(alpha, ext(v1));
      if (mul(h, mul(d0, d1)) != add(scale(d1, s0), scale(d0, s1))) {
        return fail(rr, f.position, 2 * j, padding ? "padding row helper zero" : "pair equation",
                    "slot " + std::to_string(slot) + " h " + h.str() + " selectors " + std::to_string(s0) + " " +
                        std::to_string(s1) + " keys " + std::to_string(v0) + " " + std::to_string(v1));
      }
      sum = add(sum, h);
    }
  }

  const uint64_t z_addr = base + 4ull * kSlotCells * forms.size();
  Ext z;
  if (!read_ext(*helpers_.memory, z_addr, &z, rr, -1, -1, "Z cell")) return false;
  const Ext want = add(z_, sum);
  if (z != want) {
    return fail(rr, -1, -1, padding ? "padding row Z" : "Z step",
                "Z " + z.str() + ", previous Z plus the row's helpers " + want.str());
  }
  for (int c = kDegree; c < kZCells; c++) {
    if (helpers_.memory->word(z_addr + 4 * c) != 0) {
      return fail(rr, -1, -1, "Z group zero cells", "cell " + std::to_string(c) + " of the Z group");
    }
  }
  z_ = z;
  return true;
}

// t_i (alpha - v_i) = m_i, S_i the running sum, and S_823 the last row's Z
bool HelperChecker::check_side(const Counts& counts) {
  static const std::array<uint32_t, kTableEntries> keys = table_keys();
  Ext running;
  for (int i = 0; i < kTableEntries; i++) {
    const uint64_t count = counts[i] % kPrime;
    const uint64_t beat = helpers_.side_base + kSideBeatBytes * static_cast<uint64_t>(i);
    Ext t, s;
    if (!read_ext(*helpers_.memory, beat, &t, -1, -1, i, "table side")) return false;
    if (!read_ext(*helpers_.memory, beat + 16, &s, -1, -1, i, "table side")) return false;
    if (mul(t, sub(helpers_.alpha, ext(keys[i]))) != ext(count)) {
      return fail(-1, -1, i, "table side entry",
                  "entry " + std::to_string(i) + " t " + t.str() + " count " + std::to_string(count));
    }
    running = add(running, t);
    if (s != running) {
      return fail(-1, -1, i, "table side running sum",
                  "entry " + std::to_string(i) + " S " + s.str() + ", expected " + running.str());
    }
  }
  if (running != z_) {
    return fail(-1, -1, kTableEntries - 1, "logUp totals", "S_823 " + running.str() + ", last Z " + z_.str());
  }
  return true;
}

CheckReport HelperChecker::run() {
  window_row_.fill(INT64_MIN);
  if (forms_.forms.empty()) {
    fail(-1, -1, -1, "helper constraint degree", "no helper layout for this hash");
    return report_;
  }
  if (forms_.back + 2 > kWindow) {
    fail(-1, -1, -1, "helper row window", "keys read " + std::to_string(forms_.back) + " rows back");
    return report_;
  }
  const int degree = helper_degree(hash_, helpers_.alpha), stated = stated_degree(hash_);
  if (degree != stated) {
    fail(-1, -1, -1, "helper constraint degree",
         "degree " + std::to_string(degree) + ", stated " + std::to_string(stated));
    return report_;
  }
  if (trace_.geometry.field != kBabyBear) {
    fail(-1, -1, -1, "logUp field", "the trace is not BabyBear");
    return report_;
  }
  if (helpers_.alpha.base()) {
    fail(-1, -1, -1, "challenge in base field", helpers_.alpha.str());
    return report_;
  }

  // Every row and lookup of the trace, and the recount
  const CheckReport trace = check_trace(trace_);
  if (!trace.ok) return trace;

  for (uint64_t r = 0; r < trace_.geometry.height; r++) {
    if (!check_row(r)) return report_;
  }
  check_side(helpers_.counts ? *helpers_.counts : trace.recount);
  report_.recount = trace.recount;
  report_.blocks = trace.blocks;
  report_.entries = trace.entries;
  return report_;
}

}  // namespace

int form_places(int hash) { return hash_forms(hash).places; }
bool forms_by_first(int hash) { return hash_forms(hash).by_first; }

const std::vector<SlotForms>& lane_forms(int hash, int place, bool first) {
  static const std::vector<SlotForms> none;
  const HashForms& h = hash_forms(hash);
  return h.forms.empty() ? none : h.at(place, first);
}

Poly pair_constraint(int hash, int slot, int pair, const Ext& alpha, int place, bool first) {
  const SlotForms& f = lane_forms(hash, place, first)[slot];
  const LaneForm& a = f.lane[2 * pair];
  const LaneForm& b = f.lane[2 * pair + 1];
  Poly h;
  Ext x = ext(1);
  for (int c = 0; c < kDegree; c++) {
    h = h + Poly::constant(x) * Poly::var(kHelperVar + kSlotCells * slot + kDegree * pair + c);
    x = mul(x, ext(0, 1));
  }
  const Poly d0 = Poly::constant(alpha) - a.key, d1 = Poly::constant(alpha) - b.key;
  return h * d0 * d1 - a.selector * d1 - b.selector * d0;
}

// A pair whose forms are the same in every place and block is one polynomial,
// whose degree is taken from the product itself. Otherwise the pair equation
// is the sum over places of a place selector times that place's equation,
// and within a place first times the first block's equation plus (1 - first)
// times a later block's, each selector adding one.
int helper_degree(int hash, const Ext& alpha) {
  const HashForms& h = hash_forms(hash);
  if (h.forms.empty()) return -1;
  const int firsts = h.by_first ? 2 : 1;
  int degree = -1;
  for (size_t slot = 0; slot < h.forms[0].size(); slot++) {
    for (int pair = 0; pair < kLanes / 2; pair++) {
      auto same = [&](int place_a, int first_a, int place_b, int first_b) {
        const SlotForms& a = h.at(place_a, first_a)[slot];
        const SlotForms& b = h.at(place_b, first_b)[slot];
        return same_forms(a.lane[2 * pair], b.lane[2 * pair]) && same_forms(a.lane[2 * pair + 1], b.lane[2 * pair + 1]);
      };
      bool by_place = false, by_first = false;
      int most = 0;
      for (int place = 0; place < h.places; place++) {
        for (int first = 0; first < firsts; first++) {
          if (!same(place, first, 0, first)) by_place = true;
          if (first && !same(place, 1, place, 0)) by_first = true;
          const SlotForms& f = h.at(place, first)[slot];
          most = std::max(most, factor_degree(f.lane[2 * pair], f.lane[2 * pair + 1]));
        }
      }
      if (!by_place && !by_first) {
        degree = std::max(degree, pair_constraint(hash, static_cast<int>(slot), pair, alpha).degree());
      } else {
        degree = std::max(degree, most + (by_place ? 1 : 0) + (by_first ? 1 : 0));
      }
    }
  }
  return degree;
}

CheckReport check(const CheckInput& trace, const HelperInput& helpers) {
  return HelperChecker(trace, helpers).run();
}

}  // namespace logup
}  // namespace gw
