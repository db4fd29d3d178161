#pragma once

#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Coverage builds write the context's points to $SFEC_COVERAGE_DIR, one file per process
inline void sfec_write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
  if (const char* folder = std::getenv("SFEC_COVERAGE_DIR")) {
    context->coveragep()->write(std::string(folder) + "/" + std::to_string(getpid()) + ".dat");
  }
#else
  (void)context;
#endif
}
