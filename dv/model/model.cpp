#include "model.h"

#include "logup.h"

#include <cstdio>
#include <cstring>
#include <sstream>

namespace gw {

namespace {

const char* kFieldNames[] = {"BabyBear", "KoalaBear", "Goldilocks", "reserved"};
const char* kHashNames[] = {"SHA-256", "Keccak-256", "SHA3-256", "RIPEMD-160"};

uint32_t bits(uint32_t word, int hi, int lo) {
  return (word >> lo) & static_cast<uint32_t>((uint64_t{1} << (hi - lo + 1)) - 1);
}

uint64_t addr48(uint32_t lo, uint32_t hi16) { return uint64_t{lo} | uint64_t{hi16 & 0xffff} << 32; }

std::string hex(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "0x%llx", static_cast<unsigned long long>(v));
  return buf;
}

// Faults of a batch-start's own fields, wherever it sits in the ring
uint8_t start_field_reason(const std::array<uint32_t, 8>& w) {
  if (bits(w[0], 15, 11) || bits(w[1], 31, 23)) return kMalReserved;
  if ((w[4] & 63) || (w[5] & 31) || (w[6] & 31)) return kMalAlign;
  const uint32_t height = bits(w[1], 22, 0);
  if (height < kMinHeight || height > kMaxHeight) return kMalHeight;
  return 0;
}

// A descriptor's own fault where a count fault also applies: the lower wins
uint8_t below_count(uint8_t reason) { return reason ? reason : static_cast<uint8_t>(kMalCount); }

bool end_reserved(const std::array<uint32_t, 8>& w) {
  return bits(w[0], 31, 5) || w[1] || w[2] || w[3] || w[4] || w[5] || w[6] || w[7];
}

bool challenge_reserved(const std::array<uint32_t, 8>& w) { return bits(w[0], 31, 4) || w[5] || w[6] || w[7]; }

// A challenge's own faults, where it belongs
uint8_t challenge_reason(const std::array<uint32_t, 8>& w) {
  if (challenge_reserved(w)) return kMalReserved;
  for (int i = 1; i <= 4; i++) {
    if (w[i] >= logup::kPrime) return kMalChallengeRange;
  }
  if (w[2] == 0 && w[3] == 0 && w[4] == 0) return kMalChallengeBase;
  return 0;
}

bool known_type(uint32_t type) { return type >= kDescStart && type <= kDescChallenge; }

}  // namespace

std::array<uint8_t, 32> Batch::result_bytes(size_t m) const {
  if (config.keccak()) return keccak_results[m];
  if (config.ripemd()) return ripemd_slot_bytes(ripemd_results[m]);
  return state_bytes(results[m]);
}

CheckInput check_input(const Batch& batch, const Memory& memory) {
  CheckInput in;
  in.memory = &memory;
  in.hash = batch.config.hash;
  in.geometry = batch.config.geometry();
  in.result_base = batch.config.result_base;
  in.mult_base = batch.config.mult_base;
  in.model_blocks = &batch.blocks;
  in.model_keccak_blocks = &batch.keccak_blocks;
  in.model_ripemd_blocks = &batch.ripemd_blocks;
  return in;
}

std::array<uint8_t, 32> state_bytes(const State& s) {
  std::array<uint8_t, 32> out;
  for (int i = 0; i < 8; i++) {
    for (int k = 0; k < 4; k++) out[4 * i + k] = static_cast<uint8_t>(s[i] >> (24 - 8 * k));
  }
  return out;
}

std::string hex_state(const State& s) {
  std::string out;
  char buf[12];
  for (uint32_t w : s) {
    std::snprintf(buf, sizeof buf, "%08x", w);
    out += buf;
  }
  return out;
}

bool Region::contains(uint64_t addr, uint64_t n) const {
  if (addr < base) return false;
  const uint64_t offset = addr - base;
  if (stride == 0) return offset + n <= bytes;
  const uint64_t column = offset / stride;
  return column < columns && offset - column * stride + n <= bytes;
}

std::vector<Region> Batch::regions() const {
  if (config.logup) return logup::regions(*this);
  std::vector<Region> out;
  if (checked) {
    const unsigned cb = cell_bytes(config.field);
    if (config.layout == kRowMajor) {
      out.push_back({Region::kTrace, config.trace_base, uint64_t{kCells} * cb * config.height, 0, 1});
    } else {
      out.push_back({Region::kTrace, config.trace_base, uint64_t{cb} * config.height, config.stride, kCells});
    }
    out.push_back({Region::kResult, config.result_base, 32ull * entries.size(), 0, 1});
    out.push_back({Region::kTable, config.mult_base, uint64_t{kTableEntries} * cb, 0, 1});
  }
  out.push_back({Region::kRecord, record_addr, 32, 0, 1});
  return out;
}

std::string Batch::describe() const {
  std::ostringstream os;
  os << "batch at ring index " << start_index << " tag " << config.tag << ": status " << int{status};
  if (config.logup) os << " logUp";
  if (status == kStatusMalformed) os << " reason " << int{reason};
  if (status != kStatusOk) {
    os << " offset " << offset << " error address " << hex(error_addr) << " resp " << int{resp} << " record entries "
       << record_entries;
  }
  os << ", " << kHashNames[config.hash & 3] << ", " << entries.size() << " entries, " << block_count()
     << " blocks, height " << config.height << ", "
     << (config.layout == kRowMajor ? "row-major" : "column-major") << " " << kFieldNames[config.field & 3]
     << (config.montgomery ? " Montgomery" : " canonical");
  return os.str();
}

std::string Batch::stimulus() const {
  std::ostringstream os;
  os << "  batch-start index " << start_index << " count " << config.count << " height " << config.height
     << " stride " << config.stride << " trace " << hex(config.trace_base) << " result " << hex(config.result_base)
     << " table " << hex(config.mult_base) << " tag " << config.tag << (config.logup ? " logUp" : "") << "\n";
  if (config.logup && config.challenge != Challenge{}) {
    os << "  challenge " << hex(config.challenge[0]) << " " << hex(config.challenge[1]) << " "
       << hex(config.challenge[2]) << " " << hex(config.challenge[3]) << "\n";
  }
  for (size_t m = 0; m < entries.size(); m++) {
    const Entry& e = entries[m];
    if (e.cont) {
      os << "  entry " << m << " continuation blocks " << e.blocks << " at " << hex(e.addr) << " chain "
         << hex(e.chain_addr) << "\n";
    } else {
      os << "  entry " << m << " message " << e.length << " bytes at " << hex(e.addr) << "\n";
    }
  }
  os << "  batch-end irq " << config.irq << "\n";
  return os.str();
}

// Descriptor and beat reads

uint8_t Model::read_beat(uint64_t addr) {
  auto it = memory_.read_faults.find(addr & ~uint64_t{31});
  if (it == memory_.read_faults.end()) return 0;
  return it->second.fails(it->second.model_reads++) ? it->second.resp : 0;
}

bool Model::read_desc(const Rings& rings, uint32_t index, std::array<uint32_t, 8>* words, uint8_t* resp) {
  const uint64_t addr = rings.desc_addr(index);
  *resp = read_beat(addr);
  if (*resp) return false;
  for (int i = 0; i < 8; i++) (*words)[i] = memory_.word(addr + 4 * i);
  return true;
}

// Batch-start checks in reason order. Fills the configuration even when the
// descriptor is malformed, so the completion can carry the tag.
bool Model::check_start(const std::array<uint32_t, 8>& w, const Rings& rings, Batch* batch) {
  BatchConfig& c = batch->config;
  const uint32_t type = bits(w[0], 3, 0);
  c.layout = bits(w[0], 4, 4);
  c.field = bits(w[0], 6, 5);
  c.montgomery = bits(w[0], 7, 7);
  c.hash = bits(w[0], 9, 8);
  c.count = bits(w[0], 31, 16);
  c.height = bits(w[1], 22, 0);
  c.stride = w[2];
  c.trace_base = addr48(w[4], bits(w[3], 15, 0));
  c.result_base = addr48(w[5], bits(w[3], 31, 16));
  c.mult_base = addr48(w[6], bits(w[7], 15, 0));
  c.tag = type == kDescStart ? bits(w[7], 31, 16) : 0;
  c.logup = bits(w[0], 10, 10);

  batch->record_entries = type == kDescStart && c.count > c.entry_offset() ? c.entry_count() : 0;

  uint8_t reason = kMalType;
  if (type == kDescStart) reason = start_field_reason(w);
  if (reason == 0) {
    if (c.count < 2 || c.count > rings.dring_size()) {
      reason = kMalCount;
    } else if (c.field == 3 || (c.field == kGoldilocks && c.montgomery)) {
      reason = kMalFieldEncoding;
    } else if (c.layout == kColMajor &&
               (c.stride % 64 != 0 || uint64_t{c.stride} < uint64_t{c.height} * cell_bytes(c.field))) {
      reason = kMalStride;
    } else if ((c.keccak() && !keccak_build) || (c.ripemd() && !ripemd_build)) {
      reason = kMalHashBuild;
    } else if (c.logup && !logup_build) {
      reason = kMalLogupBuild;
    } else if (c.logup && c.field != kBabyBear) {
      reason = kMalLogupField;
    } else if (c.logup && c.layout == kColMajor) {
      reason = kMalLogupLayout;
    }
  }
  if (reason) {
    batch->status = kStatusMalformed;
    batch->reason = reason;
    batch->offset = 0;
    batch->error_addr = rings.desc_addr(batch->start_index);
  }
  return reason == 0;
}

uint8_t Model::check_entry(const std::array<uint32_t, 8>& w, const Batch& batch, Entry* entry) {
  // A batch-start or batch-end inside the batch is a count fault, unless its
  // own fields carry a lower reason
  const uint32_t type = bits(w[0], 3, 0);
  if (!known_type(type)) return kMalType;
  if (type == kDescStart) return below_count(start_field_reason(w));
  if (type == kDescEnd) return end_reserved(w) ? kMalReserved : kMalCount;
  if (type == kDescChallenge) return challenge_reserved(w) ? kMalReserved : kMalChallengePlace;
  entry->cont = type == kDescContinue;
  entry->addr = addr48(w[4], bits(w[5], 15, 0));
  if (!entry->cont) {
    if (bits(w[0], 31, 4) || w[1] || bits(w[3], 31, 1) || bits(w[5], 31, 16) || w[6] || w[7]) return kMalReserved;
    entry->length = uint64_t{w[2]} | uint64_t{w[3] & 1} << 32;
    if (entry->length > (uint64_t{1} << 32)) return kMalLength;
    entry->blocks = batch.config.keccak() ? entry->length / kKecRateBytes + 1 : (entry->length + 72) / 64;
    return 0;
  }
  if (bits(w[0], 31, 4) || w[1] || w[3] || bits(w[5], 31, 16) || bits(w[7], 31, 16)) return kMalReserved;
  entry->chain_addr = addr48(w[6], bits(w[7], 15, 0));
  if (w[6] & 31) return kMalAlign;
  entry->blocks = w[2];
  if (entry->blocks == 0 || entry->blocks > (1u << 26)) return kMalLength;
  const uint64_t result_end = batch.config.result_base + 32ull * batch.config.entry_count();
  if (entry->chain_addr >= batch.config.result_base && entry->chain_addr < result_end) return kMalChainRegion;
  if (batch.config.keccak()) return kMalKeccakCont;
  return 0;
}

// The descriptor at offset count - 1, where only a batch-end belongs
uint8_t Model::check_last(const std::array<uint32_t, 8>& w, const Batch& batch) {
  const uint32_t type = bits(w[0], 3, 0);
  if (!known_type(type)) return kMalType;
  if (type == kDescEnd) return end_reserved(w) ? kMalReserved : 0;
  if (type == kDescStart) return below_count(start_field_reason(w));
  if (type == kDescChallenge) return below_count(challenge_reserved(w) ? kMalReserved : 0);
  Entry entry;
  const uint8_t reason = check_entry(w, batch, &entry);
  return below_count(reason < kMalCount ? reason : 0);
}

// Offset 1 of a logUp batch, where only a challenge belongs. Any other
// descriptor there is reason 16 unless a lower reason of its own applies,
// and at offset count - 1 (a count of 2) a challenge is a count fault.
uint8_t Model::check_challenge_place(const std::array<uint32_t, 8>& w, uint32_t offset, const Batch& batch,
                                     Entry* entry) {
  const uint32_t type = bits(w[0], 3, 0);
  const bool last = offset == batch.config.count - 1;
  if (type == kDescChallenge) return last ? check_last(w, batch) : challenge_reason(w);
  const uint8_t own = last ? check_last(w, batch) : check_entry(w, batch, entry);
  return own ? own : static_cast<uint8_t>(kMalChallengePlace);
}

// Run pass: each entry's descriptor is read again, then its sources, in
// entry order. The blocks of every entry follow.
void Model::run(const Rings& rings, Batch* batch) {
  const uint32_t first = batch->config.entry_offset();
  if (batch->config.logup) {
    // The tag is compared with the challenge of the check pass as the run
    // pass starts, and the run pass reads no challenge
    const BatchConfig& c = batch->config;
    batch->builds = !table.valid || table.challenge != c.challenge || table.montgomery != c.montgomery;
    if (batch->builds) table = {false, c.challenge, c.montgomery};
  }
  for (size_t m = 0; m < batch->entries.size(); m++) {
    const Entry& e = batch->entries[m];
    const uint64_t desc = rings.desc_addr(batch->start_index + static_cast<uint32_t>(m) + first);
    const uint8_t desc_resp = read_beat(desc);
    if (desc_resp) {
      batch->status = kStatusReadError;
      batch->resp = desc_resp;
      batch->offset = static_cast<uint16_t>(m + first);
      batch->error_addr = desc;
      return;
    }
    std::vector<uint64_t> beats;
    if (e.cont) beats.push_back(e.chain_addr);
    const uint64_t bytes = e.cont ? 64 * e.blocks : e.length;
    if (bytes > 0) {
      for (uint64_t b = e.addr & ~uint64_t{31}; b < e.addr + bytes; b += 32) beats.push_back(b);
    }
    for (uint64_t b : beats) {
      const uint8_t resp = read_beat(b);
      if (resp) {
        batch->status = kStatusReadError;
        batch->resp = resp;
        batch->error_addr = b & ~uint64_t{31};
        return;
      }
    }
  }
  if (batch->config.keccak()) {
    load_keccak_blocks(batch);
  } else if (batch->config.ripemd()) {
    load_ripemd_blocks(batch);
  } else {
    load_blocks(batch);
  }
}

void Model::load_blocks(Batch* batch) {
  std::vector<Row> scratch(kBlockRows);
  batch->counts.fill(0);
  for (size_t m = 0; m < batch->entries.size(); m++) {
    Entry& e = batch->entries[m];
    e.first_block = batch->blocks.size();
    std::vector<uint8_t> data;
    State h = kSha256Iv;
    if (e.cont) {
      data.resize(64 * e.blocks);
      memory_.read(e.addr, data.data(), data.size());
      uint8_t chain[32];
      memory_.read(e.chain_addr, chain, 32);
      for (int i = 0; i < 8; i++) {
        h[i] = uint32_t{chain[4 * i]} << 24 | uint32_t{chain[4 * i + 1]} << 16 | uint32_t{chain[4 * i + 2]} << 8 |
               chain[4 * i + 3];
      }
    } else {
      data.resize(64 * e.blocks, 0);
      memory_.read(e.addr, data.data(), e.length);
      data[e.length] = 0x80;
      const uint64_t bit_length = e.length * 8;
      for (int k = 0; k < 8; k++) data[data.size() - 1 - k] = static_cast<uint8_t>(bit_length >> (8 * k));
    }
    for (uint64_t k = 0; k < e.blocks; k++) {
      Block block;
      block.h_in = h;
      for (int i = 0; i < 16; i++) {
        const uint8_t* p = &data[64 * k + 4 * i];
        block.m[i] = uint32_t{p[0]} << 24 | uint32_t{p[1]} << 16 | uint32_t{p[2]} << 8 | p[3];
      }
      block.control.first = k == 0;
      block.control.last = k + 1 == e.blocks;
      block.control.cont = e.cont;
      block.control.slot = static_cast<uint16_t>(m);
      h = block_rows(block, scratch.data(), &batch->counts);
      batch->blocks.push_back(block);
    }
    batch->results.push_back(h);
  }
}

// Keccak batches hold message entries only, since the check pass rejects a
// continuation
void Model::load_keccak_blocks(Batch* batch) {
  std::vector<Row> scratch(kKecBlockRows);
  batch->counts.fill(0);
  for (size_t m = 0; m < batch->entries.size(); m++) {
    Entry& e = batch->entries[m];
    e.first_block = batch->keccak_blocks.size();
    std::vector<uint8_t> data(e.length);
    memory_.read(e.addr, data.data(), e.length);
    const auto padded = keccak_pad(data.data(), e.length, batch->config.hash);
    KecState state{};
    for (size_t k = 0; k < padded.size(); k++) {
      KecBlock block;
      block.s_in = state;
      block.m = padded[k];
      block.first = k == 0;
      block.last = k + 1 == padded.size();
      block.slot = static_cast<uint16_t>(m);
      state = keccak_block_rows(block, scratch.data(), &batch->counts);
      batch->keccak_blocks.push_back(block);
    }
    std::array<uint8_t, 32> digest;
    for (int i = 0; i < 32; i++) digest[i] = static_cast<uint8_t>(state[i / 8] >> (8 * (i % 8)));
    batch->keccak_results.push_back(digest);
  }
}

void Model::load_ripemd_blocks(Batch* batch) {
  std::vector<Row> scratch(kRmdBlockRows);
  batch->counts.fill(0);
  for (size_t m = 0; m < batch->entries.size(); m++) {
    Entry& e = batch->entries[m];
    e.first_block = batch->ripemd_blocks.size();
    std::vector<RmdWords> words;
    RmdState h = kRipemdIv;
    if (e.cont) {
      std::vector<uint8_t> data(64 * e.blocks);
      memory_.read(e.addr, data.data(), data.size());
      words.resize(e.blocks);
      for (uint64_t k = 0; k < e.blocks; k++) {
        for (int i = 0; i < 16; i++) {
          const uint8_t* p = &data[64 * k + 4 * i];
          words[k][i] = uint32_t{p[0]} | uint32_t{p[1]} << 8 | uint32_t{p[2]} << 16 | uint32_t{p[3]} << 24;
        }
      }

      // Only the first 20 bytes of the chaining-state beat count
      uint8_t chain[20];
      memory_.read(e.chain_addr, chain, 20);
      for (int i = 0; i < 5; i++) {
        h[i] = uint32_t{chain[4 * i]} | uint32_t{chain[4 * i + 1]} << 8 | uint32_t{chain[4 * i + 2]} << 16 |
               uint32_t{chain[4 * i + 3]} << 24;
      }
    } else {
      std::vector<uint8_t> data(e.length);
      memory_.read(e.addr, data.data(), e.length);
      words = ripemd_pad(data.data(), e.length);
    }
    for (uint64_t k = 0; k < e.blocks; k++) {
      RmdBlock block;
      block.h_in = h;
      block.x = words[k];
      block.control.first = k == 0;
      block.control.last = k + 1 == e.blocks;
      block.control.cont = e.cont;
      block.control.slot = static_cast<uint16_t>(m);
      h = ripemd_block_rows(block, scratch.data(), &batch->counts);
      batch->ripemd_blocks.push_back(block);
    }
    batch->ripemd_results.push_back(h);
  }
}

// Finds where the ring resumes after a batch that ended with an error
void Model::resume(Rings& rings, Batch* batch, uint32_t s, uint32_t n, bool end_read) {
  const uint32_t mask = rings.dring_mask();
  if (end_read) {
    batch->next_head = (s + n) & mask;
    return;
  }
  for (uint32_t i = (s + 1) & mask; i != rings.dring_tail; i = (i + 1) & mask) {
    std::array<uint32_t, 8> w;
    uint8_t resp;
    if (!read_desc(rings, i, &w, &resp)) {
      batch->halts = true;
      batch->next_head = s;
      return;
    }
    const uint32_t type = bits(w[0], 3, 0);
    if (type == kDescStart) {
      batch->next_head = i;
      return;
    }
    if (type == kDescEnd) {
      batch->next_head = (i + 1) & mask;
      return;
    }
  }
  batch->next_head = rings.dring_tail;
  batch->halts = true;
}

void Model::finish(Rings& rings, Batch* batch, const Injection& injection) {
  if (batch->status == kStatusOk || batch->status == kStatusReadError) {
    if (injection.write_error && batch->status == kStatusOk) {
      batch->status = kStatusWriteError;
      batch->resp = injection.write_resp;
      batch->error_addr = injection.write_addr;
    } else if (injection.abort && batch->status == kStatusOk) {
      batch->status = kStatusAborted;
    }
  }
  const bool ok = batch->status == kStatusOk;
  if (!ok) {
    batch->blocks.clear();
    batch->results.clear();
    batch->keccak_blocks.clear();
    batch->keccak_results.clear();
    batch->ripemd_blocks.clear();
    batch->ripemd_results.clear();
    batch->counts.fill(0);
  }

  batch->record_addr = rings.record_addr();
  const uint32_t phase = ((rings.cring_tail >> rings.cring_log2) & 1) ^ 1;
  auto& r = batch->record;
  r[0] = batch->status | uint32_t{instance_id} << 8 | uint32_t{batch->config.tag} << 16;
  r[1] = batch->start_index & (rings.dring_size() - 1);
  r[2] = static_cast<uint32_t>(batch->real_rows());
  r[3] = batch->record_entries;
  r[4] = batch->offset | uint32_t{batch->reason} << 16 | uint32_t{batch->resp} << 24;
  r[5] = static_cast<uint32_t>(batch->error_addr);
  r[6] = static_cast<uint32_t>(batch->error_addr >> 32) & 0xffff;
  r[7] = phase;
  batch->record_care.fill(0xffffffff);

  batch->irq_bits = 0;
  if ((ok && batch->config.irq) || !ok) batch->irq_bits |= 1;
  if (!ok) batch->irq_bits |= 2;
  if (injection.record_write_error) {
    batch->irq_bits = 2 | 4;
    batch->halts = true;
    batch->next_head = batch->start_index;
    rings.halted = true;
    return;
  }
  if (batch->halts) batch->irq_bits |= 4;
  rings.cring_tail = (rings.cring_tail + 1) & (2 * rings.cring_size() - 1);
  rings.dring_head = batch->next_head;
  rings.halted = batch->halts;
}

bool Model::next(Rings& rings, Batch* batch, const Injection& injection) {
  *batch = Batch();
  if (rings.halted || rings.dring_log2 < 1 || rings.dring_log2 > 16 || rings.pending() == 0) return false;
  const uint32_t mask = rings.dring_mask();
  const uint32_t s = rings.dring_head;
  batch->start_index = s;

  std::array<uint32_t, 8> w;
  uint8_t resp;
  if (!read_desc(rings, s, &w, &resp)) {
    // Unreadable batch-start: one re-read for its count, then a forward search
    batch->status = kStatusReadError;
    batch->resp = resp;
    batch->error_addr = rings.desc_addr(s);
    std::array<uint32_t, 8> again;
    if (!read_desc(rings, s, &again, &resp)) {
      batch->halts = true;
      batch->next_head = s;
    } else {
      resume(rings, batch, s, 0, false);
    }
    finish(rings, batch, injection);
    return true;
  }
  if (!check_start(w, rings, batch)) {
    resume(rings, batch, s, 0, false);
    finish(rings, batch, injection);
    return true;
  }
  const uint32_t n = batch->config.count;
  if (n > rings.pending()) return false;

  // Check pass
  bool end_read = false;
  uint64_t blocks = 0;
  for (uint32_t k = 1; k < n; k++) {
    const uint32_t index = (s + k) & mask;
    if (!read_desc(rings, index, &w, &resp)) {
      batch->status = kStatusReadError;
      batch->resp = resp;
      batch->offset = static_cast<uint16_t>(k);
      batch->error_addr = rings.desc_addr(index);
      break;
    }
    const uint32_t type = bits(w[0], 3, 0);
    uint8_t reason = 0;
    if (k == n - 1) end_read = type == kDescEnd;
    if (batch->config.logup && k == 1) {
      Entry unused;
      reason = check_challenge_place(w, k, *batch, &unused);
      if (!reason) batch->config.challenge = {w[1], w[2], w[3], w[4]};
    } else if (k == n - 1) {
      reason = check_last(w, *batch);
      batch->config.irq = bits(w[0], 4, 4);
    } else {
      Entry entry;
      reason = check_entry(w, *batch, &entry);
      if (!reason) {
        batch->entries.push_back(entry);
        blocks += entry.blocks;
      }
    }
    if (reason) {
      batch->status = kStatusMalformed;
      batch->reason = reason;
      batch->offset = static_cast<uint16_t>(k);
      batch->error_addr = rings.desc_addr(index);
      break;
    }
    // The pass stops at the entry that takes the rows over the height
    if (blocks * batch->config.block_rows() > batch->config.height) {
      batch->status = kStatusOverflow;
      batch->offset = static_cast<uint16_t>(k);
      batch->error_addr = rings.desc_addr(index);
      break;
    }
  }
  if (batch->status == kStatusOk) {
    batch->checked = true;
    run(rings, batch);
    if (batch->builds) table.valid = batch->status == kStatusOk && !injection.write_error && !injection.abort;
  }

  if (batch->status == kStatusOk && !injection.write_error && !injection.abort) {
    batch->next_head = (s + n) & mask;
  } else {
    resume(rings, batch, s, n, end_read);
  }
  finish(rings, batch, injection);
  return true;
}

// Expected image

void encode_row(const BatchConfig& config, const Row& row, uint8_t* out) {
  const unsigned cb = cell_bytes(config.field);
  for (int c = 0; c < kCells; c++) {
    const uint64_t v = encode_cell(config.field, config.montgomery, row[c]);
    for (unsigned k = 0; k < cb; k++) out[c * cb + k] = static_cast<uint8_t>(v >> (8 * k));
  }
}

void for_each_write(const Batch& batch,
                    const std::function<void(Region::Kind, uint64_t, const uint8_t*, uint64_t)>& sink) {
  const BatchConfig& config = batch.config;
  const TraceGeometry geometry = config.geometry();
  const unsigned cb = cell_bytes(config.field);
  std::vector<Row> rows(kBlockRows);
  std::vector<uint8_t> bytes(kCells * cb);

  auto emit_row = [&](uint64_t r, const Row& row) {
    encode_row(config, row, bytes.data());
    if (config.layout == kRowMajor) {
      sink(Region::kTrace, geometry.cell_addr(r, 0), bytes.data(), bytes.size());
    } else {
      for (int c = 0; c < kCells; c++) sink(Region::kTrace, geometry.cell_addr(r, c), &bytes[c * cb], cb);
    }
  };

  uint64_t r = 0;
  for (const Block& block : batch.blocks) {
    block_rows(block, rows.data(), nullptr);
    for (int k = 0; k < kBlockRows; k++) emit_row(r++, rows[k]);
  }
  if (!batch.keccak_blocks.empty()) rows.resize(kKecBlockRows);
  for (const KecBlock& block : batch.keccak_blocks) {
    keccak_block_rows(block, rows.data(), nullptr);
    for (int k = 0; k < kKecBlockRows; k++) emit_row(r++, rows[k]);
  }
  for (const RmdBlock& block : batch.ripemd_blocks) {
    ripemd_block_rows(block, rows.data(), nullptr);
    for (int k = 0; k < kRmdBlockRows; k++) emit_row(r++, rows[k]);
  }
  Row zero{};
  for (; r < config.height; r++) emit_row(r, zero);

  for (size_t m = 0; m < batch.result_count(); m++) {
    const auto digest = batch.result_bytes(m);
    sink(Region::kResult, config.result_base + 32 * m, digest.data(), 32);
  }

  std::vector<uint8_t> table(kTableEntries * cb);
  for (int i = 0; i < kTableEntries; i++) {
    const uint64_t v = encode_cell(config.field, config.montgomery, batch.counts[i]);
    for (unsigned k = 0; k < cb; k++) table[i * cb + k] = static_cast<uint8_t>(v >> (8 * k));
  }
  sink(Region::kTable, config.mult_base, table.data(), table.size());
}

void write_image(const Batch& batch, Memory& memory) {
  for_each_write(batch, [&](Region::Kind, uint64_t addr, const uint8_t* data, uint64_t n) {
    memory.write(addr, data, n);
  });
}

std::string compare_image(const Batch& batch, const Memory& memory) {
  std::string result;
  std::vector<uint8_t> seen;
  const unsigned cb = cell_bytes(batch.config.field);
  const TraceGeometry geometry = batch.config.geometry();
  for_each_write(batch, [&](Region::Kind kind, uint64_t addr, const uint8_t* data, uint64_t n) {
    if (!result.empty()) return;
    seen.resize(n);
    memory.read(addr, seen.data(), n);
    if (std::memcmp(seen.data(), data, n) == 0) return;
    uint64_t k = 0;
    while (seen[k] == data[k]) k++;
    std::ostringstream os;
    const uint64_t at = addr + k;
    if (kind == Region::kTrace) {
      // Find the cell holding the byte
      uint64_t row, cell;
      if (batch.config.layout == kRowMajor) {
        row = (at - geometry.base) / (uint64_t{kCells} * cb);
        cell = (at - geometry.base) / cb % kCells;
      } else {
        cell = (at - geometry.base) / geometry.stride;
        row = (at - geometry.base - cell * geometry.stride) / cb;
      }
      const uint64_t cell_addr = geometry.cell_addr(row, static_cast<unsigned>(cell));
      uint64_t expected = 0, got = 0;
      for (unsigned b = 0; b < cb; b++) {
        expected |= uint64_t{data[cell_addr - addr + b]} << (8 * b);
        got |= uint64_t{memory.byte(cell_addr + b)} << (8 * b);
      }
      os << "trace row " << row << " cell " << cell << " (group " << cell / 8 << " lane " << cell % 8 << ") at "
         << hex(cell_addr) << ": expected " << hex(expected) << " seen " << hex(got);
    } else if (kind == Region::kResult) {
      const uint64_t slot = (at - batch.config.result_base) / 32;
      os << "result slot " << slot << " at " << hex(addr) << ": expected ";
      char buf[4];
      for (uint8_t b : batch.result_bytes(slot)) {
        std::snprintf(buf, sizeof buf, "%02x", b);
        os << buf;
      }
      os << " seen ";
      for (int b = 0; b < 32; b++) {
        std::snprintf(buf, sizeof buf, "%02x", seen[b]);
        os << buf;
      }
    } else {
      const uint64_t entry = (at - batch.config.mult_base) / cb;
      uint64_t expected = 0, got = 0;
      for (unsigned b = 0; b < cb; b++) {
        expected |= uint64_t{data[entry * cb + b]} << (8 * b);
        got |= uint64_t{seen[entry * cb + b]} << (8 * b);
      }
      os << "table entry " << entry << " at " << hex(addr + entry * cb) << ": expected " << hex(expected) << " ("
         << batch.counts[entry] << " lookups) seen " << hex(got);
    }
    result = os.str();
  });
  return result;
}

}  // namespace gw
