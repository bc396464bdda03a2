#define OPENSSL_SUPPRESS_DEPRECATED
#include "stimulus.h"

#include <openssl/evp.h>
#include <openssl/ripemd.h>
#include <openssl/sha.h>

#include <cstdio>
#include <cstring>
#include <sstream>
#include <stdexcept>

#include "logup.h"

namespace gw {

Desc desc_start(const BatchConfig& c) {
  Desc w{};
  w[0] = kDescStart | c.layout << 4 | c.field << 5 | uint32_t{c.montgomery} << 7 | (c.hash & 3) << 8 |
         uint32_t{c.logup} << 10 | c.count << 16;
  w[1] = c.height;
  w[2] = c.stride;
  w[3] = static_cast<uint32_t>(c.trace_base >> 32 & 0xffff) | static_cast<uint32_t>(c.result_base >> 32 & 0xffff) << 16;
  w[4] = static_cast<uint32_t>(c.trace_base);
  w[5] = static_cast<uint32_t>(c.result_base);
  w[6] = static_cast<uint32_t>(c.mult_base);
  w[7] = static_cast<uint32_t>(c.mult_base >> 32 & 0xffff) | uint32_t{c.tag} << 16;
  return w;
}

Desc desc_message(uint64_t addr, uint64_t length) {
  Desc w{};
  w[0] = kDescMessage;
  w[2] = static_cast<uint32_t>(length);
  w[3] = static_cast<uint32_t>(length >> 32 & 1);
  w[4] = static_cast<uint32_t>(addr);
  w[5] = static_cast<uint32_t>(addr >> 32 & 0xffff);
  return w;
}

Desc desc_continue(uint64_t addr, uint64_t blocks, uint64_t chain_addr) {
  Desc w{};
  w[0] = kDescContinue;
  w[2] = static_cast<uint32_t>(blocks);
  w[4] = static_cast<uint32_t>(addr);
  w[5] = static_cast<uint32_t>(addr >> 32 & 0xffff);
  w[6] = static_cast<uint32_t>(chain_addr);
  w[7] = static_cast<uint32_t>(chain_addr >> 32 & 0xffff);
  return w;
}

Desc desc_end(bool irq) {
  Desc w{};
  w[0] = kDescEnd | uint32_t{irq} << 4;
  return w;
}

Desc desc_challenge(const Challenge& alpha) {
  Desc w{};
  w[0] = kDescChallenge;
  for (int i = 0; i < 4; i++) w[1 + i] = alpha[i];
  return w;
}

uint64_t Allocator::take(uint64_t bytes, uint64_t align, uint64_t offset) {
  uint64_t addr = (next_ + align - 1) / align * align + offset;
  if (addr < next_) addr += align;
  if (addr + bytes > limit_) throw std::runtime_error("test address window exhausted");
  next_ = addr + bytes;
  return addr;
}

void Stimulus::fill(uint64_t addr, uint64_t n) {
  std::vector<uint8_t> bytes(n);
  for (auto& b : bytes) b = static_cast<uint8_t>(rng_());
  memory_.write(addr, bytes.data(), n);
}

BatchSpec Stimulus::random_spec(int min_messages, int max_messages, uint64_t max_length, int layout, int field,
                                bool montgomery, double cont_share, int hash) {
  BatchSpec spec;
  spec.layout = layout;
  spec.field = field;
  spec.montgomery = montgomery;
  spec.hash = hash;
  const uint64_t block_bytes = hash == kHashSha256 || hash == kHashRipemd160 ? 64 : kKecRateBytes;
  spec.tag = static_cast<uint16_t>(rng_());
  spec.irq = rng_() & 1;
  spec.high_addresses = rng_() & 1;
  const int n = static_cast<int>(random(min_messages, max_messages));
  std::uniform_real_distribution<double> share(0, 1);
  for (int i = 0; i < n; i++) {
    EntrySpec e;
    if (share(rng_) < cont_share) {
      e.cont = true;
      e.blocks = random(1, std::max<uint64_t>(1, max_length / 64));
    } else {
      // Favour the lengths around block boundaries
      switch (rng_() % 4) {
        case 0: e.length = random(0, 3) * block_bytes + random(block_bytes - 12, block_bytes); break;
        default: e.length = random(0, max_length); break;
      }
      e.length = std::min(e.length, max_length);
    }
    spec.entries.push_back(e);
  }
  return spec;
}

std::vector<Desc> Stimulus::build(const BatchSpec& spec, BatchConfig* config_out) {
  BatchConfig c;
  c.layout = spec.layout;
  c.field = spec.field;
  c.montgomery = spec.montgomery;
  c.hash = spec.hash;
  c.tag = spec.tag;
  c.irq = spec.irq;
  c.count = static_cast<uint32_t>(spec.entries.size() + 2);

  if (spec.high_addresses && alloc_.room() > (uint64_t{8} << 32)) {
    // Start on a fresh 4 GiB boundary, so the upper address fields change
    alloc_.take(0, uint64_t{1} << 32);
  }

  std::vector<Desc> descs;
  std::vector<Desc> entry_descs;
  uint64_t blocks = 0;
  for (const EntrySpec& e : spec.entries) {
    const uint64_t bytes = e.cont ? 64 * e.blocks : e.length;
    const uint64_t addr = e.offset >= 0 ? alloc_.take(bytes + 64, 4096, static_cast<uint64_t>(e.offset))
                                        : alloc_.take(bytes + 64, 1, random(0, 63));
    fill(addr, bytes);
    if (e.cont) {
      const uint64_t chain = alloc_.take(32, 32);
      fill(chain, 32);
      entry_descs.push_back(desc_continue(addr, e.blocks, chain));
      blocks += e.blocks;
    } else {
      entry_descs.push_back(desc_message(addr, e.length));
      blocks += c.keccak() ? e.length / kKecRateBytes + 1 : (e.length + 72) / 64;
    }
  }

  const uint64_t real_rows = blocks * c.block_rows();
  if (spec.height >= 0) {
    c.height = static_cast<uint32_t>(spec.height);
  } else {
    const uint64_t extra = spec.extra_rows >= 0 ? static_cast<uint64_t>(spec.extra_rows) : random(0, 40);
    c.height = static_cast<uint32_t>(std::max<uint64_t>(kMinHeight, real_rows + extra));
  }
  const unsigned cb = cell_bytes(c.field == 3 ? 0 : c.field);
  if (c.layout == kColMajor) {
    c.stride = static_cast<uint32_t>((uint64_t{c.height} * cb + 63) / 64 * 64 + 64 * random(0, 2));
    c.trace_base = alloc_.take(uint64_t{c.stride} * kCells, 64);
  } else {
    c.stride = static_cast<uint32_t>(rng_());
    c.trace_base = alloc_.take(uint64_t{kCells} * cb * c.height, 64);
  }
  c.result_base = alloc_.take(32 * spec.entries.size() + 32, 32);
  c.mult_base = alloc_.take(uint64_t{kTableEntries} * cb, 32);
  if (config_out) *config_out = c;

  descs.push_back(desc_start(c));
  descs.insert(descs.end(), entry_descs.begin(), entry_descs.end());
  descs.push_back(desc_end(c.irq));
  return descs;
}

std::vector<Desc> Stimulus::logup(const std::vector<Desc>& trace, const LogupSpec& spec, BatchConfig* config_out) {
  const Desc& start = trace.front();
  BatchConfig c;
  c.hash = static_cast<int>(start[0] >> 8 & 3);
  c.height = start[1] & 0x7fffff;
  c.stride = static_cast<uint32_t>(rng_());
  c.montgomery = spec.montgomery;
  c.logup = true;
  c.challenge = spec.challenge;
  c.tag = spec.tag;
  c.irq = spec.irq;
  c.count = static_cast<uint32_t>(trace.size() + 1);
  c.trace_base = alloc_.take(4ull * logup::helper_width(c.hash) * c.height, 64);
  if (spec.same_results) {
    c.result_base = uint64_t{start[5]} | uint64_t{start[3] >> 16} << 32;
  } else {
    c.result_base = alloc_.take(32 * (trace.size() - 2) + 32, 32);
  }
  c.mult_base = alloc_.take(logup::kSideBytes, 32);
  if (config_out) *config_out = c;

  std::vector<Desc> descs;
  descs.push_back(desc_start(c));
  descs.push_back(desc_challenge(c.challenge));
  descs.insert(descs.end(), trace.begin() + 1, trace.end() - 1);
  descs.push_back(desc_end(c.irq));
  return descs;
}

Challenge Stimulus::random_challenge() {
  Challenge alpha;
  do {
    for (uint32_t& a : alpha) a = static_cast<uint32_t>(random(0, logup::kPrime - 1));
  } while (alpha[1] == 0 && alpha[2] == 0 && alpha[3] == 0);
  return alpha;
}

void post(Memory& memory, Rings& rings, const std::vector<Desc>& descs) {
  for (const Desc& d : descs) {
    const uint64_t addr = rings.desc_addr(rings.dring_tail);
    for (int i = 0; i < 8; i++) memory.set_word(addr + 4 * i, d[i]);
    rings.dring_tail = (rings.dring_tail + 1) & rings.dring_mask();
  }
}

namespace {

std::string hex_bytes(const uint8_t* b, int n) {
  std::string out;
  char buf[4];
  for (int i = 0; i < n; i++) {
    std::snprintf(buf, sizeof buf, "%02x", b[i]);
    out += buf;
  }
  return out;
}

}  // namespace

std::string openssl_keccak(int hash, const uint8_t* data, uint64_t n, uint8_t* digest) {
  EVP_MD* fetched = nullptr;
  const EVP_MD* md = EVP_sha3_256();
  if (hash == kHashKeccak256) {
    fetched = EVP_MD_fetch(nullptr, "KECCAK-256", nullptr);
    if (!fetched) return "OpenSSL has no KECCAK-256 digest";
    md = fetched;
  }
  unsigned size = 0;
  const int ok = EVP_Digest(data, n, digest, &size, md, nullptr);
  EVP_MD_free(fetched);
  return ok && size == 32 ? "" : "OpenSSL digest failed";
}

std::string openssl_ripemd(const uint8_t* data, uint64_t n, const uint8_t* chain, uint8_t* slot) {
  std::memset(slot, 0, 32);
  if (!chain) {
    unsigned size = 0;
    const int ok = EVP_Digest(data, n, slot, &size, EVP_ripemd160(), nullptr);
    return ok && size == 20 ? "" : "OpenSSL RIPEMD-160 digest failed";
  }

  // Continuation: unpadded blocks from the chaining state's first 20 bytes
  if (n % 64) return "continuation data is not whole blocks";
  RIPEMD160_CTX ctx;
  RIPEMD160_Init(&ctx);
  uint32_t* words[5] = {&ctx.A, &ctx.B, &ctx.C, &ctx.D, &ctx.E};
  for (int i = 0; i < 5; i++) {
    *words[i] = uint32_t{chain[4 * i]} | uint32_t{chain[4 * i + 1]} << 8 | uint32_t{chain[4 * i + 2]} << 16 |
                uint32_t{chain[4 * i + 3]} << 24;
  }
  for (uint64_t k = 0; k < n / 64; k++) RIPEMD160_Transform(&ctx, data + 64 * k);
  for (int i = 0; i < 5; i++) {
    for (int k = 0; k < 4; k++) slot[4 * i + k] = static_cast<uint8_t>(*words[i] >> (8 * k));
  }
  return "";
}

std::string check_digests(const Batch& batch, const Memory& sources, const Memory* written) {
  for (size_t m = 0; m < batch.entries.size(); m++) {
    const Entry& e = batch.entries[m];
    uint8_t digest[32];
    std::vector<uint8_t> data(e.cont ? 64 * e.blocks : e.length);
    sources.read(e.addr, data.data(), data.size());
    if (batch.config.keccak()) {
      const std::string error = openssl_keccak(batch.config.hash, data.data(), data.size(), digest);
      if (!error.empty()) return error;
    } else if (batch.config.hash == kHashRipemd160) {
      uint8_t chain[32];
      if (e.cont) sources.read(e.chain_addr, chain, 32);
      const std::string error = openssl_ripemd(data.data(), data.size(), e.cont ? chain : nullptr, digest);
      if (!error.empty()) return error;
    } else if (e.cont) {
      uint8_t chain[32];
      sources.read(e.chain_addr, chain, 32);
      SHA256_CTX ctx;
      SHA256_Init(&ctx);
      for (int i = 0; i < 8; i++) {
        ctx.h[i] = uint32_t{chain[4 * i]} << 24 | uint32_t{chain[4 * i + 1]} << 16 | uint32_t{chain[4 * i + 2]} << 8 |
                   chain[4 * i + 3];
      }
      for (uint64_t k = 0; k < e.blocks; k++) SHA256_Transform(&ctx, &data[64 * k]);
      for (int i = 0; i < 8; i++) {
        for (int k = 0; k < 4; k++) digest[4 * i + k] = static_cast<uint8_t>(ctx.h[i] >> (24 - 8 * k));
      }
    } else {
      SHA256(data.data(), data.size(), digest);
    }
    std::ostringstream os;
    if (m < batch.result_count()) {
      const auto model = batch.result_bytes(m);
      if (std::memcmp(model.data(), digest, 32) != 0) {
        os << "entry " << m << ": model " << hex_bytes(model.data(), 32) << " OpenSSL " << hex_bytes(digest, 32);
        return os.str();
      }
    }
    if (written) {
      uint8_t slot[32];
      written->read(batch.config.result_base + 32 * m, slot, 32);
      if (std::memcmp(slot, digest, 32) != 0) {
        os << "result slot " << m << ": written " << hex_bytes(slot, 32) << " OpenSSL " << hex_bytes(digest, 32);
        return os.str();
      }
    }
  }
  return "";
}

}  // namespace gw
