// Split-output modulator testbench

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_dsm_top.h"
#include "efm_model.h"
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
    dut_->eval();
  }
  ~Bench() { dut_->final(); }

  qf::Checker& checker() { return checker_; }
  uint64_t cycles() const { return cycles_; }

  void reset() {
    dut_->rst_ni = 0;
    dut_->run_i = 0;
    dut_->eval();
    for (int i = 0; i < 4; ++i) {
      clock();
      checker_.check(!dut_->enable_o && dut_->units_o == 0, "outputs driven in reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    last_run_ = false;
    model_.reset();
  }

  // Drive one cycle, then check the answer that appears after the edge
  int cycle(bool run, int32_t x) {
    dut_->run_i = run;
    dut_->x_i = static_cast<int16_t>(x);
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
    } else {
      checker_.check(!dut_->enable_o && units == 0, "cycle %llu: enable %d elements 0x%04X while idle", ull(cycles_),
                     dut_->enable_o, units);
      if (!last_run_) checker_.check(units == before, "cycle %llu: element toggled while disabled", ull(cycles_));
    }
    last_run_ = run;
    return y;
  }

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
  bool record_ = false;
  std::vector<int> recorded_;
  uint64_t cycles_ = 0;
  int min_count_ = qf::dsm::kUnits;
  int max_count_ = 0;
};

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

  checker.progress("element count seen from %d to %d", bench.min_count(), bench.max_count());
  checker.check(bench.min_count() == 0 && bench.max_count() == qf::dsm::kUnits,
                "element count did not span 0 to %d", qf::dsm::kUnits);
  checker.progress("%llu cycles simulated", static_cast<unsigned long long>(bench.cycles()));
  return checker.finish();
}
