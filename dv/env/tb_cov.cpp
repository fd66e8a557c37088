// tb_cov.cpp: DPI-C helper of the top-level bench. Points the simulation's coverage database
// (written at the end of a run built with --coverage-line or --coverage-user) to a file of the
// test's own, so that tests running in parallel do not share one coverage.dat in the working
// directory. A file named on the command line (+verilator+coverage+file+<path>, which the test
// runner gives every test) takes precedence: make coverage reads the data from there.
#include "verilated.h"

extern "C" void tb_coverage_file(const char* name) {
  // The prefix is matched without its leading '+'; the match is returned with it, or "".
  const char* given =
      Verilated::threadContextp()->commandArgsPlusMatch("verilator+coverage+file+");
  if (given != nullptr && given[0] != '\0') return;
  Verilated::threadContextp()->coverageFilename(name);
}
