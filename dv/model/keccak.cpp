#include "keccak.h"

#include <cstring>

namespace gw {

namespace {

uint64_t rotl64(uint64_t x, int r) {
  r &= 63;
  return r ? (x << r) | (x >> (64 - r)) : x;
}

uint32_t low_word(uint64_t lane) { return static_cast<uint32_t>(lane); }
uint32_t high_word(uint64_t lane) { return static_cast<uint32_t>(lane >> 32); }
uint32_t limb(uint32_t word, int j) { return (word >> (4 * j)) & 15; }

// Round constants and rho offsets, derived as FIPS 202 defines them
struct Tables {
  uint64_t rc[kKecRounds];
  int rho[25];

  Tables() {
    for (int round = 0; round < kKecRounds; round++) {
      rc[round] = 0;
      for (int j = 0; j <= 6; j++) {
        if (rc_bit(j + 7 * round)) rc[round] |= uint64_t{1} << ((1 << j) - 1);
      }
    }

    rho[0] = 0;
    int x = 1, y = 0;
    for (int t = 0; t < 24; t++) {
      rho[x + 5 * y] = ((t + 1) * (t + 2) / 2) % 64;
      const int next_y = (2 * x + 3 * y) % 5;
      x = y;
      y = next_y;
    }
  }

  // rc(t) of FIPS 202, with bit k of the register holding R[k]
  static bool rc_bit(int t) {
    if (t % 255 == 0) return true;
    unsigned r = 1;
    for (int i = 1; i <= t % 255; i++) {
      r <<= 1;
      if (r & 0x100) r ^= 0x71;
      r &= 0xff;
    }
    return r & 1;
  }
};

const Tables& tables() {
  static const Tables instance;
  return instance;
}

// Builds the operation list of a block while it computes the permutation
class OpBuilder {
 public:
  explicit OpBuilder(std::vector<GroupOp>& list) : list_(list) {}

  void limbs(uint32_t q) { add(kGopLimbs, 0, 0, q); }
  void bit_xor(uint32_t p, uint32_t q) { add(kGopXor, 0, p, q); }
  void and_not(uint32_t p, uint32_t q) { add(kGopAndNot, 0, p, q); }

  // Both halves of a lane, low half first
  void lane_xor(uint64_t p, uint64_t q) {
    bit_xor(low_word(p), low_word(q));
    bit_xor(high_word(p), high_word(q));
  }
  void lane_and_not(uint64_t p, uint64_t q) {
    and_not(low_word(p), low_word(q));
    and_not(high_word(p), high_word(q));
  }

  // SPLIT_LO of both halves, then SPLIT_HI of both
  void lane_split(uint64_t source, int s) {
    add(kGopSplitLo, s, 0, low_word(source));
    add(kGopSplitLo, s, 0, high_word(source));
    add(kGopSplitHi, s, 0, low_word(source));
    add(kGopSplitHi, s, 0, high_word(source));
  }

 private:
  void add(int kind, int shift, uint32_t p, uint32_t q) {
    GroupOp op;
    op.kind = kind;
    op.shift = shift;
    op.p = p;
    op.q = q;
    list_.push_back(op);
  }

  std::vector<GroupOp>& list_;
};

// Absorb list, returning the state round 0 starts from
KecState absorb_ops(const KecBlock& block, std::vector<GroupOp>& list) {
  OpBuilder op(list);
  KecState a;
  for (int i = 0; i < 25; i++) {
    const uint64_t s = block.s_in[i];
    if (i < kKecRateLanes) {
      const uint64_t m = block.m[i];
      op.limbs(low_word(m));
      op.limbs(high_word(m));
      op.lane_xor(s, m);
      a[i] = s ^ m;
    } else {
      op.limbs(low_word(s));
      op.limbs(high_word(s));
      a[i] = s;
    }
  }
  return a;
}

// Round list of round t, updating the state
void round_ops(int t, KecState& a, std::vector<GroupOp>& list) {
  OpBuilder op(list);
  const Tables& tab = tables();
  auto lane = [](int x, int y) { return (x % 5) + 5 * (y % 5); };

  // Theta parities
  uint64_t c[5];
  for (int x = 0; x < 5; x++) {
    uint64_t parity = a[lane(x, 0)];
    for (int k = 1; k < 5; k++) {
      op.lane_xor(parity, a[lane(x, k)]);
      parity ^= a[lane(x, k)];
    }
    c[x] = parity;
  }

  // Theta D
  uint64_t d[5];
  for (int x = 0; x < 5; x++) {
    const uint64_t column = c[(x + 1) % 5];
    op.lane_split(column, 3);
    const uint64_t rotated = rotl64(column, 1);
    op.lane_xor(c[(x + 4) % 5], rotated);
    d[x] = c[(x + 4) % 5] ^ rotated;
  }

  // Theta XOR
  KecState e;
  for (int x = 0; x < 5; x++) {
    for (int y = 0; y < 5; y++) {
      op.lane_xor(a[lane(x, y)], d[x]);
      e[lane(x, y)] = a[lane(x, y)] ^ d[x];
    }
  }

  // Rho, pi and chi, one output plane at a time
  for (int plane = 0; plane < 5; plane++) {
    uint64_t b[5];
    for (int column = 0; column < 5; column++) {
      const int x = (column + 3 * plane) % 5, y = column;
      const int r = tab.rho[lane(x, y)];
      const int s = (64 - r) % 4;
      if (s != 0) op.lane_split(e[lane(x, y)], s);
      b[column] = rotl64(e[lane(x, y)], r);
    }
    for (int column = 0; column < 5; column++) {
      const uint64_t t_lane = ~b[(column + 1) % 5] & b[(column + 2) % 5];
      op.lane_and_not(b[(column + 1) % 5], b[(column + 2) % 5]);
      op.lane_xor(b[column], t_lane);
      a[lane(column, plane)] = b[column] ^ t_lane;
    }
  }

  // Iota
  op.lane_xor(a[0], tab.rc[t]);
  a[0] ^= tab.rc[t];
}

// Operation index of a round's output lane, low half
int round_output_op(int lane_index) {
  if (lane_index == 0) return 292;
  const Tables& tab = tables();
  const int out_x = lane_index % 5, out_y = lane_index / 5;
  int index = 40 + 30 + 50;
  for (int plane = 0; plane < out_y; plane++) {
    for (int column = 0; column < 5; column++) {
      const int x = (column + 3 * plane) % 5;
      if ((64 - tab.rho[x + 5 * column]) % 4) index += 4;
    }
    index += 20;
  }
  for (int column = 0; column < 5; column++) {
    const int x = (column + 3 * out_y) % 5;
    if ((64 - tab.rho[x + 5 * column]) % 4) index += 4;
  }
  return index + 4 * out_x + 2;
}

}  // namespace

void keccak_f1600(KecState& state) {
  const Tables& tab = tables();
  for (int round = 0; round < kKecRounds; round++) {
    // Theta
    uint64_t c[5], d[5];
    for (int x = 0; x < 5; x++) {
      c[x] = state[x] ^ state[x + 5] ^ state[x + 10] ^ state[x + 15] ^ state[x + 20];
    }
    for (int x = 0; x < 5; x++) d[x] = c[(x + 4) % 5] ^ rotl64(c[(x + 1) % 5], 1);
    for (int i = 0; i < 25; i++) state[i] ^= d[i % 5];

    // Rho and pi
    KecState b;
    for (int x = 0; x < 5; x++) {
      for (int y = 0; y < 5; y++) {
        b[y + 5 * ((2 * x + 3 * y) % 5)] = rotl64(state[x + 5 * y], tab.rho[x + 5 * y]);
      }
    }

    // Chi
    for (int y = 0; y < 5; y++) {
      for (int x = 0; x < 5; x++) {
        state[x + 5 * y] = b[x + 5 * y] ^ (~b[(x + 1) % 5 + 5 * y] & b[(x + 2) % 5 + 5 * y]);
      }
    }

    // Iota
    state[0] ^= tab.rc[round];
  }
}

std::vector<std::array<uint64_t, kKecRateLanes>> keccak_pad(const uint8_t* message, uint64_t length, int hash) {
  const uint64_t blocks = length / kKecRateBytes + 1;
  std::vector<uint8_t> padded(blocks * kKecRateBytes, 0);
  if (length) std::memcpy(padded.data(), message, length);
  padded[length] = hash == kHashSha3_256 ? 0x06 : 0x01;
  padded.back() |= 0x80;

  std::vector<std::array<uint64_t, kKecRateLanes>> out(blocks);
  for (uint64_t k = 0; k < blocks; k++) {
    for (int i = 0; i < kKecRateLanes; i++) {
      uint64_t lane = 0;
      for (int b = 7; b >= 0; b--) lane = lane << 8 | padded[k * kKecRateBytes + 8 * i + b];
      out[k][i] = lane;
    }
  }
  return out;
}

std::array<uint8_t, 32> keccak_digest(const uint8_t* message, uint64_t length, int hash) {
  KecState state{};
  for (const auto& block : keccak_pad(message, length, hash)) {
    for (int i = 0; i < kKecRateLanes; i++) state[i] ^= block[i];
    keccak_f1600(state);
  }
  std::array<uint8_t, 32> out;
  for (int i = 0; i < 32; i++) out[i] = static_cast<uint8_t>(state[i / 8] >> (8 * (i % 8)));
  return out;
}

void keccak_block_ops(const KecBlock& block, std::vector<GroupOp>* ops) {
  // The operation lists of the block, absorb first
  std::vector<GroupOp> list;
  list.reserve(kKecBlockRows * kKecRowOps);
  KecState a = absorb_ops(block, list);
  for (int t = 0; t < kKecRounds; t++) round_ops(t, a, list);

  // Rows of operation, zero and control groups
  ops->clear();
  ops->reserve(kKecBlockRows * kGroups);
  for (int j = 0; j < kKecBlockRows; j++) {
    for (int k = 0; k < kKecRowOps; k++) {
      ops->push_back(list[j * kKecRowOps + k]);
      if (k % 6 == 5 && k + 1 < kKecRowOps) ops->push_back(GroupOp{});
    }
    const bool absorb = j < 2;
    GroupOp control;
    control.kind = kGopControl;
    control.control[kKecReal] = 1;
    control.control[kKecRow] = static_cast<uint16_t>(j);
    control.control[kKecRound] = static_cast<uint16_t>(absorb ? 0 : (j - 2) / 7);
    control.control[kKecAbsorb] = absorb;
    control.control[kKecFirst] = block.first;
    control.control[kKecLast] = block.last;
    control.control[kKecStep] = static_cast<uint16_t>(absorb ? j : (j - 2) % 7);
    control.control[kKecSlot] = block.slot;
    ops->push_back(control);
  }
}

KecState keccak_block_rows(const KecBlock& block, Row* rows, Counts* counts, LaneIndex* lanes) {
  std::vector<GroupOp> ops;
  keccak_block_ops(block, &ops);

  // Cells and lookups of every group by the Operations table
  for (int j = 0; j < kKecBlockRows; j++) {
    Row& row = rows[j];
    for (int g = 0; g < kGroups; g++) {
      const GroupOp& op = ops[j * kGroups + g];
      for (int lane = 0; lane < kLanes; lane++) {
        const uint32_t p = limb(op.p, lane), q = limb(op.q, lane);
        uint32_t cell = 0;
        int index = -1;
        switch (op.kind) {
          case kGopLimbs: cell = q; break;
          case kGopXor:
            cell = p ^ q;
            index = kXorBase + static_cast<int>(16 * p + q);
            break;
          case kGopAndNot:
            cell = ~p & q & 15;
            index = kAndNotBase + static_cast<int>(16 * p + q);
            break;
          case kGopSplitLo:
            cell = q & ((1u << op.shift) - 1);
            index = kSplitBase + 16 * (op.shift - 1) + static_cast<int>(q);
            break;
          case kGopSplitHi: cell = q >> op.shift; break;
          case kGopControl: cell = op.control[lane]; break;
          default: break;
        }
        row[g * kLanes + lane] = static_cast<uint16_t>(cell);
        if (counts && index >= 0) (*counts)[index]++;
        if (lanes) lanes[j][g * kLanes + lane] = static_cast<int16_t>(index);
      }
    }
  }

  // State after round 23, read back from its groups
  KecState out;
  const int round_base = 2 * kKecRowOps + (kKecRounds - 1) * 7 * kKecRowOps;
  for (int i = 0; i < 25; i++) {
    uint64_t lane = 0;
    for (int half = 1; half >= 0; half--) {
      const int index = round_base + round_output_op(i) + half;
      const int k = index % kKecRowOps;
      const uint16_t* cells = &rows[index / kKecRowOps][(k + k / 6) * kLanes];
      for (int j = kLanes - 1; j >= 0; j--) lane = lane << 4 | cells[j];
    }
    out[i] = lane;
  }
  return out;
}

}  // namespace gw
