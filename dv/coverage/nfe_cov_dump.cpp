#include <cstdlib>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void nfe_cov_write() {
  const char *file = std::getenv("NFE_COVERAGE_FILE");
  auto *scope = static_cast<const VerilatedScope *>(svGetScope());
  scope->contextp()->coveragep()->write(file ? file : "coverage.dat");
}
