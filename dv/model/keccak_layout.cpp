#include "keccak_layout.h"

namespace gw {

KecLayout::KecLayout() {
  // Absorb list
  std::array<KecLane, 25> a;
  for (int i = 0; i < 25; i++) {
    const KecLane s = source(KecLane::kState, i);
    if (i < kKecRateLanes) {
      message[i] = both(kGopLimbs, KecLane{}, source(KecLane::kMemory, i));
      a[i] = both(kGopXor, s, message[i]);
    } else {
      a[i] = both(kGopLimbs, KecLane{}, s);
    }
  }

  for (int t = 0; t < kKecRounds; t++) round(t, a);
  output = a;
}

void KecLayout::round(int t, std::array<KecLane, 25>& a) {
  auto at = [&](int x, int y) -> KecLane& { return a[(x + 5) % 5 + 5 * ((y + 5) % 5)]; };

  // Theta parities
  KecLane c[5];
  for (int x = 0; x < 5; x++) {
    c[x] = at(x, 0);
    for (int k = 1; k < 5; k++) c[x] = both(kGopXor, c[x], at(x, k));
  }

  // Theta D
  KecLane d[5];
  for (int x = 0; x < 5; x++) {
    const KecLane rotated = rotation(c[(x + 1) % 5], 1);
    d[x] = both(kGopXor, c[(x + 4) % 5], rotated);
  }

  // Theta XOR
  KecLane e[5][5];
  for (int x = 0; x < 5; x++) {
    for (int y = 0; y < 5; y++) e[x][y] = both(kGopXor, at(x, y), d[x]);
  }

  // Rho, pi and chi by output plane
  std::array<KecLane, 25> out;
  for (int plane = 0; plane < 5; plane++) {
    KecLane b[5];
    for (int column = 0; column < 5; column++) {
      const int x = ((3 * (plane - 3 * column)) % 5 + 5) % 5, y = column;
      b[column] = rotation(e[x][y], kRho[x + 5 * y]);
    }
    for (int column = 0; column < 5; column++) {
      const KecLane t_lane = both(kGopAndNot, b[(column + 1) % 5], b[(column + 2) % 5]);
      out[column + 5 * plane] = both(kGopXor, b[column], t_lane);
    }
  }

  // Iota
  out[0] = both(kGopXor, out[0], source(KecLane::kConstant, t));
  a = out;
}

const KecLayout& kec_layout() {
  static const KecLayout layout;
  return layout;
}

}  // namespace gw
