#undef main
#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

// coverage builds rename each suite's main so the counts can be written after it returns
int drn_test_main(int argc, char **argv);

int main(int argc, char **argv) {
  int status = drn_test_main(argc, argv);
  const char *file = std::getenv("DRN_COVERAGE_FILE");
  Verilated::threadContextp()->coveragep()->write(file ? file : "coverage.dat");
  return status;
}
