// Split-output modulator testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_dsm_top.h"
#include "efm_model.h"
#include "frontend_model.h"
#include "passage_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr double kClockHz = 320.0e6;
constexpr int kFftLog2 = 20;
constexpr int kFftSize = 1 << kFftLog2;
constexpr double kBandLowHz = 3.0e6;
constexpr double kBandHighHz = 5.0e6;
// Odd bin count near 4 MHz, so the sine repeats only over the whole record
constexpr int kToneBin = 13117;
constexpr double kSnrToleranceDb = 3.0;
constexpr int32_t kInputMin = -7 * (1 << qf::dsm::kSplitBits);

// Expected element map of one cycle, from the split of the conventional sum
struct Split {
  uint32_t units = 0;
  int y = 0;
};

Split split_of(int32_t x, int32_t e1, int32_t e2) {
  const int32_t msb = x >= 0 ? x >> qf::dsm::kSplitBits : -((-x + qf::dsm::kResidualMask) >> qf::dsm::kSplitBits);
  const int32_t low = x - (msb << qf::dsm::kSplitBits);
  const int32_t doubled = 2 * (e1 & 0x7FF);
  const int32_t filter_low = (doubled - e2) & qf::dsm::kResidualMask;
  Split split;
  for (int i = 0; i < 12; ++i)
    if (msb + 7 > i) split.units |= 1u << i;
  const int carry = low + filter_low >= 4096 ? 1 : 0;
  const int term_e1 = (e1 >> 11) & 1;
  const int term_e2 = doubled >= e2 ? 1 : 0;
  split.units |= uint32_t(carry) << 12 | uint32_t(term_e1) << 13 | uint32_t(term_e2) << 14;
  split.y = msb + (term_e1 + term_e2 - 1) + carry;
  return split;
}

void fft(std::vector<std::complex<double>>& data) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t length = 2; length <= n; length <<= 1) {
    const std::complex<double> root = std::polar(1.0, -2.0 * M_PI / double(length));
    for (size_t start = 0; start < n; start += length) {
      std::complex<double> w(1.0, 0.0);
      for (size_t k = 0; k < length / 2; ++k) {
        const std::complex<double> a = data[start + k];
        const std::complex<double> b = data[start + k + length / 2] * w;
        data[start + k] = a + b;
        data[start + k + length / 2] = a - b;
        w *= root;
      }
    }
  }
}

// In-band noise of the order-2 shaping, (1 - z^-1)^2 on white error of variance 1/12 (Complexity
// and Power Reduction in Digital Delta-Sigma Modulators, Section 2.5), over a band off DC
double predicted_snr_db(double amplitude_lsb) {
  const double w1 = 2.0 * M_PI * kBandLowHz / kClockHz;
  const double w2 = 2.0 * M_PI * kBandHighHz / kClockHz;
  const int steps = 20000;
  double integral = 0.0;
  for (int i = 0; i <= steps; ++i) {
    const double w = w1 + (w2 - w1) * i / steps;
    const double shape = std::pow(2.0 * std::sin(w / 2.0), 4);
    const double weight = (i == 0 || i == steps) ? 1.0 : (i % 2 ? 4.0 : 2.0);
    integral += weight * shape;
  }
  integral *= (w2 - w1) / (3.0 * steps);
  const double noise = integral / (12.0 * M_PI);
  const double signal = 0.5 * std::pow(amplitude_lsb / 4096.0, 2);
  return 10.0 * std::log10(signal / noise);
}

double measured_snr_db(const std::vector<int>& y) {
  std::vector<std::complex<double>> spectrum(y.begin(), y.end());
  fft(spectrum);
  const double bin_hz = kClockHz / kFftSize;
  const int low = static_cast<int>(std::ceil(kBandLowHz / bin_hz));
  const int high = static_cast<int>(std::floor(kBandHighHz / bin_hz));
  double noise = 0.0;
  for (int k = low; k <= high; ++k)
    if (k != kToneBin) noise += std::norm(spectrum[k]);
  return 10.0 * std::log10(std::norm(spectrum[kToneBin]) / noise);
}

class Bench {
 public:
  Bench(int argc, char** argv) : checker_("dsm") {
    context_.commandArgs(argc, argv);
    dut_ = std::make_unique<Vtb_dsm_top>(&context_);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->run_i = 0;
    dut_->x_i = 0;
    dut_->ramp_i = 0;
    dut_->ramp_level_i = 0;
    dut_->eval();
  }
  ~Bench() { dut_->final(); }

  qf::Checker& checker() { return checker_; }
  uint64_t cycles() const { return cycles_; }

  void reset() {
    dut_->rst_ni = 0;
    dut_->run_i = 0;
    dut_->ramp_i = 0;
    dut_->eval();
    for (int i = 0; i < 4; ++i) {
      clock();
      checker_.check(!dut_->enable_o && dut_->units_o == 0, "outputs driven in reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    last_run_ = false;
    last_ramp_ = false;
    model_.reset();
  }

  // Drive one cycle, then check the answer that appears after the edge
  int cycle(bool run, int32_t x, bool ramp = false, int level = 0) {
    dut_->run_i = run;
    dut_->x_i = static_cast<int16_t>(x);
    dut_->ramp_i = ramp;
    dut_->ramp_level_i = static_cast<uint8_t>(level);
    if (run && !last_run_) model_.reset();
    const Split expect = split_of(x, model_.residual(1), model_.residual(2));
    const int y = run ? model_.step(x) : 0;
    const uint32_t before = dut_->units_o;
    clock();
    const uint32_t units = dut_->units_o & 0x7FFF;
    if (run) {
      checker_.check(y >= qf::dsm::kOutputMin && y <= qf::dsm::kOutputMax, "cycle %llu: model output %d out of range",
                     ull(cycles_), y);
      checker_.check(expect.y == y, "cycle %llu: split terms give %d, the sum %d", ull(cycles_), expect.y, y);
      checker_.check(dut_->enable_o, "cycle %llu: enable low after a run cycle", ull(cycles_));
      const int count = __builtin_popcount(units);
      checker_.check(count == y + qf::dsm::kUnitOffset, "cycle %llu: x %d, %d elements set, conventional output %d",
                     ull(cycles_), x, count, y);
      checker_.check(units == expect.units, "cycle %llu: x %d, elements 0x%04X, expected 0x%04X", ull(cycles_), x,
                     units, expect.units);
      min_count_ = std::min(min_count_, count);
      max_count_ = std::max(max_count_, count);
      if (record_) recorded_.push_back(count - qf::dsm::kUnitOffset);
    } else if (ramp) {
      // The modulator rests (Y = 0), so the count is the ramp level on the offset elements
      const uint32_t want = (1u << level) - 1u;
      checker_.check(dut_->enable_o && units == want, "cycle %llu: ramp level %d, enable %d elements 0x%04X",
                     ull(cycles_), level, dut_->enable_o, units);
      if (!last_run_)
        checker_.check(__builtin_popcount(units ^ before) <= 1, "cycle %llu: ramp switched %d elements at once",
                       ull(cycles_), __builtin_popcount(units ^ before));
    } else {
      checker_.check(!dut_->enable_o && units == 0, "cycle %llu: enable %d elements 0x%04X while idle", ull(cycles_),
                     dut_->enable_o, units);
      if (!last_run_ && !last_ramp_)
        checker_.check(units == before, "cycle %llu: element toggled while disabled", ull(cycles_));
    }
    last_run_ = run;
    last_ramp_ = ramp && !run;
    units_ = units;
    enable_ = dut_->enable_o;
    return y;
  }

  uint32_t units() const { return units_; }
  bool enabled() const { return enable_; }

  void record(bool on) {
    record_ = on;
    if (on) recorded_.clear();
  }
  const std::vector<int>& recorded() const { return recorded_; }
  int min_count() const { return min_count_; }
  int max_count() const { return max_count_; }

  // Drop the reset pin between two cycles, as an asynchronous reset in mid-run
  void pulse_reset() {
    dut_->rst_ni = 0;
    dut_->eval();
    checker_.check(!dut_->enable_o && dut_->units_o == 0, "outputs driven as reset asserts");
    reset();
  }

 private:
  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

  void clock() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++cycles_;
  }

  VerilatedContext context_;
  std::unique_ptr<Vtb_dsm_top> dut_;
  qf::Checker checker_;
  qf::dsm::Efm model_;
  bool last_run_ = false;
  bool last_ramp_ = false;
  uint32_t units_ = 0;
  bool enable_ = false;
  bool record_ = false;
  std::vector<int> recorded_;
  uint64_t cycles_ = 0;
  int min_count_ = qf::dsm::kUnits;
  int max_count_ = 0;
};

// Offset ramp and the envelope seen through the loop coupler

constexpr int kRampLevels = 7;
constexpr uint32_t kFreqWord = 53'687'091;
constexpr int kAmplitude = 4096;
constexpr int kCyclesPerStrobe = 10;
constexpr int kCyclesPerEnvelope = 640;
constexpr double kCouplingCodes = 100.0;
constexpr double kNoRiseDb = 0.2;
constexpr double kStepSeenDb = 1.0;

// Drive a ramp up of step cycles per level, the same as the injector's
void ramp_up(Bench& bench, int step, const std::function<void(Bench&)>& after_cycle) {
  for (int level = 1; level <= kRampLevels; ++level)
    for (int i = 0; i < step; ++i) {
      bench.cycle(false, 0, true, level);
      after_cycle(bench);
    }
}

void ramp_down(Bench& bench, int step, const std::function<void(Bench&)>& after_cycle) {
  for (int level = kRampLevels; level >= 1; --level)
    for (int i = 0; i < step; ++i) {
      bench.cycle(false, 0, true, level);
      after_cycle(bench);
    }
}

// Bits of the burst: a preamble of ones, then data with runs of zeros, so that the steady level
// includes bits with no reversal
constexpr int kPreambleOnes = 20;
constexpr int kBurstBits = 60;

bool burst_bit(uint64_t n) { return n < kPreambleOnes || ((n * 2654435761u) >> 11) % 3 != 0; }

// Modulator input of the burst carrier in cycle t, as the injector forms it
class BurstInput {
 public:
  int32_t next(uint64_t t) {
    const uint64_t bit = (t * kFreqWord) >> 35;
    while (bits_done_ <= bit) sign_ = burst_bit(bits_done_++) ? -sign_ : sign_;
    const uint32_t phase = static_cast<uint32_t>((t * kFreqWord) & 0xFFFFFFFFull);
    const unsigned k = phase >> 22;
    const int s = static_cast<int>(std::lround(32767.0 * std::sin(2.0 * M_PI * (k + 0.5) / 1024.0)));
    const int32_t magnitude = static_cast<int32_t>((int64_t(std::abs(s)) * kAmplitude + 16384) / 32768);
    return sign_ * (s < 0 ? -magnitude : magnitude);
  }

 private:
  uint64_t bits_done_ = 0;
  int sign_ = -1;
};

// Biquad section
struct Section {
  double b0 = 0, b1 = 0, b2 = 0, a1 = 0, a2 = 0, z1 = 0, z2 = 0;
  double run(double x) {
    const double y = b0 * x + z1;
    z1 = b1 * x - a1 * y + z2;
    z2 = b2 * x - a2 * y;
    return y;
  }
};

enum class Dac { SingleEnded, Steered };
enum class Reconstruction { BandPass, LowPass };

// Loop coupler: element currents, a reconstruction filter and the coupling into the ADC codes
class CouplerModel {
 public:
  CouplerModel(Dac dac, Reconstruction filter, uint64_t seed) : dac_(dac) {
    std::mt19937_64 rng(seed);
    std::normal_distribution<double> normal(0.0, 1.0);
    for (double& gain : gain_) gain = 1.0 + 0.01 * normal(rng);
    if (filter == Reconstruction::BandPass) {
      // Resonator at 4 MHz with Q = 4, unit gain at the centre
      const double w0 = 2.0 * M_PI * 4.0e6 / 320.0e6;
      const double alpha = std::sin(w0) / (2.0 * 4.0);
      const double norm = 1.0 + alpha;
      Section s;
      s.b0 = alpha / norm;
      s.b1 = 0.0;
      s.b2 = -alpha / norm;
      s.a1 = -2.0 * std::cos(w0) / norm;
      s.a2 = (1.0 - alpha) / norm;
      sections_.push_back(s);
    } else {
      // Fourth-order Butterworth at 10 MHz, as the top-level coupler
      const double k = std::tan(M_PI * 10.0e6 / 320.0e6);
      for (int p = 0; p < 2; ++p) {
        const double theta = M_PI * (2 * p + 1) / 8.0;
        const double q = 1.0 / (2.0 * std::cos(theta));
        const double norm = 1.0 / (1.0 + k / q + k * k);
        Section s;
        s.b0 = k * k * norm;
        s.b1 = 2.0 * s.b0;
        s.b2 = s.b0;
        s.a1 = 2.0 * (k * k - 1.0) * norm;
        s.a2 = (1.0 - k / q + k * k) * norm;
        sections_.push_back(s);
      }
    }
  }

  // Element count less its offset, with no element error: the waveform of a DAC with no offset
  double clock_ideal(int output) {
    double drive = output;
    for (Section& s : sections_) drive = s.run(drive);
    return drive;
  }

  double clock(bool enable, uint32_t units) {
    double drive = 0.0;
    if (enable)
      for (int u = 0; u < qf::dsm::kUnits; ++u) {
        const bool on = (units >> u) & 1u;
        drive += gain_[u] * (dac_ == Dac::SingleEnded ? (on ? 1.0 : 0.0) : (on ? 0.5 : -0.5));
      }
    for (Section& s : sections_) drive = s.run(drive);
    return drive;
  }

 private:
  Dac dac_;
  std::array<double, qf::dsm::kUnits> gain_{};
  std::vector<Section> sections_;
};

// Envelope samples of one channel fed from the coupler, as the front end and passage estimator form them
class EnvelopeProbe {
 public:
  void clock(uint64_t cycle, double coupled) {
    if (cycle % kCyclesPerStrobe != 0) return;
    const int code = static_cast<int>(std::clamp<long>(std::lround(kCouplingCodes * coupled), -2048, 2047));
    qf::FrontendSample sample;
    if (!frontend_.push(code, 10, 0x100, &sample)) return;
    uint32_t value = 0;
    uint64_t stamp = 0;
    if (envelope_.add(sample.i, sample.q, cycle, value, stamp)) samples_.push_back({stamp, double(value)});
  }
  const std::vector<std::pair<uint64_t, double>>& samples() const { return samples_; }

 private:
  qf::FrontendModel frontend_;
  qf::passage::Envelope envelope_;
  std::vector<std::pair<uint64_t, double>> samples_;
};

struct RampFigures {
  double start_rise_db = 0.0;  // largest envelope sample up to the end of bit 2 over the steady one
  double end_rise_db = 0.0;    // largest sample from the last bit on over the steady one
  double start_offset_db = 0.0;  // the same samples over those of a DAC with no offset
  double end_offset_db = 0.0;
};

// One self-test-like burst: lead-in, ramp up, preamble bits, ramp down, tail
RampFigures measure_ramp(Bench& bench, int step, Dac dac, Reconstruction filter, int lead_in, uint64_t seed) {
  CouplerModel coupler(dac, filter, seed);
  CouplerModel ideal(dac, filter, seed);
  EnvelopeProbe probe;
  EnvelopeProbe ideal_probe;
  uint64_t cycle = 0;
  int output = 0;
  auto sample = [&](Bench& b) {
    probe.clock(cycle, coupler.clock(b.enabled(), b.units()));
    ideal_probe.clock(cycle, ideal.clock_ideal(output));
    ++cycle;
  };
  for (int i = 0; i < 64 * kCyclesPerEnvelope + lead_in; ++i) {
    bench.cycle(false, 0);
    sample(bench);
  }
  const uint64_t enable_at = cycle;
  ramp_up(bench, step, sample);
  const uint64_t modulation_at = cycle;
  const uint64_t length = uint64_t(kBurstBits) * kCyclesPerEnvelope;
  BurstInput input;
  for (uint64_t t = 0; t < length; ++t) {
    output = bench.cycle(true, input.next(t));
    sample(bench);
  }
  output = 0;
  const uint64_t modulation_end = cycle;
  ramp_down(bench, step, sample);
  for (int i = 0; i < 8 * kCyclesPerEnvelope; ++i) {
    bench.cycle(false, 0);
    sample(bench);
  }

  // Steady level from the data bits, then the largest samples at either end
  struct Levels {
    double steady = 0.0, start = 0.0, end = 0.0;
  };
  auto levels_of = [&](const EnvelopeProbe& from) {
    Levels levels;
    for (const auto& [stamp, value] : from.samples()) {
      const uint64_t last = stamp + kCyclesPerEnvelope;
      if (stamp >= modulation_at + (kPreambleOnes + 2) * kCyclesPerEnvelope &&
          last <= modulation_end - 2 * kCyclesPerEnvelope)
        levels.steady = std::max(levels.steady, value);
      if (last > enable_at && stamp < modulation_at + 2 * kCyclesPerEnvelope) levels.start = std::max(levels.start, value);
      if (last > modulation_end - kCyclesPerEnvelope) levels.end = std::max(levels.end, value);
    }
    return levels;
  };
  const Levels got = levels_of(probe);
  const Levels want = levels_of(ideal_probe);
  auto db = [](double a, double b) { return 10.0 * std::log10(std::max(a, 1.0) / std::max(b, 1.0)); };
  RampFigures figures;
  figures.start_rise_db = db(got.start, got.steady);
  figures.end_rise_db = db(got.end, got.steady);
  figures.start_offset_db = db(got.start, want.start);
  figures.end_offset_db = db(got.end, want.end);
  return figures;
}

int32_t sine(double amplitude, int64_t n) {
  return static_cast<int32_t>(std::lround(amplitude * std::sin(2.0 * M_PI * double(kToneBin) * double(n) / kFftSize)));
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  qf::Checker& checker = bench.checker();
  const uint64_t seed = static_cast<uint64_t>(qf::plusarg(argc, argv, "seed", 1));
  const int64_t cycles = std::max<int64_t>(kFftSize, qf::plusarg(argc, argv, "cycles", kFftSize));
  std::mt19937_64 rng(seed);
  bench.reset();

  // Idle with a moving input
  checker.progress("idle with the input moving");
  for (int i = 0; i < 2000; ++i) bench.cycle(false, static_cast<int32_t>(rng() % 53248) + kInputMin);

  // Sines at the reset amplitude and at the largest one, with their in-band SNR
  for (double amplitude : {4096.0, double(qf::dsm::kMaxInput)}) {
    checker.progress("sine of amplitude %.0f at %.4f MHz, %lld cycles", amplitude,
                     kToneBin * kClockHz / kFftSize / 1e6, static_cast<long long>(cycles));
    bench.record(true);
    for (int64_t n = 0; n < cycles; ++n) bench.cycle(true, sine(amplitude, n));
    bench.record(false);
    std::vector<int> y(bench.recorded().begin(), bench.recorded().begin() + kFftSize);
    const double measured = measured_snr_db(y);
    const double predicted = predicted_snr_db(amplitude);
    checker.progress("amplitude %.0f: in-band SNR %.1f dB over 3 to 5 MHz, order-2 shaping predicts %.1f dB", amplitude,
                     measured, predicted);
    checker.check(std::fabs(measured - predicted) <= kSnrToleranceDb,
                  "amplitude %.0f: SNR %.1f dB differs from the predicted %.1f dB by more than %.0f dB", amplitude,
                  measured, predicted, kSnrToleranceDb);
    bench.cycle(false, 0);
  }

  // Random input over the whole legal range
  checker.progress("random input from %d to %d, %lld cycles", kInputMin, qf::dsm::kMaxInput,
                   static_cast<long long>(cycles));
  std::uniform_int_distribution<int32_t> full(kInputMin, qf::dsm::kMaxInput);
  for (int64_t n = 0; n < cycles; ++n) bench.cycle(true, full(rng));
  bench.cycle(false, 0);

  // Both ends of the range held
  checker.progress("input held at either end of the range");
  for (int32_t level : {kInputMin, qf::dsm::kMaxInput, -1, 0}) {
    for (int i = 0; i < 5000; ++i) bench.cycle(true, level);
    bench.cycle(false, level);
  }

  // Bursts with idle gaps, each burst starting from zero state
  checker.progress("bursts of random length with idle gaps");
  for (int burst = 0; burst < 400; ++burst) {
    const int length = 1 + static_cast<int>(rng() % 600);
    const int gap = 1 + static_cast<int>(rng() % 40);
    for (int i = 0; i < length; ++i) bench.cycle(true, full(rng));
    for (int i = 0; i < gap; ++i) bench.cycle(false, full(rng));
  }

  // Reset in mid-run, then a run from the first cycle after it
  checker.progress("reset in mid-run");
  for (int round = 0; round < 20; ++round) {
    const int length = 1 + static_cast<int>(rng() % 3000);
    for (int i = 0; i < length; ++i) bench.cycle(true, full(rng));
    bench.pulse_reset();
    for (int i = 0; i < 500; ++i) bench.cycle(true, full(rng));
  }

  // Ramps of random step between random bursts, and a reset in the middle of a ramp
  checker.progress("offset ramps between bursts");
  auto none = [](Bench&) {};
  for (int round = 0; round < 200; ++round) {
    const int step = 1 + static_cast<int>(rng() % 40);
    ramp_up(bench, step, none);
    const int length = 1 + static_cast<int>(rng() % 400);
    bench.cycle(true, static_cast<int32_t>(rng() % 4096));
    for (int i = 0; i < length; ++i) bench.cycle(true, full(rng));
    ramp_down(bench, step, none);
    for (int i = 0, gap = static_cast<int>(rng() % 20); i < gap; ++i) bench.cycle(false, full(rng));
  }
  for (int level = 1; level <= 4; ++level) bench.cycle(false, 0, true, level);
  bench.pulse_reset();
  bench.cycle(false, 0, true, 1);
  bench.cycle(false, 0);

  // First and last envelope samples through the loop coupler, with and without the ramp
  const int recommended = static_cast<int>(qf::plusarg(argc, argv, "ramp_step", 80));
  struct Setup {
    const char* name;
    Dac dac;
    Reconstruction filter;
  };
  const Setup setups[] = {{"single-ended DAC, band-pass coupler", Dac::SingleEnded, Reconstruction::BandPass},
                          {"single-ended DAC, low-pass coupler", Dac::SingleEnded, Reconstruction::LowPass},
                          {"steered DAC, low-pass coupler", Dac::Steered, Reconstruction::LowPass}};
  for (const Setup& setup : setups) {
    for (int step : {0, 10, 40, recommended, 640}) {
      RampFigures worst{-99.0, -99.0, -99.0, -99.0};
      for (int lead_in = 0; lead_in < kCyclesPerEnvelope; lead_in += 80) {
        const RampFigures f = measure_ramp(bench, step, setup.dac, setup.filter, lead_in, seed + lead_in);
        worst.start_rise_db = std::max(worst.start_rise_db, f.start_rise_db);
        worst.end_rise_db = std::max(worst.end_rise_db, f.end_rise_db);
        worst.start_offset_db = std::max(worst.start_offset_db, f.start_offset_db);
        worst.end_offset_db = std::max(worst.end_offset_db, f.end_offset_db);
      }
      checker.progress("%s, ramp step %d: first samples %+.2f dB, last %+.2f dB over the steady envelope, "
                       "%+.2f dB and %+.2f dB over a DAC with no offset",
                       setup.name, step, worst.start_rise_db, worst.end_rise_db, worst.start_offset_db,
                       worst.end_offset_db);
      if (step == recommended) {
        checker.check(worst.start_rise_db <= kNoRiseDb, "%s: with the ramp the first samples rise %.2f dB", setup.name,
                      worst.start_rise_db);
        checker.check(worst.end_rise_db <= kNoRiseDb, "%s: with the ramp the last samples rise %.2f dB", setup.name,
                      worst.end_rise_db);
      }
      // The probe must see the step that the ramp removes
      if (step == 0 && setup.dac == Dac::SingleEnded && setup.filter == Reconstruction::LowPass)
        checker.check(worst.start_rise_db > kStepSeenDb, "%s: without the ramp the first samples rise only %.2f dB",
                      setup.name, worst.start_rise_db);
    }
  }

  checker.progress("element count seen from %d to %d", bench.min_count(), bench.max_count());
  checker.check(bench.min_count() == 0 && bench.max_count() == qf::dsm::kUnits,
                "element count did not span 0 to %d", qf::dsm::kUnits);
  checker.progress("%llu cycles simulated", static_cast<unsigned long long>(bench.cycles()));
  return checker.finish();
}
