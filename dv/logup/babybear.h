// BabyBear and its degree-4 extension F_p[x]/(x^4 - 11), computed from the
// definitions with 128-bit integers, for the logUp unit testbenches
#pragma once

#include <array>
#include <cstdint>

namespace bb {

using u128 = unsigned __int128;
using Ext = std::array<uint32_t, 4>;

constexpr uint32_t kP = 2013265921u;
constexpr uint32_t kNonResidue = 11;

inline uint32_t add(uint32_t a, uint32_t b) { return uint32_t((uint64_t(a) + b) % kP); }
inline uint32_t sub(uint32_t a, uint32_t b) { return uint32_t((uint64_t(a) + kP - b % kP) % kP); }
inline uint32_t mul(uint32_t a, uint32_t b) { return uint32_t(u128(a) * b % kP); }

inline uint32_t power(uint32_t base, u128 exponent) {
  uint32_t result = 1;
  uint32_t square = base % kP;
  while (exponent) {
    if (exponent & 1) result = mul(result, square);
    square = mul(square, square);
    exponent >>= 1;
  }
  return result;
}

// R = 2^32 and its inverse by Fermat
// Key of entry i, from the lookup tables' definitions
inline uint32_t entry_key(int i) {
  if (i < 768) {
    int table = i / 256;
    uint32_t p = (i % 256) / 16;
    uint32_t q = i % 16;
    uint32_t z = table == 0 ? (p ^ q) : table == 1 ? (p & q) : (~p & q & 15);
    return uint32_t(i) + 1024 * z;
  }
  if (i < 816) {
    int s = (i - 768) / 16 + 1;
    uint32_t x = (i - 768) % 16;
    return uint32_t(i) + 1024 * (x % (1u << s)) + 16384 * (x >> s);
  }
  return 816 + 1024 * uint32_t(i - 816);
}

inline uint32_t r_mod_p() { return uint32_t((u128(1) << 32) % kP); }
inline uint32_t r_inverse() { return power(r_mod_p(), kP - 2); }

// a b R^-1 mod p
inline uint32_t montgomery(uint32_t a, uint32_t b) {
  static const uint32_t r_inv = r_inverse();
  return uint32_t(u128(a) * b % kP * r_inv % kP);
}

inline Ext ext_mul(const Ext& a, const Ext& b) {
  u128 wide[7] = {};
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) wide[i + j] += u128(a[i]) * b[j];
  }
  Ext c;
  for (int k = 0; k < 4; k++) {
    u128 folded = wide[k] % kP + (k + 4 < 7 ? wide[k + 4] % kP * kNonResidue : 0);
    c[k] = uint32_t(folded % kP);
  }
  return c;
}

inline Ext ext_power(const Ext& base, u128 exponent) {
  Ext result = {1, 0, 0, 0};
  Ext square = base;
  while (exponent) {
    if (exponent & 1) result = ext_mul(result, square);
    square = ext_mul(square, square);
    exponent >>= 1;
  }
  return result;
}

// 1/a = a^(p^4 - 2)
inline Ext ext_inverse(const Ext& a) {
  u128 order = u128(kP) * kP * kP * kP;
  return ext_power(a, order - 2);
}

}  // namespace bb
