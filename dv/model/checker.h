// Constraint checker for an emitted trace, from the trace layout alone
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "memory.h"
#include "trace.h"

namespace gw {

struct CheckInput {
  const Memory* memory = nullptr;
  TraceGeometry geometry;
  uint64_t result_base = 0;
  uint64_t mult_base = 0;
  // Values the trace leaves free: W[t] for t < 16 and the chaining state of a
  // continuation's first block. Compared when given.
  const std::vector<Block>* model_blocks = nullptr;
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

  std::string message() const;
};

CheckReport check_trace(const CheckInput& input);

}  // namespace gw
