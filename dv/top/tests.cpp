// Top-level tests of gw_top, selected with +test=<name>
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <memory>
#include <set>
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

int hash_arg(int def) {
  const std::string v = g_args.get("hash");
  if (v == "sha256") return kHashSha256;
  if (v == "keccak") return kHashKeccak256;
  if (v == "sha3") return kHashSha3_256;
  if (v == "ripemd") return kHashRipemd160;
  return def;
}

// Rows of one RIPEMD-160 block: 40 step rows and the feed-forward row
constexpr uint64_t kRipemdRows = 41;

bool keccak_hash(int hash) { return hash == kHashKeccak256 || hash == kHashSha3_256; }
uint64_t rows_per_block(int hash) {
  if (hash == kHashRipemd160) return kRipemdRows;
  return keccak_hash(hash) ? kKecBlockRows : kBlockRows;
}

uint64_t entry_blocks(int hash, const EntrySpec& e) {
  if (e.cont) return e.blocks;
  return keccak_hash(hash) ? e.length / kKecRateBytes + 1 : (e.length + 72) / 64;
}

uint64_t entry_rows(int hash, const EntrySpec& e) { return entry_blocks(hash, e) * rows_per_block(hash); }

// Random batch in the layout, field, encoding and hash of the arguments.
// Keccak batches take messages only.
BatchSpec random_batch(Stimulus& s, int min_entries, int max_entries, uint64_t max_length, double cont_share = 0.0) {
  const int hash = hash_arg(kHashSha256);
  return s.random_spec(min_entries, max_entries, max_length, layout_arg(kRowMajor), field_arg(kBabyBear), mont_arg(),
                       keccak_hash(hash) ? 0.0 : cont_share, hash);
}

// +r_delay=lo:hi and +b_delay=lo:hi set the R and B delays in cycles,
// +w_ready=p the chance that AWREADY and WREADY are high, +ar_ready=p the
// same for ARREADY
Timing timing_arg() {
  Timing t;
  t.fixed = g_args.has("fixed");
  if (g_args.has("r_delay")) std::sscanf(g_args.get("r_delay").c_str(), "%u:%u", &t.min_latency, &t.max_latency);
  if (g_args.has("b_delay")) std::sscanf(g_args.get("b_delay").c_str(), "%u:%u", &t.b_min_latency, &t.b_max_latency);
  if (g_args.has("w_ready")) t.w_ready = std::strtod(g_args.get("w_ready").c_str(), nullptr);
  if (g_args.has("ar_ready")) t.ready = std::strtod(g_args.get("ar_ready").c_str(), nullptr);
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
  spec.hash = hash_arg(kHashSha256);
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
    const BatchConfig& c = x.batch.config;
    if (c.logup) {
      // Helper rows and table side, and a build of at most 50,000 cycles
      beats += uint64_t{c.height} * logup::helper_width(c.hash) / 8 + kTableEntries + 12500;
    } else {
      beats += uint64_t{c.height} * kCells * cell_bytes(c.field) / 32;
    }
    beats += 300 + x.batch.entries.size() * 40;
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
  // +hash=both alternates Keccak-256 and SHA3-256 from one batch to the next
  const bool both = g_args.get("hash") == "both";
  uint64_t messages = 0;
  for (size_t k = 0; k < batches.size(); k++) {
    unsigned lo = 1, hi = 200;
    unsigned long long length = 4096;
    std::sscanf(batches[k].c_str(), "%u:%u:%llu", &lo, &hi, &length);
    const int hash = both ? (k % 2 ? kHashSha3_256 : kHashKeccak256) : hash_arg(kHashSha256);
    const double cont_share = g_args.has("cont") && !keccak_hash(hash) ? 0.2 : 0.0;
    BatchSpec spec = s.random_spec(lo, hi, length, layout, field, mont_arg(), cont_share, hash);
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
      const uint64_t row0 = b.config.trace_base + b.entries[m].first_block * b.config.block_rows() * row_bytes;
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
  // Keccak batches take messages only, so their short entries sit around the rate
  if (keccak_hash(hash_arg(kHashSha256))) {
    batches = {
        {message(55), message(55)},
        {message(55), message(0), message(135), message(55), message(136), message(1), message(55), message(137),
         message(55), message(55), message(271), message(55)},
        {message(55), message(272), message(55), message(1), message(55)},
    };
  }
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
// allow. +height sets the batch height and +slack the cycles allowed over the
// write beats (300).
void test_latency(Harness& h) {
  Stimulus s = stimulus(h, 0);
  BatchSpec spec = spec_of({message(55)}, kRowMajor);
  spec.height = static_cast<int64_t>(g_args.num("height", 128));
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
  const uint64_t slack = g_args.num("slack", 300);
  const uint64_t bound = beats + slack;
  if (x.batch.status != kStatusOk) fail("latency batch ended with an error", x.stimulus, "status 0", x.batch.describe());
  std::printf("latency: doorbell at cycle %llu, completion record W at cycle %llu: %llu cycles, bound %llu "
              "(%llu write beats + %llu)\n",
              static_cast<unsigned long long>(host.doorbell_cycle), static_cast<unsigned long long>(x.record_cycle),
              static_cast<unsigned long long>(latency), static_cast<unsigned long long>(bound),
              static_cast<unsigned long long>(beats), static_cast<unsigned long long>(slack));
  if (latency > bound) {
    fail("latency over the bound", x.stimulus, "at most " + std::to_string(bound) + " cycles",
         std::to_string(latency) + " cycles");
  }
  h.pass("latency " + std::to_string(latency) + " of " + std::to_string(bound));
}

// Checks that an access offered in the first cycle after reset was taken at
// the end of the second and answered no earlier than the third
void check_first_access(const AxilMaster::Result& r, bool write, uint64_t released, const std::string& what) {
  const uint64_t taken = released + 1;
  if (write && (r.aw_cycle != taken || r.w_cycle != taken)) {
    fail("write offered in the first cycle after reset not taken at the end of the second", what,
         "AW and W handshakes at cycle " + std::to_string(taken),
         "AW at cycle " + std::to_string(r.aw_cycle) + ", W at cycle " + std::to_string(r.w_cycle));
  }
  if (!write && r.ar_cycle != taken) {
    fail("read offered in the first cycle after reset not taken at the end of the second", what,
         "AR handshake at cycle " + std::to_string(taken), "cycle " + std::to_string(r.ar_cycle));
  }
  const uint64_t response = write ? r.b_cycle : r.r_cycle;
  if (response < taken + 1) {
    fail("response before the third cycle after reset", what, "at cycle " + std::to_string(taken + 1) + " or later",
         "cycle " + std::to_string(response));
  }
}

// Register accesses offered in the very first cycle after reset, with the
// registered readies of the register port, and a write and a read issued in
// the same cycle
void test_first_cycle(Harness& h) {
  h.check_ready_always = true;
  uint64_t released = h.cycle;
  AxilMaster::Result r = h.access(0, {true, false, kRegDringBaseLo, 0x12345660, 0xf, 0});
  check_first_access(r, true, released, "write DRING_BASE_LO");
  uint32_t v = h.read_reg(0, kRegDringBaseLo);
  if (v != 0x12345660) fail("DRING_BASE_LO read back", "write DRING_BASE_LO in the first cycle", hex(0x12345660), hex(v));

  // A read in the first cycle
  h.reset(0, 5);
  released = h.cycle;
  r = h.access(0, {false, true, 0, 0, 0xf, kRegId});
  check_first_access(r, false, released, "read ID");
  if (r.rdata != expected_id(0)) fail("ID register", "read ID in the first cycle", hex(expected_id(0)), hex(r.rdata));
  v = h.read_reg(0, kRegDringBaseLo);
  if (v != 0) fail("DRING_BASE_LO after reset", "", "0", hex(v));

  // A write and a read of one register offered together in the first cycle.
  // The write goes first, and the read waits behind its response.
  h.reset(0, 5);
  released = h.cycle;
  r = h.access(0, {true, true, kRegIrqEnable, 5, 0xf, kRegIrqEnable});
  check_first_access(r, true, released, "write IRQ_ENABLE 5 and read it in the same cycle");
  if (r.ar_cycle != r.b_cycle + 1) {
    fail("read behind a write response not taken in the next cycle", "write IRQ_ENABLE 5 and read it",
         "AR handshake at cycle " + std::to_string(r.b_cycle + 1), "cycle " + std::to_string(r.ar_cycle));
  }
  if (r.rdata != 5) fail("read issued with a write in the same cycle", "write IRQ_ENABLE 5 and read it", "5", hex(r.rdata));

  // A write taken just before a reset gets no response, and the register
  // port flags any response that comes after the reset
  h.start_access(0, {true, false, kRegIrqEnable, 3, 0xf, 0});
  h.run_until([&] { return h.axil(0).result().write_cycle != 0; }, 100, "the IRQ_ENABLE write handshake");
  if (h.axil(0).result().b_cycle != 0) fail("test setup: write answered in the cycle it was taken");
  h.reset(0, 1);
  h.run(20);
  v = h.read_reg(0, kRegIrqEnable);
  if (v != 0) fail("IRQ_ENABLE after a reset that cut its write's response", "write IRQ_ENABLE 3, then reset", "0", hex(v));

  // A batch right after a fifth reset, configured from the first cycle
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

  // +first_access reads ID in the first cycle after the reset
  if (g_args.has("first_access")) {
    const uint64_t released = h.cycle;
    const AxilMaster::Result r = h.access(0, {false, true, 0, 0, 0xf, kRegId});
    check_first_access(r, false, released, "read ID in the first cycle after a reset in mid-batch");
    if (r.rdata != expected_id(0)) fail("ID register after a reset in mid-batch", "", hex(expected_id(0)), hex(r.rdata));
  }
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
    blocks += x.batch.record[2] / x.batch.config.block_rows();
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
  const WriteSlave& writer = h.writer(i);
  if (writer.outstanding() != 0 || writer.announced != writer.beats) {
    fail("W beats against the AWs accepted since reset", "",
         std::to_string(writer.announced) + " beats and no write outstanding",
         std::to_string(writer.beats) + " beats, " + std::to_string(writer.outstanding()) + " writes outstanding");
  }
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

// A malformed batch followed by a good one. The model must report the
// reason at the offset given, and ERR_LOG, the good batch and DRING_HEAD are
// checked once both have run.
void run_malformed_case(Harness& h, std::vector<Desc> descs, const std::vector<Desc>& good, uint8_t reason,
                        size_t offset) {
  Host& host = h.host(0);
  descs.insert(descs.end(), good.begin(), good.end());
  const size_t done_before = host.done.size();
  host.post(descs);
  const Expected bad = host.expected.front();
  expect_status(bad, kStatusMalformed, reason);
  if (bad.batch.offset != offset) {
    fail("test setup: the model reports another offset", bad.stimulus, std::to_string(offset),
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

// Descriptors with two faults, a count fault from their place in the batch
// and a lower one of their own fields, which is the one reported. The
// search after each case may stop at the misplaced descriptor, so the model
// may expect more than one failed record before the good batch.
void test_malformed_rank(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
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
         w[0] = kDescStart | 1u << 11 | 3u << 16;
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
    run_malformed_case(h, descs, s.build(spec_of({message(30)})), c.reason, c.index);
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
    BatchSpec spec = random_batch(s, 1, static_cast<int>(g_args.num("entries", 6)), 600, 0.2);
    if (kind == 10 && keccak_hash(spec.hash)) fail("test setup: error kind 10 needs a SHA-256 batch");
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
        for (uint32_t m = 0; m + 1 < k; m++) before += entry_rows(spec.hash, spec.entries[m]);
        const uint64_t with = before + entry_rows(spec.hash, spec.entries[k - 1]);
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
    run_one(h, s, s.build(random_batch(s, 1, 4, 300)));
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
    BatchSpec spec = random_batch(s, 1, 4, 600);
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
    run_one(h, s, s.build(random_batch(s, 1, 3, 300)));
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
  BatchSpec spec = spec_of({message(65536)}, kRowMajor, kBabyBear);
  spec.height = static_cast<int64_t>(entry_rows(spec.hash, spec.entries[0]));
  host.post(s.build(spec));
  const Region trace = host.expected.front().batch.regions().front();
  const std::string stimulus_text = host.expected.front().stimulus;
  const uint64_t target = g_args.num("target", 90);

  // Cycle of the first beat of every row, for the Keccak rates by step
  const bool by_step = keccak_hash(spec.hash) && spec.layout == kRowMajor;
  const uint64_t row_bytes = uint64_t{kCells} * cell_bytes(spec.field);
  std::vector<uint64_t> row_start(by_step ? spec.height : 0);

  uint64_t handshakes = 0, trace_beats = 0, first = 0, last = 0, before_first = 0, through_last = 0;
  h.writer(0).watch_w = [&](uint64_t addr, const uint32_t*, uint32_t, uint64_t cycle) {
    handshakes++;
    if (!trace.contains(addr, 1)) return;
    if (by_step && (addr - trace.base) % row_bytes == 0) row_start[(addr - trace.base) / row_bytes] = cycle;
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
  if (by_step) {
    // Absorb rows, then the seven steps of a round
    uint64_t cycles[8] = {}, rows[8] = {};
    for (size_t r = 0; r + 1 < row_start.size(); r++) {
      const uint64_t j = r % kKecBlockRows;
      const int step = j < 2 ? 0 : 1 + static_cast<int>((j - 2) % 7);
      cycles[step] += row_start[r + 1] - row_start[r];
      rows[step]++;
    }
    std::printf("cycles per row of %d W beats: absorb %.1f", kGroups,
                static_cast<double>(cycles[0]) / static_cast<double>(rows[0]));
    for (int u = 1; u < 8; u++) {
      std::printf(", step %d %.1f", u - 1, static_cast<double>(cycles[u]) / static_cast<double>(rows[u]));
    }
    std::printf("\n");
  }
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

// Rate measurements

// W handshakes between the first and last handshake of a chosen set of
// beats, counted the way the occupancy targets count them
struct WWindow {
  uint64_t beats = 0, first = 0, last = 0, before_first = 0, through_last = 0;

  void see(bool chosen, uint64_t handshakes, uint64_t cycle) {
    if (!chosen) return;
    if (beats++ == 0) {
      first = cycle;
      before_first = handshakes - 1;
    }
    last = cycle;
    through_last = handshakes;
  }
  uint64_t cycles() const { return beats ? last - first + 1 : 0; }
  uint64_t busy() const { return through_last - before_first; }
  double percent() const { return beats ? 100.0 * static_cast<double>(busy()) / static_cast<double>(cycles()) : 0.0; }
};

// What one batch of a rate test showed on the two masters
struct RateRun {
  WWindow trace;
  std::vector<WWindow> chosen;
  uint64_t latency = 0, write_beats = 0, r_beats = 0;
  uint64_t ar_message = 0, ar_desc = 0, ar_chain = 0;
  unsigned max_message = 0, max_desc = 0, max_chain = 0;  // beats per burst
};

// Runs the posted batch with the fixed memory and watches both masters.
// Each of chosen picks the trace beats of one more window.
RateRun run_measured(Harness& h, const std::vector<std::function<bool(uint64_t addr)>>& chosen = {}) {
  Host& host = h.host(0);
  if (host.expected.size() != 1) fail("test setup: one batch expected per run");
  const Batch& batch = host.expected.front().batch;
  const Region trace = batch.regions().front();
  const uint64_t dring = host.rings.dring_base;
  const uint64_t dring_bytes = 32ull * host.rings.dring_size();
  std::vector<uint64_t> chains;
  for (const Entry& e : batch.entries) {
    if (e.cont) chains.push_back(e.chain_addr);
  }
  std::sort(chains.begin(), chains.end());

  RateRun run;
  run.chosen.resize(chosen.size());
  uint64_t handshakes = 0;
  h.writer(0).watch_w = [&](uint64_t addr, const uint32_t*, uint32_t, uint64_t cycle) {
    handshakes++;
    const bool in_trace = trace.contains(addr, 1);
    run.trace.see(in_trace, handshakes, cycle);
    for (size_t i = 0; i < chosen.size(); i++) run.chosen[i].see(in_trace && chosen[i](addr), handshakes, cycle);
  };
  h.reader(0).watch_ar = [&](const Burst& b, uint64_t) {
    const unsigned beats = b.len + 1;
    if (b.addr >= dring && b.addr < dring + dring_bytes) {
      run.ar_desc++;
      run.max_desc = std::max(run.max_desc, beats);
    } else if (std::binary_search(chains.begin(), chains.end(), b.addr)) {
      run.ar_chain++;
      run.max_chain = std::max(run.max_chain, beats);
    } else {
      run.ar_message++;
      run.max_message = std::max(run.max_message, beats);
    }
  };
  const uint64_t r_before = h.reader(0).beats;
  run_posted(h);
  h.writer(0).watch_w = nullptr;
  h.reader(0).watch_ar = nullptr;

  const Expected& x = host.done.back();
  if (run.trace.beats == 0) fail("no trace beat seen", x.stimulus);
  run.latency = x.record_cycle - host.doorbell_cycle;
  run.write_beats = x.beats;
  run.r_beats = h.reader(0).beats - r_before;
  return run;
}

std::string percent_text(double p) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "%.2f%%", p);
  return buf;
}

// Column-major batches whose padding-only tiles end in a short tile of 1 to
// 8 rows, where every column burst of that tile is one beat, and larger
// padding regions for comparison. The padding-only region is every row from
// the first tile boundary past the real rows. A last 64 KiB batch with an
// 8-row region is held to the column-major target over the whole batch.
void test_rate_col_pad(Harness& h) {
  if (!g_args.has("fixed")) fail("the rate tests are defined on the fixed-latency memory only (+fixed)");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t target = g_args.num("target", 80);

  struct Case {
    uint64_t length;
    unsigned pad_rows;
  };
  std::vector<Case> cases;
  for (unsigned k = 1; k <= 8; k++) cases.push_back({55, k});
  for (unsigned k : {9u, 12u, 16u, 17u, 24u, 40u, 100u}) cases.push_back({55, k});
  cases.push_back({65536, 8});

  double region_worst = 100, one_beat_worst = 100, whole = 0;
  for (const Case& c : cases) {
    BatchSpec spec = spec_of({message(c.length)}, kColMajor, kBabyBear);
    const uint64_t real_rows = (c.length + 72) / 64 * kBlockRows;
    const uint64_t pad_start = (real_rows + 15) / 16 * 16;
    spec.height = static_cast<int64_t>(pad_start + c.pad_rows);
    host.post(s.build(spec));
    const BatchConfig config = host.expected.front().batch.config;
    const std::string stimulus_text = host.expected.front().stimulus;

    // Padding-only rows, and the short tile that ends them
    const unsigned cb = cell_bytes(config.field);
    const uint64_t short_start = pad_start + c.pad_rows / 16 * 16;
    const auto row_of = [&](uint64_t addr) { return (addr - config.trace_base) % config.stride / cb; };
    const RateRun run = run_measured(h, {[&](uint64_t addr) { return row_of(addr) >= pad_start; },
                                         [&](uint64_t addr) { return row_of(addr) >= short_start; }});
    const WWindow& region = run.chosen[0];
    const WWindow& short_tile = run.chosen[1];

    // A column beat covers 8 BabyBear rows
    const uint64_t region_beats = uint64_t{kCells} * ((c.pad_rows + 7) / 8);
    if (region.beats != region_beats) {
      fail("padding-only region beat count", stimulus_text, std::to_string(region_beats),
           std::to_string(region.beats));
    }
    std::string short_text = "no short tile";
    if (short_tile.beats) {
      short_text = "short tile of " + std::to_string(c.pad_rows % 16) + " rows " + percent_text(short_tile.percent()) +
                   " (" + std::to_string(short_tile.busy()) + " in " + std::to_string(short_tile.cycles()) + ")";
    }
    std::printf("rate_col_pad: %llu-byte message, height %u, %u padding-only rows per column: region %s "
                "(%llu W handshakes in %llu cycles, %llu region beats), %s, batch %s (%llu in %llu), "
                "latency %llu cycles for %llu write beats\n",
                static_cast<unsigned long long>(c.length), config.height, c.pad_rows,
                percent_text(region.percent()).c_str(), static_cast<unsigned long long>(region.busy()),
                static_cast<unsigned long long>(region.cycles()), static_cast<unsigned long long>(region.beats),
                short_text.c_str(), percent_text(run.trace.percent()).c_str(),
                static_cast<unsigned long long>(run.trace.busy()), static_cast<unsigned long long>(run.trace.cycles()),
                static_cast<unsigned long long>(run.latency), static_cast<unsigned long long>(run.write_beats));

    if (c.pad_rows % 16 && c.pad_rows % 16 <= 8) one_beat_worst = std::min(one_beat_worst, short_tile.percent());
    if (c.pad_rows <= 8) region_worst = std::min(region_worst, region.percent());
    if (c.length == 65536) whole = run.trace.percent();

    // The requirement's column-major figure is defined on a 64 KiB message
    if (c.length == 65536 && run.trace.busy() * 100 < target * run.trace.cycles()) {
      fail("column-major W occupancy under the target", stimulus_text, "at least " + std::to_string(target) + "%",
           percent_text(run.trace.percent()));
    }
  }
  std::printf("figure: padding-only region of 1 to 8 rows %s at worst, one-beat short tiles %s at worst, "
              "64 KiB batch %s (target %llu%%)\n",
              percent_text(region_worst).c_str(), percent_text(one_beat_worst).c_str(), percent_text(whole).c_str(),
              static_cast<unsigned long long>(target));
  check_counters(h);
  h.pass(std::to_string(cases.size()) + " column-major batches");
}

uint64_t desc_addr48(const Desc& d, int low) { return d[low] | uint64_t{d[low + 1] & 0xffff} << 32; }

void write_words(Memory& memory, uint64_t addr, const uint32_t* words, int n) {
  for (int i = 0; i < n; i++) {
    const uint8_t bytes[4] = {static_cast<uint8_t>(words[i] >> 24), static_cast<uint8_t>(words[i] >> 16),
                              static_cast<uint8_t>(words[i] >> 8), static_cast<uint8_t>(words[i])};
    memory.write(addr + 4 * i, bytes, 4);
  }
}

// Chaining state after each block of a run of blocks, from the model
std::vector<State> chain_states(const std::vector<std::array<uint32_t, 16>>& words, const State& start) {
  std::vector<State> states{start};
  std::vector<Row> rows(kBlockRows);
  for (const auto& m : words) {
    Block block;
    block.h_in = states.back();
    block.m = m;
    states.push_back(block_rows(block, rows.data(), nullptr));
  }
  return states;
}

void print_read_run(const char* name, uint64_t entries, const RateRun& run) {
  const uint64_t overhead = run.latency > run.write_beats ? run.latency - run.write_beats : 0;
  std::printf("rate_read: %s, %llu entries: doorbell to completion %llu cycles for %llu write beats (%llu over, "
              "%.1f per entry), W %s, R busy %s (%llu R beats), AR message %llu of at most %u beats, chaining "
              "state %llu of at most %u, descriptor %llu of at most %u\n",
              name, static_cast<unsigned long long>(entries), static_cast<unsigned long long>(run.latency),
              static_cast<unsigned long long>(run.write_beats), static_cast<unsigned long long>(overhead),
              static_cast<double>(overhead) / static_cast<double>(entries), percent_text(run.trace.percent()).c_str(),
              percent_text(100.0 * static_cast<double>(run.r_beats) / static_cast<double>(run.latency)).c_str(),
              static_cast<unsigned long long>(run.r_beats), static_cast<unsigned long long>(run.ar_message),
              run.max_message, static_cast<unsigned long long>(run.ar_chain), run.max_chain,
              static_cast<unsigned long long>(run.ar_desc), run.max_desc);
}

// Read-side cost of message bursts and continuation entries. The same bytes
// go in as one message, as a chain of continuation entries of 16 blocks and
// of one block, and as one-block messages of their first 55 bytes, each in
// a row-major BabyBear batch exactly as high as its real rows. The chaining
// state of each continuation is the model's state after the blocks before
// it, so every run traces the same rounds.
void test_rate_read(Harness& h) {
  if (!g_args.has("fixed")) fail("the rate tests are defined on the fixed-latency memory only (+fixed)");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t blocks = g_args.num("blocks", 256);

  std::vector<std::array<uint32_t, 16>> words(blocks);
  for (auto& m : words) {
    for (uint32_t& w : m) w = static_cast<uint32_t>(s.rng()());
  }
  const std::vector<State> states = chain_states(words, kSha256Iv);

  struct Case {
    const char* name;
    uint64_t entry_blocks;  // 0 for one message of every block
    bool cont;
  };
  const Case cases[] = {{"one message", 0, false},
                        {"continuations of 16 blocks", 16, true},
                        {"continuations of 1 block", 1, true},
                        {"55-byte messages", 1, false}};
  std::vector<RateRun> runs;
  std::vector<uint64_t> counts;
  for (const Case& c : cases) {
    std::vector<EntrySpec> entries;
    if (c.entry_blocks == 0) {
      entries.push_back(message(64 * blocks));
    } else {
      for (uint64_t b = 0; b < blocks; b += c.entry_blocks) {
        entries.push_back(c.cont ? continuation(c.entry_blocks) : message(55));
      }
    }
    BatchSpec spec = spec_of(entries, kRowMajor, kBabyBear);
    spec.height = 0;
    for (const EntrySpec& e : entries) {
      spec.height += static_cast<int64_t>((e.cont ? e.blocks : (e.length + 72) / 64) * kBlockRows);
    }
    std::vector<Desc> descs = s.build(spec);

    // Message bytes and chaining states in place of the random ones
    for (size_t i = 0; i < entries.size(); i++) {
      const Desc& d = descs[1 + i];
      const uint64_t first = c.entry_blocks == 0 ? 0 : i * c.entry_blocks;
      const uint64_t n = c.entry_blocks == 0 ? blocks : c.entry_blocks;
      if (c.cont || c.entry_blocks == 0) {
        for (uint64_t b = 0; b < n; b++) write_words(h.memory, desc_addr48(d, 4) + 64 * b, words[first + b].data(), 16);
      } else {
        uint8_t bytes[64];
        for (int k = 0; k < 16; k++) {
          for (int j = 0; j < 4; j++) bytes[4 * k + j] = static_cast<uint8_t>(words[first][k] >> (24 - 8 * j));
        }
        h.memory.write(desc_addr48(d, 4), bytes, 55);
      }
      if (c.cont) write_words(h.memory, desc_addr48(d, 6), states[first].data(), 8);
    }
    host.post(descs);
    const RateRun run = run_measured(h);
    print_read_run(c.name, entries.size(), run);
    runs.push_back(run);
    counts.push_back(entries.size());
    if (run.max_message > 7 || run.max_chain > 7 || run.max_desc > 8) {
      fail("read burst longer than the specification allows", c.name, "message and chaining-state bursts of at most "
           "7 beats, descriptor bursts of at most 8", std::to_string(run.max_message) + ", " +
           std::to_string(run.max_chain) + " and " + std::to_string(run.max_desc));
    }
  }
  const auto per_entry = [&](size_t i) {
    const uint64_t over = runs[i].latency > runs[i].write_beats ? runs[i].latency - runs[i].write_beats : 0;
    return static_cast<double>(over) / static_cast<double>(counts[i]);
  };
  double r_busy = 0;
  for (const RateRun& run : runs) {
    r_busy = std::max(r_busy, 100.0 * static_cast<double>(run.r_beats) / static_cast<double>(run.latency));
  }
  std::printf("figure: one-block continuation entries cost %.1f cycles each over the write beats against %.1f for "
              "one-block messages, W %s against %s for one message, R busy at most %s\n",
              per_entry(2), per_entry(3), percent_text(runs[2].trace.percent()).c_str(),
              percent_text(runs[0].trace.percent()).c_str(), percent_text(r_busy).c_str());
  check_counters(h);
  h.pass(std::to_string(blocks) + " blocks in four forms");
}

// Counter bank of a table entry in gw_mult: the low three index bits XORed
// with a fold of the line number, so eight consecutive entries sit in eight
// banks
unsigned counter_bank(unsigned index) {
  const unsigned line = index >> 3;
  return (index ^ line ^ (line >> 3) ^ ((line >> 6) & 1)) & 7;
}

uint32_t rotr(uint32_t x, unsigned r) { return x >> r | x << (32 - r); }
uint32_t limb(uint32_t x, int j) { return x >> (4 * j) & 15; }

// Distinct indices that one group sends to the crowded bank
unsigned g_skew_bank = 0;
unsigned bank_share(const unsigned* index) {
  unsigned share = 0;
  for (int j = 0; j < kLanes; j++) {
    if (std::find(index, index + j, index[j]) != index + j) continue;
    share += counter_bank(index[j]) == g_skew_bank;
  }
  return share;
}

// The nine lookup groups of a round row whose keys come from a, b, c, e, f
// and g alone: L2, L4, L7, L9, L14, L16, L17, L20 and L21
constexpr int kSteered = 9;
void steered_shares(const State& s, unsigned* share) {
  const uint32_t a = s[0], b = s[1], c = s[2], e = s[4], f = s[5], g = s[6];
  const uint32_t sum0 = rotr(a, 2) ^ rotr(a, 13), sum1 = rotr(e, 6) ^ rotr(e, 11);
  // Table base and the two operand words of each group
  const uint32_t key[kSteered][3] = {{256, e, f},
                                     {0, a, b},
                                     {512, e, g},
                                     {256, a, b},
                                     {256, c, a ^ b},
                                     {0, rotr(a, 2), rotr(a, 13)},
                                     {0, rotr(e, 6), rotr(e, 11)},
                                     {0, sum0, rotr(a, 22)},
                                     {0, sum1, rotr(e, 25)}};
  for (int k = 0; k < kSteered; k++) {
    unsigned index[kLanes];
    for (int j = 0; j < kLanes; j++) index[j] = key[k][0] + 16 * limb(key[k][1], j) + limb(key[k][2], j);
    share[k] = bank_share(index);
  }
}

unsigned steered_score(const State& s) {
  unsigned share[kSteered];
  steered_shares(s, share);
  unsigned sum = 0;
  for (unsigned v : share) sum += v;
  return sum;
}

// Working state of a round row, from the limb groups of the model's row
State row_state(const Row& row) {
  const int groups[8] = {2, 10, 18, -1, 6, 14, 22, -1};  // a b c - e f g -
  State s{};
  for (int w = 0; w < 8; w++) {
    if (groups[w] < 0) continue;
    for (int j = 0; j < kLanes; j++) s[w] |= uint32_t{row[8 * groups[w] + j]} << (4 * j);
  }
  return s;
}

struct ShareStats {
  uint64_t groups = 0, sum = 0, whole = 0;  // whole: 8 distinct indices in the crowded bank
  void add(const Row& row) {
    unsigned share[kSteered];
    steered_shares(row_state(row), share);
    for (unsigned v : share) {
      groups++;
      sum += v;
      whole += v == 8;
    }
  }
  double mean() const { return groups ? static_cast<double>(sum) / static_cast<double>(groups) : 0.0; }
};

// Hill climb over single-nibble changes of the free words of a state, from
// several random starts
template <typename Score>
void climb(std::mt19937_64& rng, unsigned starts, const std::vector<int>& free_words, State* best_state, Score score) {
  unsigned best = 0;
  for (unsigned start = 0; start < starts; start++) {
    State s = *best_state;
    for (int w : free_words) s[w] = static_cast<uint32_t>(rng());
    unsigned current = score(s);
    for (bool better = true; better;) {
      better = false;
      for (int w : free_words) {
        for (int j = 0; j < kLanes; j++) {
          for (uint32_t v = 0; v < 16; v++) {
            State candidate = s;
            candidate[w] = (candidate[w] & ~(15u << (4 * j))) | v << (4 * j);
            const unsigned value = score(candidate);
            if (value > current) {
              current = value;
              s = candidate;
              better = true;
            }
          }
        }
      }
    }
    if (current > best) {
      best = current;
      *best_state = s;
    }
  }
}

// A block whose chaining state and first 16 rounds are chosen so that the
// steered groups crowd one bank. Every W[t] of rounds 0 to 15 sets new_a, so
// a is free in rows 1 to 16 (b, c and d are its copies) and new_e follows.
Block skewed_block(std::mt19937_64& rng, unsigned starts) {
  const auto big_sigma0 = [](uint32_t x) { return rotr(x, 2) ^ rotr(x, 13) ^ rotr(x, 22); };
  const auto big_sigma1 = [](uint32_t x) { return rotr(x, 6) ^ rotr(x, 11) ^ rotr(x, 25); };
  Block block;
  for (uint32_t& w : block.h_in) w = static_cast<uint32_t>(rng());
  climb(rng, starts, {0, 1, 2, 4, 5, 6}, &block.h_in, steered_score);

  State s = block.h_in;
  for (int t = 0; t < 16; t++) {
    const uint32_t a = s[0], b = s[1], c = s[2], d = s[3], e = s[4], f = s[5], g = s[6], hh = s[7];
    const uint32_t t2 = big_sigma0(a) + ((a & b) ^ (a & c) ^ (b & c));
    const uint32_t partial = hh + big_sigma1(e) + ((e & f) ^ (~e & g)) + kSha256K[t];
    // new_e is d + new_a - t2, so only new_a is searched
    State next = {0, a, b, c, 0, e, f, g};
    climb(rng, starts, {0}, &next, [&](State candidate) {
      candidate[4] = d + candidate[0] - t2;
      return steered_score(candidate);
    });
    next[4] = d + next[0] - t2;
    block.m[t] = next[0] - t2 - partial;
    s = next;
  }
  return block;
}

// Lookup content that crowds one counter bank against random content, each
// as one-block continuation entries in a row-major BabyBear batch exactly as
// high as its rows. Every skewed entry repeats one chosen block, so all its
// rows make the same lookups. Bank 0 is the default because the schedule
// groups of rounds 0 to 15 look up XOR (0, 0), which sits there, so the
// steered groups L16, L17, L20 and L21 join them in a run of eight.
void test_rate_skew(Harness& h) {
  if (!g_args.has("fixed")) fail("the rate tests are defined on the fixed-latency memory only (+fixed)");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t blocks = g_args.num("blocks", 128);
  g_skew_bank = static_cast<unsigned>(g_args.num("bank", 0)) & 7;
  const Block chosen = skewed_block(s.rng(), static_cast<unsigned>(g_args.num("starts", 40)));

  // The model must trace the rounds the search planned
  std::vector<Row> rows(kBlockRows);
  block_rows(chosen, rows.data(), nullptr);
  if (row_state(rows[0])[0] != chosen.h_in[0] || row_state(rows[0])[4] != chosen.h_in[4]) {
    fail("test setup: the model's first row does not start from the chosen state");
  }

  RateRun runs[2];
  ShareStats stats[2][2];  // content, then rows 0 to 16 and rows 17 to 63
  uint64_t hits[2] = {}, bank_hits[2] = {};
  for (int skewed = 0; skewed < 2; skewed++) {
    std::vector<EntrySpec> entries(blocks, continuation(1));
    BatchSpec spec = spec_of(entries, kRowMajor, kBabyBear);
    spec.height = static_cast<int64_t>(blocks * kBlockRows);
    std::vector<Desc> descs = s.build(spec);
    if (skewed) {
      for (uint64_t i = 0; i < blocks; i++) {
        write_words(h.memory, desc_addr48(descs[1 + i], 4), chosen.m.data(), 16);
        write_words(h.memory, desc_addr48(descs[1 + i], 6), chosen.h_in.data(), 8);
      }
    }
    host.post(descs);
    for (const Block& block : host.expected.front().batch.blocks) {
      Counts counts{};
      block_rows(block, rows.data(), &counts);
      for (int t = 0; t < kRoundRows; t++) stats[skewed][t > 16].add(rows[t]);
      for (unsigned i = 0; i < kTableEntries; i++) {
        hits[skewed] += counts[i];
        if (counter_bank(i) == g_skew_bank) bank_hits[skewed] += counts[i];
      }
    }
    runs[skewed] = run_measured(h);
  }

  for (int skewed = 0; skewed < 2; skewed++) {
    const RateRun& run = runs[skewed];
    std::printf("rate_skew: %s content, %llu blocks: W %s (%llu W handshakes in %llu cycles), doorbell to "
                "completion %llu cycles for %llu write beats; bank %u takes %s of the lookups, and the steered "
                "groups send it %.2f distinct indices each in rows 0 to 16 (%llu of %llu groups all 8) and %.2f in "
                "rows 17 to 63\n",
                skewed ? "skewed" : "random", static_cast<unsigned long long>(blocks),
                percent_text(run.trace.percent()).c_str(), static_cast<unsigned long long>(run.trace.busy()),
                static_cast<unsigned long long>(run.trace.cycles()), static_cast<unsigned long long>(run.latency),
                static_cast<unsigned long long>(run.write_beats), g_skew_bank,
                percent_text(100.0 * static_cast<double>(bank_hits[skewed]) / static_cast<double>(hits[skewed]))
                    .c_str(),
                stats[skewed][0].mean(), static_cast<unsigned long long>(stats[skewed][0].whole),
                static_cast<unsigned long long>(stats[skewed][0].groups), stats[skewed][1].mean());
  }
  std::printf("figure: W %s with bank %u crowded against %s with random content\n",
              percent_text(runs[1].trace.percent()).c_str(), g_skew_bank, percent_text(runs[0].trace.percent()).c_str());
  if (stats[1][0].mean() <= stats[0][0].mean() || bank_hits[1] * hits[0] <= bank_hits[0] * hits[1]) {
    fail("test setup: the chosen content crowds the banks no more than random content");
  }
  check_counters(h);
  h.pass("skewed " + percent_text(runs[1].trace.percent()) + ", random " + percent_text(runs[0].trace.percent()));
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
  b.record[5] = 0;
  b.record[6] = 0;
  b.reason = 0;
  b.offset = 0;
  b.resp = 0;
  b.error_addr = 0;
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
    if (p.status != kStatusOk && p.status != kStatusAborted) {
      fail("record status in the sweep", where, "0 or 5", std::to_string(p.status));
    }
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

// Abort with 32 write bursts outstanding while WREADY is held low, so the
// abort meets W beats that are owed and, with +wvalid, a beat waiting on the
// pins. B is held from +after_beats W beats on, WREADY from the 32nd burst
// until +hold cycles past the abort's write handshake. A batch in another
// field follows under the same doorbell. +berror runs a batch that ends with
// an error B first. +rounds=N repeats the case, and +sweep draws the W beat
// and the lead of each round and alternates BabyBear canonical and KoalaBear
// Montgomery.
void test_abort_wready(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  const uint64_t hold = g_args.num("hold", 500);
  const bool on_pins = g_args.has("wvalid");
  const bool sweep = g_args.has("sweep");
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 1));

  // Error B batch ahead
  if (g_args.has("berror")) {
    Injection error;
    error.write_error = true;
    auto count = std::make_shared<int>(0);
    inject_b(h, 0, 2, [count](const Burst&) { return ++*count == 12; });
    expect_status(run_one(h, s, s.build(spec_of({message(900), message(40)})), error), kStatusWriteError);
    writer.bresp = nullptr;
  }

  uint64_t abort_cycle = ~uint64_t{0}, zero_strobes = 0;
  writer.watch_w = [&](uint64_t, const uint32_t*, uint32_t strb, uint64_t cycle) {
    zero_strobes += cycle >= abort_cycle && strb == 0;
  };
  bool hold_b = false;
  writer.hold_b = [&hold_b] { return hold_b; };
  unsigned on_pins_seen = 0, owed_rounds = 0;
  for (unsigned round = 0; round < rounds; round++) {
    // Aborted batch and the batch behind it
    Injection abort;
    abort.abort = true;
    BatchSpec spec = spec_of({message(2000), message(300)});
    if (sweep) {
      spec.field = round % 2 ? kKoalaBear : kBabyBear;
      spec.montgomery = round % 2;
    }
    BatchConfig config;
    host.post(s.build(spec, &config), abort);
    BatchSpec next = spec_of({message(64), message(700), message(0), message(55)}, spec.layout);
    next.field = spec.field == kGoldilocks ? kBabyBear : kGoldilocks;
    next.montgomery = false;
    host.post(s.build(next));
    const uint64_t trace_beats = uint64_t{config.height} * kCells * cell_bytes(config.field) / 32;
    const uint64_t after = writer.beats + (sweep ? s.random(0, trace_beats * 3 / 4) : g_args.num("after_beats", 0));
    const uint64_t lead = sweep ? s.random(0, 80) : g_args.num("lead", 40);

    abort_cycle = ~uint64_t{0};
    zero_strobes = 0;
    h.watchdog = h.cycle + std::max<uint64_t>(600000, 3 * budget(host));
    host.doorbell();
    h.run_until([&] { return writer.beats >= after; }, 200000, std::to_string(after) + " W beats");
    hold_b = true;
    h.run_until([&] { return writer.outstanding() >= 32; }, 100000, "32 write bursts outstanding");

    // WREADY low from here, the abort inside the hold
    const uint64_t held_from = h.cycle;
    writer.hold_w_window(held_from, ~uint64_t{0} >> 1);
    if (on_pins) h.run_until([&] { return writer.w_waiting(); }, 5000, "a W beat waiting on the pins");
    h.run(lead);
    const bool waiting = writer.w_waiting();
    const uint64_t owed = writer.announced - writer.beats;
    const AxilMaster::Result r = h.access(0, {true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0});
    if (writer.outstanding() != 32) {
      fail("test setup: write bursts outstanding at the abort", host.running(), "32",
           std::to_string(writer.outstanding()));
    }
    if (on_pins && !waiting) fail("test setup: no W beat on the pins at the abort", host.running());
    if (owed == 0 && !sweep) fail("test setup: no W beat owed at the abort", host.running());
    on_pins_seen += waiting;
    owed_rounds += owed > 0;
    std::printf("round %u: abort accepted at cycle %llu with %zu write bursts outstanding, %llu W beats owed, "
                "WVALID %s, WREADY low since cycle %llu\n",
                round, static_cast<unsigned long long>(r.write_cycle), writer.outstanding(),
                static_cast<unsigned long long>(owed), waiting ? "high" : "low",
                static_cast<unsigned long long>(held_from));
    abort_cycle = r.write_cycle;
    writer.hold_w_window(held_from, r.write_cycle + hold - held_from);
    h.run_until([&] { return h.cycle >= r.write_cycle + hold; }, hold + 10, "the end of the WREADY hold");
    h.run(100);
    hold_b = false;
    host.drain(std::max<uint64_t>(200000, budget(host)));
    std::printf("round %u: %llu W beats with WSTRB zero from the abort on\n", round,
                static_cast<unsigned long long>(zero_strobes));

    const Expected& aborted = host.done[host.done.size() - 2];
    expect_status(aborted, kStatusAborted);
    if (host.done.back().batch.status != kStatusOk) fail("batch after the abort", host.done.back().stimulus);
    check_err_log(h, 0, aborted);
  }
  writer.hold_b = nullptr;
  writer.watch_w = nullptr;
  if (owed_rounds == 0) fail("test setup: no abort met an owed W beat");

  run_one(h, s, s.build(spec_of({message(120)})));
  check_counters(h);
  h.pass(std::to_string(rounds) + " aborts with 32 bursts outstanding and WREADY held " + std::to_string(hold) +
         " cycles past them, " + std::to_string(on_pins_seen) + " with a W beat on the pins");
}

// Good batches whose layout changes from one batch to the next, each on its
// own doorbell, through every field and both encodings. A column-major
// Goldilocks batch is followed by a row-major one in every other pair.
void test_layout_switch(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  struct Shape {
    int layout, field;
    bool mont;
  };
  const Shape shapes[] = {{kColMajor, kGoldilocks, false}, {kRowMajor, kKoalaBear, true},
                          {kColMajor, kBabyBear, true},    {kRowMajor, kGoldilocks, false},
                          {kColMajor, kGoldilocks, false}, {kRowMajor, kBabyBear, false},
                          {kColMajor, kKoalaBear, false},  {kRowMajor, kBabyBear, true}};
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 2));
  for (unsigned round = 0; round < rounds; round++) {
    for (const Shape& shape : shapes) {
      BatchSpec spec = s.random_spec(1, 4, 900, shape.layout, shape.field, shape.mont);
      const Expected& x = run_one(h, s, s.build(spec));
      if (x.batch.status != kStatusOk) fail("batch after a layout change", x.stimulus, "status 0", x.batch.describe());
    }
  }
  check_counters(h);
  h.pass(std::to_string(rounds * 8) + " batches alternating row-major and column-major");
}

// Reset while an AR, an AW and a W beat each wait on the pins, with the
// memory port reset alongside, then good batches. The outputs are flops, so
// the waiting beats stay on the pins until the first edge in reset, and from
// that edge every VALID and READY output and irq must be low.
void test_reset_pins(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  ReadSlave& reader = h.reader(0);
  WriteSlave& writer = h.writer(0);
  std::vector<EntrySpec> entries;
  for (int k = 0; k < 24; k++) entries.push_back(message(s.random(40, 180)));
  host.post(s.build(spec_of(entries)));
  host.doorbell();
  h.watchdog = h.cycle + 400000;
  h.run_until([&] { return writer.beats >= g_args.num("reset_beats", 2000); }, 100000, "W beats before the holds");

  // AR first, since reads come only as the buffer drains
  bool hold_aw = false, hold_w = false;
  reader.hold_ar = [] { return true; };
  writer.hold_aw = [&hold_aw] { return hold_aw; };
  writer.hold_w = [&hold_w] { return hold_w; };
  h.run_until([&] { return reader.ar_waiting(); }, 200000, "an AR waiting on the pins");
  hold_aw = true;
  h.run_until([&] { return writer.aw_waiting(); }, 20000, "an AW waiting on the pins beside the AR");
  hold_w = true;
  h.run_until([&] { return writer.w_waiting(); }, 20000, "a W beat waiting on the pins beside the AR and the AW");
  if (!reader.ar_waiting() || !writer.aw_waiting()) fail("test setup: AR or AW no longer waiting");
  const Port& p = h.port(0);
  std::printf("reset at cycle %llu with AR addr %s, AW addr %s and a W beat waiting, %zu writes and %zu reads "
              "outstanding\n",
              static_cast<unsigned long long>(h.cycle), hex(*p.araddr).c_str(), hex(*p.awaddr).c_str(),
              writer.outstanding(), reader.outstanding());
  const bool ar_valid = *p.arvalid, aw_valid = *p.awvalid, w_valid = *p.wvalid;
  const uint64_t ar_addr = *p.araddr, aw_addr = *p.awaddr;
  const uint32_t w_strobe = *p.wstrb;
  unsigned reset_cycles = 0;
  h.watch_reset = [&](int, bool first) {
    reset_cycles++;
    if (!first) return;
    if (*p.arvalid != ar_valid || *p.awvalid != aw_valid || *p.wvalid != w_valid || *p.araddr != ar_addr ||
        *p.awaddr != aw_addr || *p.wstrb != w_strobe) {
      fail("outputs changed before the first edge in reset", "reset with AR, AW and W waiting",
           "AR " + hex(ar_addr) + ", AW " + hex(aw_addr) + " and W still presented",
           "ARVALID " + std::to_string(*p.arvalid) + " addr " + hex(*p.araddr) + ", AWVALID " +
               std::to_string(*p.awvalid) + " addr " + hex(*p.awaddr) + ", WVALID " + std::to_string(*p.wvalid));
    }
  };
  h.check_ready_always = true;
  h.reset(0, 10);
  h.watch_reset = nullptr;
  if (reset_cycles != 10) fail("test setup: reset cycles seen", "", "10", std::to_string(reset_cycles));
  reader.hold_ar = nullptr;
  writer.hold_aw = nullptr;
  writer.hold_w = nullptr;

  bring_up(h, 0, s);
  host.post(s.build(spec_of({message(500), message(55)})));
  host.post(s.build(spec_of({message(100), message(0)}, kRowMajor, kGoldilocks)));
  run_posted(h);
  check_counters(h);
  h.pass("reset with AR, AW and W waiting, then good batches");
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

// Error combinations

// Source address of a message or continuation descriptor
uint64_t entry_addr(const Desc& d) { return d[4] | uint64_t{d[5] & 0xffff} << 32; }

// CNT_BLOCKS lies between the blocks of the good batches and that plus every
// block the failed batches could have hashed
void check_blocks(Harness& h, int i = 0) {
  uint64_t low = 0, high = 0;
  for (const Expected& x : h.host(i).done) {
    if (x.batch.status == kStatusOk) {
      low += x.batch.record[2] / x.batch.config.block_rows();
    } else {
      for (const Entry& e : x.batch.entries) high += e.blocks;
    }
  }
  const uint32_t v = h.read_reg(i, kRegCntBlocks);
  if (v < low || v > low + high) {
    fail("CNT_BLOCKS at the end of the test", "", std::to_string(low) + " to " + std::to_string(low + high),
         std::to_string(v));
  }
}

// DRING_HEAD and STATUS.HALTED against the model once the search has ended
void check_ring(Harness& h, const std::string& stimulus_text) {
  Host& host = h.host(0);
  h.run_until([&] { return (h.read_reg(0, kRegStatus) & 1) == 0; }, 20000, "STATUS.BUSY to fall");
  const uint32_t head = h.read_reg(0, kRegDringHead);
  if (head != host.model_rings.dring_head) {
    fail("DRING_HEAD after the batch", stimulus_text, hex(host.model_rings.dring_head), hex(head));
  }
  const bool halted = (h.read_reg(0, kRegStatus) & 2) != 0;
  if (halted != host.model_rings.halted) {
    fail("STATUS.HALTED after the batch", stimulus_text, std::to_string(host.model_rings.halted),
         std::to_string(halted));
  }
}

// A good batch after a failed one, in a field that changes with k
void run_good(Harness& h, Stimulus& s, unsigned k) {
  const int fields[] = {kBabyBear, kKoalaBear, kGoldilocks};
  const int field = fields[k % 3];
  BatchSpec spec = spec_of({message(s.random(0, 150)), message(s.random(0, 70))}, kRowMajor, field,
                           field != kGoldilocks && k % 2);
  spec.tag = static_cast<uint16_t>(0x700 + k);
  const Expected& x = run_one(h, s, s.build(spec));
  if (x.batch.status != kStatusOk) fail("test setup: the good batch is not good", x.stimulus);
}

// Swaps the expected record of the batch in flight to ABORTED when its record
// carries status 5 and an abort was written for it. Every other status is
// compared with the model's record as it stands.
struct AbortSwap {
  bool armed = false;
  uint8_t status = 0xff;
  unsigned records = 0;
  void install(Harness& h) {
    Host& host = h.host(0);
    const uint64_t cring = host.rings.cring_base;
    const uint64_t cring_end = cring + 32ull * host.rings.cring_size();
    h.writer(0).watch_w = [this, &host, cring, cring_end](uint64_t addr, const uint32_t* data, uint32_t, uint64_t) {
      if (addr < cring || addr >= cring_end) return;
      records++;
      status = static_cast<uint8_t>(data[0]);
      if (armed && status == kStatusAborted && !host.expected.empty()) expect_aborted(host.expected.front());
      armed = false;
    };
  }
};

// Cycles of one batch seen on the AXI ports
struct Phases {
  uint64_t start_ar = 0;  // AR of the line that holds the batch-start
  bool start_split = false;  // that burst ends at a 4 KiB boundary, so a second AR may follow
  uint64_t start_r = 0;   // R beat of the batch-start
  uint64_t run = 0;       // first AR outside the ring or first AW of the batch's regions
  uint64_t line_r = 0;    // last R beat of the line that holds the batch-start
  uint64_t desc_r = 0;    // last descriptor R beat
  uint64_t trace_beats = 0;
};

void watch_phases(Harness& h, Phases& p, const uint64_t& start_addr) {
  Host& host = h.host(0);
  const uint64_t ring = host.rings.dring_base, ring_end = ring + 32ull * host.rings.dring_size();
  const uint64_t cring = host.rings.cring_base, cring_end = cring + 32ull * host.rings.cring_size();
  h.reader(0).watch_ar = [&p, &start_addr, ring, ring_end](const Burst& b, uint64_t cycle) {
    const bool in_ring = b.addr >= ring && b.addr < ring_end;
    if (in_ring && !p.start_ar && start_addr >= b.addr && start_addr < b.addr + 32ull * (b.len + 1)) {
      p.start_ar = cycle;
      p.start_split = (b.addr + 32ull * (b.len + 1)) % 4096 == 0;
    }
    if (!in_ring && !p.run) p.run = cycle;
  };
  h.reader(0).watch_r = [&p, &start_addr, ring, ring_end](const Burst& b, uint64_t addr, uint8_t, uint64_t cycle) {
    if (addr < ring || addr >= ring_end) return;
    if (addr == start_addr && !p.start_r) p.start_r = cycle;
    if (p.start_r && !p.line_r && b.beats == b.len) p.line_r = cycle;
    p.desc_r = cycle;
  };
  h.writer(0).watch_aw = [&p, cring, cring_end](const Burst& b, uint64_t cycle) {
    if (b.addr >= cring && b.addr < cring_end) return;
    p.trace_beats += b.len + 1;
    if (!p.run) p.run = cycle;
  };
}

void unwatch(Harness& h) {
  h.reader(0).watch_ar = nullptr;
  h.reader(0).watch_r = nullptr;
  h.reader(0).hold_r = nullptr;
  h.reader(0).latency = nullptr;
  h.writer(0).watch_aw = nullptr;
  h.writer(0).watch_w = nullptr;
  h.writer(0).watch_b = nullptr;
  h.writer(0).hold_b_of = nullptr;
  h.writer(0).bresp = nullptr;
}

// Aborts across the check pass. Descriptor lines come 200 cycles after their
// AR, so a batch of 12 descriptors spends several hundred cycles checking.
// An abort written before the batch-start's AR finds no batch and must leave
// it alone, and one written in the AR's cycle or later must end it with
// status 5. Where the line read may be split at a 4 KiB boundary either
// outcome is allowed up to the batch-start's R beat, and a later abort may
// never be the one that has no effect. The second part aborts a check pass
// that waits for the doorbell: the search then reaches the tail and the ring
// halts there, and the host restarts it at the batch once it is posted in
// full.
void test_abort_check(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  ReadSlave& reader = h.reader(0);
  const uint64_t ring = host.rings.dring_base, ring_end = ring + 32ull * host.rings.dring_size();
  std::mt19937_64 delays(s.random(0, ~0ull));
  reader.latency = [&](const Burst& b) -> unsigned {
    if (b.addr >= ring && b.addr < ring_end) return 200;
    return std::uniform_int_distribution<unsigned>(1, 120)(delays);
  };
  AbortSwap swap;
  swap.install(h);
  Phases phases;
  uint64_t start_addr = 0;
  watch_phases(h, phases, start_addr);
  const AxilMaster::Access abort_write{true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0};

  auto check_batch = [&] {
    std::vector<EntrySpec> entries;
    for (int k = 0; k < 10; k++) entries.push_back(message(s.random(0, 50), static_cast<int64_t>(s.random(0, 4095))));
    BatchSpec spec = spec_of(entries);
    spec.tag = static_cast<uint16_t>(s.random(1, 0xffff));
    spec.extra_rows = 64;
    return s.build(spec);
  };

  struct Point {
    int64_t abort_at;  // from the batch-start's R beat
    int64_t start_ar, run, line_r;
    uint8_t status;
    uint64_t trace_beats;
    uint64_t start_r;  // cycle of the batch-start's R beat
    bool start_split;
  };
  // One batch with an abort started offset cycles after the doorbell's
  // write, or none for a negative offset
  auto run_point = [&](int64_t offset) {
    h.watchdog = h.cycle + 400000;
    host.post(check_batch());
    const std::string stimulus_text = host.expected.front().stimulus;
    start_addr = host.rings.desc_addr(host.expected.front().batch.start_index);
    phases = Phases();
    swap.records = 0;
    swap.armed = offset >= 0;
    host.doorbell();
    uint64_t abort_cycle = 0;
    if (offset >= 0) {
      h.run(static_cast<uint64_t>(offset));
      abort_cycle = h.access(0, abort_write).write_cycle;
    }
    host.drain(budget(host));
    const Expected& x = host.done.back();
    if (swap.records != 1) fail("completion record beats for one batch", x.stimulus, "1", std::to_string(swap.records));
    if (!phases.start_r) fail("test setup: no R beat of the batch-start seen", stimulus_text);
    Point p{static_cast<int64_t>(abort_cycle) - static_cast<int64_t>(phases.start_r),
            static_cast<int64_t>(phases.start_ar) - static_cast<int64_t>(phases.start_r),
            phases.run ? static_cast<int64_t>(phases.run) - static_cast<int64_t>(phases.start_r) : INT64_MAX,
            static_cast<int64_t>(phases.line_r) - static_cast<int64_t>(phases.start_r), swap.status,
            phases.trace_beats, phases.start_r, phases.start_split};
    if (x.batch.status == kStatusOk) {
      expect_err_log_empty(h, x.stimulus);
    } else {
      check_err_log(h, 0, x);
    }
    check_ring(h, x.stimulus);
    return p;
  };

  const Point calibration = run_point(-1);
  const int64_t start_r = static_cast<int64_t>(phases.start_r - host.doorbell_cycle);
  std::printf("calibration: batch-start R beat %lld cycles after the doorbell, its AR at %+lld, run pass from "
              "%+lld\n",
              static_cast<long long>(start_r), static_cast<long long>(calibration.start_ar),
              static_cast<long long>(calibration.run));
  // Offsets from the doorbell: the first cycles, every cycle around the
  // batch-start's R beat, then across the check pass into the run pass
  std::vector<int64_t> offsets;
  for (int64_t k = 0; k <= 8; k += 2) offsets.push_back(k);
  for (int64_t k = start_r - 12; k <= start_r + 8; k++) offsets.push_back(k);
  for (int64_t k = start_r + 20; k <= start_r + calibration.run + 200; k += 30) offsets.push_back(k);
  std::vector<Point> points;
  std::vector<std::string> dropped;
  unsigned before = 0, window = 0, in_check = 0, in_run = 0;
  for (size_t n = 0; n < offsets.size(); n++) {
    const Point p = run_point(offsets[n]);
    const std::string where = "abort written " + std::to_string(p.abort_at) +
                              " cycles after the batch-start's R beat (cycle " + std::to_string(p.start_r) +
                              "), its AR at " + std::to_string(p.start_ar) +
                              ", the line's last R beat at " + std::to_string(p.line_r) + ", run pass " +
                              (p.run == INT64_MAX ? "never" : "from " + std::to_string(p.run));
    std::printf("sweep: %s: status %u, %llu trace beats issued\n", where.c_str(), unsigned{p.status},
                static_cast<unsigned long long>(p.trace_beats));
    if (p.status != kStatusOk && p.status != kStatusAborted) {
      fail("record status in the sweep", where, "0 or 5", std::to_string(p.status));
    }
    if (p.abort_at < p.start_ar && p.status != kStatusOk) {
      fail("abort written before the batch-start was requested ended the batch", where, "status 0", "status 5");
    }
    // Reported at the end, so that the doorbell waits below still run. A
    // split line read counts from its second AR, which this test does not
    // single out, so there the abort must only win after the R beat.
    const int64_t binding_from = p.start_split ? 1 : p.start_ar;
    if (p.abort_at >= binding_from && p.status != kStatusAborted) dropped.push_back(where);
    if (p.abort_at < p.start_ar) {
      before++;
    } else if (p.abort_at <= 0) {
      window++;
    } else if (p.abort_at < p.run) {
      in_check++;
    } else {
      in_run++;
    }
    points.push_back(p);
    // An abort without effect must not reach the next batch either
    run_good(h, s, static_cast<unsigned>(n));
  }
  std::sort(points.begin(), points.end(), [](const Point& a, const Point& b) { return a.abort_at < b.abort_at; });
  for (size_t k = 1; k < points.size(); k++) {
    if (points[k - 1].status == kStatusAborted && points[k].status == kStatusOk) {
      dropped.push_back("abort at " + std::to_string(points[k].abort_at) + " had no effect after one at " +
                        std::to_string(points[k - 1].abort_at) + " had ended its batch");
    }
  }
  if (in_check < 8) fail("test setup: aborts inside the check pass", "", "at least 8", std::to_string(in_check));

  // Check pass waiting for the doorbell. The first part of the batch is
  // posted, the block reads it and waits, and the abort ends the wait.
  struct Wait {
    unsigned posted;  // descriptors posted before the abort, batch-start included
    unsigned delay;   // cycles from the last descriptor R beat to the abort
  };
  unsigned waits = 0;
  for (const Wait w : {Wait{1, 20}, Wait{3, 400}, Wait{5, 1500}}) {
    h.watchdog = h.cycle + 400000;
    BatchConfig config;
    BatchSpec spec = spec_of({message(s.random(0, 200)), message(s.random(0, 200)), message(s.random(0, 200)),
                              message(s.random(0, 200))});
    spec.tag = static_cast<uint16_t>(0x5a00 + waits);
    const std::vector<Desc> descs = s.build(spec, &config);
    const uint32_t start = host.rings.dring_tail;
    const std::vector<Desc> first(descs.begin(), descs.begin() + w.posted);
    const std::vector<Desc> rest(descs.begin() + w.posted, descs.end());
    host.post(first);
    if (!host.expected.empty()) fail("test setup: the model runs a batch that is not posted in full");
    std::printf("wait: %u of %zu descriptors posted, abort %u cycles after the last descriptor read\n", w.posted,
                descs.size(), w.delay);
    start_addr = host.rings.desc_addr(start);
    phases = Phases();
    swap.records = 0;
    swap.armed = false;

    // The record the specification gives for the aborted wait
    Expected x;
    Batch& b = x.batch;
    b.start_index = start;
    b.config = config;
    b.status = kStatusAborted;
    b.record_entries = config.count - 2;
    b.record_addr = host.model_rings.record_addr();
    b.record = {kStatusAborted | uint32_t{config.tag} << 16,
                start & (host.rings.dring_size() - 1),
                0,
                b.record_entries,
                0,
                0,
                0,
                ((host.model_rings.cring_tail >> host.model_rings.cring_log2) & 1) ^ 1};
    b.record_care.fill(0xffffffff);
    b.irq_bits = 7;
    b.halts = true;
    b.next_head = host.rings.dring_tail;
    x.stimulus = "  batch-start index " + std::to_string(start) + " count " + std::to_string(config.count) +
                 ", descriptors posted " + std::to_string(w.posted) + ", abort while the check pass waits\n";
    host.expected.push_back(x);
    Rings& m = host.model_rings;
    m.cring_tail = (m.cring_tail + 1) & (2 * m.cring_size() - 1);
    m.dring_head = b.next_head;
    m.halted = true;

    const uint64_t blocks_before = h.read_reg(0, kRegCntBlocks);
    const uint64_t beats_before = h.writer(0).beats;
    host.doorbell();
    // Every posted descriptor read, and the reads quiet for 300 cycles
    h.run_until([&] { return phases.desc_r && reader.outstanding() == 0 && h.cycle > phases.desc_r + 300; }, 20000,
                "the check pass to read the posted descriptors");
    if (phases.run || h.writer(0).beats != beats_before) {
      fail("run pass started before the batch-end was posted", x.stimulus, "descriptor reads only",
           std::to_string(h.writer(0).beats - beats_before) + " W beats");
    }
    h.run(w.delay);
    h.access(0, abort_write);
    // The search reaches the tail, so the ring halts after the record
    h.run_until([&] { return (h.read_reg(0, kRegStatus) & 2) != 0; }, 20000, "STATUS.HALTED after the aborted wait");
    const uint32_t irq = h.read_reg(0, kRegIrqStatus);
    if ((irq & 7) != 7) fail("IRQ_STATUS after the aborted wait", x.stimulus, "0x7", hex(irq));
    host.drain(20000);
    if (swap.records != 1) {
      fail("completion record beats for the aborted wait", x.stimulus, "1", std::to_string(swap.records));
    }
    if (h.writer(0).beats != beats_before + 1) {
      fail("W beats of a batch aborted in its check pass", x.stimulus, "the record alone",
           std::to_string(h.writer(0).beats - beats_before) + " beats");
    }
    check_err_log(h, 0, host.done.back());
    check_ring(h, x.stimulus);
    if (h.read_reg(0, kRegCntBlocks) != blocks_before) {
      fail("CNT_BLOCKS moved for a batch aborted in its check pass", x.stimulus);
    }

    // The rest of the batch, then a restart at its batch-start
    host.post(rest);
    host.doorbell();
    h.write_reg(0, kRegDringHead, start);
    host.rings.dring_head = start;
    host.model_rings.dring_head = start;
    host.restart();
    if (host.expected.size() != 1 || host.expected.front().batch.status != kStatusOk) {
      fail("test setup: the model does not rerun the batch after the restart", x.stimulus);
    }
    host.drain(budget(host));
    check_ring(h, host.done.back().stimulus);
    waits++;
  }
  unwatch(h);
  run_good(h, s, 99);
  check_counters(h);
  check_blocks(h);
  if (!dropped.empty()) {
    std::string list;
    for (const std::string& d : dropped) list += "  " + d + "\n";
    fail(std::to_string(dropped.size()) + " aborts written once the batch was running had no effect", list,
         "status 5", "status 0");
  }
  h.pass(std::to_string(points.size()) + " sweep points (" + std::to_string(before) + " before the fetch, " +
         std::to_string(window) + " during it, " + std::to_string(in_check) + " in the check pass, " +
         std::to_string(in_run) + " in the run pass), " + std::to_string(waits) + " aborted doorbell waits");
}

// Abort against a read error and, separately, a write error. The failing R
// beat or B is held and released at cycle T, and the abort's register write
// is started around T, so that its write handshake (cycle A) falls before,
// in and after the cycle E of the error's own handshake on the AXI port. We
// take those two cycles as the ones that count: from A = E on the error must
// win with its own fields, and an abort may never win once an error has won
// at an earlier A. Before E either outcome is allowed, since the time from
// the CTRL write to the stop is not specified, but the sweep must show the
// abort winning somewhere.
void test_abort_error(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  AbortSwap swap;
  swap.install(h);
  const AxilMaster::Access abort_write{true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0};
  bool released = false;
  uint64_t due = 0, error_cycle = 0, failing = 0;

  struct Point {
    int64_t at;  // A - E
    uint8_t status;
  };
  auto run_point = [&](bool write, int64_t offset, unsigned n) -> Point {
    h.watchdog = h.cycle + 300000;
    BatchSpec spec = spec_of({message(s.random(200, 400), static_cast<int64_t>(s.random(0, 4095))),
                              message(s.random(0, 100))});
    spec.tag = static_cast<uint16_t>(0x3000 + n);
    spec.extra_rows = 64;
    const std::vector<Desc> descs = s.build(spec);
    const uint8_t resp = static_cast<uint8_t>(2 + n % 2);
    released = false;
    due = error_cycle = failing = 0;
    Injection injection;
    if (!write) {
      failing = (entry_addr(descs[1]) + 96) & ~uint64_t{31};
      h.memory.read_faults[failing] = {resp, -1};
      h.reader(0).hold_r = [&](const Burst&, uint64_t addr) {
        if (addr != failing || released) return false;
        if (!due) due = h.cycle;
        return true;
      };
      h.reader(0).watch_r = [&](const Burst&, uint64_t addr, uint8_t r, uint64_t cycle) {
        if (addr == failing && r && !error_cycle) error_cycle = cycle;
      };
    } else {
      injection.write_error = true;
      auto count = std::make_shared<unsigned>(0);
      h.writer(0).bresp = [&, count, resp](const Burst& b) -> uint8_t {
        if (++*count != 5) return 0;
        failing = b.addr;
        return resp;
      };
      h.writer(0).hold_b_of = [&](const Burst& b) {
        if (b.resp == 0 || released) return false;
        if (!due) due = h.cycle;
        return true;
      };
      h.writer(0).watch_b = [&](const Burst& b, uint64_t cycle) {
        if (b.resp && !error_cycle) error_cycle = cycle;
      };
    }
    host.post(descs, injection);
    const std::string stimulus_text = host.expected.front().stimulus;
    swap.armed = true;
    swap.records = 0;
    host.doorbell();
    h.run_until([&] { return due != 0; }, 100000, write ? "the failing B to be due" : "the failing R beat to be due");
    const uint64_t release = h.cycle + 40;
    const uint64_t abort_start = static_cast<uint64_t>(static_cast<int64_t>(release) + offset);
    bool started = false;
    while (!error_cycle || !started || h.axil(0).busy()) {
      if (h.cycle == release) released = true;
      if (h.cycle == abort_start) {
        h.start_access(0, abort_write);
        started = true;
      }
      h.step();
      if (h.cycle > release + 5000) fail("test setup: the error response was never taken", stimulus_text);
    }
    const uint64_t abort_cycle = h.axil(0).result().write_cycle;
    host.drain(budget(host));
    const Expected& x = host.done.back();
    if (swap.records != 1) fail("completion record beats for one batch", x.stimulus, "1", std::to_string(swap.records));
    check_err_log(h, 0, x);
    check_ring(h, x.stimulus);
    h.memory.read_faults.clear();
    h.reader(0).hold_r = nullptr;
    h.reader(0).watch_r = nullptr;
    h.writer(0).bresp = nullptr;
    h.writer(0).hold_b_of = nullptr;
    h.writer(0).watch_b = nullptr;
    return {static_cast<int64_t>(abort_cycle) - static_cast<int64_t>(error_cycle), swap.status};
  };

  unsigned n = 0;
  std::string summary;
  for (const bool write : {false, true}) {
    const uint8_t error_status = write ? kStatusWriteError : kStatusReadError;
    const char* kind = write ? "write error" : "read error";
    // Every offset from 24 cycles before the release to 6 after, then the
    // cycles around the meet once more, since R and B gaps move E a little
    std::vector<int64_t> offsets;
    for (int64_t k = -24; k <= 6; k++) offsets.push_back(k);
    for (int64_t k = -4; k <= 2; k++) offsets.push_back(k);
    std::vector<Point> points;
    for (const int64_t offset : offsets) {
      const Point p = run_point(write, offset, n);
      const std::string where = std::string("abort written ") + std::to_string(p.at) + " cycles after the " + kind;
      std::printf("sweep: %s: status %u\n", where.c_str(), unsigned{p.status});
      if (p.status != error_status && p.status != kStatusAborted) {
        fail("record status in the sweep", where, std::to_string(error_status) + " or 5", std::to_string(p.status));
      }
      if (p.at >= 0 && p.status != error_status) {
        fail(std::string("abort in or after the cycle of the ") + kind + " won", where, std::to_string(error_status),
             std::to_string(p.status));
      }
      points.push_back(p);
      run_good(h, s, n);
      n++;
    }
    std::sort(points.begin(), points.end(), [](const Point& a, const Point& b) { return a.at < b.at; });
    int64_t last_abort = INT64_MIN;
    unsigned same = 0;
    for (size_t k = 0; k < points.size(); k++) {
      if (points[k].at == 0) same++;
      if (points[k].status == kStatusAborted) last_abort = points[k].at;
      if (k && points[k - 1].status == error_status && points[k].status == kStatusAborted) {
        fail(std::string("abort won after an earlier abort had lost to the ") + kind,
             "aborts at " + std::to_string(points[k - 1].at) + " and " + std::to_string(points[k].at) +
                 " cycles after the error",
             std::to_string(error_status), "5");
      }
    }
    if (last_abort == INT64_MIN) {
      fail(std::string("test setup: no abort won against the ") + kind, "", "status 5 at the earliest points",
           "the error at every point");
    }
    if (same == 0) fail(std::string("test setup: no abort in the cycle of the ") + kind);
    std::printf("%s: the latest abort that won came %lld cycles after the error, %u aborts in its cycle\n", kind,
                static_cast<long long>(last_abort), same);
    summary += std::string(summary.empty() ? "" : ", ") + kind + ": latest winning abort at " +
               std::to_string(last_abort) + ", " + std::to_string(same) + " in the same cycle";
  }
  unwatch(h);
  run_good(h, s, n);
  check_counters(h);
  check_blocks(h);
  h.pass(std::to_string(n) + " sweep points; " + summary);
}

// The expected record of a batch whose first error is a failed B. The B's
// response and address are filled in when it returns.
void expect_write_error(Expected& x) {
  Batch& b = x.batch;
  b.status = kStatusWriteError;
  b.blocks.clear();
  b.results.clear();
  b.counts.fill(0);
  b.reason = 0;
  b.offset = 0;
  b.resp = 0;
  b.error_addr = 0;
  b.record[0] = (b.record[0] & ~0xffu) | kStatusWriteError;
  b.record[2] = 0;
  b.record[4] = 0;
  b.record[5] = 0;
  b.record[6] = 0;
  b.irq_bits = 3;
}

// Two faults in one batch, and failed batches back to back. The first fault
// decides the record. Within the check pass that is the first in ring order,
// in the run pass the first error response on the ports, and a fault that
// the check pass finds always comes before the run pass's reads. ERR_LOG
// keeps the first error until it is cleared.
void test_two_faults(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  unsigned cases = 0;

  // Runs what is posted, restarts a halted ring, and checks every batch of
  // the case against the statuses the model was meant to predict
  auto run_case = [&](const char* name, const std::vector<uint8_t>& statuses) {
    std::printf("case %u: %s\n", cases, name);
    const size_t first = host.done.size();
    if (host.expected.size() != statuses.size()) {
      fail(std::string("test setup: batches of the case ") + name, "", std::to_string(statuses.size()),
           std::to_string(host.expected.size()));
    }
    for (size_t k = 0; k < statuses.size(); k++) {
      if (host.expected[k].batch.status != statuses[k]) {
        fail(std::string("test setup: the model does not predict the case ") + name, host.expected[k].stimulus,
             "status " + std::to_string(statuses[k]), host.expected[k].batch.describe());
      }
    }
    run_posted(h);
    const Expected* logged = nullptr;
    for (size_t k = first; k < host.done.size() && !logged; k++) {
      if (host.done[k].batch.status != kStatusOk) logged = &host.done[k];
    }
    if (logged) check_err_log(h, 0, *logged);
    check_ring(h, host.done.back().stimulus);
    h.memory.read_faults.clear();
    unwatch(h);
    if (host.model_rings.halted) {
      const size_t halted = host.done.size();
      h.write_reg(0, kRegDringHead, host.model_rings.dring_head);
      host.restart();
      h.watchdog = h.cycle + budget(host) + 20000;
      host.drain(budget(host));
      check_ring(h, host.done.back().stimulus);
      for (size_t k = halted; k < host.done.size(); k++) {
        if (host.done[k].batch.status == kStatusOk) continue;
        if (k == halted) check_err_log(h, 0, host.done[k]);
      }
    }
    run_good(h, s, cases++);
  };
  auto build = [&](std::vector<EntrySpec> entries, BatchConfig* config = nullptr) {
    BatchSpec spec = spec_of(std::move(entries));
    spec.tag = static_cast<uint16_t>(0x2f00 + cases);
    spec.extra_rows = 64;
    return s.build(spec, config);
  };
  auto beat_of = [](const Desc& d, uint64_t offset) { return (entry_addr(d) + offset) & ~uint64_t{31}; };

  // Two read errors on different messages: the first message's wins
  {
    const std::vector<Desc> d = build({message(400), message(100), message(300)});
    h.memory.read_faults[beat_of(d[1], 200)] = {2, -1};
    h.memory.read_faults[beat_of(d[3], 100)] = {3, -1};
    host.post(d);
    run_case("read errors on messages 0 and 2", {kStatusReadError});
  }
  // A chaining state that fails, then a message beat of a later entry
  {
    const std::vector<Desc> d = build({message(50), continuation(2), message(300)});
    h.memory.read_faults[d[2][6] | uint64_t{d[2][7] & 0xffff} << 32] = {3, -1};
    h.memory.read_faults[beat_of(d[3], 0)] = {2, -1};
    host.post(d);
    run_case("read errors on a chaining state and a later message", {kStatusReadError});
  }

  // A read error, then a write error on a B held until after it, and the
  // other way round. The R beat or B that must come second is held until 20
  // cycles after the first error's handshake.
  for (const bool read_first : {true, false}) {
    const std::vector<Desc> d = build({message(300), message(200)});
    const uint64_t read_beat = beat_of(d[1], 64);
    h.memory.read_faults[read_beat] = {2, -1};
    uint64_t failing = 0, read_cycle = 0, write_cycle = 0;
    bool ordered = false;
    auto count = std::make_shared<unsigned>(0);
    h.writer(0).bresp = [&, count](const Burst& b) -> uint8_t {
      if (++*count != 3) return 0;
      failing = b.addr;
      return 3;
    };
    h.reader(0).watch_r = [&](const Burst&, uint64_t addr, uint8_t r, uint64_t cycle) {
      if (addr == read_beat && r && !read_cycle) read_cycle = cycle;
    };
    h.writer(0).watch_b = [&](const Burst& b, uint64_t cycle) {
      if (b.resp && !write_cycle) write_cycle = cycle;
    };
    if (read_first) {
      h.reader(0).hold_r = [&](const Burst&, uint64_t addr) { return addr == read_beat && !failing; };
      h.writer(0).hold_b_of = [&](const Burst& b) { return b.resp && (!read_cycle || h.cycle < read_cycle + 20); };
    } else {
      h.reader(0).hold_r = [&](const Burst&, uint64_t addr) {
        return addr == read_beat && (!write_cycle || h.cycle < write_cycle + 20);
      };
    }
    Injection injection;
    injection.write_error = true;
    host.post(d, injection);
    if (!read_first) expect_write_error(host.expected.back());
    const uint64_t* first_cycle = read_first ? &read_cycle : &write_cycle;
    const uint64_t* second_cycle = read_first ? &write_cycle : &read_cycle;
    const std::string stimulus_text = host.expected.back().stimulus;
    auto check_order = [&] {
      if (!*first_cycle || (*second_cycle && *second_cycle <= *first_cycle)) {
        fail("test setup: the errors did not come in the intended order", stimulus_text,
             read_first ? "read error, then B error" : "B error, then read error",
             "read error at " + std::to_string(read_cycle) + ", B error at " + std::to_string(write_cycle));
      }
      ordered = true;
      std::printf("read error at cycle %llu, B error at cycle %llu\n", static_cast<unsigned long long>(read_cycle),
                  static_cast<unsigned long long>(write_cycle));
    };
    // The order is checked before the case's cleanup drops the watchers
    host.expected.back().injection.write_error = true;
    h.writer(0).watch_aw = [&](const Burst& b, uint64_t) {
      if (b.addr == host.expected.front().batch.record_addr) check_order();
    };
    run_case(read_first ? "a read error, then a write error" : "a write error, then a read error",
             {read_first ? kStatusReadError : kStatusWriteError});
    if (!ordered) fail("test setup: the order of the two errors was not checked", stimulus_text);
  }

  // A fault in the check pass and a read error in the run pass: the check
  // pass wins whatever the order of the entries
  {
    std::vector<Desc> d = build({message(100), message(300), message(40), message(10), message(70)});
    d[4][1] = 1;
    const uint32_t start = host.rings.dring_tail;
    h.memory.read_faults[host.rings.desc_addr(start + 2)] = {2, 1};
    host.post(d);
    run_case("descriptor read error at offset 2, reserved bit at offset 4", {kStatusReadError});
  }
  {
    std::vector<Desc> d = build({message(100), message(300), message(40), message(10)});
    d[4][1] = 1;
    h.memory.read_faults[beat_of(d[2], 100)] = {3, -1};
    host.post(d);
    run_case("message read error in entry 1, reserved bit in entry 3", {kStatusMalformed});
  }
  {
    std::vector<Desc> d = build({message(100), message(300), message(40), message(10)});
    d[1][1] = 1;
    const uint32_t start = host.rings.dring_tail;
    h.memory.read_faults[host.rings.desc_addr(start + 3)] = {3, -1};
    host.post(d);
    run_case("reserved bit at offset 1, descriptor read error at offset 3", {kStatusMalformed});
  }

  // Failed batches back to back under one doorbell. ERR_LOG keeps the first
  // batch's error, and the second batch's record carries its own.
  {
    BatchConfig second;
    const std::vector<Desc> a = build({message(300), message(100)});
    const std::vector<Desc> b = build({message(500), message(20)}, &second);
    h.memory.read_faults[beat_of(a[1], 150)] = {2, -1};
    const uint64_t trace = second.trace_base;
    const uint64_t trace_end = trace + uint64_t{kCells} * 4 * second.height;
    inject_b(h, 0, 3, [trace, trace_end](const Burst& burst) { return burst.addr >= trace && burst.addr < trace_end; });
    Injection injection;
    injection.write_error = true;
    host.post(a);
    host.post(b, injection);
    run_case("read error, then a batch with a write error", {kStatusReadError, kStatusWriteError});
  }
  {
    BatchConfig config;
    std::vector<Desc> a = build({message(30)}, &config);
    config.height = 63;
    a[0] = desc_start(config);
    std::vector<Desc> b = build({message(30), message(40)});
    b[2][0] |= 1u << 8;
    host.post(a);
    host.post(b);
    run_case("malformed height, then a batch with a reserved bit", {kStatusMalformed, kStatusMalformed});
  }
  {
    const std::vector<Desc> a = build({message(200)});
    const std::vector<Desc> b = build({message(40), continuation(1)});
    inject_b(h, 0, 2, [](const Burst&) { return true; });
    Injection injection;
    injection.write_error = true;
    h.memory.read_faults[b[2][6] | uint64_t{b[2][7] & 0xffff} << 32] = {2, -1};
    host.post(a, injection);
    host.post(b);
    run_case("write error, then a batch with a chaining state read error", {kStatusWriteError, kStatusReadError});
  }
  {
    const std::vector<Desc> a = build({message(100), message(100)});
    const std::vector<Desc> b = build({message(20), message(300)});
    const uint32_t start = host.rings.dring_tail;
    h.memory.read_faults[host.rings.desc_addr(start + 2)] = {3, 1, 1};
    h.memory.read_faults[beat_of(b[2], 250)] = {2, -1};
    host.post(a);
    host.post(b);
    run_case("run pass descriptor read error, then a batch with a message read error",
             {kStatusReadError, kStatusReadError});
  }
  {
    BatchConfig config;
    const std::vector<Desc> a = build({message(1500), message(100)});
    std::vector<Desc> b = build({message(100), message(200)}, &config);
    config.height = 65 * 2 + 10;
    b[0] = desc_start(config);
    Injection abort;
    abort.abort = true;
    host.post(a, abort);
    host.post(b);
    const std::string stimulus_text = host.expected.front().stimulus;
    h.watchdog = h.cycle + budget(host) + 20000;
    const uint64_t base = h.writer(0).beats;
    const size_t first = host.done.size();
    host.doorbell();
    h.run_until([&] { return h.writer(0).beats >= base + 300; }, 100000, "W beats before the abort");
    if (host.done.size() != first) fail("test setup: the first batch ended before the abort", stimulus_text);
    h.write_reg(0, kRegCtrl, kCtrlEnable | kCtrlAbort);
    std::printf("case %u: abort, then a batch that overflows\n", cases);
    host.drain(budget(host));
    if (host.done[first].batch.status != kStatusAborted || host.done[first + 1].batch.status != kStatusOverflow) {
      fail("test setup: the model does not predict an abort and an overflow", stimulus_text);
    }
    check_err_log(h, 0, host.done[first]);
    check_ring(h, host.done.back().stimulus);
    run_good(h, s, cases++);
  }
  unwatch(h);
  check_counters(h);
  check_blocks(h);
  h.pass(std::to_string(cases) + " cases");
}

// Descriptor reads issued while data bursts are outstanding. Data bursts get
// 150 to 400 cycles of R latency and descriptor lines 1 to 20, and the later
// batches are posted while the first one runs. Every descriptor AR with a
// message or continuation data burst outstanding is counted, and the test
// fails when there is none. A run of continuations across a line boundary is
// needed, because the run pass reads its next line only once the message
// reads ahead of it have returned.
void test_desc_outstanding(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  ReadSlave& reader = h.reader(0);
  const uint64_t ring = host.rings.dring_base, ring_end = ring + 32ull * host.rings.dring_size();
  auto in_ring = [ring, ring_end](uint64_t addr) { return addr >= ring && addr < ring_end; };
  std::mt19937_64 delays(s.random(0, ~0ull));
  // +msg_delay=lo:hi sets the message bursts' R latency
  unsigned lo = 150, hi = 400;
  if (g_args.has("msg_delay")) std::sscanf(g_args.get("msg_delay").c_str(), "%u:%u", &lo, &hi);
  reader.latency = [&](const Burst& b) -> unsigned {
    return in_ring(b.addr) ? std::uniform_int_distribution<unsigned>(1, 20)(delays)
                           : std::uniform_int_distribution<unsigned>(lo, hi)(delays);
  };
  // Outstanding bursts are sorted into message data, continuation block data
  // and chaining states by the descriptors' ranges
  std::set<uint64_t> chains;
  std::vector<std::pair<uint64_t, uint64_t>> blocks;
  auto is_block = [&blocks](uint64_t addr) {
    for (const auto& r : blocks) {
      if (addr + 32 > r.first && addr < r.second) return true;
    }
    return false;
  };
  unsigned desc_reads = 0, overlaps = 0, message_overlaps = 0, block_overlaps = 0, data_after_line = 0;
  size_t most = 0;
  reader.watch_ar = [&](const Burst& b, uint64_t) {
    size_t lines = 0, messages = 0, conts = 0;
    for (const Burst& p : reader.pending()) {
      if (in_ring(p.addr)) {
        lines++;
      } else if (is_block(p.addr)) {
        conts++;
      } else if (!chains.count(p.addr)) {
        messages++;
      }
    }
    if (!in_ring(b.addr)) {
      data_after_line += lines > 0;
      return;
    }
    desc_reads++;
    overlaps += messages + conts > 0;
    message_overlaps += messages > 0;
    block_overlaps += conts > 0;
    most = std::max(most, messages + conts);
  };

  auto odd = [&s] { return static_cast<int64_t>(2 * s.random(0, 2047) + 1); };
  // L marks a message of about 4 KiB, M one of 500 to 1,500 bytes, S one of
  // 0 to 100 bytes and C a continuation of 1 to 8 blocks. +pattern=...
  // replaces them.
  std::vector<std::string> patterns = g_args.all("pattern");
  if (patterns.empty()) {
    patterns = {"LSSSSSSCCCCCCCCCSSMSS", "SMSSSLSSSSSSSSSSSS", "CCCCCCCCLSSSSSSSMSSS", "SSSSCCCCCCCCCCCCCCCCCCLSS"};
  }
  uint64_t messages = 0;
  std::vector<std::vector<Desc>> batches;
  for (const std::string& pattern : patterns) {
    std::vector<EntrySpec> entries;
    for (const char* p = pattern.c_str(); *p; p++) {
      if (*p == 'C') {
        EntrySpec e = continuation(s.random(1, 8));
        e.offset = odd();
        entries.push_back(e);
        continue;
      }
      const uint64_t length = *p == 'L' ? s.random(3900, 4200) : *p == 'M' ? s.random(500, 1500) : s.random(0, 100);
      entries.push_back(message(length, odd()));
    }
    messages += entries.size();
    BatchSpec spec = spec_of(entries);
    spec.tag = static_cast<uint16_t>(0x1700 + batches.size());
    spec.extra_rows = static_cast<int64_t>(s.random(0, 40));
    batches.push_back(s.build(spec));
    for (const Desc& d : batches.back()) {
      if ((d[0] & 15) != kDescContinue) continue;
      chains.insert(d[6] | uint64_t{d[7] & 0xffff} << 32);
      blocks.push_back({entry_addr(d), entry_addr(d) + 64ull * d[2]});
    }
  }
  host.post(batches[0]);
  h.watchdog = h.cycle + 4 * budget(host) + 100000;
  host.doorbell();
  h.run(3000);
  for (size_t k = 1; k < batches.size(); k++) host.post(batches[k]);
  const uint64_t limit = budget(host);
  h.watchdog = h.cycle + limit + 20000;
  host.doorbell();
  host.drain(limit);
  reader.watch_ar = nullptr;
  reader.latency = nullptr;
  for (const Expected& x : host.done) {
    if (x.batch.status != kStatusOk) fail("batch ended with an error", x.stimulus, "status 0", x.batch.describe());
  }
  std::printf("%u descriptor reads, %u of them with data bursts outstanding (%u message data, %u continuation "
              "blocks), at most %zu; %u data reads with a descriptor line outstanding\n",
              desc_reads, overlaps, message_overlaps, block_overlaps, most, data_after_line);
  if (overlaps == 0) {
    fail("no descriptor read went out while a data burst was outstanding", "", "at least 1",
         std::to_string(desc_reads) + " descriptor reads, none overlapping");
  }
  check_counters(h);
  h.pass(std::to_string(patterns.size()) + " batches, " + std::to_string(messages) + " entries, " +
         std::to_string(overlaps) + " of " + std::to_string(desc_reads) +
         " descriptor reads with data bursts outstanding (" + std::to_string(message_overlaps) + " message, " +
         std::to_string(block_overlaps) + " continuation)");
}

// Registers after reset

struct RegReset {
  uint32_t addr;
  const char* name;
  uint32_t value;
};

const RegReset kRegResets[] = {
    {kRegId, "ID", expected_id(0)},  {kRegCtrl, "CTRL", 0},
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
    expect_reg(h, ro, ro == kRegId ? expected_id(0) : 0, ones + " to a read-only register");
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

// Abort swept over the first cycles of a batch, one cycle apart, from before
// its batch-start is read through the check pass and the start of the run
// pass. An abort completed before the AR handshake of the batch-start's read
// has no effect, and one completed in that cycle or later ends the batch with
// status 5. Each point is a fresh batch, so the batch after an abort is
// checked in full, and the ring must not halt. With +fixed the outcome must
// change once, from status 0 to status 5.
void test_abort_sweep(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  const uint64_t cring = host.rings.cring_base;
  const uint64_t cring_bytes = 32ull * host.rings.cring_size();
  uint8_t record_status = 0xff;
  uint64_t record_w = 0;
  writer.watch_w = [&](uint64_t addr, const uint32_t* data, uint32_t, uint64_t cycle) {
    if (addr < cring || addr >= cring + cring_bytes) return;
    record_status = static_cast<uint8_t>(data[0]);
    record_w = cycle;
    if (record_status == kStatusAborted && !host.expected.empty()) expect_aborted(host.expected.front());
  };
  // The batch runs from the AR handshake of the read that carries its
  // batch-start, or of that read's second burst where 4 KiB splits it
  uint64_t start_slot = 0;
  uint64_t start_ar = 0;
  uint64_t start_line_end = 0;
  h.reader(0).watch_ar = [&](const Burst& b, uint64_t cycle) {
    const uint64_t end = b.addr + 32ull * (b.len + 1);
    if (start_ar == 0 && b.addr <= start_slot && start_slot < end) {
      start_ar = cycle;
      start_line_end = end;
    } else if (start_ar != 0 && b.addr == start_line_end && b.addr % 4096 == 0) {
      start_ar = cycle;
      start_line_end = 0;
    } else {
      start_line_end = 0;
    }
  };
  const AxilMaster::Access abort_write{true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0};
  const unsigned points = static_cast<unsigned>(g_args.num("points", 360));
  unsigned aborted = 0;
  int64_t first_aborted = -1;
  // With +hash a Keccak batch takes messages only, and its check pass
  // counts the blocks of the long one over several cycles
  const bool keccak = keccak_hash(hash_arg(kHashSha256));
  for (unsigned k = 0; k < points; k++) {
    h.watchdog = h.cycle + 200000;
    BatchSpec spec = keccak ? spec_of({message(55), message(300)}) : spec_of({message(55), continuation(1)});
    spec.height = keccak ? 4 * kKecBlockRows + 10 : 140;
    start_slot = host.model_rings.desc_addr(host.model_rings.dring_head);
    host.post(s.build(spec));
    const std::string stimulus_text = host.expected.front().stimulus;
    record_status = 0xff;
    start_ar = 0;
    start_line_end = 0;
    host.doorbell();
    const uint64_t abort_start = h.cycle + k;
    while (h.cycle < abort_start) h.step();
    h.start_access(0, abort_write);
    while (h.axil(0).busy()) h.step();
    const uint64_t abort_cycle = h.axil(0).result().write_cycle;
    host.drain(100000);
    const Expected& x = host.done.back();
    const std::string where = "abort " + std::to_string(abort_cycle - host.doorbell_cycle) +
                              " cycles after the doorbell: " + stimulus_text;
    if (record_status != kStatusOk && record_status != kStatusAborted) {
      fail("record status in the abort sweep", where, "0 or 5", std::to_string(record_status));
    }
    if (start_ar == 0) fail("no AR carried the batch-start", where);
    const std::string against = "batch-start AR " + std::to_string(start_ar - host.doorbell_cycle) +
                                " cycles after the doorbell";
    if (abort_cycle < start_ar && record_status != kStatusOk) {
      fail("abort completed before the batch-start's AR", where, "status 0, " + against,
           "status " + std::to_string(record_status));
    }
    if (abort_cycle >= start_ar && abort_cycle < record_w && record_status != kStatusAborted) {
      fail("abort completed in or after the batch-start's AR cycle", where, "status 5, " + against,
           "status " + std::to_string(record_status));
    }
    if (record_status == kStatusAborted) {
      if (first_aborted < 0) first_aborted = static_cast<int64_t>(k);
      aborted++;
      check_err_log(h, 0, x);
    } else {
      // Only a fixed memory latency puts the batch-start at the same cycle
      // in every point
      if (g_args.has("fixed") && first_aborted >= 0 && abort_cycle < record_w) {
        fail("abort before the commit point had no effect, although an earlier one had ended its batch", where,
             "status 5", "status 0");
      }
      expect_err_log_empty(h, where);
    }
    h.run_until([&] { return (h.read_reg(0, kRegStatus) & 1) == 0; }, 20000, "STATUS.BUSY to fall");
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) fail("DRING_HEAD after the abort", where, hex(host.model_rings.dring_head), hex(head));
    if ((h.read_reg(0, kRegStatus) & 2) != 0) fail("ring halted after an abort", where);
  }
  writer.watch_w = nullptr;
  h.reader(0).watch_ar = nullptr;
  if (first_aborted <= 0 || aborted == 0) {
    fail("test setup: the sweep did not start before the batch-start was read", "", "some points with status 0",
         std::to_string(first_aborted));
  }
  run_one(h, s, s.build(spec_of({message(100), message(7)})));
  check_counters(h);
  h.pass(std::to_string(points) + " sweep points, the first abort to act at " + std::to_string(first_aborted) +
         " cycles, " + std::to_string(aborted) + " aborted");
}

// Batches whose count equals the descriptor ring's size, posted into an
// empty ring so that the ring is full, from index 0 and from an index that
// makes the batch wrap around the ring's end
void test_ring_full(Harness& h) {
  Stimulus s = stimulus(h, 0);
  const unsigned log2 = static_cast<unsigned>(g_args.num("dring_log2", 3));
  bring_up(h, 0, s, log2, 4);
  Host& host = h.host(0);
  const unsigned size = 1u << log2;
  auto full_batch = [&] {
    std::vector<EntrySpec> entries;
    for (unsigned k = 0; k + 2 < size; k++) entries.push_back(message(s.random(0, 130)));
    return s.build(spec_of(entries));
  };
  unsigned batches = 0;
  auto check_head = [&](const std::string& what) {
    h.run_until([&] { return (h.read_reg(0, kRegStatus) & 1) == 0; }, 20000, "STATUS.BUSY to fall");
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) fail("DRING_HEAD after " + what, host.done.back().stimulus, hex(host.model_rings.dring_head), hex(head));
  };
  for (unsigned round = 0; round < 3; round++) {
    run_one(h, s, full_batch());
    batches++;
    check_head("a batch that filled the ring");
  }
  // Move the start off index 0, then fill the ring again across its end. A
  // ring of two entries only holds empty batches, which always start at 0.
  if (size >= 4) {
    run_one(h, s, s.build(spec_of({message(5)})));
    batches++;
  }
  for (unsigned round = 0; round < 3; round++) {
    run_one(h, s, full_batch());
    batches++;
    check_head("a full batch across the ring's end");
  }
  check_counters(h);
  h.pass(std::to_string(batches) + " batches, count equal to the " + std::to_string(size) + "-entry ring");
}

// Every AR beat checked against what the interface allows the read master to
// read: descriptor entries the host has posted and not yet seen consumed, and
// the beats holding at least one byte of a message, a continuation's blocks
// or its chaining state. Batches mix short and empty messages, continuations,
// a malformed batch whose search reads forward, and lines cut at the ring's
// end, all at random R timing.
void test_read_ranges(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s, static_cast<unsigned>(g_args.num("dring_log2", 5)));
  Host& host = h.host(0);
  std::set<uint64_t> data_beats;
  const uint64_t ring_lo = host.rings.dring_base;
  const uint64_t ring_hi = ring_lo + 32ull * host.rings.dring_size();
  uint64_t checked = 0;
  auto allow = [&](uint64_t addr, uint64_t bytes) {
    for (uint64_t beat = addr & ~uint64_t{31}; beat < addr + bytes; beat += 32) data_beats.insert(beat);
  };
  h.reader(0).watch_ar = [&](const Burst& b, uint64_t) {
    for (unsigned k = 0; k <= b.len; k++) {
      const uint64_t beat = b.addr + 32ull * k;
      checked++;
      if (beat >= ring_lo && beat < ring_hi) {
        const uint32_t index = static_cast<uint32_t>((beat - ring_lo) / 32);
        const Rings& r = host.rings;
        const uint32_t from_head = (index - r.dring_head) & (r.dring_size() - 1);
        if (r.pending() != r.dring_size() && from_head >= r.pending()) {
          fail("descriptor read outside the posted entries", "AR at " + hex(b.addr) + " len " + std::to_string(b.len),
               "ring index from DRING_HEAD " + hex(r.dring_head) + " to DRING_TAIL " + hex(r.dring_tail),
               "index " + std::to_string(index));
        }
      } else if (data_beats.count(beat) == 0) {
        fail("read of a beat that holds no byte of a posted source", "AR at " + hex(b.addr) + " len " + std::to_string(b.len),
             "message, block or chaining-state beats", "beat " + hex(beat));
      }
    }
  };
  auto post = [&](const std::vector<Desc>& descs) {
    for (const Desc& d : descs) {
      const unsigned type = d[0] & 0xf;
      const uint64_t addr = d[4] | uint64_t{d[5] & 0xffff} << 32;
      if (type == 2) allow(addr, d[2] | uint64_t{d[3] & 1} << 32);
      if (type == 3) {
        allow(addr, 64ull * d[2]);
        allow(d[6] | uint64_t{d[7] & 0xffff} << 32, 32);
      }
    }
    host.post(descs);
  };
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 10));
  // Every batch, with the empty message added below, must fit in the ring
  const int most = std::min(9, static_cast<int>(host.rings.dring_size()) - 3);
  if (most < 1) fail("test setup: read_ranges needs a ring of at least 4 entries");
  // +hash=both alternates Keccak-256 and SHA3-256, which take no continuations
  const bool both = g_args.get("hash") == "both";
  for (unsigned round = 0; round < rounds; round++) {
    const int hash = both ? (round % 2 ? kHashSha3_256 : kHashKeccak256) : hash_arg(kHashSha256);
    BatchSpec spec = s.random_spec(1, most, 300, kRowMajor, kBabyBear, false, keccak_hash(hash) ? 0.0 : 0.3, hash);
    if (round % 3 == 1) spec.entries.push_back(message(0, s.random(0, 31)));
    std::vector<Desc> descs = s.build(spec);
    if (round % 4 == 2) {
      // A count one short: the search reads forward to the batch-end
      set_count(descs[0], static_cast<uint32_t>(descs.size() - 1));
    }
    post(descs);
    run_posted(h);
  }
  h.reader(0).watch_ar = nullptr;
  check_counters(h);
  h.pass(std::to_string(rounds) + " batches, " + std::to_string(checked) + " read beats in range");
}

// The largest descriptor ring, 65,536 entries, with batches that cross its
// end: first from index 65,532 with the wrap bit clear, then from 65,530
// with it set, so the 17-bit pointers wrap to zero. The last batch of each
// run has a count one short, so the search for the next batch runs too.
void test_ring_max(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s, 16, 4);
  Host& host = h.host(0);
  unsigned batches = 0;
  auto place = [&](uint32_t ptr) {
    h.write_reg(0, kRegDringHead, ptr);
    h.write_reg(0, kRegDringTail, ptr);
    host.rings.dring_head = host.rings.dring_tail = ptr;
    host.model_rings.dring_head = host.model_rings.dring_tail = ptr;
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != ptr) fail("DRING_HEAD written while idle", "write " + hex(ptr), hex(ptr), hex(head));
  };
  for (uint32_t start : {0x0fffcu, 0x1fffau}) {
    place(start);
    for (unsigned round = 0; round < 4; round++) {
      std::vector<EntrySpec> entries;
      for (unsigned k = 0; k <= round; k++) entries.push_back(message(s.random(0, 200)));
      std::vector<Desc> descs = s.build(spec_of(entries));
      if (round == 3) set_count(descs[0], static_cast<uint32_t>(descs.size() - 1));
      run_one(h, s, descs);
      batches++;
      h.run_until([&] { return (h.read_reg(0, kRegStatus) & 1) == 0; }, 20000, "STATUS.BUSY to fall");
      const uint32_t head = h.read_reg(0, kRegDringHead);
      if (head != host.model_rings.dring_head) {
        fail("DRING_HEAD after a batch near the end of a 65,536-entry ring", host.done.back().stimulus,
             hex(host.model_rings.dring_head), hex(head));
      }
    }
  }
  check_counters(h);
  h.pass(std::to_string(batches) + " batches across the end of a 65,536-entry ring");
}

// A 16-entry descriptor ring that straddles a 4 KiB page, so a line from
// index 0 is read as two bursts split at index 3. Read errors on a
// descriptor in the second burst, in the check pass and in the run pass
// re-read, and on the first beat of the second burst, each followed by a
// good batch. The model predicts every outcome and the next head.
void test_desc_page_split(Harness& h) {
  Stimulus s = stimulus(h, 0);
  const uint64_t page = s.alloc().take(8192, 4096);
  const uint64_t dring = page + 4096 - 3 * 32;
  const uint64_t cring = s.alloc().take(32ull << 4, 32);
  Host& host = h.host(0);
  host.configure(dring, 4, cring, 4);
  host.enable();
  auto batch = [&] {
    std::vector<EntrySpec> entries;
    for (unsigned k = 0; k < 6; k++) entries.push_back(message(s.random(0, 150)));
    return s.build(spec_of(entries));
  };
  struct Case {
    const char* name;
    uint32_t offset;
    int skip;
  };
  const Case cases[] = {
      {"check pass, descriptor 5", 5, 0},
      {"run pass, descriptor 5", 5, 1},
      {"check pass, descriptor 3", 3, 0},
      {"run pass, descriptor 4", 4, 1},
      {"check pass, the batch-end", 7, 0},
  };
  unsigned bad = 0;
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    // Every case starts at index 0, so its first line splits at the page
    while ((host.rings.dring_tail & 15) != 0) {
      std::vector<Desc> filler = s.build(spec_of({message(s.random(1, 40))}));
      if ((host.rings.dring_tail & 15) + filler.size() > 16) {
        BatchSpec empty = spec_of({});
        empty.height = 64;
        filler = s.build(empty);
      }
      run_one(h, s, filler);
    }
    const uint32_t start = host.rings.dring_tail;
    h.memory.read_faults[host.rings.desc_addr(start + c.offset)] = {static_cast<uint8_t>(s.random(2, 3)), 1, c.skip};
    const Expected& x = run_one(h, s, batch());
    if (x.batch.status != kStatusReadError) fail("test setup: the model does not expect a read error", x.stimulus);
    bad++;
    h.memory.read_faults.clear();
    h.run_until([&] { return (h.read_reg(0, kRegStatus) & 1) == 0; }, 20000, "STATUS.BUSY to fall");
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after a read error in a split line", x.stimulus, hex(host.model_rings.dring_head), hex(head));
    }
    run_one(h, s, batch());
  }
  check_counters(h);
  h.pass(std::to_string(bad) + " read errors in lines split at a page, each followed by a good batch");
}

// Chaining states placed around a result region that crosses a 2 MiB
// boundary, where the slot number of an address wraps in its low 16 bits.
// A chaining state inside the region is malformed (reason 8), and one just
// before it, just after it, or 2 MiB further is not. Each case is followed
// by a good batch.
void test_chain_region_edges(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t span = uint64_t{2} << 20;
  const uint64_t area = s.alloc().take(3 * span, span);
  const uint64_t result_base = area + span - 32;
  struct Case {
    const char* name;
    int64_t chain_offset;
    bool malformed;
  };
  const Case cases[] = {
      {"slot 1, past the boundary", 32, true},
      {"slot 2", 64, true},
      {"slot 0", 0, true},
      {"one slot past the region", 96, false},
      {"one slot before the region", -32, false},
      {"slot 1 plus 2 MiB", 32 + static_cast<int64_t>(span), false},
  };
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    BatchConfig config;
    std::vector<Desc> descs = s.build(spec_of({message(10), message(20), continuation(1)}), &config);
    config.result_base = result_base;
    descs[0] = desc_start(config);
    const uint64_t chain = result_base + c.chain_offset;
    descs[3][6] = static_cast<uint32_t>(chain);
    descs[3][7] = static_cast<uint32_t>(chain >> 32) & 0xffff;
    const Expected& x = run_one(h, s, descs);
    if (c.malformed) {
      expect_status(x, kStatusMalformed, kMalChainRegion);
    } else if (x.batch.status != kStatusOk) {
      fail("chaining state outside the result region", x.stimulus, "status 0", x.batch.describe());
    }
    run_one(h, s, s.build(spec_of({message(30)})));
  }
  check_counters(h);
  h.pass(std::to_string(sizeof(cases) / sizeof(cases[0])) + " chaining-state placements around a result region");
}

// Keccak-256 and SHA3-256 batches

BatchSpec hash_spec(std::vector<EntrySpec> entries, int hash, int layout = kRowMajor, int field = kBabyBear,
                    bool mont = false) {
  BatchSpec spec = spec_of(std::move(entries), layout, field, mont);
  spec.hash = hash;
  return spec;
}

// Every batch checked since index first ended with status OK
void expect_ok(const Host& host, size_t first) {
  for (size_t k = first; k < host.done.size(); k++) {
    const Expected& x = host.done[k];
    if (x.batch.status != kStatusOk) fail("batch ended with an error", x.stimulus, "status 0", x.batch.describe());
  }
}

// Lengths around the 136-byte rate, one batch per hash. +lengths=a,b,...
// replaces the list.
void test_kec_lengths(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  std::vector<EntrySpec> entries;
  for (uint64_t n : list_arg("lengths", "0,1,55,135,136,137,271,272,4096")) entries.push_back(message(n));
  for (int hash : {kHashKeccak256, kHashSha3_256}) h.host(0).post(s.build(hash_spec(entries, hash)));
  run_posted(h);
  expect_ok(h.host(0), 0);
  check_counters(h);
  h.pass("2 batches of 9 lengths");
}

// Sources that cross a 4 KiB page at odd addresses, one batch per hash
void test_kec_page_cross(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  for (int hash : {kHashKeccak256, kHashSha3_256}) {
    h.host(0).post(s.build(hash_spec({message(300, 4096 - 3), message(137, 4096 - 1), message(4096, 4096 - 135),
                                      message(136, 4096 - 67), message(1, 4096 - 1), message(135, 4096 - 31)},
                                     hash)));
  }
  run_posted(h);
  expect_ok(h.host(0), 0);
  check_counters(h);
  h.pass("2 batches");
}

uint64_t entry_source(const Desc& d) { return d[4] | uint64_t{d[5] & 0xffff} << 32; }

// Keccak-256 known answers, and SHA3-256 digests of the same messages from
// OpenSSL, in both layouts. Slot 0 of the empty message must start c5 d2 46
// 01, which a result written word by word in SHA-256 order gets wrong.
void test_kec_known_answers(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Answer {
    const char* message;
    const char* digest;
  };
  const Answer answers[] = {{"", "c5d2460186f7233c927e7db2dcc703c0e500b653ca82273b7bfad8045d85a470"},
                            {"abc", "4e03657aea45a94fc7d47ba826c8d667c0d1e6e33a64a036ec44f58fa12d6c45"}};
  unsigned slots = 0;
  for (int layout : {kRowMajor, kColMajor}) {
    for (int hash : {kHashKeccak256, kHashSha3_256}) {
      BatchConfig config;
      std::vector<Desc> descs = s.build(hash_spec({message(0), message(3), message(3, 4096 - 1)}, hash, layout), &config);
      for (size_t m = 1; m < 3; m++) h.memory.write(entry_source(descs[m + 1]), "abc", 3);
      const size_t first = host.done.size();
      host.post(descs);
      run_posted(h);
      expect_ok(host, first);
      if (hash != kHashKeccak256) continue;
      for (size_t m = 0; m < 3; m++) {
        const Answer& a = answers[m == 0 ? 0 : 1];
        uint8_t slot[32];
        h.memory.read(config.result_base + 32 * m, slot, 32);
        std::string seen;
        char buf[4];
        for (uint8_t b : slot) {
          std::snprintf(buf, sizeof buf, "%02x", b);
          seen += buf;
        }
        if (seen != a.digest) {
          fail("Keccak-256 result slot " + std::to_string(m) + " of \"" + a.message + "\"", host.done.back().stimulus,
               a.digest, seen);
        }
        slots++;
      }
    }
  }
  check_counters(h);
  h.pass(std::to_string(slots) + " Keccak-256 known answers, 4 batches");
}

// Batches that fill their height exactly, a row-major or column-major
// multiple of 170, and batches a row over it. 1,360 rows is also a multiple
// of the 16-row tile. An empty Keccak batch may be lower than one block.
void test_kec_exact_fill(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const int layout = layout_arg(kRowMajor);
  struct Case {
    const char* name;
    std::vector<EntrySpec> entries;
    int hash;
    int64_t height;
    uint8_t status;
    uint16_t offset;
  };
  const std::vector<Case> cases = {
      {"two blocks in 340 rows", {message(55), message(0)}, kHashKeccak256, 340, kStatusOk, 0},
      {"eight blocks in 1,360 rows", {message(7 * 136 + 50)}, kHashSha3_256, 1360, kStatusOk, 0},
      {"one block of 135 bytes in 170 rows", {message(135)}, kHashKeccak256, 170, kStatusOk, 0},
      {"three blocks in 509 rows", {message(55), message(200)}, kHashKeccak256, 509, kStatusOverflow, 2},
      {"one block in 169 rows", {message(0)}, kHashSha3_256, 169, kStatusOverflow, 1},
      {"two blocks of 136 bytes in 170 rows", {message(136)}, kHashKeccak256, 170, kStatusOverflow, 1},
      {"no entries in 169 rows", {}, kHashKeccak256, 169, kStatusOk, 0},
      {"sixteen blocks in 2,720 rows", {message(1500), message(400), message(135)}, kHashSha3_256, 2720, kStatusOk, 0},
  };
  for (const Case& c : cases) {
    BatchSpec spec = hash_spec(c.entries, c.hash, layout);
    spec.height = c.height;
    host.post(s.build(spec));
    const Expected& x = host.expected.back();
    expect_status(x, c.status);
    if (x.batch.offset != c.offset) {
      fail("test setup: the model reports another offset for " + std::string(c.name), x.stimulus,
           std::to_string(c.offset), std::to_string(x.batch.offset));
    }
    if (c.status == kStatusOk && !c.entries.empty() && x.batch.real_rows() != static_cast<uint64_t>(c.height)) {
      fail("test setup: " + std::string(c.name) + " does not fill its height", x.stimulus, std::to_string(c.height),
           std::to_string(x.batch.real_rows()));
    }
  }
  const size_t first = host.done.size();
  run_posted(h);
  for (size_t k = first; k < host.done.size(); k++) {
    if (host.done[k].batch.status != kStatusOk) {
      check_err_log(h, 0, host.done[k]);
      break;
    }
  }
  run_one(h, s, s.build(hash_spec({message(20)}, kHashKeccak256, layout)));
  check_counters(h);
  h.pass(std::to_string(cases.size() + 1) + " batches");
}

// SHA-256, Keccak-256 and SHA3-256 batches back to back, every change of hash
// in both orders, first under one doorbell and then one doorbell each. The
// field, encoding and layout change with them, and the SHA-256 batches carry
// continuations.
void test_kec_switch(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const int hashes[] = {kHashSha256,   kHashKeccak256, kHashSha3_256, kHashSha256,
                        kHashSha3_256, kHashKeccak256, kHashSha256};
  struct Shape {
    int layout, field;
    bool mont;
  };
  const Shape shapes[] = {{kRowMajor, kBabyBear, false}, {kColMajor, kKoalaBear, true}, {kRowMajor, kGoldilocks, false},
                          {kColMajor, kBabyBear, true},  {kRowMajor, kKoalaBear, false}};
  unsigned batches = 0;
  for (int pass = 0; pass < 2; pass++) {
    const size_t first = host.done.size();
    for (size_t k = 0; k < std::size(hashes); k++) {
      const Shape& shape = shapes[(k + pass) % std::size(shapes)];
      BatchSpec spec = s.random_spec(1, 6, 700, shape.layout, shape.field, shape.mont,
                                     hashes[k] == kHashSha256 ? 0.3 : 0.0, hashes[k]);
      host.post(s.build(spec));
      batches++;
      if (pass == 1) run_posted(h);
    }
    if (pass == 0) run_posted(h);
    expect_ok(host, first);
  }
  check_counters(h);
  h.pass(std::to_string(batches) + " batches changing hash");
}

// A read error on a message beat in the middle of a block, SLVERR and then
// DECERR, each followed by good batches of the other Keccak hash and of
// SHA-256
void test_kec_read_error(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  struct Case {
    int hash;
    uint8_t resp;
    uint64_t length, at;
  };
  const Case cases[] = {{kHashKeccak256, 2, 500, 300}, {kHashSha3_256, 3, 700, 410}};
  for (const Case& c : cases) {
    std::vector<Desc> bad = s.build(hash_spec({message(20), message(c.length, 4096 - 5)}, c.hash));
    h.memory.read_faults[(entry_source(bad[2]) + c.at) & ~uint64_t{31}] = {c.resp, -1};
    expect_status(run_one(h, s, bad), kStatusReadError);
    const int other = c.hash == kHashKeccak256 ? kHashSha3_256 : kHashKeccak256;
    expect_status(run_one(h, s, s.build(hash_spec({message(100), message(136)}, other))), kStatusOk);
    expect_status(run_one(h, s, s.build(hash_spec({message(64), continuation(1)}, kHashSha256))), kStatusOk);
  }
  h.memory.read_faults.clear();
  check_counters(h);
  h.pass("SLVERR and DECERR on Keccak message beats");
}

// SLVERR and DECERR on single message beats: the first beat, the last
// beat of the first burst, the first beat of the second, the beat before the
// last and the last, at source offsets that put the held bytes of the
// aligner across the faulty beat, and across a page. Each faulty batch is
// followed by a good one. The Keccak build runs the cases in Keccak-256,
// SHA3-256 and SHA-256 by turns, and +hash runs them in one hash.
void test_read_error_beats(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  std::vector<int> hashes = {kHashSha256};
  if (kKeccakBuild) hashes = {kHashKeccak256, kHashSha3_256, kHashSha256};
  if (g_args.has("hash")) hashes = {hash_arg(kHashSha256)};
  const int64_t offsets[] = {0, 1, 29, 4096 - 70};
  const uint64_t length = g_args.num("length", 300);
  unsigned cases = 0, burst_firsts = 0, burst_lasts = 0;

  // Message bursts as AR saw them, to place each faulty beat in its burst
  std::vector<std::pair<uint64_t, unsigned>> bursts;
  h.reader(0).watch_ar = [&](const Burst& b, uint64_t) { bursts.push_back({b.addr, b.len + 1}); };
  for (int64_t offset : offsets) {
    const uint64_t span = (static_cast<uint64_t>(offset) % 32 + length + 31) / 32;
    const uint64_t picks[] = {0, 6, 7, span - 2, span - 1};
    for (uint64_t pick : picks) {
      const int hash = hashes[cases % hashes.size()];
      const uint8_t resp = cases % 2 ? 3 : 2;
      std::vector<Desc> bad = s.build(hash_spec({message(20), message(length, offset)}, hash));
      const uint64_t beat = (entry_source(bad[2]) & ~uint64_t{31}) + 32 * pick;
      h.memory.read_faults[beat] = {resp, -1};
      bursts.clear();
      const Expected& x = run_one(h, s, bad);
      for (const auto& [addr, beats] : bursts) {
        if (pick > 0 && beat == addr) burst_firsts++;
        if (pick + 1 < span && beat == addr + 32 * (beats - 1)) burst_lasts++;
      }
      expect_status(x, kStatusReadError);
      if ((x.batch.record[5] | uint64_t{x.batch.record[6]} << 32) != beat) {
        fail("test setup: the model blames another beat", x.stimulus, hex(beat), x.batch.describe());
      }
      h.memory.read_faults.erase(beat);
      expect_status(run_one(h, s, s.build(hash_spec({message(100), message(64)}, hash))), kStatusOk);
      cases++;
    }
  }
  h.reader(0).watch_ar = nullptr;
  std::printf("%u faulty beats opened a burst and %u closed one, inside the message\n", burst_firsts, burst_lasts);
  if (burst_firsts == 0 || burst_lasts == 0) {
    fail("test setup: no faulty beat at a burst boundary inside the message", "", "at least 1 of each",
         std::to_string(burst_firsts) + " first, " + std::to_string(burst_lasts) + " last");
  }
  check_counters(h);
  h.pass(std::to_string(cases) + " faulty message beats");
}

// Read error on a descriptor beat of the run pass

// Batch stop rises with the failing R beat, and from then on no AR or AW is
// issued. The record waits only for what is already in flight: at most 8
// read bursts of 8 beats, 32 write bursts of 16 beats (512 W beats, about
// 700 cycles at the memory model's 75% WREADY), R beats and Bs up to 120
// cycles late, gw_mult's clearing pass of about 100 cycles and the record's
// own write. That comes to about 1,200 cycles, so we allow 2,000. Hashing
// the entries ahead of the failing one takes far longer.
constexpr uint64_t kStopDrain = 2000;

// SLVERR on the run pass's read of the descriptor at the given offset of
// the next batch posted. The check pass reads it clean. The failing R beat's
// cycle goes to cycle.
uint64_t fail_desc_rerun(Harness& h, uint32_t offset, uint64_t& cycle) {
  Host& host = h.host(0);
  const uint64_t addr = host.rings.desc_addr(host.rings.dring_tail + offset);
  h.memory.read_faults[addr] = {2, 1, 1};
  cycle = 0;
  h.reader(0).watch_r = [addr, &cycle](const Burst&, uint64_t beat, uint8_t resp, uint64_t at) {
    if (beat == addr && resp && !cycle) cycle = at;
  };
  return addr;
}

void expect_desc_error(const Expected& x, uint32_t offset, uint64_t addr) {
  const Batch& b = x.batch;
  if (b.status != kStatusReadError || b.offset != offset || b.resp != 2 || b.error_addr != addr) {
    fail("test setup: the model does not blame the failing descriptor", x.stimulus,
         "status 1 offset " + std::to_string(offset) + " resp 2 address " + hex(addr), b.describe());
  }
}

// Rings the doorbell for the posted batch and, with +abort_after, writes
// CTRL = 0x3 that many cycles after the failing R beat. Returns the cycles
// from that beat to the record.
uint64_t run_desc_error(Harness& h, const uint64_t& error_cycle) {
  Host& host = h.host(0);
  h.watchdog = h.cycle + budget(host) + 10000;
  host.doorbell();
  h.run_until([&] { return error_cycle != 0; }, 20000, "the failing descriptor beat of the run pass");
  const uint64_t after = g_args.num("abort_after", 0);
  if (after) {
    h.run(error_cycle + after - h.cycle);
    h.write_reg(0, kRegCtrl, kCtrlEnable | kCtrlAbort);
  }
  host.drain(budget(host));
  const Expected& x = host.done.back();
  check_err_log(h, 0, x);
  check_ring(h, x.stimulus);
  h.memory.read_faults.clear();
  h.reader(0).watch_r = nullptr;
  const uint64_t late = x.record_cycle - error_cycle;
  std::printf("failing descriptor beat at cycle %llu, record %llu cycles later\n",
              static_cast<unsigned long long>(error_cycle), static_cast<unsigned long long>(late));
  return late;
}

void expect_prompt_record(uint64_t late, const std::string& stimulus_text) {
  if (late > kStopDrain) {
    fail("completion record later than the drain after the failing descriptor beat", stimulus_text,
         "at most " + std::to_string(kStopDrain) + " cycles after the R beat", std::to_string(late) + " cycles");
  }
}

// A SHA-256 batch of five messages whose last entry's descriptor (offset 5)
// fails in the run pass. The batch must end with status 1 at offset 5 within
// the drain, not once the four entries before it are hashed. With +werr the
// first B of the trace fails too, held back until after the R beat, and the
// descriptor error must stay first. A good batch follows.
void test_desc_err(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s, 5);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(1500), message(400), message(400), message(400), message(400)}, kRowMajor,
                           kBabyBear, true);
  spec.height = 3380;
  const std::vector<Desc> descs = s.build(spec);
  uint64_t error_cycle = 0;
  const uint64_t desc = fail_desc_rerun(h, 5, error_cycle);

  const bool werr = g_args.has("werr");
  Injection injection;
  injection.write_error = werr;
  uint64_t b_addr = 0, b_cycle = 0;
  host.post(descs, injection);
  const Expected& x = host.expected.front();
  expect_desc_error(x, 5, desc);
  const std::string stimulus_text = x.stimulus;
  if (werr) {
    Region trace{};
    for (const Region& r : x.batch.regions()) {
      if (r.kind == Region::kTrace) trace = r;
    }
    h.writer(0).bresp = [trace, &b_addr](const Burst& b) -> uint8_t {
      if (b_addr || !trace.contains(b.addr, 32)) return 0;
      b_addr = b.addr;
      return 2;
    };
    h.writer(0).hold_b_of = [&error_cycle](const Burst& b) { return b.resp != 0 && !error_cycle; };
    h.writer(0).watch_b = [&b_cycle](const Burst& b, uint64_t cycle) {
      if (b.resp && !b_cycle) b_cycle = cycle;
    };
  }
  const uint64_t late = run_desc_error(h, error_cycle);
  h.writer(0).bresp = nullptr;
  h.writer(0).hold_b_of = nullptr;
  h.writer(0).watch_b = nullptr;
  if (werr) {
    if (b_cycle) {
      std::printf("SLVERR on the B of the trace burst at %s in cycle %llu\n", hex(b_addr).c_str(),
                  static_cast<unsigned long long>(b_cycle));
    } else {
      std::printf("no trace burst was issued before the stop, so no B failed\n");
    }
  }
  expect_prompt_record(late, stimulus_text);

  expect_status(run_one(h, s, s.build(spec_of({message(100), message(64)}))), kStatusOk);
  check_counters(h);
  check_blocks(h);
  h.pass(std::string("run pass descriptor error") + (werr ? " and a later error B" : "") + ", record " +
         std::to_string(late) + " cycles after the R beat");
}

// Short messages whose result slot waits in gw_result: WREADY is held low
// from the AW of each slot for +hold cycles, so the digest stays in the
// buffer while the next entry's rows queue up behind it. Every slot must
// still carry its own digest.
void test_result_hold(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  const uint64_t hold = g_args.num("hold", 3000);
  const int hash = hash_arg(kKeccakBuild ? kHashKeccak256 : kHashSha256);
  const uint64_t short_max = keccak_hash(hash) ? kKecRateBytes - 1 : 55;

  BatchConfig config;
  std::vector<EntrySpec> entries;
  for (unsigned k = 0; k < g_args.num("entries", 6); k++) entries.push_back(message(s.random(0, short_max)));
  entries.push_back(message(short_max + 1));
  host.post(s.build(hash_spec(entries, hash, kRowMajor, field_arg(kBabyBear), mont_arg()), &config));
  const uint64_t slots_end = config.result_base + 32 * entries.size();

  // Hold W from each slot's AW, and time the slot's W beat
  uint64_t hold_end = 0;
  std::map<uint64_t, uint64_t> aw_cycle, w_cycle;
  writer.watch_aw = [&](const Burst& b, uint64_t cycle) {
    if (b.addr >= config.result_base && b.addr < slots_end) {
      aw_cycle[b.addr] = cycle;
      hold_end = cycle + hold;
    }
  };
  writer.watch_w = [&](uint64_t addr, const uint32_t*, uint32_t, uint64_t cycle) {
    if (addr >= config.result_base && addr < slots_end) w_cycle[addr] = cycle;
  };
  writer.hold_w = [&] { return h.cycle < hold_end; };
  h.watchdog = h.cycle + budget(host) + hold * entries.size() + 20000;
  host.doorbell();
  host.drain(budget(host) + hold * entries.size());
  writer.watch_aw = nullptr;
  writer.watch_w = nullptr;
  writer.hold_w = nullptr;

  expect_ok(host, 0);
  if (aw_cycle.size() != entries.size() || w_cycle.size() != entries.size()) {
    fail("test setup: not every slot seen on AW and W", "", std::to_string(entries.size()),
         std::to_string(aw_cycle.size()) + " AWs, " + std::to_string(w_cycle.size()) + " W beats");
  }
  uint64_t least = ~uint64_t{0};
  for (const auto& [addr, cycle] : aw_cycle) least = std::min(least, w_cycle[addr] - cycle);
  if (least < hold) fail("test setup: a slot's W beat went inside the hold", "", std::to_string(hold), std::to_string(least));
  std::printf("every slot waited at least %llu cycles from AW to W\n", static_cast<unsigned long long>(least));
  check_counters(h);
  h.pass(std::to_string(entries.size()) + " slots held " + std::to_string(hold) + " cycles, " + hash_name(hash));
}

// Posts a row-major batch of instance 0 and writes the abort when the first
// W beat of the given real row lands, then expects the batch aborted
void abort_in_row(Harness& h, Stimulus& s, const BatchSpec& spec, unsigned block_rows, unsigned block,
                  unsigned row) {
  Host& host = h.host(0);
  WriteSlave& writer = h.writer(0);
  Injection abort;
  abort.abort = true;
  BatchConfig config;
  host.post(s.build(spec, &config), abort);
  const uint64_t row_bytes = uint64_t{kCells} * cell_bytes(config.field);
  const uint64_t target = config.trace_base + (uint64_t{block} * block_rows + row) * row_bytes;
  bool reached = false;
  writer.watch_w = [&](uint64_t addr, const uint32_t*, uint32_t, uint64_t) {
    reached = reached || (addr >= target && addr < target + row_bytes);
  };
  const uint64_t limit = budget(host);
  h.watchdog = h.cycle + 2 * limit + 10000;
  host.doorbell();
  h.run_until([&] { return reached; }, limit, "a W beat of block " + std::to_string(block) + " row " +
                                                  std::to_string(row));
  writer.watch_w = nullptr;
  const AxilMaster::Result r = h.access(0, {true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0});
  std::printf("abort at cycle %llu, after the first W beat of block %u row %u\n",
              static_cast<unsigned long long>(r.write_cycle), block, row);
  host.drain(limit);
  expect_status(host.done.back(), kStatusAborted);
  check_err_log(h, 0, host.done.back());
}

// Abort while the permutation of a block is running: the abort is written
// when the first W beat of a chosen real row lands, in an absorb row, in the
// middle of a round and in the last round of a block. Row-major, so the row
// of a beat follows from its address. Each aborted batch is followed by a
// good batch of the other Keccak hash.
void test_kec_abort(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  struct Point {
    int hash;
    unsigned block, row;
  };
  const Point points[] = {{kHashKeccak256, 0, 1}, {kHashSha3_256, 2, 2 + 7 * 11 + 3}, {kHashKeccak256, 7, 2 + 7 * 23 + 4}};
  for (const Point& p : points) {
    abort_in_row(h, s, hash_spec({message(1000), message(200)}, p.hash, kRowMajor, field_arg(kBabyBear)),
                 kKecBlockRows, p.block, p.row);
    const int other = p.hash == kHashKeccak256 ? kHashSha3_256 : kHashKeccak256;
    expect_status(run_one(h, s, s.build(hash_spec({message(300), message(55)}, other))), kStatusOk);
  }
  check_counters(h);
  h.pass(std::to_string(std::size(points)) + " aborts inside a permutation");
}

// Malformed Keccak batches in the Keccak build, each followed by a good
// batch. Continuations are malformed in a Keccak batch (reason 12), a
// RIPEMD-160 batch-start is reason 11 on this build, and a lower reason of
// the same descriptor wins.
void test_kec_malformed(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    const char* name;
    std::function<std::vector<Desc>()> build;
    uint8_t status, reason;
    uint16_t offset;
  };
  auto start_edit = [&s](int hash, std::function<void(BatchConfig&)> edit) {
    BatchConfig c;
    std::vector<Desc> d = s.build(hash_spec({message(40)}, hash), &c);
    edit(c);
    d[0] = desc_start(c);
    return d;
  };
  auto entry_edit = [&s](int hash, std::vector<EntrySpec> entries, size_t index, std::function<void(Desc&)> edit) {
    std::vector<Desc> d = s.build(hash_spec(std::move(entries), hash));
    edit(d[index]);
    return d;
  };
  auto with_height = [&s](int hash, std::vector<EntrySpec> entries, int64_t height) {
    BatchSpec spec = hash_spec(std::move(entries), hash);
    spec.height = height;
    return s.build(spec);
  };
  const std::vector<Case> cases = {
      {"continuation in a Keccak-256 batch",
       [&] { return s.build(hash_spec({message(8), continuation(1)}, kHashKeccak256)); }, kStatusMalformed,
       kMalKeccakCont, 2},
      {"continuation first in a SHA3-256 batch",
       [&] { return s.build(hash_spec({continuation(2), message(8)}, kHashSha3_256)); }, kStatusMalformed,
       kMalKeccakCont, 1},
      {"hash code 3", [&] { return start_edit(kHashKeccak256, [](BatchConfig& c) { c.hash = 3; }); },
       kStatusMalformed, kMalHashBuild, 0},
      {"hash code 3 with Goldilocks Montgomery",
       [&] {
         return start_edit(kHashSha256, [](BatchConfig& c) {
           c.hash = 3;
           c.field = kGoldilocks;
           c.montgomery = true;
         });
       },
       kStatusMalformed, kMalFieldEncoding, 0},
      {"hash code 3 with a short column stride",
       [&] {
         return start_edit(kHashSha256, [](BatchConfig& c) {
           c.hash = 3;
           c.layout = kColMajor;
           c.stride = 64;
         });
       },
       kStatusMalformed, kMalStride, 0},
      {"Keccak-256 with a height of 63",
       [&] { return start_edit(kHashKeccak256, [](BatchConfig& c) { c.height = 63; }); }, kStatusMalformed,
       kMalHeight, 0},
      {"Keccak continuation with an unaligned chaining state",
       [&] {
         return entry_edit(kHashKeccak256, {message(8), continuation(1)}, 2, [](Desc& w) { w[6] += 8; });
       },
       kStatusMalformed, kMalAlign, 2},
      {"Keccak continuation of no blocks",
       [&] { return entry_edit(kHashSha3_256, {continuation(1)}, 1, [](Desc& w) { w[2] = 0; }); }, kStatusMalformed,
       kMalLength, 1},
      {"Keccak continuation with a reserved bit",
       [&] { return entry_edit(kHashKeccak256, {message(3), continuation(1)}, 2, [](Desc& w) { w[3] = 1; }); },
       kStatusMalformed, kMalReserved, 2},
      {"Keccak continuation with its chaining state in the result region",
       [&] {
         BatchConfig c;
         std::vector<Desc> d = s.build(hash_spec({message(8), continuation(1)}, kHashSha3_256), &c);
         d[2][6] = static_cast<uint32_t>(c.result_base);
         d[2][7] = static_cast<uint32_t>(c.result_base >> 32) & 0xffff;
         return d;
       },
       kStatusMalformed, kMalChainRegion, 2},
      {"Keccak message of 2^32 + 1 bytes",
       [&] {
         return entry_edit(kHashKeccak256, {message(8)}, 1, [](Desc& w) {
           w[2] = 1;
           w[3] = 1;
         });
       },
       kStatusMalformed, kMalLength, 1},
      {"Keccak message of 2^32 bytes",
       [&] {
         return entry_edit(kHashSha3_256, {message(8)}, 1, [](Desc& w) {
           w[2] = 0;
           w[3] = 1;
         });
       },
       kStatusOverflow, 0, 1},
      {"overflow ahead of a Keccak continuation",
       [&] { return with_height(kHashKeccak256, {message(200), continuation(1)}, 170); }, kStatusOverflow, 0, 1},
      {"Keccak continuation ahead of an overflow",
       [&] { return with_height(kHashKeccak256, {message(100), continuation(1), message(300)}, 170); },
       kStatusMalformed, kMalKeccakCont, 2},
      {"Keccak continuation that would overflow",
       [&] { return with_height(kHashSha3_256, {continuation(4)}, 170); }, kStatusMalformed, kMalKeccakCont, 1},
  };
  unsigned k = 0;
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    std::vector<Desc> descs = c.build();
    const int good_hash = k++ % 2 ? kHashSha3_256 : kHashKeccak256;
    const std::vector<Desc> good = s.build(hash_spec({message(30), message(140)}, good_hash));
    descs.insert(descs.end(), good.begin(), good.end());
    host.post(descs);
    const Expected bad = host.expected.front();
    expect_status(bad, c.status, c.reason);
    if (bad.batch.offset != c.offset) {
      fail("test setup: the model reports another offset", bad.stimulus, std::to_string(c.offset),
           std::to_string(bad.batch.offset));
    }
    run_posted(h);
    check_err_log(h, 0, host.done[host.done.size() - 2]);
    if (host.done.back().batch.status != kStatusOk) fail("good batch after the case", host.done.back().stimulus);
  }
  check_counters(h);
  h.pass(std::to_string(cases.size()) + " malformed Keccak cases");
}

// The default build rejects Keccak-256 and SHA3-256 batch-starts (reason 11)
// and runs the SHA-256 batch behind each. A lower reason of the batch-start
// wins, and a RIPEMD-160 batch-start is reason 11 as well.
void test_kec_not_built(Harness& h) {
  if (kKeccakBuild) fail("test needs the default build");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    const char* name;
    std::vector<EntrySpec> entries;
    int hash;
    std::function<void(BatchConfig&)> edit;
    uint8_t reason;
  };
  const std::vector<Case> cases = {
      {"Keccak-256", {message(10)}, kHashKeccak256, nullptr, kMalHashBuild},
      {"SHA3-256", {message(200), message(0)}, kHashSha3_256, nullptr, kMalHashBuild},
      {"Keccak-256 with no entries", {}, kHashKeccak256, nullptr, kMalHashBuild},
      {"Keccak-256 with a continuation", {message(3), continuation(1)}, kHashKeccak256, nullptr, kMalHashBuild},
      {"hash code 3", {message(10)}, 3, nullptr, kMalHashBuild},
      {"SHA3-256 in Goldilocks Montgomery", {message(10)}, kHashSha3_256,
       [](BatchConfig& c) {
         c.field = kGoldilocks;
         c.montgomery = true;
       },
       kMalFieldEncoding},
      {"Keccak-256 with a height of 63", {}, kHashKeccak256, [](BatchConfig& c) { c.height = 63; }, kMalHeight},
      {"SHA3-256 with a short column stride", {message(10)}, kHashSha3_256,
       [](BatchConfig& c) {
         c.layout = kColMajor;
         c.stride = 64;
       },
       kMalStride},
  };
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    BatchConfig config;
    std::vector<Desc> descs = s.build(hash_spec(c.entries, c.hash == 3 ? kHashSha256 : c.hash), &config);
    if (c.hash == 3) config.hash = 3;
    if (c.edit) c.edit(config);
    descs[0] = desc_start(config);
    const std::vector<Desc> good = s.build(spec_of({message(30), continuation(1), message(64)}));
    descs.insert(descs.end(), good.begin(), good.end());
    host.post(descs);
    const Expected bad = host.expected.front();
    expect_status(bad, kStatusMalformed, c.reason);
    run_posted(h);
    check_err_log(h, 0, host.done[host.done.size() - 2]);
    if (host.done.back().batch.status != kStatusOk) fail("SHA-256 batch after the case", host.done.back().stimulus);
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after the case", bad.stimulus, hex(host.model_rings.dring_head), hex(head));
    }
  }
  check_counters(h);
  const uint32_t id = h.read_reg(0, kRegId);
  if (id != expected_id(0)) fail("ID register of the default build", "", hex(expected_id(0)), hex(id));
  h.pass(std::to_string(cases.size()) + " Keccak batch-starts rejected by the default build");
}

// ID of every instance: SHA-256 always, Keccak as the build has it
void test_id(Harness& h) {
  for (int i = 0; i < h.instances(); i++) {
    const uint32_t id = h.read_reg(i, kRegId);
    if (id != expected_id(i)) {
      fail("ID register of instance " + std::to_string(i), "", hex(expected_id(i)), hex(id));
    }
    h.write_reg(i, kRegId, ~expected_id(i));
    const uint32_t again = h.read_reg(i, kRegId);
    if (again != expected_id(i)) fail("ID register after a write", "", hex(expected_id(i)), hex(again));
  }
  h.pass(std::string("ID ") + hex(expected_id(0)) + " on " + std::to_string(h.instances()) + " instances");
}

// Two instances on one memory running different hashes at the same time,
// with an abort on one while the other keeps running
void test_two_hashes(Harness& h) {
  if (h.instances() < 2) fail("test needs the two-instance build");
  Stimulus s0 = stimulus(h, 0), s1 = stimulus(h, 1);
  bring_up(h, 0, s0);
  bring_up(h, 1, s1);
  Stimulus* s[2] = {&s0, &s1};
  for (int i = 0; i < 2; i++) h.host(i).foreign.push_back({Region::kTrace, window(1 - i), kWindowBytes, 0, 1});
  // +hash=ripemd puts RIPEMD-160 batches against the other hashes
  const bool ripemd = hash_arg(kHashSha256) == kHashRipemd160;
  const int keccak_hashes[2][3] = {{kHashKeccak256, kHashSha3_256, kHashSha256},
                                   {kHashSha256, kHashKeccak256, kHashSha3_256}};
  const int ripemd_hashes[2][3] = {{kHashRipemd160, kHashKeccak256, kHashRipemd160},
                                   {kHashSha256, kHashRipemd160, kHashSha3_256}};
  const auto& hashes = ripemd ? ripemd_hashes : keccak_hashes;
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 3));
  for (unsigned round = 0; round < rounds; round++) {
    for (int i = 0; i < 2; i++) {
      Injection injection;
      injection.abort = i == 1 && round == 1;
      const int hash = hashes[i][round % 3];
      const int field = (round + i) % 3 == 2 ? kGoldilocks : (round + i) % 3 ? kKoalaBear : kBabyBear;
      h.host(i).post(s[i]->build(s[i]->random_spec(1, 6, 500, round % 2 ? kColMajor : kRowMajor, field,
                                                   field != kGoldilocks && i == 1,
                                                   keccak_hash(hash) ? 0.0 : 0.2, hash)),
                     injection);
      h.host(i).doorbell();
    }
    if (round == 1) {
      const uint64_t base = h.writer(1).beats;
      h.run_until([&] { return h.writer(1).beats > base + 300; }, 100000, "W beats on instance 1");
      h.write_reg(1, kRegCtrl, kCtrlEnable | kCtrlAbort);
    }
    const uint64_t limit = budget(h.host(0)) + budget(h.host(1));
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
      if (((x.record[0] >> 8) & 7) != static_cast<uint32_t>(i)) {
        fail("instance number in a completion record", x.stimulus, std::to_string(i), hex(x.record[0]));
      }
    }
    check_counters(h, i);
  }
  h.pass(std::to_string(rounds) + " rounds of different hashes on two instances");
}

// Descriptors with two faults around a Keccak batch, one of them a count or
// hash fault, where the lower reason is the one reported, and faults in a
// later descriptor that lose to a hash fault at the batch-start. The Keccak
// build and the default build each have their own cases. Each case is
// followed by a good batch, and the head must land where the model puts it.
void test_kec_rank(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  struct Case {
    const char* name;
    std::function<std::vector<Desc>()> build;
    uint8_t reason;
    uint16_t offset;
  };
  auto three = [&s](int hash) { return s.build(hash_spec({message(8), message(9), message(10)}, hash)); };
  auto edited = [&](int hash, size_t index, std::function<void(Desc&)> edit) {
    return [=] {
      std::vector<Desc> d = three(hash);
      edit(d[index]);
      return d;
    };
  };
  auto start_edit = [&](int hash, std::function<void(BatchConfig&, Desc&)> edit) {
    return [=, &s] {
      BatchConfig c;
      std::vector<Desc> d = s.build(hash_spec({message(40), message(300)}, hash), &c);
      Desc w = desc_start(c);
      edit(c, w);
      d[0] = w;
      return d;
    };
  };
  auto inner_start = [](int hash) {
    return [hash](Desc& w) {
      w = Desc{};
      w[0] = kDescStart | static_cast<uint32_t>(hash) << 8 | 3u << 16;
      w[1] = 256;
    };
  };
  auto count_by = [](int delta) {
    return [delta](BatchConfig&, Desc& w) { set_count(w, (w[0] >> 16) + delta); };
  };

  std::vector<Case> cases;
  if (kKeccakBuild) {
    cases = {
        {"continuation in place of the Keccak-256 batch-end", edited(kHashKeccak256, 4, [](Desc& w) {
           w = desc_continue(0x1000, 1, 0x2000);
         }), kMalCount, 4},
        {"continuation with a reserved bit in place of the SHA3-256 batch-end", edited(kHashSha3_256, 4, [](Desc& w) {
           w = desc_continue(0x1000, 1, 0x2000);
           w[1] = 1;
         }), kMalReserved, 4},
        {"continuation of no blocks in place of the Keccak-256 batch-end", edited(kHashKeccak256, 4, [](Desc& w) {
           w = desc_continue(0x1000, 0, 0x2000);
         }), kMalLength, 4},
        {"continuation at offset 1 of a SHA3-256 batch whose count is one long",
         [&] {
           std::vector<Desc> d = s.build(hash_spec({continuation(1), message(9)}, kHashSha3_256));
           set_count(d[0], static_cast<uint32_t>(d.size() + 1));
           return d;
         },
         kMalKeccakCont, 1},
        // The search resumes at this batch-start, which runs with the
        // message and batch-end behind it, so it gets regions of its own
        {"SHA3-256 batch-start at offset 2 of a Keccak-256 batch", edited(kHashKeccak256, 2,
         [&](Desc& w) {
           BatchConfig c;
           s.build(hash_spec({message(10)}, kHashSha3_256), &c);
           w = desc_start(c);
         }), kMalCount, 2},
        {"batch-start with hash code 3 at offset 2", edited(kHashSha3_256, 2, inner_start(3)), kMalCount, 2},
        {"batch-start with hash code 3 and a reserved bit at offset 2", edited(kHashKeccak256, 2,
         [&](Desc& w) {
           inner_start(3)(w);
           w[0] |= 1u << 12;
         }), kMalReserved, 2},
        {"Keccak-256 batch-start with a reserved bit", start_edit(kHashKeccak256, [](BatchConfig&, Desc& w) {
           w[0] |= 1u << 11;
         }), kMalReserved, 0},
        {"hash code 3 with a reserved bit", start_edit(kHashKeccak256, [](BatchConfig&, Desc& w) {
           w[0] |= 3u << 8 | 1u << 15;
         }), kMalReserved, 0},
        {"hash code 3 with an unaligned trace base", start_edit(kHashSha3_256, [](BatchConfig&, Desc& w) {
           w[0] |= 3u << 8;
           w[4] += 32;
         }), kMalAlign, 0},
        {"hash code 3 with a count above the ring's size", start_edit(kHashKeccak256, [](BatchConfig&, Desc& w) {
           w[0] |= 3u << 8;
           set_count(w, 2000);
         }), kMalCount, 0},
        {"SHA3-256 batch with a count one short", start_edit(kHashSha3_256, count_by(-1)), kMalCount, 2},
    };
  } else {
    cases = {
        {"Keccak-256 batch-start with a count of 1", start_edit(kHashKeccak256, [](BatchConfig&, Desc& w) {
           set_count(w, 1);
         }), kMalCount, 0},
        {"SHA3-256 batch-start with a count one short", start_edit(kHashSha3_256, count_by(-1)), kMalHashBuild, 0},
        {"Keccak-256 batch-start with a count one long", start_edit(kHashKeccak256, count_by(1)), kMalHashBuild, 0},
        {"Keccak-256 batch-start with a reserved bit", start_edit(kHashKeccak256, [](BatchConfig&, Desc& w) {
           w[0] |= 1u << 14;
         }), kMalReserved, 0},
        {"SHA3-256 batch-start with an unaligned multiplicity base",
         start_edit(kHashSha3_256, [](BatchConfig&, Desc& w) { w[6] += 16; }), kMalAlign, 0},
        {"Keccak-256 batch-start at offset 2 of a SHA-256 batch", edited(kHashSha256, 2, inner_start(kHashKeccak256)),
         kMalCount, 2},
        {"SHA3-256 batch-start with a continuation in place of its batch-end",
         [&] {
           std::vector<Desc> d = s.build(hash_spec({message(8)}, kHashSha3_256));
           d[2] = desc_continue(0x1000, 1, 0x2000);
           return d;
         },
         kMalHashBuild, 0},
    };
  }
  const int good_hash = kKeccakBuild ? kHashKeccak256 : kHashSha256;
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    const std::vector<Desc> descs = c.build();
    run_malformed_case(h, descs, s.build(hash_spec({message(30), message(140)}, good_hash)), c.reason, c.offset);
  }
  check_counters(h);
  h.pass(std::to_string(cases.size()) + " cases");
}

// Row counts of long Keccak messages near the largest heights, found by the
// check pass alone. A message of 136 k - 1 bytes makes k blocks and one of
// 136 k bytes makes k + 1, so a height of 170 k + r (r below 170) holds the
// first and overflows on the second. The first is followed by an empty
// message, which overflows at offset 2, so no case writes a trace. The
// lengths are written into the descriptors after the build and the sources
// are never read.
void test_kec_rows_large(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    uint64_t blocks, spare, below;  // height 170 blocks + spare, length 136 blocks - below
  };
  std::vector<Case> cases = {{24671, 169, 1}, {24671, 169, 0}, {24672, 64, 1}, {24672, 64, 0}, {24672, 64, 136}};
  for (unsigned k = 0; k < g_args.num("rounds", 8); k++) {
    const uint64_t blocks = s.random(1000, kMaxHeight / kKecBlockRows - 1);
    cases.push_back({blocks, s.random(0, kKecBlockRows - 1), k % 2 ? s.random(0, 136) : k % 4 == 0});
  }
  unsigned n = 0;
  for (const Case& c : cases) {
    const uint64_t height = kKecBlockRows * c.blocks + c.spare;
    const uint64_t length = kKecRateBytes * c.blocks - c.below;
    const bool fits = length / kKecRateBytes + 1 == c.blocks;
    const int hash = n++ % 2 ? kHashSha3_256 : kHashKeccak256;
    BatchSpec spec = hash_spec({message(8), message(0)}, hash);
    spec.height = static_cast<int64_t>(height);
    std::vector<Desc> descs = s.build(spec);
    descs[1][2] = static_cast<uint32_t>(length);
    descs[1][3] = static_cast<uint32_t>(length >> 32);
    std::printf("case: height %llu, message of %llu bytes, %s\n", static_cast<unsigned long long>(height),
                static_cast<unsigned long long>(length), fits ? "fits" : "overflows");
    host.post(descs);
    const Expected& x = host.expected.back();
    expect_status(x, kStatusOverflow);
    if (x.batch.offset != (fits ? 2 : 1)) {
      fail("test setup: the model reports another offset", x.stimulus, fits ? "2" : "1",
           std::to_string(x.batch.offset));
    }
  }
  {
    // The longest message, 2^32 bytes less one
    BatchSpec spec = hash_spec({message(8)}, kHashKeccak256);
    spec.height = kMaxHeight;
    std::vector<Desc> descs = s.build(spec);
    descs[1][2] = ~0u;
    host.post(descs);
    expect_status(host.expected.back(), kStatusOverflow);
  }
  const size_t first = host.done.size();
  run_posted(h);
  for (size_t k = first; k < host.done.size(); k++) {
    if (host.done[k].batch.status != kStatusOverflow) fail("batch did not overflow", host.done[k].stimulus);
  }
  check_err_log(h, 0, host.done[first]);
  run_one(h, s, s.build(hash_spec({message(135), message(136)}, kHashSha3_256)));
  check_counters(h);
  h.pass(std::to_string(cases.size() + 1) + " overflowing batches");
}

// RIPEMD-160 batches

std::string hex_text(const uint8_t* bytes, size_t n) {
  std::string out;
  char buf[4];
  for (size_t i = 0; i < n; i++) {
    std::snprintf(buf, sizeof buf, "%02x", bytes[i]);
    out += buf;
  }
  return out;
}

// RIPEMD-160 known answers in both layouts: the empty message and "abc",
// once at an odd address just below a page end. A slot holds h0 to h4
// little-endian and then 12 zero bytes, so the empty message's slot starts
// 9c 11 85 a5.
void test_rmd_known_answers(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Answer {
    const char* message;
    const char* digest;
  };
  const Answer answers[] = {{"", "9c1185a5c5e9fc54612808977ee8f548b2258d31"},
                            {"abc", "8eb208f7e05d987a9b044a8e98c6b087f15a0bfc"}};
  const std::string zeros(24, '0');
  unsigned slots = 0;
  for (int layout : {kRowMajor, kColMajor}) {
    BatchConfig config;
    std::vector<Desc> descs =
        s.build(hash_spec({message(0), message(3), message(3, 4096 - 1)}, kHashRipemd160, layout), &config);
    for (size_t m = 1; m < 3; m++) h.memory.write(entry_source(descs[m + 1]), "abc", 3);
    const size_t first = host.done.size();
    host.post(descs);
    run_posted(h);
    expect_ok(host, first);
    for (size_t m = 0; m < 3; m++) {
      const Answer& a = answers[m == 0 ? 0 : 1];
      uint8_t slot[32];
      h.memory.read(config.result_base + 32 * m, slot, 32);
      const std::string seen = hex_text(slot, 32);
      if (seen != a.digest + zeros) {
        fail("RIPEMD-160 result slot " + std::to_string(m) + " of \"" + a.message + "\"", host.done.back().stimulus,
             a.digest + zeros, seen);
      }
      slots++;
    }
  }
  check_counters(h);
  h.pass(std::to_string(slots) + " RIPEMD-160 known answers, 2 batches");
}

// Batches that fill their height exactly (multiples of 41 rows) and batches
// one block over it, in the layout of the arguments. 656 rows is also a
// multiple of the 16-row tile.
void test_rmd_exact_fill(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const int layout = layout_arg(kRowMajor);
  struct Case {
    const char* name;
    std::vector<EntrySpec> entries;
    int64_t height;
    uint8_t status;
    uint16_t offset;
  };
  const std::vector<Case> cases = {
      {"two blocks in 82 rows", {message(55), message(0)}, 82, kStatusOk, 0},
      {"sixteen blocks in 656 rows", {message(16 * 64 - 9)}, 656, kStatusOk, 0},
      {"a continuation and a message in 123 rows", {continuation(2), message(0)}, 123, kStatusOk, 0},
      {"forty-one blocks in 1,681 rows", {message(700), continuation(20), message(63), message(64), message(311)},
       1681, kStatusOk, 0},
      {"three blocks in 122 rows", {message(55), message(64)}, 122, kStatusOverflow, 2},
      {"a continuation one block over", {message(10), continuation(2)}, 122, kStatusOverflow, 2},
      {"two blocks of 56 bytes in 64 rows", {message(56)}, 64, kStatusOverflow, 1},
      {"one block in 64 rows", {message(55)}, 64, kStatusOk, 0},
  };
  for (const Case& c : cases) {
    BatchSpec spec = hash_spec(c.entries, kHashRipemd160, layout);
    spec.height = c.height;
    host.post(s.build(spec));
    const Expected& x = host.expected.back();
    expect_status(x, c.status);
    if (x.batch.offset != c.offset) {
      fail("test setup: the model reports another offset for " + std::string(c.name), x.stimulus,
           std::to_string(c.offset), std::to_string(x.batch.offset));
    }
    uint64_t rows = 0;
    for (const EntrySpec& e : c.entries) rows += entry_rows(kHashRipemd160, e);
    if (c.status == kStatusOk && x.batch.real_rows() != rows) {
      fail("test setup: the model counts other rows for " + std::string(c.name), x.stimulus, std::to_string(rows),
           std::to_string(x.batch.real_rows()));
    }
  }
  const size_t first = host.done.size();
  run_posted(h);
  for (size_t k = first; k < host.done.size(); k++) {
    if (host.done[k].batch.status != kStatusOk) {
      check_err_log(h, 0, host.done[k]);
      break;
    }
  }
  run_one(h, s, s.build(hash_spec({message(20), continuation(1)}, kHashRipemd160, layout)));
  check_counters(h);
  h.pass(std::to_string(cases.size() + 1) + " batches");
}

// Batches that change hash in one instance: SHA-256, RIPEMD-160,
// Keccak-256, RIPEMD-160, SHA3-256, RIPEMD-160, first under one doorbell and
// then one doorbell each. Layout, field and encoding change with them, and the
// SHA-256 and RIPEMD-160 batches carry continuations.
void test_rmd_switch(Harness& h) {
  if (!kKeccakBuild || !kRipemdBuild) fail("test needs the build with every path");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const int hashes[] = {kHashSha256,    kHashRipemd160, kHashKeccak256, kHashRipemd160,
                        kHashSha3_256, kHashRipemd160, kHashSha256};
  struct Shape {
    int layout, field;
    bool mont;
  };
  const Shape shapes[] = {{kRowMajor, kBabyBear, false}, {kColMajor, kKoalaBear, true}, {kRowMajor, kGoldilocks, false},
                          {kColMajor, kBabyBear, true},  {kRowMajor, kKoalaBear, false}};
  unsigned batches = 0;
  for (int pass = 0; pass < 2; pass++) {
    const size_t first = host.done.size();
    for (size_t k = 0; k < std::size(hashes); k++) {
      const Shape& shape = shapes[(k + pass) % std::size(shapes)];
      BatchSpec spec = s.random_spec(1, 6, 700, shape.layout, shape.field, shape.mont,
                                     keccak_hash(hashes[k]) ? 0.0 : 0.3, hashes[k]);
      host.post(s.build(spec));
      batches++;
      if (pass == 1) run_posted(h);
    }
    if (pass == 0) run_posted(h);
    expect_ok(host, first);
  }
  check_counters(h);
  h.pass(std::to_string(batches) + " batches changing hash");
}

// Malformed RIPEMD-160 batches on a build with the path, each followed by a
// good RIPEMD-160 batch. Continuations are allowed, so their own faults are
// reported, and a lower reason of the same descriptor wins.
void test_rmd_malformed(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    const char* name;
    std::function<std::vector<Desc>()> build;
    uint8_t status, reason;
    uint16_t offset;
  };
  auto start_edit = [&s](std::function<void(BatchConfig&)> edit) {
    BatchConfig c;
    std::vector<Desc> d = s.build(hash_spec({message(40), continuation(1)}, kHashRipemd160), &c);
    edit(c);
    d[0] = desc_start(c);
    return d;
  };
  auto entry_edit = [&s](std::vector<EntrySpec> entries, size_t index, std::function<void(Desc&)> edit) {
    std::vector<Desc> d = s.build(hash_spec(std::move(entries), kHashRipemd160));
    edit(d[index]);
    return d;
  };
  auto chain_at = [&s](std::function<uint64_t(const BatchConfig&)> place) {
    BatchConfig c;
    std::vector<Desc> d = s.build(hash_spec({message(8), continuation(1), message(70)}, kHashRipemd160), &c);
    const uint64_t addr = place(c);
    d[2][6] = static_cast<uint32_t>(addr);
    d[2][7] = static_cast<uint32_t>(addr >> 32) & 0xffff;
    return d;
  };
  auto with_height = [&s](std::vector<EntrySpec> entries, int64_t height) {
    BatchSpec spec = hash_spec(std::move(entries), kHashRipemd160);
    spec.height = height;
    return s.build(spec);
  };
  const std::vector<Case> cases = {
      {"Goldilocks Montgomery",
       [&] {
         return start_edit([](BatchConfig& c) {
           c.field = kGoldilocks;
           c.montgomery = true;
         });
       },
       kStatusMalformed, kMalFieldEncoding, 0},
      {"short column stride",
       [&] {
         return start_edit([](BatchConfig& c) {
           c.layout = kColMajor;
           c.stride = 64;
         });
       },
       kStatusMalformed, kMalStride, 0},
      {"height of 63", [&] { return start_edit([](BatchConfig& c) { c.height = 63; }); }, kStatusMalformed,
       kMalHeight, 0},
      {"reserved bit in the batch-start",
       [&] {
         std::vector<Desc> d = s.build(hash_spec({message(40)}, kHashRipemd160));
         d[0][0] |= 1u << 13;
         return d;
       },
       kStatusMalformed, kMalReserved, 0},
      {"unaligned multiplicity base",
       [&] {
         std::vector<Desc> d = s.build(hash_spec({message(40)}, kHashRipemd160));
         d[0][6] += 16;
         return d;
       },
       kStatusMalformed, kMalAlign, 0},
      {"count one short",
       [&] {
         std::vector<Desc> d = s.build(hash_spec({message(40), message(41)}, kHashRipemd160));
         set_count(d[0], static_cast<uint32_t>(d.size() - 1));
         return d;
       },
       kStatusMalformed, kMalCount, 2},
      {"continuation with an unaligned chaining state",
       [&] { return entry_edit({message(8), continuation(1)}, 2, [](Desc& w) { w[6] += 8; }); }, kStatusMalformed,
       kMalAlign, 2},
      {"continuation with its chaining state 20 bytes in",
       [&] { return entry_edit({continuation(2)}, 1, [](Desc& w) { w[6] += 20; }); }, kStatusMalformed, kMalAlign,
       1},
      {"continuation of no blocks",
       [&] { return entry_edit({message(3), continuation(1)}, 2, [](Desc& w) { w[2] = 0; }); }, kStatusMalformed,
       kMalLength, 2},
      {"continuation of 2^26 + 1 blocks",
       [&] { return entry_edit({continuation(1)}, 1, [](Desc& w) { w[2] = (1u << 26) + 1; }); }, kStatusMalformed,
       kMalLength, 1},
      {"continuation with a reserved bit",
       [&] { return entry_edit({message(3), continuation(1)}, 2, [](Desc& w) { w[7] |= 1u << 20; }); },
       kStatusMalformed, kMalReserved, 2},
      {"chaining state at the first result slot", [&] { return chain_at([](const BatchConfig& c) { return c.result_base; }); },
       kStatusMalformed, kMalChainRegion, 2},
      {"chaining state at the last result slot",
       [&] { return chain_at([](const BatchConfig& c) { return c.result_base + 64; }); }, kStatusMalformed,
       kMalChainRegion, 2},
      {"chaining state right after the result region",
       [&] { return chain_at([](const BatchConfig& c) { return c.result_base + 96; }); }, kStatusOk, 0, 0},
      {"message of 2^32 + 1 bytes",
       [&] {
         return entry_edit({message(8)}, 1, [](Desc& w) {
           w[2] = 1;
           w[3] = 1;
         });
       },
       kStatusMalformed, kMalLength, 1},
      {"message of 2^32 bytes", [&] {
         return entry_edit({message(8)}, 1, [](Desc& w) {
           w[2] = 0;
           w[3] = 1;
         });
       },
       kStatusOverflow, 0, 1},
      {"overflow ahead of a bad continuation",
       [&] {
         std::vector<Desc> d = with_height({message(200), continuation(1)}, 64);
         d[2][2] = 0;
         return d;
       },
       kStatusOverflow, 0, 1},
      {"bad continuation ahead of an overflow",
       [&] {
         std::vector<Desc> d = with_height({message(20), continuation(1), message(300)}, 82);
         d[2][6] += 4;
         return d;
       },
       kStatusMalformed, kMalAlign, 2},
      {"continuation that overflows", [&] { return with_height({message(20), continuation(2)}, 100); },
       kStatusOverflow, 0, 2},
  };
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    std::vector<Desc> descs = c.build();
    const std::vector<Desc> good = s.build(hash_spec({message(30), continuation(1), message(140)}, kHashRipemd160));
    descs.insert(descs.end(), good.begin(), good.end());
    const size_t done_before = host.done.size();
    host.post(descs);
    const Expected bad = host.expected.front();
    expect_status(bad, c.status, c.reason);
    if (bad.batch.offset != c.offset) {
      fail("test setup: the model reports another offset", bad.stimulus, std::to_string(c.offset),
           std::to_string(bad.batch.offset));
    }
    run_posted(h);
    if (c.status != kStatusOk) check_err_log(h, 0, host.done[done_before]);
    if (host.done.back().batch.status != kStatusOk) fail("good batch after the case", host.done.back().stimulus);
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after the case", bad.stimulus, hex(host.model_rings.dring_head), hex(head));
    }
  }
  check_counters(h);
  h.pass(std::to_string(cases.size()) + " malformed RIPEMD-160 cases");
}

// A build without the RIPEMD path rejects RIPEMD-160 batch-starts with
// reason 11 and runs the batch behind each, SHA-256 or, where built,
// Keccak-256. A lower reason of the batch-start wins, and a count fault
// loses to reason 11 because the batch-start is checked first.
void test_rmd_not_built(Harness& h) {
  if (kRipemdBuild) fail("test needs a build without the RIPEMD path");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    const char* name;
    std::vector<EntrySpec> entries;
    std::function<void(BatchConfig&)> edit;
    uint8_t reason;
  };
  const std::vector<Case> cases = {
      {"one message", {message(10)}, nullptr, kMalHashBuild},
      {"a message and a continuation", {message(200), continuation(1)}, nullptr, kMalHashBuild},
      {"no entries", {}, nullptr, kMalHashBuild},
      {"count one short", {message(3), message(4)}, [](BatchConfig& c) { c.count--; }, kMalHashBuild},
      {"count one long", {message(3)}, [](BatchConfig& c) { c.count++; }, kMalHashBuild},
      {"Goldilocks Montgomery", {message(10)},
       [](BatchConfig& c) {
         c.field = kGoldilocks;
         c.montgomery = true;
       },
       kMalFieldEncoding},
      {"height of 63", {}, [](BatchConfig& c) { c.height = 63; }, kMalHeight},
      {"short column stride", {message(10)},
       [](BatchConfig& c) {
         c.layout = kColMajor;
         c.stride = 64;
       },
       kMalStride},
      {"unaligned trace base", {message(10)}, [](BatchConfig& c) { c.trace_base += 32; }, kMalAlign},
  };
  unsigned k = 0;
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    BatchConfig config;
    std::vector<Desc> descs = s.build(hash_spec(c.entries, kHashRipemd160), &config);
    if (c.edit) c.edit(config);
    descs[0] = desc_start(config);
    const int good_hash = kKeccakBuild && k++ % 2 ? kHashKeccak256 : kHashSha256;
    const std::vector<Desc> good = s.build(hash_spec(
        good_hash == kHashSha256 ? std::vector<EntrySpec>{message(30), continuation(1)} : std::vector<EntrySpec>{message(30)},
        good_hash));
    descs.insert(descs.end(), good.begin(), good.end());
    const size_t done_before = host.done.size();
    host.post(descs);
    const Expected bad = host.expected.front();
    expect_status(bad, kStatusMalformed, c.reason);
    if (bad.batch.offset != 0) fail("test setup: the model reports another offset", bad.stimulus, "0",
                                    std::to_string(bad.batch.offset));
    run_posted(h);
    check_err_log(h, 0, host.done[done_before]);
    if (host.done.back().batch.status != kStatusOk) fail("batch after the case", host.done.back().stimulus);
    const uint32_t head = h.read_reg(0, kRegDringHead);
    if (head != host.model_rings.dring_head) {
      fail("DRING_HEAD after the case", bad.stimulus, hex(host.model_rings.dring_head), hex(head));
    }
  }
  check_counters(h);
  const uint32_t id = h.read_reg(0, kRegId);
  if (id != expected_id(0) || (id & 1u << 5)) fail("ID register of a build without RIPEMD", "", hex(expected_id(0)), hex(id));
  h.pass(std::to_string(cases.size()) + " RIPEMD-160 batch-starts rejected");
}

// Abort while a RIPEMD-160 block is being hashed: the abort is written when
// the first W beat of a chosen real row lands, in row 1 of the first block,
// in the middle of a block, in a feed-forward row and in the last step row.
// Row-major, so the row of a beat follows from its address. Each aborted
// batch is followed by good batches of another hash and of RIPEMD-160.
void test_rmd_abort_rows(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  struct Point {
    unsigned block, row;
  };
  const Point points[] = {{0, 1}, {2, 20}, {5, 40}, {9, 39}};
  unsigned k = 0;
  for (const Point& p : points) {
    abort_in_row(h, s, hash_spec({message(1000), continuation(3), message(200)}, kHashRipemd160, kRowMajor,
                                 field_arg(kBabyBear)),
                 kRipemdRows, p.block, p.row);
    const int other = kKeccakBuild && k++ % 2 ? kHashKeccak256 : kHashSha256;
    expect_status(run_one(h, s, s.build(hash_spec({message(300), message(55)}, other))), kStatusOk);
    expect_status(run_one(h, s, s.build(hash_spec({message(64), continuation(2)}, kHashRipemd160))), kStatusOk);
  }
  check_counters(h);
  h.pass(std::to_string(std::size(points)) + " aborts inside RIPEMD-160 blocks");
}

// One message hashed over three batches in alternating layouts. The first
// continues from the initial value, written as a chaining state with junk in
// its last 12 bytes, and each later one from the result slot of the batch
// before. The last carries the padded tail, so its slot must hold OpenSSL's
// digest of the whole message. +length sets the message bytes (1,000).
void test_rmd_chain(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const uint64_t length = g_args.num("length", 1000);
  std::vector<uint8_t> padded(length);
  for (auto& b : padded) b = static_cast<uint8_t>(s.rng()());
  const std::vector<uint8_t> text = padded;
  padded.push_back(0x80);
  while (padded.size() % 64 != 56) padded.push_back(0);
  for (int k = 0; k < 8; k++) padded.push_back(static_cast<uint8_t>((8 * length) >> (8 * k)));
  const uint64_t blocks = padded.size() / 64;
  if (blocks < 3) fail("test setup: the message needs three blocks", "", "+length of at least 120", std::to_string(length));
  const uint64_t source = s.alloc().take(padded.size() + 64, 1, s.random(1, 63));
  h.memory.write(source, padded.data(), padded.size());

  const uint32_t iv[5] = {0x67452301, 0xefcdab89, 0x98badcfe, 0x10325476, 0xc3d2e1f0};
  uint64_t chain = s.alloc().take(32, 32);
  s.fill(chain, 32);
  for (int i = 0; i < 5; i++) h.memory.set_word(chain + 4 * i, iv[i]);

  const uint64_t cuts[4] = {0, blocks / 3, 2 * blocks / 3, blocks};
  for (int part = 0; part < 3; part++) {
    const uint64_t n = cuts[part + 1] - cuts[part];
    BatchConfig config;
    std::vector<Desc> descs =
        s.build(hash_spec({continuation(n)}, kHashRipemd160, part % 2 ? kColMajor : kRowMajor), &config);
    descs[1] = desc_continue(source + 64 * cuts[part], n, chain);
    const size_t first = host.done.size();
    host.post(descs);
    run_posted(h);
    expect_ok(host, first);
    chain = config.result_base;
  }

  uint8_t want[32], seen[32];
  const std::string error = openssl_ripemd(text.data(), text.size(), nullptr, want);
  if (!error.empty()) fail(error);
  h.memory.read(chain, seen, 32);
  if (std::memcmp(want, seen, 32) != 0) {
    fail("result slot of the last part", host.done.back().stimulus, hex_text(want, 32), hex_text(seen, 32));
  }
  check_counters(h);
  h.pass(std::to_string(length) + " bytes over 3 chained batches");
}

// Row counts of long RIPEMD-160 entries near the largest heights, found by
// the check pass alone. A message of 64 k - 9 bytes makes k blocks and one
// of 64 k - 8 makes k + 1, so a height of 41 k + r (r below 41) holds the
// first and overflows on the second. An entry that fits is followed by an
// empty message, which overflows at offset 2, so no case writes a trace.
// Lengths and block counts are written into the descriptors after the build
// and the sources are never read.
void test_rmd_rows_large(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  struct Case {
    uint64_t blocks, spare, below;  // height 41 blocks + spare, length 64 blocks - below
    bool cont;                      // a continuation of blocks + (below < 9) blocks instead
  };
  const uint64_t most = kMaxHeight / kRipemdRows;
  std::vector<Case> cases = {{most, 4, 9, false},      {most, 4, 8, false},      {most - 1, 40, 9, false},
                             {most - 1, 40, 8, false}, {most - 1, 40, 72, false}, {most, 4, 9, true},
                             {most, 4, 8, true},       {most - 1, 0, 9, true}};
  for (unsigned k = 0; k < g_args.num("rounds", 8); k++) {
    const uint64_t blocks = s.random(1000, most - 1);
    cases.push_back({blocks, s.random(0, kRipemdRows - 1), k % 2 ? s.random(8, 72) : 8 + k % 4 / 2, k % 3 == 2});
  }
  for (const Case& c : cases) {
    const uint64_t height = kRipemdRows * c.blocks + c.spare;
    const uint64_t length = 64 * c.blocks - c.below;
    const bool fits = c.below >= 9;
    BatchSpec spec = hash_spec({c.cont ? continuation(1) : message(8), message(0)}, kHashRipemd160);
    spec.height = static_cast<int64_t>(height);
    std::vector<Desc> descs = s.build(spec);
    if (c.cont) {
      descs[1][2] = static_cast<uint32_t>(c.blocks + (fits ? 0 : 1));
    } else {
      descs[1][2] = static_cast<uint32_t>(length);
      descs[1][3] = static_cast<uint32_t>(length >> 32);
    }
    std::printf("case: height %llu, %s, %s\n", static_cast<unsigned long long>(height),
                c.cont ? ("continuation of " + std::to_string(descs[1][2]) + " blocks").c_str()
                       : ("message of " + std::to_string(length) + " bytes").c_str(),
                fits ? "fits" : "overflows");
    host.post(descs);
    const Expected& x = host.expected.back();
    expect_status(x, kStatusOverflow);
    if (x.batch.offset != (fits ? 2 : 1)) {
      fail("test setup: the model reports another offset", x.stimulus, fits ? "2" : "1",
           std::to_string(x.batch.offset));
    }
  }
  {
    // The longest message and the longest continuation at the largest height
    BatchSpec spec = hash_spec({message(8), continuation(1)}, kHashRipemd160);
    spec.height = kMaxHeight;
    std::vector<Desc> descs = s.build(spec);
    descs[1][2] = 0;
    descs[1][3] = 1;
    host.post(descs);
    expect_status(host.expected.back(), kStatusOverflow);
    BatchSpec longest = hash_spec({continuation(1)}, kHashRipemd160);
    longest.height = kMaxHeight;
    descs = s.build(longest);
    descs[1][2] = 1u << 26;
    host.post(descs);
    expect_status(host.expected.back(), kStatusOverflow);
  }
  const size_t first = host.done.size();
  run_posted(h);
  for (size_t k = first; k < host.done.size(); k++) {
    if (host.done[k].batch.status != kStatusOverflow) fail("batch did not overflow", host.done[k].stimulus);
  }
  check_err_log(h, 0, host.done[first]);
  run_one(h, s, s.build(hash_spec({message(55), continuation(1)}, kHashRipemd160)));
  check_counters(h);
  h.pass(std::to_string(cases.size() + 2) + " overflowing batches");
}

// Constant content: continuation blocks and chaining states of all-zero and
// all-one bytes, and messages of the same bytes. The first steps of a zero
// chaining state key their function groups with zero limbs, so one table
// entry takes many hits in a row and the counter banks see the same index
// lane after lane.
void test_rmd_constant(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  unsigned batches = 0;
  for (uint8_t value : {0x00, 0xff}) {
    const std::vector<EntrySpec> entries = {continuation(4), message(200), continuation(1), message(0),
                                            message(64)};
    std::vector<Desc> descs = s.build(hash_spec(entries, kHashRipemd160, layout_arg(kRowMajor)));
    for (size_t m = 0; m < entries.size(); m++) {
      const Desc& d = descs[m + 1];
      const uint64_t bytes = entries[m].cont ? 64 * entries[m].blocks : entries[m].length;
      if (bytes) h.memory.write(entry_source(d), std::vector<uint8_t>(bytes, value).data(), bytes);
      if (entries[m].cont) h.memory.write(desc_addr48(d, 6), std::vector<uint8_t>(32, value).data(), 32);
    }
    const size_t first = host.done.size();
    host.post(descs);
    run_posted(h);
    expect_ok(host, first);
    batches++;
  }
  check_counters(h);
  h.pass(std::to_string(batches) + " batches of constant content");
}

// logUp passes

// A logUp pass that builds its table takes this many cycles more than one
// that keeps it, at least (the build's estimate is about 40,500) and at most
// (the specification's budget)
constexpr uint64_t kBuildSeen = 20000;
constexpr uint64_t kBuildBudget = 50000;

LogupSpec logup_of(const Challenge& challenge, bool mont = mont_arg()) {
  LogupSpec pass;
  pass.challenge = challenge;
  pass.montgomery = mont;
  return pass;
}

// Posts a batch as a trace pass and then as the logUp pass of it
std::vector<Desc> post_pair(Host& host, Stimulus& s, const BatchSpec& spec, const LogupSpec& pass,
                            const Injection& injection = {}) {
  const std::vector<Desc> trace = s.build(spec);
  host.post(trace);
  host.post(s.logup(trace, pass), injection);
  return trace;
}

// Posts and runs a trace pass on its own doorbell
std::vector<Desc> run_trace(Harness& h, Stimulus& s, const BatchSpec& spec) {
  const std::vector<Desc> trace = s.build(spec);
  h.host(0).post(trace);
  run_posted(h);
  if (h.host(0).done.back().batch.status != kStatusOk) fail("test setup: the trace pass is not good");
  return trace;
}

// Write beats of a logUp pass: helper rows, table side, result slots and the
// completion record
uint64_t logup_beats(const Batch& b) {
  return uint64_t{b.config.height} * logup::helper_width(b.config.hash) / 8 + kTableEntries + b.entries.size() + 1;
}

void expect_builds(const Expected& x, bool builds) {
  if (x.batch.builds != builds) {
    fail(std::string("test setup: the model expects the logUp pass ") + (x.batch.builds ? "to build" : "to keep") +
             " its table",
         x.stimulus, builds ? "a build" : "no build", x.batch.describe());
  }
}

// Port events of one logUp pass. The run pass reads no challenge, and the
// first port event of it is the first slot beat of a head padding row,
// which is written at once, during a build too.
struct LogupWatch {
  uint64_t helper_base = 0, helper_end = 0, row_bytes = 0, real_end = 0, last_slot_addr = 0;
  uint64_t side_base = 0, side_end = 0;
  uint64_t first_real = 0;  // first W beat of a real row
  uint64_t real_beats = 0, helper_beats = 0, handshakes = 0;
  uint64_t first_helper = 0, last_helper = 0, before_first_helper = 0, through_last_helper = 0;
  uint64_t last_slot = 0, before_last_slot = 0;  // last slot beat of the last real row
  uint64_t last_side = 0, through_last_side = 0;
  uint64_t error_cycle = 0;  // first R beat or B with an error response
};

void watch_logup(Harness& h, int i, const Expected& x, LogupWatch& w) {
  const Batch& b = x.batch;
  const BatchConfig& c = b.config;
  w = LogupWatch();
  w.row_bytes = 4ull * logup::helper_width(c.hash);
  w.helper_base = c.trace_base;
  w.helper_end = c.trace_base + w.row_bytes * c.height;
  // The model drops the blocks of a batch that ends with an error, so the
  // real rows come from its entries
  uint64_t blocks = 0;
  for (const Entry& e : b.entries) blocks += e.blocks;
  w.real_end = c.trace_base + w.row_bytes * blocks * c.block_rows();
  w.last_slot_addr = w.real_end - 64;
  w.side_base = c.mult_base;
  w.side_end = c.mult_base + logup::kSideBytes;
  h.reader(i).watch_r = [&w](const Burst&, uint64_t, uint8_t resp, uint64_t cycle) {
    if (resp && !w.error_cycle) w.error_cycle = cycle;
  };
  h.writer(i).watch_b = [&w](const Burst& burst, uint64_t cycle) {
    if (burst.resp && !w.error_cycle) w.error_cycle = cycle;
  };
  h.writer(i).watch_w = [&w](uint64_t addr, const uint32_t*, uint32_t strb, uint64_t cycle) {
    w.handshakes++;
    if (strb == 0) return;
    if (addr >= w.helper_base && addr < w.helper_end) {
      if (w.helper_beats++ == 0) {
        w.first_helper = cycle;
        w.before_first_helper = w.handshakes - 1;
      }
      w.last_helper = cycle;
      w.through_last_helper = w.handshakes;
      if (addr < w.real_end) {
        if (w.real_beats++ == 0) w.first_real = cycle;
      }
      if (addr == w.last_slot_addr) {
        w.last_slot = cycle;
        w.before_last_slot = w.handshakes - 1;
      }
    } else if (addr >= w.side_base && addr < w.side_end) {
      w.last_side = cycle;
      w.through_last_side = w.handshakes;
    }
  };
}

void unwatch_logup(Harness& h, int i) {
  h.reader(i).watch_r = nullptr;
  h.writer(i).watch_b = nullptr;
  h.writer(i).watch_w = nullptr;
}

// Runs the posted logUp pass on its own doorbell and returns the cycles from
// the doorbell to its completion record
uint64_t run_timed(Harness& h, LogupWatch* w = nullptr) {
  Host& host = h.host(0);
  LogupWatch scratch;
  watch_logup(h, 0, host.expected.front(), w ? *w : scratch);
  run_posted(h);
  unwatch_logup(h, 0);
  const Expected& x = host.done.back();
  return x.record_cycle - host.doorbell_cycle;
}

// Batch times of logUp passes of one batch against the model's build flags.
// A pass that builds takes at least kBuildSeen and at most kBuildBudget
// cycles more than the quickest pass that keeps its table, and one that keeps
// it takes less than kBuildSeen more.
struct BuildLog {
  struct Pass {
    std::string name;
    uint64_t cycles;
    bool builds;
  };
  std::vector<Pass> passes;

  // Posts a logUp pass of the trace pass, runs it alone and logs its time
  void run(Harness& h, Stimulus& s, const std::vector<Desc>& trace, const LogupSpec& spec, const std::string& name,
           bool builds) {
    Host& host = h.host(0);
    host.post(s.logup(trace, spec));
    expect_builds(host.expected.front(), builds);
    const uint64_t cycles = run_timed(h);
    if (host.done.back().batch.status != kStatusOk) fail("logUp pass ended with an error", host.done.back().stimulus);
    passes.push_back({name, cycles, builds});
  }

  void check() const {
    uint64_t kept = UINT64_MAX;
    for (const Pass& p : passes) {
      if (!p.builds) kept = std::min(kept, p.cycles);
    }
    if (kept == UINT64_MAX) fail("test setup: no logUp pass keeps its table");
    for (const Pass& p : passes) {
      std::printf("%s: %llu cycles from doorbell to record, %s\n", p.name.c_str(),
                  static_cast<unsigned long long>(p.cycles), p.builds ? "builds" : "keeps the table");
    }
    for (const Pass& p : passes) {
      const std::string seen = std::to_string(p.cycles) + " cycles against " + std::to_string(kept) + " kept";
      if (p.builds && p.cycles < kept + kBuildSeen) {
        fail("no build seen in a logUp pass that must build (" + p.name + ")", "",
             "at least " + std::to_string(kBuildSeen) + " cycles more than a pass that keeps the table", seen);
      }
      if (p.builds && p.cycles > kept + kBuildBudget) {
        fail("build over the specification's budget (" + p.name + ")", "",
             "at most " + std::to_string(kBuildBudget) + " cycles more than a pass that keeps the table", seen);
      }
      if (!p.builds && p.cycles >= kept + kBuildSeen) {
        fail("logUp pass that must keep its table took as long as a build (" + p.name + ")", "",
             "less than " + std::to_string(kBuildSeen) + " cycles more than the quickest", seen);
      }
    }
  }
};

// logUp acceptance: random batches, each run as a trace pass and then as a
// logUp pass with a random challenge in the encoding of the arguments. Each
// +batch=min:max:length adds a batch. +hash=both alternates Keccak-256 and
// SHA3-256, +cont mixes in continuations, and +mixed runs every other trace
// pass column-major in the other encoding. Every other logUp pass writes
// its result slots over the trace pass's.
void test_log_accept(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  std::vector<std::string> batches = g_args.all("batch");
  if (batches.empty()) batches.assign(g_args.num("batches", 2), "1:200:4096");
  const bool both = g_args.get("hash") == "both";
  const bool mont = mont_arg();
  uint64_t messages = 0, builds = 0;
  for (size_t k = 0; k < batches.size(); k++) {
    unsigned lo = 1, hi = 200;
    unsigned long long length = 4096;
    std::sscanf(batches[k].c_str(), "%u:%u:%llu", &lo, &hi, &length);
    const int hash = both ? (k % 2 ? kHashSha3_256 : kHashKeccak256) : hash_arg(kHashSha256);
    const double cont_share = g_args.has("cont") && !keccak_hash(hash) ? 0.2 : 0.0;
    const bool flip = g_args.has("mixed") && k % 2;
    const BatchSpec spec =
        s.random_spec(lo, hi, length, flip ? kColMajor : kRowMajor, kBabyBear, mont != flip, cont_share, hash);
    messages += spec.entries.size();
    LogupSpec pass = logup_of(s.random_challenge(), mont);
    pass.tag = static_cast<uint16_t>(s.random(0, 0xffff));
    pass.irq = s.random(0, 1);
    pass.same_results = k % 2;
    post_pair(host, s, spec, pass);
    builds += host.expected.back().batch.builds;
    run_posted(h);
  }
  check_counters(h);
  h.pass(std::to_string(batches.size()) + " batches as trace and logUp passes, " + std::to_string(messages) +
         " messages, " + std::to_string(builds) + " builds");
}

// Messages of 0, 55, 56, 63 and 64 bytes alone and in one batch, all with
// one challenge
void test_log_lengths(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const LogupSpec pass = logup_of(s.random_challenge());
  for (uint64_t n : {0, 55, 56, 63, 64}) post_pair(host, s, spec_of({message(n)}), pass);
  post_pair(host, s, spec_of({message(0), message(55), message(56), message(63), message(64)}), pass);
  run_posted(h);
  check_counters(h);
  h.pass("6 batches as trace and logUp passes");
}

void test_log_page_cross(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  post_pair(h.host(0), s,
            spec_of({message(100, 4096 - 3), message(64, 4096 - 1), message(700, 4096 - 301), message(1500, 4096 - 7),
                     message(1, 4096 - 1), message(63, 4096 - 31)}),
            logup_of(s.random_challenge()));
  run_posted(h);
  check_counters(h);
  h.pass("1 batch as trace and logUp passes");
}

void test_log_continuation(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  post_pair(h.host(0), s,
            spec_of({message(100), continuation(3), message(0), continuation(1), message(64), continuation(2),
                     message(1000)}),
            logup_of(s.random_challenge()));
  run_posted(h);
  check_counters(h);
  h.pass("1 batch as trace and logUp passes");
}

// Batches that fill their height exactly, so the logUp pass has no padding
// row and no head, and batches with one and with seven padding rows
void test_log_exact_fill(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const LogupSpec pass = logup_of(s.random_challenge());
  BatchSpec small = spec_of({message(55), message(0)});
  small.height = 130;
  BatchSpec large = spec_of({message(16 * 64 - 9)});
  large.height = 1040;
  BatchSpec one = spec_of({message(200), message(10)});
  one.extra_rows = 1;
  BatchSpec seven = spec_of({message(300)});
  seven.extra_rows = 7;
  for (const BatchSpec* spec : {&small, &large, &one, &seven}) post_pair(host, s, *spec, pass);
  run_posted(h);
  check_counters(h);
  h.pass("4 batches as trace and logUp passes");
}

// logUp batches with no entries (count 3) at two heights, then one with a
// message
void test_log_empty(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const LogupSpec pass = logup_of(s.random_challenge());
  BatchSpec empty = spec_of({});
  empty.height = 64;
  post_pair(host, s, empty, pass);
  empty.height = 100;
  post_pair(host, s, empty, pass);
  post_pair(host, s, spec_of({message(33)}), pass);
  run_posted(h);
  check_counters(h);
  h.pass("3 batches as trace and logUp passes");
}

// Three batches with one challenge and encoding, each run as a trace pass
// and then as a logUp pass on its own doorbell. Only the first logUp pass
// builds, which the batch times show.
void test_log_keep(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  const LogupSpec pass = logup_of(s.random_challenge());
  BuildLog log;
  for (int k = 0; k < 3; k++) {
    BatchSpec spec = spec_of({message(55), message(300)});
    spec.height = 512;
    const std::vector<Desc> trace = run_trace(h, s, spec);
    log.run(h, s, trace, pass, "batch " + std::to_string(k), k == 0);
  }
  log.check();
  check_counters(h);
  h.pass("3 logUp passes with one challenge, one build");
}

// Changed challenges on one batch: a new challenge builds, and so does one
// that differs only in alpha0
void test_log_change(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  BatchSpec spec = spec_of({message(55), message(300)});
  spec.height = 512;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const Challenge a = s.random_challenge();
  const Challenge b = s.random_challenge();
  Challenge b0 = b;
  b0[0] = (b0[0] + 1) % logup::kPrime;
  BuildLog log;
  log.run(h, s, trace, logup_of(a), "challenge A", true);
  log.run(h, s, trace, logup_of(a), "challenge A again", false);
  log.run(h, s, trace, logup_of(b), "challenge B", true);
  log.run(h, s, trace, logup_of(b0), "challenge B with another alpha0", true);
  log.run(h, s, trace, logup_of(b0), "challenge B with another alpha0 again", false);
  log.check();
  check_counters(h);
  h.pass("changed challenges each build");
}

// One challenge in canonical, Montgomery and canonical encoding: each change
// of encoding alone builds
void test_log_encoding(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  BatchSpec spec = spec_of({message(120), message(7)});
  spec.height = 512;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const Challenge a = s.random_challenge();
  BuildLog log;
  log.run(h, s, trace, logup_of(a, false), "canonical", true);
  log.run(h, s, trace, logup_of(a, false), "canonical again", false);
  log.run(h, s, trace, logup_of(a, true), "Montgomery", true);
  log.run(h, s, trace, logup_of(a, true), "Montgomery again", false);
  log.run(h, s, trace, logup_of(a, false), "canonical after Montgomery", true);
  log.check();
  check_counters(h);
  h.pass("each change of encoding builds");
}

// Posts a logUp pass that is aborted during its build: the abort is written
// a while after the first head padding beat, which the run pass writes as
// it starts the build, and before any helper beat of a real row, which
// waits for the table
void abort_in_build(Harness& h, Stimulus& s, const std::vector<Desc>& trace, const LogupSpec& pass, int i = 0) {
  Host& host = h.host(i);
  Injection abort;
  abort.abort = true;
  host.post(s.logup(trace, pass), abort);
  LogupWatch w;
  watch_logup(h, i, host.expected.back(), w);
  host.doorbell();
  h.run_until([&] { return w.first_helper && h.cycle > w.first_helper + 1000; }, 200000,
              "the first head padding beat of the run pass");
  const AxilMaster::Result r = h.access(i, {true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0});
  host.drain(200000);
  unwatch_logup(h, i);
  if (w.first_real && w.first_real <= r.write_cycle) {
    fail("test setup: a real helper row was written before the abort, so the build had ended",
         host.done.back().stimulus, "no real row before cycle " + std::to_string(r.write_cycle),
         "first real row beat at cycle " + std::to_string(w.first_real));
  }
  expect_status(host.done.back(), kStatusAborted);
  if (i == 0) check_err_log(h, i, host.done.back());
  std::printf("aborted during the build: first head padding beat at cycle %llu, abort at cycle %llu\n",
              static_cast<unsigned long long>(w.first_helper), static_cast<unsigned long long>(r.write_cycle));
}

// An abort during the build leaves the table invalid, so the next logUp
// pass with the same challenge builds
void test_log_abort_build(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  BatchSpec spec = spec_of({message(300), message(55)});
  spec.height = 512;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const LogupSpec pass = logup_of(s.random_challenge());
  abort_in_build(h, s, trace, pass);
  BuildLog log;
  log.run(h, s, trace, pass, "after the aborted build", true);
  log.run(h, s, trace, pass, "again", false);
  log.check();
  check_counters(h);
  h.pass("abort during a build");
}

// An abort in the real helper rows of a logUp pass while 32 write bursts are
// outstanding leaves the table valid, so the next logUp pass with the same
// challenge keeps it
void test_log_abort_pass(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  const std::vector<Desc> trace = run_trace(h, s, spec_of({message(2000), message(300)}));
  const LogupSpec pass = logup_of(s.random_challenge());
  Injection abort;
  abort.abort = true;
  host.post(s.logup(trace, pass), abort);
  expect_builds(host.expected.front(), true);
  LogupWatch w;
  watch_logup(h, 0, host.expected.front(), w);
  bool hold = false;
  h.writer(0).hold_b = [&hold] { return hold; };
  h.watchdog = h.cycle + 600000;
  host.doorbell();
  h.run_until([&] { return w.real_beats >= 500; }, 300000, "500 beats of real helper rows");
  hold = true;
  h.run_until([&] { return h.writer(0).outstanding() >= 32; }, 100000, "32 write bursts outstanding");
  const AxilMaster::Result r = h.access(0, {true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0});
  const size_t outstanding = h.writer(0).outstanding();
  h.run(200);
  hold = false;
  host.drain(300000);
  h.writer(0).hold_b = nullptr;
  unwatch_logup(h, 0);
  expect_status(host.done.back(), kStatusAborted);
  check_err_log(h, 0, host.done.back());
  std::printf("aborted at cycle %llu with %zu write bursts outstanding, %llu real helper beats written\n",
              static_cast<unsigned long long>(r.write_cycle), outstanding,
              static_cast<unsigned long long>(w.real_beats));

  // The build had ended, so the table holds the challenge
  host.model.table.valid = true;
  BuildLog log;
  log.run(h, s, trace, pass, "same challenge after the abort", false);
  log.run(h, s, trace, logup_of(s.random_challenge()), "new challenge", true);
  log.check();
  check_counters(h);
  h.pass("abort with " + std::to_string(outstanding) + " bursts outstanding in the helper rows");
}

// SLVERR and DECERR during the build: on a read of the first entry's
// descriptor or data in the run pass, and on the B of a head padding row's
// burst, which is written while the table is built. Each failing pass is
// followed by passes with the same challenge, the first of which builds.
// The table holds another challenge before each case.
void test_log_errors_build(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(200), message(70), message(100)});
  spec.height = 540;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 4));
  BuildLog log;
  for (unsigned k = 0; k < rounds; k++) {
    log.run(h, s, trace, logup_of(s.random_challenge()), "another challenge before case " + std::to_string(k),
            true);
    const LogupSpec pass = logup_of(s.random_challenge());
    const uint8_t resp = k % 2 ? 3 : 2;
    BatchConfig config;
    const std::vector<Desc> descs = s.logup(trace, pass, &config);
    Injection injection;
    std::string what;
    if (k % 2 == 0) {
      // A read in the run pass: entry 0's descriptor or one of its first two beats
      const uint64_t data = uint64_t{descs[2][4]} | uint64_t{descs[2][5] & 0xffff} << 32;
      const unsigned pick = static_cast<unsigned>(s.random(0, 2));
      if (pick == 0) {
        h.memory.read_faults[host.rings.desc_addr(host.rings.dring_tail + 2)] = {resp, 1, 1};
        what = "read of entry 0's descriptor in the run pass";
      } else {
        h.memory.read_faults[(data & ~uint64_t{31}) + 32 * (pick - 1)] = {resp, 1};
        what = "read of entry 0's data beat " + std::to_string(pick - 1);
      }
    } else {
      // The B of a burst of a head padding row
      injection.write_error = true;
      const uint64_t row_bytes = 4ull * logup::helper_width(config.hash);
      const uint64_t head = config.trace_base + row_bytes * (config.height - 8);
      const uint64_t end = config.trace_base + row_bytes * config.height;
      const uint64_t skip = s.random(0, 3);
      auto seen = std::make_shared<uint64_t>(0);
      inject_b(h, 0, resp, [=](const Burst& b) { return b.addr >= head && b.addr < end && (*seen)++ == skip; });
      what = "B of head padding row burst " + std::to_string(skip);
    }
    host.post(descs, injection);
    const Expected& x = host.expected.front();
    expect_status(x, k % 2 ? kStatusWriteError : kStatusReadError);
    expect_builds(x, true);
    LogupWatch w;
    watch_logup(h, 0, x, w);
    run_posted(h);
    unwatch_logup(h, 0);
    h.writer(0).bresp = nullptr;
    const Expected& failed = host.done.back();
    check_err_log(h, 0, failed);
    if (!w.error_cycle || (w.first_real && w.first_real <= w.error_cycle)) {
      fail("test setup: the error did not come during the build (" + what + ")", failed.stimulus,
           "error before any real helper row", "error at cycle " + std::to_string(w.error_cycle) +
                                                    ", first real row beat at cycle " + std::to_string(w.first_real));
    }
    std::printf("case %u: %s %s at cycle %llu, first head padding beat at cycle %llu\n", k,
                resp == 2 ? "SLVERR" : "DECERR", what.c_str(), static_cast<unsigned long long>(w.error_cycle),
                static_cast<unsigned long long>(w.first_helper));
    log.run(h, s, trace, pass, "same challenge after case " + std::to_string(k), true);
    log.run(h, s, trace, pass, "again after case " + std::to_string(k), false);
  }
  log.check();
  check_counters(h);
  h.pass(std::to_string(rounds) + " errors during the build");
}

// A logUp pass of three 30-byte messages that builds its table, whose last
// entry's descriptor (offset 4) fails in the run pass while the build runs.
// The batch must end with status 1 at offset 4 within the drain and leave
// the table invalid, so the next pass with the same challenge builds. The
// drain is checked last, so that a late record does not hide the table's
// state.
void test_log_desc_err(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s, 5);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(30), message(30), message(30)});
  spec.height = 195;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const LogupSpec pass = logup_of(s.random_challenge());
  uint64_t error_cycle = 0;
  const uint64_t desc = fail_desc_rerun(h, 4, error_cycle);
  host.post(s.logup(trace, pass));
  expect_builds(host.expected.front(), true);
  expect_desc_error(host.expected.front(), 4, desc);
  const std::string stimulus_text = host.expected.front().stimulus;
  const uint64_t late = run_desc_error(h, error_cycle);

  BuildLog log;
  log.run(h, s, trace, pass, "same challenge after the failing pass", true);
  log.run(h, s, trace, pass, "again", false);
  log.check();
  expect_prompt_record(late, stimulus_text);
  check_counters(h);
  check_blocks(h);
  h.pass("run pass descriptor error during the build, record " + std::to_string(late) +
         " cycles after the R beat, table built again");
}

// SLVERR and DECERR in the middle of a logUp pass that keeps its table: on
// a data beat of a later entry, on the B of a real helper row's burst and on
// the B of a table-side burst. The table stays valid, so the pass after each
// keeps it.
void test_log_errors_pass(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(2000), message(300), message(100)});
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const LogupSpec pass = logup_of(s.random_challenge());
  BuildLog log;
  log.run(h, s, trace, pass, "first pass", true);
  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 6));
  for (unsigned k = 0; k < rounds; k++) {
    const uint8_t resp = (k / 3) % 2 ? 3 : 2;
    BatchConfig config;
    const std::vector<Desc> descs = s.logup(trace, pass, &config);
    Injection injection;
    std::string what;
    const uint64_t row_bytes = 4ull * logup::helper_width(config.hash);
    switch (k % 3) {
      case 0: {
        const uint64_t data = uint64_t{descs[3][4]} | uint64_t{descs[3][5] & 0xffff} << 32;
        const uint64_t beat = s.random(0, 8);
        h.memory.read_faults[(data & ~uint64_t{31}) + 32 * beat] = {resp, 1};
        what = "read of entry 1's data beat " + std::to_string(beat);
        break;
      }
      case 1: {
        injection.write_error = true;
        const uint64_t from = config.trace_base + row_bytes * s.random(200, 1500);
        const uint64_t end = from + row_bytes * 100;
        inject_b(h, 0, resp, [from, end](const Burst& b) { return b.addr >= from && b.addr < end; });
        what = "B of a real helper row burst from " + hex(from);
        break;
      }
      default: {
        injection.write_error = true;
        const uint64_t from = config.mult_base + 32 * s.random(0, kTableEntries - 1);
        const uint64_t end = config.mult_base + logup::kSideBytes;
        inject_b(h, 0, resp, [from, end](const Burst& b) { return b.addr + 32ull * b.len >= from && b.addr < end; });
        what = "B of a table-side burst from " + hex(from);
        break;
      }
    }
    host.post(descs, injection);
    const Expected& x = host.expected.front();
    expect_builds(x, false);
    LogupWatch w;
    watch_logup(h, 0, x, w);
    run_posted(h);
    unwatch_logup(h, 0);
    h.writer(0).bresp = nullptr;
    const Expected& failed = host.done.back();
    expect_status(failed, k % 3 ? kStatusWriteError : kStatusReadError);
    check_err_log(h, 0, failed);
    if (!w.first_real || w.error_cycle <= w.first_real) {
      fail("test setup: the error did not come in the middle of the pass (" + what + ")", failed.stimulus,
           "error after the first real helper row", "error at cycle " + std::to_string(w.error_cycle) +
                                                        ", first real row beat at cycle " + std::to_string(w.first_real));
    }
    std::printf("case %u: %s %s at cycle %llu\n", k, resp == 2 ? "SLVERR" : "DECERR", what.c_str(),
                static_cast<unsigned long long>(w.error_cycle));
    log.run(h, s, trace, pass, "after case " + std::to_string(k), false);
  }
  log.check();
  check_counters(h);
  h.pass(std::to_string(rounds) + " errors in the middle of a logUp pass");
}

// Reset during the build (+phase=build) or in the real helper rows
// (+phase=pass), with the memory port reset alongside and ID read in the
// first cycle after. Reset leaves the table invalid, so the next logUp pass
// with the same challenge builds.
void test_log_reset(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(1000)});
  spec.height = 1060;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const LogupSpec pass = logup_of(s.random_challenge());
  const bool in_build = g_args.get("phase", "build") == "build";
  host.post(s.logup(trace, pass));
  expect_builds(host.expected.front(), true);
  LogupWatch w;
  watch_logup(h, 0, host.expected.front(), w);
  host.doorbell();
  if (in_build) {
    h.run_until([&] { return w.first_helper && h.cycle > w.first_helper + 2000; }, 200000,
                "the first head padding beat of the run pass");
    if (w.real_beats) fail("test setup: a real helper row was written before the reset, so the build had ended");
  } else {
    h.run_until([&] { return w.real_beats >= 3000 && h.writer(0).outstanding() > 0; }, 400000,
                "3000 beats of real helper rows");
  }
  std::printf("reset at cycle %llu, %llu real helper beats written, %zu writes and %zu reads outstanding\n",
              static_cast<unsigned long long>(h.cycle), static_cast<unsigned long long>(w.real_beats),
              h.writer(0).outstanding(), h.reader(0).outstanding());
  unwatch_logup(h, 0);
  h.reset(0, 10);

  const uint64_t released = h.cycle;
  const AxilMaster::Result r = h.access(0, {false, true, 0, 0, 0xf, kRegId});
  check_first_access(r, false, released, "read ID in the first cycle after a reset in a logUp pass");
  if (r.rdata != expected_id(0)) fail("ID register after a reset in a logUp pass", "", hex(expected_id(0)), hex(r.rdata));

  bring_up(h, 0, s);
  BuildLog log;
  log.run(h, s, trace, pass, "same challenge after the reset", true);
  log.run(h, s, trace, pass, "again", false);
  log.check();
  check_counters(h);
  h.pass(std::string("reset ") + (in_build ? "during the build" : "in the helper rows"));
}

// A trace batch after an aborted build, then the logUp pass with the old
// challenge, which builds again
void test_log_trace_between(Harness& h) {
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  BatchSpec spec = spec_of({message(300), message(55)});
  spec.height = 512;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const LogupSpec pass = logup_of(s.random_challenge());
  BuildLog log;
  log.run(h, s, trace, pass, "first pass", true);
  log.run(h, s, trace, pass, "kept", false);
  const LogupSpec other = logup_of(s.random_challenge());
  abort_in_build(h, s, trace, other);
  run_trace(h, s, spec_of({message(500), continuation(2)}));
  log.run(h, s, trace, pass, "old challenge after the aborted build and a trace batch", true);
  log.run(h, s, trace, pass, "old challenge again", false);
  log.check();
  check_counters(h);
  h.pass("trace batch between an aborted build and a logUp pass");
}

// Two instances on one memory with their own challenges, trace and logUp
// passes interleaved, and on instance 1 an abort during a build while
// instance 0 runs. Neither writes into the other's window.
void test_log_two_instances(Harness& h) {
  if (h.instances() < 2) fail("test needs the two-instance build");
  Stimulus s0 = stimulus(h, 0), s1 = stimulus(h, 1);
  bring_up(h, 0, s0);
  bring_up(h, 1, s1);
  Stimulus* s[2] = {&s0, &s1};
  for (int i = 0; i < 2; i++) h.host(i).foreign.push_back({Region::kTrace, window(1 - i), kWindowBytes, 0, 1});
  const LogupSpec pass[2] = {logup_of(s0.random_challenge()), logup_of(s1.random_challenge(), !mont_arg())};

  auto run_both = [&] {
    const uint64_t limit = budget(h.host(0)) + budget(h.host(1));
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
  };

  const unsigned rounds = static_cast<unsigned>(g_args.num("rounds", 3));
  for (unsigned round = 0; round < rounds; round++) {
    BatchSpec spec[2];
    for (int i = 0; i < 2; i++) {
      h.host(i).post(s[i]->build(s[i]->random_spec(1, 4, 200, kRowMajor, round % 2 ? kKoalaBear : kBabyBear, false)));
      spec[i] = s[i]->random_spec(1, 8, 400, kRowMajor, kBabyBear, i == 1);
    }
    if (round != 1) {
      for (int i = 0; i < 2; i++) {
        post_pair(h.host(i), *s[i], spec[i], pass[i]);
        h.host(i).doorbell();
      }
      run_both();
      continue;
    }

    // Instance 1 runs its trace pass first, then builds for its challenge
    // while instance 0 runs its batches, and is aborted in the build
    Host& host = h.host(1);
    const std::vector<Desc> trace1 = s1.build(spec[1]);
    host.post(trace1);
    host.doorbell();
    while (!host.idle()) {
      h.run(64);
      host.service();
    }
    host.drain(20000);
    post_pair(h.host(0), s0, spec[0], pass[0]);
    Injection abort;
    abort.abort = true;
    // A new challenge, since round 0 built instance 1's table for its own
    host.post(s1.logup(trace1, logup_of(s1.random_challenge(), pass[1].montgomery)), abort);
    expect_builds(host.expected.back(), true);
    LogupWatch w;
    watch_logup(h, 1, host.expected.back(), w);
    host.doorbell();
    h.host(0).doorbell();
    h.run_until([&] { return w.first_helper && h.cycle > w.first_helper + 1000; }, 200000,
                "instance 1's first head padding beat");
    if (h.host(0).idle()) fail("test setup: instance 0 is idle during instance 1's build");
    const AxilMaster::Result r = h.access(1, {true, false, kRegCtrl, kCtrlEnable | kCtrlAbort, 0xf, 0});
    run_both();
    unwatch_logup(h, 1);
    if (w.first_real && w.first_real <= r.write_cycle) fail("test setup: instance 1's build had ended at the abort");
    expect_status(host.done.back(), kStatusAborted);
    std::printf("instance 1 aborted during its build at cycle %llu while instance 0 ran\n",
                static_cast<unsigned long long>(r.write_cycle));
  }
  for (int i = 0; i < 2; i++) {
    for (const Expected& x : h.host(i).done) {
      if (((x.record[0] >> 8) & 7) != static_cast<uint32_t>(i)) {
        fail("instance number in a completion record", x.stimulus, std::to_string(i), hex(x.record[0]));
      }
    }
    check_counters(h, i);
  }
  h.pass(std::to_string(rounds) + " rounds of trace and logUp passes on two instances");
}

// A logUp pass of trace, edited after it is built. An edit of the
// configuration writes the batch-start again.
std::vector<Desc> edited_logup(Stimulus& s, const std::vector<Desc>& trace,
                               const std::function<void(BatchConfig&, std::vector<Desc>&)>& edit) {
  BatchConfig config;
  std::vector<Desc> d = s.logup(trace, logup_of(s.random_challenge()), &config);
  edit(config, d);
  return d;
}

// Malformed logUp batches on a build with the path, each followed by a good
// logUp pass: reasons 14 to 18, the lower reason of the same descriptor
// winning, and reason 1 for type 6. Then a logUp batch with another
// challenge that fails its check pass at a later descriptor, between two
// passes with one challenge: the third must not build.
void test_log_malformed(Harness& h) {
  if (!kLogupBuild) fail("test needs a build with the logUp path");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  const std::vector<Desc> trace = run_trace(h, s, spec_of({message(100), message(20), continuation(1)}));
  const uint32_t p = logup::kPrime;
  auto start = [](std::function<void(BatchConfig&)> edit) {
    return [edit](BatchConfig& c, std::vector<Desc>& d) {
      edit(c);
      d[0] = desc_start(c);
    };
  };
  auto at = [](size_t index, std::function<void(Desc&)> edit) {
    return [index, edit](BatchConfig&, std::vector<Desc>& d) { edit(d[index]); };
  };
  struct Case {
    const char* name;
    std::function<void(BatchConfig&, std::vector<Desc>&)> edit;
    uint8_t reason;
    size_t offset;
  };
  const std::vector<Case> cases = {
      {"KoalaBear", start([](BatchConfig& c) { c.field = kKoalaBear; }), kMalLogupField, 0},
      {"Goldilocks", start([](BatchConfig& c) { c.field = kGoldilocks; }), kMalLogupField, 0},
      {"Goldilocks Montgomery", start([](BatchConfig& c) {
         c.field = kGoldilocks;
         c.montgomery = true;
       }),
       kMalFieldEncoding, 0},
      {"column-major", start([](BatchConfig& c) {
         c.layout = kColMajor;
         c.stride = 64 * 1024;
       }),
       kMalLogupLayout, 0},
      {"column-major with a short stride", start([](BatchConfig& c) {
         c.layout = kColMajor;
         c.stride = 64;
       }),
       kMalStride, 0},
      {"KoalaBear column-major", start([](BatchConfig& c) {
         c.field = kKoalaBear;
         c.layout = kColMajor;
         c.stride = 64 * 1024;
       }),
       kMalLogupField, 0},
      {"message at offset 1",
       [](BatchConfig& c, std::vector<Desc>& d) {
         d.erase(d.begin() + 1);
         c.count -= 1;
         d[0] = desc_start(c);
       },
       kMalChallengePlace, 1},
      {"batch-end at offset 1 with a count of 2",
       [](BatchConfig& c, std::vector<Desc>& d) {
         d = {d[0], d.back()};
         c.count = 2;
         d[0] = desc_start(c);
       },
       kMalChallengePlace, 1},
      {"message with a reserved bit at offset 1",
       [](BatchConfig& c, std::vector<Desc>& d) {
         d.erase(d.begin() + 1);
         c.count -= 1;
         d[0] = desc_start(c);
         d[1][1] = 1;
       },
       kMalReserved, 1},
      {"second challenge in place of entry 1", at(3, [](Desc& w) { w = desc_challenge({1, 2, 3, 4}); }),
       kMalChallengePlace, 3},
      {"challenge in place of the batch-end",
       [](BatchConfig&, std::vector<Desc>& d) { d.back() = desc_challenge({1, 2, 3, 4}); }, kMalCount, 5},
      {"alpha1 equal to p", at(1, [p](Desc& w) { w[2] = p; }), kMalChallengeRange, 1},
      {"alpha0 of all ones", at(1, [](Desc& w) { w[1] = 0xffffffff; }), kMalChallengeRange, 1},
      {"alpha3 equal to p with a reserved bit", at(1, [p](Desc& w) {
         w[4] = p;
         w[7] = 1;
       }),
       kMalReserved, 1},
      {"challenge in the base field", at(1, [](Desc& w) { w = desc_challenge({12345, 0, 0, 0}); }),
       kMalChallengeBase, 1},
      {"challenge of p in the base field", at(1, [p](Desc& w) { w = desc_challenge({p, 0, 0, 0}); }),
       kMalChallengeRange, 1},
      {"type 6 at offset 2", at(2, [](Desc& w) { w[0] = (w[0] & ~15u) | 6; }), kMalType, 2},
  };
  const LogupSpec good = logup_of(s.random_challenge());
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    run_malformed_case(h, edited_logup(s, trace, c.edit), s.logup(trace, good), c.reason, c.offset);
  }

  // A challenge in a trace batch
  {
    std::printf("case: challenge at offset 1 of a trace batch\n");
    std::vector<Desc> d = s.build(spec_of({message(10), message(20)}));
    d[1] = desc_challenge(s.random_challenge());
    run_malformed_case(h, d, s.logup(trace, good), kMalChallengePlace, 1);
  }

  // The tag stays with a batch that fails its check pass
  const LogupSpec kept = logup_of(s.random_challenge());
  BuildLog log;
  log.run(h, s, trace, kept, "new challenge", true);
  std::printf("case: another challenge, reserved bit at offset 3\n");
  run_malformed_case(h, edited_logup(s, trace, at(3, [](Desc& w) { w[6] = 1; })), s.logup(trace, kept),
                     kMalReserved, 3);
  log.run(h, s, trace, kept, "same challenge after the malformed batch", false);
  log.check();
  check_counters(h);
  h.pass(std::to_string(cases.size() + 2) + " malformed logUp cases");
}

// A build without the logUp path: ID.LOGUP reads 0, a logUp batch-start is
// reason 13 unless a lower reason of it applies, a challenge in a trace batch
// is reason 16, and type 6 is reason 1. The trace batch behind each runs.
void test_log_not_built(Harness& h) {
  if (kLogupBuild) fail("test needs a build without the logUp path");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  const uint32_t id = h.read_reg(0, kRegId);
  if (id != expected_id(0) || (id >> 6 & 1)) fail("ID.LOGUP on a build without the path", "", hex(expected_id(0)), hex(id));
  const std::vector<Desc> trace = s.build(spec_of({message(60), message(3)}));
  auto logup_edit = [&](std::function<void(BatchConfig&, std::vector<Desc>&)> edit) {
    return edited_logup(s, trace, edit);
  };
  auto start = [](std::function<void(BatchConfig&)> edit) {
    return [edit](BatchConfig& c, std::vector<Desc>& d) {
      edit(c);
      d[0] = desc_start(c);
    };
  };
  auto none = [](BatchConfig&, std::vector<Desc>&) {};
  auto good = [&] { return s.build(spec_of({message(30), continuation(1)})); };
  struct Case {
    const char* name;
    std::vector<Desc> descs;
    uint8_t reason;
    size_t offset;
  };
  std::vector<Case> cases = {
      {"logUp batch", logup_edit(none), kMalLogupBuild, 0},
      {"logUp batch in Montgomery form", logup_edit(start([](BatchConfig& c) { c.montgomery = true; })),
       kMalLogupBuild, 0},
      {"logUp batch in KoalaBear", logup_edit(start([](BatchConfig& c) { c.field = kKoalaBear; })), kMalLogupBuild,
       0},
      {"logUp batch column-major", logup_edit(start([](BatchConfig& c) {
         c.layout = kColMajor;
         c.stride = 64 * 1024;
       })),
       kMalLogupBuild, 0},
      {"logUp batch in Goldilocks Montgomery", logup_edit(start([](BatchConfig& c) {
         c.field = kGoldilocks;
         c.montgomery = true;
       })),
       kMalFieldEncoding, 0},
      {"logUp batch with a height of 10", logup_edit(start([](BatchConfig& c) { c.height = 10; })), kMalHeight, 0},
      {"logUp batch with a reserved bit", logup_edit([](BatchConfig&, std::vector<Desc>& d) { d[0][0] |= 1u << 11; }),
       kMalReserved, 0},
      {"logUp batch with a challenge in the base field",
       logup_edit([](BatchConfig&, std::vector<Desc>& d) { d[1] = desc_challenge({3, 0, 0, 0}); }), kMalLogupBuild,
       0},
      {"logUp batch with no entries",
       logup_edit([](BatchConfig& c, std::vector<Desc>& d) {
         d = {d[0], d[1], d.back()};
         c.count = 3;
         d[0] = desc_start(c);
       }),
       kMalLogupBuild, 0},
  };
  {
    std::vector<Desc> d = s.build(spec_of({message(10), message(20)}));
    d[1] = desc_challenge(s.random_challenge());
    cases.push_back({"challenge at offset 1 of a trace batch", d, kMalChallengePlace, 1});
    d = s.build(spec_of({message(10), message(20), message(30)}));
    d[2] = desc_challenge({1, 0, 0, 0});
    cases.push_back({"challenge in the base field at offset 2 of a trace batch", d, kMalChallengePlace, 2});
    d = s.build(spec_of({message(10)}));
    d[1] = desc_challenge({1, 2, 3, 4});
    d[1][5] = 1;
    cases.push_back({"challenge with a reserved bit in a trace batch", d, kMalReserved, 1});
    d = s.build(spec_of({message(10)}));
    d[2] = desc_challenge({1, 2, 3, 4});
    cases.push_back({"challenge in place of the batch-end", d, kMalCount, 2});
    d = s.build(spec_of({message(10), message(20)}));
    d[1][0] = (d[1][0] & ~15u) | 6;
    cases.push_back({"type 6 at offset 1", d, kMalType, 1});
  }
  for (const Case& c : cases) {
    std::printf("case: %s\n", c.name);
    run_malformed_case(h, c.descs, good(), c.reason, c.offset);
  }
  check_counters(h);
  h.pass(std::to_string(cases.size()) + " logUp cases rejected on a build without the path");
}

// Latency of a 55-byte SHA-256 message in a 128-row logUp batch whose table is
// already built, doorbell to completion record, against the batch's write
// beats plus +slack (300). From the last slot beat of the last real row to
// the last table-side beat, W must carry a beat on 95% of the cycles.
void test_log_latency(Harness& h) {
  if (!g_args.has("fixed")) fail("the latency target is defined on the fixed-latency memory only (+fixed)");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(55)});
  spec.height = 128;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const LogupSpec pass = logup_of(s.random_challenge());
  host.post(s.logup(trace, pass));
  expect_builds(host.expected.front(), true);
  run_posted(h);

  host.post(s.logup(trace, pass));
  const Expected& next = host.expected.front();
  expect_builds(next, false);
  const uint64_t beats = logup_beats(next.batch);
  LogupWatch w;
  const uint64_t latency = run_timed(h, &w);
  const Expected& x = host.done.back();
  if (x.batch.status != kStatusOk) fail("latency batch ended with an error", x.stimulus, "status 0", x.batch.describe());
  const uint64_t slack = g_args.num("slack", 300);
  const uint64_t bound = beats + slack;
  std::printf("latency: doorbell at cycle %llu, completion record W at cycle %llu: %llu cycles, bound %llu "
              "(%llu write beats + %llu)\n",
              static_cast<unsigned long long>(host.doorbell_cycle), static_cast<unsigned long long>(x.record_cycle),
              static_cast<unsigned long long>(latency), static_cast<unsigned long long>(bound),
              static_cast<unsigned long long>(beats), static_cast<unsigned long long>(slack));
  if (!w.last_slot || !w.last_side || w.last_side < w.last_slot) {
    fail("last slot beat of the last real row or last table-side beat not seen in order", x.stimulus, "",
         "cycles " + std::to_string(w.last_slot) + " and " + std::to_string(w.last_side));
  }
  const uint64_t window = w.last_side - w.last_slot + 1;
  const uint64_t busy = w.through_last_side - w.before_last_slot;
  const double percent = 100.0 * static_cast<double>(busy) / static_cast<double>(window);
  std::printf("tail: %llu W handshakes in %llu cycles from the last real row's last slot beat to the last "
              "table-side beat: %.2f%%, bound 95%%\n",
              static_cast<unsigned long long>(busy), static_cast<unsigned long long>(window), percent);
  if (latency > bound) {
    fail("latency over the bound", x.stimulus, "at most " + std::to_string(bound) + " cycles",
         std::to_string(latency) + " cycles");
  }
  if (busy * 100 < 95 * window) {
    char seen[32];
    std::snprintf(seen, sizeof seen, "%.2f%%", percent);
    fail("W idle in the tail of the logUp pass", x.stimulus, "at least 95%", seen);
  }
  h.pass("latency " + std::to_string(latency) + " of " + std::to_string(bound));
}

// The same logUp pass with the table invalid and with it built. The first
// may take at most 50,000 cycles more, doorbell to record. The build has no
// port event, so we also print the cycles from the doorbell to the first
// beat of a real helper row in both passes: the difference is the part of
// the build that the head padding rows do not cover.
void test_log_build(Harness& h) {
  if (!g_args.has("fixed")) fail("the build target is measured on the fixed-latency memory only (+fixed)");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(55)});
  spec.height = 128;
  const std::vector<Desc> trace = run_trace(h, s, spec);
  const LogupSpec pass = logup_of(s.random_challenge());
  LogupWatch first, second;
  host.post(s.logup(trace, pass));
  expect_builds(host.expected.front(), true);
  const uint64_t building = run_timed(h, &first);
  const uint64_t doorbell_first = host.doorbell_cycle;
  host.post(s.logup(trace, pass));
  expect_builds(host.expected.front(), false);
  const uint64_t kept = run_timed(h, &second);
  const uint64_t doorbell_second = host.doorbell_cycle;
  for (const Expected* x : {&host.done[host.done.size() - 2], &host.done.back()}) {
    if (x->batch.status != kStatusOk) fail("logUp pass ended with an error", x->stimulus);
  }
  if (!first.first_real || !second.first_real) fail("first real helper beat not seen");
  const uint64_t wait_first = first.first_real - doorbell_first, wait_second = second.first_real - doorbell_second;
  std::printf("build: %llu cycles doorbell to record with the table invalid, %llu with it built, %llu more "
              "(bound %llu); doorbell to the first real helper beat %llu and %llu cycles, %llu more\n",
              static_cast<unsigned long long>(building), static_cast<unsigned long long>(kept),
              static_cast<unsigned long long>(building - std::min(building, kept)),
              static_cast<unsigned long long>(kBuildBudget), static_cast<unsigned long long>(wait_first),
              static_cast<unsigned long long>(wait_second),
              static_cast<unsigned long long>(wait_first - std::min(wait_first, wait_second)));
  if (building > kept + kBuildBudget) {
    fail("build over the specification's budget", "", "at most " + std::to_string(kept + kBuildBudget) + " cycles",
         std::to_string(building) + " cycles");
  }
  check_counters(h);
  h.pass("build " + std::to_string(building - std::min(building, kept)) + " cycles of at most " +
         std::to_string(kBuildBudget));
}

// W occupancy of a logUp pass of one message of +length bytes (64 KiB by
// default) in a batch of exactly its height, from its first helper beat to
// its last, on the fixed-latency memory. +target is the least occupancy in
// percent and +row_cycles the most cycles per row over the same window.
void test_log_rate(Harness& h) {
  if (!g_args.has("fixed")) fail("the rate targets are defined on the fixed-latency memory only (+fixed)");
  Stimulus s = stimulus(h, 0);
  bring_up(h, 0, s);
  Host& host = h.host(0);
  BatchSpec spec = spec_of({message(g_args.num("length", 65536))});
  spec.height = static_cast<int64_t>(entry_rows(spec.hash, spec.entries[0]));
  const std::vector<Desc> trace = run_trace(h, s, spec);
  host.post(s.logup(trace, logup_of(s.random_challenge())));
  const std::string stimulus_text = host.expected.front().stimulus;
  LogupWatch w;
  run_timed(h, &w);
  if (!w.helper_beats) fail("no helper beat seen", stimulus_text);
  const uint64_t window = w.last_helper - w.first_helper + 1;
  const uint64_t busy = w.through_last_helper - w.before_first_helper;
  const double percent = 100.0 * static_cast<double>(busy) / static_cast<double>(window);
  const double per_row = static_cast<double>(window) / static_cast<double>(spec.height);
  std::printf("logUp rate: %llu W handshakes in %llu cycles from the first helper beat (cycle %llu) to the last "
              "(cycle %llu): %.2f%%, %.2f cycles a row over %lld rows; %llu helper beats, %zu write bursts "
              "outstanding at most\n",
              static_cast<unsigned long long>(busy), static_cast<unsigned long long>(window),
              static_cast<unsigned long long>(w.first_helper), static_cast<unsigned long long>(w.last_helper), percent,
              per_row, static_cast<long long>(spec.height), static_cast<unsigned long long>(w.helper_beats),
              h.writer(0).max_outstanding);
  if (g_args.has("target") && busy * 100 < g_args.num("target", 90) * window) {
    char seen[32];
    std::snprintf(seen, sizeof seen, "%.2f%%", percent);
    fail("W occupancy of the logUp pass under the target", stimulus_text,
         "at least " + g_args.get("target") + "%", seen);
  }
  if (g_args.has("row_cycles") && window > g_args.num("row_cycles", 49) * static_cast<uint64_t>(spec.height)) {
    char seen[32];
    std::snprintf(seen, sizeof seen, "%.2f", per_row);
    fail("logUp row rate under the target", stimulus_text, "one row every " + g_args.get("row_cycles") + " cycles",
         std::string(seen) + " cycles a row");
  }
  check_counters(h);
  char summary[96];
  std::snprintf(summary, sizeof summary, "occupancy %.2f%%, %.2f cycles a row", percent, per_row);
  h.pass(summary);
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
    {"rate_col_pad", {test_rate_col_pad, 1}},
    {"rate_read", {test_rate_read, 1}},
    {"rate_skew", {test_rate_skew, 1}},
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
    {"abort_check", {test_abort_check, 1}},
    {"abort_error", {test_abort_error, 1}},
    {"two_faults", {test_two_faults, 1}},
    {"dr17_desc_outstanding", {test_desc_outstanding, 1}},
    {"abort_sweep", {test_abort_sweep, 1}},
    {"ring_full", {test_ring_full, 1}},
    {"read_ranges", {test_read_ranges, 1}},
    {"ring_max", {test_ring_max, 1}},
    {"desc_page_split", {test_desc_page_split, 1}},
    {"chain_region_edges", {test_chain_region_edges, 1}},
    {"shapes", {test_shapes, 1}},
    {"hold_channels", {test_hold_channels, 1}},
    {"dr21_abort_wready", {test_abort_wready, 1}},
    {"reset_pins", {test_reset_pins, 1}},
    {"layout_switch", {test_layout_switch, 1}},
    {"kec_lengths", {test_kec_lengths, 1}},
    {"kec_page_cross", {test_kec_page_cross, 1}},
    {"kec_known_answers", {test_kec_known_answers, 1}},
    {"kec_exact_fill", {test_kec_exact_fill, 1}},
    {"kec_switch", {test_kec_switch, 1}},
    {"kec_read_error", {test_kec_read_error, 1}},
    {"read_error_beats", {test_read_error_beats, 1}},
    {"desc_err", {test_desc_err, 1}},
    {"result_hold", {test_result_hold, 1}},
    {"kec_abort", {test_kec_abort, 1}},
    {"kec_malformed", {test_kec_malformed, 1}},
    {"kec_not_built", {test_kec_not_built, 1}},
    {"id", {test_id, 1}},
    {"two_hashes", {test_two_hashes, 2}},
    {"kec_rank", {test_kec_rank, 1}},
    {"kec_rows_large", {test_kec_rows_large, 1}},
    {"rmd_known_answers", {test_rmd_known_answers, 1}},
    {"rmd_exact_fill", {test_rmd_exact_fill, 1}},
    {"rmd_switch", {test_rmd_switch, 1}},
    {"rmd_malformed", {test_rmd_malformed, 1}},
    {"rmd_not_built", {test_rmd_not_built, 1}},
    {"rmd_abort_rows", {test_rmd_abort_rows, 1}},
    {"rmd_chain", {test_rmd_chain, 1}},
    {"rmd_rows_large", {test_rmd_rows_large, 1}},
    {"rmd_constant", {test_rmd_constant, 1}},
    {"log_accept", {test_log_accept, 1}},
    {"log_lengths", {test_log_lengths, 1}},
    {"log_page_cross", {test_log_page_cross, 1}},
    {"log_continuation", {test_log_continuation, 1}},
    {"log_exact_fill", {test_log_exact_fill, 1}},
    {"log_empty", {test_log_empty, 1}},
    {"log_keep", {test_log_keep, 1}},
    {"log_change", {test_log_change, 1}},
    {"log_encoding", {test_log_encoding, 1}},
    {"log_abort_build", {test_log_abort_build, 1}},
    {"log_abort_pass", {test_log_abort_pass, 1}},
    {"log_errors_build", {test_log_errors_build, 1}},
    {"log_desc_err", {test_log_desc_err, 1}},
    {"log_errors_pass", {test_log_errors_pass, 1}},
    {"log_reset", {test_log_reset, 1}},
    {"log_trace_between", {test_log_trace_between, 1}},
    {"log_two_instances", {test_log_two_instances, 2}},
    {"log_malformed", {test_log_malformed, 1}},
    {"log_not_built", {test_log_not_built, 1}},
    {"log_latency", {test_log_latency, 1}},
    {"log_build", {test_log_build, 1}},
    {"log_rate", {test_log_rate, 1}},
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
