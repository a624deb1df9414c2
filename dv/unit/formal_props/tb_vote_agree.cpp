// Voter agreement harness under random completions

#include <array>
#include <cstdint>
#include <random>

#include "Vqf_fv_vote_agree.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 3;

// Field offsets of qf_frame_done_t from its least significant bit
constexpr int kStampLsb = 0;
constexpr int kStampHeldLsb = 64;
constexpr int kStampLockedLsb = 65;
constexpr int kQualityLsb = 66;
constexpr int kSyncErrorsLsb = 82;
constexpr int kRepeatLsb = 84;
constexpr int kCrcOkLsb = 85;
constexpr int kBankLsb = 86;
constexpr int kBankBits = 2;
constexpr int kValidLsb = 88;
constexpr int kDepthLsb = 89;
constexpr int kDepthBits = 4;
constexpr int kDoneBits = 93;

template <typename Wide>
void set_bits(Wide& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      port[bit / 32] |= mask;
    } else {
      port[bit / 32] &= ~mask;
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vqf_fv_vote_agree dut(&context);
  qf::Checker checker("formal_props_vote_agree");
  std::mt19937_64 rng(qf::plusarg(argc, argv, "seed", 1));

  const uint64_t cycles = 400000;
  uint64_t records = 0;
  uint64_t conflict_records = 0;
  uint64_t shared_word = rng();
  uint64_t stamp_base = rng();
  uint64_t old_content = rng() | 1u;
  std::array<uint64_t, kChannels> variant{};

  dut.clk_i = 0;
  dut.rst_ni = 0;
  dut.eval();

  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    bool reset = cycle < 4 || (cycle % 100000) < 3;
    dut.rst_ni = !reset;

    // Change the settings now and then
    if (cycle % 20000 == 0) {
      // Short windows test the close, long ones let all three channels join
      uint64_t window = rng() % 2 == 0 ? 1 + rng() % 64 : 100 + rng() % 300;
      uint64_t tolerance = rng() % 4 == 0 ? rng() % 8 : 2880;
      // Voter configuration: window cycles, join tolerance, stamp tolerance of 16 ticks
      dut.cfg_i = (window << 24) | (tolerance << 8) | 16u;
      dut.chan_enable_i = rng() % 4 == 0 ? rng() & 7 : 7;
      dut.chan_healthy_i = rng() % 4 == 0 ? rng() & 7 : 7;
      stamp_base = rng();
      old_content = rng() | 1u;
    }
    dut.selftest_active_i = rng() % 2;

    // Complete telegrams on random channels with mostly valid CRCs and close stamps. Channel 2
    // delivers combined copies more often than the others, and half the combined copies hold the
    // content from before a change, so that groups in conflict are common.
    for (int c = 0; c < kChannels; ++c) {
      bool deep = (c == 2) ? rng() % 4 != 0 : rng() % 4 == 0;
      bool valid = rng() % 100 == 0;
      if (valid) variant[c] = deep && rng() % 2 == 0 ? old_content : 0;
      set_bits(dut.done_i, c * kDoneBits + kValidLsb, 1, valid);
      set_bits(dut.done_i, c * kDoneBits + kBankLsb, kBankBits, rng() & 3);
      set_bits(dut.done_i, c * kDoneBits + kDepthLsb, kDepthBits, deep ? 2 + rng() % 7 : 1);
      set_bits(dut.done_i, c * kDoneBits + kCrcOkLsb, 1, rng() % 5 != 0);
      set_bits(dut.done_i, c * kDoneBits + kRepeatLsb, 1, rng() & 1);
      set_bits(dut.done_i, c * kDoneBits + kSyncErrorsLsb, 2, rng() & 3);
      set_bits(dut.done_i, c * kDoneBits + kQualityLsb, 16, rng());
      set_bits(dut.done_i, c * kDoneBits + kStampLockedLsb, 1, rng() % 3 != 0);
      set_bits(dut.done_i, c * kDoneBits + kStampHeldLsb, 1, rng() % 4 != 0);
      set_bits(dut.done_i, c * kDoneBits + kStampLsb, 64, stamp_base + rng() % 4000);
    }

    // Return mostly equal bank words, with a copy that differs now and then
    if (rng() % 8 == 0) shared_word = rng();
    for (int c = 0; c < kChannels; ++c) {
      uint64_t word = (rng() % 200 == 0 ? rng() : shared_word) ^ variant[c];
      set_bits(dut.read_data_i, c * 64, 64, word);
    }
    dut.rec_ready_i = rng() % 3 != 0;
    dut.eval();

    if (!reset && dut.rec_o[2] & 2u && dut.rec_ready_i && (dut.rec_o[2] & 1u)) ++records;
    if (!reset && dut.conflict_record_o) ++conflict_records;

    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
    if (cycle % 100000 == 0) {
      checker.progress("cycle %llu, %llu records, %llu decided on single copies in a conflict",
                       (unsigned long long)cycle, (unsigned long long)records, (unsigned long long)conflict_records);
    }
  }

  checker.progress("%llu records, %llu decided on single copies in a conflict", (unsigned long long)records,
                   (unsigned long long)conflict_records);

  // The harness assertions stop the run on a violation, so reaching here checks traffic volume
  checker.check(records > 50, "only %llu records left the voter", (unsigned long long)records);
  checker.check(conflict_records > 20, "only %llu records decided in a conflict", (unsigned long long)conflict_records);
  dut.final();
  return checker.finish();
}
