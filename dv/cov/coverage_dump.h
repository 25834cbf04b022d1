// Coverage dump for harnesses

#pragma once

#include "verilated.h"

#if VM_COVERAGE
#include <cstdio>
#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated_cov.h"
#endif

// Write the context's counts to a file of their own, then forget the models behind them.
// Call it while the model is still alive, because the context keeps pointers into it.
inline void al_coverage_dump(VerilatedContext* context, const char* bench) {
#if VM_COVERAGE
  static int count = 0;
  const char* dir = std::getenv("AL_COVERAGE_DIR");
  const std::string stem = std::string(dir && *dir ? dir : ".") + "/" + bench + "-" + std::to_string(getpid()) + "-";

  // Skip names left by an earlier process with the same id, because ids wrap within a long run
  std::string path;
  do {
    path = stem + std::to_string(count++) + ".dat";
  } while (access(path.c_str(), F_OK) == 0);
  context->coveragep()->write(path);
  context->coveragep()->clear();
  std::printf("coverage written to %s\n", path.c_str());
  std::fflush(stdout);
#else
  (void)context;
  (void)bench;
#endif
}
