// The harness has its own main, so the coverage data is written from the
// final block of gw_cov_dump, to the file named by GW_COVERAGE_FILE.
#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void gw_coverage_write() {
  const char* path = std::getenv("GW_COVERAGE_FILE");
  VerilatedContext* context = Verilated::threadContextp();
  if (!context) context = Verilated::lastContextp();
  context->coveragep()->write(path ? path : "coverage.dat");
}
