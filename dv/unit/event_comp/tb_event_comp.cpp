// Compensation stage testbench

#include <cstdint>
#include <deque>
#include <random>

#include "Vtb_event_comp_top.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr uint64_t kPathLatency = 1234;
constexpr int kLatency = 2;

struct Expect {
  uint64_t due;
  uint64_t stamp;
  uint8_t tag;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vtb_event_comp_top dut(&context);
  qf::Checker checker("event_comp");
  std::mt19937_64 rng(qf::plusarg(argc, argv, "seed", 1));

  // Hold reset for a few cycles
  dut.clk_i = 0;
  dut.rst_ni = 0;
  dut.req_valid_i = 0;
  dut.analog_delay_i = 0;
  dut.eval();
  for (int i = 0; i < 4; ++i) {
    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
  }
  dut.rst_ni = 1;

  std::deque<Expect> pending;
  const int cycles = 20000;
  for (uint64_t cycle = 0; cycle < static_cast<uint64_t>(cycles); ++cycle) {
    // Drive a random request with a random delay and stamp
    bool valid = (rng() % 3) == 0;
    uint16_t delay = static_cast<uint16_t>(rng());
    uint64_t stamp = rng();
    uint8_t tag = static_cast<uint8_t>(rng());
    if (cycle % 5000 < 10) stamp = rng() % 2000;  // wrap below zero
    dut.req_valid_i = valid;
    dut.req_stamp_i = stamp;
    dut.req_tag_i = tag;
    dut.analog_delay_i = delay;
    if (valid) pending.push_back({cycle + kLatency, stamp - kPathLatency - delay, tag});

    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();

    // Compare each response with its due request
    bool expected = !pending.empty() && pending.front().due == cycle + 1;
    checker.check(dut.rsp_valid_o == expected, "cycle %llu valid %d expected %d",
                  static_cast<unsigned long long>(cycle), dut.rsp_valid_o, expected);
    if (expected && dut.rsp_valid_o) {
      checker.check(dut.rsp_stamp_o == pending.front().stamp, "cycle %llu stamp mismatch",
                    static_cast<unsigned long long>(cycle));
      checker.check(dut.rsp_tag_o == pending.front().tag, "cycle %llu payload mismatch",
                    static_cast<unsigned long long>(cycle));
    }
    if (expected) pending.pop_front();
    if (cycle % 5000 == 0) checker.progress("cycle %llu", static_cast<unsigned long long>(cycle));
  }
  dut.final();
  return checker.finish();
}
