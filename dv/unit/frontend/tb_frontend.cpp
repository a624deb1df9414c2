// Channel front-end testbench

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_frontend_top.h"
#include "frontend_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

// Output latency from the strobe of sample 4n+3, and the status delays behind a strobe
constexpr uint64_t kLatency = 15;
constexpr uint64_t kWindowLatency = 4;
constexpr uint64_t kEarlyLatency = 1;
constexpr int kStrobePeriod = 10;
constexpr double kSampleRate = 32e6;
constexpr double kPi = 3.14159265358979323846;

struct Config {
  unsigned dc_shift = 10;
  unsigned clip_limit = 16;
  unsigned gain = 0x100;
};

struct Status {
  uint16_t early_count = 0;
  uint16_t stuck_mask = 0;
  bool frozen = false;
  bool clip_fault = false;
  uint16_t clip_count = 0;
  uint16_t sat_count = 0;
};

struct ExpectedOutput {
  uint64_t due;
  qf::FrontendSample sample;
};

struct ExpectedWindow {
  uint64_t due;
  qf::AdcWindowResult result;
};

// Drives the DUT cycle by cycle and checks every output against the models
class Bench {
 public:
  Bench(VerilatedContext* context, qf::Checker* checker) : dut_(context), checker_(checker) {
    dut_.clk_i = 0;
    dut_.rst_ni = 0;
    dut_.adc_strobe_i = 0;
    dut_.adc_data_i = 0;
    apply(config_);
    dut_.eval();
  }

  ~Bench() { dut_.final(); }

  void apply(const Config& config) {
    config_ = config;
    dut_.dc_shift_i = config.dc_shift;
    dut_.clip_limit_i = config.clip_limit;
    dut_.gain_i = config.gain;
  }

  // Hold reset, which drops everything in flight
  void reset(int cycles) {
    in_reset_ = true;
    for (int i = 0; i < cycles; ++i) step(false, 0);
    in_reset_ = false;
  }

  // One ADC sample followed by idle cycles up to the next strobe
  void sample(int code, int spacing = kStrobePeriod) {
    step(true, code);
    for (int i = 1; i < spacing; ++i) step(false, 0);
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step(false, 0);
  }

  // Let every pending output and status update drain
  void drain() { idle(static_cast<int>(kLatency + kWindowLatency) + 2); }

  // Drive one clock cycle and check what the DUT shows afterwards
  void step(bool strobe, int code) {
    dut_.rst_ni = in_reset_ ? 0 : 1;
    dut_.adc_strobe_i = strobe;
    dut_.adc_data_i = static_cast<uint16_t>(code & 0xfff);
    if (in_reset_) clear();
    else if (strobe) accept_or_drop(code);
    // Settle the inputs before the edge so that assertions sample them in this cycle
    dut_.eval();
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
    ++cycle_;
    check();
  }

  void force_bits(uint16_t mask, uint16_t value) {
    force_mask_ = mask;
    force_value_ = value;
  }

  uint64_t cycle() const { return cycle_; }
  const std::vector<std::complex<double>>& outputs() const { return outputs_; }
  void clear_outputs() { outputs_.clear(); }
  const Status& status() const { return status_; }
  const qf::AdcWindowResult& last_window() const { return last_window_; }
  int windows() const { return windows_; }
  int early_pulses() const { return early_pulses_; }
  int fault_pulses() const { return fault_pulses_; }

 private:
  void clear() {
    model_.reset();
    monitor_.reset();
    outputs_due_.clear();
    windows_due_.clear();
    events_due_.clear();
    early_due_.clear();
    status_ = Status{};
    last_i_ = 0;
    last_q_ = 0;
    accepted_since_reset_ = false;
  }

  void accept_or_drop(int code) {
    const uint64_t now = cycle_;
    if (accepted_since_reset_ && now - last_accept_ < static_cast<uint64_t>(kStrobePeriod)) {
      early_due_.push_back(now + kEarlyLatency);
      events_due_.push_back(now + kEarlyLatency);
      return;
    }
    accepted_since_reset_ = true;
    last_accept_ = now;
    const int value = (code & ~force_mask_) | (force_value_ & force_mask_);
    dut_.adc_data_i = static_cast<uint16_t>(value & 0xfff);
    qf::FrontendSample out;
    if (model_.push(value, config_.dc_shift, config_.gain, &out)) {
      outputs_due_.push_back({now + kLatency, out});
    }
    qf::AdcWindowResult window;
    if (monitor_.push(value, config_.clip_limit, &window)) {
      windows_due_.push_back({now + kWindowLatency, window});
    }
  }

  // Compare outputs and status with what is due in the cycle now visible
  void check() {
    const uint64_t now = cycle_;
    const bool reset_now = in_reset_;

    bool expect_valid = false;
    if (!outputs_due_.empty() && outputs_due_.front().due == now) {
      const qf::FrontendSample& want = outputs_due_.front().sample;
      expect_valid = true;
      if (want.saturated && status_.sat_count != 0xffff) ++status_.sat_count;
      last_i_ = want.i;
      last_q_ = want.q;
      outputs_due_.pop_front();
    }
    checker_->check(dut_.iq_valid_o == expect_valid, "cycle %llu iq valid %d expected %d",
                    static_cast<unsigned long long>(now), dut_.iq_valid_o, expect_valid);
    const int16_t got_i = static_cast<int16_t>(dut_.iq_i_o);
    const int16_t got_q = static_cast<int16_t>(dut_.iq_q_o);
    if (expect_valid || dut_.iq_valid_o) {
      checker_->check(got_i == last_i_ && got_q == last_q_, "cycle %llu iq (%d, %d) expected (%d, %d)",
                      static_cast<unsigned long long>(now), got_i, got_q, last_i_, last_q_);
      outputs_.emplace_back(got_i, got_q);
    } else if (got_i != last_i_ || got_q != last_q_) {
      checker_->check(false, "cycle %llu iq changed between pulses", static_cast<unsigned long long>(now));
    }

    while (!early_due_.empty() && early_due_.front() == now) {
      if (status_.early_count != 0xffff) ++status_.early_count;
      early_due_.pop_front();
      ++early_pulses_;
    }
    bool expect_event = false;
    while (!events_due_.empty() && events_due_.front() == now) {
      expect_event = true;
      events_due_.pop_front();
    }
    if (!windows_due_.empty() && windows_due_.front().due == now) {
      const qf::AdcWindowResult& window = windows_due_.front().result;
      const bool fresh = (window.stuck_mask & ~status_.stuck_mask) != 0 || (window.frozen && !status_.frozen) ||
                         (window.clip_fault && !status_.clip_fault);
      expect_event = expect_event || fresh;
      status_.stuck_mask = window.stuck_mask;
      status_.frozen = window.frozen;
      status_.clip_fault = window.clip_fault;
      status_.clip_count = window.clip_count;
      last_window_ = window;
      ++windows_;
      windows_due_.pop_front();
    }
    if (expect_event) ++fault_pulses_;
    if (reset_now) expect_event = false;

    checker_->check(dut_.ev_fault_o == expect_event, "cycle %llu ev_fault %d expected %d",
                    static_cast<unsigned long long>(now), dut_.ev_fault_o, expect_event);
    checker_->check(dut_.strobe_early_count_o == status_.early_count && dut_.stuck_mask_o == status_.stuck_mask &&
                        dut_.frozen_o == status_.frozen && dut_.clip_fault_o == status_.clip_fault &&
                        dut_.clip_count_o == status_.clip_count && dut_.sat_count_o == status_.sat_count,
                    "cycle %llu status early %u stuck %03x frozen %d clip %d/%u sat %u, expected %u %03x %d %d/%u %u",
                    static_cast<unsigned long long>(now), dut_.strobe_early_count_o, dut_.stuck_mask_o,
                    dut_.frozen_o, dut_.clip_fault_o, dut_.clip_count_o, dut_.sat_count_o, status_.early_count,
                    status_.stuck_mask, status_.frozen, status_.clip_fault, status_.clip_count, status_.sat_count);
  }

  Vtb_frontend_top dut_;
  qf::Checker* checker_;
  qf::FrontendModel model_;
  qf::AdcMonitorModel monitor_;
  Config config_;
  Status status_;
  qf::AdcWindowResult last_window_;
  std::deque<ExpectedOutput> outputs_due_;
  std::deque<ExpectedWindow> windows_due_;
  std::deque<uint64_t> events_due_;
  std::deque<uint64_t> early_due_;
  std::vector<std::complex<double>> outputs_;
  uint64_t cycle_ = 0;
  uint64_t last_accept_ = 0;
  bool accepted_since_reset_ = false;
  bool in_reset_ = false;
  int16_t last_i_ = 0;
  int16_t last_q_ = 0;
  uint16_t force_mask_ = 0;
  uint16_t force_value_ = 0;
  int windows_ = 0;
  int early_pulses_ = 0;
  int fault_pulses_ = 0;
};

int tone_code(double amplitude, double freq, double phase, double offset, uint64_t k) {
  const double value = amplitude * std::cos(2 * kPi * freq * static_cast<double>(k) / kSampleRate + phase) + offset;
  return static_cast<int>(std::clamp(std::lround(value), -2048L, 2047L));
}

// Random words, configurations, gaps, early strobes and resets against the model
void run_random(Bench& bench, qf::Checker& checker, std::mt19937_64& rng) {
  bench.reset(4);
  for (int segment = 0; segment < 6; ++segment) {
    Config config;
    config.dc_shift = static_cast<unsigned>(rng() % 16);
    config.clip_limit = static_cast<unsigned>(rng() % 64);
    const unsigned gains[] = {0x0100, 0x0040, 0x0180, 0x0400, 0x1000, static_cast<unsigned>(rng() & 0xffff)};
    config.gain = gains[segment];
    bench.apply(config);
    const uint64_t reset_at = 2000 + rng() % 4000;
    checker.progress("random segment %d dc_shift %u gain 0x%04x", segment, config.dc_shift, config.gain);
    for (uint64_t n = 0; n < 8000; ++n) {
      // Mix full-range words with a few sticky DC runs
      int code = static_cast<int>(rng() & 0xfff);
      if ((n / 500) % 3 == 1) code = static_cast<int>(rng() % 256) + 1500;
      int spacing = kStrobePeriod;
      const unsigned pick = static_cast<unsigned>(rng() % 100);
      if (pick < 8) spacing += static_cast<int>(rng() % 20);
      if (pick >= 98) {
        // Send an early strobe inside the gap, which must be dropped
        const int early = 1 + static_cast<int>(rng() % 9);
        bench.step(true, code);
        bench.idle(early - 1);
        bench.step(true, static_cast<int>(rng() & 0xfff));
        bench.idle(kStrobePeriod - early - 1);
        continue;
      }
      if (n == reset_at) {
        bench.reset(1 + static_cast<int>(rng() % 6));
        checker.progress("reset in traffic at sample %llu", static_cast<unsigned long long>(n));
      }
      bench.sample(code, spacing);
    }
    bench.drain();
  }
}

// Tones at the carrier, beside it and out of band, strong and weak
void run_tones(Bench& bench, qf::Checker& checker, std::mt19937_64& rng) {
  struct Tone {
    double amplitude;
    double freq;
    double offset;
    unsigned gain;
  };
  const Tone tones[] = {
      {2047.0, 4.0e6, 0.0, 0x0100},  {2047.0, 4.005e6, 30.0, 0x0100}, {2047.0, 3.995e6, -30.0, 0x0100},
      {2.0, 4.0e6, 0.0, 0x0100},     {2.0, 4.002e6, 0.0, 0x4000},     {1500.0, 4.6e6, 0.0, 0x0100},
      {2047.0, 12.0e6, 0.0, 0x0400}, {2047.0, 4.0e6, 0.0, 0x0400},    {900.0, 1.0e6, 200.0, 0x0200},
  };
  for (const Tone& tone : tones) {
    Config config;
    config.gain = tone.gain;
    config.dc_shift = 6;
    bench.apply(config);
    bench.reset(3);
    bench.clear_outputs();
    const double phase = 2 * kPi * static_cast<double>(rng() % 1000) / 1000.0;
    for (uint64_t k = 0; k < 6000; ++k) bench.sample(tone_code(tone.amplitude, tone.freq, phase, tone.offset, k));
    bench.drain();

    // Report the settled magnitude
    const auto& out = bench.outputs();
    double sum = 0;
    int count = 0;
    for (size_t n = out.size() / 2; n < out.size(); ++n, ++count) sum += std::abs(out[n]);
    const double magnitude = count ? sum / count : 0;
    checker.progress("tone %.3f MHz amplitude %.0f gain 0x%04x: mean |IQ| %.1f", tone.freq / 1e6, tone.amplitude,
                     tone.gain, magnitude);
    if (tone.amplitude == 2047.0 && tone.freq == 4.0e6 && tone.gain == 0x0100) {
      checker.check(std::fabs(magnitude / 8192.0 - 1.0) < 0.02, "full-scale tone gives |IQ| %.1f, expected about 8192",
                    magnitude);
    }
    if (tone.amplitude == 2.0 && tone.freq == 4.0e6) {
      checker.check(magnitude > 6.0, "weak tone gives |IQ| %.1f, expected about 8", magnitude);
    }
  }
}

// Dropped strobes, stuck bits, clipping and a frozen word
void run_faults(Bench& bench, qf::Checker& checker) {
  constexpr int kWindow = qf::AdcMonitorModel::kWindow;
  auto window_of = [&](auto code_of) {
    for (int k = 0; k < kWindow; ++k) bench.sample(code_of(k));
    bench.drain();
  };
  auto sine = [](int k) { return tone_code(2047.0, 3.9e6, 0.3, 0.0, static_cast<uint64_t>(k)); };

  // Early strobes one to nine cycles after an accepted one
  Config config;
  bench.apply(config);
  bench.reset(3);
  checker.progress("early strobes");
  for (int gap = 1; gap < kStrobePeriod; ++gap) {
    const int pulses = bench.early_pulses();
    bench.step(true, 100);
    bench.idle(gap - 1);
    bench.step(true, 1000);
    bench.idle(kStrobePeriod - gap - 1);
    bench.drain();
    checker.check(bench.early_pulses() == pulses + 1, "strobe %d cycles after the last was not dropped", gap);
  }
  checker.check(bench.status().early_count == kStrobePeriod - 1, "early count %u expected %d",
                bench.status().early_count, kStrobePeriod - 1);

  // Each bit stuck at either level under a full-scale sine
  bench.reset(3);
  window_of(sine);
  checker.check(bench.last_window().stuck_mask == 0 && !bench.last_window().frozen, "healthy sine flagged");
  for (int bit = 0; bit < 12; ++bit) {
    for (int level = 0; level < 2; ++level) {
      const int pulses = bench.fault_pulses();
      bench.force_bits(static_cast<uint16_t>(1u << bit), static_cast<uint16_t>(level << bit));
      window_of(sine);
      bench.force_bits(0, 0);
      checker.check(bench.status().stuck_mask == (1u << bit), "bit %d stuck at %d gives mask %03x", bit, level,
                    bench.status().stuck_mask);
      checker.check(bench.fault_pulses() == pulses + 1, "bit %d stuck at %d raised no fault event", bit, level);
      window_of(sine);
      checker.check(bench.status().stuck_mask == 0, "bit %d mask not cleared by a healthy window", bit);
    }
  }
  checker.progress("stuck bits done, %d windows", bench.windows());

  // A small signal that never reaches a bit does not flag it
  window_of([](int k) { return tone_code(100.0, 3.9e6, 0.0, 0.0, static_cast<uint64_t>(k)); });
  checker.check(bench.status().stuck_mask == 0, "small signal flagged %03x", bench.status().stuck_mask);

  // Clipping at, below and above the limit
  const unsigned limits[] = {16, 0, 100};
  for (unsigned limit : limits) {
    config.clip_limit = limit;
    bench.apply(config);
    for (int extra = -1; extra <= 1; ++extra) {
      const int clipped = static_cast<int>(limit) + extra;
      if (clipped < 0) continue;
      window_of([&](int k) {
        if (k < clipped) return (k % 2) ? 2047 : -2048;
        return sine(k) / 2;
      });
      const bool fault = clipped > static_cast<int>(limit);
      checker.check(bench.status().clip_count == clipped && bench.status().clip_fault == fault,
                    "clip limit %u with %d clipped gives count %u fault %d", limit, clipped,
                    bench.status().clip_count, bench.status().clip_fault);
    }
  }
  checker.progress("clipping done");

  // A frozen word mid-code and at zero
  config.clip_limit = 16;
  bench.apply(config);
  for (int code : {0x123, 0x000, 0xabc}) {
    const int pulses = bench.fault_pulses();
    window_of([&](int) { return code; });
    checker.check(bench.status().frozen && bench.status().stuck_mask == 0, "word %03x frozen %d mask %03x", code,
                  bench.status().frozen, bench.status().stuck_mask);
    checker.check(bench.fault_pulses() == pulses + 1, "frozen word %03x raised no fault event", code);
    window_of(sine);
    checker.check(!bench.status().frozen, "frozen flag not cleared");
  }
  checker.progress("frozen word done");
}

// Measure rejection and flatness from the RTL output with tones
void run_fir(Bench& bench, qf::Checker& checker) {
  constexpr double kOutRate = kSampleRate / 4;
  constexpr int kSettle = 40;
  constexpr int kRecord = 3200;
  constexpr double kAmplitude = 2000.0;
  Config config;
  config.gain = 0x0400;
  config.dc_shift = 15;

  // Correlate the output with a complex tone at the output rate
  auto level = [&](double freq) {
    const auto& out = bench.outputs();
    std::complex<double> acc = 0;
    for (int n = 0; n < kRecord; ++n) {
      const double angle = -2 * kPi * freq * static_cast<double>(n + kSettle) / kOutRate;
      acc += out[n + kSettle] * std::polar(1.0, angle);
    }
    return std::abs(acc) / kRecord;
  };
  auto play = [&](double freq) {
    bench.apply(config);
    bench.reset(3);
    bench.clear_outputs();
    for (uint64_t k = 0; k < 4 * (kRecord + kSettle + 2); ++k) bench.sample(tone_code(kAmplitude, freq, 0.7, 0.0, k));
    bench.drain();
  };

  play(4.005e6);
  const double reference = level(5e3);
  checker.progress("reference level %.1f at 5 kHz", reference);

  // Passband flatness up to 1 MHz
  double low = reference;
  double high = reference;
  for (double offset : {-1.0e6, -0.75e6, -0.5e6, -0.25e6, 0.25e6, 0.5e6, 0.75e6, 1.0e6}) {
    play(4.0e6 + offset);
    const double value = level(offset);
    low = std::min(low, value);
    high = std::max(high, value);
    checker.progress("passband %+.2f MHz: %+.4f dB", offset / 1e6, 20 * std::log10(value / reference));
  }
  const double ripple = 20 * std::log10(high / low);
  checker.progress("passband ripple to 1 MHz: %.4f dB (limit 0.1 dB) %s", ripple, ripple <= 0.1 ? "PASS" : "FAIL");
  checker.check(ripple <= 0.1, "passband ripple %.4f dB exceeds 0.1 dB", ripple);

  // Images around -8 MHz from tones near 4 MHz, and +8 and 16 MHz from tones near 12 MHz
  double worst = 1e9;
  for (double offset : {-1.5e6, -1.0e6, -0.5e6, -5e3, 5e3, 0.5e6, 1.0e6, 1.5e6}) {
    play(4.0e6 + offset);
    const double image = 20 * std::log10(reference / level(-offset));
    play(12.0e6 + offset);
    const double upper = 20 * std::log10(reference / level(offset));
    const double nyquist = 20 * std::log10(reference / level(-offset));
    checker.progress("rejection at %+.3f MHz: -8 MHz band %.1f dB, +8 MHz band %.1f dB, 16 MHz band %.1f dB",
                     offset / 1e6, image, upper, nyquist);
    worst = std::min({worst, image, upper, nyquist});
  }
  checker.progress("worst image rejection: %.1f dB (limit 60 dB) %s", worst, worst >= 60.0 ? "PASS" : "FAIL");
  checker.check(worst >= 60.0, "image rejection %.1f dB below 60 dB", worst);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  const std::string test = qf::plusarg_string(argc, argv, "test", "model");
  qf::Checker checker(("frontend_" + test).c_str());
  std::mt19937_64 rng(qf::plusarg(argc, argv, "seed", 1));
  Bench bench(&context, &checker);

  if (test == "model") {
    run_random(bench, checker, rng);
    run_tones(bench, checker, rng);
  } else if (test == "fault") {
    run_faults(bench, checker);
  } else if (test == "fir") {
    run_fir(bench, checker);
  } else {
    checker.check(false, "unknown test %s", test.c_str());
  }
  checker.progress("%llu cycles", static_cast<unsigned long long>(bench.cycle()));
  return checker.finish();
}
