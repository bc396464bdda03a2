// Sparse byte memory shared by the model, the checker and the AXI models
#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <unordered_map>

namespace gw {

// A beat that answers with an error response. The first skip reads are
// clean, then times reads fail and the beat reads clean again; a negative
// times fails every read after the skipped ones. The AXI model and the
// reference model count their reads apart, so each sees the same sequence.
struct ReadFault {
  uint8_t resp = 2;
  int times = -1;
  int skip = 0;
  int axi_reads = 0;
  mutable int model_reads = 0;

  bool fails(int read) const { return read >= skip && (times < 0 || read < skip + times); }
};

class Memory {
 public:
  static constexpr uint64_t kPageBytes = 4096;
  static constexpr uint64_t kBeatBytes = 32;

  uint8_t byte(uint64_t addr) const;
  void read(uint64_t addr, void* dst, uint64_t n) const;
  void write(uint64_t addr, const void* src, uint64_t n);
  uint32_t word(uint64_t addr) const;
  void set_word(uint64_t addr, uint32_t value);

  // Forget every page wholly inside [addr, addr + n)
  void release(uint64_t addr, uint64_t n);
  void clear() { pages_.clear(); }
  size_t pages() const { return pages_.size(); }

  // Returns the response of one read of the beat at addr and uses up a
  // counted fault. Zero is OKAY.
  uint8_t take_read_fault(uint64_t addr);
  std::map<uint64_t, ReadFault> read_faults;

  // Unwritten bytes read as a hash of their address, so a read from the
  // wrong place rarely looks right.
  static uint8_t background(uint64_t addr);

 private:
  using Page = std::unique_ptr<uint8_t[]>;
  uint8_t* page(uint64_t addr);
  const uint8_t* find(uint64_t addr) const;
  std::unordered_map<uint64_t, Page> pages_;
};

}  // namespace gw
