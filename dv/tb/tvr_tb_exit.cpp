#include <cstdio>
#include <cstdlib>

#include "verilated.h"

// The test prints its own verdict, so $finish stays silent.
void vl_finish(const char* filename, int linenum, const char* hier) {
  (void)filename;
  (void)linenum;
  (void)hier;
  Verilated::threadContextp()->gotFinish(true);
}

// A failed design assertion stops the run, and the verdict line names where.
void vl_stop(const char* filename, int linenum, const char* hier) {
  (void)hier;
  Verilated::runFlushCallbacks();
  VL_PRINTF("TEST FAILED: $stop at %s:%d\n", filename, linenum);
  Verilated::runFlushCallbacks();
  std::fflush(stdout);
  std::exit(1);
}

extern "C" void tvr_tb_exit(int code) {
  Verilated::runFlushCallbacks();
  std::fflush(stdout);
  std::exit(code);
}

// Drops the closing statistics of the run for the same reason.
extern "C" void tvr_tb_quiet() { Verilated::threadContextp()->quiet(true); }
