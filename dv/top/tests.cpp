// Top-level tests of gw_top, selected with +test=<name>
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <sstream>

#include "harness.h"

using namespace gw;

namespace {

// Plusargs: +name=value, repeatable
struct Args {
  std::multimap<std::string, std::string> values;
  bool has(const std::string& k) const { return values.count(k) > 0; }
  std::string get(const std::string& k, const std::string& def = "") const {
    auto it = values.find(k);
    return it == values.end() ? def : it->second;
  }
  uint64_t num(const std::string& k, uint64_t def) const {
    return has(k) ? std::strtoull(get(k).c_str(), nullptr, 0) : def;
  }
  std::vector<std::string> all(const std::string& k) const {
    std::vector<std::string> out;
    auto range = values.equal_range(k);
    for (auto it = range.first; it != range.second; ++it) out.push_back(it->second);
    return out;
  }
};

Args g_args;

void check_counters(Harness& h, int i = 0);
void set_count(Desc& start, uint32_t count);

int field_arg(int def) {
  const std::string f = g_args.get("field");
  if (f == "babybear") return kBabyBear;
  if (f == "koalabear") return kKoalaBear;
  if (f == "goldilocks") return kGoldilocks;
  return def;
}

int layout_arg(int def) {
  const std::string l = g_args.get("layout");
  if (l == "row") return kRowMajor;
  if (l == "col") return kColMajor;
  return def;
}

bool mont_arg() { return g_args.has("mont"); }

// +r_delay=lo:hi and +b_delay=lo:hi set the R and B delays in cycles,
// +w_ready=p the chance that AWREADY and WREADY are high
Timing timing_arg() {
  Timing t;
  t.fixed = g_args.has("fixed");
  if (g_args.has("r_delay")) std::sscanf(g_args.get("r_delay").c_str(), "%u:%u", &t.min_latency, &t.max_latency);
  if (g_args.has("b_delay")) std::sscanf(g_args.get("b_delay").c_str(), "%u:%u", &t.b_min_latency, &t.b_max_latency);
  if (g_args.has("w_ready")) t.w_ready = std::strtod(g_args.get("w_ready").c_str(), nullptr);
  return t;
}

// Each instance works in its own 256 GiB window of the address space
uint64_t window(int instance) { return (uint64_t{0x10} + 0x40 * instance) << 32; }
constexpr uint64_t kWindowBytes = uint64_t{0x40} << 32;

Stimulus stimulus(Harness& h, int instance) {
  return Stimulus(h.memory, h.rng(), window(instance), window(instance) + kWindowBytes);
}

void bring_up(Harness& h, int i, Stimulus& s, unsigned dring_log2 = 10, unsigned cring_log2 = 4) {
  const uint64_t dring = s.alloc().take(32ull << dring_log2, 32);
  const uint64_t cring = s.alloc().take(32ull << cring_log2, 32);
  h.host(i).configure(dring, dring_log2, cring, cring_log2);
  h.host(i).enable();
}

EntrySpec message(uint64_t length, int64_t offset = -1) {
  EntrySpec e;
  e.length = length;
  e.offset = offset;
  return e;
}

EntrySpec continuation(uint64_t blocks) {
  EntrySpec e;
  e.cont = true;
  e.blocks = blocks;
  return e;
}

BatchSpec spec_of(std::vector<EntrySpec> entries, int layout = kRowMajor, int field = kBabyBear, bool mont = false) {
  BatchSpec spec;
  spec.layout = layout_arg(layout);
  spec.field = field_arg(field);
  spec.montgomery = mont || mont_arg();
  spec.entries = std::move(entries);
  return spec;
}

uint64_t total_rows(const Host& host) {
  uint64_t rows = 0;
  for (const Expected& x : host.expected) rows += x.batch.config.height;
  return rows;
}

// Cycle budget for batches posted but not yet run: every trace beat, with
// room for random stalls
uint64_t budget(const Host& host) {
  uint64_t beats = 0;
  for (const Expected& x : host.expected) {
    beats += uint64_t{x.batch.config.height} * kCells * cell_bytes(x.batch.config.field) / 32 + 300 +
             x.batch.entries.size() * 40;
  }
  // +budget_scale=N stretches it for very slow memory models
  return (4 * beats + 20000) * g_args.num("budget_scale", 1);
}

// Runs the posted batches to completion with one doorbell
void run_posted(Harness& h, int i = 0) {
  Host& host = h.host(i);
  const uint64_t limit = budget(host);
  h.watchdog = h.cycle + limit + 10000;
  host.doorbell();
  host.drain(limit);
}

// Acceptance: random batches of 1 to 200 messages of 0 to 4 KiB. Each
// +batch=min:max:length adds a batch; the default is the full range.
void test_accept(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  std::vector<std::string> batches = g_args.all("batch");
  if (batches.empty()) batches.assign(g_args.num("batches", 2), "1:200:4096");
  const int field = field_arg(kBabyBear);
  const int layout = layout_arg(kRowMajor);
  uint64_t messages = 0;
  for (const std::string& b : batches) {
    unsigned lo = 1, hi = 200;
    unsigned long long length = 4096;
    std::sscanf(b.c_str(), "%u:%u:%llu", &lo, &hi, &length);
    BatchSpec spec = s.random_spec(lo, hi, length, layout, field, mont_arg(), g_args.has("cont") ? 0.2 : 0.0);
    messages += spec.entries.size();
    h.host(0).post(s.build(spec));
    run_posted(h);
  }
  check_counters(h);
  // +reads=N: the run must have reached N reads outstanding
  const size_t reads = h.reader(0).max_outstanding;
  std::printf("at most %zu reads outstanding\n", reads);
  if (g_args.has("reads") && reads < g_args.num("reads", 0)) {
    fail("test setup: reads outstanding never reached the target", g_args.get("batch"), g_args.get("reads"),
         std::to_string(reads));
  }
  // +writes=N: the same for write bursts
  const size_t writes = h.writer(0).max_outstanding;
  std::printf("at most %zu write bursts outstanding\n", writes);
  if (g_args.has("writes") && writes < g_args.num("writes", 0)) {
    fail("test setup: write bursts outstanding never reached the target", g_args.get("batch"),
         g_args.get("writes"), std::to_string(writes));
  }
  h.pass(std::to_string(batches.size()) + " batches, " + std::to_string(messages) + " messages");
}

void test_lengths(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  for (uint64_t n : {0, 55, 56, 63, 64}) h.host(0).post(s.build(spec_of({message(n)})));
  h.host(0).post(s.build(spec_of({message(0), message(55), message(56), message(63), message(64)})));
  run_posted(h);
  check_counters(h);
  h.pass("6 batches");
}

void test_page_cross(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  h.host(0).post(s.build(spec_of({message(100, 4096 - 3), message(64, 4096 - 1), message(700, 4096 - 301),
                                   message(1500, 4096 - 7), message(1, 4096 - 1), message(63, 4096 - 31)})));
  run_posted(h);
  check_counters(h);
  h.pass("1 batch");
}

void test_exact_fill(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  const int layout = layout_arg(kRowMajor);
  // Two blocks in 130 rows, and 16 blocks in 1,040 rows (a multiple of 16)
  BatchSpec small = spec_of({message(55), message(0)}, layout);
  small.height = 130;
  BatchSpec large = spec_of({message(16 * 64 - 9)}, layout);
  large.height = 1040;
  h.host(0).post(s.build(small));
  h.host(0).post(s.build(large));
  run_posted(h);
  check_counters(h);
  h.pass("2 batches");
}

void test_one_pad_row(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  BatchSpec spec = spec_of({message(200), message(10)});
  spec.extra_rows = 1;
  h.host(0).post(s.build(spec));
  run_posted(h);
  check_counters(h);
  h.pass("1 batch");
}

void test_continuation(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  h.host(0).post(s.build(spec_of(
      {message(100), continuation(3), message(0), continuation(1), message(64), continuation(2), message(1000)})));
  run_posted(h);
  check_counters(h);
  h.pass("1 batch");
}

void test_empty(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  BatchSpec empty = spec_of({});
  empty.height = 64;
  h.host(0).post(s.build(empty));
  empty.height = 100;
  h.host(0).post(s.build(empty));
  h.host(0).post(s.build(spec_of({message(33)})));
  run_posted(h);
  check_counters(h);
  h.pass("3 batches");
}

void test_back_to_back(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  h.host(0).post(s.build(spec_of({message(300), message(7)})));
  h.host(0).post(s.build(spec_of({message(64), message(120)})));
  run_posted(h);
  check_counters(h);
  h.pass("2 batches");
}

// A second doorbell lands while the first batch's descriptor line is still
// being read: the fetch must finish its line and the second batch must run
// after the first, both checked in full.
void test_doorbell_in_fetch(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t start = h.cycle;
  host.post(s.build(spec_of({message(55), message(200)})));
  host.doorbell();
  h.run(4);
  host.post(s.build(spec_of({message(64), message(3)})));
  const uint64_t limit = budget(host);
  h.watchdog = h.cycle + limit + 10000;
  host.doorbell();
  if (host.doorbell_cycle - start > 40) {
    fail("test setup: second doorbell too late for the first fetch", "", "within 40 cycles",
         std::to_string(host.doorbell_cycle - start));
  }
  host.drain(limit);
  check_counters(h);
  h.pass("2 batches");
}

// Moves a batch's trace to a fresh 4 KiB aligned region, so that 16-beat
// bursts fall on 512-byte boundaries of the trace
void trace_on_page(Stimulus& s, std::vector<Desc>& descs, BatchConfig& config) {
  const uint64_t bytes = uint64_t{kCells} * cell_bytes(config.field) * config.height;
  config.trace_base = s.alloc().take(bytes, 4096);
  descs[0] = desc_start(config);
}

// Entries of row-major batches whose row 0 has a trace burst accepted on AW
// before the result slot of the entry ahead of them. The digest's W beat then
// queues behind row 0, which the hash core must build first.
struct RowZeroAhead {
  std::vector<std::pair<uint64_t, unsigned>> bursts;  // address and beats, in AW order

  void watch(WriteSlave& writer) {
    writer.watch_aw = [this](const Burst& b, uint64_t) { bursts.push_back({b.addr, b.len + 1}); };
  }
  size_t first_aw(uint64_t begin, uint64_t end) const {
    for (size_t k = 0; k < bursts.size(); k++) {
      if (bursts[k].first < end && begin < bursts[k].first + 32ull * bursts[k].second) return k;
    }
    return bursts.size();
  }
  unsigned count(const Batch& b) const {
    const uint64_t row_bytes = uint64_t{kCells} * cell_bytes(b.config.field);
    unsigned joins = 0;
    for (size_t m = 1; m < b.entries.size(); m++) {
      const uint64_t row0 = b.config.trace_base + b.entries[m].first_block * kBlockRows * row_bytes;
      const uint64_t slot = b.config.result_base + 32ull * (m - 1);
      joins += first_aw(row0, row0 + row_bytes) < first_aw(slot, slot + 32);
    }
    return joins;
  }
};

// Back-to-back short messages and continuations right after messages, in
// row-major layout, with B slow enough that 32 write bursts stay outstanding,
// so row 0 of an entry goes out on AW before the digest of the entry ahead.
void test_digest_wait(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const int field = field_arg(kBabyBear);
  RowZeroAhead ahead;
  ahead.watch(h.writer(0));

  std::vector<std::vector<EntrySpec>> batches = {
      {message(55), message(55)},
      {message(55), message(55), message(0), message(55), message(56), message(63), message(55), message(64),
       message(119), message(55), continuation(1), message(55), continuation(2), message(55), message(20),
       continuation(1), message(55), message(55)},
      {message(55), continuation(1), continuation(1), message(55), message(1), message(55)},
  };
  // Heights: an exact fill, a tail of two padding rows, and 40 padding rows
  const int64_t extra[] = {0, 2, 40};
  for (size_t k = 0; k < batches.size(); k++) {
    BatchSpec spec = spec_of(batches[k], kRowMajor, field);
    spec.layout = kRowMajor;
    spec.extra_rows = extra[k];
    BatchConfig config;
    std::vector<Desc> descs = s.build(spec, &config);
    trace_on_page(s, descs, config);
    host.post(descs);
  }
  const size_t first = host.done.size();
  run_posted(h);
  h.writer(0).watch_aw = nullptr;

  unsigned total = 0;
  for (size_t k = first; k < host.done.size(); k++) {
    const Batch& b = host.done[k].batch;
    if (b.status != kStatusOk) fail("batch ended with an error", host.done[k].stimulus, "status 0", b.describe());
    const unsigned n = ahead.count(b);
    std::printf("batch %zu: %u entries have row 0 on AW before the digest ahead of them\n", k, n);
    total += n;
  }
  const size_t outstanding = h.writer(0).max_outstanding;
  std::printf("at most %zu write bursts outstanding\n", outstanding);
  if (outstanding < 32) fail("test setup: 32 write bursts never outstanding", "", "32", std::to_string(outstanding));
  if (total == 0) fail("test setup: no row 0 went out on AW before the digest ahead of it", "", "at least 1", "0");
  check_counters(h);
  h.pass(std::to_string(batches.size()) + " batches, " + std::to_string(total) + " joining bursts, " +
         std::to_string(outstanding) + " bursts outstanding");
}

// Long and short messages interleaved at odd byte offsets, in batches of
// more than eight entries queued behind one doorbell, so that the run pass
// reads descriptor lines while message beats wait for a stalled consumer.
// The test arguments slow W and B and spread the R delays.
void test_desc_interleave(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  auto odd = [&s] { return static_cast<int64_t>(2 * s.random(0, 2047) + 1); };
  auto long_message = [&] { return message(s.random(3900, 4200), odd()); };
  auto short_message = [&] { return message(s.random(0, 100), odd()); };

  // L marks a long message, S a short one
  const char* patterns[] = {"LSSSSSSSLSSSSSSSSSSS", "SSSLSSSSSSSSSSSSSSSSSSSSS", "SSSSSSSSSSSSSSSSSS"};
  uint64_t messages = 0, longs = 0;
  for (const char* pattern : patterns) {
    std::vector<EntrySpec> entries;
    for (const char* p = pattern; *p; p++) entries.push_back(*p == 'L' ? long_message() : short_message());
    longs += std::count(pattern, pattern + std::strlen(pattern), 'L');
    messages += entries.size();
    host.post(s.build(spec_of(entries)));
  }
  // Descriptor reads that fall between two message reads of one batch. The
  // message bytes read so far wait in the read buffer for the hash, which
  // runs at one block per 3,185 trace beats.
  const uint64_t ring = host.rings.dring_base;
  const uint64_t ring_end = ring + 32ull * host.rings.dring_size();
  const uint64_t cring = host.rings.cring_base;
  const uint64_t cring_end = cring + 32ull * host.rings.cring_size();
  bool message_read = false;
  unsigned pending = 0, between = 0;
  h.reader(0).watch_ar = [&](const Burst& b, uint64_t) {
    if (b.addr >= ring && b.addr < ring_end) {
      pending += message_read;
    } else {
      message_read = true;
      between += pending;
      pending = 0;
    }
  };
  h.writer(0).watch_aw = [&](const Burst& b, uint64_t) {
    if (b.addr >= cring && b.addr < cring_end) {
      message_read = false;
      pending = 0;
    }
  };
  const size_t first = host.done.size();
  run_posted(h);
  h.reader(0).watch_ar = nullptr;
  h.writer(0).watch_aw = nullptr;
  for (size_t k = first; k < host.done.size(); k++) {
    if (host.done[k].batch.status != kStatusOk) {
      fail("batch ended with an error", host.done[k].stimulus, "status 0", host.done[k].batch.describe());
    }
  }
  if (between < std::size(patterns)) {
    fail("test setup: descriptor reads between message reads", "", "one a batch at least", std::to_string(between));
  }
  check_counters(h);
  h.pass(std::to_string(std::size(patterns)) + " batches, " + std::to_string(messages) + " messages, " +
         std::to_string(longs) + " of about 4 KiB, " + std::to_string(between) +
         " descriptor reads between message reads");
}

// Latency: one 55-byte message in a 128-row batch, the first batch after
// reset, fixed 64-cycle memory and the doorbell as early as the registers
// allow
void test_latency(Harness& h) {
  Stimulus s = stimulus(h, 0);
  BatchSpec spec = spec_of({message(55)}, kRowMajor);
  spec.height = 128;
  // Stimulus is prepared before reset ends, the registers are written right after
  const uint64_t dring = s.alloc().take(32 << 4, 32);
  const uint64_t cring = s.alloc().take(32 << 4, 32);
  const std::vector<Desc> descs = s.build(spec);
  h.reset_all(8);
  Host& host = h.host(0);
  host.configure(dring, 4, cring, 4);
  host.enable();
  host.post(descs);
  const Batch& batch = host.expected.front().batch;
  const unsigned cb = cell_bytes(batch.config.field);
  const uint64_t beats = uint64_t{batch.config.height} * kCells * cb / 32 + kTableEntries * cb / 32 +
                         batch.entries.size() + 1;
  run_posted(h);
  const Expected& x = host.done.back();
  const uint64_t latency = x.record_cycle - host.doorbell_cycle;
  const uint64_t bound = beats + 300;
  std::printf("latency: doorbell at cycle %llu, completion record W at cycle %llu: %llu cycles, bound %llu "
              "(%llu write beats + 300)\n",
              static_cast<unsigned long long>(host.doorbell_cycle), static_cast<unsigned long long>(x.record_cycle),
              static_cast<unsigned long long>(latency), static_cast<unsigned long long>(bound),
              static_cast<unsigned long long>(beats));
  if (latency > bound) {
    fail("latency over the bound", x.stimulus, "at most " + std::to_string(bound) + " cycles",
         std::to_string(latency) + " cycles");
  }
  h.pass("latency " + std::to_string(latency) + " of " + std::to_string(bound));
}

// Register accesses in the first cycle after reset, and a write and a read
// issued in the same cycle
void test_first_cycle(Harness& h) {
  const uint64_t released = h.cycle;
  AxilMaster::Result r = h.access(0, {true, false, kRegDringBaseLo, 0x12345660, 0xf, 0});
  if (r.aw_cycle != released) {
    fail("register write not accepted in the first cycle after reset", "write DRING_BASE_LO",
         "AW handshake at cycle " + std::to_string(released), "cycle " + std::to_string(r.aw_cycle));
  }
  uint32_t v = h.read_reg(0, kRegDringBaseLo);
  if (v != 0x12345660) fail("DRING_BASE_LO read back", "", hex(0x12345660), hex(v));

  // Second reset, then a read in the first cycle
  h.reset(0, 5);
  const uint64_t released2 = h.cycle;
  r = h.access(0, {false, true, 0, 0, 0xf, kRegId});
  if (r.ar_cycle != released2) {
    fail("register read not accepted in the first cycle after reset", "read ID",
         "AR handshake at cycle " + std::to_string(released2), "cycle " + std::to_string(r.ar_cycle));
  }
  if (r.rdata != 0x67571000u) fail("ID register", "", hex(0x67571000u), hex(r.rdata));
  v = h.read_reg(0, kRegDringBaseLo);
  if (v != 0) fail("DRING_BASE_LO after reset", "", "0", hex(v));

  // Write and read of one register in the same cycle
  r = h.access(0, {true, true, kRegIrqEnable, 5, 0xf, kRegIrqEnable});
  if (r.rdata != 5) fail("read issued with a write in the same cycle", "write IRQ_ENABLE 5 and read it", "5", hex(r.rdata));

  // A doorbell in the first cycle after a third reset
  Stimulus s = stimulus(h, 0);
  const uint64_t dring = s.alloc().take(32 << 4, 32);
  const uint64_t cring = s.alloc().take(32 << 4, 32);
  BatchSpec spec = spec_of({message(10)});
  const std::vector<Desc> descs = s.build(spec);
  h.reset(0, 5);
  Host& host = h.host(0);
  host.configure(dring, 4, cring, 4);
  host.enable();
  host.post(descs);
  run_posted(h);
  h.pass("first-cycle accesses");
}

// Reset in mid-traffic with the memory port reset alongside, then a good
// batch
void test_reset_mid(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  host.post(s.build(spec_of({message(3000), message(2000)})));
  host.doorbell();
  const uint64_t at = g_args.num("reset_beats", 3000);
  // +traffic also waits for a read and a write burst outstanding together
  const bool traffic = g_args.has("traffic");
  h.run_until([&] {
    return h.writer(0).beats >= at && (!traffic || (h.reader(0).outstanding() && h.writer(0).outstanding()));
  }, 200000, std::to_string(at) + " W beats" + (traffic ? " with reads and writes outstanding" : ""));
  std::printf("reset at cycle %llu with %zu writes and %zu reads outstanding\n",
              static_cast<unsigned long long>(h.cycle), h.writer(0).outstanding(), h.reader(0).outstanding());
  h.reset(0, 10);
  bring_up(h, 0, s);
  host.post(s.build(spec_of({message(500), message(55)})));
  run_posted(h);
  check_counters(h);
  h.pass("batch after reset");
}

// Error paths

// Checks ERR_LOG and ERR_ADDR after a batch that ended with an error, then
// clears them
void check_err_log(Harness& h, int i, const Expected& x) {
  const Batch& b = x.batch;
  const uint32_t log = h.read_reg(i, kRegErrLog);
  const uint32_t want = b.status | uint32_t{b.reason} << 8 | 1u << 16;
  if (log != want) fail("ERR_LOG after " + b.describe(), x.stimulus, hex(want), hex(log));
  if (b.record_care[5]) {
    const uint64_t addr = h.read_reg(i, kRegErrAddrLo) | uint64_t{h.read_reg(i, kRegErrAddrHi)} << 32;
    const uint64_t want_addr = b.record[5] | uint64_t{b.record[6]} << 32;
    if (addr != want_addr) fail("ERR_ADDR after " + b.describe(), x.stimulus, hex(want_addr), hex(addr));
  }
  h.write_reg(i, kRegErrLog, 0);
  const uint32_t cleared = h.read_reg(i, kRegErrLog);
  if (cleared != 0) fail("ERR_LOG not cleared by a write", "", "0", hex(cleared));
}

// Posts one batch, runs it and checks the error log when it failed
const Expected& run_one(Harness& h, Stimulus& s, const std::vector<Desc>& descs, const Injection& injection = {},
                        int i = 0) {
  Host& host = h.host(i);
  host.post(descs, injection);
  run_posted(h, i);
  const Expected& x = host.done.back();
  if (x.batch.status != kStatusOk) check_err_log(h, i, x);
  (void)s;
  return x;
}

// Batch shapes: one message of each +blocks count, padded by each +extras
// row count, so the last tile meets every row count mod 16 with and without
// padding-only tiles. Batches go +per_doorbell (8) to a doorbell.
std::vector<uint64_t> list_arg(const std::string& key, const std::string& def) {
  std::vector<uint64_t> out;
  std::istringstream list(g_args.get(key, def));
  for (std::string item; std::getline(list, item, ',');) out.push_back(std::stoull(item));
  return out;
}

void test_shapes(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const std::vector<uint64_t> blocks = list_arg("blocks", "0,1,2,3,4");
  const std::vector<uint64_t> extras = list_arg("extras", "0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,31,47");
  unsigned batches = 0, queued = 0;
  for (uint64_t n : blocks) {
    for (uint64_t extra : extras) {
      BatchSpec spec = spec_of({}, kColMajor);
      if (n > 0) spec.entries.push_back(message(64 * n - 9 - s.random(0, 54)));
      spec.height = static_cast<int64_t>(std::max<uint64_t>(kMinHeight, n * kBlockRows + extra));
      host.post(s.build(spec));
      batches++;
      if (++queued == g_args.num("per_doorbell", 8)) {
        run_posted(h);
        queued = 0;
      }
    }
  }
  if (queued > 0) run_posted(h);
  check_counters(h);
  h.pass(std::to_string(batches) + " batch shapes");
}

void expect_status(const Expected& x, uint8_t status, uint8_t reason = 0) {
  if (x.batch.status != status || x.batch.reason != reason) {
    fail("test setup: the model does not predict the intended outcome", x.stimulus,
         "status " + std::to_string(status) + " reason " + std::to_string(reason), x.batch.describe());
  }
}

// Counters and status once the instance is idle
void check_counters(Harness& h, int i) {
  const Host& host = h.host(i);
  uint32_t batches = 0, errors = 0, blocks = 0;
  for (const Expected& x : host.done) {
    batches++;
    errors += x.batch.status != kStatusOk;
    blocks += x.batch.record[2] / kBlockRows;
  }
  const std::pair<uint32_t, uint32_t> checks[] = {{kRegCntBatches, batches},
                                                  {kRegCntErrors, errors},
                                                  {kRegCntBeats, static_cast<uint32_t>(h.writer(i).beats)}};
  const char* names[] = {"CNT_BATCHES", "CNT_ERRORS", "CNT_BEATS"};
  for (int k = 0; k < 3; k++) {
    const uint32_t v = h.read_reg(i, checks[k].first);
    if (v != checks[k].second) fail(std::string(names[k]) + " at the end of the test", "", std::to_string(checks[k].second), std::to_string(v));
  }
  if (errors == 0) {
    const uint32_t v = h.read_reg(i, kRegCntBlocks);
    if (v != blocks) fail("CNT_BLOCKS at the end of the test", "", std::to_string(blocks), std::to_string(v));
  }
  const uint32_t status = h.read_reg(i, kRegStatus);
  if (status & 1) fail("STATUS.BUSY with nothing to do", "", "0", hex(status));
}

// Error response on the first B whose burst the predicate picks
void inject_b(Harness& h, int i, uint8_t resp, std::function<bool(const Burst&)> pick) {
  auto used = std::make_shared<bool>(false);
  h.writer(i).bresp = [used, resp, pick](const Burst& b) -> uint8_t {
    if (*used || !pick(b)) return 0;
    *used = true;
    return resp;
  };
}

// A read error on a message beat in the middle of a block, then on a
// chaining state, each followed by a good batch
void test_read_error(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  std::vector<Desc> bad = s.build(spec_of({message(20), message(300)}));
  const uint64_t addr = bad[2][4] | uint64_t{bad[2][5] & 0xffff} << 32;
  h.memory.read_faults[(addr + 150) & ~uint64_t{31}] = {2, -1};
  expect_status(run_one(h, s, bad), kStatusReadError);
  run_one(h, s, s.build(spec_of({message(100), message(64)})));

  std::vector<Desc> chain = s.build(spec_of({message(10), continuation(2)}));
  const uint64_t chain_addr = chain[2][6] | uint64_t{chain[2][7] & 0xffff} << 32;
  h.memory.read_faults[chain_addr] = {3, -1};
  expect_status(run_one(h, s, chain), kStatusReadError);
  run_one(h, s, s.build(spec_of({message(5)})));
  check_counters(h);
  h.pass("read errors");
}

// Error B on a trace burst and on a table burst, each followed by a good batch
void test_write_error(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  Injection error;
  error.write_error = true;

  auto count = std::make_shared<int>(0);
  inject_b(h, 0, 2, [count](const Burst&) { return ++*count == 5; });
  expect_status(run_one(h, s, s.build(spec_of({message(500)})), error), kStatusWriteError);
  h.writer(0).bresp = nullptr;
  run_one(h, s, s.build(spec_of({message(70)})));

  BatchConfig config;
  std::vector<Desc> descs = s.build(spec_of({message(90), message(3)}), &config);
  const uint64_t table = config.mult_base;
  inject_b(h, 0, 3, [table](const Burst& b) { return b.addr >= table && b.addr < table + 4 * kTableEntries; });
  expect_status(run_one(h, s, descs, error), kStatusWriteError);
  h.writer(0).bresp = nullptr;
  run_one(h, s, s.build(spec_of({message(64)})));
  (void)host;
  check_counters(h);
  h.pass("write errors");
}

// Malformed batches and the skip to the next batch. Each case is a bad batch
// followed by a good one.
void test_malformed(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    const char* name;
    std::function<std::vector<Desc>()> build;
    uint8_t status, reason;
  };
  auto start_edit = [&s](std::function<void(BatchConfig&)> edit) {
    BatchConfig c;
    std::vector<Desc> d = s.build(spec_of({message(40)}), &c);
    edit(c);
    d[0] = desc_start(c);
    return d;
  };
  const std::vector<Case> cases = {
      {"Goldilocks with Montgomery",
       [&] { return start_edit([](BatchConfig& c) { c.field = kGoldilocks; c.montgomery = true; }); },
       kStatusMalformed, kMalFieldEncoding},
      {"reserved bit in a message",
       [&] {
         std::vector<Desc> d = s.build(spec_of({message(8), message(9)}));
         d[2][1] = 0x100;
         return d;
       },
       kStatusMalformed, kMalReserved},
      {"count one short",
       [&] {
         std::vector<Desc> d = s.build(spec_of({message(8), message(9)}));
         d[0][0] -= 1u << 16;
         return d;
       },
       kStatusMalformed, kMalCount},
      {"count one long",
       [&] {
         std::vector<Desc> d = s.build(spec_of({message(8), message(9)}));
         d[0][0] += 1u << 16;
         return d;
       },
       kStatusMalformed, kMalCount},
      {"trace base not 64-byte aligned", [&] { return start_edit([](BatchConfig& c) { c.trace_base += 32; }); },
       kStatusMalformed, kMalAlign},
      {"chaining state not 32-byte aligned",
       [&] {
         std::vector<Desc> d = s.build(spec_of({message(8), continuation(1)}));
         d[2][6] += 8;
         return d;
       },
       kStatusMalformed, kMalAlign},
      {"message of 2^32 + 1 bytes",
       [&] {
         std::vector<Desc> d = s.build(spec_of({message(8), message(9)}));
         d[2][2] = 1;
         d[2][3] = 1;
         return d;
       },
       kStatusMalformed, kMalLength},
      {"continuation of 0 blocks",
       [&] {
         std::vector<Desc> d = s.build(spec_of({message(8), continuation(1)}));
         d[2][2] = 0;
         return d;
       },
       kStatusMalformed, kMalLength},
      {"continuation of 2^26 + 1 blocks",
       [&] {
         std::vector<Desc> d = s.build(spec_of({message(8), continuation(1)}));
         d[2][2] = (1u << 26) + 1;
         return d;
       },
       kStatusMalformed, kMalLength},
      {"height below 64", [&] { return start_edit([](BatchConfig& c) { c.height = 63; }); }, kStatusMalformed,
       kMalHeight},
      {"overflow", [&] { return start_edit([](BatchConfig& c) { c.height = 64; }); }, kStatusOverflow, 0},
      {"chaining state in the result region",
       [&] {
         BatchConfig c;
         std::vector<Desc> d = s.build(spec_of({message(8), continuation(1)}), &c);
         d[2][6] = static_cast<uint32_t>(c.result_base);
         d[2][7] = static_cast<uint32_t>(c.result_base >> 32) & 0xffff;
         return d;
       },
       kStatusMalformed, kMalChainRegion},
      {"column stride too short",
       [&] { return start_edit([](BatchConfig& c) { c.layout = kColMajor; c.stride = 64; }); }, kStatusMalformed,
       kMalStride},
  };
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    std::vector<Desc> descs = c.build();
    const std::vector<Desc> good = s.build(spec_of({message(30)}));
    descs.insert(descs.end(), good.begin(), good.end());
    host.post(descs);
    run_posted(h);
    const Expected& bad = host.done[host.done.size() - 2];
    expect_status(bad, c.status, c.reason);
    check_err_log(h, 0, bad);
    if (host.done.back().batch.status != kStatusOk) fail("good batch after a malformed one", host.done.back().stimulus);
  }
  check_counters(h);
  h.pass(std::to_string(cases.size()) + " malformed cases");
}

// Descriptors with two faults, a count fault from their place in the batch
// and a lower one of their own fields, which is the one reported. The
// search after each case may stop at the misplaced descriptor, so the model
// may expect more than one failed record before the good batch.
void test_malformed_rank(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    const char* name;
    size_t index;
    std::function<void(Desc&)> edit;
    uint8_t reason;
  };
  const std::vector<Case> cases = {
      {"batch-start at offset 2 with a reserved bit", 2,
       [](Desc& w) {
         w = Desc{};
         w[0] = kDescStart | 1u << 9 | 3u << 16;
         w[1] = 128;
       },
       kMalReserved},
      {"batch-start at offset 2 with a height of 10", 2,
       [](Desc& w) {
         w = Desc{};
         w[0] = kDescStart | 3u << 16;
         w[1] = 10;
       },
       kMalHeight},
      {"batch-end at offset 1 with a reserved bit", 1,
       [](Desc& w) {
         w = desc_end(false);
         w[5] = 0x100;
       },
       kMalReserved},
      {"message with a reserved bit in place of the batch-end", 4,
       [](Desc& w) {
         w = desc_message(0x1000, 9);
         w[6] = 1;
       },
       kMalReserved},
      {"message of 2^32 + 7 bytes in place of the batch-end", 4,
       [](Desc& w) {
         w = desc_message(0x1000, 7);
         w[3] = 1;
       },
       kMalLength},
      {"continuation with an unaligned chaining state in place of the batch-end", 4,
       [](Desc& w) { w = desc_continue(0x1000, 1, 0x2010); }, kMalAlign},
  };
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    std::vector<Desc> descs = s.build(spec_of({message(8), message(9), message(10)}));
    c.edit(descs[c.index]);
    const std::vector<Desc> good = s.build(spec_of({message(30)}));
    descs.insert(descs.end(), good.begin(), good.end());
    const size_t done_before = host.done.size();
    host.post(descs);
    const Expected bad = host.expected.front();
    expect_status(bad, kStatusMalformed, c.reason);
    if (bad.batch.offset != c.index) {
      fail("test setup: the model reports another offset", bad.stimulus, std::to_string(c.index),
           std::to_string(bad.batch.offset));
    }
    run_posted(h);
    check_err_log(h, 0, host.done[done_before]);
    if (host.done.back().batch.status != kStatusOk) fail("good batch after the case", host.done.back().stimulus);
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after the case", bad.stimulus, hex(host.model_rings.dring_head), hex(head));
    }
  }
  check_counters(h);
  h.pass(std::to_string(cases.size()) + " cases");
}

// An unreadable batch-start: read once and then twice
void test_start_error(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  h.memory.read_faults[host.rings.desc_addr(host.rings.dring_tail)] = {2, 1};
  std::vector<Desc> descs = s.build(spec_of({message(12)}));
  const std::vector<Desc> good = s.build(spec_of({message(30)}));
  descs.insert(descs.end(), good.begin(), good.end());
  host.post(descs);
  run_posted(h);
  expect_status(host.done[host.done.size() - 2], kStatusReadError);
  check_err_log(h, 0, host.done[host.done.size() - 2]);

  // Twice: the ring halts, and the host restarts it at the same descriptor
  const uint32_t start = host.rings.dring_tail;
  const uint64_t addr = host.rings.desc_addr(start);
  h.memory.read_faults[addr] = {3, -1};
  host.post(s.build(spec_of({message(12)})));
  h.watchdog = h.cycle + 200000;
  host.doorbell();
  host.drain(100000);
  const Expected& x = host.done.back();
  expect_status(x, kStatusReadError);
  h.run_until([&] { return (h.read_reg(0, kRegStatus) & 2) != 0; }, 20000, "STATUS.HALTED");
  if ((h.read_reg(0, kRegIrqStatus) & 4) == 0) fail("IRQ_STATUS.HALT after the ring halted", x.stimulus, "HALT set", "clear");
  check_err_log(h, 0, x);
  h.memory.read_faults.erase(addr);
  h.write_reg(0, kRegDringHead, start);
  host.model_rings.dring_head = start;
  host.restart();
  host.drain(100000);
  if (host.done.back().batch.status != kStatusOk) fail("batch after restart", host.done.back().stimulus);
  h.pass("batch-start read errors");
}

// Abort with 32 write bursts outstanding, then a batch in another field
void test_abort(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  Injection abort;
  abort.abort = true;
  host.post(s.build(spec_of({message(2000), message(300)})), abort);
  bool hold = true;
  h.writer(0).hold_b = [&hold] { return hold; };
  h.watchdog = h.cycle + 400000;
  host.doorbell();
  h.run_until([&] { return h.writer(0).outstanding() >= 32; }, 100000, "32 write bursts outstanding");
  h.write_reg(0, kRegCtrl, kCtrlEnable | kCtrlAbort);
  h.run(200);
  hold = false;
  host.drain(200000);
  expect_status(host.done.back(), kStatusAborted);
  check_err_log(h, 0, host.done.back());
  h.writer(0).hold_b = nullptr;

  run_one(h, s, s.build(spec_of({message(100), message(7)}, kRowMajor, kKoalaBear, true)));
  run_one(h, s, s.build(spec_of({message(64)}, kRowMajor, kGoldilocks)));
  check_counters(h);
  h.pass("abort with " + std::to_string(h.writer(0).max_outstanding) + " bursts outstanding");
}

// Error B on the completion record: the ring halts, and after a restart the
// same batch runs again
void test_record_error(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  Injection record_error;
  record_error.record_write_error = true;
  host.post(s.build(spec_of({message(80)})), record_error);
  const uint64_t record = host.expected.front().batch.record_addr;
  inject_b(h, 0, 2, [record](const Burst& b) { return b.addr == record; });
  h.watchdog = h.cycle + 200000;
  host.doorbell();
  h.run_until([&] { return host.record_errors == 1; }, 100000, "the completion record B");
  h.run_until([&] { return (h.read_reg(0, kRegStatus) & 2) != 0; }, 20000, "STATUS.HALTED");
  const uint32_t log = h.read_reg(0, kRegErrLog);
  if (log != (kStatusRecordWriteError | 1u << 16)) fail("ERR_LOG after a completion write error", "", hex(kStatusRecordWriteError | 1u << 16), hex(log));
  const uint64_t addr = h.read_reg(0, kRegErrAddrLo) | uint64_t{h.read_reg(0, kRegErrAddrHi)} << 32;
  if (addr != record) fail("ERR_ADDR after a completion write error", "", hex(record), hex(addr));
  const uint32_t tail = h.read_reg(0, kRegCringTail);
  if (tail != 0) fail("CRING_TAIL moved after a completion write error", "", "0", hex(tail));
  const uint32_t irq = h.read_reg(0, kRegIrqStatus);
  if ((irq & 6) != 6) fail("IRQ_STATUS after a completion write error", "", "ERROR and HALT", hex(irq));
  h.write_reg(0, kRegIrqStatus, 7);
  h.write_reg(0, kRegErrLog, 0);
  h.writer(0).bresp = nullptr;
  host.restart();
  host.drain(100000);
  run_one(h, s, s.build(spec_of({message(10)})));
  h.pass("completion write error and restart");
}

// Completion ring of two slots and a host that consumes one record at a time,
// slowly
void test_cring_full(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s, 10, 1);
  Host& host = h.host(0);
  // Short batches of about 3,500 beats, so both slots fill between polls
  for (int i = 0; i < 6; i++) {
    BatchSpec spec = spec_of({message(static_cast<uint64_t>(i) * 9)});
    spec.height = 70;
    host.post(s.build(spec));
  }
  host.consume_limit = 1;
  host.poll_interval = 20000;
  const uint64_t limit = budget(host) + 6 * host.poll_interval;
  h.watchdog = h.cycle + limit + 10000;
  host.doorbell();
  const uint64_t end = h.cycle + limit;
  const uint32_t mask = 2 * host.rings.cring_size() - 1;
  unsigned full = 0;
  while (!host.idle()) {
    if (h.cycle > end) fail("batches not completed through a 2-slot completion ring", host.expected.front().stimulus);
    h.run(host.poll_interval);
    const uint32_t used = (h.read_reg(0, kRegCringTail) - host.rings.cring_head) & mask;
    full += used == host.rings.cring_size();
    host.service();
  }
  host.drain(limit);
  if (full == 0) fail("test setup: the completion ring was never seen full", "6 batches, one record consumed per poll");
  check_counters(h);
  h.pass("6 batches through a 2-slot completion ring, seen full at " + std::to_string(full) + " polls");
}

// Malformed edits for the random error rounds. Each breaks one descriptor of
// a batch of at least one entry; the model decides the outcome.
void malformed_edit(Stimulus& s, std::vector<Desc>& d, unsigned rings_size) {
  const uint32_t n = static_cast<uint32_t>(d.size());
  const uint32_t k = static_cast<uint32_t>(s.random(1, n - 2));
  switch (s.random(0, 8)) {
    case 0:
      // Not a batch-start at the ring head
      d[0][0] = (d[0][0] & ~15u) | kDescMessage;
      break;
    case 1:
      d[k][0] &= ~15u;
      break;
    case 2:
      set_count(d[0], n - 1);
      break;
    case 3:
      set_count(d[0], rings_size + 1 + static_cast<uint32_t>(s.random(0, 100)));
      break;
    case 4:
      d[0][1] = (d[0][1] & ~0x7fffffu) | static_cast<uint32_t>(s.random(0, kMinHeight - 1));
      break;
    case 5:
      // A batch-end inside the batch, with a reserved bit that outranks the
      // count fault
      d[k] = desc_end(false);
      d[k][3] = 1u << s.random(0, 31);
      break;
    case 6:
      // A message over 2^32 bytes, or a continuation of no blocks
      if ((d[k][0] & 15) == kDescContinue) {
        d[k][2] = 0;
      } else {
        d[k][2] = 1 + static_cast<uint32_t>(s.random(0, 1000));
        d[k][3] = 1;
      }
      break;
    case 7:
      // Column-major with a stride below height times the cell bytes
      d[0][0] |= 1u << 4;
      d[0][2] = 64;
      break;
    default:
      d[n - 1][0] = (d[n - 1][0] & ~15u) | kDescMessage;
      break;
  }
}

// Random errors between good batches. +kinds=a,b,... picks the kinds that
// the rounds rotate through (default 0 to 4):
//   0  read error on a random message or continuation data beat
//   1  write error on a random B of the trace, results or table
//   2  abort after a random number of W beats
//   3  reserved bit in a random entry
//   4  none
//   5  read error on a random descriptor beat in the check pass, once
//   6  read error on an entry's descriptor beat in the run pass, once
//   7  read error on a random descriptor beat on every read, so the ring
//      halts; the host restarts it at the batch, which then runs clean
//   8  rows over the height at a random entry
//   9  a random malformed descriptor
//  10  read error on a continuation's chaining state
// Every completion record is compared in full, and DRING_HEAD once the
// instance is idle. +entries=N sets the most entries of a failing batch
// (default 6) and +dring_log2=k the descriptor ring size (default 10).
void test_errors_random(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s, static_cast<unsigned>(g_args.num("dring_log2", 10)));
  Host& host = h.host(0);
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 8));
  std::vector<unsigned> kind_list = {0, 1, 2, 3, 4};
  if (g_args.has("kinds")) {
    kind_list.clear();
    std::istringstream list(g_args.get("kinds"));
    for (std::string item; std::getline(list, item, ',');) kind_list.push_back(std::stoul(item));
  }
  constexpr unsigned kKinds = 11;
  unsigned kinds[kKinds] = {};
  for (unsigned round = 0; round < rounds; round++) {
    const unsigned kind = kind_list[round % kind_list.size()];
    if (kind >= kKinds) fail("unknown error kind " + std::to_string(kind));
    BatchSpec spec = s.random_spec(1, static_cast<int>(g_args.num("entries", 6)), 600, layout_arg(kRowMajor),
                                   field_arg(kBabyBear), mont_arg(), 0.2);
    if (kind == 6 || kind == 10) {
      // Room for an entry to fail, and a continuation for its chaining state
      while (spec.entries.size() < 2) spec.entries.push_back(message(s.random(0, 300)));
      if (kind == 10) spec.entries[s.random(0, spec.entries.size() - 1)] = continuation(s.random(1, 4));
    }
    BatchConfig config;
    std::vector<Desc> descs = s.build(spec, &config);
    const uint32_t start = host.rings.dring_tail;
    const uint32_t n = static_cast<uint32_t>(descs.size());
    Injection injection;
    kinds[kind]++;
    h.writer(0).bresp = nullptr;
    switch (kind) {
      case 0: {
        const unsigned e = s.random(1, spec.entries.size());
        const uint64_t addr = descs[e][4] | uint64_t{descs[e][5] & 0xffff} << 32;
        const uint64_t bytes = spec.entries[e - 1].cont ? 64 * spec.entries[e - 1].blocks : spec.entries[e - 1].length;
        if (bytes == 0) break;
        h.memory.read_faults[(addr + s.random(0, bytes - 1)) & ~uint64_t{31}] = {static_cast<uint8_t>(s.random(2, 3)), -1};
        break;
      }
      case 1: {
        injection.write_error = true;
        const uint64_t count = s.random(1, 40);
        auto seen = std::make_shared<uint64_t>(0);
        const uint64_t record_ring = host.rings.cring_base;
        inject_b(h, 0, static_cast<uint8_t>(s.random(2, 3)), [seen, count, record_ring](const Burst& b) {
          return b.addr < record_ring || b.addr >= record_ring + 32 * 16 ? ++*seen == count : false;
        });
        break;
      }
      case 2:
        injection.abort = true;
        break;
      case 3:
        descs[s.random(1, spec.entries.size())][1] = 1;
        break;
      case 5:
        h.memory.read_faults[host.rings.desc_addr(start + static_cast<uint32_t>(s.random(0, n - 1)))] = {
            static_cast<uint8_t>(s.random(2, 3)), 1};
        break;
      case 6:
        h.memory.read_faults[host.rings.desc_addr(start + static_cast<uint32_t>(s.random(1, n - 2)))] = {
            static_cast<uint8_t>(s.random(2, 3)), 1, 1};
        break;
      case 7:
        h.memory.read_faults[host.rings.desc_addr(start + static_cast<uint32_t>(s.random(0, n - 1)))] = {
            static_cast<uint8_t>(s.random(2, 3)), -1};
        break;
      case 8: {
        // The height lies between the rows before entry k and the rows with it
        const uint32_t k = static_cast<uint32_t>(s.random(1, spec.entries.size()));
        uint64_t before = 0;
        for (uint32_t m = 0; m + 1 < k; m++) {
          const EntrySpec& e = spec.entries[m];
          before += kBlockRows * (e.cont ? e.blocks : (e.length + 72) / 64);
        }
        const EntrySpec& e = spec.entries[k - 1];
        const uint64_t with = before + kBlockRows * (e.cont ? e.blocks : (e.length + 72) / 64);
        config.height = static_cast<uint32_t>(s.random(std::max<uint64_t>(kMinHeight, before), with - 1));
        descs[0] = desc_start(config);
        break;
      }
      case 9:
        malformed_edit(s, descs, host.rings.dring_size());
        break;
      case 10:
        for (size_t m = 0; m < spec.entries.size(); m++) {
          if (spec.entries[m].cont) {
            h.memory.read_faults[descs[m + 1][6] | uint64_t{descs[m + 1][7] & 0xffff} << 32] = {
                static_cast<uint8_t>(s.random(2, 3)), -1};
            break;
          }
        }
        break;
      default:
        break;
    }
    const size_t done_before = host.done.size();
    host.post(descs, injection);
    if (kind != 4 && kind != 0 && kind != 1 && kind != 2 && !host.expected.empty() &&
        host.expected.front().batch.status == kStatusOk) {
      fail("test setup: the model expects no error for kind " + std::to_string(kind), host.expected.front().stimulus);
    }
    h.watchdog = h.cycle + budget(host) + 20000;
    host.doorbell();
    if (injection.abort) {
      // +abort_span: the abort lands anywhere up to 40 beats before the
      // batch's last W beat, so it also meets the padding rows and the table
      uint64_t span = 1000;
      if (g_args.has("abort_span")) {
        const uint64_t beats = uint64_t{config.height} * kCells * cell_bytes(config.field) / 32 +
                               kTableEntries * cell_bytes(config.field) / 32 + spec.entries.size();
        span = std::max<uint64_t>(beats, 60) - 40;
      }
      const uint64_t target = h.writer(0).beats + s.random(10, span);
      h.run_until([&] { return h.writer(0).beats >= target; }, g_args.has("abort_span") ? budget(host) : 100000,
                  "W beats before the abort");
      h.write_reg(0, kRegCtrl, kCtrlEnable | kCtrlAbort);
    }
    host.drain(budget(host));
    for (size_t k = done_before; k < host.done.size(); k++) {
      if (host.done[k].batch.status != kStatusOk) {
        check_err_log(h, 0, host.done[k]);
        break;
      }
    }

    // The search for the next batch ends with the head where the model put it
    h.run_until([&] { return (h.read_reg(0, kRegStatus) & 1) == 0; }, 20000, "STATUS.BUSY to fall");
    const uint32_t head = h.read_reg(0, kRegDringHead);
    const Expected& last = host.done.back();
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after " + last.batch.describe(), last.stimulus, hex(host.model_rings.dring_head), hex(head));
    }
    const bool halted = (h.read_reg(0, kRegStatus) & 2) != 0;
    if (halted != host.model_rings.halted) {
      fail("STATUS.HALTED after " + last.batch.describe(), last.stimulus, std::to_string(host.model_rings.halted),
           std::to_string(halted));
    }
    h.memory.read_faults.clear();
    if (halted) {
      const size_t done_halted = host.done.size();
      h.write_reg(0, kRegDringHead, host.model_rings.dring_head);
      host.restart();
      h.watchdog = h.cycle + budget(host) + 20000;
      host.drain(budget(host));
      for (size_t k = done_halted; k < host.done.size(); k++) {
        if (host.done[k].batch.status != kStatusOk) fail("batch after restart", host.done[k].stimulus);
      }
    }
    run_one(h, s, s.build(s.random_spec(1, 4, 300, layout_arg(kRowMajor), field_arg(kBabyBear), mont_arg())));
  }
  h.writer(0).bresp = nullptr;
  check_counters(h);
  std::string summary = std::to_string(rounds) + " error rounds, by kind:";
  for (unsigned k = 0; k < kKinds; k++) summary += " " + std::to_string(kinds[k]);
  h.pass(summary);
}

// WREADY or AWREADY held low for thousands of cycles in mid-batch, alone and
// with an abort during the hold. Each batch and a batch after it are checked.
void test_hold_channels(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  bool hold_aw = false;
  bool hold_w = false;
  writer.hold_aw = [&hold_aw] { return hold_aw; };
  writer.hold_w = [&hold_w] { return hold_w; };
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 8));
  const uint64_t hold = g_args.num("hold", 5000);
  unsigned aborted = 0;
  for (unsigned round = 0; round < rounds; round++) {
    const bool on_w = round % 2 == 0;
    Injection injection;
    injection.abort = round % 4 >= 2;
    BatchConfig config;
    BatchSpec spec = s.random_spec(1, 4, 600, layout_arg(kRowMajor), field_arg(kBabyBear), mont_arg());
    host.post(s.build(spec, &config), injection);
    const uint64_t trace_beats = uint64_t{config.height} * kCells * cell_bytes(config.field) / 32;
    h.watchdog = h.cycle + budget(host) + hold + 20000;
    host.doorbell();
    const uint64_t target = writer.beats + s.random(1, std::max<uint64_t>(trace_beats, 60) - 40);
    h.run_until([&] { return writer.beats >= target; }, budget(host), "W beats before the hold");
    std::printf("round %u: %s held at cycle %llu after %llu W beats%s\n", round, on_w ? "WREADY" : "AWREADY",
                static_cast<unsigned long long>(h.cycle), static_cast<unsigned long long>(writer.beats),
                injection.abort ? ", abort in the hold" : "");
    (on_w ? hold_w : hold_aw) = true;
    h.run(hold / 2);
    if (injection.abort) h.write_reg(0, kRegCtrl, kCtrlEnable | kCtrlAbort);
    h.run(hold - hold / 2);
    hold_aw = false;
    hold_w = false;
    host.drain(budget(host));
    const Expected& x = host.done.back();
    if (x.batch.status != kStatusOk) {
      check_err_log(h, 0, x);
      aborted++;
    }
    run_one(h, s, s.build(s.random_spec(1, 3, 300, layout_arg(kRowMajor), field_arg(kBabyBear), mont_arg())));
  }
  writer.hold_aw = nullptr;
  writer.hold_w = nullptr;
  check_counters(h);
  h.pass(std::to_string(rounds) + " holds of " + std::to_string(hold) + " cycles, " + std::to_string(aborted) +
         " aborted");
}

// Two instances on one memory with interleaved batches, and an abort on one
// while the other keeps running
void test_two_instances(Harness& h) {
  if (h.instances() < 2) fail("test needs the two-instance build");
  Stimulus s0 = stimulus(h, 0), s1 = stimulus(h, 1);
  bring_up(h, 0, s0);
  bring_up(h, 1, s1);
  Stimulus* s[2] = {&s0, &s1};
  for (int i = 0; i < 2; i++) {
    // Every write of one instance must stay out of the other's window
    h.host(i).foreign.push_back({Region::kTrace, window(1 - i), kWindowBytes, 0, 1});
  }
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 3));
  for (unsigned round = 0; round < rounds; round++) {
    for (int i = 0; i < 2; i++) {
      Injection injection;
      injection.abort = i == 1 && round == 1;
      h.host(i).post(s[i]->build(s[i]->random_spec(1, 8, 400, kRowMajor, round % 2 ? kKoalaBear : kBabyBear, i == 1)),
                     injection);
      h.host(i).doorbell();
    }
    if (round == 1) {
      const uint64_t base = h.writer(1).beats;
      h.run_until([&] { return h.writer(1).beats > base + 300; }, 100000, "W beats on instance 1");
      h.write_reg(1, kRegCtrl, kCtrlEnable | kCtrlAbort);
    }
    uint64_t limit = budget(h.host(0)) + budget(h.host(1));
    h.watchdog = h.cycle + limit + 20000;
    const uint64_t end = h.cycle + limit;
    while (!h.host(0).idle() || !h.host(1).idle()) {
      if (h.cycle > end) fail("two-instance batches not completed");
      h.run(64);
      h.host(0).service();
      h.host(1).service();
    }
    h.host(0).drain(20000);
    h.host(1).drain(20000);
  }
  for (int i = 0; i < 2; i++) {
    for (const Expected& x : h.host(i).done) {
      if (((x.record[0] >> 8) & 7) != static_cast<uint32_t>(i)) fail("instance number in a completion record", x.stimulus, std::to_string(i), hex(x.record[0]));
    }
    check_counters(h, i);
  }
  h.pass(std::to_string(rounds) + " rounds on two instances");
}

// Performance targets

// W occupancy on one 64 KiB message in a batch of exactly its height, with
// the fixed-latency memory of the performance targets. Only trace beats
// bound the window, and every W handshake inside it counts as busy.
void test_occupancy(Harness& h) {
  if (!g_args.has("fixed")) fail("the occupancy targets are defined on the fixed-latency memory only (+fixed)");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t length = 65536;
  BatchSpec spec = spec_of({message(length)}, kRowMajor, kBabyBear);
  spec.height = static_cast<int64_t>((length + 72) / 64 * kBlockRows);
  host.post(s.build(spec));
  const Region trace = host.expected.front().batch.regions().front();
  const std::string stimulus_text = host.expected.front().stimulus;
  const uint64_t target = g_args.num("target", 90);

  uint64_t handshakes = 0, trace_beats = 0, first = 0, last = 0, before_first = 0, through_last = 0;
  h.writer(0).watch_w = [&](uint64_t addr, const uint32_t*, uint32_t, uint64_t cycle) {
    handshakes++;
    if (!trace.contains(addr, 1)) return;
    if (trace_beats++ == 0) {
      first = cycle;
      before_first = handshakes - 1;
    }
    last = cycle;
    through_last = handshakes;
  };

  // Twice the beat count leaves room for a slow design without a long hang
  const uint64_t beats = uint64_t{static_cast<uint32_t>(spec.height)} * kGroups;
  const uint64_t limit = 2 * beats + 100000;
  h.watchdog = h.cycle + limit + 10000;
  host.doorbell();
  host.drain(limit);
  h.writer(0).watch_w = nullptr;

  if (trace_beats == 0) fail("no trace beat seen", stimulus_text);
  const uint64_t window = last - first + 1;
  const uint64_t busy = through_last - before_first;
  const double percent = 100.0 * static_cast<double>(busy) / static_cast<double>(window);
  std::printf("occupancy: %llu W handshakes in %llu cycles from the first trace beat (cycle %llu) to the last "
              "(cycle %llu): %.2f%%, bound %llu%%; %llu trace beats, %zu write bursts outstanding at most\n",
              static_cast<unsigned long long>(busy), static_cast<unsigned long long>(window),
              static_cast<unsigned long long>(first), static_cast<unsigned long long>(last), percent,
              static_cast<unsigned long long>(target), static_cast<unsigned long long>(trace_beats),
              h.writer(0).max_outstanding);
  if (busy * 100 < target * window) {
    char seen[64];
    std::snprintf(seen, sizeof seen, "%.2f%%", percent);
    fail("W occupancy under the target", stimulus_text, "at least " + std::to_string(target) + "%", seen);
  }
  check_counters(h);
  char summary[64];
  std::snprintf(summary, sizeof summary, "occupancy %.2f%% of at least %llu%%", percent,
                static_cast<unsigned long long>(target));
  h.pass(summary);
}

// Recovery after a malformed batch

// Writes the count field of a batch-start
void set_count(Desc& start, uint32_t count) { start[0] = (start[0] & 0xffff) | count << 16; }

// Each case is a malformed batch A and a good batch B behind it, posted with
// one doorbell. A must post exactly one record, the search must find B, and
// nothing else may land in the completion ring.
void test_skip_cases(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t cring = host.rings.cring_base;
  const uint64_t cring_bytes = 32ull * host.rings.cring_size();
  std::vector<uint64_t> records;
  h.writer(0).watch_w = [&](uint64_t addr, const uint32_t*, uint32_t, uint64_t) {
    if (addr >= cring && addr < cring + cring_bytes) records.push_back(addr);
  };

  struct Case {
    const char* name;
    std::vector<EntrySpec> entries;
    std::function<void(std::vector<Desc>&)> edit;
    uint8_t reason;
    uint16_t offset;
  };
  const std::vector<Case> cases = {
      {"undefined type where the batch-end should be", {message(40)},
       [](std::vector<Desc>& d) {
         d.back() = Desc{};
         d.back()[0] = 0xb;
       },
       kMalType, 2},
      {"count 6, reaching the next batch's batch-end", {message(41)},
       [](std::vector<Desc>& d) { set_count(d[0], 6); }, kMalCount, 2},
      {"count one short", {message(8), message(9)}, [](std::vector<Desc>& d) { set_count(d[0], 3); }, kMalCount, 2},
      {"count one long", {message(70)}, [](std::vector<Desc>& d) { set_count(d[0], 4); }, kMalCount, 2},
  };

  // +case=k runs case k alone
  const uint64_t only = g_args.num("case", cases.size());
  unsigned ran = 0;
  for (size_t k = 0; k < cases.size(); k++) {
    const Case& c = cases[k];
    if (only < cases.size() && k != only) continue;
    ran++;
    std::printf("case %zu: %s\n", k, c.name);
    std::vector<Desc> descs = s.build(spec_of(c.entries));
    c.edit(descs);
    const std::vector<Desc> good = s.build(spec_of({message(30 + 50 * records.size())}));
    descs.insert(descs.end(), good.begin(), good.end());
    const size_t done_before = host.done.size();
    const size_t records_before = records.size();
    host.post(descs);
    if (host.expected.size() != 2) {
      fail("test setup: the model does not see two batches", c.name, "2", std::to_string(host.expected.size()));
    }
    run_posted(h);

    const Expected& bad = host.done[done_before];
    expect_status(bad, kStatusMalformed, c.reason);
    if (bad.batch.offset != c.offset) {
      fail("test setup: the model reports another offset", bad.stimulus, std::to_string(c.offset),
           std::to_string(bad.batch.offset));
    }
    check_err_log(h, 0, bad);
    const Expected& next = host.done[done_before + 1];
    if (next.batch.status != kStatusOk) fail("good batch after a malformed one", next.stimulus, "status 0", next.batch.describe());

    // One record for each of the two batches, each in its own slot
    if (records.size() - records_before != 2) {
      fail("completion ring writes for two batches", bad.stimulus + next.stimulus, "2 record beats",
           std::to_string(records.size() - records_before) + " record beats");
    }
    for (size_t k = 0; k < 2; k++) {
      const Expected& x = host.done[done_before + k];
      if (records[records_before + k] != x.batch.record_addr) {
        fail("record " + std::to_string(k) + " of the case in the wrong slot", x.stimulus, hex(x.batch.record_addr),
             hex(records[records_before + k]));
      }
    }
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after the case", bad.stimulus + next.stimulus, hex(host.model_rings.dring_head), hex(head));
    }
    const uint32_t tail = h.read_reg(0, kRegCringTail);
    if (tail != host.model_rings.cring_tail) {
      fail("CRING_TAIL after the case", bad.stimulus + next.stimulus, hex(host.model_rings.cring_tail), hex(tail));
    }
  }
  h.writer(0).watch_w = nullptr;
  if (records.size() != 2 * ran) {
    fail("completion records in the test", "", std::to_string(2 * ran), std::to_string(records.size()));
  }
  check_counters(h);
  h.pass(std::to_string(ran) + " skip cases, " + std::to_string(records.size()) + " records");
}

// Aborts around the commit point

// The model's record of a batch that an abort ended in its run pass, made
// from the record it expects for the same batch completing
void expect_aborted(Expected& x) {
  Batch& b = x.batch;
  b.status = kStatusAborted;
  b.blocks.clear();
  b.results.clear();
  b.counts.fill(0);
  b.record[0] = (b.record[0] & ~0xffu) | kStatusAborted;
  b.record[2] = 0;
  b.record[4] = 0;
  b.irq_bits = 3;
}

void expect_err_log_empty(Harness& h, const std::string& stimulus_text) {
  const uint32_t log = h.read_reg(0, kRegErrLog);
  if (log != 0) fail("ERR_LOG after an abort that came too late to act", stimulus_text, "0", hex(log));
}

void test_abort_commit(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  const uint64_t cring = host.rings.cring_base;
  const uint64_t cring_bytes = 32ull * host.rings.cring_size();

  // What the write slave saw of the batch in flight
  struct Seen {
    uint64_t record_addr = 0;
    Region trace{};
    uint64_t trace_total = 0;
    uint64_t data_total = 0;
    unsigned records = 0;
    uint8_t record_status = 0xff;
    uint64_t record_aw = 0;
    uint64_t trace_beats = 0;
    uint64_t data_beats = 0;
    // When to start holding B: at the record's AW, after the last trace beat
    // or after the last data beat
    enum { kNever, kAtRecord, kAfterTrace, kAfterData } hold_from = kNever;
    bool accept_abort = false;  // an aborted record is taken as the other outcome
  } seen;
  bool hold = false;

  auto arm = [&](const Expected& x, int hold_from) {
    seen = Seen();
    const Batch& b = x.batch;
    seen.record_addr = b.record_addr;
    seen.trace = b.regions().front();
    seen.trace_total = uint64_t{b.config.height} * kCells * cell_bytes(b.config.field) / 32;
    seen.data_total = seen.trace_total + b.entries.size() + kTableEntries * cell_bytes(b.config.field) / 32;
    seen.hold_from = static_cast<decltype(seen.hold_from)>(hold_from);
    hold = false;
  };
  writer.hold_b = [&hold] { return hold; };
  writer.watch_aw = [&](const Burst& b, uint64_t cycle) {
    if (b.addr != seen.record_addr) return;
    seen.record_aw = cycle;
    if (seen.hold_from == Seen::kAtRecord) {
      hold = true;
      seen.hold_from = Seen::kNever;
    }
  };
  writer.watch_w = [&](uint64_t addr, const uint32_t* data, uint32_t, uint64_t) {
    if (addr >= cring && addr < cring + cring_bytes) {
      seen.records++;
      seen.record_status = static_cast<uint8_t>(data[0]);
      if (seen.accept_abort && seen.record_status == kStatusAborted && !host.expected.empty()) {
        expect_aborted(host.expected.front());
      }
      return;
    }
    const bool trace_done = seen.trace.contains(addr, 1) && ++seen.trace_beats == seen.trace_total;
    const bool data_done = ++seen.data_beats == seen.data_total;
    if ((seen.hold_from == Seen::kAfterTrace && trace_done) || (seen.hold_from == Seen::kAfterData && data_done)) {
      hold = true;
      seen.hold_from = Seen::kNever;
    }
  };
  auto one_record = [&](const Expected& x) {
    if (seen.records != 1) fail("completion record beats for one batch", x.stimulus, "1", std::to_string(seen.records));
  };
  const AxilMaster::Access abort_write{true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0};

  // (a) The record's AW is accepted and its B held when the abort comes, at
  // once and after the record's W beat. The batch stays OK.
  for (unsigned delay : {0u, 40u}) {
    std::printf("case: abort %u cycles after the record AW, record B held\n", delay);
    h.watchdog = h.cycle + 300000;
    host.post(s.build(spec_of({message(100 + delay)})));
    arm(host.expected.front(), Seen::kAtRecord);
    const size_t done_before = host.done.size();
    host.doorbell();
    h.run_until([&] { return seen.record_aw != 0; }, 100000, "the completion record's AW");
    h.run(delay);
    const AxilMaster::Result r = h.access(0, abort_write);
    if (host.done.size() != done_before || !hold) fail("test setup: the record's B was not held over the abort");
    h.run(100);
    std::printf("record AW at cycle %llu, abort written at cycle %llu, B released at cycle %llu\n",
                static_cast<unsigned long long>(seen.record_aw), static_cast<unsigned long long>(r.write_cycle),
                static_cast<unsigned long long>(h.cycle));
    hold = false;
    host.drain(20000);
    const Expected& x = host.done.back();
    if (x.batch.status != kStatusOk) fail("test setup: the model expects another status", x.stimulus);
    one_record(x);
    expect_err_log_empty(h, x.stimulus);
    run_one(h, s, s.build(spec_of({message(33)})));
  }

  // (b) The last trace bursts are still waiting for their B when the abort
  // comes, so the record has not been requested and the batch is aborted.
  {
    std::printf("case: abort with the last trace bursts outstanding\n");
    Injection abort;
    abort.abort = true;
    h.watchdog = h.cycle + 300000;
    host.post(s.build(spec_of({message(300), message(5)})), abort);
    arm(host.expected.front(), Seen::kAfterTrace);
    host.doorbell();
    h.run_until([&] { return hold; }, 200000, "the last trace beat");
    // Let W run dry against the held B
    uint64_t beats = writer.beats, quiet = 0;
    h.run_until([&] {
      quiet = writer.beats == beats ? quiet + 1 : 0;
      beats = writer.beats;
      return quiet >= 32;
    }, 5000, "the W channel to run dry");
    if (writer.outstanding() == 0 || seen.records != 0) {
      fail("test setup: no burst outstanding or the record already written", host.expected.front().stimulus);
    }
    std::printf("abort with %zu write bursts outstanding, %llu of %llu data beats sent\n", writer.outstanding(),
                static_cast<unsigned long long>(seen.data_beats), static_cast<unsigned long long>(seen.data_total));
    h.access(0, abort_write);
    h.run(100);
    hold = false;
    host.drain(20000);
    const Expected& x = host.done.back();
    expect_status(x, kStatusAborted);
    one_record(x);
    check_err_log(h, 0, x);
    run_one(h, s, s.build(spec_of({message(90)})));
  }

  // (c) Every B is held after the last data beat, released at cycle T, and an
  // abort is written at T + offset, with the offset swept from before T to
  // past the record's B. Up to the commit point the batch is aborted, after
  // it the batch is OK, and each batch posts exactly one record.
  struct Point {
    int64_t abort_at;
    int64_t record_aw;
    uint8_t status;
  };
  auto sweep_batch = [&] {
    BatchSpec spec = spec_of({message(20)});
    spec.height = 70;
    return s.build(spec);
  };
  auto run_point = [&](bool with_abort, int64_t offset) {
    h.watchdog = h.cycle + 60000;
    host.post(sweep_batch());
    arm(host.expected.front(), Seen::kAfterData);
    seen.accept_abort = with_abort;
    const std::string stimulus_text = host.expected.front().stimulus;
    host.doorbell();
    h.run_until([&] { return hold; }, 100000, "the last data beat");
    if (writer.outstanding() == 0) fail("test setup: no B left to hold after the last data beat", stimulus_text);

    // The abort is started without waiting, so that its handshake can come
    // before the release as well as after it
    const uint64_t release = h.cycle + 16;
    const uint64_t abort_start = release + offset;
    bool started = false;
    while (hold || (with_abort && (!started || h.axil(0).busy()))) {
      if (h.cycle == release) hold = false;
      if (with_abort && h.cycle == abort_start) {
        h.start_access(0, abort_write);
        started = true;
      }
      h.step();
    }
    const uint64_t abort_cycle = with_abort ? h.axil(0).result().write_cycle : 0;
    host.drain(20000);
    const Expected& x = host.done.back();
    one_record(x);
    Point p{static_cast<int64_t>(abort_cycle) - static_cast<int64_t>(release),
            static_cast<int64_t>(seen.record_aw) - static_cast<int64_t>(release), seen.record_status};
    if (x.batch.status == kStatusOk) {
      expect_err_log_empty(h, x.stimulus);
    } else {
      check_err_log(h, 0, x);
    }
    return p;
  };

  const Point calibration = run_point(false, 0);
  std::printf("sweep: with no abort the record AW comes %lld cycles after the B release\n",
              static_cast<long long>(calibration.record_aw));
  std::vector<int64_t> offsets;
  for (int64_t k = -6; k <= calibration.record_aw + 3; k++) offsets.push_back(k);
  for (int64_t k : {20, 50, 80, 120}) offsets.push_back(calibration.record_aw + k);
  std::vector<Point> points;
  for (int64_t offset : offsets) {
    std::printf("sweep: abort planned at release %+lld\n", static_cast<long long>(offset));
    const Point p = run_point(true, offset);
    std::printf("sweep: abort at release %+lld, record AW at %+lld: status %u\n", static_cast<long long>(p.abort_at),
                static_cast<long long>(p.record_aw), unsigned{p.status});
    const std::string where = "abort " + std::to_string(p.abort_at) + " cycles after the B release, record AW " +
                              std::to_string(p.record_aw);
    if (p.status != kStatusOk && p.status != kStatusAborted) fail("record status in the sweep", where, "0 or 5", std::to_string(p.status));
    if (p.abort_at < 0 && p.status != kStatusAborted) {
      fail("abort while every B of the batch is held did not end the batch", where, "status 5", std::to_string(p.status));
    }
    if (p.abort_at >= p.record_aw && p.status != kStatusOk) {
      fail("abort at or after the record's AW changed the record", where, "status 0", std::to_string(p.status));
    }
    if (!points.empty() && points.back().status == kStatusOk && p.status == kStatusAborted) {
      fail("abort ended the batch although an earlier one had come too late", where, "status 0", "status 5");
    }
    points.push_back(p);
  }
  // The first points abort, or the checks above have failed
  int64_t last_aborted = points.front().abort_at;
  for (const Point& p : points) {
    if (p.status == kStatusAborted) last_aborted = p.abort_at;
  }
  std::printf("sweep: the latest abort that ended the batch was accepted %+lld cycles from the B release, and the "
              "record AW of a batch left alone comes at %+lld\n",
              static_cast<long long>(last_aborted), static_cast<long long>(calibration.record_aw));

  writer.hold_b = nullptr;
  writer.watch_aw = nullptr;
  writer.watch_w = nullptr;
  run_one(h, s, s.build(spec_of({message(150), message(0)})));
  check_counters(h);
  h.pass(std::to_string(points.size()) + " sweep points");
}

// Abort with 32 write bursts outstanding in BabyBear Montgomery while the
// encoder and the W skid hold beats of bursts not yet issued, with a
// Goldilocks batch behind it under the same doorbell
void test_abort_outstanding_field(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  Injection abort;
  abort.abort = true;
  host.post(s.build(spec_of({message(2000), message(300)}, kRowMajor, kBabyBear, true)), abort);
  host.post(s.build(spec_of({message(64), message(700), message(0)}, kRowMajor, kGoldilocks)));
  bool hold = true;
  writer.hold_b = [&hold] { return hold; };
  h.watchdog = h.cycle + 400000;
  host.doorbell();
  h.run_until([&] { return writer.outstanding() >= 32; }, 100000, "32 write bursts outstanding");
  uint64_t beats = writer.beats, quiet = 0;
  h.run_until([&] {
    quiet = writer.beats == beats ? quiet + 1 : 0;
    beats = writer.beats;
    return quiet >= 32;
  }, 5000, "the W channel to run dry");
  if (writer.outstanding() != 32) fail("test setup: bursts outstanding at the abort", "", "32", std::to_string(writer.outstanding()));
  std::printf("abort at cycle %llu with %zu write bursts outstanding after %llu W beats\n",
              static_cast<unsigned long long>(h.cycle), writer.outstanding(), static_cast<unsigned long long>(writer.beats));
  h.write_reg(0, kRegCtrl, kCtrlEnable | kCtrlAbort);
  h.run(200);
  hold = false;
  host.drain(200000);
  writer.hold_b = nullptr;
  const Expected& aborted = host.done[host.done.size() - 2];
  expect_status(aborted, kStatusAborted);
  if (host.done.back().batch.status != kStatusOk) fail("Goldilocks batch after the abort", host.done.back().stimulus);
  check_err_log(h, 0, aborted);
  check_counters(h);
  h.pass("abort in BabyBear Montgomery, then Goldilocks");
}

// Descriptor ring of 8 entries: batches of 3 to 6 descriptors, each run on
// its own doorbell, so lines are cut at the ring's end and the head wraps
void test_ring_wrap(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s, 3, 4);
  Host& host = h.host(0);
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 8));
  uint64_t posted = 0;
  for (unsigned round = 0; round < rounds; round++) {
    std::vector<EntrySpec> entries;
    const unsigned n = 1 + round % 4;
    for (unsigned k = 0; k < n; k++) entries.push_back(message(s.random(0, 300)));
    const std::vector<Desc> descs = s.build(spec_of(entries));
    posted += descs.size();
    run_one(h, s, descs);
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after a batch in an 8-entry ring", host.done.back().stimulus, hex(host.model_rings.dring_head),
           hex(head));
    }
  }
  if (posted < 24) fail("test setup: the descriptor ring did not wrap three times", "", "24 descriptors", std::to_string(posted));
  check_counters(h);
  h.pass(std::to_string(rounds) + " batches through an 8-entry descriptor ring");
}

// A batch whose batch-end is replaced by an undefined type, with nothing
// behind it: the search runs to DRING_TAIL and the ring halts with the head
// there. The host then writes DRING_HEAD, restarts and runs a good batch.
void test_search_tail_halt(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  run_one(h, s, s.build(spec_of({message(20)})));

  std::vector<Desc> descs = s.build(spec_of({message(40), message(12)}));
  descs.back() = Desc{};
  descs.back()[0] = 0xb;
  host.post(descs);
  if (host.expected.size() != 1 || !host.expected.front().batch.halts) {
    fail("test setup: the model does not expect one batch that halts the ring", "", "1 batch, halt",
         std::to_string(host.expected.size()) + " batches");
  }
  const Expected bad = host.expected.front();
  expect_status(bad, kStatusMalformed, kMalType);
  const uint32_t tail = host.rings.dring_tail;
  h.watchdog = h.cycle + 200000;
  host.doorbell();
  h.run_until([&] { return (h.read_reg(0, kRegStatus) & 2) != 0; }, 50000, "STATUS.HALTED");
  const uint32_t irq = h.read_reg(0, kRegIrqStatus);
  if ((irq & 7) != 7) fail("IRQ_STATUS after the search reached the tail", bad.stimulus, hex(7), hex(irq));
  host.drain(50000);
  const uint32_t head = h.read_reg(0, kRegDringHead);
  if (head != tail) fail("DRING_HEAD after the search reached the tail", bad.stimulus, hex(tail), hex(head));
  const uint32_t status = h.read_reg(0, kRegStatus);
  if (status != 2) fail("STATUS after the search reached the tail", bad.stimulus, "0x2 (HALTED)", hex(status));
  check_err_log(h, 0, host.done.back());

  // The head is written where it already is, and the ring restarts there
  h.write_reg(0, kRegDringHead, tail);
  host.model_rings.dring_head = tail;
  host.rings.dring_head = tail;
  host.post(s.build(spec_of({message(64), message(3)})));
  host.doorbell();
  host.restart();
  host.drain(100000);
  if (host.done.back().batch.status != kStatusOk) fail("batch after restart", host.done.back().stimulus);
  const uint32_t after = h.read_reg(0, kRegStatus);
  if (after != 0) fail("STATUS after the batch that followed the restart", "", "0", hex(after));
  check_counters(h);
  h.pass("search to the tail, halt and restart");
}

// IRQ_STATUS and ERR_LOG clears swept over the cycles around the posting of
// a malformed batch's record. The record's B is held and released at cycle
// R, and the clear is written at R + offset. From the irq pin we measure d,
// the cycles from R to the bits showing, and c, the cycles from a clear's
// write handshake W to irq falling. A clear that shows at or before the set
// (W + c <= R + d) must leave the bits set.
void test_irq_clear(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  const CData* irq = h.port(0).irq;
  const uint32_t log_want = kStatusMalformed | uint32_t{kMalHeight} << 8 | 1u << 16;

  bool hold = false;
  uint64_t record_addr = 0;
  writer.hold_b = [&hold] { return hold; };
  writer.watch_aw = [&](const Burst& b, uint64_t) {
    if (b.addr == record_addr) hold = true;
  };

  struct Point {
    uint64_t release = 0, rise = 0, write = 0;
    std::string stimulus;
  };
  // One malformed batch with its record's B held; the clear (if any) is
  // started at release + offset
  auto run_point = [&](uint32_t clear_reg, bool with_clear, int64_t offset) {
    h.watchdog = h.cycle + 60000;
    h.write_reg(0, kRegIrqStatus, 7);
    h.write_reg(0, kRegErrLog, 0);
    if (*irq) fail("test setup: irq high before the batch");
    BatchConfig c;
    std::vector<Desc> d = s.build(spec_of({message(40)}), &c);
    c.height = 63;
    d[0] = desc_start(c);
    host.post(d);
    Point p;
    p.stimulus = host.expected.front().stimulus;
    expect_status(host.expected.front(), kStatusMalformed, kMalHeight);
    record_addr = host.expected.front().batch.record_addr;
    host.doorbell();
    h.run_until([&] { return hold; }, 20000, "the completion record's AW");
    p.release = h.cycle + 16;
    const uint64_t clear_start = static_cast<uint64_t>(static_cast<int64_t>(p.release) + offset);
    bool started = false;
    while (hold || h.cycle < p.release + 150 || (with_clear && (!started || h.axil(0).busy()))) {
      if (h.cycle == p.release) hold = false;
      if (with_clear && h.cycle == clear_start) {
        h.start_access(0, {true, false, clear_reg, clear_reg == kRegIrqStatus ? 7u : 0u, 0xf, 0});
        started = true;
      }
      h.step();
      if (!p.rise && *irq) p.rise = h.cycle;
    }
    if (with_clear) p.write = h.axil(0).result().write_cycle;
    return p;
  };

  // Calibration: d from a batch left alone, then c from a clear of its bits
  const Point calibration = run_point(kRegIrqStatus, false, 0);
  if (!calibration.rise) fail("irq never rose for a malformed batch", calibration.stimulus, "irq high", "low");
  const int64_t d = static_cast<int64_t>(calibration.rise - calibration.release);
  h.start_access(0, {true, false, kRegIrqStatus, 7, 0xf, 0});
  uint64_t fall = 0;
  for (unsigned k = 0; k < 100 && !fall; k++) {
    h.step();
    if (!*irq && !h.axil(0).busy()) fall = h.cycle;
  }
  if (!fall) fail("irq still high 100 cycles after IRQ_STATUS was cleared", calibration.stimulus, "irq low", "high");
  const int64_t c = static_cast<int64_t>(fall - h.axil(0).result().write_cycle);
  host.irq_cleared(h.axil(0).result().write_cycle);
  host.drain(20000);
  check_err_log(h, 0, host.done.back());
  std::printf("calibration: bits show %lld cycles after the B release, a clear shows %lld cycles after its write\n",
              static_cast<long long>(d), static_cast<long long>(c));

  // IRQ_STATUS: the clear against the posting, every cycle across the meet
  unsigned kept = 0, cleared = 0;
  int64_t irq_first_cleared = INT64_MAX;
  for (int64_t offset = d - c - 6; offset <= d - c + 4; offset++) {
    const Point p = run_point(kRegIrqStatus, true, offset);
    const int64_t shown = static_cast<int64_t>(p.write) + c - static_cast<int64_t>(p.release);
    const bool want_set = shown <= d;
    const std::string where = "IRQ_STATUS clear written " + std::to_string(static_cast<int64_t>(p.write - p.release)) +
                              " cycles after the B release, bits due " + std::to_string(d);
    std::printf("sweep: %s\n", where.c_str());
    if (p.rise != p.release + static_cast<uint64_t>(d)) {
      fail("irq did not rise when the record was posted", p.stimulus + "; " + where,
           "cycle R + " + std::to_string(d), p.rise ? "R + " + std::to_string(p.rise - p.release) : "never");
    }
    const uint32_t status = h.read_reg(0, kRegIrqStatus) & 7;
    const uint32_t want = want_set ? 3 : 0;
    if (status != want) {
      fail(want_set ? "a set meeting or following a clear was lost" : "a clear after the set did not clear",
           p.stimulus + "; " + where, hex(want), hex(status));
    }
    (want_set ? kept : cleared)++;
    if (!want_set) {
      irq_first_cleared = std::min(irq_first_cleared, static_cast<int64_t>(p.write - p.release));
      host.irq_cleared(p.write);
    }
    host.drain(20000);
    check_err_log(h, 0, host.done.back());
  }

  // ERR_LOG: the log has no pin, so the sweep checks that the outcome moves
  // once from kept to cleared and shows both
  int64_t first_cleared = INT64_MAX;
  for (int64_t offset = d - c - 6; offset <= d - c + 4; offset++) {
    const Point p = run_point(kRegErrLog, true, offset);
    const int64_t at = static_cast<int64_t>(p.write - p.release);
    const std::string where = "ERR_LOG clear written " + std::to_string(at) + " cycles after the B release";
    host.drain(20000);
    const uint32_t log = h.read_reg(0, kRegErrLog);
    std::printf("sweep: %s, ERR_LOG %s\n", where.c_str(), hex(log).c_str());
    if (log == 0) {
      first_cleared = std::min(first_cleared, at);
    } else if (log != log_want) {
      fail("ERR_LOG after a clear near the posting", p.stimulus + "; " + where, hex(log_want) + " or 0", hex(log));
    } else if (at > first_cleared) {
      fail("ERR_LOG kept an error that an earlier clear had already removed", p.stimulus + "; " + where, "0",
           hex(log));
    } else {
      h.write_reg(0, kRegErrLog, 0);
    }
  }
  if (first_cleared == INT64_MAX || first_cleared <= d - c - 6) {
    fail("test setup: the ERR_LOG sweep did not span the posting", "", "kept, then cleared",
         first_cleared == INT64_MAX ? "never cleared" : "cleared from the first point");
  }

  writer.hold_b = nullptr;
  writer.watch_aw = nullptr;
  run_one(h, s, s.build(spec_of({message(60)})));
  check_counters(h);
  h.pass(std::to_string(kept) + " IRQ clears kept the bits, " + std::to_string(cleared) + " cleared them from " +
         std::to_string(irq_first_cleared) + " cycles after the B release; ERR_LOG cleared from " +
         std::to_string(first_cleared));
}

// Registers after reset

struct RegReset {
  uint32_t addr;
  const char* name;
  uint32_t value;
};

const RegReset kRegResets[] = {
    {kRegId, "ID", 0x67571000u},     {kRegCtrl, "CTRL", 0},
    {kRegStatus, "STATUS", 0},       {kRegDringBaseLo, "DRING_BASE_LO", 0},
    {kRegDringBaseHi, "DRING_BASE_HI", 0}, {kRegDringSize, "DRING_SIZE", 0},
    {kRegDringHead, "DRING_HEAD", 0}, {kRegDringTail, "DRING_TAIL", 0},
    {kRegCringBaseLo, "CRING_BASE_LO", 0}, {kRegCringBaseHi, "CRING_BASE_HI", 0},
    {kRegCringSize, "CRING_SIZE", 0}, {kRegCringHead, "CRING_HEAD", 0},
    {kRegCringTail, "CRING_TAIL", 0}, {kRegIrqStatus, "IRQ_STATUS", 0},
    {kRegIrqEnable, "IRQ_ENABLE", 0}, {kRegErrLog, "ERR_LOG", 0},
    {kRegErrAddrLo, "ERR_ADDR_LO", 0}, {kRegErrAddrHi, "ERR_ADDR_HI", 0},
    {kRegCntBatches, "CNT_BATCHES", 0}, {kRegCntErrors, "CNT_ERRORS", 0},
    {kRegCntBlocks, "CNT_BLOCKS", 0}, {kRegCntBeats, "CNT_BEATS", 0},
};

bool mapped(uint32_t addr) {
  for (const RegReset& r : kRegResets) {
    if (r.addr == addr) return true;
  }
  return false;
}

void expect_reg(Harness& h, uint32_t addr, uint32_t want, const std::string& stimulus_text) {
  const uint32_t v = h.read_reg(0, addr);
  if (v != want) fail("register " + hex(addr) + " reads back wrong", stimulus_text, hex(want), hex(v));
}

void test_reset_regs(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);

  // Traffic that moves every register away from its reset value
  BatchConfig config;
  std::vector<Desc> descs = s.build(spec_of({message(8)}), &config);
  descs[1][6] = 1;
  const std::vector<Desc> good = s.build(spec_of({message(120)}));
  descs.insert(descs.end(), good.begin(), good.end());
  host.post(descs);
  run_posted(h);
  const uint32_t before[] = {h.read_reg(0, kRegCntBatches), h.read_reg(0, kRegErrLog), h.read_reg(0, kRegCringTail)};
  if (before[0] != 2 || before[1] == 0 || before[2] == 0) {
    fail("test setup: registers still at their reset values before the reset", "", "",
         hex(before[0]) + " " + hex(before[1]) + " " + hex(before[2]));
  }

  // The counter clearing pass of 103 cycles shows in STATUS.CLEARING from the
  // first cycle. We allow a few cycles either side for the register path.
  h.reset(0, 4);
  h.watchdog = h.cycle + 100000;
  const uint64_t released = h.cycle;
  AxilMaster::Result r = h.access(0, {false, true, 0, 0, 0xf, kRegStatus});
  if (r.rdata != 4) fail("STATUS in the first cycle after reset", "read STATUS at once", "0x4 (CLEARING)", hex(r.rdata));
  uint64_t clear_seen = 0, last_set = r.r_cycle;
  while (!clear_seen) {
    r = h.access(0, {false, true, 0, 0, 0xf, kRegStatus});
    if (r.rdata == 0) {
      clear_seen = r.ar_cycle;
    } else if (r.rdata == 4) {
      last_set = r.r_cycle;
    } else {
      fail("STATUS during the clearing pass", "", "0x4", hex(r.rdata));
    }
    if (h.cycle > released + 1000) fail("STATUS.CLEARING still set 1000 cycles after reset");
  }
  std::printf("STATUS.CLEARING read 1 until cycle %llu and 0 from cycle %llu (%llu and %llu cycles after reset)\n",
              static_cast<unsigned long long>(last_set), static_cast<unsigned long long>(clear_seen),
              static_cast<unsigned long long>(last_set - released), static_cast<unsigned long long>(clear_seen - released));
  if (last_set - released + 4 < 103 || clear_seen - released > 103 + 4) {
    fail("clearing pass length", "", "103 cycles",
         "set until " + std::to_string(last_set - released) + ", clear from " + std::to_string(clear_seen - released));
  }
  if (*h.port(0).irq) fail("irq high after reset");

  // Every register at its reset value
  for (const RegReset& reg : kRegResets) {
    const uint32_t v = h.read_reg(0, reg.addr);
    if (v != reg.value) fail(std::string(reg.name) + " after reset", "traffic, then reset", hex(reg.value), hex(v));
  }

  const uint64_t reads_before = h.reader(0).beats;

  // CTRL while both rings are disabled, so enabling fetches nothing. ABORT
  // and RESTART have nothing to act on and read 0.
  h.write_reg(0, kRegCtrl, ~0u);
  expect_reg(h, kRegCtrl, kCtrlEnable, "write 0xffffffff to CTRL");
  h.write_reg(0, kRegCtrl, 0, 0xe);
  expect_reg(h, kRegCtrl, kCtrlEnable, "write 0 to CTRL with strobe 0xe");
  h.write_reg(0, kRegCtrl, 0, 0x1);
  expect_reg(h, kRegCtrl, 0, "write 0 to CTRL with strobe 0x1");

  // Reserved and read-only bits, full strobes
  const std::string ones = "write 0xffffffff";
  h.write_reg(0, kRegDringBaseLo, ~0u);
  expect_reg(h, kRegDringBaseLo, 0xffffffe0u, ones);
  h.write_reg(0, kRegDringBaseHi, ~0u);
  expect_reg(h, kRegDringBaseHi, 0xffff, ones);
  h.write_reg(0, kRegCringBaseLo, ~0u);
  expect_reg(h, kRegCringBaseLo, 0xffffffe0u, ones);
  h.write_reg(0, kRegCringBaseHi, ~0u);
  expect_reg(h, kRegCringBaseHi, 0xffff, ones);
  h.write_reg(0, kRegIrqEnable, ~0u);
  expect_reg(h, kRegIrqEnable, 7, ones);
  h.write_reg(0, kRegIrqStatus, ~0u);
  expect_reg(h, kRegIrqStatus, 0, ones + " to IRQ_STATUS");
  for (uint32_t ro : {kRegId, kRegStatus, kRegCringTail, kRegErrAddrLo, kRegErrAddrHi, kRegCntBatches,
                      kRegCntErrors, kRegCntBlocks, kRegCntBeats}) {
    h.write_reg(0, ro, ~0u);
    expect_reg(h, ro, ro == kRegId ? 0x67571000u : 0, ones + " to a read-only register");
  }

  // Ring size and pointers: a disabled ring holds its pointers at 0, and
  // bits above the wrap bit read as 0
  h.write_reg(0, kRegDringSize, ~0u);
  expect_reg(h, kRegDringSize, 0x1f, ones + " to DRING_SIZE");
  h.write_reg(0, kRegDringHead, ~0u);
  expect_reg(h, kRegDringHead, 0, "DRING_HEAD of a disabled ring");
  h.write_reg(0, kRegCringSize, 17);
  h.write_reg(0, kRegCringHead, ~0u);
  expect_reg(h, kRegCringHead, 0, "CRING_HEAD of a disabled ring");
  h.write_reg(0, kRegDringSize, 4);
  h.write_reg(0, kRegDringHead, ~0u);
  h.write_reg(0, kRegDringTail, ~0u);
  expect_reg(h, kRegDringHead, 0x1f, "DRING_HEAD of a 16-entry ring");
  expect_reg(h, kRegDringTail, 0x1f, "DRING_TAIL of a 16-entry ring");
  h.write_reg(0, kRegDringSize, 16);
  expect_reg(h, kRegDringHead, 0, "DRING_HEAD after DRING_SIZE is written");
  expect_reg(h, kRegDringTail, 0, "DRING_TAIL after DRING_SIZE is written");
  h.write_reg(0, kRegCringSize, 16);
  h.write_reg(0, kRegCringHead, ~0u);
  expect_reg(h, kRegCringHead, 0x1ffff, "CRING_HEAD of a 65536-entry ring");
  h.write_reg(0, kRegCringSize, 16);
  expect_reg(h, kRegCringHead, 0, "CRING_HEAD after CRING_SIZE is written");

  // Partial strobes update only their bytes
  h.write_reg(0, kRegDringBaseLo, 0, 0xf);
  h.write_reg(0, kRegDringBaseLo, 0x12345678, 0x5);
  expect_reg(h, kRegDringBaseLo, 0x00340060, "write 0x12345678 to DRING_BASE_LO with strobe 0x5");
  h.write_reg(0, kRegDringBaseLo, ~0u, 0x8);
  expect_reg(h, kRegDringBaseLo, 0xff340060, "write 0xffffffff to DRING_BASE_LO with strobe 0x8");
  h.write_reg(0, kRegDringBaseHi, 0, 0xf);
  h.write_reg(0, kRegDringBaseHi, 0xabcd, 0x2);
  expect_reg(h, kRegDringBaseHi, 0xab00, "write 0xabcd to DRING_BASE_HI with strobe 0x2");
  h.write_reg(0, kRegDringHead, 0x1abcd, 0x1);
  expect_reg(h, kRegDringHead, 0xcd, "write 0x1abcd to DRING_HEAD with strobe 0x1");
  h.write_reg(0, kRegDringHead, 0x1abcd, 0x4);
  expect_reg(h, kRegDringHead, 0x100cd, "write 0x1abcd to DRING_HEAD with strobe 0x4");
  h.write_reg(0, kRegDringHead, 0x1abcd, 0x2);
  expect_reg(h, kRegDringHead, 0x1abcd, "write 0x1abcd to DRING_HEAD with strobe 0x2");
  h.write_reg(0, kRegDringHead, ~0u, 0x8);
  expect_reg(h, kRegDringHead, 0x1abcd, "write 0xffffffff to DRING_HEAD with strobe 0x8");
  h.write_reg(0, kRegIrqEnable, 0, 0xe);
  expect_reg(h, kRegIrqEnable, 7, "write 0 to IRQ_ENABLE with strobe 0xe");
  h.write_reg(0, kRegIrqEnable, 0x5, 0x1);
  expect_reg(h, kRegIrqEnable, 5, "write 5 to IRQ_ENABLE with strobe 0x1");

  // Address bits 1 and 0 are ignored
  h.write_reg(0, kRegCringBaseLo + 3, 0x13579bdf);
  expect_reg(h, kRegCringBaseLo, 0x13579bc0, "write 0x13579bdf at offset 0x033");
  const uint32_t unaligned = h.read_reg(0, kRegCringBaseLo + 2);
  if (unaligned != 0x13579bc0) fail("read at offset 0x032", "", hex(0x13579bc0), hex(unaligned));

  // Unmapped offsets read 0 and ignore writes, with OKAY for both. The ring
  // is left empty, so a write that lands on CTRL fetches nothing.
  h.write_reg(0, kRegDringSize, 16);
  std::vector<uint32_t> snapshot;
  for (const RegReset& reg : kRegResets) snapshot.push_back(h.read_reg(0, reg.addr));
  unsigned unmapped = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (mapped(addr)) continue;
    unmapped++;
    h.write_reg(0, addr, ~0u);
    const uint32_t v = h.read_reg(0, addr);
    if (v != 0) fail("read of unmapped offset " + hex(addr), "write 0xffffffff there first", "0", hex(v));
  }
  for (size_t k = 0; k < snapshot.size(); k++) {
    const uint32_t v = h.read_reg(0, kRegResets[k].addr);
    if (v != snapshot[k]) {
      fail(std::string(kRegResets[k].name) + " changed by writes to unmapped offsets", "0xffffffff to every unmapped offset",
           hex(snapshot[k]), hex(v));
    }
  }
  if (h.writer(0).beats || h.reader(0).beats != reads_before) {
    fail("AXI traffic from register writes with the block disabled");
  }

  // The block still runs a batch
  h.reset(0, 4);
  bring_up(h, 0, s);
  run_one(h, s, s.build(spec_of({message(64)})));
  h.pass(std::to_string(unmapped) + " unmapped offsets");
}

struct Test {
  void (*run)(Harness&);
  int instances;
};

const std::map<std::string, Test> kTests = {
    {"accept", {test_accept, 1}},
    {"lengths", {test_lengths, 1}},
    {"page_cross", {test_page_cross, 1}},
    {"exact_fill", {test_exact_fill, 1}},
    {"one_pad_row", {test_one_pad_row, 1}},
    {"continuation", {test_continuation, 1}},
    {"empty", {test_empty, 1}},
    {"back_to_back", {test_back_to_back, 1}},
    {"doorbell_in_fetch", {test_doorbell_in_fetch, 1}},
    {"latency", {test_latency, 1}},
    {"first_cycle", {test_first_cycle, 1}},
    {"reset_mid", {test_reset_mid, 1}},
    {"read_error", {test_read_error, 1}},
    {"write_error", {test_write_error, 1}},
    {"malformed", {test_malformed, 1}},
    {"start_error", {test_start_error, 1}},
    {"abort", {test_abort, 1}},
    {"record_error", {test_record_error, 1}},
    {"cring_full", {test_cring_full, 1}},
    {"errors_random", {test_errors_random, 1}},
    {"two_instances", {test_two_instances, 2}},
    {"occupancy", {test_occupancy, 1}},
    {"skip_cases", {test_skip_cases, 1}},
    {"abort_commit", {test_abort_commit, 1}},
    {"abort_outstanding_field", {test_abort_outstanding_field, 1}},
    {"reset_regs", {test_reset_regs, 1}},
    {"ring_wrap", {test_ring_wrap, 1}},
    {"search_tail_halt", {test_search_tail_halt, 1}},
    {"irq_clear", {test_irq_clear, 1}},
    {"malformed_rank", {test_malformed_rank, 1}},
    {"dr16_digest_wait", {test_digest_wait, 1}},
    {"dr17_desc_interleave", {test_desc_interleave, 1}},
    {"shapes", {test_shapes, 1}},
    {"hold_channels", {test_hold_channels, 1}},
};

}  // namespace

int main(int argc, char** argv) {
  for (int i = 1; i < argc; i++) {
    const char* a = argv[i];
    if (a[0] != '+' || std::strncmp(a, "+verilator", 10) == 0) continue;
    const char* eq = std::strchr(a, '=');
    if (eq) {
      g_args.values.emplace(std::string(a + 1, eq), std::string(eq + 1));
    } else {
      g_args.values.emplace(std::string(a + 1), "");
    }
  }
  const std::string name = g_args.get("test");
  auto it = kTests.find(name);
  if (it == kTests.end()) {
    std::printf("FAIL unknown test '%s'\n", name.c_str());
    return 1;
  }
  const uint64_t seed = g_args.num("seed", 1);
  Harness h("top_" + name + g_args.get("tag"), seed, static_cast<int>(g_args.num("instances", it->second.instances)),
            timing_arg());
  if (name != "latency") h.reset_all(8);
  it->second.run(h);
  return 0;
}
