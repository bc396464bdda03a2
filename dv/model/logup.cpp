#include "logup.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <sstream>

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

// Keys

uint32_t entry_key(int i) {
  if (i < kSplitBase) {
    const int p = (i % 256) / 16, q = i % 16;
    int z = 0;
    switch (i / 256) {
      case 0: z = p ^ q; break;
      case 1: z = p & q; break;
      default: z = ~p & q & 15; break;
    }
    return static_cast<uint32_t>(i + 1024 * z);
  }
  if (i < kCarryBase) {
    const int s = (i - kSplitBase) / 16 + 1, x = (i - kSplitBase) % 16;
    return static_cast<uint32_t>(i + 1024 * (x & ((1 << s) - 1)) + 16384 * (x >> s));
  }
  return static_cast<uint32_t>(kCarryBase + 1024 * (i - kCarryBase));
}

// Odd groups for SHA-256 and RIPEMD-160, the 42 operation groups for Keccak
const std::vector<int>& slot_positions(int hash) {
  auto odd = [](int last) {
    std::vector<int> out;
    for (int g = 1; g <= last; g += 2) out.push_back(g);
    return out;
  };
  static const std::vector<int> sha256 = odd(47), ripemd = odd(39);
  static const std::vector<int> keccak = [] {
    std::vector<int> out;
    for (int k = 0; k < kKecRowOps; k++) out.push_back(k + k / 6);
    return out;
  }();
  switch (hash) {
    case kHashSha256: return sha256;
    case kHashRipemd160: return ripemd;
    default: return keccak;
  }
}

unsigned helper_width(int hash) { return kSlotCells * static_cast<unsigned>(slot_positions(hash).size()) + kZCells; }

int stated_degree(int hash) {
  switch (hash) {
    case kHashSha256: return 3;
    case kHashRipemd160: return 4;
    default: return 5;
  }
}

// Expected pass

namespace {

using Sink = std::function<void(Region::Kind, uint64_t, const uint8_t*, uint64_t)>;

void put_cell(uint8_t* out, bool montgomery, uint32_t value) {
  const uint64_t v = encode_cell(kBabyBear, montgomery, value);
  for (int k = 0; k < 4; k++) out[k] = static_cast<uint8_t>(v >> (8 * k));
}

void put_ext(uint8_t* out, bool montgomery, const Ext& value) {
  for (int k = 0; k < kDegree; k++) put_cell(out + 4 * k, montgomery, value.c[k]);
}

// Builds helper rows from the lookups each lane made, one row at a time
class HelperBuilder {
 public:
  HelperBuilder(const Batch& batch, const Ext& alpha, bool montgomery)
      : montgomery_(montgomery), positions_(slot_positions(batch.config.hash)) {
    for (int i = 0; i < kTableEntries; i++) inverses_[i] = inverse(sub(alpha, ext(entry_key(i))));
    bytes_.resize(4 * helper_width(batch.config.hash));
  }

  const std::array<Ext, kTableEntries>& inverses() const { return inverses_; }
  const Ext& total() const { return z_; }

  // Cells of the row whose lanes made the given lookups, Z included
  const std::vector<uint8_t>& row(const LaneIndex& lanes) {
    std::fill(bytes_.begin(), bytes_.end(), 0);
    for (size_t k = 0; k < positions_.size(); k++) {
      for (int j = 0; j < kLanes / 2; j++) {
        Ext h;
        for (int lane = 2 * j; lane < 2 * j + 2; lane++) {
          const int index = lanes[positions_[k] * kLanes + lane];
          if (index >= 0) h = add(h, inverses_[index]);
        }
        z_ = add(z_, h);
        put_ext(&bytes_[4 * (kSlotCells * k + kDegree * j)], montgomery_, h);
      }
    }
    put_z();
    return bytes_;
  }

  const std::vector<uint8_t>& padding() {
    std::fill(bytes_.begin(), bytes_.end(), 0);
    put_z();
    return bytes_;
  }

 private:
  void put_z() { put_ext(&bytes_[4 * kSlotCells * positions_.size()], montgomery_, z_); }

  const bool montgomery_;
  const std::vector<int>& positions_;
  std::array<Ext, kTableEntries> inverses_;
  Ext z_;
  std::vector<uint8_t> bytes_;
};

}  // namespace

void for_each_write(const Batch& batch, const Ext& alpha, bool montgomery, const Sink& sink) {
  const BatchConfig& config = batch.config;
  const uint64_t row_bytes = 4ull * helper_width(config.hash);
  HelperBuilder builder(batch, alpha, montgomery);

  // Helper rows
  uint64_t r = 0;
  const int block_rows_of_hash = static_cast<int>(config.block_rows());
  std::vector<Row> rows(block_rows_of_hash);
  std::vector<LaneIndex> lanes(block_rows_of_hash);
  auto emit_block = [&] {
    for (int k = 0; k < block_rows_of_hash; k++, r++) {
      sink(Region::kTrace, config.trace_base + row_bytes * r, builder.row(lanes[k]).data(), row_bytes);
    }
  };
  for (const Block& block : batch.blocks) {
    block_rows(block, rows.data(), nullptr, lanes.data());
    emit_block();
  }
  for (const KecBlock& block : batch.keccak_blocks) {
    keccak_block_rows(block, rows.data(), nullptr, lanes.data());
    emit_block();
  }
  for (const RmdBlock& block : batch.ripemd_blocks) {
    ripemd_block_rows(block, rows.data(), nullptr, nullptr, lanes.data());
    emit_block();
  }
  for (; r < config.height; r++) {
    sink(Region::kTrace, config.trace_base + row_bytes * r, builder.padding().data(), row_bytes);
  }

  for (size_t m = 0; m < batch.result_count(); m++) {
    const auto digest = batch.result_bytes(m);
    sink(Region::kResult, config.result_base + 32 * m, digest.data(), 32);
  }

  // Table side
  std::vector<uint8_t> side(kSideBytes);
  Ext running;
  for (int i = 0; i < kTableEntries; i++) {
    const Ext t = scale(builder.inverses()[i], static_cast<uint32_t>(batch.counts[i] % kPrime));
    running = add(running, t);
    put_ext(&side[kSideBeatBytes * i], montgomery, t);
    put_ext(&side[kSideBeatBytes * i + 16], montgomery, running);
  }
  sink(Region::kTable, config.mult_base, side.data(), side.size());
}

Pass expected_pass(const Batch& batch, const Ext& alpha, bool montgomery) {
  Pass pass;
  pass.width = helper_width(batch.config.hash);
  pass.helper.resize(4ull * pass.width * batch.config.height);
  for_each_write(batch, alpha, montgomery, [&](Region::Kind kind, uint64_t addr, const uint8_t* data, uint64_t n) {
    switch (kind) {
      case Region::kTrace:
        std::memcpy(&pass.helper[addr - batch.config.trace_base], data, n);
        break;
      case Region::kResult: {
        std::array<uint8_t, 32> slot;
        std::memcpy(slot.data(), data, 32);
        pass.results.push_back(slot);
        break;
      }
      default:
        pass.side.assign(data, data + n);
        break;
    }
  });
  const uint8_t* z = &pass.side[kSideBeatBytes * (kTableEntries - 1) + 16];
  for (int k = 0; k < kDegree; k++) {
    uint64_t encoded = 0, value = 0;
    std::memcpy(&encoded, z + 4 * k, 4);
    decode_cell(kBabyBear, montgomery, encoded, &value);
    pass.total.c[k] = static_cast<uint32_t>(value);
  }
  return pass;
}

void write_image(const Batch& batch, const Ext& alpha, bool montgomery, Memory& memory) {
  for_each_write(batch, alpha, montgomery,
                 [&](Region::Kind, uint64_t addr, const uint8_t* data, uint64_t n) { memory.write(addr, data, n); });
}

std::string compare_image(const Batch& batch, const Ext& alpha, bool montgomery, const Memory& memory) {
  std::string result;
  std::vector<uint8_t> seen;
  const BatchConfig& config = batch.config;
  const uint64_t row_bytes = 4ull * helper_width(config.hash);
  for_each_write(batch, alpha, montgomery, [&](Region::Kind kind, uint64_t addr, const uint8_t* data, uint64_t n) {
    if (!result.empty()) return;
    seen.resize(n);
    memory.read(addr, seen.data(), n);
    if (std::memcmp(seen.data(), data, n) == 0) return;
    uint64_t k = 0;
    while (seen[k] == data[k]) k++;
    const uint64_t cell = k / 4;
    uint32_t expected = 0, got = 0;
    std::memcpy(&expected, data + 4 * cell, 4);
    std::memcpy(&got, seen.data() + 4 * cell, 4);
    char buf[96];
    std::snprintf(buf, sizeof buf, ": expected 0x%08x seen 0x%08x", expected, got);
    std::ostringstream os;
    if (kind == Region::kTrace) {
      const uint64_t r = (addr - config.trace_base) / row_bytes;
      const unsigned slots = static_cast<unsigned>(slot_positions(config.hash).size());
      os << "helper row " << r << " cell " << cell;
      if (cell < kSlotCells * slots) {
        os << " (slot " << cell / kSlotCells << ", group " << slot_positions(config.hash)[cell / kSlotCells]
           << " pair " << cell % kSlotCells / kDegree << ")";
      } else {
        os << " (Z group)";
      }
    } else if (kind == Region::kResult) {
      os << "result slot " << (addr - config.result_base) / 32 << " byte " << k;
    } else {
      os << "table side entry " << cell / 8 << (cell % 8 < 4 ? " t" : " S") << " cell " << cell % 4;
    }
    result = os.str() + buf;
  });
  return result;
}

std::vector<Region> regions(const Batch& batch) {
  const BatchConfig& config = batch.config;
  std::vector<Region> out;
  if (batch.checked) {
    out.push_back({Region::kTrace, config.trace_base, 4ull * helper_width(config.hash) * config.height, 0, 1});
    out.push_back({Region::kResult, config.result_base, 32ull * batch.entries.size(), 0, 1});
    out.push_back({Region::kTable, config.mult_base, kSideBytes, 0, 1});
  }
  out.push_back({Region::kRecord, batch.record_addr, 32, 0, 1});
  return out;
}

// Polynomials

Poly Poly::constant(const Ext& k) {
  Poly p;
  if (!k.zero()) p.terms_.push_back({k, {}});
  return p;
}

Poly Poly::var(int v) {
  Poly p;
  p.terms_.push_back({ext(1), {v}});
  return p;
}

void Poly::normalize() {
  std::map<std::vector<int>, Ext> merged;
  for (Term& t : terms_) {
    std::sort(t.vars.begin(), t.vars.end());
    Ext& sum = merged[t.vars];
    sum = add(sum, t.coefficient);
  }
  terms_.clear();
  for (const auto& m : merged) {
    if (!m.second.zero()) terms_.push_back({m.second, m.first});
  }
}

Poly Poly::operator+(const Poly& o) const {
  Poly r = *this;
  r.terms_.insert(r.terms_.end(), o.terms_.begin(), o.terms_.end());
  r.normalize();
  return r;
}

Poly Poly::operator-(const Poly& o) const {
  Poly r = *this;
  for (const Term& t : o.terms_) r.terms_.push_back({neg(t.coefficient), t.vars});
  r.normalize();
  return r;
}

Poly Poly::operator*(const Poly& o) const {
  Poly r;
  for (const Term& a : terms_) {
    for (const Term& b : o.terms_) {
      Term t{mul(a.coefficient, b.coefficient), a.vars};
      t.vars.insert(t.vars.end(), b.vars.begin(), b.vars.end());
      r.terms_.push_back(std::move(t));
    }
  }
  r.normalize();
  return r;
}

bool Poly::operator==(const Poly& o) const {
  if (terms_.size() != o.terms_.size()) return false;
  for (size_t i = 0; i < terms_.size(); i++) {
    if (terms_[i].coefficient != o.terms_[i].coefficient || terms_[i].vars != o.terms_[i].vars) return false;
  }
  return true;
}

int Poly::degree() const {
  int d = -1;
  for (const Term& t : terms_) d = std::max(d, static_cast<int>(t.vars.size()));
  return d;
}

Ext Poly::eval(const std::function<uint32_t(int)>& value) const {
  Ext sum;
  for (const Term& t : terms_) {
    uint32_t product = 1;
    for (int v : t.vars) product = base_mul(product, value(v) % kPrime);
    sum = add(sum, scale(t.coefficient, product));
  }
  return sum;
}

}  // namespace logup
}  // namespace gw
