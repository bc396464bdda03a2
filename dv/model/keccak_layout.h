// Operand references of every operation of a Keccak block, from the absorb and round lists
#pragma once

#include <array>
#include <cstdint>

#include "keccak.h"

namespace gw {

// Rotation offsets r[x][y] and round constants as FIPS 202 lists them, the
// offsets by lane x + 5 y
inline constexpr int kRho[25] = {0,  1,  62, 28, 27, 36, 44, 6,  55, 20, 3,  10, 43,
                                 25, 39, 41, 45, 15, 21, 8,  18, 2,  61, 56, 14};
inline constexpr uint64_t kRoundConstants[kKecRounds] = {
    0x0000000000000001, 0x0000000000008082, 0x800000000000808a, 0x8000000080008000, 0x000000000000808b,
    0x0000000080000001, 0x8000000080008081, 0x8000000000008009, 0x000000000000008a, 0x0000000000000088,
    0x0000000080008009, 0x000000008000000a, 0x000000008000808b, 0x800000000000008b, 0x8000000000008089,
    0x8000000000008003, 0x8000000000008002, 0x8000000000000080, 0x000000000000800a, 0x800000008000000a,
    0x8000000080008081, 0x8000000000008080, 0x0000000080000001, 0x8000000080008008};

inline constexpr int kKecBlockOps = kKecBlockRows * kKecRowOps;
inline constexpr int kKecZeroGroups[] = {6, 13, 20, 27, 34, 41};

// A 64-bit operand of a lane operation. Its .lo and .hi words are the two
// groups of an earlier operation, a lane of the block's starting state S, a
// round constant, message bytes from memory, or a rotated lane read through
// its source's split groups.
struct KecLane {
  enum From { kNone, kGroups, kState, kConstant, kMemory, kRotated } from = kNone;
  std::array<int, 2> ops{};  // the lane's groups, or the rotated source's
  std::array<int, 2> split_lo{};
  std::array<int, 2> split_hi{};
  int rotate = 0;
  int index = 0;  // state or message lane, or round
};

struct KecOperation {
  int kind = kGopZero;
  int shift = 0;
  KecLane p, q;
  int half = 0;
};

// Operand references of every operation of a block, from the absorb and round
// lists. It is built from the lists alone and shares no code with the model.
class KecLayout {
 public:
  KecLayout();

  std::array<KecOperation, kKecBlockOps> ops;
  std::array<KecLane, 25> output;   // round 23's output lanes
  std::array<KecLane, 17> message;  // the LIMBS(M_i) groups

 private:
  static KecLane groups(int lo) {
    KecLane lane;
    lane.from = KecLane::kGroups;
    lane.ops = {lo, lo + 1};
    return lane;
  }
  static KecLane source(KecLane::From from, int index) {
    KecLane lane;
    lane.from = from;
    lane.index = index;
    return lane;
  }

  // One operation on both halves, .lo first, returning the result lane
  KecLane both(int kind, const KecLane& p, const KecLane& q, int shift = 0) {
    const int lo = next_;
    for (int half = 0; half < 2; half++) {
      KecOperation& op = ops[next_++];
      op.kind = kind;
      op.shift = shift;
      op.p = p;
      op.q = q;
      op.half = half;
    }
    return groups(lo);
  }

  // SPLIT_LO of both halves, then SPLIT_HI, and the rotated lane they give
  KecLane rotation(const KecLane& lane, int rotate) {
    KecLane out;
    out.from = KecLane::kRotated;
    out.ops = lane.ops;
    out.rotate = rotate;
    const int s = (64 - rotate) % 4;
    if (s != 0) {
      out.split_lo = both(kGopSplitLo, KecLane{}, lane, s).ops;
      out.split_hi = both(kGopSplitHi, KecLane{}, lane, s).ops;
    }
    return out;
  }

  void round(int t, std::array<KecLane, 25>& a);

  int next_ = 0;
};

const KecLayout& kec_layout();

}  // namespace gw
