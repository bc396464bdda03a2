// Self-test of the reference model and the constraint checker
#define OPENSSL_SUPPRESS_DEPRECATED
#include <openssl/evp.h>
#include <openssl/ripemd.h>

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <string>

#include "checker.h"
#include "logup.h"
#include "model.h"
#include "stimulus.h"

using namespace gw;

namespace {

int failures = 0;

void report(const std::string& name, const std::string& error) {
  if (error.empty()) {
    std::printf("PASS %s\n", name.c_str());
  } else {
    std::printf("FAIL %s: %s\n", name.c_str(), error.c_str());
    failures++;
  }
  std::fflush(stdout);
}

struct Bench {
  Memory memory;
  Stimulus stimulus;
  Rings rings;
  Model model;

  explicit Bench(uint64_t seed) : stimulus(memory, seed), model(memory) {
    rings.dring_log2 = 10;
    rings.dring_base = stimulus.alloc().take(32 << rings.dring_log2, 32);
    rings.cring_log2 = 4;
    rings.cring_base = stimulus.alloc().take(32 << rings.cring_log2, 32);
  }
};

std::string hex_bytes(const uint8_t* bytes, size_t n);

// RIPEMD-160 of a message from EVP_ripemd160, or of whole blocks from a
// chaining state through RIPEMD160_Transform, as 20 bytes
std::string openssl_ripemd(const uint8_t* data, uint64_t n, uint8_t* digest) {
  unsigned size = 0;
  const int ok = EVP_Digest(data, n, digest, &size, EVP_ripemd160(), nullptr);
  return ok && size == 20 ? "" : "OpenSSL has no RIPEMD-160 digest";
}

void openssl_ripemd_blocks(const uint8_t* chain, const uint8_t* data, uint64_t blocks, uint8_t* digest) {
  RIPEMD160_CTX ctx;
  RIPEMD160_Init(&ctx);
  uint32_t* words[5] = {&ctx.A, &ctx.B, &ctx.C, &ctx.D, &ctx.E};
  for (int i = 0; i < 5; i++) {
    *words[i] = uint32_t{chain[4 * i]} | uint32_t{chain[4 * i + 1]} << 8 | uint32_t{chain[4 * i + 2]} << 16 |
                uint32_t{chain[4 * i + 3]} << 24;
  }
  for (uint64_t k = 0; k < blocks; k++) RIPEMD160_Transform(&ctx, &data[64 * k]);
  for (int i = 0; i < 20; i++) digest[i] = static_cast<uint8_t>(*words[i / 4] >> (8 * (i % 4)));
}

// OpenSSL against the model's result slots and, when given, the written ones
std::string ripemd_check_digests(const Batch& batch, const Memory& sources, const Memory* written) {
  for (size_t m = 0; m < batch.entries.size(); m++) {
    const Entry& e = batch.entries[m];
    std::vector<uint8_t> data(e.cont ? 64 * e.blocks : e.length);
    sources.read(e.addr, data.data(), data.size());
    uint8_t slot[32] = {};
    if (e.cont) {
      uint8_t chain[20];
      sources.read(e.chain_addr, chain, 20);
      openssl_ripemd_blocks(chain, data.data(), e.blocks, slot);
    } else {
      const std::string error = openssl_ripemd(data.data(), data.size(), slot);
      if (!error.empty()) return error;
    }
    if (m < batch.result_count()) {
      const auto model = batch.result_bytes(m);
      if (std::memcmp(model.data(), slot, 32) != 0) {
        return "entry " + std::to_string(m) + ": model " + hex_bytes(model.data(), 32) + " OpenSSL " +
               hex_bytes(slot, 32);
      }
    }
    if (written) {
      uint8_t seen[32];
      written->read(batch.config.result_base + 32 * m, seen, 32);
      if (std::memcmp(seen, slot, 32) != 0) {
        return "result slot " + std::to_string(m) + ": written " + hex_bytes(seen, 32) + " OpenSSL " +
               hex_bytes(slot, 32);
      }
    }
  }
  return "";
}

// Model, image, checker, recount and OpenSSL on one good batch
std::string run_good(uint64_t seed, const BatchSpec& spec) {
  Bench bench(seed);
  bench.model.keccak_build = spec.hash == kHashKeccak256 || spec.hash == kHashSha3_256;
  bench.model.ripemd_build = spec.hash == kHashRipemd160;
  post(bench.memory, bench.rings, bench.stimulus.build(spec));
  Batch batch;
  if (!bench.model.next(bench.rings, &batch)) return "model ran no batch";
  if (batch.status != kStatusOk) return batch.describe();
  uint64_t blocks = 0;
  for (const Entry& e : batch.entries) blocks += e.blocks;
  if (blocks != batch.block_count()) return "block count";
  if (batch.record[2] != batch.config.block_rows() * blocks) return "real rows in the record";
  uint64_t lookups = 0;
  for (uint64_t c : batch.counts) lookups += c;
  const uint64_t per_block = batch.config.keccak() ? 47888 : batch.config.ripemd() ? kRmdLookupsPerBlock : 12176;
  if (lookups != per_block * blocks) return "lookup total " + std::to_string(lookups);

  auto digests = [&](const Memory* written) {
    return batch.config.ripemd() ? ripemd_check_digests(batch, bench.memory, written)
                                 : check_digests(batch, bench.memory, written);
  };
  const std::string model_digests = digests(nullptr);
  if (!model_digests.empty()) return "OpenSSL: " + model_digests;
  write_image(batch, bench.memory);
  const std::string diff = compare_image(batch, bench.memory);
  if (!diff.empty()) return "image: " + diff;
  const std::string slots = digests(&bench.memory);
  if (!slots.empty()) return "OpenSSL: " + slots;

  const CheckReport check = check_trace(check_input(batch, bench.memory));
  if (!check.ok) return "checker: " + check.message();
  if (check.recount != batch.counts) return "recount differs from the model table";
  if (check.blocks != batch.block_count() || check.entries != batch.entries.size()) return "checker block count";
  return "";
}

BatchSpec lengths_spec(std::initializer_list<uint64_t> lengths, int layout, int field, bool montgomery) {
  BatchSpec spec;
  spec.layout = layout;
  spec.field = field;
  spec.montgomery = montgomery;
  for (uint64_t n : lengths) {
    EntrySpec e;
    e.length = n;
    spec.entries.push_back(e);
  }
  return spec;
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

void good_batches() {
  const char* layouts[] = {"row", "col"};
  const char* fields[] = {"babybear", "koalabear", "goldilocks"};
  for (int field = 0; field < 3; field++) {
    for (int layout = 0; layout < 2; layout++) {
      for (int mont = 0; mont < (field == kGoldilocks ? 1 : 2); mont++) {
        const std::string name = std::string("lengths_") + layouts[layout] + "_" + fields[field] + (mont ? "_mont" : "");
        report(name, run_good(10 + field * 4 + layout * 2 + mont,
                              lengths_spec({0, 55, 56, 63, 64, 119, 120, 1000, 4096}, layout, field, mont)));
      }
    }
  }

  BatchSpec mixed;
  mixed.entries = {message(100), continuation(3), message(0), continuation(1), message(64), continuation(2)};
  report("continuation_mixed", run_good(31, mixed));
  mixed.layout = kColMajor;
  mixed.montgomery = true;
  report("continuation_mixed_col_mont", run_good(32, mixed));

  BatchSpec empty;
  empty.height = 64;
  report("empty_batch", run_good(33, empty));
  empty.height = 100;
  empty.layout = kColMajor;
  report("empty_batch_col", run_good(34, empty));

  BatchSpec exact;
  exact.entries = {message(55), message(56), message(200)};
  exact.extra_rows = 0;
  report("exact_fill", run_good(35, exact));
  exact.extra_rows = 1;
  report("one_padding_row", run_good(36, exact));

  BatchSpec crossing;
  crossing.entries = {message(100, 4096 - 3), message(4096, 4096 - 33), message(63, 4096 - 1)};
  report("page_crossing_odd", run_good(37, crossing));

  // Random batches on fixed seeds: one of the full size and smaller ones in
  // every layout, field and encoding
  {
    Memory scratch;
    Stimulus s(scratch, 1000);
    report("random_full_1000", run_good(1000, s.random_spec(1, 200, 4096, kRowMajor, kBabyBear, false, 0.1)));
  }
  for (uint64_t seed = 1001; seed <= 1012; seed++) {
    Memory scratch;
    Stimulus s(scratch, seed);
    const int field = seed % 3, layout = (seed / 3) % 2;
    const bool mont = field != kGoldilocks && (seed / 6) % 2;
    report("random_" + std::to_string(seed),
           run_good(seed, s.random_spec(1, 40, 1024, layout, field, mont, 0.2)));
  }
}

// Error classification of the model against the descriptor rules

struct RingCase {
  std::string name;
  std::function<std::vector<Desc>(Stimulus&, Bench&)> build;
  uint8_t status;
  uint8_t reason;
  uint16_t offset;
  uint32_t entries;  // record word 3
  bool next_good = true;
  bool keccak_build = false;
  bool ripemd_build = false;
  bool logup_build = false;
};

std::vector<Desc> good_descs(Stimulus& s, uint16_t tag) {
  BatchSpec spec;
  spec.entries = {message(10), message(70)};
  spec.tag = tag;
  return s.build(spec);
}

std::string run_ring_case(const RingCase& c) {
  Bench bench(77);
  bench.model.keccak_build = c.keccak_build;
  bench.model.ripemd_build = c.ripemd_build;
  bench.model.logup_build = c.logup_build;
  const std::vector<Desc> bad = c.build(bench.stimulus, bench);
  const uint32_t bad_start = bench.rings.dring_tail;
  post(bench.memory, bench.rings, bad);
  post(bench.memory, bench.rings, good_descs(bench.stimulus, 0x600d));
  Batch batch;
  if (!bench.model.next(bench.rings, &batch)) return "no batch";
  char buf[320];
  if (batch.status != c.status || batch.reason != c.reason || batch.offset != c.offset ||
      batch.record[3] != c.entries || (batch.record[4] & 0xffff) != c.offset) {
    std::snprintf(buf, sizeof buf, "expected status %d reason %d offset %d entries %u, model gives %s (record %08x %08x)",
                  c.status, c.reason, c.offset, c.entries, batch.describe().c_str(), batch.record[3], batch.record[4]);
    return buf;
  }
  if ((batch.record[1] & 0xffff) != bad_start) return "start index in record";
  if (batch.status != kStatusOk && c.next_good) {
    // The good batch must run next
    Batch next;
    if (!bench.model.next(bench.rings, &next)) return "no batch after the bad one";
    if (next.status != kStatusOk || next.config.tag != 0x600d) return "after the bad batch: " + next.describe();
  }
  return "";
}

void ring_cases() {
  auto with_start = [](std::function<void(BatchConfig&)> edit) {
    return [edit](Stimulus& s, Bench&) {
      BatchSpec spec;
      spec.entries = {message(5)};
      BatchConfig c;
      std::vector<Desc> d = s.build(spec, &c);
      edit(c);
      d[0] = desc_start(c);
      return d;
    };
  };
  auto with_desc = [](int index, std::function<void(Desc&)> edit, std::vector<EntrySpec> entries = {message(5), message(9)}) {
    return [index, edit, entries](Stimulus& s, Bench&) {
      BatchSpec spec;
      spec.entries = entries;
      std::vector<Desc> d = s.build(spec);
      edit(d[index]);
      return d;
    };
  };

  const std::vector<RingCase> cases = {
      {"ring_good", with_start([](BatchConfig&) {}), kStatusOk, 0, 0, 1},
      {"ring_type_start", with_desc(0, [](Desc& w) { w[0] = (w[0] & ~15u) | 2; }), kStatusMalformed, kMalType, 0, 0},
      {"ring_type_entry", with_desc(2, [](Desc& w) { w[0] = (w[0] & ~15u) | 7; }), kStatusMalformed, kMalType, 2, 2},
      {"ring_reserved_start", with_desc(0, [](Desc& w) { w[1] |= 1u << 23; }), kStatusMalformed, kMalReserved, 0, 2},
      {"ring_reserved_message", with_desc(1, [](Desc& w) { w[6] = 1; }), kStatusMalformed, kMalReserved, 1, 2},
      {"ring_reserved_end", with_desc(3, [](Desc& w) { w[7] = 1; }), kStatusMalformed, kMalReserved, 3, 2},
      {"ring_align_trace", with_start([](BatchConfig& c) { c.trace_base += 32; }), kStatusMalformed, kMalAlign, 0, 1},
      {"ring_align_result", with_start([](BatchConfig& c) { c.result_base += 16; }), kStatusMalformed, kMalAlign, 0, 1},
      {"ring_align_chain", with_desc(1, [](Desc& w) { w[6] += 8; }, {continuation(1)}), kStatusMalformed, kMalAlign, 1, 1},
      {"ring_length", with_desc(2, [](Desc& w) { w[2] = 1; w[3] = 1; }), kStatusMalformed, kMalLength, 2, 2},
      {"ring_blocks_zero", with_desc(1, [](Desc& w) { w[2] = 0; }, {continuation(1)}), kStatusMalformed, kMalLength, 1, 1},
      {"ring_blocks_high", with_desc(1, [](Desc& w) { w[2] = (1u << 26) + 1; }, {continuation(1)}), kStatusMalformed,
       kMalLength, 1, 1},
      {"ring_height_low", with_start([](BatchConfig& c) { c.height = 63; }), kStatusMalformed, kMalHeight, 0, 1},
      {"ring_height_high", with_start([](BatchConfig& c) { c.height = (1u << 22) + 1; }), kStatusMalformed,
       kMalHeight, 0, 1},
      {"ring_count_one", with_start([](BatchConfig& c) { c.count = 1; }), kStatusMalformed, kMalCount, 0, 0},
      {"ring_count_above_ring", with_start([](BatchConfig& c) { c.count = 1025; }), kStatusMalformed, kMalCount, 0, 1023},
      {"ring_count_short", with_desc(0, [](Desc& w) { w[0] -= 1u << 16; }), kStatusMalformed, kMalCount, 2, 1},
      {"ring_count_long", with_desc(0, [](Desc& w) { w[0] += 1u << 16; }), kStatusMalformed, kMalCount, 3, 3},
      {"ring_field_reserved", with_start([](BatchConfig& c) { c.field = 3; }), kStatusMalformed, kMalFieldEncoding, 0, 1},
      {"ring_goldilocks_mont", with_start([](BatchConfig& c) { c.field = kGoldilocks; c.montgomery = true; }),
       kStatusMalformed, kMalFieldEncoding, 0, 1},
      {"ring_stride_unaligned", with_start([](BatchConfig& c) { c.layout = kColMajor; c.stride = 64 * 1024 + 32; }),
       kStatusMalformed, kMalStride, 0, 1},
      {"ring_stride_short", with_start([](BatchConfig& c) { c.layout = kColMajor; c.stride = 64 * 3; }),
       kStatusMalformed, kMalStride, 0, 1},
      {"ring_overflow", with_start([](BatchConfig& c) { c.height = 64; }), kStatusOverflow, 0, 1, 1},
      {"ring_chain_in_results",
       [](Stimulus& s, Bench&) {
         BatchSpec spec;
         spec.entries = {message(5), continuation(1)};
         BatchConfig c;
         std::vector<Desc> d = s.build(spec, &c);
         d[2][6] = static_cast<uint32_t>(c.result_base + 32);
         d[2][7] = static_cast<uint32_t>(c.result_base >> 32);
         return d;
       },
       kStatusMalformed, kMalChainRegion, 2, 2},
      {"ring_message_read_error",
       [](Stimulus& s, Bench& b) {
         BatchSpec spec;
         spec.entries = {message(300)};
         std::vector<Desc> d = s.build(spec);
         b.memory.read_faults[(uint64_t{d[1][4]} + 100) & ~uint64_t{31}] = {2, -1};
         return d;
       },
       kStatusReadError, 0, 0, 1},
      {"ring_start_read_error_once",
       [](Stimulus& s, Bench& b) {
         b.memory.read_faults[b.rings.desc_addr(b.rings.dring_tail)] = {3, 1};
         return good_descs(s, 1);
       },
       kStatusReadError, 0, 0, 0},
      {"ring_entry_read_error_check",
       [](Stimulus& s, Bench& b) {
         b.memory.read_faults[b.rings.desc_addr(b.rings.dring_tail + 1)] = {2, 1};
         return good_descs(s, 1);
       },
       kStatusReadError, 0, 1, 2},
      {"ring_end_read_error_check",
       [](Stimulus& s, Bench& b) {
         b.memory.read_faults[b.rings.desc_addr(b.rings.dring_tail + 3)] = {3, 1};
         return good_descs(s, 1);
       },
       kStatusReadError, 0, 3, 2},
      {"ring_entry_read_error_run",
       [](Stimulus& s, Bench& b) {
         b.memory.read_faults[b.rings.desc_addr(b.rings.dring_tail + 2)] = {2, 1, 1};
         return good_descs(s, 1);
       },
       kStatusReadError, 0, 2, 2},
      {"ring_chain_read_error",
       [](Stimulus& s, Bench& b) {
         BatchSpec spec;
         spec.entries = {message(5), continuation(2)};
         std::vector<Desc> d = s.build(spec);
         b.memory.read_faults[uint64_t{d[2][6]} | uint64_t{d[2][7] & 0xffff} << 32] = {3, -1};
         return d;
       },
       kStatusReadError, 0, 0, 2},
      {"ring_inner_start_reserved",
       with_desc(1, [](Desc& w) {
         w = Desc{};
         w[0] = kDescStart | 1u << 11 | 3u << 16;
         w[1] = 128;
       }),
       kStatusMalformed, kMalReserved, 1, 2, false},
      {"ring_inner_start_height",
       with_desc(1, [](Desc& w) {
         w = Desc{};
         w[0] = kDescStart | 3u << 16;
         w[1] = 10;
       }),
       kStatusMalformed, kMalHeight, 1, 2, false},
      {"ring_inner_end_reserved",
       with_desc(2, [](Desc& w) {
         w = desc_end(false);
         w[3] = 1;
       }),
       kStatusMalformed, kMalReserved, 2, 2, false},
      {"ring_last_message_reserved",
       with_desc(3, [](Desc& w) {
         w = desc_message(0x1000, 5);
         w[7] = 4;
       }),
       kStatusMalformed, kMalReserved, 3, 2},
      {"ring_last_message", with_desc(3, [](Desc& w) { w = desc_message(0x1000, 5); }), kStatusMalformed, kMalCount,
       3, 2},
  };
  for (const RingCase& c : cases) report(c.name, run_ring_case(c));

  // Hash field, the build and Keccak continuations
  auto keccak_batch = [](std::vector<EntrySpec> entries, std::function<void(BatchConfig&, std::vector<Desc>&)> edit) {
    return [entries, edit](Stimulus& s, Bench&) {
      BatchSpec spec;
      spec.hash = kHashKeccak256;
      spec.entries = entries;
      BatchConfig c;
      std::vector<Desc> d = s.build(spec, &c);
      edit(c, d);
      d[0] = desc_start(c);
      return d;
    };
  };
  auto none = [](BatchConfig&, std::vector<Desc>&) {};
  const std::vector<RingCase> hash_cases = {
      {"ring_ripemd_not_built", with_start([](BatchConfig& c) { c.hash = kHashRipemd160; }), kStatusMalformed,
       kMalHashBuild, 0, 1},
      {"ring_ripemd_not_built_keccak_build", with_start([](BatchConfig& c) { c.hash = kHashRipemd160; }),
       kStatusMalformed, kMalHashBuild, 0, 1, true, true},
      {"ring_keccak_not_built", keccak_batch({message(5)}, none), kStatusMalformed, kMalHashBuild, 0, 1},
      {"ring_sha3_not_built", keccak_batch({message(5)}, [](BatchConfig& c, std::vector<Desc>&) { c.hash = 2; }),
       kStatusMalformed, kMalHashBuild, 0, 1},
      {"ring_keccak_built", keccak_batch({message(5), message(136)}, none), kStatusOk, 0, 0, 2, true, true},
      {"ring_sha256_keccak_build", with_start([](BatchConfig&) {}), kStatusOk, 0, 0, 1, true, true},
      {"ring_hash_rank_below_stride",
       with_start([](BatchConfig& c) {
         c.hash = 3;
         c.layout = kColMajor;
         c.stride = 64;
       }),
       kStatusMalformed, kMalStride, 0, 1},
      {"ring_hash_rank_below_field",
       keccak_batch({message(5)}, [](BatchConfig& c, std::vector<Desc>&) { c.field = 3; }), kStatusMalformed,
       kMalFieldEncoding, 0, 1},
      {"ring_hash_rank_below_count",
       keccak_batch({message(5)}, [](BatchConfig& c, std::vector<Desc>&) { c.count = 1; }), kStatusMalformed,
       kMalCount, 0, 0},
      {"ring_keccak_continuation", keccak_batch({message(5), continuation(1), message(7)}, none), kStatusMalformed,
       kMalKeccakCont, 2, 3, true, true},
      {"ring_keccak_continuation_align",
       keccak_batch({message(5), continuation(1)}, [](BatchConfig&, std::vector<Desc>& d) { d[2][6] += 4; }),
       kStatusMalformed, kMalAlign, 2, 2, true, true},
      {"ring_keccak_continuation_chain_region",
       keccak_batch({message(5), continuation(1)},
                    [](BatchConfig& c, std::vector<Desc>& d) {
                      d[2][6] = static_cast<uint32_t>(c.result_base);
                      d[2][7] = static_cast<uint32_t>(c.result_base >> 32);
                    }),
       kStatusMalformed, kMalChainRegion, 2, 2, true, true},
      {"ring_keccak_continuation_before_overflow",
       keccak_batch({message(5), continuation(1000)}, [](BatchConfig& c, std::vector<Desc>&) { c.height = 170; }),
       kStatusMalformed, kMalKeccakCont, 2, 2, true, true},
      {"ring_keccak_continuation_last", keccak_batch({message(5), continuation(1)},
                                                     [](BatchConfig& c, std::vector<Desc>&) { c.count -= 1; }),
       kStatusMalformed, kMalCount, 2, 1, true, true},
      {"ring_keccak_exact_height",
       keccak_batch({message(135), message(0)}, [](BatchConfig& c, std::vector<Desc>&) { c.height = 340; }),
       kStatusOk, 0, 0, 2, true, true},
      {"ring_keccak_overflow",
       keccak_batch({message(135), message(136)}, [](BatchConfig& c, std::vector<Desc>&) { c.height = 509; }),
       kStatusOverflow, 0, 2, 2, true, true},
      {"ring_keccak_overflow_below_170",
       keccak_batch({message(0)}, [](BatchConfig& c, std::vector<Desc>&) { c.height = 169; }), kStatusOverflow, 0,
       1, 1, true, true},
  };
  for (const RingCase& c : hash_cases) report(c.name, run_ring_case(c));

  // A batch-start that fails twice halts the ring
  {
    Bench bench(78);
    bench.memory.read_faults[bench.rings.desc_addr(0)] = {2, -1};
    post(bench.memory, bench.rings, good_descs(bench.stimulus, 1));
    Batch batch;
    std::string error;
    if (!bench.model.next(bench.rings, &batch) || batch.status != kStatusReadError || !batch.halts ||
        !bench.rings.halted || batch.config.tag != 0 || batch.irq_bits != 7) {
      error = "expected a read error that halts the ring: " + batch.describe();
    }
    report("ring_start_read_error_twice", error);
  }

  // A read that fails in the search halts the ring with the head at the
  // failed batch's start
  {
    Bench bench(80);
    bench.memory.read_faults[bench.rings.desc_addr(1)] = {2, -1};
    post(bench.memory, bench.rings, good_descs(bench.stimulus, 1));
    Batch batch;
    std::string error;
    if (!bench.model.next(bench.rings, &batch) || batch.status != kStatusReadError || batch.offset != 1 ||
        batch.record[3] != 2 || !batch.halts || !bench.rings.halted || bench.rings.dring_head != 0) {
      error = "expected a read error at offset 1 that halts the ring at index 0: " + batch.describe();
    }
    report("ring_search_read_error_halt", error);
  }

  // Completion record fields and the phase bit across a lap
  {
    Bench bench(79);
    bench.rings.cring_log2 = 1;
    std::string error;
    for (int i = 0; i < 5 && error.empty(); i++) {
      post(bench.memory, bench.rings, good_descs(bench.stimulus, static_cast<uint16_t>(i + 100)));
      Batch batch;
      bench.model.instance_id = 5;
      if (!bench.model.next(bench.rings, &batch)) {
        error = "no batch";
        break;
      }
      const uint32_t phase = (i / 2) % 2 == 0 ? 1 : 0;
      if (batch.record[0] != (5u << 8 | uint32_t(i + 100) << 16) || batch.record[1] != 4u * i % 1024 ||
          batch.record[2] != 65 * 3 || batch.record[3] != 2 || batch.record[7] != phase ||
          batch.record_addr != bench.rings.cring_base + 32 * (i % 2)) {
        error = "record of batch " + std::to_string(i);
      }
    }
    report("record_fields_and_phase", error);
  }
}

// Corrupted traces the checker must reject

struct Corruptible {
  Bench bench{90};
  Batch batch;
  explicit Corruptible(int layout, int field, bool mont) {
    BatchSpec spec;
    spec.layout = layout;
    spec.field = field;
    spec.montgomery = mont;
    spec.entries = {message(70), continuation(1), message(10)};
    spec.extra_rows = 3;
    load(spec);
  }
  explicit Corruptible(const BatchSpec& spec) {
    bench.model.keccak_build = true;
    bench.model.ripemd_build = true;
    load(spec);
  }
  void load(const BatchSpec& spec) {
    post(bench.memory, bench.rings, bench.stimulus.build(spec));
    bench.model.next(bench.rings, &batch);
    write_image(batch, bench.memory);
  }
  void write_row(uint64_t r, const Row& row) {
    for (int c = 0; c < kCells; c++) set_cell(r, c, row[c]);
  }
  uint64_t addr(uint64_t r, int c) const { return batch.config.geometry().cell_addr(r, c); }
  unsigned cb() const { return cell_bytes(batch.config.field); }
  uint64_t raw(uint64_t r, int c) const {
    uint64_t v = 0;
    for (unsigned k = 0; k < cb(); k++) v |= uint64_t{bench.memory.byte(addr(r, c) + k)} << (8 * k);
    return v;
  }
  void set_raw(uint64_t r, int c, uint64_t v) {
    for (unsigned k = 0; k < cb(); k++) {
      const uint8_t b = static_cast<uint8_t>(v >> (8 * k));
      bench.memory.write(addr(r, c) + k, &b, 1);
    }
  }
  uint64_t cell(uint64_t r, int c) const {
    uint64_t x = 0;
    decode_cell(batch.config.field, batch.config.montgomery, raw(r, c), &x);
    return x;
  }
  void set_cell(uint64_t r, int c, uint64_t x) {
    set_raw(r, c, encode_cell(batch.config.field, batch.config.montgomery, x));
  }
  CheckReport check() const { return check_trace(check_input(batch, bench.memory)); }
};

// Applies one change, expects the checker to reject it, then undoes it
std::string expect_reject(Corruptible& t, const std::string& what, std::function<void()> change) {
  change();
  const CheckReport r = t.check();
  const std::string image = compare_image(t.batch, t.bench.memory);
  if (r.ok) return what + ": checker accepted it";
  if (image.empty()) return what + ": image compare accepted it";
  return "";
}

// Flips one cell of every group of the given rows, each on its own, and
// reports how many of the changes the checker or the image compare rejects
void corrupt_every_group(Corruptible& t, const std::vector<uint64_t>& rows, const std::string& name) {
  int rejected = 0, tried = 0;
  std::string error;
  for (uint64_t r : rows) {
    for (int g = 0; g < kGroups; g++) {
      const int c = g * kLanes + (g + static_cast<int>(r)) % kLanes;
      const uint64_t old = t.cell(r, c);
      const std::string what = "row " + std::to_string(r) + " group " + std::to_string(g);
      const std::string e = expect_reject(t, what, [&] { t.set_cell(r, c, old ^ 1); });
      t.set_cell(r, c, old);
      tried++;
      if (e.empty()) {
        rejected++;
      } else if (error.empty()) {
        error = e;
      }
    }
  }
  report(name + " (" + std::to_string(rejected) + " of " + std::to_string(tried) + ")", error);
}

void corruptions() {
  Corruptible t(kRowMajor, kBabyBear, false);
  {
    const CheckReport r = t.check();
    report("corrupt_baseline", r.ok ? "" : r.message());
    if (!r.ok) return;
  }

  // Every group of round rows with and without the schedule, of a first
  // round row and of a finalization row
  corrupt_every_group(t, {65 + 20, 65 + 3, 130, 64, 65 + 64}, "corrupt_every_group");

  auto single = [&](const std::string& name, uint64_t r, int c, uint64_t x) {
    const uint64_t old = t.raw(r, c);
    report(name, expect_reject(t, name, [&] { t.set_cell(r, c, x); }));
    t.set_raw(r, c, old);
  };
  const uint64_t r = 65 + 30;
  single("corrupt_carry_off_by_one", r, 25 * 8 + 0, t.cell(r, 25 * 8 + 0) + 1);
  single("corrupt_carry_high_off_by_one", r, 25 * 8 + 3, t.cell(r, 25 * 8 + 3) ^ 1);
  single("corrupt_padding_cell", t.batch.config.height - 1, 100, 1);
  single("corrupt_control_slot", 65 * 2 + 10, kCtlGroup * 8 + kCtlSlot, 0);

  // AND-NOT with its operands swapped: ~g & e instead of ~e & g
  {
    std::string name = "corrupt_swapped_operand";
    bool done = false;
    for (uint64_t row = 0; row < 64 && !done; row++) {
      for (int j = 0; j < 8 && !done; j++) {
        const uint64_t e = t.cell(row, 6 * 8 + j), g = t.cell(row, 22 * 8 + j);
        const uint64_t swapped = ~g & e & 15;
        if (swapped == t.cell(row, 15 * 8 + j)) continue;
        single(name, row, 15 * 8 + j, swapped);
        done = true;
      }
    }
    if (!done) report(name, "no lane with distinct operands");
  }

  // Table entry off by one
  {
    const uint64_t addr = t.batch.config.mult_base + 4 * 300;
    const uint32_t old = t.bench.memory.word(addr);
    t.bench.memory.set_word(addr, old + 1);
    const CheckReport rep = t.check();
    report("corrupt_table_entry", rep.ok ? "checker accepted it" : (rep.rule.find("table") == 0 ? "" : rep.message()));
    t.bench.memory.set_word(addr, old);
  }

  // Result slot off by one bit
  {
    const uint64_t addr = t.batch.config.result_base + 32 + 5;
    uint8_t b = t.bench.memory.byte(addr);
    const uint8_t flipped = b ^ 4;
    t.bench.memory.write(addr, &flipped, 1);
    const CheckReport rep = t.check();
    report("corrupt_result_slot", rep.ok ? "checker accepted it" : "");
    t.bench.memory.write(addr, &b, 1);
  }

  // Message word and chaining state that the trace itself allows
  {
    std::vector<Block> wrong = t.batch.blocks;
    wrong[0].m[3] ^= 1;
    CheckInput in = check_input(t.batch, t.bench.memory);
    in.model_blocks = &wrong;
    const CheckReport rep = check_trace(in);
    report("corrupt_message_word_vs_model", rep.ok ? "checker accepted it" : "");
    wrong = t.batch.blocks;
    wrong[2].h_in[1] ^= 1;
    in.model_blocks = &wrong;
    const CheckReport rep2 = check_trace(in);
    report("corrupt_chain_state_vs_model", rep2.ok ? "checker accepted it" : "");
  }

  // Encodings: a non-canonical Montgomery cell and a canonical cell where a
  // Montgomery one belongs
  {
    Corruptible m(kColMajor, kKoalaBear, true);
    const CheckReport base = m.check();
    report("corrupt_mont_baseline", base.ok ? "" : base.message());
    const uint64_t old = m.raw(5, 9);
    m.set_raw(5, 9, old + field_prime(kKoalaBear));
    report("corrupt_mont_noncanonical", m.check().ok ? "checker accepted it" : "");
    m.set_raw(5, 9, m.cell(5, 9) + 1 < 0x10000 ? 0x12345 : 0);
    report("corrupt_mont_range", m.check().ok ? "checker accepted it" : "");
    m.set_raw(5, 9, old);
  }
  {
    Corruptible g(kColMajor, kGoldilocks, false);
    const CheckReport base = g.check();
    report("corrupt_goldilocks_baseline", base.ok ? "" : base.message());
    const uint64_t old = g.raw(70, 3);
    g.set_raw(70, 3, old | uint64_t{1} << 40);
    report("corrupt_goldilocks_range", g.check().ok ? "checker accepted it" : "");
    g.set_raw(70, 3, old);
  }
}

// Keccak-256 and SHA3-256

std::string hex_bytes(const uint8_t* bytes, size_t n) {
  std::string out;
  char buf[4];
  for (size_t i = 0; i < n; i++) {
    std::snprintf(buf, sizeof buf, "%02x", bytes[i]);
    out += buf;
  }
  return out;
}

void keccak_digests() {
  struct Known {
    const char* name;
    const char* text;
    const char* digest;
  };
  const Known known[] = {
      {"keccak256_known_empty", "", "c5d2460186f7233c927e7db2dcc703c0e500b653ca82273b7bfad8045d85a470"},
      {"keccak256_known_abc", "abc", "4e03657aea45a94fc7d47ba826c8d667c0d1e6e33a64a036ec44f58fa12d6c45"},
  };
  for (const Known& k : known) {
    const auto digest = keccak_digest(reinterpret_cast<const uint8_t*>(k.text), std::strlen(k.text), kHashKeccak256);
    const std::string seen = hex_bytes(digest.data(), 32);
    report(k.name, seen == k.digest ? "" : "digest " + seen);
  }

  std::mt19937_64 rng(136);
  std::vector<uint64_t> lengths = {0, 1, 55, 135, 136, 137, 271, 272, 4096};
  for (int i = 0; i < 16; i++) lengths.push_back(rng() % 5000);
  for (int hash : {kHashSha3_256, kHashKeccak256}) {
    std::string error;
    for (uint64_t length : lengths) {
      std::vector<uint8_t> data(length);
      for (auto& b : data) b = static_cast<uint8_t>(rng());
      uint8_t want[32];
      error = openssl_keccak(hash, data.data(), length, want);
      if (!error.empty()) break;
      const auto digest = keccak_digest(data.data(), length, hash);
      if (std::memcmp(digest.data(), want, 32) != 0) {
        error = std::to_string(length) + " bytes: model " + hex_bytes(digest.data(), 32) + " OpenSSL " +
                hex_bytes(want, 32);
        break;
      }
    }
    report(hash == kHashSha3_256 ? "sha3_256_openssl" : "keccak256_openssl", error);
  }

  // Padding at the edges of the rate: the domain byte, and bit 7 of the
  // block's last byte, which share a byte when 135 bytes are left
  std::string error;
  const std::vector<uint8_t> data(300, 0);
  const struct {
    uint64_t length;
    size_t blocks;
    uint8_t domain_byte, last_byte;
  } pads[] = {{0, 1, 0x06, 0x80}, {134, 1, 0x06, 0x80}, {135, 1, 0x86, 0x86}, {136, 2, 0x06, 0x80},
              {137, 2, 0x06, 0x80}, {271, 2, 0x86, 0x86}, {272, 3, 0x06, 0x80}};
  for (const auto& pad : pads) {
    const auto blocks = keccak_pad(data.data(), pad.length, kHashSha3_256);
    const uint64_t at = pad.length % kKecRateBytes;
    const auto& tail = blocks.back();
    const uint8_t domain = static_cast<uint8_t>(tail[at / 8] >> (8 * (at % 8)));
    const uint8_t last = static_cast<uint8_t>(tail[kKecRateLanes - 1] >> 56);
    if (blocks.size() != pad.blocks || domain != pad.domain_byte || last != pad.last_byte) {
      error = std::to_string(pad.length) + " bytes: " + std::to_string(blocks.size()) + " blocks, domain byte " +
              std::to_string(domain) + ", last byte " + std::to_string(last);
      break;
    }
  }
  const auto keccak = keccak_pad(data.data(), 135, kHashKeccak256);
  if (error.empty() && keccak.back()[kKecRateLanes - 1] >> 56 != 0x81) error = "Keccak-256 at 135 bytes";
  report("keccak_padding", error);
}

// Structure of the operations of one block, and rows built from them by the
// Operations table
std::string keccak_block_consistency(const KecBlock& block) {
  std::vector<GroupOp> ops;
  keccak_block_ops(block, &ops);
  if (ops.size() != size_t{kKecBlockRows} * kGroups) return "operation count " + std::to_string(ops.size());
  std::vector<Row> rows(kKecBlockRows);
  Counts counts{};
  const KecState state = keccak_block_rows(block, rows.data(), &counts);

  // State after the block
  KecState want = block.s_in;
  for (int i = 0; i < kKecRateLanes; i++) want[i] ^= block.m[i];
  keccak_f1600(want);
  if (state != want) return "state after the block differs from Keccak-f[1600]";

  uint64_t total = 0;
  for (uint64_t c : counts) total += c;
  if (total != 47888) return "lookups per block " + std::to_string(total);

  for (int j = 0; j < kKecBlockRows; j++) {
    const std::string at = "row " + std::to_string(j);
    int kinds[7] = {};
    Counts row_hits{};
    int lookup_groups = 0;
    for (int g = 0; g < kGroups; g++) {
      const GroupOp& op = ops[j * kGroups + g];
      kinds[op.kind]++;
      const bool zero = g % 7 == 6 && g < 42;
      if (zero != (op.kind == kGopZero)) return at + " group " + std::to_string(g) + " kind " + std::to_string(op.kind);
      if ((g == kCtlGroup) != (op.kind == kGopControl)) return at + " control group";
      if ((op.kind == kGopSplitLo || op.kind == kGopSplitHi) && (op.shift < 1 || op.shift > 3)) return at + " shift";
      if (op.kind == kGopXor || op.kind == kGopAndNot || op.kind == kGopSplitLo) lookup_groups++;

      // Cells by the Operations table
      for (int lane = 0; lane < kLanes; lane++) {
        const uint32_t p = (op.p >> (4 * lane)) & 15, q = (op.q >> (4 * lane)) & 15;
        uint32_t cell = 0;
        switch (op.kind) {
          case kGopLimbs: cell = q; break;
          case kGopXor:
            cell = p ^ q;
            row_hits[kXorBase + 16 * p + q]++;
            break;
          case kGopAndNot:
            cell = ~p & q & 15;
            row_hits[kAndNotBase + 16 * p + q]++;
            break;
          case kGopSplitLo:
            cell = q % (1u << op.shift);
            row_hits[kSplitBase + 16 * (op.shift - 1) + q]++;
            break;
          case kGopSplitHi: cell = q >> op.shift; break;
          case kGopControl: cell = op.control[lane]; break;
          default: break;
        }
        if (rows[j][g * kLanes + lane] != cell) return at + " group " + std::to_string(g) + " cell";
      }
    }
    if (lookup_groups > 42) return at + " has " + std::to_string(lookup_groups) + " lookup groups";
    for (uint64_t hits : row_hits) {
      if (hits > 336) return at + " takes " + std::to_string(hits) + " hits on one entry";
    }

    // Control cells
    const bool absorb = j < 2;
    const GroupOp& control = ops[j * kGroups + kCtlGroup];
    const uint16_t want_control[8] = {1,
                                      static_cast<uint16_t>(j),
                                      static_cast<uint16_t>(absorb ? 0 : (j - 2) / 7),
                                      absorb,
                                      block.first,
                                      block.last,
                                      static_cast<uint16_t>(absorb ? j : (j - 2) % 7),
                                      block.slot};
    for (int lane = 0; lane < kLanes; lane++) {
      if (control.control[lane] != want_control[lane]) return at + " control lane " + std::to_string(lane);
    }
    if (kinds[kGopZero] != 6 || kinds[kGopControl] != 1) return at + " zero or control group count";
  }

  // Kinds per list: the absorb list, then each round of 152 XOR, 50 AND-NOT
  // and 46 splits of each half
  auto tally = [&](int first_row, int n, int kind) {
    int total_kind = 0;
    for (int j = first_row; j < first_row + n; j++) {
      for (int g = 0; g < kGroups; g++) total_kind += ops[j * kGroups + g].kind == kind;
    }
    return total_kind;
  };
  if (tally(0, 2, kGopLimbs) != 50 || tally(0, 2, kGopXor) != 34) return "absorb list kinds";
  for (int t = 0; t < kKecRounds; t++) {
    const int r = 2 + 7 * t;
    if (tally(r, 7, kGopXor) != 152 || tally(r, 7, kGopAndNot) != 50 || tally(r, 7, kGopSplitLo) != 46 ||
        tally(r, 7, kGopSplitHi) != 46) {
      return "round " + std::to_string(t) + " kinds";
    }
  }
  return "";
}

void keccak_blocks() {
  std::mt19937_64 rng(170);
  std::string error;
  for (int k = 0; k < 6 && error.empty(); k++) {
    KecBlock block;
    for (auto& lane : block.m) lane = rng();
    if (k % 2) {
      for (auto& lane : block.s_in) lane = rng();
    }
    block.first = k % 2 == 0;
    block.last = k % 3 == 0;
    block.slot = static_cast<uint16_t>(k * 1000);
    error = keccak_block_consistency(block);
  }
  report("keccak_block_ops_and_rows", error);

  // All-zero inputs give the most hits on one entry
  report("keccak_block_zero", keccak_block_consistency(KecBlock{}));
}

BatchSpec keccak_spec(int hash, std::initializer_list<uint64_t> lengths, int layout, int field, bool montgomery) {
  BatchSpec spec = lengths_spec(lengths, layout, field, montgomery);
  spec.hash = hash;
  return spec;
}

void keccak_batches() {
  const std::initializer_list<uint64_t> edges = {0, 1, 55, 135, 136, 137, 271, 272, 1000};
  const struct {
    const char* name;
    int hash, layout, field;
    bool montgomery;
  } shapes[] = {{"keccak_lengths_row_babybear", kHashKeccak256, kRowMajor, kBabyBear, false},
                {"sha3_lengths_row_babybear_mont", kHashSha3_256, kRowMajor, kBabyBear, true},
                {"keccak_lengths_col_koalabear_mont", kHashKeccak256, kColMajor, kKoalaBear, true},
                {"sha3_lengths_col_goldilocks", kHashSha3_256, kColMajor, kGoldilocks, false},
                {"keccak_lengths_row_goldilocks", kHashKeccak256, kRowMajor, kGoldilocks, false}};
  uint64_t seed = 201;
  for (const auto& shape : shapes) {
    report(shape.name, run_good(seed++, keccak_spec(shape.hash, edges, shape.layout, shape.field, shape.montgomery)));
  }

  BatchSpec empty;
  empty.hash = kHashKeccak256;
  empty.height = 64;
  report("keccak_empty_batch", run_good(206, empty));

  BatchSpec exact = keccak_spec(kHashSha3_256, {0, 136, 300}, kRowMajor, kBabyBear, false);
  exact.extra_rows = 0;
  report("keccak_exact_fill", run_good(207, exact));
  exact.layout = kColMajor;
  exact.extra_rows = 1;
  report("keccak_one_padding_row_col", run_good(208, exact));

  BatchSpec crossing;
  crossing.hash = kHashKeccak256;
  crossing.entries = {message(300, 4096 - 3), message(4096, 4096 - 33), message(135, 4096 - 1)};
  report("keccak_page_crossing_odd", run_good(209, crossing));

  for (uint64_t seed = 1101; seed <= 1106; seed++) {
    Memory scratch;
    Stimulus s(scratch, seed);
    const int field = seed % 3, layout = (seed / 3) % 2;
    const bool mont = field != kGoldilocks && seed % 2;
    const int hash = seed % 2 ? kHashKeccak256 : kHashSha3_256;
    report("keccak_random_" + std::to_string(seed),
           run_good(seed, s.random_spec(1, 12, 700, layout, field, mont, 0.0, hash)));
  }
}

void keccak_corruptions() {
  BatchSpec spec;
  spec.hash = kHashKeccak256;
  spec.entries = {message(300), message(10), message(136)};
  spec.extra_rows = 3;
  Corruptible t(spec);
  {
    const CheckReport r = t.check();
    report("keccak_corrupt_baseline", r.ok && t.batch.keccak_blocks.size() == 6 ? "" : r.message());
    if (!r.ok) return;
  }
  const uint64_t block_rows = kKecBlockRows;

  // One cell of every group of absorb rows and of each step of a round, in
  // a first and a later block
  {
    std::vector<uint64_t> rows = {0, 1, block_rows, block_rows + 1, 2 * block_rows + 169};
    for (uint64_t u = 0; u < 7; u++) rows.push_back(block_rows + 2 + 7 * 11 + u);
    corrupt_every_group(t, rows, "keccak_corrupt_every_group");
  }

  // One flipped cell in a group of each operation kind of the second block
  {
    std::vector<GroupOp> ops;
    keccak_block_ops(t.batch.keccak_blocks[1], &ops);
    const char* names[] = {"", "limbs", "xor", "and_not", "split_lo", "split_hi"};
    for (int kind = kGopLimbs; kind <= kGopSplitHi; kind++) {
      // The first group of that kind in round 7, or in the absorb rows for LIMBS
      const int start = kind == kGopLimbs ? 0 : (2 + 7 * 7) * kGroups;
      int found = -1;
      for (int i = start; i < static_cast<int>(ops.size()) && found < 0; i++) {
        if (ops[i].kind == kind) found = i;
      }
      const std::string name = std::string("keccak_corrupt_") + names[kind];
      if (found < 0) {
        report(name, "no group of that kind");
        continue;
      }
      const uint64_t r = block_rows + found / kGroups;
      const int c = found % kGroups * kLanes + 3;
      const uint64_t old = t.cell(r, c);
      report(name, expect_reject(t, name, [&] { t.set_cell(r, c, old ^ 2); }));
      t.set_cell(r, c, old);
    }
  }

  // Every control lane and a zero group
  for (int lane = 0; lane < kLanes; lane++) {
    const uint64_t r = block_rows + 40;
    const int c = kCtlGroup * kLanes + lane;
    const uint64_t old = t.cell(r, c);
    const std::string name = "keccak_corrupt_control_lane_" + std::to_string(lane);
    report(name, expect_reject(t, name, [&] { t.set_cell(r, c, old ^ 1); }));
    t.set_cell(r, c, old);
  }
  {
    const uint64_t r = 3 * block_rows + 100;
    const int c = 27 * kLanes + 5;
    report("keccak_corrupt_zero_group", expect_reject(t, "zero group", [&] { t.set_cell(r, c, 1); }));
    t.set_cell(r, c, 0);
  }
  {
    const uint64_t r = t.batch.config.height - 2;
    report("keccak_corrupt_padding_cell", expect_reject(t, "padding", [&] { t.set_cell(r, 77, 1); }));
    t.set_cell(r, 77, 0);
  }

  // Whole blocks rebuilt from a wrong S or wrong control cells. Every row is
  // consistent in itself, so only the rules between blocks can reject them,
  // and a wrong S must be caught in the block's absorb rows.
  auto rebuild = [&](const std::string& name, size_t index, std::function<void(KecBlock&)> edit,
                     int64_t last_row = -1) {
    KecBlock block = t.batch.keccak_blocks[index];
    edit(block);
    std::vector<Row> rows(kKecBlockRows), good(kKecBlockRows);
    keccak_block_rows(block, rows.data(), nullptr);
    keccak_block_rows(t.batch.keccak_blocks[index], good.data(), nullptr);
    const uint64_t r0 = block_rows * index;
    std::string error = expect_reject(t, name, [&] {
      for (int j = 0; j < kKecBlockRows; j++) t.write_row(r0 + j, rows[j]);
    });
    const CheckReport r = t.check();
    const int64_t first = static_cast<int64_t>(r0);
    if (error.empty() && last_row >= 0 && (r.row < first || r.row > first + last_row)) {
      error = "rejected at " + r.message();
    }
    for (int j = 0; j < kKecBlockRows; j++) t.write_row(r0 + j, good[j]);
    report(name, error);
  };
  rebuild("keccak_corrupt_s_zero_in_later_block", 1, [](KecBlock& b) { b.s_in = KecState{}; }, 1);
  rebuild("keccak_corrupt_s_rate_lane_in_later_block", 2, [](KecBlock& b) { b.s_in[3] ^= uint64_t{1} << 40; }, 1);
  rebuild("keccak_corrupt_s_capacity_lane_in_later_block", 5, [](KecBlock& b) { b.s_in[20] ^= 1; }, 1);
  rebuild("keccak_corrupt_s_in_first_block", 3, [](KecBlock& b) { b.s_in[24] = 1; }, 1);
  rebuild("keccak_corrupt_first_in_later_block", 1, [](KecBlock& b) { b.first = true; });
  rebuild("keccak_corrupt_last_in_earlier_block", 0, [](KecBlock& b) { b.last = true; });
  rebuild("keccak_corrupt_last_missing", 5, [](KecBlock& b) { b.last = false; });
  rebuild("keccak_corrupt_slot_of_entry", 3, [](KecBlock& b) { b.slot = 2; });
  rebuild("keccak_corrupt_slot_in_later_block", 2, [](KecBlock& b) { b.slot = 1; });

  // Table entry, result slot and message lanes against the model
  {
    const uint64_t addr = t.batch.config.mult_base + 4 * 520;
    const uint32_t old = t.bench.memory.word(addr);
    t.bench.memory.set_word(addr, old + 1);
    const CheckReport rep = t.check();
    report("keccak_corrupt_table_entry",
           rep.ok ? "checker accepted it" : (rep.rule.find("table") == 0 ? "" : rep.message()));
    t.bench.memory.set_word(addr, old);
  }
  {
    const uint64_t addr = t.batch.config.result_base + 32 * 2 + 31;
    const uint8_t old = t.bench.memory.byte(addr);
    const uint8_t flipped = old ^ 0x10;
    t.bench.memory.write(addr, &flipped, 1);
    const CheckReport rep = t.check();
    report("keccak_corrupt_result_slot",
           rep.ok ? "checker accepted it" : (rep.rule.find("result slot") == 0 ? "" : rep.message()));
    t.bench.memory.write(addr, &old, 1);
  }
  {
    std::vector<KecBlock> wrong = t.batch.keccak_blocks;
    wrong[4].m[16] ^= uint64_t{1} << 63;
    CheckInput in = check_input(t.batch, t.bench.memory);
    in.model_keccak_blocks = &wrong;
    report("keccak_corrupt_message_lane_vs_model", check_trace(in).ok ? "checker accepted it" : "");
    in.hash = kHashSha256;
    report("keccak_trace_checked_as_sha256", check_trace(in).ok ? "checker accepted it" : "");
  }
  const CheckReport after = t.check();
  report("keccak_corrupt_restored", after.ok ? "" : after.message());
}

// RIPEMD-160

void ripemd_digests() {
  struct Known {
    const char* name;
    const char* text;
    const char* digest;
  };
  const Known known[] = {
      {"ripemd160_known_empty", "", "9c1185a5c5e9fc54612808977ee8f548b2258d31"},
      {"ripemd160_known_abc", "abc", "8eb208f7e05d987a9b044a8e98c6b087f15a0bfc"},
  };
  for (const Known& k : known) {
    const auto digest = ripemd_digest(reinterpret_cast<const uint8_t*>(k.text), std::strlen(k.text));
    const std::string seen = hex_bytes(digest.data(), 20);
    report(k.name, seen == k.digest ? "" : "digest " + seen);
  }

  std::mt19937_64 rng(160);
  std::vector<uint64_t> lengths = {0, 55, 56, 63, 64, 119, 120, 4096};
  for (int i = 0; i < 300; i++) lengths.push_back(rng() % 4097);
  std::string error;
  for (uint64_t length : lengths) {
    std::vector<uint8_t> data(length);
    for (auto& b : data) b = static_cast<uint8_t>(rng());
    uint8_t want[20];
    error = openssl_ripemd(data.data(), length, want);
    if (!error.empty()) break;
    const auto digest = ripemd_digest(data.data(), length);
    if (std::memcmp(digest.data(), want, 20) != 0) {
      error = std::to_string(length) + " bytes: model " + hex_bytes(digest.data(), 20) + " OpenSSL " +
              hex_bytes(want, 20);
      break;
    }
  }
  report("ripemd160_openssl (" + std::to_string(lengths.size()) + " messages)", error);

  // Compression from random chaining states, as a continuation runs it
  error.clear();
  for (int i = 0; i < 100 && error.empty(); i++) {
    uint8_t chain[20], block[64], want[20];
    for (auto& b : chain) b = static_cast<uint8_t>(rng());
    for (auto& b : block) b = static_cast<uint8_t>(rng());
    openssl_ripemd_blocks(chain, block, 1, want);
    RmdState h;
    RmdWords x;
    for (int k = 0; k < 5; k++) std::memcpy(&h[k], &chain[4 * k], 4);
    for (int k = 0; k < 16; k++) std::memcpy(&x[k], &block[4 * k], 4);
    const auto slot = ripemd_slot_bytes(ripemd_compress(h, x));
    if (std::memcmp(slot.data(), want, 20) != 0) error = "state " + hex_bytes(chain, 20);
    for (int k = 20; k < 32; k++) {
      if (slot[k]) error = "slot byte " + std::to_string(k) + " not zero";
    }
  }
  report("ripemd160_compress_openssl", error);

  // Padding: block count, the 0x80 byte and the little-endian bit length
  error.clear();
  const std::vector<uint8_t> zeros(200, 0);
  for (uint64_t length : {0, 55, 56, 63, 64, 119, 120, 183, 184}) {
    const auto blocks = ripemd_pad(zeros.data(), length);
    const RmdWords& tail = blocks.back();
    const uint32_t marker = blocks[length / 64][length % 64 / 4] >> (8 * (length % 4));
    if (blocks.size() != (length + 72) / 64 || tail[14] != length * 8 || tail[15] != 0 || marker != 0x80) {
      error = std::to_string(length) + " bytes: " + std::to_string(blocks.size()) + " blocks";
      break;
    }
  }
  report("ripemd160_padding", error);
}

// Step records and rows of single blocks against the compression and the
// lookup counts of the specification
void ripemd_steps() {
  std::mt19937_64 rng(161);
  std::string error;
  int introduced = 0;
  for (int n = 0; n < 20 && error.empty(); n++) {
    RmdBlock block;
    for (auto& w : block.h_in) w = static_cast<uint32_t>(rng());
    for (auto& w : block.x) w = static_cast<uint32_t>(rng());
    if (n == 0) block.x.fill(0);
    block.control.first = block.control.last = true;
    RmdBlockSteps steps;
    ripemd_block_steps(block.h_in, block.x, &steps);
    if (steps.h_out != ripemd_compress(block.h_in, block.x)) error = "feed-forward words";

    bool seen[16] = {};
    introduced = 0;
    for (int line = 0; line < 2; line++) {
      for (int j = 0; j < kRmdSteps; j++) {
        const RmdStep& s = steps.line[line][j];
        const uint64_t sum = uint64_t{s.a} + s.f + s.x + s.k;
        if (s.sum != static_cast<uint32_t>(sum) || s.carry_s_hi > 3 || s.carry_t_hi > 1) {
          error = "step " + std::to_string(j) + " of line " + std::to_string(line);
        }
        if (s.introduces) {
          introduced++;
          if (seen[s.word]) error = "word " + std::to_string(s.word) + " introduced twice";
          seen[s.word] = true;
        }
      }
    }

    std::vector<Row> rows(kRmdBlockRows);
    Counts counts{};
    if (ripemd_block_rows(block, rows.data(), &counts) != steps.h_out) error = "rows give another state";
    uint64_t total = 0;
    for (uint64_t c : counts) total += c;
    if (total != kRmdLookupsPerBlock) error = "lookups per block " + std::to_string(total);

  }
  report("ripemd_step_records", error.empty() && introduced != 16 ? "introduced words " + std::to_string(introduced)
                                                                    : error);
}

BatchSpec ripemd_spec(std::vector<EntrySpec> entries, int layout, int field, bool montgomery) {
  BatchSpec spec;
  spec.hash = kHashRipemd160;
  spec.layout = layout;
  spec.field = field;
  spec.montgomery = montgomery;
  spec.entries = std::move(entries);
  return spec;
}

void ripemd_batches() {
  const std::vector<EntrySpec> edges = {message(0),  message(55),  message(56),   message(63),     message(64),
                                        message(119), message(120), message(1000), continuation(2), message(4096)};
  const char* layouts[] = {"row", "col"};
  const char* fields[] = {"babybear", "koalabear", "goldilocks"};
  uint64_t seed = 301;
  for (int field = 0; field < 3; field++) {
    for (int layout = 0; layout < 2; layout++) {
      for (int mont = 0; mont < (field == kGoldilocks ? 1 : 2); mont++) {
        const std::string name =
            std::string("ripemd_lengths_") + layouts[layout] + "_" + fields[field] + (mont ? "_mont" : "");
        report(name, run_good(seed++, ripemd_spec(edges, layout, field, mont)));
      }
    }
  }

  report("ripemd_continuation_mixed",
         run_good(311, ripemd_spec({message(100), continuation(3), message(0), continuation(1), message(64),
                                    continuation(2)},
                                   kColMajor, kKoalaBear, true)));

  BatchSpec empty = ripemd_spec({}, kRowMajor, kBabyBear, false);
  empty.height = 64;
  report("ripemd_empty_batch", run_good(312, empty));

  BatchSpec exact = ripemd_spec({message(55), message(56), message(200)}, kRowMajor, kBabyBear, false);
  exact.extra_rows = 0;
  report("ripemd_exact_fill", run_good(313, exact));
  exact.layout = kColMajor;
  exact.extra_rows = 1;
  report("ripemd_one_padding_row_col", run_good(314, exact));

  report("ripemd_page_crossing_odd",
         run_good(315, ripemd_spec({message(100, 4096 - 3), message(4096, 4096 - 33), message(63, 4096 - 1)},
                                   kRowMajor, kGoldilocks, false)));

  // Random batches with continuations. The lengths are drawn around 64-byte
  // blocks, then the hash is set.
  {
    Memory scratch;
    Stimulus s(scratch, 1200);
    BatchSpec spec = s.random_spec(1, 200, 4096, kRowMajor, kBabyBear, false, 0.1);
    spec.hash = kHashRipemd160;
    report("ripemd_random_full_1200", run_good(1200, spec));
  }
  for (uint64_t seed = 1201; seed <= 1212; seed++) {
    Memory scratch;
    Stimulus s(scratch, seed);
    const int field = seed % 3, layout = (seed / 3) % 2;
    const bool mont = field != kGoldilocks && (seed / 6) % 2;
    BatchSpec spec = s.random_spec(1, 40, 1024, layout, field, mont, 0.25);
    spec.hash = kHashRipemd160;
    report("ripemd_random_" + std::to_string(seed), run_good(seed, spec));
  }
}

void ripemd_ring_cases() {
  auto ripemd_batch = [](std::vector<EntrySpec> entries, std::function<void(BatchConfig&, std::vector<Desc>&)> edit) {
    return [entries, edit](Stimulus& s, Bench&) {
      BatchSpec spec;
      spec.hash = kHashRipemd160;
      spec.entries = entries;
      BatchConfig c;
      std::vector<Desc> d = s.build(spec, &c);
      edit(c, d);
      d[0] = desc_start(c);
      return d;
    };
  };
  auto none = [](BatchConfig&, std::vector<Desc>&) {};
  auto height = [](uint32_t rows) { return [rows](BatchConfig& c, std::vector<Desc>&) { c.height = rows; }; };
  const std::vector<RingCase> cases = {
      {"ring_ripemd_built", ripemd_batch({message(5), message(64)}, none), kStatusOk, 0, 0, 2, true, true, true},
      {"ring_ripemd_continuation", ripemd_batch({message(5), continuation(2), message(7)}, none), kStatusOk, 0, 0, 3,
       true, false, true},
      {"ring_ripemd_not_built_with_continuation", ripemd_batch({continuation(1)}, none), kStatusMalformed,
       kMalHashBuild, 0, 1, true, true, false},
      {"ring_ripemd_exact_height", ripemd_batch({message(55), message(56)}, height(123)), kStatusOk, 0, 0, 2, true,
       false, true},
      {"ring_ripemd_overflow", ripemd_batch({message(55), message(56)}, height(122)), kStatusOverflow, 0, 2, 2, true,
       false, true},
      {"ring_ripemd_continuation_overflow", ripemd_batch({continuation(2)}, height(81)), kStatusOverflow, 0, 1, 1,
       true, false, true},
      {"ring_ripemd_chain_region",
       ripemd_batch({message(5), continuation(1)},
                    [](BatchConfig& c, std::vector<Desc>& d) {
                      d[2][6] = static_cast<uint32_t>(c.result_base);
                      d[2][7] = static_cast<uint32_t>(c.result_base >> 32);
                    }),
       kStatusMalformed, kMalChainRegion, 2, 2, true, false, true},
  };
  for (const RingCase& c : cases) report(c.name, run_ring_case(c));
}

void ripemd_corruptions() {
  BatchSpec spec = ripemd_spec({message(70), continuation(1), message(10), message(130)}, kRowMajor, kBabyBear, false);
  spec.extra_rows = 3;
  Corruptible t(spec);
  {
    const CheckReport r = t.check();
    report("ripemd_corrupt_baseline", r.ok && t.batch.ripemd_blocks.size() == 7 ? "" : r.message());
    if (!r.ok) return;
  }
  const uint64_t block_rows = kRmdBlockRows;

  // One cell of every group in step rows at the start, middle and end of
  // blocks and in feed-forward rows
  {
    const std::vector<uint64_t> rows = {0, 1, 40, block_rows, 2 * block_rows + 17, 3 * block_rows + 39,
                                        4 * block_rows + 40};
    corrupt_every_group(t, rows, "ripemd_corrupt_every_group");
  }

  // Block rebuilt with a forced step, edited, checked for the rule that
  // rejects it, then restored
  const size_t forged_block = 3;  // the one block of the 10-byte message
  const RmdBlock& honest = t.batch.ripemd_blocks[forged_block];
  const uint64_t r0 = block_rows * forged_block;
  std::vector<Row> good(kRmdBlockRows);
  ripemd_block_rows(honest, good.data(), nullptr);
  auto forge = [&](const std::string& name, const RmdForce* force, std::function<void(std::vector<Row>&)> edit,
                   const std::string& rule) {
    std::vector<Row> rows(kRmdBlockRows);
    ripemd_block_rows(honest, rows.data(), nullptr, force);
    edit(rows);
    for (int k = 0; k < kRmdBlockRows; k++) t.write_row(r0 + k, rows[k]);
    const CheckReport r = t.check();
    for (int k = 0; k < kRmdBlockRows; k++) t.write_row(r0 + k, good[k]);
    std::printf("     %s: %s\n", name.c_str(), r.message().c_str());
    if (r.ok) return report(name, "checker accepted it");
    report(name, r.rule.find(rule) == 0 ? "" : "rejected by another rule: " + r.message());
  };
  auto set = [](Row& row, int group, int lane, uint32_t value) {
    row[group * kLanes + lane] = static_cast<uint16_t>(value);
  };
  auto get = [](const Row& row, int group, int lane) -> uint32_t { return row[group * kLanes + lane]; };

  RmdBlockSteps steps;
  ripemd_block_steps(honest.h_in, honest.x, &steps);

  // Two S limbs moved by 16 at a rotation of whole limbs. The halves of S
  // keep their value, ROL(S, s) gains 2^16 in its high half and loses 1 in
  // its low half, and T one less with a high carry one more balances it.
  for (int rotate : {8, 12}) {
    const int q = (32 - rotate) / 4, m = (7 + q) % 8;
    int line = -1, j = -1;
    for (int l = 0; l < 2 && line < 0; l++) {
      for (int i = 0; i < kRmdSteps && line < 0; i++) {
        const RmdStep& s = steps.line[l][i];
        if (s.rotate == rotate && ((s.sum >> (4 * (m + 1))) & 15) >= 1 && (s.t & 0xffff) >= 1) {
          line = l;
          j = i;
        }
      }
    }
    const std::string name = "ripemd_forged_s_limbs_at_s" + std::to_string(rotate);
    if (line < 0) {
      report(name, "no step fits");
      continue;
    }
    RmdForce force;
    force.line = line;
    force.step = j;
    force.force_t = true;
    force.t = steps.line[line][j].t - 1;
    const int k = j / 2, base = kRmdLineGroups * (2 * (j % 2) + line);
    const RmdStep honest_step = steps.line[line][j];
    const std::string where = std::string(" (") + (line ? "right" : "left") + " step " + std::to_string(j) + ")";
    auto carries = [&](std::vector<Row>& rows) {
      set(rows[k], base + 9, 2, honest_step.carry_t_lo);
      set(rows[k], base + 9, 3, honest_step.carry_t_hi + 1);
    };
    forge(name + where, &force,
          [&](std::vector<Row>& rows) {
            for (int group : {base + 2, base + 5}) {
              set(rows[k], group, m, get(rows[k], group, m) + 16);
              set(rows[k], group, m + 1, get(rows[k], group, m + 1) - 1);
            }
            carries(rows);
          },
          "RIPEMD S XOR-with-zero lookup");

    // Without the moved limbs the same T is caught by its addition
    forge(name + "_t_only" + where, &force, carries, "RIPEMD T addition");
  }

  // A second value of X[2] in right step 5, which reads the word that left
  // step 2 introduced. The step-line holds and adds its own value.
  {
    RmdForce force;
    force.line = 1;
    force.step = 5;
    force.force_x = true;
    force.x = honest.x[2] ^ 0x00010001;
    forge("ripemd_forged_second_x_value", &force, [](std::vector<Row>&) {},
          "RIPEMD X zero outside the step-line that introduces it");

    // With its X cells cleared, the step's addition no longer holds
    forge("ripemd_forged_second_x_value_cleared", &force,
          [&](std::vector<Row>& rows) {
            set(rows[2], 30, 6, 0);
            set(rows[2], 30, 7, 0);
          },
          "RIPEMD S addition");
  }

  // Wrong carries, in a step and in the feed-forward row
  forge("ripemd_forged_carry_s", nullptr,
        [&](std::vector<Row>& rows) { set(rows[11], 19, 0, get(rows[11], 19, 0) + 1); }, "RIPEMD S addition");
  forge("ripemd_forged_carry_t", nullptr,
        [&](std::vector<Row>& rows) { set(rows[30], 39, 3, get(rows[30], 39, 3) ^ 1); }, "RIPEMD T addition");
  forge("ripemd_forged_feed_forward_carry", nullptr,
        [&](std::vector<Row>& rows) { set(rows[40], 3, 0, get(rows[40], 3, 0) + 1); },
        "RIPEMD feed-forward addition");

  // Rules between blocks and against the model
  {
    std::vector<RmdBlock> wrong = t.batch.ripemd_blocks;
    wrong[3].x[9] ^= 1;
    CheckInput in = check_input(t.batch, t.bench.memory);
    in.model_ripemd_blocks = &wrong;
    report("ripemd_corrupt_message_word_vs_model", check_trace(in).ok ? "checker accepted it" : "");
    wrong = t.batch.ripemd_blocks;
    wrong[2].h_in[4] ^= 1;
    in.model_ripemd_blocks = &wrong;
    report("ripemd_corrupt_chain_state_vs_model", check_trace(in).ok ? "checker accepted it" : "");
  }
  auto rebuild = [&](const std::string& name, size_t index, std::function<void(RmdBlock&)> edit) {
    RmdBlock block = t.batch.ripemd_blocks[index];
    edit(block);
    std::vector<Row> rows(kRmdBlockRows), restore(kRmdBlockRows);
    ripemd_block_rows(block, rows.data(), nullptr);
    ripemd_block_rows(t.batch.ripemd_blocks[index], restore.data(), nullptr);
    const uint64_t first = block_rows * index;
    report(name, expect_reject(t, name, [&] {
             for (int k = 0; k < kRmdBlockRows; k++) t.write_row(first + k, rows[k]);
           }));
    for (int k = 0; k < kRmdBlockRows; k++) t.write_row(first + k, restore[k]);
  };
  {
    CheckInput in = check_input(t.batch, t.bench.memory);
    in.hash = kHashSha256;
    report("ripemd_trace_checked_as_sha256", check_trace(in).ok ? "checker accepted it" : "");
    in.hash = kHashKeccak256;
    report("ripemd_trace_checked_as_keccak", check_trace(in).ok ? "checker accepted it" : "");
  }
  {
    Corruptible sha(kRowMajor, kBabyBear, false);
    CheckInput in = check_input(sha.batch, sha.bench.memory);
    in.hash = kHashRipemd160;
    report("sha256_trace_checked_as_ripemd", check_trace(in).ok ? "checker accepted it" : "");
  }
  rebuild("ripemd_corrupt_iv", 0, [](RmdBlock& b) { b.h_in[2] ^= 1; });
  rebuild("ripemd_corrupt_chain_in_later_block", 5, [](RmdBlock& b) { b.h_in[0] += 1; });
  rebuild("ripemd_corrupt_first_in_later_block", 5, [](RmdBlock& b) { b.control.first = true; });
  rebuild("ripemd_corrupt_last_missing", 6, [](RmdBlock& b) { b.control.last = false; });
  rebuild("ripemd_corrupt_cont_flag", 2, [](RmdBlock& b) { b.control.cont = false; });
  rebuild("ripemd_corrupt_slot", 3, [](RmdBlock& b) { b.control.slot = 3; });

  {
    const uint64_t addr = t.batch.config.mult_base + 4 * 816;
    const uint32_t old = t.bench.memory.word(addr);
    t.bench.memory.set_word(addr, old + 1);
    const CheckReport rep = t.check();
    report("ripemd_corrupt_table_entry",
           rep.ok ? "checker accepted it" : (rep.rule.find("table") == 0 ? "" : rep.message()));
    t.bench.memory.set_word(addr, old);
  }
  for (int byte : {3, 25}) {
    const uint64_t addr = t.batch.config.result_base + 32 + byte;
    const uint8_t old = t.bench.memory.byte(addr);
    const uint8_t flipped = old ^ 0x40;
    t.bench.memory.write(addr, &flipped, 1);
    const CheckReport rep = t.check();
    report("ripemd_corrupt_result_slot_byte_" + std::to_string(byte),
           rep.ok ? "checker accepted it" : (rep.rule.find("result slot") == 0 ? "" : rep.message()));
    t.bench.memory.write(addr, &old, 1);
  }
  {
    const uint64_t r = t.batch.config.height - 1;
    report("ripemd_corrupt_padding_cell", expect_reject(t, "padding", [&] { t.set_cell(r, 200, 1); }));
    t.set_cell(r, 200, 0);
  }
  const CheckReport after = t.check();
  report("ripemd_corrupt_restored", after.ok ? "" : after.message());
}

// logUp: extension arithmetic

// Fermat: a^(p^4 - 2) is the inverse of a nonzero a
logup::Ext fermat_inverse(const logup::Ext& a) {
  const unsigned __int128 p = logup::kPrime;
  unsigned __int128 e = p * p * p * p - 2;
  logup::Ext r = logup::ext(1), x = a;
  for (; e; e >>= 1, x = logup::mul(x, x)) {
    if (e & 1) r = logup::mul(r, x);
  }
  return r;
}

// Solves M y = 1 by Gaussian elimination, with column k of M the
// coefficients of a x^k. Returns false when M is singular.
bool system_inverse(const logup::Ext& a, logup::Ext* y) {
  using namespace logup;
  uint32_t m[kDegree][kDegree + 1] = {};
  Ext column = a;
  for (int k = 0; k < kDegree; k++) {
    for (int i = 0; i < kDegree; i++) m[i][k] = column.c[i];
    column = mul(column, ext(0, 1));
  }
  m[0][kDegree] = 1;
  for (int k = 0; k < kDegree; k++) {
    int pivot = k;
    while (pivot < kDegree && m[pivot][k] == 0) pivot++;
    if (pivot == kDegree) return false;
    for (int c = 0; c <= kDegree; c++) std::swap(m[k][c], m[pivot][c]);
    const uint32_t scale_by = base_inverse(m[k][k]);
    for (int c = 0; c <= kDegree; c++) m[k][c] = base_mul(m[k][c], scale_by);
    for (int i = 0; i < kDegree; i++) {
      if (i == k || m[i][k] == 0) continue;
      const uint32_t f = m[i][k];
      for (int c = 0; c <= kDegree; c++) m[i][c] = base_sub(m[i][c], base_mul(f, m[k][c]));
    }
  }
  for (int i = 0; i < kDegree; i++) y->c[i] = m[i][kDegree];
  return true;
}

void logup_arithmetic() {
  using namespace logup;
  std::mt19937_64 rng(4242);
  const uint32_t edge[] = {0, 1, kPrime - 1};
  auto random_ext = [&](int n) {
    // The first 81 values take every component from 0, 1 and p - 1
    if (n < 81) return ext(edge[n % 3], edge[n / 3 % 3], edge[n / 9 % 3], edge[n / 27 % 3]);
    return ext(rng() % kPrime, rng() % kPrime, rng() % kPrime, rng() % kPrime);
  };

  std::string error;
  const Ext x = ext(0, 1);
  if (mul(mul(x, x), mul(x, x)) != ext(kNonResidue)) error = "x^4 is not 11";
  if (base_mul(kPrime - 1, kPrime - 1) != 1) error = "(p-1)^2 is not 1";
  if (sub(ext(0), ext(1)) != ext(kPrime - 1)) error = "0 - 1 is not p - 1";
  if (add(ext(kPrime - 1), ext(1)) != ext(0)) error = "p - 1 + 1 is not 0";
  report("logup_ext_constants", error);

  // Ring laws against a schoolbook product over plain integers
  error.clear();
  for (int n = 0; n < 600 && error.empty(); n++) {
    const Ext a = random_ext(n), b = random_ext(n * 7 % 600 + 1), c = random_ext((n * 13 + 5) % 600);
    unsigned __int128 wide[7] = {};
    for (int i = 0; i < 4; i++) {
      for (int j = 0; j < 4; j++) wide[i + j] += static_cast<unsigned __int128>(a.c[i]) * b.c[j];
    }
    Ext plain;
    for (int k = 0; k < 4; k++) {
      unsigned __int128 v = wide[k] + (k < 3 ? 11 * wide[k + 4] : 0);
      plain.c[k] = static_cast<uint32_t>(v % kPrime);
    }
    if (mul(a, b) != plain) error = "product of " + a.str() + " and " + b.str();
    if (mul(a, b) != mul(b, a)) error = "product does not commute";
    if (mul(mul(a, b), c) != mul(a, mul(b, c))) error = "product does not associate";
    if (mul(a, add(b, c)) != add(mul(a, b), mul(a, c))) error = "product does not distribute";
    if (add(sub(a, b), b) != a) error = "sub then add";
    if (add(a, neg(a)) != ext(0)) error = "negation";
  }
  report("logup_ext_ring_laws", error);

  // Inverses: multiplied back, against Fermat and against the linear system
  error.clear();
  int checked = 0;
  for (int n = 0; n < 400 && error.empty(); n++) {
    const Ext a = random_ext(n);
    if (a.zero()) continue;
    const Ext inv = inverse(a);
    Ext solved;
    if (mul(a, inv) != ext(1)) error = "a * inverse(a) is not 1 for " + a.str();
    else if (fermat_inverse(a) != inv) error = "Fermat inverse differs for " + a.str();
    else if (!system_inverse(a, &solved)) error = "singular product matrix for " + a.str();
    else if (solved != inv) error = "linear-system inverse differs for " + a.str();
    checked++;
  }
  report("logup_ext_inverse (" + std::to_string(checked) + " values)", error);

  // The challenge minus every key, as the inverse table holds it
  error.clear();
  const Ext alpha = ext(1234567, 89, 0, kPrime - 1);
  for (int i = 0; i < kTableEntries && error.empty(); i++) {
    const Ext d = sub(alpha, ext(entry_key(i)));
    if (mul(d, inverse(d)) != ext(1) || fermat_inverse(d) != inverse(d)) error = "entry " + std::to_string(i);
  }
  report("logup_ext_inverse_table", error);

  // The pair of the trace layout's example: carries 3 and 1 at alpha = x
  {
    const Ext x_alpha = ext(0, 1);
    const Ext first = inverse(sub(x_alpha, ext(3888))), second = inverse(sub(x_alpha, ext(1840)));
    const Ext h = add(first, second);
    std::string e;
    if (first != ext(0x03dee6bb, 0x3d63cf78, 0x754cbbc7, 0x45f0050e)) e = "1/(x - 3888) " + first.str();
    if (second != ext(0x44851cf3, 0x061a3a97, 0x34c3a1b4, 0x6928bb80)) e = "1/(x - 1840) " + second.str();
    if (h != ext(0x486403ae, 0x437e0a0f, 0x32105d7a, 0x3718c08d)) e = "h " + h.str();
    const uint32_t mont[4] = {0x1d910939, 0x68042ed1, 0x45326bca, 0x7275dcb3};
    for (int k = 0; k < 4; k++) {
      if (encode_cell(kBabyBear, true, h.c[k]) != mont[k]) e = "Montgomery cell " + std::to_string(k);
    }
    if (entry_key(kCarryBase + 3) != 3888 || entry_key(kCarryBase + 1) != 1840) e = "carry keys";
    report("logup_example_pair", e);
  }
}

// logUp: keys, forms and degree

void logup_keys() {
  using namespace logup;
  std::string error;
  std::vector<uint32_t> keys;
  for (int i = 0; i < kTableEntries; i++) {
    keys.push_back(entry_key(i));
    if (entry_key(i) >= (1u << 17)) error = "key of entry " + std::to_string(i) + " not below 2^17";
  }
  std::sort(keys.begin(), keys.end());
  if (std::adjacent_find(keys.begin(), keys.end()) != keys.end()) error = "two entries share a key";
  if (entry_key(816 + 5) != 816 + 5 * 1024 || entry_key(83) != 6227 || entry_key(797) != 50973 ||
      entry_key(512 + 16 * 5 + 12) != 512 + 92 + 1024 * 8 || keys.back() != 116495) {
    error = "a spot-checked key";
  }
  report("logup_entry_keys", error);

  error.clear();
  if (helper_width(kHashSha256) != 392) error = "SHA-256 helper width " + std::to_string(helper_width(kHashSha256));
  if (lane_forms(kHashSha256).size() != 24) error = "SHA-256 slots";
  for (const SlotForms& slot : lane_forms(kHashSha256)) {
    for (int j = 0; j < kLanes; j++) {
      if (slot.lane[j].key.degree() != 1 || slot.lane[j].selector.degree() != 1) {
        error = "group " + std::to_string(slot.position) + " lane " + std::to_string(j) + " not affine";
      }
    }
  }
  report("logup_sha256_forms_affine", error);

  const Ext alpha = ext(5, 7, 11, 13);
  const int degree = helper_degree(kHashSha256, alpha);
  report("logup_sha256_degree", degree == stated_degree(kHashSha256) && degree == 3
                                    ? ""
                                    : "degree " + std::to_string(degree) + ", stated " +
                                          std::to_string(stated_degree(kHashSha256)));

  const int ripemd_degree = helper_degree(kHashRipemd160, alpha);
  report("logup_ripemd_degree", ripemd_degree == stated_degree(kHashRipemd160) && ripemd_degree == 4
                                    ? ""
                                    : "degree " + std::to_string(ripemd_degree) + ", stated " +
                                          std::to_string(stated_degree(kHashRipemd160)));
  {
    // Seven slots keep one form in every row: carries and the split of C
    std::string e;
    int uniform = 0;
    for (size_t slot = 0; slot < lane_forms(kHashRipemd160).size(); slot++) {
      bool same = true;
      for (int place = 1; place < form_places(kHashRipemd160); place++) {
        for (int j = 0; j < kLanes; j++) {
          const LaneForm& a = lane_forms(kHashRipemd160, 0)[slot].lane[j];
          const LaneForm& b = lane_forms(kHashRipemd160, place)[slot].lane[j];
          if (!(a.key == b.key) || !(a.selector == b.selector)) same = false;
          if (a.key.degree() > 1 || b.key.degree() > 1 || b.selector.degree() > 1) e = "a form above degree 1";
        }
      }
      uniform += same;
    }
    if (uniform != 7) e = std::to_string(uniform) + " uniform slots";
    if (helper_width(kHashRipemd160) != 328) e = "width " + std::to_string(helper_width(kHashRipemd160));
    report("logup_ripemd_forms", e);
  }

  const int keccak_degree = helper_degree(kHashKeccak256, alpha);
  report("logup_keccak_degree", keccak_degree == stated_degree(kHashKeccak256) && keccak_degree == 5 &&
                                        helper_width(kHashKeccak256) == 680
                                    ? ""
                                    : "degree " + std::to_string(keccak_degree) + ", stated " +
                                          std::to_string(stated_degree(kHashKeccak256)));

  // A key that needs a control-cell product raises the pair constraint to 5
  {
    const Poly h = Poly::var(kHelperVar);
    const Poly own = Poly::var(27 * 8), final_row = Poly::var(kCtlGroup * 8 + kCtlFinal);
    const Poly key = Poly::constant(768) + final_row * own;
    const Poly d = Poly::constant(alpha) - key;
    const Poly c = h * d * d - Poly::var(kCtlGroup * 8) * d - Poly::var(kCtlGroup * 8) * d;
    report("logup_degree_of_product_key", key.degree() == 2 && c.degree() == 5
                                              ? ""
                                              : "degrees " + std::to_string(key.degree()) + " and " +
                                                    std::to_string(c.degree()));
  }
}

// logUp: good passes and forged helper traces

// A trace pass in one memory and the logUp pass of the same batch in another
struct LogupBench {
  Bench bench;
  Batch batch;
  Batch pass;  // the same batch with the logUp pass's own regions
  logup::Ext alpha;
  bool montgomery;
  Memory helpers;

  LogupBench(uint64_t seed, const BatchSpec& spec, const logup::Ext& challenge, bool pass_montgomery)
      : bench(seed), alpha(challenge), montgomery(pass_montgomery) {
    bench.model.keccak_build = spec.hash == kHashKeccak256 || spec.hash == kHashSha3_256;
    bench.model.ripemd_build = spec.hash == kHashRipemd160;
    post(bench.memory, bench.rings, bench.stimulus.build(spec));
    bench.model.next(bench.rings, &batch);
    write_image(batch, bench.memory);
    pass = batch;
    pass.config.trace_base = 0x200000000000ull;
    pass.config.result_base = 0x300000000000ull;
    pass.config.mult_base = 0x380000000000ull;
    logup::write_image(pass, alpha, montgomery, helpers);
  }

  logup::HelperInput input() const {
    logup::HelperInput in;
    in.memory = &helpers;
    in.helper_base = pass.config.trace_base;
    in.side_base = pass.config.mult_base;
    in.montgomery = montgomery;
    in.alpha = alpha;
    return in;
  }
  CheckReport check() const { return logup::check(check_input(batch, bench.memory), input()); }

  uint64_t helper_addr(uint64_t r, unsigned cell) const {
    return pass.config.trace_base + 4ull * (logup::helper_width(pass.config.hash) * r + cell);
  }
  uint32_t value(uint64_t addr) const {
    uint64_t v = 0;
    decode_cell(kBabyBear, montgomery, helpers.word(addr), &v);
    return static_cast<uint32_t>(v);
  }
  void set_value(uint64_t addr, uint32_t v) {
    helpers.set_word(addr, static_cast<uint32_t>(encode_cell(kBabyBear, montgomery, v % logup::kPrime)));
  }
};

std::string run_logup_good(uint64_t seed, const BatchSpec& spec, const logup::Ext& alpha, bool montgomery) {
  LogupBench t(seed, spec, alpha, montgomery);
  if (t.batch.status != kStatusOk) return t.batch.describe();
  const CheckReport trace = check_trace(check_input(t.batch, t.bench.memory));
  if (!trace.ok) return "trace checker: " + trace.message();
  const std::string image = logup::compare_image(t.pass, alpha, montgomery, t.helpers);
  if (!image.empty()) return "image: " + image;
  const CheckReport r = t.check();
  if (!r.ok) return "logUp checker: " + r.message();

  // The materialized pass against the streamed one, and its total against the
  // last row's Z
  const logup::Pass pass = logup::expected_pass(t.pass, alpha, montgomery);
  if (pass.width != logup::helper_width(t.batch.config.hash)) return "pass width";
  if (pass.helper.size() != 4ull * pass.width * t.batch.config.height) return "helper image size";
  if (pass.side.size() != logup::kSideBytes) return "table side size";
  std::vector<uint8_t> seen(pass.helper.size());
  t.helpers.read(t.pass.config.trace_base, seen.data(), seen.size());
  if (seen != pass.helper) return "materialized helper rows differ";
  const uint64_t last = t.batch.config.height - 1;
  logup::Ext z;
  for (int k = 0; k < 4; k++) z.c[k] = t.value(t.helper_addr(last, pass.width - 8 + k));
  if (z != pass.total) return "last Z " + z.str() + " total " + pass.total.str();
  if (pass.results.size() != t.batch.result_count()) return "result slots";
  return "";
}

// Keys and selectors evaluated on the model's rows against the lookups the
// model recorded for each lane, rows before row 0 wrapping to the last row
std::string logup_forms_against_lookups(uint64_t seed, const BatchSpec& spec) {
  using namespace logup;
  Bench bench(seed);
  bench.model.keccak_build = spec.hash == kHashKeccak256 || spec.hash == kHashSha3_256;
  bench.model.ripemd_build = spec.hash == kHashRipemd160;
  post(bench.memory, bench.rings, bench.stimulus.build(spec));
  Batch batch;
  bench.model.next(bench.rings, &batch);
  if (batch.status != kStatusOk) return batch.describe();
  const int block = static_cast<int>(batch.config.block_rows());
  std::vector<Row> rows(batch.config.height, Row{});
  std::vector<LaneIndex> lanes(batch.config.height);
  for (LaneIndex& l : lanes) l.fill(-1);
  uint64_t r = 0;
  for (const Block& b : batch.blocks) {
    block_rows(b, &rows[r], nullptr, &lanes[r]);
    r += block;
  }
  for (const KecBlock& b : batch.keccak_blocks) {
    keccak_block_rows(b, &rows[r], nullptr, &lanes[r]);
    r += block;
  }
  for (const RmdBlock& b : batch.ripemd_blocks) {
    ripemd_block_rows(b, &rows[r], nullptr, nullptr, &lanes[r]);
    r += block;
  }

  const int64_t height = batch.config.height;
  uint64_t lookups = 0;
  for (int64_t row = 0; row < height; row++) {
    auto value = [&](int v) {
      const int back = v >= 0 ? v / kCells : -1;
      return uint32_t{rows[((row - back) % height + height) % height][v - kCells * back]};
    };
    const int place = static_cast<int>(row % form_places(spec.hash));
    const bool first = rows[row][kCtlGroup * kLanes + 4] != 0;
    for (const SlotForms& slot : lane_forms(spec.hash, place, first)) {
      for (int j = 0; j < kLanes; j++) {
        const int index = lanes[row][slot.position * kLanes + j];
        const std::string where =
            "row " + std::to_string(row) + " group " + std::to_string(slot.position) + " lane " + std::to_string(j);
        const Ext s = slot.lane[j].selector.eval(value);
        if (s != ext(index >= 0 ? 1 : 0)) return where + ": selector " + s.str();
        if (index < 0) continue;
        lookups++;
        const Ext key = slot.lane[j].key.eval(value);
        if (key != ext(entry_key(index))) return where + ": key " + key.str() + " for entry " + std::to_string(index);
      }
    }
  }
  uint64_t counted = 0;
  for (uint64_t c : batch.counts) counted += c;
  if (lookups != counted) return "lookups " + std::to_string(lookups) + ", counted " + std::to_string(counted);
  return "";
}

// logUp batches through the ring: the logUp bit, the challenge at offset 1,
// entries from offset 2 and reasons 13 to 18 ranked against the others

// A logUp batch of the given entries, edited after it is built. An edit of
// the configuration writes the batch-start again.
RingCase logup_case(const std::string& name, std::vector<EntrySpec> entries,
                    std::function<void(BatchConfig&, std::vector<Desc>&)> edit, uint8_t status, uint8_t reason,
                    uint16_t offset, uint32_t entries_field, bool logup_build = true) {
  RingCase c;
  c.name = name;
  c.build = [entries, edit](Stimulus& s, Bench&) {
    BatchSpec spec;
    spec.entries = entries;
    const std::vector<Desc> trace = s.build(spec);
    LogupSpec pass;
    pass.challenge = {7, 0, 0, 1};
    BatchConfig config;
    std::vector<Desc> d = s.logup(trace, pass, &config);
    edit(config, d);
    return d;
  };
  c.status = status;
  c.reason = reason;
  c.offset = offset;
  c.entries = entries_field;
  c.logup_build = logup_build;
  return c;
}

// The search after the case stops at a misplaced batch-start or batch-end,
// so the good batch need not run next
RingCase search_stops(RingCase c) {
  c.next_good = false;
  return c;
}

void logup_ring_cases() {
  auto none = [](BatchConfig&, std::vector<Desc>&) {};
  auto start = [](std::function<void(BatchConfig&)> edit) {
    return [edit](BatchConfig& c, std::vector<Desc>& d) {
      edit(c);
      d[0] = desc_start(c);
    };
  };
  auto at = [](size_t index, std::function<void(Desc&)> edit) {
    return [index, edit](BatchConfig&, std::vector<Desc>& d) { edit(d[index]); };
  };
  // Drops the challenge, so offset 1 holds what follows it
  auto drop_challenge = [](BatchConfig& c, std::vector<Desc>& d) {
    d.erase(d.begin() + 1);
    c.count -= 1;
    d[0] = desc_start(c);
  };
  auto coefficient = [](int word, uint32_t value) { return [word, value](Desc& w) { w[word] = value; }; };
  const uint32_t p = logup::kPrime;
  const std::vector<EntrySpec> two = {message(5), message(70)};

  std::vector<RingCase> cases = {
      logup_case("logup_ring_good", two, none, kStatusOk, 0, 0, 2),
      logup_case("logup_ring_empty", {}, none, kStatusOk, 0, 0, 0),
      logup_case("logup_ring_not_built", two, none, kStatusMalformed, kMalLogupBuild, 0, 2, false),
      logup_case("logup_ring_koalabear_not_built", two, start([](BatchConfig& c) { c.field = kKoalaBear; }),
                 kStatusMalformed, kMalLogupBuild, 0, 2, false),
      logup_case("logup_ring_koalabear", two, start([](BatchConfig& c) { c.field = kKoalaBear; }), kStatusMalformed,
                 kMalLogupField, 0, 2),
      logup_case("logup_ring_goldilocks_mont", two, start([](BatchConfig& c) {
                   c.field = kGoldilocks;
                   c.montgomery = true;
                 }),
                 kStatusMalformed, kMalFieldEncoding, 0, 2, false),
      logup_case("logup_ring_column_major", two, start([](BatchConfig& c) {
                   c.layout = kColMajor;
                   c.stride = 64 * 1024;
                 }),
                 kStatusMalformed, kMalLogupLayout, 0, 2),
      logup_case("logup_ring_column_major_stride", two, start([](BatchConfig& c) {
                   c.layout = kColMajor;
                   c.stride = 64;
                 }),
                 kStatusMalformed, kMalStride, 0, 2),
      logup_case("logup_ring_reserved_start", two, at(0, [](Desc& w) { w[0] |= 1u << 11; }), kStatusMalformed,
                 kMalReserved, 0, 2, false),
      logup_case("logup_ring_count_one", two, start([](BatchConfig& c) { c.count = 1; }), kStatusMalformed,
                 kMalCount, 0, 0),
      logup_case("logup_ring_message_at_1", two, drop_challenge, kStatusMalformed, kMalChallengePlace, 1, 1),
      logup_case("logup_ring_message_at_1_reserved", two,
                 [&](BatchConfig& c, std::vector<Desc>& d) {
                   drop_challenge(c, d);
                   d[1][7] = 1;
                 },
                 kStatusMalformed, kMalReserved, 1, 1),
      logup_case("logup_ring_end_at_1_count_2", {},
                 [&](BatchConfig& c, std::vector<Desc>& d) { drop_challenge(c, d); }, kStatusMalformed,
                 kMalChallengePlace, 1, 0),
      search_stops(logup_case("logup_ring_end_at_1_count_3", {message(5)},
                              [](BatchConfig&, std::vector<Desc>& d) { d[1] = desc_end(false); }, kStatusMalformed,
                              kMalCount, 1, 1)),
      logup_case("logup_ring_challenge_at_1_count_2", {},
                 [](BatchConfig& c, std::vector<Desc>& d) {
                   d.resize(2);
                   c.count = 2;
                   d[0] = desc_start(c);
                 },
                 kStatusMalformed, kMalCount, 1, 0),
      logup_case("logup_ring_second_challenge", two, at(2, [](Desc& w) { w = desc_challenge({1, 2, 3, 4}); }),
                 kStatusMalformed, kMalChallengePlace, 2, 2),
      logup_case("logup_ring_second_challenge_reserved", two,
                 at(3, [](Desc& w) {
                   w = desc_challenge({1, 2, 3, 4});
                   w[6] = 1;
                 }),
                 kStatusMalformed, kMalReserved, 3, 2),
      logup_case("logup_ring_challenge_range", two, at(1, coefficient(3, p)), kStatusMalformed, kMalChallengeRange, 1,
                 2),
      logup_case("logup_ring_challenge_range_alpha0", two, at(1, coefficient(1, 0xffffffff)), kStatusMalformed,
                 kMalChallengeRange, 1, 2),
      logup_case("logup_ring_challenge_range_reserved", two,
                 at(1, [p](Desc& w) {
                   w[2] = p;
                   w[0] |= 1u << 9;
                 }),
                 kStatusMalformed, kMalReserved, 1, 2),
      logup_case("logup_ring_challenge_base", two, at(1, [](Desc& w) { w = desc_challenge({5, 0, 0, 0}); }),
                 kStatusMalformed, kMalChallengeBase, 1, 2),
      logup_case("logup_ring_challenge_base_range", two, at(1, [p](Desc& w) { w = desc_challenge({p, 0, 0, 0}); }),
                 kStatusMalformed, kMalChallengeRange, 1, 2),
      logup_case("logup_ring_challenge_top", two, at(1, [p](Desc& w) { w = desc_challenge({p - 1, 0, 0, p - 1}); }),
                 kStatusOk, 0, 0, 2),
      logup_case("logup_ring_type_6", two, at(2, [](Desc& w) { w[0] = (w[0] & ~15u) | 6; }), kStatusMalformed,
                 kMalType, 2, 2),
      search_stops(logup_case("logup_ring_inner_logup_start", two,
                              at(3, [](Desc& w) {
                                w = Desc{};
                                w[0] = kDescStart | 1u << 10 | 4u << 16;
                                w[1] = 128;
                              }),
                              kStatusMalformed, kMalCount, 3, 2)),
      logup_case("logup_ring_chain_in_results", {message(5), continuation(1)},
                 [](BatchConfig& c, std::vector<Desc>& d) {
                   d[3][6] = static_cast<uint32_t>(c.result_base + 32);
                   d[3][7] = static_cast<uint32_t>(c.result_base >> 32);
                 },
                 kStatusMalformed, kMalChainRegion, 3, 2),
      logup_case("logup_ring_chain_past_results", {message(5), continuation(1)},
                 [](BatchConfig& c, std::vector<Desc>& d) {
                   d[3][6] = static_cast<uint32_t>(c.result_base + 64);
                   d[3][7] = static_cast<uint32_t>(c.result_base >> 32);
                 },
                 kStatusOk, 0, 0, 2),
      logup_case("logup_ring_overflow", {message(5), message(0), message(0)},
                 start([](BatchConfig& c) { c.height = 130; }), kStatusOverflow, 0, 4, 3),
      logup_case("logup_ring_exact_fill", {message(5), message(0)}, start([](BatchConfig& c) { c.height = 130; }),
                 kStatusOk, 0, 0, 2),
  };

  // A stray challenge in an ordinary batch, on either build
  for (bool built : {false, true}) {
    const std::string suffix = built ? "" : "_default_build";
    RingCase stray;
    stray.name = "logup_ring_stray_challenge" + suffix;
    stray.build = [](Stimulus& s, Bench&) {
      BatchSpec spec;
      spec.entries = {message(5), message(9)};
      std::vector<Desc> d = s.build(spec);
      d[2] = desc_challenge({1, 2, 3, 4});
      return d;
    };
    stray.status = kStatusMalformed;
    stray.reason = kMalChallengePlace;
    stray.offset = 2;
    stray.entries = 2;
    stray.logup_build = built;
    cases.push_back(stray);
    RingCase last = stray;
    last.name = "logup_ring_challenge_for_end" + suffix;
    last.build = [](Stimulus& s, Bench&) {
      BatchSpec spec;
      spec.entries = {message(5)};
      std::vector<Desc> d = s.build(spec);
      d[2] = desc_challenge({1, 2, 3, 4});
      return d;
    };
    last.reason = kMalCount;
    last.entries = 1;
    cases.push_back(last);
  }

  // Read errors on the challenge and on entry 0, in the check pass and in
  // the run pass's second read. The run pass reads no challenge, so a fault
  // on a second read of it never fires.
  for (int skip : {0, 1}) {
    for (uint32_t offset : {1u, 2u}) {
      const bool unread = skip && offset == 1;
      RingCase c = logup_case("", two, none, unread ? kStatusOk : kStatusReadError, 0,
                              static_cast<uint16_t>(unread ? 0 : offset), 2);
      c.name = std::string("logup_ring_read_error_") + (offset == 1 ? "challenge" : "entry") +
               (skip ? "_run" : "_check");
      auto inner = c.build;
      c.build = [inner, skip, offset](Stimulus& s, Bench& b) {
        b.memory.read_faults[b.rings.desc_addr(b.rings.dring_tail + offset)] = {2, 1, skip};
        return inner(s, b);
      };
      cases.push_back(c);
    }
  }
  for (const RingCase& c : cases) report(c.name, run_ring_case(c));
}

// A trace pass and its logUp pass parsed from the ring: the same entries and
// counts, the logUp regions, and the model's logUp image accepted by the
// checker against the trace pass's image
std::string logup_parsed_pass(uint64_t seed, const BatchSpec& spec, const LogupSpec& pass_spec) {
  Bench bench(seed);
  bench.model.keccak_build = true;
  bench.model.ripemd_build = true;
  bench.model.logup_build = true;
  const std::vector<Desc> trace = bench.stimulus.build(spec);
  const std::vector<Desc> pass = bench.stimulus.logup(trace, pass_spec);
  post(bench.memory, bench.rings, trace);
  post(bench.memory, bench.rings, pass);
  Batch t, l;
  if (!bench.model.next(bench.rings, &t) || !bench.model.next(bench.rings, &l)) return "no batch";
  if (t.status != kStatusOk || l.status != kStatusOk) return t.describe() + "; " + l.describe();
  if (!l.config.logup || l.config.challenge != pass_spec.challenge) return "challenge not parsed";
  if (l.entries.size() != t.entries.size() || l.record[3] != t.entries.size()) return "entry count";
  for (size_t m = 0; m < t.entries.size(); m++) {
    if (l.entries[m].addr != t.entries[m].addr || l.entries[m].length != t.entries[m].length) return "entry order";
  }
  if (l.counts != t.counts) return "counts differ between the passes";
  if (l.record[2] != t.record[2]) return "real rows differ between the passes";
  const std::vector<Region> regions = l.regions();
  if (regions.size() != 4 || regions[0].bytes != 4ull * logup::helper_width(spec.hash) * l.config.height ||
      regions[1].bytes != 32 * t.entries.size() || regions[2].bytes != logup::kSideBytes) {
    return "regions of the logUp pass";
  }
  write_image(t, bench.memory);
  const Challenge& a = l.config.challenge;
  const logup::Ext alpha = logup::ext(a[0], a[1], a[2], a[3]);
  logup::write_image(l, alpha, l.config.montgomery, bench.memory);
  logup::HelperInput in;
  in.memory = &bench.memory;
  in.helper_base = l.config.trace_base;
  in.side_base = l.config.mult_base;
  in.montgomery = l.config.montgomery;
  in.alpha = alpha;
  const CheckReport r = logup::check(check_input(t, bench.memory), in);
  if (!r.ok) return "logUp checker: " + r.message();
  if (r.recount != l.counts) return "recount";
  const std::string trace_image = compare_image(t, bench.memory);
  if (!trace_image.empty()) return "trace pass image overwritten: " + trace_image;
  return "";
}

// The inverse table's tag over a run of logUp batches: a build on the first,
// on every change of challenge or encoding and after a failed run pass, and
// none after a batch that failed its check pass
void logup_table_tag() {
  Bench bench(81);
  bench.model.logup_build = true;
  BatchSpec spec;
  spec.entries = {message(20)};
  const std::vector<Desc> trace = bench.stimulus.build(spec);
  struct Step {
    Challenge challenge;
    bool montgomery;
    bool malformed;
    bool read_error;
    bool builds;
  };
  const Step steps[] = {
      {{1, 2, 3, 4}, false, false, false, true},  {{1, 2, 3, 4}, false, false, false, false},
      {{1, 2, 3, 4}, true, false, false, true},   {{1, 2, 3, 4}, false, false, false, true},
      {{2, 2, 3, 4}, false, false, false, true},  {{9, 9, 9, 9}, false, true, false, false},
      {{2, 2, 3, 4}, false, false, false, false}, {{3, 2, 3, 4}, false, false, true, true},
      {{3, 2, 3, 4}, false, false, false, true},  {{3, 2, 3, 4}, false, false, false, false},
  };
  std::string error;
  for (size_t k = 0; k < sizeof steps / sizeof steps[0] && error.empty(); k++) {
    const Step& step = steps[k];
    LogupSpec pass;
    pass.challenge = step.challenge;
    pass.montgomery = step.montgomery;
    std::vector<Desc> d = bench.stimulus.logup(trace, pass);
    if (step.malformed) d[2][6] = 1;
    if (step.read_error) {
      const uint64_t addr = uint64_t{d[2][4]} | uint64_t{d[2][5] & 0xffff} << 32;
      bench.memory.read_faults[addr & ~uint64_t{31}] = {2, 1};
    }
    post(bench.memory, bench.rings, d);
    Batch b;
    if (!bench.model.next(bench.rings, &b)) {
      error = "no batch at step " + std::to_string(k);
    } else if (b.builds != step.builds) {
      error = "step " + std::to_string(k) + ": builds " + std::to_string(b.builds) + ", " + b.describe();
    }
  }
  report("logup_table_tag", error);
}

void logup_passes() {
  using namespace logup;
  const Ext alpha = ext(0x12345678, 0x0abcdef0, 3, 0x77ffffff);
  {
    BatchSpec spec;
    spec.entries = {message(0), message(55), message(200), continuation(2)};
    report("logup_forms_against_lookups", logup_forms_against_lookups(60, spec));
    spec.hash = kHashRipemd160;
    report("logup_ripemd_forms_against_lookups", logup_forms_against_lookups(67, spec));
    spec.extra_rows = 0;
    report("logup_ripemd_forms_exact_fill", logup_forms_against_lookups(68, spec));
  }
  {
    BatchSpec kec;
    kec.hash = kHashKeccak256;
    kec.entries = {message(0), message(135), message(136), message(300)};
    report("logup_keccak_forms_against_lookups", logup_forms_against_lookups(69, kec));
    report("logup_keccak", run_logup_good(94, kec, alpha, false));
    kec.hash = kHashSha3_256;
    kec.montgomery = true;
    kec.extra_rows = 0;
    report("logup_sha3_mont_exact_fill", run_logup_good(95, kec, ext(1, 1, 0, 0), true));
  }
  {
    BatchSpec rmd;
    rmd.hash = kHashRipemd160;
    rmd.entries = {message(0), message(55), message(56), message(64), continuation(2), message(300)};
    report("logup_ripemd", run_logup_good(90, rmd, alpha, false));
    rmd.montgomery = true;
    report("logup_ripemd_mont", run_logup_good(91, rmd, ext(5, 0, 0, 3), true));
    rmd.extra_rows = 0;
    report("logup_ripemd_exact_fill", run_logup_good(92, rmd, ext(8, 1, 2, 3), false));
  }
  report("logup_lengths", run_logup_good(61, lengths_spec({0, 55, 56, 63, 64, 119, 120, 1000}, kRowMajor, kBabyBear,
                                                          false), alpha, false));
  report("logup_lengths_mont", run_logup_good(62, lengths_spec({0, 55, 56, 63, 64, 119, 120, 1000}, kRowMajor,
                                                               kBabyBear, true), alpha, true));
  BatchSpec mixed;
  mixed.entries = {message(100), continuation(3), message(0), continuation(1), message(64)};
  report("logup_continuations", run_logup_good(63, mixed, ext(1, 2, 3, 4), true));
  BatchSpec exact;
  exact.entries = {message(55), message(56), message(200)};
  exact.extra_rows = 0;
  report("logup_exact_fill", run_logup_good(64, exact, ext(0, 0, 0, 1), false));
  BatchSpec empty;
  empty.height = 64;
  report("logup_empty_batch", run_logup_good(65, empty, ext(kPrime - 1, kPrime - 1, kPrime - 1, kPrime - 1), false));
  {
    // Trace pass column-major and canonical, logUp pass in Montgomery form
    BatchSpec col = lengths_spec({55, 300}, kColMajor, kBabyBear, false);
    report("logup_col_trace_mont_pass", run_logup_good(66, col, ext(9, 0, 1, 0), true));
  }
  for (uint64_t seed = 1101; seed <= 1104; seed++) {
    Memory scratch;
    Stimulus s(scratch, seed);
    const Ext a = ext(s.random(0, kPrime - 1), s.random(0, kPrime - 1), s.random(0, kPrime - 1), s.random(1, 9));
    report("logup_random_" + std::to_string(seed),
           run_logup_good(seed, s.random_spec(1, 20, 1024, kRowMajor, kBabyBear, seed % 2, 0.2), a, seed % 2));
  }
}

// Applies a change, expects the checker to name the rule, then undoes it
std::string expect_rule(LogupBench& t, const std::string& rule, int64_t row, const std::function<void()>& change,
                        const std::function<void()>& undo) {
  change();
  const CheckReport r = t.check();
  const std::string image = logup::compare_image(t.pass, t.alpha, t.montgomery, t.helpers);
  undo();
  if (r.ok) return "checker accepted it";
  if (r.rule != rule) return "rejected by " + r.message() + ", expected " + rule;
  if (row >= -1 && r.row != row) return "rejected at row " + std::to_string(r.row) + ": " + r.message();
  if (image.empty()) return "image compare accepted it";
  return "";
}

void logup_forgeries() {
  using namespace logup;
  BatchSpec spec;
  spec.entries = {message(55), message(120)};
  spec.extra_rows = 20;
  for (int mont = 0; mont < 2; mont++) {
    const std::string suffix = mont ? "_mont" : "";
    LogupBench t(70 + mont, spec, ext(77, 0, 5, 1), mont);
    const CheckReport base = t.check();
    report("logup_forge_baseline" + suffix, base.ok ? "" : base.message());
    if (!base.ok) continue;
    const unsigned width = helper_width(kHashSha256);
    const uint64_t height = t.batch.config.height, real = t.batch.real_rows();

    auto bump = [&](uint64_t addr, uint32_t by) {
      const uint32_t old = t.helpers.word(addr);
      return std::make_pair([&t, addr, by] { t.set_value(addr, t.value(addr) + by); },
                            [&t, addr, old] { t.helpers.set_word(addr, old); });
    };
    auto run = [&](const std::string& name, const std::string& rule, int64_t row, uint64_t addr, uint32_t by) {
      auto change = bump(addr, by);
      report(name + suffix, expect_rule(t, rule, row, change.first, change.second));
    };

    // One wrong h in a round row, in a finalization row's carry slot, and in
    // the x^3 coefficient of an unused lane pair
    run("logup_forge_wrong_h", "pair equation", 70, t.helper_addr(70, 16 * 3 + 4 * 1 + 2), 1);
    run("logup_forge_wrong_h_final", "pair equation", 64, t.helper_addr(64, 16 * 13 + 4 * 3), 1);
    run("logup_forge_wrong_h_unused_slot", "pair equation", 129, t.helper_addr(129, 16 * 5 + 3), 1);

    // Z step off by one, and Z of a padding row
    run("logup_forge_z_step", "Z step", 100, t.helper_addr(100, width - 8), 1);
    run("logup_forge_z_padding", "padding row Z", static_cast<int64_t>(height - 1), t.helper_addr(height - 1, width - 7),
        1);
    run("logup_forge_z_zero_cell", "Z group zero cells", 3, t.helper_addr(3, width - 2), 1);
    run("logup_forge_padding_helper", "padding row helper zero", static_cast<int64_t>(real),
        t.helper_addr(real, 16 * 7), 1);

    // Two slots of one row swapped
    {
      const uint64_t r = 80, a = t.helper_addr(r, 16 * 2), b = t.helper_addr(r, 16 * 9);
      std::vector<uint8_t> first(64), second(64);
      t.helpers.read(a, first.data(), 64);
      t.helpers.read(b, second.data(), 64);
      report("logup_forge_slots_swapped" + suffix,
             expect_rule(
                 t, "pair equation", static_cast<int64_t>(r),
                 [&] {
                   t.helpers.write(a, second.data(), 64);
                   t.helpers.write(b, first.data(), 64);
                 },
                 [&] {
                   t.helpers.write(a, first.data(), 64);
                   t.helpers.write(b, second.data(), 64);
                 }));
    }

    // Table side: t_i off by one, S_i off by one
    run("logup_forge_side_entry", "table side entry", -1, t.pass.config.mult_base + 32 * 300 + 4, 1);
    run("logup_forge_side_sum", "table side running sum", -1, t.pass.config.mult_base + 32 * 500 + 16, 1);

    // A count off by one with a table side that agrees with it: only the
    // logUp identity sees it
    {
      Batch forged = t.pass;
      forged.counts[kCarryBase]++;
      std::vector<uint8_t> old_side(kSideBytes);
      t.helpers.read(t.pass.config.mult_base, old_side.data(), old_side.size());
      const Pass pass = expected_pass(forged, t.alpha, t.montgomery);
      t.helpers.write(t.pass.config.mult_base, pass.side.data(), pass.side.size());
      HelperInput in = t.input();
      in.counts = &forged.counts;
      const CheckReport r = check(check_input(t.batch, t.bench.memory), in);
      t.helpers.write(t.pass.config.mult_base, old_side.data(), old_side.size());
      report("logup_forge_count_with_side" + suffix,
             r.ok ? "checker accepted it" : r.rule == "logUp totals" ? "" : r.message());
    }

    // The trace pass's table off by one: the trace checker's recount rejects it
    {
      const uint64_t addr = t.batch.config.mult_base + 4 * 100;
      const uint32_t old = t.bench.memory.word(addr);
      const CheckReport r = [&] {
        t.bench.memory.set_word(addr, old + 1);
        const CheckReport out = t.check();
        t.bench.memory.set_word(addr, old);
        return out;
      }();
      report("logup_forge_trace_table" + suffix,
             r.ok ? "checker accepted it" : r.rule == "table entry against recount" ? "" : r.message());
    }

    // A helper cell that is not a canonical field element
    {
      const uint64_t addr = t.helper_addr(10, 16 * 4);
      const uint32_t old = t.helpers.word(addr);
      report("logup_forge_noncanonical" + suffix,
             expect_rule(
                 t, "helper cell encoding", 10, [&] { t.helpers.set_word(addr, old + kPrime); },
                 [&] { t.helpers.set_word(addr, old); }));
    }

    const CheckReport after = t.check();
    report("logup_forge_restored" + suffix, after.ok ? "" : after.message());
  }
}

// Forged helper rows of a RIPEMD-160 pass, where most keys depend on the
// row's place in its block and some on the row before
void logup_ripemd_forgeries() {
  using namespace logup;
  BatchSpec spec;
  spec.hash = kHashRipemd160;
  spec.entries = {message(55), continuation(1)};
  spec.extra_rows = 10;
  LogupBench t(93, spec, ext(3, 0, 9, 0), true);
  const CheckReport base = t.check();
  report("logup_ripemd_forge_baseline", base.ok ? "" : base.message());
  if (!base.ok) return;
  const unsigned width = helper_width(kHashRipemd160);
  auto run = [&](const std::string& name, const std::string& rule, int64_t row, uint64_t addr) {
    const uint32_t old = t.helpers.word(addr);
    report(name, expect_rule(
                     t, rule, row, [&] { t.set_value(addr, t.value(addr) + 1); },
                     [&] { t.helpers.set_word(addr, old); }));
  };
  run("logup_ripemd_forge_wrong_h", "pair equation", 5, t.helper_addr(5, 16 * 6 + 4 * 2 + 1));
  run("logup_ripemd_forge_wrong_h_row0", "pair equation", 41, t.helper_addr(41, 16 * 0 + 4 * 3));
  run("logup_ripemd_forge_wrong_h_feed_forward", "pair equation", 40, t.helper_addr(40, 16 * 2 + 4 * 1 + 3));
  run("logup_ripemd_forge_z_step", "Z step", 30, t.helper_addr(30, width - 8 + 2));
  run("logup_ripemd_forge_z_padding", "padding row Z", 82, t.helper_addr(82, width - 8));

  // The slots of the two lines' function groups swapped in one row
  const uint64_t r = 12, a = t.helper_addr(r, 16 * 0), b = t.helper_addr(r, 16 * 5);
  std::vector<uint8_t> first(64), second(64);
  t.helpers.read(a, first.data(), 64);
  t.helpers.read(b, second.data(), 64);
  report("logup_ripemd_forge_slots_swapped",
         expect_rule(
             t, "pair equation", static_cast<int64_t>(r),
             [&] {
               t.helpers.write(a, second.data(), 64);
               t.helpers.write(b, first.data(), 64);
             },
             [&] {
               t.helpers.write(a, first.data(), 64);
               t.helpers.write(b, second.data(), 64);
             }));
  const CheckReport after = t.check();
  report("logup_ripemd_forge_restored", after.ok ? "" : after.message());
}

// Forged helper rows of a Keccak pass: an absorb row of a later block, a
// rho split whose hi cells sit in the next row, and the Z chain
void logup_keccak_forgeries() {
  using namespace logup;
  BatchSpec spec;
  spec.hash = kHashKeccak256;
  spec.entries = {message(140)};
  spec.extra_rows = 3;
  LogupBench t(96, spec, ext(0, 2, 0, 7), false);
  const CheckReport base = t.check();
  report("logup_keccak_forge_baseline", base.ok ? "" : base.message());
  if (!base.ok) return;
  const unsigned width = helper_width(kHashKeccak256);
  auto run = [&](const std::string& name, const std::string& rule, int64_t row, uint64_t addr) {
    const uint32_t old = t.helpers.word(addr);
    report(name, expect_rule(
                     t, rule, row, [&] { t.set_value(addr, t.value(addr) + 1); },
                     [&] { t.helpers.set_word(addr, old); }));
  };
  run("logup_keccak_forge_absorb_later_block", "pair equation", 170, t.helper_addr(170, 16 * 2 + 4));
  run("logup_keccak_forge_round_row", "pair equation", 200, t.helper_addr(200, 16 * 30 + 4 * 3 + 2));
  run("logup_keccak_forge_z_step", "Z step", 250, t.helper_addr(250, width - 8 + 3));
  run("logup_keccak_forge_z_padding", "padding row Z", 341, t.helper_addr(341, width - 8 + 1));
  const CheckReport after = t.check();
  report("logup_keccak_forge_restored", after.ok ? "" : after.message());
}

// The pair constraints as whole polynomials in the cells: zero on the model's
// rows, nonzero where one helper coefficient is off
void logup_polynomials() {
  using namespace logup;
  BatchSpec spec;
  spec.entries = {message(64)};
  spec.extra_rows = 5;
  const Ext alpha = ext(3, 1, 4, 1);
  LogupBench t(80, spec, alpha, false);
  const unsigned width = helper_width(kHashSha256);
  std::string error;
  int evaluated = 0;
  for (uint64_t r : {uint64_t{0}, uint64_t{17}, uint64_t{64}, uint64_t{65 + 40}, uint64_t{129}, uint64_t{130}}) {
    std::vector<uint32_t> cells(kCells);
    for (int c = 0; c < kCells; c++) {
      uint64_t v = 0;
      decode_cell(kBabyBear, false, t.bench.memory.word(t.batch.config.geometry().cell_addr(r, c)), &v);
      cells[c] = static_cast<uint32_t>(v);
    }
    std::vector<uint32_t> helper(width);
    for (unsigned c = 0; c < width; c++) helper[c] = t.value(t.helper_addr(r, c));
    auto value = [&](int v) { return v >= kHelperVar ? helper[v - kHelperVar] : cells[v]; };
    for (int slot = 0; slot < 24 && error.empty(); slot++) {
      for (int pair = 0; pair < 4; pair++) {
        const Poly c = pair_constraint(kHashSha256, slot, pair, alpha);
        if (!c.eval(value).zero()) error = "row " + std::to_string(r) + " slot " + std::to_string(slot) + " nonzero";
        const unsigned cell = 16 * slot + 4 * pair + static_cast<unsigned>(r % 4);
        helper[cell] = base_add(helper[cell], 1);
        if (c.eval(value).zero()) error = "row " + std::to_string(r) + " slot " + std::to_string(slot) + " forged zero";
        helper[cell] = base_sub(helper[cell], 1);
        evaluated++;
      }
    }
  }
  report("logup_pair_polynomials (" + std::to_string(evaluated) + " pairs)", error);
}

}  // namespace

int main(int argc, char** argv) {
  // An argument names the one part to run, for a quick loop on that part
  const std::string only = argc > 1 ? argv[1] : "";
  if (only.empty() || only == "sha256") {
    good_batches();
    ring_cases();
    corruptions();
  }
  if (only.empty() || only == "keccak") {
    keccak_digests();
    keccak_blocks();
    keccak_batches();
    keccak_corruptions();
  }
  if (only.empty() || only == "ripemd") {
    ripemd_digests();
    ripemd_steps();
    ripemd_batches();
    ripemd_ring_cases();
    ripemd_corruptions();
  }
  if (only.empty() || only == "logup") {
    logup_ring_cases();
    logup_table_tag();
    {
      BatchSpec spec;
      spec.entries = {message(0), message(55), continuation(2), message(300)};
      LogupSpec pass;
      pass.challenge = {0x12345678, 0x0badf00d, 0, 0x00c0ffee};
      report("logup_parsed_pass", logup_parsed_pass(71, spec, pass));
      spec.layout = kColMajor;
      spec.montgomery = true;
      pass.montgomery = false;
      pass.same_results = true;
      report("logup_parsed_pass_col_trace", logup_parsed_pass(72, spec, pass));
      BatchSpec kec;
      kec.hash = kHashSha3_256;
      kec.entries = {message(135), message(136)};
      pass.montgomery = true;
      report("logup_parsed_pass_sha3", logup_parsed_pass(73, kec, pass));
      BatchSpec rmd;
      rmd.hash = kHashRipemd160;
      rmd.entries = {message(64), continuation(1)};
      report("logup_parsed_pass_ripemd", logup_parsed_pass(74, rmd, pass));
    }
    logup_arithmetic();
    logup_keys();
    logup_passes();
    logup_forgeries();
    logup_ripemd_forgeries();
    logup_keccak_forgeries();
    logup_polynomials();
  }
  std::printf("%s model_selftest (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
