#include "memory.h"

#include <algorithm>
#include <cstring>

namespace gw {

uint8_t Memory::background(uint64_t addr) {
  uint64_t x = (addr + 0x51ed2701) * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  return static_cast<uint8_t>((x * 0xbf58476d1ce4e5b9ull) >> 56);
}

uint8_t* Memory::page(uint64_t addr) {
  Page& slot = pages_[addr / kPageBytes];
  if (!slot) {
    slot.reset(new uint8_t[kPageBytes]);
    uint64_t base = addr & ~(kPageBytes - 1);
    for (uint64_t i = 0; i < kPageBytes; i++) slot[i] = background(base + i);
  }
  return slot.get();
}

const uint8_t* Memory::find(uint64_t addr) const {
  auto it = pages_.find(addr / kPageBytes);
  return it == pages_.end() ? nullptr : it->second.get();
}

uint8_t Memory::byte(uint64_t addr) const {
  const uint8_t* p = find(addr);
  return p ? p[addr % kPageBytes] : background(addr);
}

void Memory::read(uint64_t addr, void* dst, uint64_t n) const {
  uint8_t* out = static_cast<uint8_t*>(dst);
  while (n > 0) {
    uint64_t offset = addr % kPageBytes;
    uint64_t chunk = std::min(n, kPageBytes - offset);
    const uint8_t* p = find(addr);
    if (p) {
      std::memcpy(out, p + offset, chunk);
    } else {
      for (uint64_t i = 0; i < chunk; i++) out[i] = background(addr + i);
    }
    addr += chunk;
    out += chunk;
    n -= chunk;
  }
}

void Memory::write(uint64_t addr, const void* src, uint64_t n) {
  const uint8_t* in = static_cast<const uint8_t*>(src);
  while (n > 0) {
    uint64_t offset = addr % kPageBytes;
    uint64_t chunk = std::min(n, kPageBytes - offset);
    std::memcpy(page(addr) + offset, in, chunk);
    addr += chunk;
    in += chunk;
    n -= chunk;
  }
}

uint32_t Memory::word(uint64_t addr) const {
  uint8_t b[4];
  read(addr, b, 4);
  return b[0] | b[1] << 8 | b[2] << 16 | static_cast<uint32_t>(b[3]) << 24;
}

void Memory::set_word(uint64_t addr, uint32_t value) {
  uint8_t b[4] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8),
                  static_cast<uint8_t>(value >> 16), static_cast<uint8_t>(value >> 24)};
  write(addr, b, 4);
}

void Memory::release(uint64_t addr, uint64_t n) {
  uint64_t first = (addr + kPageBytes - 1) / kPageBytes;
  uint64_t end = (addr + n) / kPageBytes;
  if (end - first > pages_.size()) {
    for (auto it = pages_.begin(); it != pages_.end();) {
      it = (it->first >= first && it->first < end) ? pages_.erase(it) : std::next(it);
    }
  } else {
    for (uint64_t p = first; p < end; p++) pages_.erase(p);
  }
}

uint8_t Memory::take_read_fault(uint64_t addr) {
  auto it = read_faults.find(addr & ~(kBeatBytes - 1));
  if (it == read_faults.end()) return 0;
  return it->second.fails(it->second.axi_reads++) ? it->second.resp : 0;
}

}  // namespace gw
