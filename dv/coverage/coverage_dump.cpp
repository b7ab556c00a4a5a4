// Coverage dump for the top-level harness

#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

// Write to the file named by MNU_COVERAGE_FILE, else coverage.dat in the working directory
extern "C" void tb_coverage_write() {
  const char* name = std::getenv("MNU_COVERAGE_FILE");
  Verilated::threadContextp()->coveragep()->write(name != nullptr && *name != '\0' ? name : "coverage.dat");
}
