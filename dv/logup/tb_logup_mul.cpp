// Testbench for gw_logup_mul against a b R^-1 mod p in 128-bit integers
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_logup_mul.h"
#include "babybear.h"
#include "tb_fail.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 6;
constexpr uint32_t kTagMask = (1u << 12) - 1;

struct Expected {
  uint64_t cycle;
  uint32_t a;
  uint32_t b;
  uint32_t value;
  uint32_t tag;
};

class Harness {
 public:
  Harness() {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_logup_mul>(context_.get());
  }

  ~Harness() { top_->final(); }

  void reset(int cycles) {
    top_->rst_n = 0;
    top_->in_valid = 0;
    for (int i = 0; i < cycles; i++) step();
    top_->rst_n = 1;
    pending_.clear();
  }

  int latency() {
    top_->eval();
    return top_->latency;
  }

  // One cycle with an optional product at the input
  void step(bool valid = false, uint32_t a = 0, uint32_t b = 0) {
    top_->in_valid = valid;
    top_->in_a = a;
    top_->in_b = b;
    top_->in_tag = next_tag_;
    top_->eval();
    check_output();
    if (valid && top_->rst_n) {
      pending_.push_back({cycle_ + kLatency, a, b, bb::montgomery(a, b), next_tag_});
      next_tag_ = (next_tag_ + 1) & kTagMask;
      issued_++;
    }
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
    if (context_->gotFinish()) {
      fail("simulation finished (assertion) at cycle %" PRIu64, cycle_);
      std::exit(1);
    }
  }

  void drain() {
    for (int i = 0; i < kLatency + 2; i++) step();
    if (!pending_.empty()) fail("%zu products never came out", pending_.size());
  }

  uint64_t issued() const { return issued_; }
  uint64_t checked() const { return checked_; }

 private:
  void check_output() {
    // The valid pipeline clears at the first clock edge of a reset
    if (!top_->rst_n) {
      if (top_->out_valid && reset_cycles_ > 0) fail("output valid in reset at cycle %" PRIu64, cycle_);
      reset_cycles_++;
      return;
    }
    reset_cycles_ = 0;
    bool due = !pending_.empty() && pending_.front().cycle == cycle_;
    if (top_->out_valid != due) {
      fail("cycle %" PRIu64 ": output valid %d, expected %d", cycle_, top_->out_valid, due);
      if (due) pending_.pop_front();
      return;
    }
    if (!due) return;
    const Expected e = pending_.front();
    pending_.pop_front();
    checked_++;
    if (top_->out_value != e.value || top_->out_tag != e.tag) {
      fail("cycle %" PRIu64 ": %08x * %08x gave %08x tag %03x, expected %08x tag %03x", cycle_, e.a, e.b,
           top_->out_value, top_->out_tag, e.value, e.tag);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_logup_mul> top_;
  std::deque<Expected> pending_;
  uint64_t cycle_ = 0;
  uint64_t issued_ = 0;
  uint64_t checked_ = 0;
  uint32_t next_tag_ = 0;
  int reset_cycles_ = 0;
};

uint32_t random_below(std::mt19937_64& rng, uint32_t bound) { return uint32_t(rng() % bound); }

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(seed);
  std::printf("log_mul seed %" PRIu64 "\n", seed);

  // The reference itself: R R^-1 = 1 and a known product
  if (bb::mul(bb::r_mod_p(), bb::r_inverse()) != 1) fail("reference R inverse is wrong");
  if (bb::montgomery(bb::r_mod_p(), 12345) != 12345) fail("reference Montgomery product is wrong");

  Harness harness;
  harness.reset(4);
  if (harness.latency() != kLatency) fail("latency %d, expected %d", harness.latency(), kLatency);

  // Corner operands, every pair back to back
  const uint32_t p = bb::kP;
  const std::vector<uint32_t> corners = {0,          1,          2,          p - 1,      p - 2,      (p - 1) / 2,
                                         (p + 1) / 2, bb::r_mod_p(), 0x45dddde3u, 0xffff,     0x10000,    0x7ffffff,
                                         0x8000000, 0x40000000, 0x77ffffff, 0x1ffff,    11};
  for (uint32_t a : corners) {
    for (uint32_t b : corners) harness.step(true, a, b);
  }
  harness.drain();
  std::printf("  corners: %zu products\n", corners.size() * corners.size());

  // Random operands at full rate
  for (int i = 0; i < 200000; i++) harness.step(true, random_below(rng, p), random_below(rng, p));
  harness.drain();
  std::printf("  full rate: 200000 products\n");

  // Random gaps, runs of products and idle cycles
  for (int burst = 0; burst < 4000; burst++) {
    int run = 1 + int(rng() % 12);
    for (int i = 0; i < run; i++) harness.step(true, random_below(rng, p), random_below(rng, p));
    int gap = int(rng() % (kLatency + 3));
    for (int i = 0; i < gap; i++) harness.step();
  }
  for (int i = 0; i < 50000; i++) {
    bool valid = rng() % 3 != 0;
    harness.step(valid, random_below(rng, p), random_below(rng, p));
  }
  harness.drain();
  std::printf("  gaps: done\n");

  // Operands near p and near powers of two
  for (int i = 0; i < 50000; i++) {
    uint32_t a = p - 1 - random_below(rng, 4096);
    uint32_t b = (i & 1) ? p - 1 - random_below(rng, 4096) : (1u << (rng() % 31)) - random_below(rng, 2);
    harness.step(true, a, b % p);
  }
  harness.drain();
  std::printf("  near p: 50000 products\n");

  // Reset with products in flight: none of them may come out
  for (int round = 0; round < 20; round++) {
    int run = 1 + int(rng() % (kLatency + 2));
    for (int i = 0; i < run; i++) harness.step(true, random_below(rng, p), random_below(rng, p));
    harness.reset(1 + int(rng() % 3));
    for (int i = 0; i < 8; i++) harness.step(true, random_below(rng, p), random_below(rng, p));
    harness.drain();
  }
  std::printf("  reset in flight: done\n");

  std::printf("  %" PRIu64 " products issued, %" PRIu64 " checked, latency %d\n", harness.issued(),
              harness.checked(), kLatency);
  if (g_errors) {
    std::printf("FAIL log_mul (%d errors)\n", g_errors);
    return 1;
  }
  std::printf("PASS log_mul\n");
  return 0;
}
