// Coverage points of the simulation build

#include <cstdio>

#include "Vcoverage_model.h"
#include "verilated.h"
#include "verilated_cov.h"

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);

  // Write the points before the first cycle, so that every count is zero
  Vcoverage_model model{&context};
  context.coveragep()->write("coverage.dat");
  model.final();
  std::printf("coverage model: wrote every point of the simulation build at zero\n");
  return 0;
}
