// Coverage data writer

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void mfrb_cov_write() {
  VerilatedContext* context = Verilated::threadContextp();
  const char* path = std::getenv("MFRB_COV_FILE");
  std::string file = (path && *path) ? path : context->coverageFilename();

  // Give each process its own file, since one test group may run several binaries
  const std::string::size_type marker = file.find("%p");
  if (marker != std::string::npos) file.replace(marker, 2, std::to_string(getpid()));

  // Name the file also for the main loop that --binary generates, which writes again after final
  context->coverageFilename(file);
  context->coveragep()->write(file);
  std::printf("coverage: wrote %s\n", file.c_str());
  std::fflush(stdout);
}
