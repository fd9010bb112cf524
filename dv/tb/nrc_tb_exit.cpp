// =============================================================================
// nrc_tb_exit.cpp : verdict line for runs stopped by an assertion
// =============================================================================

#include <cstdio>
#include <string>

#include "verilated.h"

namespace {

std::string test_name = "none";
bool verdict_given = false;

// A design assertion stops the run through $stop, which skips final blocks
// but still runs the exit callbacks.
void report_stop(void*) {
  if (verdict_given) return;
  verdict_given = true;
  std::printf("TEST FAILED %s: simulation stopped by an assertion\n", test_name.c_str());
  std::fflush(stdout);
}

}  // namespace

extern "C" void nrc_tb_begin(const char* name) {
  test_name = name;
  Verilated::addExitCb(report_stop, nullptr);
}

extern "C" void nrc_tb_verdict() { verdict_given = true; }
