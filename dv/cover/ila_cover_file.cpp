#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"

// every test of a coverage run writes its own data file, because tests run in
// parallel from one folder and would otherwise share coverage.dat
extern "C" void ila_cover_file() {
  static bool named = false;
  if (named) return;
  named = true;

  const char* folder = std::getenv("ILA_COVERAGE_DIR");
  const char* test = std::getenv("ILA_COVERAGE_TEST");
  if (folder == nullptr || test == nullptr) return;

  std::string name = std::string(folder) + "/" + test + "." + std::to_string(getpid()) + ".dat";
  Verilated::threadContextp()->coverageFilename(name);
}
