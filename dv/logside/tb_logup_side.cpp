// Testbench for gw_logup_side on a real gw_logup_table. Every beat is checked
// against t_i = m_i / (alpha - v_i) and its running sum, computed here from
// the definitions with extension inverses by Fermat's theorem, in the
// batch's encoding. The write side is a model of a gw_wdma source port with
// random ready and done delays.
#include <algorithm>
#include <array>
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

#include "Vtb_logup_side.h"
#include "babybear.h"
#include "tb_fail.h"
#include "verilated.h"

namespace {

constexpr int kEntries = 824;
constexpr int kBaseBits = 31;
constexpr int kBeatBytes = 32;
constexpr uint64_t kPageBytes = 4096;
constexpr int kMaxCommandBeats = 16;
constexpr uint64_t kEntryCycles = 4;
constexpr uint64_t kRateTarget = kEntries * kEntryCycles;
constexpr uint64_t kBuildWatchdog = 60000;
constexpr uint64_t kPassWatchdog = 200000;

uint32_t encode(uint32_t x, bool montgomery) { return montgomery ? bb::mul(x, bb::r_mod_p()) : x; }

// Plain inverses 1/(alpha - v_i)
std::vector<bb::Ext> inverses(const bb::Ext& alpha) {
  std::vector<bb::Ext> table(kEntries);
  for (int i = 0; i < kEntries; i++) {
    bb::Ext d = alpha;
    d[0] = bb::sub(alpha[0], bb::entry_key(i));
    table[i] = bb::ext_inverse(d);
    if (bb::ext_mul(table[i], d) != bb::Ext{1, 0, 0, 0}) fail("reference inverse of entry %d is wrong", i);
  }
  return table;
}

// The eight cells of every beat: E(t_i) then E(S_i)
std::vector<std::array<uint32_t, 8>> expected_beats(const std::vector<uint64_t>& counts,
                                                    const std::vector<bb::Ext>& inv, bool montgomery) {
  std::vector<std::array<uint32_t, 8>> beats(kEntries);
  bb::Ext sum = {0, 0, 0, 0};
  for (int i = 0; i < kEntries; i++) {
    uint32_t m = uint32_t(counts[i] % bb::kP);
    for (int k = 0; k < 4; k++) {
      uint32_t t = bb::mul(m, inv[i][k]);
      sum[k] = bb::add(sum[k], t);
      beats[i][k] = encode(t, montgomery);
      beats[i][4 + k] = encode(sum[k], montgomery);
    }
  }
  return beats;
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

struct Traffic {
  double count_rate = 1.0;   // chance a count is offered in a cycle
  double cmd_ready = 1.0;    // chance cmd_ready is high
  double data_ready = 1.0;   // chance data ready is high
  int done_delay_min = 64;
  int done_delay_max = 64;
};

enum class Cut { kNone, kStop, kReset };

struct Pass {
  std::string name;
  std::vector<uint64_t> counts;
  uint64_t base = 0;
  Traffic traffic;
  int err_command = -1;      // command whose done carries an error
  Cut cut = Cut::kNone;
  uint64_t cut_cycle = 0;    // cycles after start
  bool stale_dones = false;  // after a stop, deliver the dones still owed before the next start
};

struct Result {
  bool finished = false;
  uint64_t cycles = 0;
  uint64_t first_count = 0;
  uint64_t last_count = 0;
  uint64_t first_beat = 0;
  uint64_t last_beat = 0;
  int beats = 0;
  int commands = 0;
};

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_logup_side>(context_.get());
  }

  ~Harness() { top_->final(); }

  void reset(int cycles = 4) {
    top_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; i++) tick();
    top_->rst_n = 1;
    top_->eval();
    check_idle("after reset");
    if (top_->table_valid) fail("table valid after reset");
  }

  // Builds the table, starting in the current cycle
  void build(const bb::Ext& alpha, bool montgomery) {
    for (int k = 0; k < 4; k++) set_bits(top_->alpha.data(), k * kBaseBits, kBaseBits, alpha[k]);
    top_->encoding = montgomery;
    top_->table_start = 1;
    tick();
    top_->table_start = 0;
    uint64_t cycles = 1;
    for (;;) {
      top_->eval();
      if (top_->table_done) break;
      tick();
      if (++cycles > kBuildWatchdog) {
        fail("table build did not end");
        return;
      }
    }
    tick();
    top_->eval();
    if (!top_->table_valid) fail("table not valid after its build");
    inverses_ = inverses(alpha);
    montgomery_ = montgomery;
    std::printf("  table built in %" PRIu64 " cycles, %s\n", cycles, montgomery ? "Montgomery" : "canonical");
  }

  Result run(const Pass& pass) {
    Result result;
    const auto expected = expected_beats(pass.counts, inverses_, montgomery_);
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    std::uniform_int_distribution<int> delay(pass.traffic.done_delay_min, pass.traffic.done_delay_max);

    struct Command {
      uint64_t addr;
      int beats;
      int received;
      int number;
    };
    struct Done {
      uint64_t due;
      bool err;
    };
    std::deque<Command> commands;
    std::deque<Done> dones;
    uint64_t last_due = 0;
    int next_count = 0;
    bool offering = false;
    int covered = 0;
    int beats = 0;
    int command_number = 0;
    bool err_expected = false;

    top_->mult_base = pass.base;
    top_->side_start = 1;
    tick();
    top_->side_start = 0;

    for (uint64_t cycle = 1;; cycle++) {
      if (cycle > kPassWatchdog) {
        fail("%s: no side_done within %" PRIu64 " cycles (%d beats)", pass.name.c_str(), kPassWatchdog, beats);
        break;
      }

      // Cut in mid-stream
      if (pass.cut != Cut::kNone && cycle == pass.cut_cycle) {
        if (pass.cut == Cut::kStop) {
          top_->stop = 1;
          clear_handshakes();
          tick();
          top_->stop = 0;
          top_->eval();
          check_idle("the cycle after a stop");
          if (pass.stale_dones) {
            // Dones still owed arrive while the side is idle, and are ignored
            for (const Done& done : dones) {
              top_->write_done = 1;
              top_->write_err = 1;
              tick();
              top_->write_done = 0;
              top_->write_err = 0;
              top_->eval();
              if (top_->side_done || top_->side_busy || top_->side_err) fail("%s: side wakes on a stale done", pass.name.c_str());
              (void)done;
            }
          }
        } else {
          top_->rst_n = 0;
          clear_inputs();
          tick();
          tick();
          top_->rst_n = 1;
          top_->eval();
          check_idle("the cycle after a reset");
        }
        result.cycles = cycle;
        result.beats = beats;
        result.commands = command_number;
        return result;
      }

      // Counts, held until taken
      if (!offering && next_count < kEntries && chance(rng_) < pass.traffic.count_rate) {
        offering = true;
        top_->cnt_idx = next_count;
        top_->cnt_value = encode(uint32_t(pass.counts[next_count] % bb::kP), true);
        top_->cnt_last = next_count == kEntries - 1;
      }
      top_->cnt_valid = offering;
      top_->cmd_ready = chance(rng_) < pass.traffic.cmd_ready;
      top_->data_ready = chance(rng_) < pass.traffic.data_ready;
      top_->write_done = 0;
      top_->write_err = 0;
      if (!dones.empty() && dones.front().due <= cycle) {
        top_->write_done = 1;
        top_->write_err = dones.front().err;
        err_expected = err_expected || dones.front().err;
        dones.pop_front();
      }
      top_->eval();

      if (top_->cnt_valid && top_->cnt_ready) {
        if (next_count == 0) result.first_count = cycle;
        result.last_count = cycle;
        next_count++;
        offering = false;
      }

      if (top_->cmd_valid && top_->cmd_ready) {
        uint64_t addr = top_->cmd_addr;
        int count = int(top_->cmd_beats);
        uint64_t want = pass.base + uint64_t(covered) * kBeatBytes;
        if (addr != want) fail("%s: command %d at 0x%" PRIx64 ", expected 0x%" PRIx64, pass.name.c_str(), command_number, addr, want);
        if (count < 1 || count > kMaxCommandBeats) fail("%s: command %d of %d beats", pass.name.c_str(), command_number, count);
        if (addr / kPageBytes != (addr + uint64_t(count) * kBeatBytes - 1) / kPageBytes) {
          fail("%s: command %d at 0x%" PRIx64 " of %d beats crosses a page", pass.name.c_str(), command_number, addr, count);
        }
        if (covered + count > kEntries) fail("%s: commands past the table", pass.name.c_str());
        commands.push_back({addr, count, 0, command_number});
        covered += count;
        command_number++;
      }

      if (top_->data_valid && top_->data_ready) {
        if (commands.empty()) {
          fail("%s: beat %d with no command", pass.name.c_str(), beats);
        } else {
          Command& command = commands.front();
          uint64_t addr = command.addr + uint64_t(command.received) * kBeatBytes;
          if (addr != pass.base + uint64_t(beats) * kBeatBytes) fail("%s: beat %d out of place", pass.name.c_str(), beats);
          check_beat(pass, beats, expected);
          if (++command.received == command.beats) {
            uint64_t due = std::max(last_due + 1, cycle + uint64_t(delay(rng_)));
            last_due = due;
            dones.push_back({due, command.number == pass.err_command});
            commands.pop_front();
          }
        }
        if (beats == 0) result.first_beat = cycle;
        result.last_beat = cycle;
        beats++;
      }

      if (top_->side_done) {
        if (beats != kEntries) fail("%s: side_done after %d beats", pass.name.c_str(), beats);
        if (!dones.empty() || !commands.empty()) fail("%s: side_done with dones owed", pass.name.c_str());
        if (bool(top_->side_err) != err_expected) fail("%s: err %d, expected %d", pass.name.c_str(), top_->side_err, err_expected);
        result.finished = true;
        result.cycles = cycle;
        result.beats = beats;
        result.commands = command_number;
        clear_handshakes();
        tick();
        top_->eval();
        if (top_->side_busy || top_->side_done) fail("%s: side still busy after done", pass.name.c_str());
        break;
      }
      tick();
    }
    return result;
  }

  void idle(int cycles) {
    clear_handshakes();
    for (int i = 0; i < cycles; i++) tick();
  }

 private:
  void check_beat(const Pass& pass, int beat, const std::vector<std::array<uint32_t, 8>>& expected) {
    if (top_->strb != 0xffffffffu) fail("%s: beat %d strobe 0x%08x", pass.name.c_str(), beat, uint32_t(top_->strb));
    for (int c = 0; c < 8; c++) {
      uint32_t got = top_->data[c];
      if (got != expected[beat][c]) {
        fail("%s: entry %d cell %d is 0x%08x, expected 0x%08x (count %" PRIu64 ")", pass.name.c_str(), beat, c, got,
             expected[beat][c], pass.counts[beat]);
        break;
      }
    }
  }

  void check_idle(const char* when) {
    if (top_->side_busy || top_->side_done || top_->cnt_ready || top_->cmd_valid || top_->data_valid ||
        top_->product_valid) {
      fail("side not idle %s (busy %d done %d ready %d cmd %d data %d product %d)", when, top_->side_busy,
           top_->side_done, top_->cnt_ready, top_->cmd_valid, top_->data_valid, top_->product_valid);
    }
  }

  void clear_handshakes() {
    top_->cnt_valid = 0;
    top_->cmd_ready = 0;
    top_->data_ready = 0;
    top_->write_done = 0;
    top_->write_err = 0;
  }

  void clear_inputs() {
    clear_handshakes();
    top_->stop = 0;
    top_->table_start = 0;
    top_->side_start = 0;
  }

  void tick() {
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    if (context_->gotFinish()) {
      fail("simulation finished (assertion)");
      std::printf("FAIL log_side (%d errors)\n", g_errors);
      std::exit(1);
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_logup_side> top_;
  std::vector<bb::Ext> inverses_;
  bool montgomery_ = true;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(seed ^ 0x5eed);
  std::printf("log_side seed %" PRIu64 "\n", seed);

  const uint64_t p = bb::kP;
  auto random_element = [&rng]() { return uint32_t(rng() % bb::kP); };
  auto counts_of = [&rng, p](const char* kind) {
    std::vector<uint64_t> counts(kEntries);
    const uint64_t near_max[] = {0xffffffffull, 0xfffffffeull, p - 1, p, p + 1, 2 * p - 1, 2 * p, 1ull << 31};
    for (int i = 0; i < kEntries; i++) {
      uint64_t r = rng();
      if (std::strcmp(kind, "random") == 0) {
        counts[i] = (r >> 8) % 4 == 0 ? 0 : uint32_t(r >> 32);
      } else if (std::strcmp(kind, "small") == 0) {
        counts[i] = (r >> 8) % 3 == 0 ? 0 : (r >> 20) % 5000;
      } else if (std::strcmp(kind, "zero") == 0) {
        counts[i] = 0;
      } else {
        counts[i] = near_max[(r >> 8) % 8];
      }
    }
    return counts;
  };
  Traffic busy_traffic;
  busy_traffic.count_rate = 0.6;
  busy_traffic.cmd_ready = 0.3;
  busy_traffic.data_ready = 0.5;
  busy_traffic.done_delay_min = 10;
  busy_traffic.done_delay_max = 200;
  Traffic slow_w = busy_traffic;
  slow_w.count_rate = 1.0;
  slow_w.data_ready = 0.15;
  slow_w.cmd_ready = 0.1;

  Harness harness(seed);
  harness.reset();

  // Montgomery table
  bb::Ext alpha = {random_element(), random_element(), random_element(), random_element()};
  harness.build(alpha, true);

  // Rate with counts and W keeping up
  {
    Pass pass{"rate", counts_of("random"), 0x1234'5600'0000ull + 0x40};
    Result r = harness.run(pass);
    uint64_t span = r.last_count - r.first_count + kEntryCycles;
    uint64_t beats_span = r.last_beat - r.first_count + 1;
    std::printf("  rate: %d entries taken in %" PRIu64 " cycles (target %" PRIu64 "), last beat %" PRIu64
                " cycles after the first count, %d commands, side_done at cycle %" PRIu64 "\n",
                kEntries, span, kRateTarget, beats_span, r.commands, r.cycles);
    if (!r.finished) fail("rate pass did not finish");
    if (span > kRateTarget) fail("rate: %" PRIu64 " cycles for %d entries, target %" PRIu64, span, kEntries, kRateTarget);
  }

  std::vector<Pass> passes;
  passes.push_back({"random counts, backpressure, base below a page end", counts_of("random"),
                    0x0000'7fff'f000ull - 0x20, busy_traffic});
  passes.push_back({"counts near the maximum, slow W", counts_of("max"), 0x0002'0000'0fe0ull, slow_w});
  passes.push_back({"zero counts", counts_of("zero"), 0x0000'0000'0800ull + 0x1e0, busy_traffic});
  {
    Pass pass{"write error", counts_of("small"), 0x0000'0001'0000ull + 0xa0, busy_traffic};
    pass.err_command = 7;
    passes.push_back(pass);
  }
  for (const Pass& pass : passes) {
    Result r = harness.run(pass);
    std::printf("  %s: %d beats in %d commands, done at cycle %" PRIu64 "\n", pass.name.c_str(), r.beats,
                r.commands, r.cycles);
    if (!r.finished) fail("%s did not finish", pass.name.c_str());
  }

  // Stop in mid-stream, then a pass at once, and another after the stale
  // dones of a stopped pass
  {
    Pass cut{"stop", counts_of("random"), 0x0000'0003'0000ull - 0x60, busy_traffic};
    cut.cut = Cut::kStop;
    cut.cut_cycle = 1500 + rng() % 1000;
    Result r = harness.run(cut);
    std::printf("  stop at cycle %" PRIu64 " after %d beats\n", cut.cut_cycle, r.beats);
    Pass next{"pass in the cycle after a stop", counts_of("small"), 0x0000'0004'0000ull + 0xfe0, busy_traffic};
    r = harness.run(next);
    std::printf("  %s: done at cycle %" PRIu64 "\n", next.name.c_str(), r.cycles);
    if (!r.finished) fail("%s did not finish", next.name.c_str());

    cut.cut_cycle = 300 + rng() % 300;
    cut.stale_dones = true;
    cut.traffic.done_delay_min = 300;
    cut.traffic.done_delay_max = 400;
    r = harness.run(cut);
    std::printf("  stop at cycle %" PRIu64 " after %d beats, its dones ignored\n", cut.cut_cycle, r.beats);
    Pass after{"pass after stale dones", counts_of("random"), 0x0000'0005'0000ull, busy_traffic};
    r = harness.run(after);
    std::printf("  %s: done at cycle %" PRIu64 "\n", after.name.c_str(), r.cycles);
    if (!r.finished) fail("%s did not finish", after.name.c_str());
  }

  // Canonical table for another challenge
  alpha = {random_element(), random_element(), random_element(), random_element()};
  harness.build(alpha, false);
  {
    Pass pass{"canonical, random counts, backpressure", counts_of("random"), 0x0000'0006'0fc0ull, busy_traffic};
    Result r = harness.run(pass);
    std::printf("  %s: done at cycle %" PRIu64 "\n", pass.name.c_str(), r.cycles);
    if (!r.finished) fail("%s did not finish", pass.name.c_str());
    Pass max{"canonical, counts near the maximum", counts_of("max"), 0x0000'0007'0020ull, slow_w};
    r = harness.run(max);
    std::printf("  %s: done at cycle %" PRIu64 "\n", max.name.c_str(), r.cycles);
    if (!r.finished) fail("%s did not finish", max.name.c_str());
  }

  // Reset in mid-stream; the table is rebuilt from the first cycle after it
  {
    Pass cut{"reset", counts_of("random"), 0x0000'0008'0000ull, busy_traffic};
    cut.cut = Cut::kReset;
    cut.cut_cycle = 1000 + rng() % 1000;
    Result r = harness.run(cut);
    std::printf("  reset at cycle %" PRIu64 " after %d beats\n", cut.cut_cycle, r.beats);
    harness.build(alpha, false);
    Pass next{"pass after a reset", counts_of("max"), 0x0000'0009'0000ull - 0x20, busy_traffic};
    r = harness.run(next);
    std::printf("  %s: done at cycle %" PRIu64 "\n", next.name.c_str(), r.cycles);
    if (!r.finished) fail("%s did not finish", next.name.c_str());
  }

  if (g_errors) {
    std::printf("FAIL log_side (%d errors)\n", g_errors);
    return 1;
  }
  std::printf("PASS log_side\n");
  return 0;
}
