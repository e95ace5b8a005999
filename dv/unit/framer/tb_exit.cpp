// Testbench exit and error count

#include <cstdio>
#include <cstdlib>

#include "verilated.h"

// Keep running after a failed assertion so the summary line is printed
extern "C" void tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

extern "C" int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

extern "C" void tb_exit(int status) {
  std::fflush(stdout);
  std::fflush(stderr);
  std::exit(status);
}
