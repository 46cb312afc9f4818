// Coverage data writer

#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void mfrb_cov_write() {
  VerilatedContext* context = Verilated::threadContextp();
  const char* path = std::getenv("MFRB_COV_FILE");
  const std::string file = (path && *path) ? path : context->coverageFilename();

  // Name the file also for the main loop that --binary generates, which writes again after final
  context->coverageFilename(file);
  context->coveragep()->write(file);
  std::printf("coverage: wrote %s\n", file.c_str());
  std::fflush(stdout);
}
