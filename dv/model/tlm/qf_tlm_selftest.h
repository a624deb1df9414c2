// Self-test transaction-level model

#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "efm_model.h"
#include "tlm/qf_tlm_record.h"
#include "tlm/qf_tlm_telegram.h"

namespace qf::tlm {

constexpr int kPrbsWidth = 31;
constexpr uint32_t kPrbsMask = (1u << kPrbsWidth) - 1;
constexpr int kRampLevels = 7;
constexpr uint16_t kRampStepReset = 80;

// Injector settings that shape what is sent
struct SelfTestConfig {
  uint32_t interval = 0;
  uint16_t quiet_time = 3072;
  uint8_t repeat_count = 4;
  uint16_t header_low = 0x000;
  uint16_t amplitude = 0x1000;
  uint32_t freq_word = 53'687'091;
  uint32_t prbs_seed = 0x7FFFFFFF;
  uint16_t ramp_step = kRampStepReset;

  int copies() const { return repeat_count == 0 ? 1 : repeat_count; }
  uint64_t ramp_cycles() const { return uint64_t(kRampLevels) * (ramp_step & 0xFFFu); }
};

// Data bits from PRBS31 (x^31 + x^28 + 1), first bit sent first
inline Bits prbs_bits(uint32_t seed, int count) {
  uint32_t state = seed & kPrbsMask;
  if (state == 0) state = kPrbsMask;
  Bits bits;
  bits.reserve(static_cast<size_t>(count));
  for (int i = 0; i < count; ++i) {
    const uint32_t bit = ((state >> 30) ^ (state >> 27)) & 1u;
    state = ((state << 1) | bit) & kPrbsMask;
    bits.push_back(static_cast<uint8_t>(bit));
  }
  return bits;
}

// The injected telegram: header {F, header_low}, PRBS data and the framer's CRC
inline Telegram selftest_telegram(const SelfTestConfig& config) {
  Bits payload;
  append_bits(payload, 0xF000u | (config.header_low & 0x0FFFu), kHeaderBits);
  const Bits data = prbs_bits(config.prbs_seed, kDataBits);
  payload.insert(payload.end(), data.begin(), data.end());
  Telegram telegram;
  for (int j = 0; j < kPayloadWords; ++j) telegram.payload[j] = take_bits(payload, static_cast<size_t>(64 * j), 64);
  telegram.seal();
  return telegram;
}

// Preamble and every copy, in the order sent
inline Bits selftest_air_bits(const SelfTestConfig& config) {
  return air_sequence(selftest_telegram(config), config.copies());
}

// Waveform of a self-test at the DAC

constexpr uint32_t kFreqWordMin = 53'619'982;
constexpr uint32_t kFreqWordMax = 53'754'200;
constexpr int32_t kAmplitudeMax = 24'575;

inline uint32_t clamped_freq(uint32_t word) { return std::clamp(word, kFreqWordMin, kFreqWordMax); }

inline uint64_t bit_start(uint64_t bit, uint32_t freq) {
  const uint64_t phase = 8ull * bit << 32;
  return (phase + freq - 1) / freq;
}

inline uint64_t send_cycles(const SelfTestConfig& config) {
  const uint64_t bits = kPreambleBits + uint64_t(kTelegramBits) * uint64_t(config.copies());
  return bit_start(bits, clamped_freq(config.freq_word));
}

// DAC cycles from the rise of the enable to its fall, both ramps included
inline uint64_t dac_cycles(const SelfTestConfig& config) { return send_cycles(config) + 2 * config.ramp_cycles(); }

// DAC cycle, counted from the rise of the enable, in which a bit starts
inline uint64_t dac_bit_start(uint64_t bit, const SelfTestConfig& config) {
  return config.ramp_cycles() + bit_start(bit, clamped_freq(config.freq_word));
}

// Ramp level held in a DAC cycle counted from the rise of the enable, 0 outside the ramps
inline int ramp_level(const SelfTestConfig& config, uint64_t cycle) {
  const uint64_t step = config.ramp_step & 0xFFFu;
  const uint64_t ramp = config.ramp_cycles();
  if (step == 0) return 0;
  if (cycle < ramp) return static_cast<int>(cycle / step) + 1;
  const uint64_t down = ramp + send_cycles(config);
  if (cycle >= down && cycle < down + ramp) return kRampLevels - static_cast<int>((cycle - down) / step);
  return 0;
}

inline int sine_value(uint32_t phase) {
  const unsigned k = phase >> 22;
  return static_cast<int>(std::lround(32767.0 * std::sin(2.0 * M_PI * (k + 0.5) / 1024.0)));
}

// Element count of every DAC cycle of a whole self-test, from the offset ramps, the bits on air
// and the conventional modulator
inline std::vector<uint8_t> expected_sums(const SelfTestConfig& config) {
  const uint32_t freq = clamped_freq(config.freq_word);
  const int32_t amplitude = std::min<int32_t>(config.amplitude, kAmplitudeMax);
  const Bits bits = selftest_air_bits(config);
  const uint64_t total = bit_start(bits.size(), freq);
  const uint64_t ramp = config.ramp_cycles();
  std::vector<uint8_t> sums;
  sums.reserve(total + 2 * ramp);

  // Ramp up
  for (uint64_t t = 0; t < ramp; ++t) sums.push_back(static_cast<uint8_t>(ramp_level(config, t)));

  // Modulate the bits
  dsm::Efm efm;
  int sign = -1;
  size_t bit = 0;
  uint64_t next = 0;
  for (uint64_t t = 0; t < total; ++t) {
    while (bit < bits.size() && t == next) {
      if (bits[bit]) sign = -sign;
      ++bit;
      next = bit_start(bit, freq);
    }
    const uint32_t phase = static_cast<uint32_t>((t * freq) & 0xFFFFFFFFull);
    const int s = sine_value(phase);
    const int32_t magnitude = static_cast<int32_t>((int64_t(std::abs(s)) * amplitude + 16384) / 32768);
    const int32_t x = sign * (s < 0 ? -magnitude : magnitude);
    sums.push_back(static_cast<uint8_t>(efm.step(x) + dsm::kUnitOffset));
  }

  // Ramp down
  for (uint64_t t = ramp + total; t < total + 2 * ramp; ++t)
    sums.push_back(static_cast<uint8_t>(ramp_level(config, t)));
  return sums;
}

// One vote as the injector sees it
struct SelfTestVote {
  bool accepted = false;
  uint8_t eligible = 0;
  uint8_t member = 0;
  uint8_t crc_ok = 0;
  Telegram copy;                       // accepted copy
  std::array<Telegram, 3> channel{};   // each member's own copy
  std::array<bool, 3> has_copy{};
  uint8_t combined = 0;                // members whose copy is combined, which never pass
};

enum class SelfTestEnd { Completed, Aborted };

struct SelfTestOutcome {
  SelfTestEnd end = SelfTestEnd::Completed;
  uint8_t pass = 0;
  uint8_t fail = 0;
};

// A channel passes only with a CRC-valid copy equal to the injected telegram bit for bit
inline SelfTestOutcome selftest_outcome(const Telegram& injected, const std::vector<SelfTestVote>& votes,
                                        uint8_t enabled, bool aborted) {
  SelfTestOutcome outcome;
  if (aborted) {
    outcome.end = SelfTestEnd::Aborted;
    return outcome;
  }
  uint8_t matched = 0;
  for (const SelfTestVote& vote : votes)
    for (int c = 0; c < 3; ++c)
      if ((vote.member >> c & 1u) && (vote.crc_ok >> c & 1u) && !(vote.combined >> c & 1u) && vote.has_copy[c] &&
          vote.channel[c] == injected)
        matched |= static_cast<uint8_t>(1u << c);
  outcome.pass = matched & enabled;
  outcome.fail = static_cast<uint8_t>(enabled & ~matched & 7u);
  return outcome;
}

// Host counters after a run of self-tests
struct SelfTestCounters {
  uint16_t pass = 0;
  uint16_t fail = 0;
  uint16_t abort = 0;
  uint8_t last_pass = 0;
  uint8_t last_fail = 0;
  bool last_aborted = false;

  void add(const SelfTestOutcome& outcome, uint8_t enabled) {
    if (outcome.end == SelfTestEnd::Aborted) {
      abort = static_cast<uint16_t>(abort == 0xFFFF ? abort : abort + 1);
      last_aborted = true;
      return;
    }
    last_aborted = false;
    last_pass = outcome.pass;
    last_fail = outcome.fail;
    if (outcome.pass == enabled)
      pass = static_cast<uint16_t>(pass == 0xFFFF ? pass : pass + 1);
    else
      fail = static_cast<uint16_t>(fail == 0xFFFF ? fail : fail + 1);
  }
};

// Header and payload of the record that an accepted copy leaves as
struct SelfTestRecord {
  uint8_t type = kRecSelfTest;
  uint8_t flags = 0;
  uint32_t crc = 0;
  PayloadWords payload{};
};

// Records are classified by content, so only the header decides the type. The outside flag
// is set when no self-test was active in the decision cycle.
inline SelfTestRecord expected_record(const Telegram& copy, bool selftest_active) {
  SelfTestRecord record;
  record.type = copy.self_test() ? kRecSelfTest : kRecTelegram;
  record.flags = (copy.self_test() && !selftest_active) ? 1 : 0;
  record.crc = copy.crc;
  record.payload = copy.payload;
  return record;
}

}  // namespace qf::tlm
