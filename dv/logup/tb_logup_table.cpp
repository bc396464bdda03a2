// Testbench for gw_logup_table: every entry of every bank against
// 1/(alpha - v_i) by Fermat's theorem in the extension, build cycles, stop,
// reset and the match output
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_logup_table.h"
#include "babybear.h"
#include "tb_fail.h"
#include "verilated.h"

namespace {

constexpr int kEntries = 824;
constexpr int kBanks = 8;
constexpr int kLines = 103;
constexpr int kLineBits = 7;
constexpr int kBaseBits = 31;
constexpr uint64_t kBuildBudget = 50000;
constexpr uint64_t kWatchdog = 60000;

int line_fold(int line) { return (line & 7) ^ ((line >> 3) & 7) ^ ((line >> 6) & 1); }
int entry_of(int bank, int line) { return line * 8 + (bank ^ line_fold(line)); }

// Expected table: inverses in the batch's encoding
std::vector<bb::Ext> expected_table(const bb::Ext& alpha, bool montgomery) {
  std::vector<bb::Ext> table(kEntries);
  for (int i = 0; i < kEntries; i++) {
    bb::Ext d = alpha;
    d[0] = bb::sub(alpha[0], bb::entry_key(i));
    bb::Ext inv = bb::ext_inverse(d);
    if (bb::ext_mul(inv, d) != bb::Ext{1, 0, 0, 0}) fail("reference inverse of entry %d is wrong", i);
    if (montgomery) {
      for (auto& c : inv) c = bb::mul(c, bb::r_mod_p());
    }
    table[i] = inv;
  }
  return table;
}

void set_bits(uint32_t* words, int low, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = low + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint32_t get_bits(const uint32_t* words, int low, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = low + b;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

std::string ext_text(const bb::Ext& x) {
  char buf[64];
  std::snprintf(buf, sizeof buf, "(%08x %08x %08x %08x)", x[0], x[1], x[2], x[3]);
  return buf;
}

class Harness {
 public:
  Harness() {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_logup_table>(context_.get());
  }

  ~Harness() { top_->final(); }

  void reset() {
    top_->rst_n = 0;
    top_->start = 0;
    top_->stop = 0;
    top_->rd_re = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    top_->eval();
    if (top_->valid || top_->busy || top_->match) fail("valid, busy or match after reset");
  }

  void set_challenge(const bb::Ext& alpha, bool montgomery) {
    for (int k = 0; k < 4; k++) set_bits(top_->alpha.data(), k * kBaseBits, kBaseBits, alpha[k]);
    top_->encoding = montgomery;
    top_->eval();
  }

  bool match() {
    top_->eval();
    return top_->match;
  }

  bool valid() {
    top_->eval();
    return top_->valid;
  }

  enum class Cut { kNone, kStop, kReset };

  // Starts a build and runs it to done, or cuts it at the given cycle.
  // Returns the cycles from start to done.
  uint64_t build(Cut cut = Cut::kNone, uint64_t cut_cycle = 0) {
    top_->start = 1;
    tick();
    top_->start = 0;
    uint64_t cycles = 1;
    for (;;) {
      top_->eval();
      if (top_->valid) fail("valid during a build at cycle %" PRIu64, cycles);
      if (top_->match) fail("match during a build at cycle %" PRIu64, cycles);
      if (cut != Cut::kNone && cycles == cut_cycle) {
        if (cut == Cut::kStop) {
          top_->stop = 1;
          tick();
          top_->stop = 0;
        } else {
          top_->rst_n = 0;
          tick();
          tick();
          top_->rst_n = 1;
        }
        top_->eval();
        if (top_->busy) fail("busy after a cut at cycle %" PRIu64, cycles);
        if (top_->valid) fail("valid after a cut at cycle %" PRIu64, cycles);
        // Nothing may finish late
        for (int i = 0; i < 200; i++) {
          tick();
          top_->eval();
          if (top_->done || top_->valid || top_->busy) {
            fail("table active after a cut at cycle %" PRIu64, cycles);
            break;
          }
        }
        return cycles;
      }
      if (top_->done) break;
      if (!top_->busy) {
        fail("build not busy at cycle %" PRIu64 " before done", cycles);
        return cycles;
      }
      tick();
      cycles++;
      if (cycles > kWatchdog) {
        fail("no done within %" PRIu64 " cycles", kWatchdog);
        return cycles;
      }
    }
    tick();
    top_->eval();
    if (!top_->valid) fail("valid not set after done");
    if (top_->busy) fail("busy after done");
    return cycles;
  }

  // Reads every line of every bank, all banks in one cycle, and compares
  void check_table(const std::vector<bb::Ext>& expected, std::mt19937_64& rng) {
    // Line by line, every bank at once
    for (int line = 0; line < kLines; line++) {
      uint64_t lines = 0;
      for (int b = 0; b < kBanks; b++) lines |= uint64_t(line) << (b * kLineBits);
      top_->rd_re = 0xff;
      top_->rd_line = lines;
      tick();
      top_->rd_re = 0;
      top_->eval();
      for (int b = 0; b < kBanks; b++) compare(b, line, expected);
    }

    // Random lines per bank, random banks, back to back
    for (int round = 0; round < 400; round++) {
      uint32_t mask = uint32_t(rng() & 0xff);
      uint64_t lines = 0;
      int chosen[kBanks];
      for (int b = 0; b < kBanks; b++) {
        chosen[b] = int(rng() % kLines);
        lines |= uint64_t(chosen[b]) << (b * kLineBits);
      }
      top_->rd_re = mask;
      top_->rd_line = lines;
      tick();
      top_->rd_re = 0;
      top_->eval();
      for (int b = 0; b < kBanks; b++) {
        if (mask & (1u << b)) compare(b, chosen[b], expected);
      }
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

 private:
  void compare(int bank, int line, const std::vector<bb::Ext>& expected) {
    bb::Ext got;
    for (int k = 0; k < 4; k++) got[k] = get_bits(top_->rd_data.data(), (bank * 4 + k) * kBaseBits, kBaseBits);
    int entry = entry_of(bank, line);
    checked_++;
    if (got != expected[entry]) {
      fail("bank %d line %d (entry %d, key %u): %s, expected %s", bank, line, entry, bb::entry_key(entry),
           ext_text(got).c_str(), ext_text(expected[entry]).c_str());
    }
  }

  void tick() {
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    if (context_->gotFinish()) {
      fail("simulation finished (assertion)");
      std::printf("FAIL log_table (%d errors)\n", g_errors);
      std::exit(1);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_logup_table> top_;

 public:
  uint64_t checked_ = 0;
};

struct Challenge {
  const char* name;
  bb::Ext alpha;
  bool montgomery;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(seed);
  std::printf("log_table seed %" PRIu64 "\n", seed);

  // The keys are distinct and below 2^17
  std::set<uint32_t> keys;
  for (int i = 0; i < kEntries; i++) {
    if (bb::entry_key(i) >= (1u << 17)) fail("key of entry %d is %u", i, bb::entry_key(i));
    keys.insert(bb::entry_key(i));
  }
  if (keys.size() != size_t(kEntries)) fail("keys are not distinct");

  auto random_element = [&rng]() { return uint32_t(rng() % bb::kP); };
  const uint32_t p = bb::kP;
  const bb::Ext random_alpha = {random_element(), random_element(), random_element(), random_element()};
  const std::vector<Challenge> challenges = {
      {"random, Montgomery", random_alpha, true},
      {"same alpha, canonical", random_alpha, false},
      {"near p, Montgomery", {p - 1, p - 2, p - 1, p - 3}, true},
      {"near p, canonical", {p - 1, p - 1, p - 1, p - 1}, false},
      {"x^3 only, canonical", {0, 0, 0, random_element()}, false},
      {"x^3 only, Montgomery", {0, 0, 0, 1}, true},
      {"alpha0 below the keys, Montgomery", {5, 1, 0, 0}, true},
      {"random, canonical", {random_element(), random_element(), random_element(), random_element()}, false}};

  Harness harness;
  harness.reset();
  uint64_t max_cycles = 0;

  for (size_t c = 0; c < challenges.size() && !g_errors; c++) {
    const Challenge& ch = challenges[c];
    harness.set_challenge(ch.alpha, ch.montgomery);
    if (harness.match()) fail("%s: match before its first build", ch.name);
    uint64_t cycles = harness.build();
    max_cycles = std::max(max_cycles, cycles);
    std::printf("  %s: %s, build %" PRIu64 " cycles\n", ch.name, ext_text(ch.alpha).c_str(), cycles);
    if (cycles > kBuildBudget) fail("%s: build took %" PRIu64 " cycles, budget %" PRIu64, ch.name, cycles, kBuildBudget);
    harness.check_table(expected_table(ch.alpha, ch.montgomery), rng);
    if (!harness.match()) fail("%s: no match with the challenge just built", ch.name);
  }

  // A second start with the same challenge and encoding is a match, and a
  // change of either is not
  if (!g_errors) {
    const Challenge& ch = challenges.back();
    harness.set_challenge(ch.alpha, ch.montgomery);
    if (!harness.match()) fail("same challenge again: no match");
    harness.set_challenge(ch.alpha, !ch.montgomery);
    if (harness.match()) fail("other encoding: match");
    bb::Ext other = ch.alpha;
    other[3] = bb::add(other[3], 1);
    harness.set_challenge(other, ch.montgomery);
    if (harness.match()) fail("other alpha: match");
    harness.set_challenge(ch.alpha, ch.montgomery);
    if (!harness.valid()) fail("table invalid after the match checks");
    std::printf("  match: same challenge noticed, other encoding and alpha not\n");
  }

  // Stops and resets in mid-build leave the table invalid, and the next
  // build is right
  const std::vector<uint64_t> cut_cycles = {3, 200, 13250, 13400, 13700, 14000, 30000, max_cycles - 2};
  for (size_t i = 0; i < cut_cycles.size() && !g_errors; i++) {
    bool reset = i % 3 == 2;
    bb::Ext alpha = {random_element(), random_element(), random_element(), random_element()};
    bool montgomery = (rng() & 1) != 0;
    harness.set_challenge(alpha, montgomery);
    harness.build(reset ? Harness::Cut::kReset : Harness::Cut::kStop, cut_cycles[i]);
    if (harness.valid()) fail("valid after a %s at cycle %" PRIu64, reset ? "reset" : "stop", cut_cycles[i]);
    if (harness.match()) fail("match after a %s at cycle %" PRIu64, reset ? "reset" : "stop", cut_cycles[i]);
    std::printf("  %s at cycle %" PRIu64 ": table invalid\n", reset ? "reset" : "stop", cut_cycles[i]);
    if (i % 2 == 1) {
      harness.idle(int(rng() % 5));
      uint64_t cycles = harness.build();
      harness.check_table(expected_table(alpha, montgomery), rng);
      std::printf("  rebuilt in %" PRIu64 " cycles\n", cycles);
    }
  }

  std::printf("  %" PRIu64 " entries read back, longest build %" PRIu64 " cycles (budget %" PRIu64 ")\n",
              harness.checked_, max_cycles, kBuildBudget);
  if (g_errors) {
    std::printf("FAIL log_table (%d errors)\n", g_errors);
    return 1;
  }
  std::printf("PASS log_table\n");
  return 0;
}
