#include "logup.h"

#include <cstdio>

namespace gw {
namespace logup {

// Base field

uint32_t base_add(uint32_t a, uint32_t b) {
  const uint32_t s = a + b;
  return s >= kPrime ? s - kPrime : s;
}

uint32_t base_sub(uint32_t a, uint32_t b) { return a >= b ? a - b : a + kPrime - b; }

uint32_t base_mul(uint32_t a, uint32_t b) { return static_cast<uint32_t>(uint64_t{a} * b % kPrime); }

uint32_t base_inverse(uint32_t a) {
  uint32_t r = 1, x = a;
  for (uint32_t e = kPrime - 2; e; e >>= 1, x = base_mul(x, x)) {
    if (e & 1) r = base_mul(r, x);
  }
  return r;
}

// Extension field

std::string Ext::str() const {
  char buf[64];
  std::snprintf(buf, sizeof buf, "(%u, %u, %u, %u)", c[0], c[1], c[2], c[3]);
  return buf;
}

Ext ext(uint64_t a0, uint64_t a1, uint64_t a2, uint64_t a3) {
  Ext r;
  r.c = {static_cast<uint32_t>(a0 % kPrime), static_cast<uint32_t>(a1 % kPrime), static_cast<uint32_t>(a2 % kPrime),
         static_cast<uint32_t>(a3 % kPrime)};
  return r;
}

Ext add(const Ext& a, const Ext& b) {
  Ext r;
  for (int k = 0; k < kDegree; k++) r.c[k] = base_add(a.c[k], b.c[k]);
  return r;
}

Ext sub(const Ext& a, const Ext& b) {
  Ext r;
  for (int k = 0; k < kDegree; k++) r.c[k] = base_sub(a.c[k], b.c[k]);
  return r;
}

Ext neg(const Ext& a) { return sub(Ext{}, a); }

// Schoolbook product, and x^4 = 11 folds the upper half back
Ext mul(const Ext& a, const Ext& b) {
  uint32_t wide[2 * kDegree - 1] = {};
  for (int i = 0; i < kDegree; i++) {
    for (int j = 0; j < kDegree; j++) wide[i + j] = base_add(wide[i + j], base_mul(a.c[i], b.c[j]));
  }
  Ext r;
  for (int k = 0; k < kDegree; k++) {
    r.c[k] = wide[k];
    if (k + kDegree < 2 * kDegree - 1) r.c[k] = base_add(r.c[k], base_mul(kNonResidue, wide[k + kDegree]));
  }
  return r;
}

Ext scale(const Ext& a, uint32_t k) {
  Ext r;
  for (int i = 0; i < kDegree; i++) r.c[i] = base_mul(a.c[i], k % kPrime);
  return r;
}

// a(x) a(-x) is even, b0 + b2 x^2, and (b0 + b2 x^2)(b0 - b2 x^2) = b0^2 - 11 b2^2
// is the norm in the base field
Ext inverse(const Ext& a) {
  const Ext conjugate = ext(a.c[0], kPrime - a.c[1], a.c[2], kPrime - a.c[3]);
  const Ext even = mul(a, conjugate);
  const uint32_t b0 = even.c[0], b2 = even.c[2];
  const uint32_t norm = base_sub(base_mul(b0, b0), base_mul(kNonResidue, base_mul(b2, b2)));
  const Ext half = ext(b0, 0, kPrime - b2, 0);
  return scale(mul(conjugate, half), base_inverse(norm));
}

}  // namespace logup
}  // namespace gw
