// Record stream harness under random traffic

#include <cstdint>
#include <random>

#include "Vqf_fv_record_stream.h"
#include "record_drive.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

// Draw random data for each word as it is offered
struct RandomWords {
  std::mt19937_64& rng;

  void reset() {}
  void start(qf::RecordSource& source) { source.data = rng(); }
  uint64_t data(const qf::RecordSource& source) const { return source.data; }
  void next(qf::RecordSource& source) { source.data = rng(); }
  void done() {}
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vqf_fv_record_stream dut(&context);
  qf::Checker checker("formal_props_record_stream");
  std::mt19937_64 rng(qf::plusarg(argc, argv, "seed", 1));

  RandomWords words{rng};
  qf::run_record_traffic(dut, checker, rng, words);
  return checker.finish();
}
