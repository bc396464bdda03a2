// logUp pass: extension arithmetic, expected helper rows and table side, and their checker
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "checker.h"
#include "memory.h"
#include "model.h"

namespace gw {
namespace logup {

constexpr uint32_t kPrime = 2013265921;
constexpr uint32_t kNonResidue = 11;
constexpr int kDegree = 4;
constexpr int kSlotCells = 16;
constexpr int kZCells = 8;
constexpr int kSideBeatBytes = 32;
constexpr uint64_t kSideBytes = uint64_t{kTableEntries} * kSideBeatBytes;

// Element of F_p[x]/(x^4 - 11), coefficient of x^0 first, every coefficient
// canonical
struct Ext {
  std::array<uint32_t, kDegree> c{};

  bool operator==(const Ext& o) const { return c == o.c; }
  bool operator!=(const Ext& o) const { return c != o.c; }
  bool zero() const { return c == std::array<uint32_t, kDegree>{}; }
  bool base() const { return c[1] == 0 && c[2] == 0 && c[3] == 0; }
  std::string str() const;
};

uint32_t base_add(uint32_t a, uint32_t b);
uint32_t base_sub(uint32_t a, uint32_t b);
uint32_t base_mul(uint32_t a, uint32_t b);
uint32_t base_inverse(uint32_t a);

Ext ext(uint64_t a0, uint64_t a1 = 0, uint64_t a2 = 0, uint64_t a3 = 0);
Ext add(const Ext& a, const Ext& b);
Ext sub(const Ext& a, const Ext& b);
Ext neg(const Ext& a);
Ext mul(const Ext& a, const Ext& b);
Ext scale(const Ext& a, uint32_t k);
// 1/a for a nonzero a, through the norm down to the base field
Ext inverse(const Ext& a);

// The one valid key of table entry i
uint32_t entry_key(int i);

// Group positions that own a helper slot, in slot order, and the helper row
// width in cells
const std::vector<int>& slot_positions(int hash);
unsigned helper_width(int hash);
// Degree of the helper constraints the specification states for the hash
int stated_degree(int hash);

// Expected logUp pass of a batch the model ran, for challenge alpha. Helper
// rows replace the trace at trace_base (row-major, 4-byte cells), the table
// side replaces the multiplicity table at mult_base, and the result slots are
// written as in the trace pass.
struct Pass {
  unsigned width = 0;                              // W_h cells
  std::vector<uint8_t> helper;                     // height rows of width cells
  std::vector<uint8_t> side;                       // 824 beats of 8 cells
  std::vector<std::array<uint8_t, 32>> results;
  Ext total;                                       // Z of the last row
};

Pass expected_pass(const Batch& batch, const Ext& alpha, bool montgomery);

// Every byte of the pass in address order within each region, row by row, so
// large heights need no image in memory
void for_each_write(const Batch& batch, const Ext& alpha, bool montgomery,
                    const std::function<void(Region::Kind, uint64_t addr, const uint8_t* data, uint64_t n)>& sink);
void write_image(const Batch& batch, const Ext& alpha, bool montgomery, Memory& memory);
// Empty when memory holds the pass, else the first difference
std::string compare_image(const Batch& batch, const Ext& alpha, bool montgomery, const Memory& memory);
// Regions of a logUp pass of the batch: helper rows, result slots, table side
std::vector<Region> regions(const Batch& batch);

// Checker input: the helper rows and table side of a logUp pass, checked
// against the emitted trace of the trace pass
struct HelperInput {
  const Memory* memory = nullptr;
  uint64_t helper_base = 0;
  uint64_t side_base = 0;
  bool montgomery = false;
  Ext alpha;
  // Counts the table side is checked against, the recount of the trace when
  // not given
  const Counts* counts = nullptr;
};

// The trace checker first, then pair equations with keys and selectors from
// the trace row's cells, Z steps, padding rows, the table side and the
// equality of the two totals. The report's group is the slot's position and
// its lane the pair's first lane.
CheckReport check(const CheckInput& trace, const HelperInput& helpers);

// Polynomials over the extension in the cells of a row: cell c of the trace
// row b rows before this one is variable 392 b + c (b = -1 for the next row),
// and base cell d of the helper row is variable kHelperVar + d
constexpr int kHelperVar = 1 << 20;

class Poly {
 public:
  struct Term {
    Ext coefficient;
    std::vector<int> vars;  // sorted, repeated for powers
  };

  Poly() = default;
  static Poly constant(const Ext& k);
  static Poly constant(uint32_t k) { return constant(ext(k)); }
  static Poly var(int v);

  Poly operator+(const Poly& o) const;
  Poly operator-(const Poly& o) const;
  Poly operator*(const Poly& o) const;
  bool operator==(const Poly& o) const;
  int degree() const;  // -1 for the zero polynomial
  const std::vector<Term>& terms() const { return terms_; }
  Ext eval(const std::function<uint32_t(int)>& value) const;

 private:
  void normalize();
  std::vector<Term> terms_;
};

// Key and selector of every lane of every slot, and the pair constraints
struct LaneForm {
  Poly key, selector;
};
struct SlotForms {
  int position = 0;
  std::array<LaneForm, kLanes> lane;
};
// Forms differ by place in the block (row index mod the block's rows) for
// RIPEMD-160 and Keccak, and by first block or later block for Keccak
int form_places(int hash);
bool forms_by_first(int hash);
const std::vector<SlotForms>& lane_forms(int hash, int place = 0, bool first = false);

// h (alpha - v0)(alpha - v1) - s0 (alpha - v1) - s1 (alpha - v0) of pair j of
// slot k, with alpha as a constant and h the slot's helper cell
Poly pair_constraint(int hash, int slot, int pair, const Ext& alpha, int place = 0, bool first = false);
// Highest degree over every pair constraint of the hash
int helper_degree(int hash, const Ext& alpha);

}  // namespace logup
}  // namespace gw
