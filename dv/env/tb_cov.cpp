// tb_cov.cpp: DPI-C helper of the top-level bench. Points the simulation's coverage database
// (written at the end of a run built with --coverage-user) to a file of the test's own, so
// that tests running in parallel do not share one coverage.dat in the working directory.
#include "verilated.h"

extern "C" void tb_coverage_file(const char* name) {
  Verilated::threadContextp()->coverageFilename(name);
}
