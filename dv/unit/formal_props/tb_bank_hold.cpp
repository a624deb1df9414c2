// Held bank harness under repeated telegrams

#include <cstdint>
#include <random>
#include <vector>

#include "Vqf_fv_bank_hold.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kPreambleBits = 56;
constexpr uint32_t kSyncWord = 0xCF74284Fu;
constexpr int kPayloadBits = 960;
constexpr int kBankWords = 16;
constexpr int kCombLatency = 5;

// Field offsets of the packed structs from their least significant bits
constexpr int kBitLevelLsb = 64;
constexpr int kBitLockedLsb = 80;
constexpr int kBitValidLsb = 81;
constexpr int kDoneBankLsb = 86;
constexpr int kDoneValidLsb = 88;
constexpr int kReadBankLsb = 4;
constexpr int kReadEnableLsb = 6;
constexpr int kCombDepthLsb = 1;
constexpr int kCombBitLsb = 5;
constexpr int kCombValidLsb = 6;
constexpr int kCfgDistanceLsb = 5;
constexpr int kCfgDepthLsb = 13;
constexpr int kCtlCombinedLsb = 1;

// CRC-32 over bits in air order, MSB first
uint32_t crc_bits(const std::vector<int>& bits) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int bit : bits) {
    bool feedback = ((crc >> 31) & 1) ^ bit;
    crc <<= 1;
    if (feedback) crc ^= 0x04C11DB7u;
  }
  return crc ^ 0xFFFFFFFFu;
}

// Build one telegram: sync word, payload, CRC
std::vector<int> telegram(std::mt19937_64& rng) {
  std::vector<int> payload(kPayloadBits);
  for (int& bit : payload) bit = static_cast<int>(rng() & 1);
  uint32_t crc = crc_bits(payload);
  std::vector<int> bits;
  for (int b = 31; b >= 0; --b) bits.push_back((kSyncWord >> b) & 1);
  bits.insert(bits.end(), payload.begin(), payload.end());
  for (int b = 31; b >= 0; --b) bits.push_back((crc >> b) & 1);
  return bits;
}

void drive_bit(VlWide<3>& port, bool valid, bool locked, int16_t level, uint64_t stamp) {
  port[0] = static_cast<uint32_t>(stamp);
  port[1] = static_cast<uint32_t>(stamp >> 32);
  port[2] = (static_cast<uint32_t>(static_cast<uint16_t>(level)) << (kBitLevelLsb - 64)) |
            (locked ? 1u << (kBitLockedLsb - 64) : 0u) | (valid ? 1u << (kBitValidLsb - 64) : 0u);
}

uint32_t done_field(const VlWide<3>& port, int lsb, int width) {
  return (port[lsb / 32] >> (lsb % 32)) & ((1u << width) - 1);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vqf_fv_bank_hold dut(&context);
  qf::Checker checker("formal_props_bank_hold");
  std::mt19937_64 rng(qf::plusarg(argc, argv, "seed", 1));

  // Queue the preamble and a run of telegrams, a few with a bad CRC. The combined bits carry the
  // telegram as sent, so the combined copy of a bad repeat is delivered when the depth allows.
  std::vector<int> stream(kPreambleBits, 1);
  std::vector<int> combined = stream;
  for (int t = 0; t < 40; ++t) {
    std::vector<int> bits = telegram(rng);
    combined.insert(combined.end(), bits.begin(), bits.end());
    if (rng() % 4 == 0) bits[bits.size() - 1 - rng() % 32] ^= 1;
    stream.insert(stream.end(), bits.begin(), bits.end());
  }

  size_t next_bit = 0;
  int sign = 1;
  int gap = 0;
  int hold_bank = -1;
  uint64_t hold_left = 0;
  uint64_t done_count = 0;
  uint64_t holds = 0;
  uint64_t combined_count = 0;
  uint64_t cycle = 0;
  uint64_t comb_due = ~0ull;
  int comb_bit = 0;
  uint32_t comb_state = 0;

  dut.clk_i = 0;
  dut.rst_ni = 0;
  dut.hold_i = 0;
  dut.read_i = 0;
  dut.comb_i = 0;
  dut.comb_cfg_i = (4u << kCfgDepthLsb) | (32u << kCfgDistanceLsb) | 12u;
  drive_bit(dut.bit_i, false, false, 0, 0);
  dut.eval();

  while (next_bit < stream.size()) {
    bool reset = cycle < 4;
    dut.rst_ni = !reset;

    // Send a bit every 10 to 14 cycles, a one reverses the phase
    bool send = !reset && gap >= 9 + static_cast<int>(rng() % 5);
    if (send) {
      if (stream[next_bit]) sign = -sign;
      int16_t level = static_cast<int16_t>(sign * (6000 + static_cast<int>(rng() % 2000)));
      drive_bit(dut.bit_i, true, next_bit >= kPreambleBits, level, cycle);

      // Change the accumulation state between telegrams: depth 1 to 8, voided one time in five
      if (next_bit >= kPreambleBits && (next_bit - kPreambleBits) % 1024 == 0) {
        comb_state = ((1u + static_cast<uint32_t>(rng() % 8)) << kCombDepthLsb) | (rng() % 5 == 0 ? 1u : 0u);
      }
      comb_due = cycle + kCombLatency;
      comb_bit = combined[next_bit];
      ++next_bit;
      gap = 0;
    } else {
      drive_bit(dut.bit_i, false, false, 0, cycle);
      gap = reset ? 0 : gap + 1;
    }

    // Give the combined bit with the combiner's latency
    dut.comb_i = comb_state | (static_cast<uint32_t>(comb_bit) << kCombBitLsb) |
                 (cycle == comb_due ? 1u << kCombValidLsb : 0u);

    // Hold like the voter: take the reported bank, read it, let go after a while
    if (hold_bank >= 0 && hold_left == 0) hold_bank = -1;
    if (hold_bank >= 0) --hold_left;
    dut.hold_i = hold_bank < 0 ? 0 : 1u << hold_bank;
    bool read = hold_bank >= 0 && rng() % 3 == 0;
    dut.read_i = read ? (1u << kReadEnableLsb) | (static_cast<unsigned>(hold_bank) << kReadBankLsb) | (rng() % kBankWords)
                      : 0;

    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
    ++cycle;

    // Done pulses start a hold on the next cycle
    bool done_valid = done_field(dut.done_o, kDoneValidLsb, 1);
    int done_bank = static_cast<int>(done_field(dut.done_o, kDoneBankLsb, 2));
    if (!reset && done_valid) {
      ++done_count;
      if ((dut.comb_ctl_o >> kCtlCombinedLsb) & 1u) ++combined_count;
      if (hold_bank < 0 && rng() % 4 != 0) {
        hold_bank = done_bank;
        hold_left = 200 + rng() % 20000;
        ++holds;
      }
    }
    if (cycle % 100000 == 0) {
      checker.progress("cycle %llu, %llu telegrams, %llu combined, %llu holds", (unsigned long long)cycle,
                       (unsigned long long)done_count, (unsigned long long)combined_count, (unsigned long long)holds);
    }
  }

  // The harness assertions stop the run on a violation, so reaching here checks traffic volume
  checker.check(done_count >= 30, "only %llu telegrams completed", (unsigned long long)done_count);
  checker.check(holds >= 10, "only %llu holds", (unsigned long long)holds);
  checker.check(combined_count >= 3, "only %llu combined copies", (unsigned long long)combined_count);
  dut.final();
  return checker.finish();
}
