// Descriptor encoding and seeded batch generation shared by every test
#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "memory.h"
#include "model.h"

namespace gw {

using Desc = std::array<uint32_t, 8>;

Desc desc_start(const BatchConfig& c);
Desc desc_message(uint64_t addr, uint64_t length);
Desc desc_continue(uint64_t addr, uint64_t blocks, uint64_t chain_addr);
Desc desc_end(bool irq);
Desc desc_challenge(const Challenge& alpha);

// Bump allocator over a window of the 48-bit address space
class Allocator {
 public:
  Allocator(uint64_t base, uint64_t limit) : next_(base), limit_(limit) {}
  uint64_t take(uint64_t bytes, uint64_t align, uint64_t offset = 0);
  uint64_t room() const { return limit_ > next_ ? limit_ - next_ : 0; }

 private:
  uint64_t next_, limit_;
};

struct EntrySpec {
  bool cont = false;
  uint64_t length = 0;  // message bytes
  uint64_t blocks = 0;  // continuation blocks
  int64_t offset = -1;  // address modulo 4096, or -1 for any
};

struct BatchSpec {
  int layout = kRowMajor;
  int field = kBabyBear;
  bool montgomery = false;
  int hash = kHashSha256;
  std::vector<EntrySpec> entries;
  int64_t height = -1;        // -1: real rows plus a random padding
  int64_t extra_rows = -1;    // padding rows when height is -1, -1 for random
  uint16_t tag = 0;
  bool irq = true;
  bool high_addresses = false;
};

// A logUp pass of a batch built before. Its helper rows and table side get
// regions of their own, and its result slots too unless same_results is set.
struct LogupSpec {
  Challenge challenge{};
  bool montgomery = false;
  bool same_results = false;
  uint16_t tag = 0;
  bool irq = true;
};

// Seeded source of batches. Writes sources into memory and returns the
// descriptors; the caller places them in a ring.
class Stimulus {
 public:
  Stimulus(Memory& memory, uint64_t seed, uint64_t base = 0x10000000, uint64_t limit = 0x7fffffffffffull)
      : memory_(memory), rng_(seed), alloc_(base, limit) {}

  std::vector<Desc> build(const BatchSpec& spec, BatchConfig* config = nullptr);
  // The same entries as the trace pass's descriptors, behind a BabyBear
  // row-major batch-start with the logUp bit and the challenge at offset 1
  std::vector<Desc> logup(const std::vector<Desc>& trace, const LogupSpec& spec, BatchConfig* config = nullptr);
  // Coefficients below p, alpha1 to alpha3 not all zero
  Challenge random_challenge();
  BatchSpec random_spec(int min_messages, int max_messages, uint64_t max_length, int layout, int field,
                        bool montgomery, double cont_share = 0.0, int hash = kHashSha256);
  uint64_t random(uint64_t lo, uint64_t hi) { return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_); }
  std::mt19937_64& rng() { return rng_; }
  Allocator& alloc() { return alloc_; }
  void fill(uint64_t addr, uint64_t n);

 private:
  Memory& memory_;
  std::mt19937_64 rng_;
  Allocator alloc_;
};

// Places descriptors at the ring tail and advances it
void post(Memory& memory, Rings& rings, const std::vector<Desc>& descs);

// SHA3-256 from EVP_sha3_256, or Keccak-256 from OpenSSL's KECCAK-256 digest.
// Returns an empty string, or why OpenSSL gave no digest.
std::string openssl_keccak(int hash, const uint8_t* data, uint64_t n, uint8_t* digest);

// RIPEMD-160 result slot from OpenSSL: EVP_ripemd160 of a message, or the
// raw compression of whole blocks from a chaining state in result slot
// layout when chain is given. Returns an empty string, or why it failed.
std::string openssl_ripemd(const uint8_t* data, uint64_t n, const uint8_t* chain, uint8_t* slot);

// OpenSSL digests of every entry of a batch against the written result slots
// and the model. Returns an empty string when all agree.
std::string check_digests(const Batch& batch, const Memory& sources, const Memory* written);

}  // namespace gw
