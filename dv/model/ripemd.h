// RIPEMD-160 hash and rows of the Glasswort-SWE trace layout
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "trace.h"

namespace gw {

constexpr int kRmdSteps = 80;
constexpr int kRmdStepRows = 40;
constexpr int kRmdBlockRows = 41;
constexpr int kRmdLineGroups = 10;
constexpr int kRmdLookupsPerBlock = 5786;

// Control group lanes of a RIPEMD-160 row
enum RmdControlLane { kRmdReal, kRmdRow, kRmdFinal, kRmdZero, kRmdFirst, kRmdLast, kRmdCont, kRmdSlot };

using RmdState = std::array<uint32_t, 5>;  // h0 to h4
using RmdWords = std::array<uint32_t, 16>;

// Tables of the published description, line 0 left and line 1 right
extern const int kRipemdOrder[2][kRmdSteps];
extern const int kRipemdRotate[2][kRmdSteps];
extern const uint32_t kRipemdConstant[2][5];
extern const RmdState kRipemdIv;

// Function number (1 for f1 up to 5 for f5) of step j of a line
int ripemd_function(int line, int j);
uint32_t ripemd_f(int function, uint32_t b, uint32_t c, uint32_t d);

RmdState ripemd_compress(const RmdState& h, const RmdWords& x);

// Padded blocks of a message, each as 16 little-endian words
std::vector<RmdWords> ripemd_pad(const uint8_t* message, uint64_t length);
std::array<uint8_t, 20> ripemd_digest(const uint8_t* message, uint64_t length);

// Result slot bytes: h0 to h4 little-endian, then 12 zero bytes
std::array<uint8_t, 32> ripemd_slot_bytes(const RmdState& h);

// One step of a line as its step-line holds it
struct RmdStep {
  uint32_t a = 0, b = 0, c = 0, d = 0, e = 0;
  uint32_t f = 0;
  uint32_t x = 0;     // X[r_j], whether or not this step-line introduces it
  uint32_t k = 0;
  uint32_t sum = 0;   // S_j
  uint32_t t = 0;     // T_j
  int rotate = 0;     // s_j
  int function = 0;   // 1 to 5
  int word = 0;       // r_j
  bool introduces = false;
  uint32_t carry_s_lo = 0, carry_s_hi = 0;
  uint32_t carry_t_lo = 0, carry_t_hi = 0;
};

struct RmdBlockSteps {
  std::array<std::array<RmdStep, kRmdSteps>, 2> line;
  RmdState h_out{};
  std::array<uint32_t, 5> feed_carry_lo{};
  std::array<uint32_t, 5> feed_carry_hi{};
};

// A step made to use other values than the honest ones, for building forged
// traces. The later steps of the block follow from the forced values.
struct RmdForce {
  int line = -1;
  int step = -1;
  bool force_t = false;
  uint32_t t = 0;
  bool force_x = false;  // the step-line holds x and adds it, even where it does not introduce its word
  uint32_t x = 0;
};

void ripemd_block_steps(const RmdState& h_in, const RmdWords& x, RmdBlockSteps* steps,
                        const RmdForce* force = nullptr);

struct RmdBlock {
  RmdState h_in{};
  RmdWords x{};
  BlockControl control;
};

// Builds the 41 rows of one block, adds its lookups to counts and records
// them in lanes (one per row) when given, and returns the chaining state
// after the block.
RmdState ripemd_block_rows(const RmdBlock& block, Row* rows, Counts* counts, const RmdForce* force = nullptr,
                           LaneIndex* lanes = nullptr);

}  // namespace gw
