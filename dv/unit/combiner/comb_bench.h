// Combiner harness pieces shared by the combiner and chain testbenches

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>

#include "tb_check.h"
#include "tlm/qf_tlm_combiner.h"
#include "tlm/qf_tlm_soft.h"
#include "tlm/qf_tlm_telegram.h"
#include "verilated.h"

namespace qf::comb {

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

struct Flags {
  bool carrier_lock = true;
  bool timing_lock = true;
  bool open = true;
};

inline tlm::CombConfig depth_config(int depth, int distance = 32, int step = 12) {
  return tlm::CombConfig{depth, distance, step};
}

inline size_t repeat_start(int r, size_t first = tlm::kPreambleBits) { return first + size_t(r) * tlm::kTelegramBits; }

// Soft bits of one amplitude, with no noise at an Eb/N0 of 90 dB or more
inline tlm::SoftSource soft_source(uint64_t seed, double amplitude, double ebn0_db = 99) {
  tlm::SoftSource source(seed);
  source.set_amplitude(amplitude);
  if (ebn0_db < 90) source.set_ebn0(ebn0_db);
  return source;
}

// A harness whose top flattens the combiner's ports: its model, checker, random stream and clock
template <typename Top>
class CombBench {
 public:
  CombBench(int argc, char** argv, const std::string& name)
      : checker_(name.c_str()), rng_(plusarg(argc, argv, "seed", 1)) {
    context_.commandArgs(argc, argv);
    dut_ = new Top(&context_);
  }
  ~CombBench() {
    dut_->final();
    delete dut_;
  }
  CombBench(const CombBench&) = delete;
  CombBench& operator=(const CombBench&) = delete;

  Checker& checker() { return checker_; }
  std::mt19937_64& rng() { return rng_; }

 protected:
  void drive_config() {
    dut_->cfg_depth_i = config_.depth & 0xF;
    dut_->cfg_distance_i = config_.distance & 0xFF;
    dut_->cfg_step_thresh_i = config_.step_thresh & 0x1F;
  }

  // No bit, locked and open
  void drive_bit_idle() {
    dut_->carrier_lock_i = 1;
    dut_->timing_lock_i = 1;
    dut_->open_i = 1;
    dut_->bit_valid_i = 0;
    dut_->bit_locked_i = 1;
    dut_->bit_level_i = 0;
    dut_->bit_stamp_i = 0;
  }

  // A bit and its flags, for one cycle
  void drive_bit(int16_t level, const Flags& flags, uint64_t stamp) {
    dut_->bit_valid_i = 1;
    dut_->bit_level_i = static_cast<uint16_t>(level);
    dut_->bit_stamp_i = stamp;
    dut_->bit_locked_i = flags.timing_lock;
    dut_->carrier_lock_i = flags.carrier_lock;
    dut_->timing_lock_i = flags.timing_lock;
    dut_->open_i = flags.open;
  }

  // After the bit's cycle
  void end_bit() {
    dut_->bit_valid_i = 0;
    dut_->carrier_lock_i = 1;
    dut_->timing_lock_i = 1;
    dut_->open_i = 1;
  }

  void clock(uint64_t cycle_limit) {
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    ++cycle_;
    if (cycle_ > cycle_limit) throw std::runtime_error("cycle limit reached");
  }

  // restart_count_o, 16 bits a cause
  std::array<unsigned, tlm::kCombCauses> restart_counts() const {
    std::array<unsigned, tlm::kCombCauses> restarts{};
    for (int k = 0; k < tlm::kCombCauses; ++k) restarts[k] = (dut_->restart_count_o[k / 2] >> (16 * (k % 2))) & 0xFFFFu;
    return restarts;
  }

  VerilatedContext context_;
  Top* dut_ = nullptr;
  Checker checker_;
  std::mt19937_64 rng_;
  tlm::CombConfig config_;
  uint64_t cycle_ = 0;
  uint64_t bits_ = 0;
  std::optional<uint64_t> last_bit_;
  uint64_t last_event_ = 0;
};

}  // namespace qf::comb
