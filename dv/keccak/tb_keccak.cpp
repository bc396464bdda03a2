// Testbench for gw_keccak against the Keccak rows of the reference model
#include <openssl/evp.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_keccak.h"
#include "keccak.h"
#include "verilated.h"

namespace {

using Digest = std::array<uint8_t, 32>;

constexpr int kBlockWords = 2 * gw::kKecRateLanes;
constexpr int kBlockOps = gw::kKecBlockRows * gw::kGroups;
constexpr int kAbsorbOps = 2 * gw::kGroups;

std::string hex(const uint8_t* bytes, size_t n) {
  std::string out;
  char buf[3];
  for (size_t i = 0; i < n; i++) {
    snprintf(buf, sizeof buf, "%02x", bytes[i]);
    out += buf;
  }
  return out;
}

const char* hash_name(int hash) { return hash == gw::kHashKeccak256 ? "Keccak-256" : "SHA3-256"; }

const char* kind_name(int kind) {
  static const char* const names[] = {"zero", "limbs", "xor", "andnot", "split_lo", "split_hi", "control"};
  return kind >= 0 && kind < 7 ? names[kind] : "undefined";
}

bool is_split(int kind) { return kind == gw::kGopSplitLo || kind == gw::kGopSplitHi; }
bool uses_q(int kind) { return kind != gw::kGopZero && kind != gw::kGopControl; }
bool uses_p(int kind) { return kind == gw::kGopXor || kind == gw::kGopAndNot; }

// Compares only the fields the operation's kind gives meaning to
bool same_op(const gw::GroupOp& a, const gw::GroupOp& b) {
  if (a.kind != b.kind) return false;
  if (is_split(a.kind) && a.shift != b.shift) return false;
  if (uses_q(a.kind) && a.q != b.q) return false;
  if (uses_p(a.kind) && a.p != b.p) return false;
  if (a.kind == gw::kGopControl && a.control != b.control) return false;
  return true;
}

std::string op_text(const gw::GroupOp& op) {
  char buf[160];
  if (op.kind == gw::kGopControl) {
    std::string cells;
    for (uint16_t c : op.control) cells += " " + std::to_string(c);
    return std::string("control cells") + cells;
  }
  snprintf(buf, sizeof buf, "%s shift %d p %08x q %08x", kind_name(op.kind), op.shift, op.p, op.q);
  return buf;
}

// Entries and blocks of one batch
struct Entry {
  std::string name;
  std::vector<uint8_t> bytes;
  Digest digest{};
  size_t last_block = 0;
};

struct Block {
  gw::KecBlock block;
  bool batch_last = false;
  size_t entry = 0;
};

struct Batch {
  int hash = gw::kHashKeccak256;
  std::vector<Entry> entries;
  std::vector<Block> blocks;
};

// Keccak-256 known answers, typed in from the algorithm's published vectors
bool known_answer(const std::string& name, const Digest& digest) {
  static const struct {
    const char* message;
    const char* digest;
  } vectors[] = {
      {"", "c5d2460186f7233c927e7db2dcc703c0e500b653ca82273b7bfad8045d85a470"},
      {"abc", "4e03657aea45a94fc7d47ba826c8d667c0d1e6e33a64a036ec44f58fa12d6c45"},
  };
  for (const auto& v : vectors) {
    if (name != std::string("text:") + v.message) continue;
    if (hex(digest.data(), digest.size()) == v.digest) return true;
    printf("FAIL model Keccak-256 of \"%s\" is %s, want %s\n", v.message,
           hex(digest.data(), digest.size()).c_str(), v.digest);
    return false;
  }
  return true;
}

bool openssl_sha3(const std::vector<uint8_t>& bytes, Digest* out) {
  unsigned int length = 0;
  return EVP_Digest(bytes.data(), bytes.size(), out->data(), &length, EVP_sha3_256(), nullptr) == 1 &&
         length == out->size();
}

// Pads and hashes every entry with the model. The model must agree with
// OpenSSL and the known answers before it judges the design.
bool plan_batch(int hash, std::vector<Entry> entries, Batch* batch) {
  batch->hash = hash;
  batch->entries = std::move(entries);
  batch->blocks.clear();
  bool ok = true;
  for (size_t n = 0; n < batch->entries.size(); n++) {
    Entry& e = batch->entries[n];
    const auto lanes = gw::keccak_pad(e.bytes.data(), e.bytes.size(), hash);
    if (lanes.size() != e.bytes.size() / gw::kKecRateBytes + 1) {
      printf("FAIL model pads %s (%zu bytes) into %zu blocks\n", e.name.c_str(), e.bytes.size(),
             lanes.size());
      ok = false;
    }

    gw::KecState state{};
    for (size_t k = 0; k < lanes.size(); k++) {
      Block b;
      b.block.s_in = state;
      b.block.m = lanes[k];
      b.block.first = k == 0;
      b.block.last = k + 1 == lanes.size();
      b.block.slot = uint16_t(n);
      b.batch_last = n + 1 == batch->entries.size() && b.block.last;
      b.entry = n;
      batch->blocks.push_back(b);
      for (int i = 0; i < gw::kKecRateLanes; i++) state[i] ^= lanes[k][i];
      gw::keccak_f1600(state);
    }
    e.last_block = batch->blocks.size() - 1;

    e.digest = gw::keccak_digest(e.bytes.data(), e.bytes.size(), hash);
    Digest squeezed;
    for (int i = 0; i < 32; i++) squeezed[i] = uint8_t(state[i / 8] >> (8 * (i % 8)));
    if (squeezed != e.digest) {
      printf("FAIL model digest of %s disagrees with its own state\n", e.name.c_str());
      ok = false;
    }
    if (hash == gw::kHashSha3_256) {
      Digest reference;
      if (!openssl_sha3(e.bytes, &reference) || reference != e.digest) {
        printf("FAIL model SHA3-256 of %s is %s, OpenSSL %s\n", e.name.c_str(),
               hex(e.digest.data(), 32).c_str(), hex(reference.data(), 32).c_str());
        ok = false;
      }
    } else {
      ok = known_answer(e.name, e.digest) && ok;
    }
  }
  return ok;
}

size_t total_words(const Batch& batch) { return batch.blocks.size() * kBlockWords; }

// Per-cycle probabilities of valid or ready. After every digest, ready is
// held low for up to digest_hold cycles, as gw_result's buffer waits for
// its W beat. Digest ready then rises with its probability and, as in
// gw_result, stays high until the last lane is taken. A gop stall holds
// ready low for up to gop_stall cycles.
struct Knobs {
  double blk = 1.0;
  double gop = 1.0;
  double digest = 1.0;
  unsigned digest_hold = 0;
  double gop_stall_start = 0.0;
  unsigned gop_stall = 0;
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, uint32_t seed) : ctx_(ctx), rng_(seed) {
    top_ = std::make_unique<Vtb_keccak>(ctx_);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->cfg_start = 0;
    top_->cfg_active = 0;
    top_->cfg_stop = 0;
    top_->blk_valid = 0;
    top_->gop_ready = 0;
    top_->digest_ready = 0;
  }

  ~Harness() { top_->final(); }

  bool failed() const { return errors_ != 0 || ctx_->gotError(); }
  uint64_t cycle() const { return cycle_; }
  uint64_t ops_checked() const { return ops_checked_; }
  uint64_t digests_checked() const { return digests_checked_; }
  size_t blocks_in() const { return words_in_ / kBlockWords; }
  size_t words_in() const { return words_in_; }
  size_t op_block() const { return op_block_; }
  size_t op_index() const { return op_index_; }

  // Reset, with junk on the block port, then the cycles after it
  void reset(unsigned cycles) {
    top_->rst_n = 0;
    top_->cfg_start = 0;
    top_->cfg_active = 0;
    top_->cfg_stop = 0;
    forget_batch();
    reset_edges_ = 0;
    for (unsigned i = 0; i < cycles; i++) step();
    top_->rst_n = 1;
    top_->blk_valid = 0;
  }

  // Start a batch and queue its block words and expected outputs
  void load(const Batch& batch) {
    batch_ = batch;
    in_batch_ = true;
    words_in_ = 0;
    op_block_ = 0;
    op_index_ = 0;
    ops_for_ = SIZE_MAX;
    digest_entry_ = 0;
    lanes_seen_ = 0;
    block_done_ = 0;
    first_op_cycle_ = 0;
    last_op_cycle_ = 0;
    batch_ops_ = 0;
    drive_config();
    top_->cfg_start = 1;
    top_->cfg_active = 1;
    step();
    top_->cfg_start = 0;
  }

  bool drained() const {
    return words_in_ == total_words(batch_) && op_block_ == batch_.blocks.size() &&
           digest_entry_ == batch_.entries.size() && block_done_ == batch_.blocks.size() &&
           top_->empty;
  }

  // Run the batch to its end, then close it as gw_desc would
  bool run(const Knobs& knobs, uint64_t limit) {
    if (!run_until(knobs, [this] { return drained(); }, limit, "batch end")) return false;
    in_batch_ = false;
    top_->cfg_active = 0;
    const unsigned idle = 1 + rng_() % 4;
    for (unsigned i = 0; i < idle && !failed(); i++) step();
    if (!top_->empty) fail("not empty after the batch ended");
    return !failed();
  }

  // Step until a condition holds, failing at the watchdog limit
  bool run_until(const Knobs& knobs, const std::function<bool()>& done, uint64_t limit,
                 const char* what) {
    knobs_ = knobs;
    const uint64_t end = cycle_ + limit;
    while (!done()) {
      if (failed()) return false;
      if (cycle_ >= end) {
        char buf[200];
        snprintf(buf, sizeof buf,
                 "watchdog waiting for %s: %zu of %zu words in, block %zu op %zu of %zu blocks, %zu of "
                 "%zu digests, %zu block_done, empty %d",
                 what, words_in_, total_words(batch_), op_block_, op_index_, batch_.blocks.size(),
                 digest_entry_, batch_.entries.size(), block_done_, top_->empty);
        fail(buf);
        return false;
      }
      step();
    }
    return !failed();
  }

  // Batch stop for at least min_cycles and until the unit is empty. Upstream
  // keeps offering junk words, which the unit must drop.
  bool stop(unsigned min_cycles) {
    top_->cfg_stop = 1;
    stopping_ = true;
    forget_batch();
    for (unsigned i = 0; i < min_cycles && !failed(); i++) step();
    const uint64_t end = cycle_ + 2000;
    while (!top_->empty && !failed()) {
      if (cycle_ >= end) {
        fail("not empty after 2000 cycles of batch stop");
        break;
      }
      step();
    }
    const unsigned extra = rng_() % 8;
    for (unsigned i = 0; i < extra && !failed(); i++) step();
    top_->cfg_stop = 0;
    top_->cfg_active = 0;
    stopping_ = false;
    in_batch_ = false;
    top_->blk_valid = 0;
    const unsigned idle = 1 + rng_() % 4;
    for (unsigned i = 0; i < idle && !failed(); i++) step();
    if (!top_->empty) fail("not empty after batch stop");
    return !failed();
  }

  // Operations per cycle from the batch's first operation to its last
  double rate() const {
    if (batch_ops_ == 0) return 0.0;
    return double(batch_ops_) / double(last_op_cycle_ - first_op_cycle_ + 1);
  }
  uint64_t batch_ops() const { return batch_ops_; }
  uint64_t op_cycles() const { return batch_ops_ ? last_op_cycle_ - first_op_cycle_ + 1 : 0; }

 private:
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  void fail(const std::string& what) {
    printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  void forget_batch() {
    batch_ = Batch();
    in_batch_ = false;
    words_in_ = 0;
    op_block_ = 0;
    op_index_ = 0;
    ops_for_ = SIZE_MAX;
    digest_entry_ = 0;
    lanes_seen_ = 0;
    block_done_ = 0;
    digest_up_ = false;
    gop_held_ = false;
    digest_held_ = false;
    top_->blk_valid = 0;
  }

  // Legal values of the fields gw_keccak does not use
  void drive_config() {
    top_->cfg_hash = batch_.hash;
    top_->cfg_layout = rng_() & 1;
    top_->cfg_field = rng_() % 3;
    top_->cfg_encoding = top_->cfg_field == gw::kGoldilocks ? 0 : rng_() & 1;
    const uint32_t real_rows = uint32_t(batch_.blocks.size()) * gw::kKecBlockRows;
    uint32_t height = real_rows + rng_() % 300;
    if (height < gw::kMinHeight) height = gw::kMinHeight;
    if (height > gw::kMaxHeight) height = gw::kMaxHeight;
    const uint64_t column = uint64_t(height) * (top_->cfg_field == gw::kGoldilocks ? 8 : 4);
    top_->cfg_height = height;
    top_->cfg_real_rows = real_rows;
    top_->cfg_col_stride = uint32_t((column + 63) / 64 * 64 + 64 * (rng_() % 4));
    const uint64_t high = uint64_t(rng_() & 0xffff) << 32;
    top_->cfg_trace_base = high | (rng_() & ~0x3fu);
    top_->cfg_result_base = (uint64_t(rng_() & 0xffff) << 32) | (rng_() & ~0x1fu);
    top_->cfg_mult_base = (uint64_t(rng_() & 0xffff) << 32) | (rng_() & ~0x1fu);
  }

  gw::GroupOp read_op() const {
    gw::GroupOp op;
    op.kind = top_->gop_kind;
    op.shift = top_->gop_shift;
    op.p = top_->gop_p;
    op.q = top_->gop_q;
    op.control = {1,
                  uint16_t(top_->gop_ctl_row),
                  uint16_t(top_->gop_ctl_round),
                  uint16_t(top_->gop_ctl_absorb),
                  uint16_t(top_->gop_ctl_first),
                  uint16_t(top_->gop_ctl_last),
                  uint16_t(top_->gop_ctl_step),
                  uint16_t(top_->gop_ctl_slot)};
    return op;
  }

  // True when every word taken so far has left as operations and digests
  bool settled() const {
    const size_t blocks = blocks_in();
    if (words_in_ % kBlockWords != 0) return false;
    if (op_block_ != blocks || op_index_ != 0) return false;
    if (blocks == 0) return true;
    const Block& b = batch_.blocks[blocks - 1];
    return b.block.last && digest_entry_ == b.entry + 1;
  }

  void check_op() {
    if (op_block_ >= batch_.blocks.size()) {
      fail("group operation with none expected: " + op_text(read_op()));
      return;
    }
    const Block& b = batch_.blocks[op_block_];
    if (ops_for_ != op_block_) {
      ops_.clear();
      gw::keccak_block_ops(b.block, &ops_);
      ops_for_ = op_block_;
      if (ops_.size() != size_t(kBlockOps)) {
        fail("model gives " + std::to_string(ops_.size()) + " operations for a block");
        return;
      }
    }

    const gw::GroupOp& want = ops_[op_index_];
    const gw::GroupOp got = read_op();
    const bool want_last = b.batch_last && op_index_ + 1 == size_t(kBlockOps);
    const bool got_last = top_->gop_last;
    if (!same_op(got, want) || got_last != want_last) {
      char where[160];
      snprintf(where, sizeof where, "block %zu (%s, slot %u) row %zu group %zu differs", op_block_,
               batch_.entries[b.entry].name.c_str(), b.block.slot, op_index_ / gw::kGroups,
               op_index_ % gw::kGroups);
      fail(where);
      printf("  expected %s last %d\n", op_text(want).c_str(), want_last);
      printf("  seen     %s last %d\n", op_text(got).c_str(), got_last);
    }

    ops_checked_++;
    if (batch_ops_ == 0) first_op_cycle_ = cycle_;
    last_op_cycle_ = cycle_;
    batch_ops_++;
    if (++op_index_ == size_t(kBlockOps)) {
      op_index_ = 0;
      op_block_++;
    }
  }

  void check_digest() {
    if (digest_entry_ >= batch_.entries.size()) {
      fail("digest lane with none expected");
      return;
    }
    const Entry& e = batch_.entries[digest_entry_];
    if (e.last_block >= blocks_in()) {
      fail("digest of " + e.name + " before its last block arrived");
      return;
    }
    const unsigned lane = top_->digest_lane;
    uint64_t want = 0;
    for (int i = 7; i >= 0; i--) want = (want << 8) | e.digest[8 * lane + i];
    const uint64_t got = top_->digest_data;
    if (lanes_seen_ & (1u << lane)) {
      fail("digest lane " + std::to_string(lane) + " of " + e.name + " handed over twice");
    } else if (got != want) {
      char buf[200];
      snprintf(buf, sizeof buf, "digest lane %u of %s (%s) is %016llx, want %016llx", lane,
               e.name.c_str(), hash_name(batch_.hash), (unsigned long long)got,
               (unsigned long long)want);
      fail(buf);
    }
    lanes_seen_ |= 1u << lane;
    const bool want_last = lanes_seen_ == 0xf;
    if (bool(top_->digest_last) != want_last) {
      fail("digest last is " + std::to_string(top_->digest_last) + " on lane " +
           std::to_string(lane) + " of " + e.name);
    }
    digests_checked_++;
    if (want_last) {
      digest_entry_++;
      lanes_seen_ = 0;
      digest_wait_ = knobs_.digest_hold ? rng_() % (knobs_.digest_hold + 1) : 0;
      digest_up_ = false;
    }
  }

  // An offer that was not taken must stand unchanged in the next cycle
  void check_held() {
    if (gop_held_) {
      const gw::GroupOp now = read_op();
      if (!top_->gop_valid) {
        fail("gop valid fell before its handshake");
      } else if (!same_op(now, gop_offer_) || bool(top_->gop_last) != gop_offer_last_) {
        fail("gop changed before its handshake: " + op_text(gop_offer_) + " became " + op_text(now));
      }
    }
    if (digest_held_ &&
        (!top_->digest_valid || top_->digest_lane != digest_offer_lane_ ||
         top_->digest_data != digest_offer_data_ || bool(top_->digest_last) != digest_offer_last_)) {
      fail("digest offer changed or fell before its handshake");
    }
  }

  void remember_offers() {
    const bool live = top_->rst_n && !stopping_;
    gop_held_ = live && top_->gop_valid && !top_->gop_ready;
    if (gop_held_) {
      gop_offer_ = read_op();
      gop_offer_last_ = top_->gop_last;
    }
    digest_held_ = live && top_->digest_valid && !top_->digest_ready;
    if (digest_held_) {
      digest_offer_lane_ = top_->digest_lane;
      digest_offer_data_ = top_->digest_data;
      digest_offer_last_ = top_->digest_last;
    }
  }

  // Checks and handshakes of the cycle, before the rising edge
  void sample() {
    if (!top_->rst_n) {
      if (reset_edges_ > 0 && (top_->blk_ready || top_->gop_valid || top_->digest_valid)) {
        fail("blk ready, gop valid or digest valid high in reset");
      }
      gop_held_ = false;
      digest_held_ = false;
      return;
    }

    if (top_->empty && (top_->gop_valid || top_->digest_valid)) {
      fail("empty while offering a group operation or a digest lane");
    }
    if (stopping_) {
      gop_held_ = false;
      digest_held_ = false;
      return;
    }

    check_held();
    if (in_batch_ && top_->empty && !settled()) fail("empty while holding batch data");
    if (top_->block_done) {
      block_done_++;
      if (block_done_ > blocks_in()) fail("block_done with no block left to finish");
    }

    if (top_->blk_valid && top_->blk_ready) words_in_++;
    if (top_->gop_valid && top_->gop_ready) check_op();
    if (top_->digest_valid && top_->digest_ready) check_digest();
    remember_offers();
  }

  void drive_blk(bool taken) {
    if (stopping_ || !top_->rst_n) {
      top_->blk_valid = uniform() < 0.5;
      top_->blk_kind = uniform() < 0.2;
      top_->blk_word = rng_();
      top_->blk_first = rng_() & 1;
      top_->blk_last = rng_() & 1;
      top_->blk_cont = 0;
      top_->blk_batch_last = rng_() & 1;
      top_->blk_slot = rng_() & 0xffff;
      return;
    }
    if (taken) top_->blk_valid = 0;
    if (top_->blk_valid || !in_batch_ || words_in_ >= total_words(batch_)) return;
    if (uniform() >= knobs_.blk) return;

    const Block& b = batch_.blocks[words_in_ / kBlockWords];
    const unsigned word = words_in_ % kBlockWords;
    const uint64_t lane = b.block.m[word / 2];
    top_->blk_valid = 1;
    top_->blk_kind = 0;
    top_->blk_word = uint32_t(word % 2 ? lane >> 32 : lane);
    top_->blk_first = b.block.first;
    top_->blk_last = b.block.last;
    top_->blk_cont = 0;
    top_->blk_batch_last = b.batch_last;
    top_->blk_slot = b.block.slot;
  }

  void drive_ready() {
    if (gop_stall_left_ > 0) {
      gop_stall_left_--;
      top_->gop_ready = 0;
    } else if (knobs_.gop_stall && uniform() < knobs_.gop_stall_start) {
      gop_stall_left_ = rng_() % knobs_.gop_stall;
      top_->gop_ready = 0;
    } else {
      top_->gop_ready = uniform() < knobs_.gop;
    }

    if (digest_wait_ > 0) {
      digest_wait_--;
      top_->digest_ready = 0;
    } else {
      digest_up_ = digest_up_ || uniform() < knobs_.digest;
      top_->digest_ready = digest_up_;
    }
  }

  void step() {
    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(5);
    const bool blk_taken = top_->blk_valid && top_->blk_ready;
    sample();

    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(5);
    cycle_++;
    if (!top_->rst_n) reset_edges_++;

    drive_blk(blk_taken);
    drive_ready();
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_keccak> top_;
  std::mt19937 rng_;
  Knobs knobs_;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  unsigned reset_edges_ = 0;
  bool stopping_ = false;

  Batch batch_;
  bool in_batch_ = false;
  size_t words_in_ = 0;
  size_t op_block_ = 0;
  size_t op_index_ = 0;
  size_t ops_for_ = SIZE_MAX;
  std::vector<gw::GroupOp> ops_;
  size_t digest_entry_ = 0;
  unsigned lanes_seen_ = 0;
  size_t block_done_ = 0;

  unsigned gop_stall_left_ = 0;
  unsigned digest_wait_ = 0;
  bool digest_up_ = false;
  bool gop_held_ = false;
  gw::GroupOp gop_offer_;
  bool gop_offer_last_ = false;
  bool digest_held_ = false;
  unsigned digest_offer_lane_ = 0;
  uint64_t digest_offer_data_ = 0;
  bool digest_offer_last_ = false;

  uint64_t ops_checked_ = 0;
  uint64_t digests_checked_ = 0;
  uint64_t batch_ops_ = 0;
  uint64_t first_op_cycle_ = 0;
  uint64_t last_op_cycle_ = 0;
};

// Stimulus
std::vector<uint8_t> random_bytes(std::mt19937& rng, size_t n) {
  std::vector<uint8_t> v(n);
  for (auto& b : v) b = rng() & 0xff;
  return v;
}

Entry text_entry(const std::string& text) {
  Entry e;
  e.name = "text:" + text;
  e.bytes.assign(text.begin(), text.end());
  return e;
}

Entry random_entry(std::mt19937& rng, size_t length) {
  Entry e;
  e.name = "random-" + std::to_string(length);
  e.bytes = random_bytes(rng, length);
  return e;
}

// Lengths around the block edges, or anywhere up to max_length
size_t random_length(std::mt19937& rng, size_t max_length) {
  static const size_t edges[] = {0, 1, 134, 135, 136, 137, 270, 271, 272, 407, 408};
  if (rng() % 3 == 0) {
    const size_t pick = edges[rng() % (sizeof edges / sizeof edges[0])];
    if (pick <= max_length) return pick;
  }
  return rng() % (max_length + 1);
}

std::vector<Entry> random_entries(std::mt19937& rng, size_t count, size_t max_length) {
  std::vector<Entry> entries;
  for (size_t i = 0; i < count; i++) entries.push_back(random_entry(rng, random_length(rng, max_length)));
  return entries;
}

int random_hash(std::mt19937& rng) { return rng() & 1 ? gw::kHashKeccak256 : gw::kHashSha3_256; }

// Cycles a batch may take at the given gop ready rate
uint64_t budget(const Batch& batch, double gop_rate) {
  return 20000 + uint64_t(double(batch.blocks.size() * kBlockOps) / gop_rate * 1.5);
}

struct Options {
  uint32_t seed = 1;
  std::string mode = "single";
  double target = 0.98;
};

Options parse(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) o.seed = std::strtoul(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+mode=", 0) == 0) o.mode = arg.substr(6);
    if (arg.rfind("+target=", 0) == 0) o.target = std::strtod(arg.c_str() + 8, nullptr);
  }
  return o;
}

// Loads and runs one batch; false on any failure
bool run_batch(Harness& h, int hash, std::vector<Entry> entries, const Knobs& knobs,
               double gop_rate, const char* label) {
  Batch batch;
  bool ok = plan_batch(hash, std::move(entries), &batch);
  if (!ok) return false;
  h.load(batch);
  ok = h.run(knobs, budget(batch, gop_rate));
  printf("%s: %s, %zu entries, %zu blocks, cycle %llu\n", label, hash_name(hash), batch.entries.size(),
         batch.blocks.size(), (unsigned long long)h.cycle());
  return ok;
}

const Knobs kClean{};
const Knobs kBusy{0.6, 0.7, 0.5, 400, 0.002, 300};

// Single-block lengths and the known answers, alone and in one batch
bool test_single(Harness& h, std::mt19937& rng) {
  bool ok = true;
  for (int hash : {gw::kHashKeccak256, gw::kHashSha3_256}) {
    for (size_t length : {0, 1, 135, 136}) {
      ok = ok && run_batch(h, hash, {random_entry(rng, length)}, kClean, 1.0, "alone");
    }
    std::vector<Entry> entries = {text_entry(""), text_entry("abc")};
    for (size_t length : {0, 1, 135, 136}) entries.push_back(random_entry(rng, length));
    ok = ok && run_batch(h, hash, entries, kClean, 1.0, "together");
    ok = ok && run_batch(h, hash, entries, kBusy, 0.5, "together, backpressure");
  }
  return ok;
}

bool test_multi(Harness& h, std::mt19937& rng) {
  bool ok = true;
  const Knobs knobs{0.8, 0.9, 0.7, 200, 0.0005, 100};
  for (int hash : {gw::kHashKeccak256, gw::kHashSha3_256}) {
    std::vector<Entry> entries;
    for (size_t length : {271, 272, 1000, 4096}) entries.push_back(random_entry(rng, length));
    ok = ok && run_batch(h, hash, entries, knobs, 0.8, "multi-block");
  }
  return ok;
}

// Several batches of random entries under random gaps and stalls. The last
// phase holds every digest longer than a block, so the core must wait
// before it writes the next entry's digest lanes.
bool test_batches(Harness& h, std::mt19937& rng) {
  struct Phase {
    Knobs knobs;
    double gop_rate;
    size_t entries;
    size_t max_length;
  };
  const Phase phases[] = {
      {{1.0, 1.0, 1.0, 0, 0.0, 0}, 1.0, 0, 600},
      {{0.5, 0.5, 0.5, 0, 0.0, 0}, 0.5, 0, 600},
      {{0.2, 0.9, 0.3, 2000, 0.0, 0}, 0.9, 0, 600},
      {{1.0, 0.1, 1.0, 50, 0.0, 0}, 0.1, 2, 135},
      {{0.9, 0.8, 0.05, 300, 0.003, 400}, 0.5, 0, 600},
      {{0.7, 0.95, 0.9, 0, 0.01, 60}, 0.6, 0, 600},
      {{1.0, 1.0, 1.0, 20000, 0.0, 0}, 0.2, 4, 135},
  };
  bool ok = true;
  for (size_t p = 0; p < sizeof phases / sizeof phases[0] && ok; p++) {
    const Phase& phase = phases[p];
    const size_t count = phase.entries ? phase.entries : 2 + rng() % 6;
    ok = run_batch(h, random_hash(rng), random_entries(rng, count, phase.max_length), phase.knobs,
                   phase.gop_rate, ("phase " + std::to_string(p)).c_str());
  }

  // Random knobs, one set a batch
  std::uniform_real_distribution<double> rate(0.2, 1.0);
  for (int n = 0; n < 12 && ok; n++) {
    Knobs knobs;
    knobs.blk = rate(rng);
    knobs.gop = rate(rng);
    knobs.digest = rate(rng);
    knobs.digest_hold = rng() % 12000;
    knobs.gop_stall_start = rng() % 2 ? 0.002 : 0.0;
    knobs.gop_stall = 1 + rng() % 200;
    ok = run_batch(h, random_hash(rng), random_entries(rng, 1 + rng() % 6, 500), knobs,
                   knobs.gop * 0.5, ("random " + std::to_string(n)).c_str());
  }
  return ok;
}

// Batch stop at a point chosen by where, then a good batch
bool stop_then_good(Harness& h, std::mt19937& rng, const std::function<bool()>& where,
                    const Knobs& knobs, const char* label) {
  const bool reached = h.run_until(knobs, where, 200000, label);
  if (!reached) return false;
  printf("%s: stop at cycle %llu, %zu words in, block %zu op %zu\n", label,
         (unsigned long long)h.cycle(), h.words_in(), h.op_block(), h.op_index());
  if (!h.stop(2 + rng() % 40)) return false;
  return run_batch(h, random_hash(rng), random_entries(rng, 1 + rng() % 3, 300), knobs, 0.8,
                   "good batch after stop");
}

Batch start_random(Harness& h, std::mt19937& rng, size_t count, size_t max_length, bool* ok) {
  Batch batch;
  *ok = plan_batch(random_hash(rng), random_entries(rng, count, max_length), &batch) && *ok;
  h.load(batch);
  return batch;
}

std::function<bool()> at_op(const Harness& h, size_t block, size_t op) {
  return [&h, block, op] {
    return h.op_block() > block || (h.op_block() == block && h.op_index() >= op);
  };
}

std::function<bool()> at_words(const Harness& h, size_t words) {
  return [&h, words] { return h.words_in() >= words; };
}

// Runs short entries with digest ready low long enough that a digest is
// waiting and the core has stalled behind it
const Knobs kDigestStuck{1.0, 1.0, 0.0, 0, 0.0, 0};

bool digest_waiting(Harness& h, std::mt19937& rng, bool* ok) {
  start_random(h, rng, 3, 135, ok);
  const uint64_t until = h.cycle() + 20000 + rng() % 5000;
  return *ok && h.run_until(kDigestStuck, [&h, until] { return h.cycle() >= until; }, 30000,
                            "a waiting digest");
}

// Stop while round rows go out, in the first block and in a later one
// whose successor is streaming in, and while a digest waits
bool test_stop_round(Harness& h, std::mt19937& rng) {
  const Knobs knobs{0.8, 0.8, 0.6, 100, 0.001, 80};
  bool ok = true;
  for (int trial = 0; trial < 25 && ok; trial++) {
    if (trial % 5 == 4) {
      ok = digest_waiting(h, rng, &ok) &&
           stop_then_good(h, rng, [] { return true; }, knobs, "stop with a digest waiting");
      continue;
    }
    const Batch batch = start_random(h, rng, 2 + rng() % 3, 500, &ok);
    if (!ok) break;
    const size_t block = trial % 2 ? std::min<size_t>(1 + rng() % 2, batch.blocks.size() - 1) : 0;
    const size_t op = kAbsorbOps + rng() % (kBlockOps - kAbsorbOps);
    ok = stop_then_good(h, rng, at_op(h, block, op), knobs, "stop in a permutation");
  }
  return ok;
}

// Stop while a block's words are half taken, and while absorb rows go out
bool test_stop_absorb(Harness& h, std::mt19937& rng) {
  const Knobs knobs{0.7, 0.8, 0.6, 100, 0.0, 0};
  bool ok = true;
  for (int trial = 0; trial < 24 && ok; trial++) {
    const Batch batch = start_random(h, rng, 2 + rng() % 3, 500, &ok);
    if (!ok) break;
    const size_t block = trial % 4 < 2 ? 0 : std::min<size_t>(1 + rng() % 2, batch.blocks.size() - 1);
    if (trial % 2 == 0) {
      const size_t words = block * kBlockWords + 1 + rng() % (kBlockWords - 1);
      ok = stop_then_good(h, rng, at_words(h, words), knobs, "stop in a block's words");
    } else {
      const size_t op = rng() % kAbsorbOps;
      ok = stop_then_good(h, rng, at_op(h, block, op), knobs, "stop in absorb rows");
    }
  }
  return ok;
}

// Reset in the middle of a block or with a digest waiting, then a good
// batch that starts in the first cycle after reset
bool test_reset(Harness& h, std::mt19937& rng) {
  const Knobs knobs{0.8, 0.8, 0.7, 100, 0.0, 0};
  bool ok = true;
  for (int trial = 0; trial < 25 && ok; trial++) {
    if (trial % 5 == 4) {
      ok = digest_waiting(h, rng, &ok);
    } else {
      const Batch batch = start_random(h, rng, 2 + rng() % 2, 400, &ok);
      if (!ok) break;
      const size_t block = trial % 2 ? 0 : std::min<size_t>(1, batch.blocks.size() - 1);
      const size_t words = block * kBlockWords + 1 + rng() % (kBlockWords - 1);
      const size_t op = rng() % kBlockOps;
      const auto where = trial % 3 == 0 ? at_words(h, words) : at_op(h, block, op);
      ok = h.run_until(knobs, where, 200000, "reset point");
    }
    if (!ok) break;
    printf("reset at cycle %llu, %zu words in, block %zu op %zu\n", (unsigned long long)h.cycle(),
           h.words_in(), h.op_block(), h.op_index());
    h.reset(1 + rng() % 4);
    ok = run_batch(h, random_hash(rng), random_entries(rng, 1 + rng() % 3, 300), knobs, 0.8,
                   "good batch after reset");
  }
  return ok;
}

// Operations per cycle with every input offered and every ready high
bool test_rate(Harness& h, std::mt19937& rng, double target) {
  bool ok = true;
  struct Case {
    const char* name;
    std::vector<Entry> entries;
  };
  std::vector<Case> cases;
  cases.push_back({"one 10-block entry", {random_entry(rng, 9 * 136 + rng() % 136)}});
  std::vector<Entry> singles;
  for (int i = 0; i < 8; i++) singles.push_back(random_entry(rng, rng() % 136));
  cases.push_back({"eight 1-block entries", singles});

  for (auto& c : cases) {
    if (!run_batch(h, random_hash(rng), c.entries, kClean, 1.0, c.name)) return false;
    const double rate = h.rate();
    printf("rate of %s: %llu operations in %llu cycles, %.4f a cycle (target %.2f)\n", c.name,
           (unsigned long long)h.batch_ops(), (unsigned long long)h.op_cycles(), rate, target);
    if (rate < target) {
      printf("FAIL rate of %s is %.4f, below %.2f\n", c.name, rate, target);
      ok = false;
    }
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  const Options opt = parse(argc, argv);
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  ctx->randSeed(opt.seed);
  ctx->commandArgs(argc, argv);
  printf("tb_keccak mode %s seed %u\n", opt.mode.c_str(), opt.seed);

  std::mt19937 rng(opt.seed);
  bool ok = true;
  {
    Harness h(ctx.get(), opt.seed ^ 0x6b656363);
    h.reset(4);

    if (opt.mode == "single") {
      ok = test_single(h, rng);
    } else if (opt.mode == "multi") {
      ok = test_multi(h, rng);
    } else if (opt.mode == "batches") {
      ok = test_batches(h, rng);
    } else if (opt.mode == "stop_round") {
      ok = test_stop_round(h, rng);
    } else if (opt.mode == "stop_absorb") {
      ok = test_stop_absorb(h, rng);
    } else if (opt.mode == "reset") {
      ok = test_reset(h, rng);
    } else if (opt.mode == "rate") {
      ok = test_rate(h, rng, opt.target);
    } else {
      printf("FAIL unknown mode %s\n", opt.mode.c_str());
      ok = false;
    }

    ok = ok && !h.failed();
    printf("%llu operations and %llu digest lanes checked in %llu cycles\n",
           (unsigned long long)h.ops_checked(), (unsigned long long)h.digests_checked(),
           (unsigned long long)h.cycle());
  }
  printf("%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
