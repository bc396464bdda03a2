// Keccak-256 and SHA3-256 rows of the Glasswort-SWE trace layout
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "trace.h"

namespace gw {

enum Hash { kHashSha256 = 0, kHashKeccak256 = 1, kHashSha3_256 = 2, kHashRipemd160 = 3 };

constexpr int kKecRateBytes = 136;
constexpr int kKecRateLanes = 17;
constexpr int kKecRounds = 24;
constexpr int kKecBlockRows = 170;
constexpr int kKecRowOps = 42;

// Control group lanes of a Keccak row
enum KecControlLane { kKecReal, kKecRow, kKecRound, kKecAbsorb, kKecFirst, kKecLast, kKecStep, kKecSlot };

using KecState = std::array<uint64_t, 25>;  // lane x + 5 y

// Keccak-f[1600] as FIPS 202 gives it
void keccak_f1600(KecState& state);

// Padded blocks of a message, each 17 little-endian lanes
std::vector<std::array<uint64_t, kKecRateLanes>> keccak_pad(const uint8_t* message, uint64_t length, int hash);

// Result slot bytes of a message: lanes 0 to 3 of the final state, each little-endian
std::array<uint8_t, 32> keccak_digest(const uint8_t* message, uint64_t length, int hash);

struct KecBlock {
  KecState s_in{};                          // zero in an entry's first block
  std::array<uint64_t, kKecRateLanes> m{};  // padded message lanes
  bool first = false;
  bool last = false;
  uint16_t slot = 0;
};

// Builds the 170 rows of one block, adds its lookups to counts and records
// them in lanes (one per row) when given, and returns the state after the
// block.
KecState keccak_block_rows(const KecBlock& block, Row* rows, Counts* counts, LaneIndex* lanes = nullptr);

// One group operation as gw_keccak hands it to gw_decomp. p is only meaningful
// for XOR and AND-NOT, q for every kind but zero and control, and shift for
// the splits. A control group carries the row's control cells instead.
enum GopKind { kGopZero = 0, kGopLimbs = 1, kGopXor = 2, kGopAndNot = 3, kGopSplitLo = 4, kGopSplitHi = 5, kGopControl = 6 };

struct GroupOp {
  int kind = kGopZero;
  int shift = 0;
  uint32_t p = 0;
  uint32_t q = 0;
  std::array<uint16_t, 8> control{};  // control group cells, lane 0 first
};

// The 170 * 49 group operations of one block in trace order
void keccak_block_ops(const KecBlock& block, std::vector<GroupOp>* ops);

}  // namespace gw
