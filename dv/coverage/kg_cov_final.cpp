#include <cstdio>
#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// The harness ends a run by destroying its model, so the coverage data is written from the
// design's final block, while the context still exists.
extern "C" void kg_cov_write() {
  const char* folder = std::getenv("COV_DATA_DIR");
  const char* label = std::getenv("COV_LABEL");
  VerilatedContext* context = Verilated::threadContextp();
  if (!folder || !context) {
    std::fprintf(stderr, "%%Error: coverage not written, COV_DATA_DIR is not set\n");
    return;
  }
  std::string path = std::string(folder) + "/" + (label ? label : "top") + "-kg_top-" +
                     std::to_string(static_cast<long>(getpid())) + ".dat";
  context->coveragep()->write(path.c_str());
}
