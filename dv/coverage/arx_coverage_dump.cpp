#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Every bound copy calls this from its final block, and the first call writes the whole model.
// Each run writes its own file, named by its process, into ARX_COVERAGE_DIR.
extern "C" void arx_coverage_write() {
  static bool written = false;
  if (written) return;
  written = true;
  VerilatedContext* context = Verilated::threadContextp();
  const char* folder = std::getenv("ARX_COVERAGE_DIR");
  std::string name = context->coverageFilename();
  if (folder != nullptr && *folder != '\0') {
    name = std::string(folder) + "/run_" + std::to_string(getpid()) + ".dat";
  }
  context->coveragep()->write(name);
}
