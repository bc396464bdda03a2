// Transaction-level model of one Glasswort-SWE instance
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "checker.h"
#include "keccak.h"
#include "memory.h"
#include "ripemd.h"
#include "trace.h"

namespace gw {

enum DescType { kDescStart = 1, kDescMessage = 2, kDescContinue = 3, kDescEnd = 4, kDescChallenge = 5 };

enum Status {
  kStatusOk = 0,
  kStatusReadError = 1,
  kStatusWriteError = 2,
  kStatusMalformed = 3,
  kStatusOverflow = 4,
  kStatusAborted = 5,
  kStatusRecordWriteError = 6
};

enum Malformed {
  kMalType = 1,
  kMalReserved = 2,
  kMalAlign = 3,
  kMalLength = 4,
  kMalHeight = 5,
  kMalCount = 6,
  kMalFieldEncoding = 7,
  kMalChainRegion = 8,
  kMalStride = 9,
  kMalHashCode = 10,  // never reported since RIPEMD-160 took code 3
  kMalHashBuild = 11,
  kMalKeccakCont = 12,
  kMalLogupBuild = 13,
  kMalLogupField = 14,
  kMalLogupLayout = 15,
  kMalChallengePlace = 16,
  kMalChallengeRange = 17,
  kMalChallengeBase = 18
};

// Challenge coefficients alpha0 to alpha3, plain integers below p
using Challenge = std::array<uint32_t, 4>;

// Ring registers as the host programs them. Ring pointers carry the wrap bit
// at bit log2.
struct Rings {
  uint64_t dring_base = 0;
  unsigned dring_log2 = 0;
  uint32_t dring_head = 0;
  uint32_t dring_tail = 0;
  uint64_t cring_base = 0;
  unsigned cring_log2 = 0;
  uint32_t cring_head = 0;
  uint32_t cring_tail = 0;
  bool halted = false;

  uint32_t dring_size() const { return 1u << dring_log2; }
  uint32_t dring_mask() const { return 2 * dring_size() - 1; }
  uint32_t pending() const { return (dring_tail - dring_head) & dring_mask(); }
  uint64_t desc_addr(uint32_t index) const { return dring_base + 32ull * (index & (dring_size() - 1)); }
  uint32_t cring_size() const { return 1u << cring_log2; }
  uint64_t record_addr() const { return cring_base + 32ull * (cring_tail & (cring_size() - 1)); }
};

struct BatchConfig {
  int layout = kRowMajor;
  int field = kBabyBear;
  bool montgomery = false;
  int hash = kHashSha256;
  uint32_t count = 0;
  uint32_t height = 0;
  uint32_t stride = 0;
  uint64_t trace_base = 0;
  uint64_t result_base = 0;
  uint64_t mult_base = 0;
  uint16_t tag = 0;
  bool irq = false;
  bool logup = false;     // batch-start w0[10]
  Challenge challenge{};  // of a logUp batch that passed its check pass

  // Descriptors ahead of the entries, and the entries a count gives
  uint32_t entry_offset() const { return logup ? 2 : 1; }
  uint32_t entry_count() const { return count > entry_offset() ? count - entry_offset() - 1 : 0; }
  bool keccak() const { return hash == kHashKeccak256 || hash == kHashSha3_256; }
  bool ripemd() const { return hash == kHashRipemd160; }
  uint32_t block_rows() const { return keccak() ? kKecBlockRows : ripemd() ? kRmdBlockRows : kBlockRows; }

  TraceGeometry geometry() const {
    TraceGeometry g;
    g.field = field;
    g.montgomery = montgomery;
    g.layout = layout;
    g.base = trace_base;
    g.stride = stride;
    g.height = height;
    return g;
  }
};

struct Entry {
  bool cont = false;
  uint64_t addr = 0;
  uint64_t length = 0;  // bytes of a message
  uint64_t blocks = 0;
  uint64_t chain_addr = 0;
  uint64_t first_block = 0;
};

// What the harness forces on a batch that the model cannot see in memory
struct Injection {
  bool abort = false;
  bool write_error = false;
  uint8_t write_resp = 2;
  uint64_t write_addr = 0;
  bool record_write_error = false;
};

// A byte range the running batch may write
struct Region {
  enum Kind { kTrace, kResult, kTable, kRecord } kind;
  uint64_t base;
  uint64_t bytes;     // for a column-major trace, the bytes of one column
  uint64_t stride;    // column stride, 0 when the region is contiguous
  uint32_t columns;   // columns of a column-major trace, else 1
  bool contains(uint64_t addr, uint64_t n) const;
};

struct Batch {
  uint32_t start_index = 0;
  bool checked = false;     // the check pass found no fault, so writes may happen
  BatchConfig config;
  std::vector<Entry> entries;
  std::vector<Block> blocks;
  std::vector<State> results;
  std::vector<KecBlock> keccak_blocks;
  std::vector<std::array<uint8_t, 32>> keccak_results;
  std::vector<RmdBlock> ripemd_blocks;
  std::vector<RmdState> ripemd_results;
  Counts counts{};

  uint8_t status = kStatusOk;
  uint8_t reason = 0;
  uint16_t offset = 0;
  uint32_t record_entries = 0;  // count - 2 (count - 3 with the logUp bit) of a readable batch-start, else 0
  bool builds = false;          // a logUp batch past its check pass whose table tag does not match
  uint8_t resp = 0;
  uint64_t error_addr = 0;

  // Completion record and the bits of each word the specification fixes
  std::array<uint32_t, 8> record{};
  std::array<uint32_t, 8> record_care{};
  uint64_t record_addr = 0;

  // Ring after the batch
  uint32_t next_head = 0;
  bool halts = false;
  uint32_t irq_bits = 0;

  uint64_t block_count() const {
    return config.keccak() ? keccak_blocks.size() : config.ripemd() ? ripemd_blocks.size() : blocks.size();
  }
  uint64_t real_rows() const { return uint64_t{config.block_rows()} * block_count(); }
  size_t result_count() const {
    return config.keccak() ? keccak_results.size() : config.ripemd() ? ripemd_results.size() : results.size();
  }
  std::array<uint8_t, 32> result_bytes(size_t m) const;
  std::vector<Region> regions() const;
  std::string describe() const;
  std::string stimulus() const;
};

// Walks the descriptor ring the way the block does. next() handles the batch
// at the ring head and moves the ring registers past it.
class Model {
 public:
  // Read faults are taken from memory as the model reads. The model reads
  // every descriptor of a batch once in the check pass and every entry's
  // descriptor once more in the run pass, right before that entry's sources.
  explicit Model(const Memory& memory) : memory_(memory) {}

  // Returns false when the ring holds no batch to run
  bool next(Rings& rings, Batch* batch, const Injection& injection = {});

  uint8_t instance_id = 0;
  bool keccak_build = false;  // the build has KECCAK 1
  bool ripemd_build = false;  // the build has RIPEMD 1
  bool logup_build = false;   // the build has LOGUP 1

  // Tag of the inverse table. Only timing depends on it: a logUp batch past
  // its check pass builds when the table is invalid or the tag differs. An
  // error or abort during a build leaves the table invalid, one after it
  // leaves the table valid, and only the harness knows which it was, so a
  // logUp batch that fails in its run pass leaves the table invalid here
  // and the harness may set it valid again.
  struct InverseTable {
    bool valid = false;
    Challenge challenge{};
    bool montgomery = false;
  } table;

 private:
  bool read_desc(const Rings& rings, uint32_t index, std::array<uint32_t, 8>* words, uint8_t* resp);
  uint8_t read_beat(uint64_t addr);
  bool check_start(const std::array<uint32_t, 8>& w, const Rings& rings, Batch* batch);
  uint8_t check_entry(const std::array<uint32_t, 8>& w, const Batch& batch, Entry* entry);
  uint8_t check_challenge_place(const std::array<uint32_t, 8>& w, uint32_t offset, const Batch& batch,
                                Entry* entry);
  uint8_t check_last(const std::array<uint32_t, 8>& w, const Batch& batch);
  void run(const Rings& rings, Batch* batch);
  void load_blocks(Batch* batch);
  void load_keccak_blocks(Batch* batch);
  void load_ripemd_blocks(Batch* batch);
  void resume(Rings& rings, Batch* batch, uint32_t s, uint32_t n, bool end_read);
  void finish(Rings& rings, Batch* batch, const Injection& injection);

  const Memory& memory_;
};

// Every byte the batch writes, in address order within each region
void for_each_write(const Batch& batch,
                    const std::function<void(Region::Kind, uint64_t addr, const uint8_t* data, uint64_t n)>& sink);

// Writes the batch's expected image into memory
void write_image(const Batch& batch, Memory& memory);

// Compares memory with the batch's expected image. Returns an empty string
// when they agree, else the first difference.
std::string compare_image(const Batch& batch, const Memory& memory);

// Checker input for a batch the model ran, with its free values
CheckInput check_input(const Batch& batch, const Memory& memory);

// Encodes a row for the batch layout
void encode_row(const BatchConfig& config, const Row& row, uint8_t* out);

std::string hex_state(const State& s);
std::array<uint8_t, 32> state_bytes(const State& s);

}  // namespace gw
