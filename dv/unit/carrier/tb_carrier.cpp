// Carrier recovery testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_carrier_top.h"
#include "carrier_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kCyclesPerSample = 40;
constexpr int kLatCarrier = 21;
constexpr double kAmplitude = 6000.0;
constexpr double kRequiredLockBits = 96.0;
constexpr int kStrobeDelay = 2;
constexpr int kSlipDelay = 41;

// Reference detector threshold for the false-flag rate of the hardware at its operating point,
// 6.0e-6 per locked bit at 12 dB, from the carrier model study
constexpr double kReferenceThreshold = 0.762;

struct SampleResult {
  bool valid = false;
  int latency = -1;
  int16_t i = 0;
  int16_t q = 0;
  uint16_t phase = 0;
  bool lock = false;
  bool tracking = false;
  bool slip = false;
  int lock_losses = 0;
  int slips = 0;
};

int16_t quantize(double value) {
  double rounded = std::nearbyint(value);
  return static_cast<int16_t>(std::clamp(rounded, -32768.0, 32767.0));
}

class Bench {
 public:
  Bench(VerilatedContext* context, qf::Checker* checker)
      : context_(context), dut_(new Vtb_carrier_top(context)), checker_(checker) {
    apply(qf::carrier_reset_settings());
    apply_slip(qf::slip_reset_settings());
    dut_->bit_strobe_i = 0;
    dut_->bit_lock_i = 1;
    dut_->restart_i = 0;
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->iq_valid_i = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  void apply(const qf::CarrierSettings& s) {
    dut_->kp_acq_shift_i = s.kp_acq_shift;
    dut_->ki_acq_shift_i = s.ki_acq_shift;
    dut_->kp_trk_shift_i = s.kp_trk_shift;
    dut_->ki_trk_shift_i = s.ki_trk_shift;
    dut_->lock_window_log2_i = s.lock_window_log2;
    dut_->lock_enter_thresh_i = s.lock_enter_thresh;
    dut_->lock_exit_thresh_i = s.lock_exit_thresh;
    dut_->lock_enter_hold_i = s.lock_enter_hold;
    dut_->lock_exit_hold_i = s.lock_exit_hold;
    dut_->gear_hold_i = s.gear_hold;
    dut_->freq_clamp_i = s.freq_clamp;
  }

  void apply_slip(const qf::SlipSettings& s) {
    dut_->slip_window_log2_i = s.window_log2;
    dut_->slip_thresh_i = s.thresh;
    dut_->slip_snr_floor_i = s.snr_floor;
  }

  // Settle the inputs with the clock low, then take the rising edge
  void tick() {
    dut_->restart_i = cycle_ >= restart_begin_ && cycle_ < restart_end_;
    dut_->clk_i = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  // Hold reset for a few cycles, with the input idle
  void reset(int cycles = 4) {
    dut_->rst_ni = 0;
    dut_->iq_valid_i = 0;
    dut_->eval();
    for (int n = 0; n < cycles; ++n) tick();
    dut_->rst_ni = 1;
    dut_->eval();
    expected_losses_ = 0;
    expected_slips_ = 0;
    restart_begin_ = 0;
    restart_end_ = 0;
  }

  // Hold restart_i high for a number of cycles, starting a number of cycles from now
  void schedule_restart(int from, int cycles) {
    restart_begin_ = cycle_ + static_cast<uint64_t>(from);
    restart_end_ = restart_begin_ + static_cast<uint64_t>(cycles);
  }

  // Restart between two samples, with the input idle, and wait the cycle in which the clears
  // land; returns the event pulses seen meanwhile
  int pulse_restart(int cycles) {
    schedule_restart(0, cycles);
    int events = 0;
    for (int n = 0; n <= cycles; ++n) {
      tick();
      events += dut_->ev_lock_loss_o + dut_->ev_slip_o;
      expected_losses_ += dut_->ev_lock_loss_o;
      expected_slips_ += dut_->ev_slip_o;
    }
    return events;
  }

  // Send one sample and stop after a number of cycles, to cut its pipeline there
  void push_cut(qf::Complex sample, int cycles) {
    dut_->iq_valid_i = 1;
    dut_->iq_i_i = static_cast<uint16_t>(quantize(sample.real()));
    dut_->iq_q_i = static_cast<uint16_t>(quantize(sample.imag()));
    dut_->eval();
    tick();
    dut_->iq_valid_i = 0;
    dut_->eval();
    for (int n = 1; n < cycles; ++n) tick();
  }

  // Send one sample and run one sample period, checking the output timing and values. A sample
  // that starts a bit gets the bit strobe two cycles after its output, as the symbol timing
  // gives it. Every slip flag must come exactly kSlipDelay cycles after a strobe.
  SampleResult push(qf::Complex sample, bool first_of_bit = false, int period = kCyclesPerSample) {
    SampleResult result;
    int16_t in_i = quantize(sample.real());
    int16_t in_q = quantize(sample.imag());
    dut_->iq_i_i = static_cast<uint16_t>(in_i);
    dut_->iq_q_i = static_cast<uint16_t>(in_q);
    for (int n = 0; n < period; ++n) {
      dut_->iq_valid_i = n == 0;
      dut_->bit_strobe_i = first_of_bit && n == kLatCarrier + kStrobeDelay;
      if (dut_->bit_strobe_i) last_strobe_ = cycle_;
      tick();
      if (dut_->ref_valid_o) {
        if (result.valid) checker_->check(false, "cycle %llu: second output for one sample", cycle());
        result.valid = true;
        result.latency = n + 1;
        result.i = static_cast<int16_t>(dut_->ref_i_o);
        result.q = static_cast<int16_t>(dut_->ref_q_o);
        result.phase = dut_->ref_phase_o;
      }
      result.lock_losses += dut_->ev_lock_loss_o;
      result.slips += dut_->ev_slip_o;
      if (dut_->ev_slip_o) {
        checker_->check(cycle_ == last_strobe_ + kSlipDelay,
                        "cycle %llu: slip flag %lld cycles after the last strobe", cycle(),
                        static_cast<long long>(cycle_ - last_strobe_));
      }
    }
    dut_->iq_valid_i = 0;
    dut_->bit_strobe_i = 0;
    result.slip = result.slips > 0;
    result.lock = dut_->lock_o;
    result.tracking = dut_->tracking_o;
    expected_losses_ += result.lock_losses;
    expected_slips_ += result.slips;
    ++samples_;

    // Check the latency and the derotation against the phase the output reports
    if (!checker_->check(result.valid && result.latency == kLatCarrier,
                         "cycle %llu: output latency %d, expected %d", cycle(), result.latency,
                         kLatCarrier)) {
      return result;
    }
    qf::Complex input(in_i, in_q);
    qf::Complex expected = input * std::polar(1.0, -2.0 * kPi * result.phase / 65536.0);
    expected = qf::Complex(std::clamp(expected.real(), -32768.0, 32767.0),
                           std::clamp(expected.imag(), -32768.0, 32767.0));
    double error = std::abs(qf::Complex(result.i, result.q) - expected);
    double tolerance = 3.0 + 2e-4 * std::abs(input);
    max_rotation_error_ = std::max(max_rotation_error_, error);
    if (error > tolerance) {
      checker_->check(false, "cycle %llu: derotated (%d,%d) expected (%.1f,%.1f)", cycle(),
                      result.i, result.q, expected.real(), expected.imag());
    } else {
      ++rotation_checks_;
    }

    // Keep the saturating counters in step with the event pulses
    if (samples_ % 4096 == 0) check_counters();
    return result;
  }

  void check_counters() {
    checker_->check(dut_->lock_loss_count_o == std::min<uint64_t>(expected_losses_, 0xFFFF),
                    "lock loss count %u expected %llu", dut_->lock_loss_count_o,
                    static_cast<unsigned long long>(expected_losses_));
    checker_->check(dut_->slip_count_o == std::min<uint64_t>(expected_slips_, 0xFFFF),
                    "slip count %u expected %llu", dut_->slip_count_o,
                    static_cast<unsigned long long>(expected_slips_));
  }

  unsigned long long cycle() const { return static_cast<unsigned long long>(cycle_); }
  double max_rotation_error() const { return max_rotation_error_; }
  uint64_t rotation_checks() const { return rotation_checks_; }
  Vtb_carrier_top& dut() { return *dut_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_carrier_top> dut_;
  qf::Checker* checker_;
  uint64_t cycle_ = 0;
  uint64_t samples_ = 0;
  uint64_t expected_losses_ = 0;
  uint64_t expected_slips_ = 0;
  uint64_t restart_begin_ = 0;
  uint64_t restart_end_ = 0;
  uint64_t last_strobe_ = ~0ull >> 1;
  double max_rotation_error_ = 0.0;
  uint64_t rotation_checks_ = 0;
};

// Bit boundaries of a source as they leave its filter, the symbol timing's view when locked.
// A shift moves the strobe by whole samples, later when positive.
class BitGrid {
 public:
  explicit BitGrid(int shift = 0) : shift_(shift) {}

  bool next(const qf::BasebandSource& source) {
    size_t depth = static_cast<size_t>(source.filter_delay() + kMaxShift) + 1;
    bits_.push_back(source.bit_index());
    if (bits_.size() > depth) bits_.pop_front();
    if (bits_.size() < depth) return false;
    uint64_t bit = bits_[static_cast<size_t>(kMaxShift - shift_)];
    bool first = bit != last_;
    last_ = bit;
    return first;
  }

 private:
  static constexpr int kMaxShift = 4;
  int shift_;
  std::deque<uint64_t> bits_;
  uint64_t last_ = ~0ull;
};

// One stimulus into the hardware and the models, with the bit strobe from the grid. The
// hardware model is the double-precision form of the hardware detector, and the reference is
// the likelihood-ratio detector that the hardware's detection is measured against.
class SlipRun {
 public:
  SlipRun(Bench& bench, const qf::SourceSettings& settings, int strobe_shift = 0)
      : bench_(bench), source_(settings), model_(qf::carrier_reset_settings()),
        detector_(qf::slip_reset_settings()),
        reference_(qf::LikelihoodSettings{qf::likelihood_gain(settings.amplitude, source_.noise_sigma()),
                                          kReferenceThreshold}),
        grid_(strobe_shift) {
    model_.reset();
    detector_.reset();
    reference_.reset();
    bench_.reset();
  }

  // Run samples; returns the hardware slip events, the models' go to model_slips() and
  // reference_slips()
  int run(long samples) {
    int slips = 0;
    for (long n = 0; n < samples; ++n) {
      qf::Complex sample = source_.next();
      bool first = grid_.next(source_);
      last_ = bench_.push(sample, first);
      slips += last_.slips;
      locked_bits_ += first && last_.tracking;
      qf::Complex quantized(quantize(sample.real()), quantize(sample.imag()));
      qf::CarrierOutput out = model_.step(quantized);
      model_slips_ += detector_.step(out.derotated, out.error_cycles, first, out.tracking);
      model_tested_ += detector_.decided();
      if (reference_.step(out.derotated, first, out.tracking)) {
        reference_slips_ += reference_.slip();
        reference_largest_ = std::max(reference_largest_, reference_.statistic());
      }
    }
    return slips;
  }

  bool acquire(int limit_bits) {
    for (int bit = 0; bit < limit_bits && !last_.tracking; ++bit) run(qf::kSamplesPerBit);
    return last_.tracking;
  }

  // Run up to the sample that lies a set number of samples into its bit
  void run_to_position(int position) {
    for (int n = 0; n <= qf::kSamplesPerBit + 1; ++n) {
      if (static_cast<int>(std::floor(source_.bit_position())) == position) return;
      run(1);
    }
  }

  // Hardware reference against the carrier, in cycles
  double reference_offset() const {
    return std::remainder(source_.carrier_phase_rad() / (2.0 * kPi) - last_.phase / 65536.0, 1.0);
  }

  qf::BasebandSource& source() { return source_; }
  const SampleResult& last() const { return last_; }
  long model_slips() const { return model_slips_; }
  long model_tested() const { return model_tested_; }
  long reference_slips() const { return reference_slips_; }
  long locked_bits() const { return locked_bits_; }
  double reference_largest() const { return reference_largest_; }
  void clear_reference_largest() { reference_largest_ = -1e300; }
  bool model_armed() const {
    return detector_.level_mean() * 16.0 >= detector_.noise_mean() * qf::slip_reset_settings().snr_floor;
  }

 private:
  Bench& bench_;
  qf::BasebandSource source_;
  qf::CarrierModel model_;
  qf::SlipDetector detector_;
  qf::SlipLikelihood reference_;
  BitGrid grid_;
  SampleResult last_;
  long model_slips_ = 0;
  long model_tested_ = 0;
  long reference_slips_ = 0;
  long locked_bits_ = 0;
  double reference_largest_ = -1e300;
};

double percentile(std::vector<double> values, double fraction) {
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(fraction * values.size()));
  return values[std::min(index == 0 ? 0 : index - 1, values.size() - 1)];
}

double mean(const std::vector<double>& values) {
  double sum = 0.0;
  for (double value : values) sum += value;
  return values.empty() ? 0.0 : sum / values.size();
}

// Lock time from field onset, hardware against the model on the same samples
void test_lock(Bench& bench, qf::Checker& checker, int passages, double amplitude_db) {
  const double offsets[] = {-5000.0, 0.0, 5000.0};
  double amplitude = kAmplitude * std::pow(10.0, amplitude_db / 20.0);
  std::vector<double> all_rtl;
  for (double offset : offsets) {
    std::vector<double> rtl_bits;
    std::vector<double> model_bits;
    int agree = 0;
    for (int trial = 0; trial < passages; ++trial) {
      qf::SourceSettings source_settings;
      source_settings.ebn0_db = 10.0;
      source_settings.offset_hz = offset;
      source_settings.amplitude = amplitude;
      source_settings.signal_on = false;
      source_settings.seed = 5000 + trial * 7 + static_cast<uint64_t>(offset + 5000.0);
      source_settings.phase_rad = 2.0 * kPi * std::fmod(trial * 0.618034, 1.0);
      qf::BasebandSource source(source_settings);
      qf::CarrierModel model(qf::carrier_reset_settings());
      model.reset();
      bench.reset();

      // Run noise alone before onset, so the window phase and integrator start anywhere
      int lead_in = (60 + (trial * 37) % 120) * qf::kSamplesPerBit + trial % 16;
      for (int n = 0; n < lead_in; ++n) {
        qf::Complex sample = source.next();
        bench.push(sample);
        model.step(qf::Complex(quantize(sample.real()), quantize(sample.imag())));
      }
      source.set_signal(true);
      double rtl_lock = -1.0;
      double model_lock = -1.0;
      for (int n = 0; n < 200 * qf::kSamplesPerBit && (rtl_lock < 0 || model_lock < 0); ++n) {
        qf::Complex sample = source.next();
        SampleResult out = bench.push(sample);
        qf::CarrierOutput reference =
            model.step(qf::Complex(quantize(sample.real()), quantize(sample.imag())));
        if (out.lock && rtl_lock < 0) rtl_lock = (n + 1.0) / qf::kSamplesPerBit;
        if (reference.lock && model_lock < 0) model_lock = (n + 1.0) / qf::kSamplesPerBit;
      }
      if (rtl_lock < 0) rtl_lock = 1e6;
      if (model_lock < 0) model_lock = 1e6;
      rtl_bits.push_back(rtl_lock);
      model_bits.push_back(model_lock);
      all_rtl.push_back(rtl_lock);
      agree += std::fabs(rtl_lock - model_lock) <= 17.0;
    }
    double within = 0;
    for (double bits : rtl_bits) within += bits <= kRequiredLockBits;
    checker.progress("lock %+.0f Hz, amplitude %+.0f dB, 10 dB: hardware mean %.1f p95 %.1f max "
                     "%.1f bits, model mean %.1f p95 %.1f bits, within one window of the model "
                     "%d of %d, within 96 bits %.0f of %d",
                     offset, amplitude_db, mean(rtl_bits), percentile(rtl_bits, 0.95),
                     percentile(rtl_bits, 1.0), mean(model_bits), percentile(model_bits, 0.95),
                     agree, passages, within, passages);
    checker.check(within >= 0.95 * passages, "lock within 96 bits in %.0f of %d passages", within,
                  passages);
    checker.check(agree >= 0.8 * passages, "hardware lock time agrees with the model in %d of %d",
                  agree, passages);
    checker.check(std::fabs(mean(rtl_bits) - mean(model_bits)) <= 8.0,
                  "mean lock time %.1f bits against model %.1f bits", mean(rtl_bits),
                  mean(model_bits));
  }
}

// Lock, then hold tracking for a while and return the source
void acquire(Bench& bench, qf::Checker& checker, qf::BasebandSource& source, const char* name,
             int limit_bits = 300) {
  bool tracking = false;
  int n = 0;
  for (; n < limit_bits * qf::kSamplesPerBit && !tracking; ++n) {
    tracking = bench.push(source.next()).tracking;
  }
  checker.progress("%s: tracking after %.1f bits", name, static_cast<double>(n) / qf::kSamplesPerBit);
  checker.check(tracking, "%s: no tracking within %d bits", name, limit_bits);
}

// Carrier phase steps while tracking, with the step placed at a set sample of the bit
struct StepCount {
  int trials = 0;
  int slipped = 0;
  int flagged_slips = 0;
  int flagged_others = 0;
  int model_flags = 0;
  int reference_flags = 0;
  int reference_slips = 0;
  int losses = 0;
};

struct StepPlan {
  double ebn0_db = 12.0;
  double step_deg = 0.0;
  int trials = 0;
  int first_position = 0;
  int last_position = qf::kSamplesPerBit - 1;
  int settle_bits = 40;
  int after_bits = 60;
  uint64_t seed = 0;
};

// Each trial acquires a new field, settles, and steps at a position drawn from the plan's range.
// Settling for 120 bits lets the level and noise means reach their tracking values.
StepCount run_steps(Bench& bench, qf::Checker& checker, const StepPlan& plan) {
  StepCount count;
  std::mt19937 draw(static_cast<uint32_t>(plan.seed + static_cast<uint64_t>(plan.step_deg) * 1000));
  for (int trial = 0; trial < plan.trials; ++trial) {
    qf::SourceSettings source_settings;
    source_settings.ebn0_db = plan.ebn0_db;
    source_settings.noise_on = plan.ebn0_db < 90.0;
    source_settings.offset_hz = (trial % 2) ? 5000.0 : -5000.0;
    source_settings.amplitude = kAmplitude;
    source_settings.seed = 700 + plan.seed + trial + static_cast<uint64_t>(plan.step_deg) * 1000;
    SlipRun run(bench, source_settings);
    bool tracking = run.acquire(400);
    checker.check(tracking, "step trial %d: not tracking before the step", trial);

    // Settle, then step at the chosen sample of a bit
    run.run(plan.settle_bits * qf::kSamplesPerBit);
    int span = plan.last_position - plan.first_position + 1;
    run.run_to_position(plan.first_position + static_cast<int>(draw() % span));
    double before = run.reference_offset();
    uint16_t losses_before = bench.dut().lock_loss_count_o;
    long model_before = run.model_slips();
    long reference_before = run.reference_slips();
    double sign = (trial % 4 < 2) ? 1.0 : -1.0;
    run.source().step_phase(sign * plan.step_deg * kPi / 180.0);
    int flags = run.run(plan.after_bits * qf::kSamplesPerBit);
    bool slipped = std::fabs(std::remainder(run.reference_offset() - before, 1.0)) > 0.25;
    bool reference = run.reference_slips() != reference_before;
    ++count.trials;
    count.slipped += slipped;
    count.flagged_slips += slipped && flags > 0;
    count.flagged_others += !slipped && flags > 0;
    count.model_flags += run.model_slips() != model_before;
    count.reference_flags += reference;
    count.reference_slips += slipped && reference;
    count.losses += bench.dut().lock_loss_count_o != losses_before;
    bench.check_counters();
  }
  return count;
}

StepCount run_steps(Bench& bench, qf::Checker& checker, double ebn0_db, double step_deg, int trials,
                    int position) {
  StepPlan plan;
  plan.ebn0_db = ebn0_db;
  plan.step_deg = step_deg;
  plan.trials = trials;
  plan.first_position = position;
  plan.last_position = position;
  return run_steps(bench, checker, plan);
}

// Noise-free steps in the middle of a bit: the flag marks exactly the steps that slip
void test_step(Bench& bench, qf::Checker& checker, int trials) {
  for (double step_deg : {20.0, 60.0, 80.0, 120.0, 170.0}) {
    StepCount count = run_steps(bench, checker, 99.0, step_deg, trials, 7);
    checker.progress("noise-free %.0f deg step at sample 7: reference slipped in %d of %d, flagged "
                     "%d of those and %d others (model %d), lock lost in %d",
                     step_deg, count.slipped, count.trials, count.flagged_slips,
                     count.flagged_others, count.model_flags, count.losses);
    bool slips = step_deg > 90.0;
    checker.check(count.slipped == (slips ? count.trials : 0), "%.0f deg step slipped %d of %d",
                  step_deg, count.slipped, count.trials);
    checker.check(count.flagged_slips == count.slipped && count.flagged_others == 0,
                  "%.0f deg step flagged %d slips of %d and %d others", step_deg,
                  count.flagged_slips, count.slipped, count.flagged_others);
    checker.check(count.losses == 0, "phase step lost lock in %d of %d", count.losses, count.trials);
  }
}

// Slipping noise-free steps at one sample of the bit, each of them flagged
// A step within about two samples of a boundary may look like a data reversal, so the positions
// keep clear of that.
void test_step_at(Bench& bench, qf::Checker& checker, int trials, int position) {
  for (double step_deg : {120.0, 170.0}) {
    StepCount count = run_steps(bench, checker, 99.0, step_deg, trials, position);
    checker.progress("noise-free %.0f deg step at sample %d: reference slipped in %d of %d, flagged "
                     "%d of those and %d others", step_deg, position, count.slipped, count.trials,
                     count.flagged_slips, count.flagged_others);
    checker.check(count.slipped == count.trials, "%.0f deg step at sample %d slipped %d of %d", step_deg,
                  position, count.slipped, count.trials);
    checker.check(count.flagged_slips == count.slipped && count.flagged_others == 0,
                  "%.0f deg step at sample %d flagged %d slips of %d and %d others", step_deg, position,
                  count.flagged_slips, count.slipped, count.flagged_others);
  }
}

// Locked run without steps: the hardware flags against both models on the same samples
struct QuietCount {
  long locked_bits = 0;
  long flags = 0;
  long model_flags = 0;
  long model_tested = 0;
  long reference_flags = 0;
  long floor_bits = 0;
};

QuietCount run_quiet(Bench& bench, qf::Checker& checker, double ebn0_db, double offset_hz, int shift,
                     long bits) {
  qf::SourceSettings source_settings;
  source_settings.ebn0_db = ebn0_db;
  source_settings.offset_hz = offset_hz;
  source_settings.amplitude = kAmplitude;
  source_settings.seed = 41 + static_cast<uint64_t>(offset_hz > 0) + 2 * static_cast<uint64_t>(shift + 2) +
                         static_cast<uint64_t>(ebn0_db * 10.0);
  SlipRun run(bench, source_settings, shift);

  // Acquisition below 10 dB is slow and is not a target here, so allow it plenty of time
  checker.check(run.acquire(3000), "locked run at %.1f dB: no tracking within 3000 bits", ebn0_db);

  // Let the level and noise means settle over a few averaging windows first
  run.run(200 * qf::kSamplesPerBit);
  QuietCount count;
  long locked_before = run.locked_bits();
  long model_before = run.model_slips();
  long tested_before = run.model_tested();
  long reference_before = run.reference_slips();
  for (long bit = 0; bit < bits; ++bit) {
    count.flags += run.run(qf::kSamplesPerBit);
    count.floor_bits += run.model_armed();
    if ((bit + 1) % 25000 == 0) {
      checker.progress("%.1f dB %+.0f Hz, strobe %+d: %ld bits, %ld flags", ebn0_db, offset_hz, shift, bit + 1,
                       count.flags);
    }
  }
  count.locked_bits = run.locked_bits() - locked_before;
  count.model_flags = run.model_slips() - model_before;
  count.model_tested = run.model_tested() - tested_before;
  count.reference_flags = run.reference_slips() - reference_before;
  return count;
}

QuietCount run_quiet_pair(Bench& bench, qf::Checker& checker, double ebn0_db, int shift, long bits) {
  QuietCount total;
  for (double offset : {5000.0, -5000.0}) {
    QuietCount count = run_quiet(bench, checker, ebn0_db, offset, shift, bits);
    checker.progress("%.1f dB %+.0f Hz locked run, strobe %+d samples: %ld locked bits, slip flags %ld, hardware "
                     "model %ld in %ld tested bits, reference %ld, Eb/N0 floor passed in %ld bits",
                     ebn0_db, offset, shift, count.locked_bits, count.flags, count.model_flags, count.model_tested,
                     count.reference_flags, count.floor_bits);
    total.locked_bits += count.locked_bits;
    total.flags += count.flags;
    total.model_flags += count.model_flags;
    total.model_tested += count.model_tested;
    total.reference_flags += count.reference_flags;
    total.floor_bits += count.floor_bits;
  }
  return total;
}

// Locked runs at 12 dB and 6.2 dB: no slip flag in the stated number of bits per offset
void test_quiet(Bench& bench, qf::Checker& checker, long quiet_bits) {
  // Check that locked runs raise no flag at 12 dB, armed, and at 6.2 dB, below the floor
  for (double ebn0 : {12.0, 6.2}) {
    QuietCount count = run_quiet_pair(bench, checker, ebn0, 0, quiet_bits);
    checker.progress("%.1f dB: %ld slip flags in %ld locked bits, Eb/N0 floor passed in %ld bits", ebn0, count.flags,
                     count.locked_bits, count.floor_bits);
    checker.check(count.locked_bits >= 2 * quiet_bits, "%.1f dB: only %ld locked bits", ebn0,
                  count.locked_bits);
    checker.check(count.flags == 0, "%.1f dB: %ld slip flags in %ld locked bits", ebn0, count.flags,
                  count.locked_bits);
    if (ebn0 >= 12.0) {
      checker.check(count.floor_bits >= count.locked_bits * 99 / 100, "12 dB: below the Eb/N0 floor in %ld bits",
                    count.locked_bits - count.floor_bits);
    } else {
      checker.check(count.model_tested == 0, "6.2 dB: the hardware model tested %ld bits above its floor",
                    count.model_tested);
    }
  }

  // Compare the hardware with its model where the strobe is a sample off and at 10 dB, where
  // the floor arms the detector now and then. Neither case has a stated figure.
  const struct {
    double ebn0_db;
    int shift;
  } others[] = {{12.0, 1}, {12.0, -1}, {10.0, 0}};
  for (const auto& other : others) {
    QuietCount count = run_quiet_pair(bench, checker, other.ebn0_db, other.shift, quiet_bits / 10);
    checker.check(std::labs(count.flags - count.model_flags) <= 1 + count.model_flags / 5,
                  "%.1f dB, strobe %+d: %ld flags against the hardware model's %ld", other.ebn0_db, other.shift,
                  count.flags, count.model_flags);
  }
}

// Steps at 12 dB: none flagged up to 45 degrees, 50 to 60 degrees no more often than the
// reference, slips from 100 to 170 degrees flagged within 5 points of the reference, and 90% of
// the slips from 150 to 170 degrees that lie at least four samples from a bit boundary
struct SlipPlan {
  int slip_trials = 52;
  int min_slips = 400;
  int small_trials = 20;
  int far_trials = 40;
  uint64_t seed = 0;
  double points = 5.0;
  double far_percent = 90.0;
};

void test_slip(Bench& bench, qf::Checker& checker, const SlipPlan& plan) {

  // Check that steps up to 45 degrees raise no flag, and 50 to 60 degrees no more than the reference
  StepPlan plan_small;
  plan_small.seed = plan.seed;
  plan_small.trials = plan.small_trials;
  plan_small.settle_bits = 120;
  plan_small.after_bits = 30;
  for (double step_deg : {20.0, 30.0, 45.0, 50.0, 55.0, 60.0}) {
    plan_small.step_deg = step_deg;
    StepCount count = run_steps(bench, checker, plan_small);
    int flags = count.flagged_slips + count.flagged_others;
    checker.progress("12 dB %.0f deg steps: flagged %d of %d (hardware model %d, reference %d), reference slipped "
                     "in %d", step_deg, flags, count.trials, count.model_flags, count.reference_flags, count.slipped);
    if (step_deg <= 45.0) {
      checker.check(flags == 0, "%.0f deg steps raised the slip flag in %d of %d", step_deg, flags, count.trials);
    } else {
      checker.check(flags <= count.reference_flags, "%.0f deg steps flagged in %d of %d, the reference in %d",
                    step_deg, flags, count.trials, count.reference_flags);
    }
  }

  // Slipping steps from 100 to 170 degrees at random positions against the reference
  StepCount total;
  StepPlan plan_slip = plan_small;
  plan_slip.trials = plan.slip_trials;
  for (double step_deg : {100.0, 110.0, 120.0, 130.0, 140.0, 150.0, 160.0, 170.0}) {
    plan_slip.step_deg = step_deg;
    StepCount count = run_steps(bench, checker, plan_slip);
    checker.progress("12 dB %.0f deg steps: reference slipped in %d of %d, flagged %d of those (hardware model %d, "
                     "reference %d), %d flags without a slip",
                     step_deg, count.slipped, count.trials, count.flagged_slips, count.model_flags,
                     count.reference_slips, count.flagged_others);
    total.trials += count.trials;
    total.slipped += count.slipped;
    total.flagged_slips += count.flagged_slips;
    total.flagged_others += count.flagged_others;
    total.model_flags += count.model_flags;
    total.reference_slips += count.reference_slips;
  }
  double hardware = total.slipped ? 100.0 * total.flagged_slips / total.slipped : 0.0;
  double reference = total.slipped ? 100.0 * total.reference_slips / total.slipped : 0.0;
  checker.progress("12 dB 100 to 170 deg: %d slips in %d steps, hardware flagged %.1f%%, reference %.1f%%, "
                   "difference %+.1f points (hardware model %d flags)",
                   total.slipped, total.trials, hardware, reference, hardware - reference, total.model_flags);
  checker.check(total.slipped >= plan.min_slips, "only %d of %d steps slipped, %d needed", total.slipped,
                total.trials, plan.min_slips);
  checker.check(std::fabs(hardware - reference) <= plan.points,
                "hardware flags %.1f%% of slips, the reference %.1f%%, more than %.0f points apart", hardware,
                reference, plan.points);

  // Slipping steps of 150 to 170 degrees at least four samples from either bit boundary
  StepCount far;
  StepPlan plan_far = plan_small;
  plan_far.trials = plan.far_trials;
  plan_far.first_position = 4;
  plan_far.last_position = qf::kSamplesPerBit - 4;
  plan_far.seed = plan.seed + 50;
  for (double step_deg : {150.0, 160.0, 170.0}) {
    plan_far.step_deg = step_deg;
    StepCount count = run_steps(bench, checker, plan_far);
    far.slipped += count.slipped;
    far.flagged_slips += count.flagged_slips;
    far.reference_slips += count.reference_slips;
  }
  double caught = far.slipped ? 100.0 * far.flagged_slips / far.slipped : 0.0;
  checker.progress("12 dB 150 to 170 deg, samples 4 to 12 of the bit: %d of %d slips flagged (%.1f%%), reference %d",
                   far.flagged_slips, far.slipped, caught, far.reference_slips);
  checker.check(far.slipped == 3 * plan.far_trials && caught >= plan.far_percent,
                "slip flag caught %.1f%% of %d slips of 150 to 170 deg away from the boundaries, %.0f%% required",
                caught, far.slipped, plan.far_percent);
}

// Long locked run at the lowest Eb/N0: no lock loss, no slip
void test_loss(Bench& bench, qf::Checker& checker, long bits, double ebn0_db) {
  for (double offset : {5000.0, -5000.0}) {
    qf::SourceSettings source_settings;
    source_settings.ebn0_db = ebn0_db;
    source_settings.offset_hz = offset;
    source_settings.amplitude = kAmplitude;
    source_settings.seed = 91 + static_cast<uint64_t>(offset > 0);
    SlipRun run(bench, source_settings);

    // Acquisition at this Eb/N0 is slow and is not a target, so allow it plenty of time
    bool tracking = run.acquire(3000);
    checker.check(tracking, "loss run: no tracking within 3000 bits");
    uint16_t losses_before = bench.dut().lock_loss_count_o;
    uint16_t slips_before = bench.dut().slip_count_o;
    int untracked = 0;
    double metric_sum = 0.0;
    double metric_min = 1.0;
    long metrics = 0;
    long model_before = run.model_slips();
    for (long n = 0; n < bits * qf::kSamplesPerBit; ++n) {
      run.run(1);
      const SampleResult& out = run.last();
      untracked += !out.tracking;
      if (n % qf::kSamplesPerBit == 0) {
        double metric = static_cast<int16_t>(bench.dut().lock_metric_o) / 32768.0;
        metric_sum += metric;
        metric_min = std::min(metric_min, metric);
        ++metrics;
      }
      if (n % (10000 * qf::kSamplesPerBit) == 0 && n > 0) {
        checker.progress("loss run %+.0f Hz: %ld bits", offset, n / qf::kSamplesPerBit);
      }
    }
    int losses = bench.dut().lock_loss_count_o - losses_before;
    int slips = bench.dut().slip_count_o - slips_before;
    checker.progress("loss run %.1f dB %+.0f Hz over %ld bits: lock losses %d, slips %d (model %ld), "
                     "samples out of tracking %d, lock metric mean %.3f min %.3f",
                     ebn0_db, offset, bits, losses, slips, run.model_slips() - model_before,
                     untracked, metric_sum / metrics, metric_min);
    checker.check(losses == 0, "false lock losses %d", losses);
    checker.check(slips == 0, "false slips %d", slips);
    checker.check(untracked == 0, "tracking dropped for %d samples", untracked);
    bench.check_counters();
  }
}

// Full offset: the halved reference must never jump by 180 degrees across NCO wraps
void test_wrap(Bench& bench, qf::Checker& checker, long bits) {
  for (double offset : {5000.0, -5000.0}) {
    qf::SourceSettings source_settings;
    source_settings.offset_hz = offset;
    source_settings.amplitude = kAmplitude;
    source_settings.noise_on = false;
    qf::BasebandSource source(source_settings);
    bench.reset();
    acquire(bench, checker, source, "wrap");
    for (int n = 0; n < 50 * qf::kSamplesPerBit; ++n) bench.push(source.next());
    double expected_step = offset / qf::kSampleRate * 65536.0;
    double worst_step = 0.0;
    double first_offset = 0.0;
    double worst_drift = 0.0;
    long wraps = 0;
    int previous = -1;
    for (long n = 0; n < bits * qf::kSamplesPerBit; ++n) {
      SampleResult out = bench.push(source.next());
      if (previous >= 0) {
        double step = static_cast<int16_t>(static_cast<uint16_t>(out.phase - previous));
        worst_step = std::max(worst_step, std::fabs(step - expected_step));
        bool wrapped = (offset > 0) ? out.phase < previous : out.phase > previous;
        wraps += wrapped;
      }
      previous = out.phase;

      // Track the reference against the carrier, which carries no data term here
      double carrier = source.carrier_phase_rad() / (2.0 * kPi);
      double drift = std::remainder(carrier - out.phase / 65536.0, 1.0) * 360.0;
      if (n == 0) first_offset = drift;
      worst_drift = std::max(worst_drift, std::fabs(std::remainder(drift - first_offset, 360.0)));
    }
    checker.progress("wrap %+.0f Hz over %ld bits: %ld reference wraps (%ld doubled), largest "
                     "step error %.1f units, reference drift against the carrier %.2f deg",
                     offset, bits, wraps, 2 * wraps, worst_step, worst_drift);
    checker.check(wraps >= 10, "only %ld wraps", wraps);
    checker.check(worst_step < 200.0, "reference phase step off by %.1f units", worst_step);
    checker.check(worst_drift < 5.0, "reference moved %.2f deg against the carrier", worst_drift);
  }
}

// Reset in mid-traffic, then a sample in the first cycle after reset
void test_reset(Bench& bench, qf::Checker& checker, int rounds) {
  qf::SourceSettings source_settings;
  source_settings.ebn0_db = 10.0;
  source_settings.offset_hz = 3000.0;
  source_settings.amplitude = kAmplitude;
  source_settings.seed = 11;
  qf::BasebandSource source(source_settings);
  bench.reset();
  for (int round = 0; round < rounds; ++round) {
    acquire(bench, checker, source, "reset");
    for (int n = 0; n < 20 * qf::kSamplesPerBit + round; ++n) bench.push(source.next());

    // Cut the pipeline at a different depth each round
    int depth = 1 + (round * 7) % (kCyclesPerSample - 2);
    Vtb_carrier_top& dut = bench.dut();
    bench.push_cut(source.next(), depth);
    dut.rst_ni = 0;
    dut.eval();
    bool quiet = !dut.ref_valid_o && !dut.lock_o && !dut.tracking_o && dut.freq_estimate_o == 0 &&
                 dut.lock_loss_count_o == 0 && dut.slip_count_o == 0 && dut.lock_metric_o == 0 &&
                 !dut.ev_lock_loss_o && !dut.ev_slip_o;
    checker.check(quiet, "round %d: status not cleared while in reset", round);
    bench.reset(3);

    // The first sample after reset is served, at phase zero, and nothing from before it leaks out
    SampleResult first = bench.push(source.next());
    checker.check(first.valid && first.phase == 0, "round %d: first output phase %u", round,
                  first.phase);
    bench.check_counters();
    int lock_at = -1;
    for (int n = 0; n < 200 * qf::kSamplesPerBit && lock_at < 0; ++n) {
      if (bench.push(source.next()).lock) lock_at = n;
    }
    checker.progress("reset round %d at pipeline depth %d: lock again after %.1f bits", round,
                     depth, (lock_at + 1.0) / qf::kSamplesPerBit);
    checker.check(lock_at >= 0 && lock_at < 96 * qf::kSamplesPerBit,
                  "round %d: no lock within 96 bits after reset", round);
  }
}

// Differences between the hardware and the model after a reset, each the worst seen
struct ResetMatch {
  double phase = 0.0;
  double output = 0.0;
  double freq = 0.0;
  double metric = 0.0;
  long samples = 0;
};

// Compare one output and the status after it with the model's step on the same sample; returns
// the phase and frequency differences
std::pair<double, double> match_model(Bench& bench, qf::Checker& checker, ResetMatch& match, const SampleResult& out,
                                      const qf::CarrierOutput& model, const qf::CarrierModel& state,
                                      qf::Complex input, int round, int n) {
  // Allow one reference unit of phase for the 16-bit output and the loop's fixed point
  constexpr double kPhaseUnits = 1.5;
  // Allow the integrator 16 units of 2^-20 turn of error at the acquisition gain (8 words each)
  // after the first update, and 2^12 words later, which covers the CORDIC's angle error of about
  // 5 units in each of a hundred updates. A dropped or repeated update is off by 10^5 words or more.
  const double freq_limit = n == 0 ? 128.0 : 4096.0;
  // Allow the cosine table's half step, as in the restart test
  constexpr double kMetric = 0.02;

  Vtb_carrier_top& dut = bench.dut();
  const double phase = std::remainder(out.phase - model.reference_cycles * 65536.0, 65536.0);
  const qf::Complex expected(std::clamp(model.derotated.real(), -32768.0, 32767.0),
                             std::clamp(model.derotated.imag(), -32768.0, 32767.0));
  const double output = std::abs(qf::Complex(out.i, out.q) - expected);
  const double output_limit = 3.0 + 2e-4 * std::abs(input) + std::abs(input) * 2.0 * kPi * kPhaseUnits / 65536.0;
  const double freq = static_cast<int32_t>(dut.freq_estimate_o) - state.freq_cycles() * 4294967296.0;
  const double metric = static_cast<int16_t>(dut.lock_metric_o) / 32768.0 - model.lock_metric;
  match.phase = std::max(match.phase, std::fabs(phase));
  match.output = std::max(match.output, output / std::max(output_limit, 1.0));
  match.freq = std::max(match.freq, std::fabs(freq));
  match.metric = std::max(match.metric, std::fabs(metric));
  ++match.samples;

  checker.check(std::fabs(phase) <= kPhaseUnits, "reset round %d sample %d: phase %u, model %.1f", round, n,
                out.phase, model.reference_cycles * 65536.0);
  checker.check(output <= output_limit, "reset round %d sample %d: output (%d,%d), model (%.1f,%.1f)", round, n,
                out.i, out.q, expected.real(), expected.imag());
  checker.check(std::fabs(freq) <= freq_limit, "reset round %d sample %d: frequency %d, model %.0f", round, n,
                static_cast<int32_t>(dut.freq_estimate_o), state.freq_cycles() * 4294967296.0);
  checker.check(std::fabs(metric) <= kMetric, "reset round %d sample %d: metric %.4f, model %.4f", round, n,
                static_cast<int16_t>(dut.lock_metric_o) / 32768.0, model.lock_metric);
  checker.check(out.lock == model.lock && out.tracking == model.tracking,
                "reset round %d sample %d: lock %d tracking %d, model %d %d", round, n, out.lock, out.tracking,
                model.lock, model.tracking);
  checker.check(dut.lock_loss_count_o == state.lock_loss_count() && dut.slip_count_o == 0 && out.lock_losses == 0 &&
                    out.slips == 0,
                "reset round %d sample %d: lock losses %u (model %llu), slips %u, events %d %d", round, n,
                dut.lock_loss_count_o, static_cast<unsigned long long>(state.lock_loss_count()), dut.slip_count_o,
                out.lock_losses, out.slips);
  return {phase, freq};
}

// Reset alone and in mid-traffic, each followed by a sample in the first cycle after reset. The
// first sample must be derotated at phase 0 and update the loop and the lock window like any
// other, so the hardware follows the model from reset through the first lock.
void test_reset_first(Bench& bench, qf::Checker& checker, int rounds) {
  const qf::CarrierSettings settings = qf::carrier_reset_settings();
  const int window = qf::kSamplesPerBit << settings.lock_window_log2;
  const int compared = 4 * window;
  const int depths[] = {1, 2, 3, 19, 20, 21, 22, 23, 24, 25, 26, 39};
  const double offsets[] = {3000.0, -4500.0, 0.0, 5000.0};
  ResetMatch match;
  auto quantized = [](qf::Complex sample) { return qf::Complex(quantize(sample.real()), quantize(sample.imag())); };

  for (int round = 0; round < rounds; ++round) {
    qf::SourceSettings source_settings;
    source_settings.offset_hz = offsets[round % 4];
    source_settings.amplitude = kAmplitude;
    source_settings.noise_on = false;
    source_settings.phase_rad = 2.0 * kPi * (0.05 + 0.07 * round);
    source_settings.seed = 40 + static_cast<uint64_t>(round);
    qf::BasebandSource source(source_settings);
    for (int n = 0; n < 64; ++n) source.next();
    Vtb_carrier_top& dut = bench.dut();

    // Keep the first error after reset a quarter turn clear of a half turn, where the hardware and
    // the model could wrap it to opposite signs
    auto clear_half_turn = [&source]() {
      qf::BasebandSource probe = source;
      const double doubled = 2.0 * std::arg(probe.next()) / (2.0 * kPi);
      if (std::fabs(std::remainder(doubled, 1.0)) > 0.25) source.step_phase(kPi / 2.0);
    };

    // Round 0 resets an idle block, the others cut a sample in flight after lock
    const bool alone = round == 0;
    const int depth = depths[round % 12];
    const int length = 1 + round % 3;
    if (alone) {
      clear_half_turn();
      bench.reset(length);
    } else {
      acquire(bench, checker, source, "reset first");
      for (int n = 0; n < 5 * qf::kSamplesPerBit + round; ++n) bench.push(source.next());
      bench.push_cut(source.next(), depth);
      clear_half_turn();
      dut.rst_ni = 0;
      dut.eval();
      checker.check(!dut.ref_valid_o && !dut.lock_o && !dut.tracking_o && dut.freq_estimate_o == 0 &&
                        dut.lock_loss_count_o == 0 && dut.slip_count_o == 0 && dut.lock_metric_o == 0,
                    "reset round %d: status not cleared while in reset", round);
      bench.reset(length);
    }

    // Send the first sample in the first cycle after reset, then follow the model
    qf::CarrierModel model(settings);
    model.reset();
    double first_freq = 0.0;
    double first_phase = 0.0;
    int lock_at = -1;
    int model_lock_at = -1;
    for (int n = 0; n < compared; ++n) {
      const qf::Complex sample = quantized(source.next());
      const SampleResult out = bench.push(sample);
      const qf::CarrierOutput reference = model.step(sample);
      if (n == 0) {
        checker.check(out.valid && out.phase == 0, "reset round %d: first output phase %u, expected 0", round,
                      out.phase);
      }
      const auto [phase, freq] = match_model(bench, checker, match, out, reference, model, sample, round, n);
      if (n == 0) first_freq = freq;
      if (n == 1) first_phase = phase;
      if (out.lock && lock_at < 0) lock_at = n;
      if (reference.lock && model_lock_at < 0) model_lock_at = n;
    }
    checker.progress("reset first round %d, %s, %d cycles long, %+.0f Hz: first update phase %.2f units and "
                     "frequency %.0f words from the model, lock after %.1f bits (model %.1f)",
                     round, alone ? "idle" : ("cut at depth " + std::to_string(depth)).c_str(), length,
                     source_settings.offset_hz, first_phase, first_freq, (lock_at + 1.0) / qf::kSamplesPerBit,
                     (model_lock_at + 1.0) / qf::kSamplesPerBit);
    checker.check(lock_at >= 0, "reset round %d: no lock within %d samples", round, compared);
  }
  checker.progress("reset first: %ld samples against the model, worst phase %.2f units, output %.2f of its "
                   "limit, frequency %.0f words, metric %.4f",
                   match.samples, match.phase, match.output, match.freq, match.metric);
}

// Phase step in 16-bit reference units, wrapped to half a turn either way
int phase_step(uint16_t from, uint16_t to) { return static_cast<int16_t>(static_cast<uint16_t>(to - from)); }

// Restart while tracking one field, then acquire a second field at the opposite offset. The
// restart comes between two samples, while a sample is in flight, held over a self-test's
// preparation time (961 cycles), or in the last cycle before a sample, which is then used.
void test_restart(Bench& bench, qf::Checker& checker, int trials) {
  const qf::CarrierSettings settings = qf::carrier_reset_settings();
  const char* const kinds[] = {"between samples", "sample in flight", "held", "just before a sample"};
  constexpr int kHeldCycles = 961;
  std::vector<double> rtl_bits;
  std::vector<double> model_bits;
  int agree = 0;
  double worst_metric = 0.0;
  for (int trial = 0; trial < trials; ++trial) {
    const int kind = trial % 4;
    const double old_offset = ((trial / 4) % 2) ? -5000.0 : 5000.0;
    qf::SourceSettings old_settings;
    old_settings.ebn0_db = 12.0;
    old_settings.offset_hz = old_offset;
    old_settings.amplitude = kAmplitude;
    old_settings.seed = 300 + static_cast<uint64_t>(trial);
    qf::BasebandSource old_field(old_settings);
    qf::SourceSettings new_settings;
    new_settings.ebn0_db = 10.0;
    new_settings.offset_hz = -old_offset;
    new_settings.amplitude = kAmplitude;
    new_settings.phase_rad = 2.0 * kPi * std::fmod(0.3 + trial * 0.618034, 1.0);
    new_settings.seed = 900 + static_cast<uint64_t>(trial);
    qf::BasebandSource new_field(new_settings);
    qf::CarrierModel model(settings);
    model.reset();
    bench.reset();
    auto quantized = [](qf::Complex sample) {
      return qf::Complex(quantize(sample.real()), quantize(sample.imag()));
    };

    // Track the first field for 40 bits
    SampleResult out;
    int n = 0;
    for (; n < 400 * qf::kSamplesPerBit && !out.tracking; ++n) {
      qf::Complex sample = old_field.next();
      out = bench.push(sample);
      model.step(quantized(sample));
    }
    if (!checker.check(out.tracking, "restart trial %d: first field not tracked", trial)) continue;
    for (n = 0; n < 40 * qf::kSamplesPerBit; ++n) {
      qf::Complex sample = old_field.next();
      out = bench.push(sample);
      model.step(quantized(sample));
    }
    Vtb_carrier_top& dut = bench.dut();
    const uint16_t losses = dut.lock_loss_count_o;
    const uint16_t slips = dut.slip_count_o;
    int32_t freq_before = static_cast<int32_t>(dut.freq_estimate_o);
    uint16_t phase_before = out.phase;

    // Restart in one of the four ways
    int events = 0;
    std::vector<uint16_t> dropped_phases;
    if (kind == 0) {
      events += bench.pulse_restart(1);
    } else if (kind == 1) {
      bench.schedule_restart((trial / 4 * 5) % 16, 1);
      SampleResult dropped = bench.push(new_field.next());
      events += dropped.lock_losses + dropped.slips;
      dropped_phases.push_back(dropped.phase);
    } else if (kind == 2) {
      bench.schedule_restart(5, kHeldCycles);
      for (int cycles = 0; cycles < kHeldCycles + 5; cycles += kCyclesPerSample) {
        SampleResult dropped = bench.push(new_field.next());
        events += dropped.lock_losses + dropped.slips;
        dropped_phases.push_back(dropped.phase);
        checker.check(!dut.lock_o && !dut.tracking_o && dut.freq_estimate_o == 0,
                      "restart trial %d: lock %d tracking %d frequency %d while restart is held", trial, dut.lock_o,
                      dut.tracking_o, static_cast<int32_t>(dut.freq_estimate_o));
      }
    } else {
      // Let one more old sample complete its update and restart in its last cycle. The clears
      // then land as the next sample arrives.
      bench.schedule_restart(kCyclesPerSample - 1, 1);
      qf::Complex sample = old_field.next();
      out = bench.push(sample);
      model.step(quantized(sample));
      events += out.lock_losses + out.slips;
      freq_before = static_cast<int32_t>(dut.freq_estimate_o);
      phase_before = out.phase;
    }
    model.restart();
    if (kind != 3) {
      checker.check(!dut.lock_o && !dut.tracking_o && dut.lock_metric_o == 0 && dut.freq_estimate_o == 0,
                    "restart trial %d: after the restart lock %d tracking %d metric %d frequency %d, expected all 0",
                    trial, dut.lock_o, dut.tracking_o, static_cast<int16_t>(dut.lock_metric_o),
                    static_cast<int32_t>(dut.freq_estimate_o));
    }

    // Check the kept NCO phase on the first sample used. A dropped update leaves the phase
    // exactly as it was. A completed one has moved it by the old frequency and by at most 128
    // units of proportional term.
    qf::Complex sample = new_field.next();
    SampleResult first = bench.push(sample);
    events += first.lock_losses + first.slips;
    checker.check(!first.lock && !first.tracking && dut.lock_metric_o == 0,
                  "restart trial %d: after the first sample lock %d tracking %d metric %d, expected all 0", trial,
                  first.lock, first.tracking, static_cast<int16_t>(dut.lock_metric_o));
    checker.check(events == 0 && dut.lock_loss_count_o == losses && dut.slip_count_o == slips,
                  "restart trial %d: %d events, lock losses %u to %u, slips %u to %u", trial, events, losses,
                  dut.lock_loss_count_o, slips, dut.slip_count_o);
    if (dropped_phases.empty()) {
      const double expected = phase_before + freq_before / 131072.0;
      const double miss = std::remainder(first.phase - expected, 65536.0);
      checker.check(std::fabs(miss) <= 130.0, "restart trial %d: first phase %u, expected %.0f from the kept NCO",
                    trial, first.phase, expected);
    } else {
      for (uint16_t phase : dropped_phases)
        checker.check(phase == first.phase, "restart trial %d: phase %u during the restart, %u after it", trial,
                      phase, first.phase);
    }
    model.set_phase_cycles(2.0 * (first.phase + 0.5) / 65536.0);
    model.step(quantized(sample));

    // Check the first update. It starts from an empty integrator with the acquisition gains, and
    // the next phase step is then the integrator's value times 1 + 2^(ki - kp).
    const int32_t freq_first = static_cast<int32_t>(dut.freq_estimate_o);
    sample = new_field.next();
    SampleResult second = bench.push(sample);
    model.step(quantized(sample));
    const double gain = 1.0 + std::ldexp(1.0, settings.ki_acq_shift - settings.kp_acq_shift);
    const double expected_step = freq_first * gain / 131072.0;
    const int step = phase_step(first.phase, second.phase);
    checker.check(freq_first % (1 << (12 - settings.ki_acq_shift)) == 0 && std::fabs(step - expected_step) <= 1.0,
                  "restart trial %d: first frequency %d and phase step %d, expected %.1f with acquisition gains", trial,
                  freq_first, step, expected_step);

    // Check that the lock window starts with the first sample used
    const int window = qf::kSamplesPerBit << settings.lock_window_log2;
    for (n = 2; n < window - 1; ++n) {
      sample = new_field.next();
      bench.push(sample);
      model.step(quantized(sample));
    }
    checker.check(dut.lock_metric_o == 0, "restart trial %d: metric %d before the first window ends", trial,
                  static_cast<int16_t>(dut.lock_metric_o));
    sample = new_field.next();
    bench.push(sample);
    qf::CarrierOutput reference = model.step(quantized(sample));
    const double metric = static_cast<int16_t>(dut.lock_metric_o) / 32768.0;
    checker.check(reference.window_end && dut.lock_metric_o != 0,
                  "restart trial %d: first window ends after %d samples in the model %d, metric %.3f", trial,
                  window, reference.window_end, metric);
    const double model_metric = reference.lock_metric;
    worst_metric = std::max(worst_metric, std::fabs(metric - model_metric));

    // Time the lock on the new field from the restart
    double rtl_lock = dut.lock_o ? window / double(qf::kSamplesPerBit) : -1.0;
    double model_lock = reference.lock ? rtl_lock : -1.0;
    for (n = window; n < 200 * qf::kSamplesPerBit && (rtl_lock < 0 || model_lock < 0); ++n) {
      sample = new_field.next();
      SampleResult result = bench.push(sample);
      reference = model.step(quantized(sample));
      if (result.lock && rtl_lock < 0) rtl_lock = (n + 1.0) / qf::kSamplesPerBit;
      if (reference.lock && model_lock < 0) model_lock = (n + 1.0) / qf::kSamplesPerBit;
    }
    if (rtl_lock < 0) rtl_lock = 1e6;
    if (model_lock < 0) model_lock = 1e6;
    rtl_bits.push_back(rtl_lock);
    model_bits.push_back(model_lock);
    agree += std::fabs(rtl_lock - model_lock) <= 17.0;
    checker.progress("restart trial %d %s, %+.0f Hz to %+.0f Hz: first window metric %.3f (model %.3f), lock after "
                     "%.1f bits (model %.1f)",
                     trial, kinds[kind], old_offset, -old_offset, metric, model_metric, rtl_lock,
                     model_lock);
    checker.check(dut.lock_loss_count_o == losses, "restart trial %d: lock losses %u to %u while acquiring", trial,
                  losses, dut.lock_loss_count_o);
    bench.check_counters();
  }
  double within = 0;
  for (double bits : rtl_bits) within += bits <= kRequiredLockBits;
  const int count = static_cast<int>(rtl_bits.size());
  checker.progress("restart: lock within 96 bits in %.0f of %d, mean %.1f bits (model %.1f), within one window of "
                   "the model in %d, largest first-window metric difference %.3f",
                   within, count, mean(rtl_bits), mean(model_bits), agree, worst_metric);
  checker.check(count == trials && within >= 0.95 * trials, "lock within 96 bits of the restart in %.0f of %d",
                within, trials);
  checker.check(agree >= 0.8 * trials, "lock time after the restart agrees with the model in %d of %d", agree,
                trials);
  // Allow for the cosine table and the error rounding, since the model starts from the hardware's phase
  checker.check(worst_metric <= 0.02, "first-window metric differs from the model by %.3f", worst_metric);
}

// A restart drops the bit under test, and the slip flag works again once the loop tracks
void test_restart_slip(Bench& bench, qf::Checker& checker) {
  qf::SourceSettings source_settings;
  source_settings.offset_hz = 3000.0;
  source_settings.amplitude = kAmplitude;
  source_settings.noise_on = false;
  SlipRun run(bench, source_settings);

  // Step the carrier by 150 degrees at sample 7 of a bit, then run on to just past the next strobe
  auto step_at_seven = [&run]() {
    run.run_to_position(7);
    run.source().step_phase(150.0 * kPi / 180.0);
    return run.run(qf::kSamplesPerBit + 3);
  };
  const char* const phases[] = {"before the restart", "across a restart", "after the restart"};
  for (int phase = 0; phase < 3; ++phase) {
    if (!checker.check(run.acquire(400), "restart slip: no tracking %s", phases[phase])) return;
    run.run(40 * qf::kSamplesPerBit);
    const uint16_t slips = bench.dut().slip_count_o;
    int flags = step_at_seven();
    if (phase == 1) flags += bench.pulse_restart(1);
    flags += run.run(3 * qf::kSamplesPerBit);
    const int counted = bench.dut().slip_count_o - slips;
    checker.progress("restart slip: 150 deg step %s raised %d flags, slip count +%d", phases[phase], flags, counted);
    checker.check(flags == (phase == 1 ? 0 : 1) && counted == flags, "150 deg step %s raised %d flags, count +%d",
                  phases[phase], flags, counted);
  }
  bench.check_counters();
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  std::string test = qf::plusarg_string(argc, argv, "test", "lock");
  qf::Checker checker(("carrier_" + test).c_str());
  Bench bench(&context, &checker);
  bench.reset();

  if (test == "lock") {
    int passages = qf::plusarg(argc, argv, "passages", 30);
    test_lock(bench, checker, passages, 0.0);
    test_lock(bench, checker, passages / 3, -30.0);
  } else if (test == "step") {
    test_step(bench, checker, qf::plusarg(argc, argv, "trials", 8));
    test_step_at(bench, checker, qf::plusarg(argc, argv, "trials", 8), 5);
    test_step_at(bench, checker, qf::plusarg(argc, argv, "trials", 8), 12);
  } else if (test == "slip") {
    SlipPlan plan;
    plan.slip_trials = qf::plusarg(argc, argv, "trials", plan.slip_trials);
    plan.min_slips = qf::plusarg(argc, argv, "min_slips", plan.min_slips);
    plan.small_trials = qf::plusarg(argc, argv, "small_trials", plan.small_trials);
    plan.far_trials = qf::plusarg(argc, argv, "far_trials", plan.far_trials);
    plan.seed = qf::plusarg(argc, argv, "step_seed", 0);
    plan.points = qf::plusarg(argc, argv, "points", 5);
    plan.far_percent = qf::plusarg(argc, argv, "far_percent", 90);
    test_slip(bench, checker, plan);
  } else if (test == "quiet") {
    test_quiet(bench, checker, qf::plusarg(argc, argv, "bits", 50000));
  } else if (test == "loss") {
    test_loss(bench, checker, qf::plusarg(argc, argv, "bits", 50000), 6.2);
  } else if (test == "wrap") {
    test_wrap(bench, checker, qf::plusarg(argc, argv, "bits", 3000));
  } else if (test == "reset") {
    test_reset(bench, checker, qf::plusarg(argc, argv, "rounds", 6));
  } else if (test == "reset_first") {
    test_reset_first(bench, checker, qf::plusarg(argc, argv, "rounds", 13));
  } else if (test == "restart") {
    test_restart(bench, checker, qf::plusarg(argc, argv, "trials", 32));
    test_restart_slip(bench, checker);
  } else {
    checker.check(false, "unknown test %s", test.c_str());
  }
  checker.progress("derotation checked on %llu samples, largest error %.2f LSB",
                   static_cast<unsigned long long>(bench.rotation_checks()),
                   bench.max_rotation_error());
  return checker.finish();
}
