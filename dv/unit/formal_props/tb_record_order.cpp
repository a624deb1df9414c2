// Record order harness under random traffic

#include <cstdint>
#include <random>

#include "Vqf_fv_record_order.h"
#include "record_drive.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

// Same tag as the harness assumes on every accepted word
uint64_t word_tag(uint16_t number, unsigned index) {
  uint64_t mark = index == 0 ? 0 : number;
  uint64_t inverse = static_cast<uint16_t>(~mark);
  uint64_t mixed = static_cast<uint16_t>(mark ^ 0xA5C3);
  return (mark << 48) | (inverse << 32) | (mixed << 16) | (index & 0x3F);
}

// Tag each word with the number of records taken before it
struct TaggedWords {
  uint16_t number = 0;

  void reset() { number = 0; }
  void start(qf::RecordSource&) {}
  uint64_t data(const qf::RecordSource& source) const { return word_tag(number, source.index); }
  void next(qf::RecordSource&) {}
  void done() { ++number; }
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vqf_fv_record_order dut(&context);
  qf::Checker checker("formal_props_record_order");
  std::mt19937_64 rng(qf::plusarg(argc, argv, "seed", 1));

  TaggedWords words;
  qf::run_record_traffic(dut, checker, rng, words);
  return checker.finish();
}
