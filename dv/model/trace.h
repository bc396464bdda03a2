// Trace rows, lookups and field encodings of the Glasswort-SWE trace layout
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>

namespace gw {

constexpr int kGroups = 49;
constexpr int kLanes = 8;
constexpr int kCells = kGroups * kLanes;
constexpr int kRoundRows = 64;
constexpr int kBlockRows = 65;
constexpr int kTableEntries = 824;
constexpr uint32_t kMinHeight = 64;
constexpr uint32_t kMaxHeight = 1u << 22;

// Lookup table bases in the one index space
constexpr int kXorBase = 0;
constexpr int kAndBase = 256;
constexpr int kAndNotBase = 512;
constexpr int kSplitBase = 768;
constexpr int kCarryBase = 816;

// Control group lanes
constexpr int kCtlGroup = 48;
enum ControlLane { kCtlReal, kCtlRound, kCtlFinal, kCtlSched, kCtlFirst, kCtlLast, kCtlCont, kCtlSlot };

enum Field { kBabyBear = 0, kKoalaBear = 1, kGoldilocks = 2 };
enum Layout { kRowMajor = 0, kColMajor = 1 };

using Row = std::array<uint16_t, kCells>;
using Counts = std::array<uint64_t, kTableEntries>;
using State = std::array<uint32_t, 8>;

// Table index of the lookup each cell makes, -1 where the cell makes none
using LaneIndex = std::array<int16_t, kCells>;

extern const uint32_t kSha256K[64];
extern const State kSha256Iv;

struct BlockControl {
  bool first = false;
  bool last = false;
  bool cont = false;
  uint16_t slot = 0;
};

struct Block {
  State h_in{};
  std::array<uint32_t, 16> m{};
  BlockControl control;
};

// Builds the 65 rows of one block, adds its lookups to counts and records
// them in lanes (one per row) when given, and returns the chaining state
// after the block.
State block_rows(const Block& block, Row* rows, Counts* counts, LaneIndex* lanes = nullptr);

// Field encodings
uint64_t field_prime(int field);
unsigned cell_bytes(int field);
uint64_t encode_cell(int field, bool montgomery, uint64_t value);
// Returns false when the encoded value is not a canonical field element
bool decode_cell(int field, bool montgomery, uint64_t encoded, uint64_t* value);

// Address of cell c of row r
struct TraceGeometry {
  int field = kBabyBear;
  bool montgomery = false;
  int layout = kRowMajor;
  uint64_t base = 0;
  uint64_t stride = 0;
  uint32_t height = 0;

  unsigned cb() const { return cell_bytes(field); }
  uint64_t cell_addr(uint64_t r, unsigned c) const {
    return layout == kRowMajor ? base + (uint64_t{kCells} * r + c) * cb()
                               : base + c * stride + r * cb();
  }
};

}  // namespace gw
