// Testbench exit and error count

#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Keep running after a failed assertion so the summary line is printed
extern "C" void tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

extern "C" int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// Write coverage here, because std::exit skips the end of the generated main
extern "C" void tb_exit(int status) {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::fflush(stdout);
  std::fflush(stderr);
  std::exit(status);
}
