// Constraint checker for an emitted trace, from the trace layout alone
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "keccak.h"
#include "memory.h"
#include "ripemd.h"
#include "trace.h"

namespace gw {

struct CheckInput {
  const Memory* memory = nullptr;
  int hash = kHashSha256;  // the batch-start's hash picks the row kind
  TraceGeometry geometry;
  uint64_t result_base = 0;
  uint64_t mult_base = 0;
  // Values the trace leaves free: W[t] for t < 16 and the chaining state of a
  // continuation's first block. Compared when given.
  const std::vector<Block>* model_blocks = nullptr;
  // The message lanes of every Keccak block, compared when given
  const std::vector<KecBlock>* model_keccak_blocks = nullptr;
  // X[i] of every RIPEMD-160 block and the chaining state of a continuation's
  // first block, compared when given
  const std::vector<RmdBlock>* model_ripemd_blocks = nullptr;
};

struct CheckReport {
  bool ok = true;
  int64_t row = -1;
  int group = -1;
  int lane = -1;
  std::string rule;
  std::string detail;

  uint64_t blocks = 0;
  uint64_t entries = 0;
  Counts recount{};
  std::vector<State> results;
  std::vector<std::array<uint8_t, 32>> keccak_results;
  std::vector<RmdState> ripemd_results;

  std::string message() const;
};

CheckReport check_trace(const CheckInput& input);

}  // namespace gw
