// Keys and selectors as polynomials in a row's cells, and the logUp checker
#include <algorithm>
#include <cstdio>

#include "logup.h"

namespace gw {
namespace logup {

namespace {

Poly cell(int group, int lane) { return Poly::var(group * kLanes + lane); }
Poly k(uint32_t value) { return Poly::constant(value); }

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

// Base-field value of a polynomial with base coefficients at the row's cells
uint32_t eval_cells(const Poly& p, const uint32_t* cells) {
  uint32_t sum = 0;
  for (const Poly::Term& t : p.terms()) {
    uint32_t product = t.coefficient.c[0];
    for (int v : t.vars) product = base_mul(product, cells[v]);
    sum = base_add(sum, product);
  }
  return sum;
}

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
      : trace_(trace), helpers_(helpers), hash_(trace.hash), forms_(lane_forms(hash_)),
        width_(helper_width(hash_)) {}

  CheckReport run();

 private:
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
  bool load_trace_row(uint64_t r);
  bool check_row(uint64_t r);
  bool check_side(const Counts& counts);

  const CheckInput& trace_;
  const HelperInput& helpers_;
  const int hash_;
  const std::vector<SlotForms>& forms_;
  const unsigned width_;
  uint32_t cells_[kCells] = {};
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

bool HelperChecker::load_trace_row(uint64_t r) {
  const TraceGeometry& g = trace_.geometry;
  for (int c = 0; c < kCells; c++) {
    uint64_t decoded = 0;
    if (!decode_cell(g.field, g.montgomery, trace_.memory->word(g.cell_addr(r, c)), &decoded) ||
        decoded >= 0x10000) {
      return fail(static_cast<int64_t>(r), c / kLanes, c % kLanes, "trace cell range", "");
    }
    cells_[c] = static_cast<uint32_t>(decoded);
  }
  return true;
}

bool HelperChecker::check_row(uint64_t r) {
  const int64_t rr = static_cast<int64_t>(r);
  const uint64_t base = helpers_.helper_base + 4ull * width_ * r;
  const bool padding = cells_[kCtlGroup * kLanes + kCtlReal] == 0;
  const Ext& alpha = helpers_.alpha;
  Ext sum;
  for (size_t slot = 0; slot < forms_.size(); slot++) {
    const SlotForms& f = forms_[slot];
    for (int j = 0; j < kLanes / 2; j++) {
      Ext h;
      if (!read_ext(*helpers_.memory, base + 4 * (kSlotCells * slot + kDegree * j), &h, rr, f.position, 2 * j,
                    "helper cell")) {
        return false;
      }
      const LaneForm& a = f.lane[2 * j];
      const LaneForm& b = f.lane[2 * j + 1];
      const uint32_t s0 = eval_cells(a.selector, cells_), s1 = eval_cells(b.selector, cells_);
      const Ext d0 = sub(alpha, ext(eval_cells(a.key, cells_))), d1 = sub(alpha, ext(eval_cells(b.key, cells_)));
      const Ext left = mul(h, mul(d0, d1));
      const Ext right = add(scale(d1, s0), scale(d0, s1));
      if (left != right) {
        return fail(rr, f.position, 2 * j, padding ? "padding row helper zero" : "pair equation",
                    "slot " + std::to_string(slot) + " h " + h.str() + " selectors " + std::to_string(s0) + " " +
                        std::to_string(s1) + " keys " + std::to_string(eval_cells(a.key, cells_)) + " " +
                        std::to_string(eval_cells(b.key, cells_)));
      }
      sum = add(sum, h);
    }
  }

  const uint64_t z_addr = base + 4ull * kSlotCells * forms_.size();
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
  const int stated = stated_degree(hash_);
  if (stated < 0 || forms_.empty()) {
    fail(-1, -1, -1, "helper constraint degree", "no helper layout for this hash");
    return report_;
  }
  const int degree = helper_degree(hash_, helpers_.alpha);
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
    if (!load_trace_row(r) || !check_row(r)) return report_;
  }
  check_side(helpers_.counts ? *helpers_.counts : trace.recount);
  report_.recount = trace.recount;
  report_.blocks = trace.blocks;
  report_.entries = trace.entries;
  return report_;
}

}  // namespace

const std::vector<SlotForms>& lane_forms(int hash) {
  static const std::vector<SlotForms> sha256 = sha256_forms();
  static const std::vector<SlotForms> none;
  return hash == kHashSha256 ? sha256 : none;
}

Poly pair_constraint(int hash, int slot, int pair, const Ext& alpha) {
  const SlotForms& f = lane_forms(hash)[slot];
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

int helper_degree(int hash, const Ext& alpha) {
  int degree = -1;
  const size_t slots = lane_forms(hash).size();
  for (size_t slot = 0; slot < slots; slot++) {
    for (int pair = 0; pair < kLanes / 2; pair++) {
      degree = std::max(degree, pair_constraint(hash, static_cast<int>(slot), pair, alpha).degree());
    }
  }
  return degree;
}

CheckReport check(const CheckInput& trace, const HelperInput& helpers) {
  return HelperChecker(trace, helpers).run();
}

}  // namespace logup
}  // namespace gw
