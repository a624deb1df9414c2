// Coverage dump for testbenches that never write their own

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void qf_coverage_write() {
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write(context->coverageFilename().c_str());
}
