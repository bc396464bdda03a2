// logUp pass: extension arithmetic
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace gw {
namespace logup {

constexpr uint32_t kPrime = 2013265921;
constexpr uint32_t kNonResidue = 11;
constexpr int kDegree = 4;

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

}  // namespace logup
}  // namespace gw
