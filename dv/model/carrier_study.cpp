// Carrier loop settings study

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "carrier_model.h"

namespace {

constexpr double kPi = 3.14159265358979323846;

struct Study {
  qf::CarrierSettings settings = qf::carrier_reset_settings();
  int passages = 300;
  long loss_bits = 50000;
  qf::SlipSettings slip = qf::slip_reset_settings();
  long quiet_bits = 4000000;
  int slip_trials = 3000;
  int settle_bits = 120;
  int threads = 3;
  bool other_runs = true;
  double flag_rate = 0.0;
  double reference_threshold = 0.0;
  std::string part = "all";
};

void parse(Study& study, int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    const char* eq = std::strchr(arg, '=');
    if (eq == nullptr) continue;
    std::string key(arg, eq - arg);
    long value = std::strtol(eq + 1, nullptr, 0);
    qf::CarrierSettings& s = study.settings;
    if (key == "kp_acq") s.kp_acq_shift = value;
    if (key == "ki_acq") s.ki_acq_shift = value;
    if (key == "kp_trk") s.kp_trk_shift = value;
    if (key == "ki_trk") s.ki_trk_shift = value;
    if (key == "lock_window") s.lock_window_log2 = value;
    if (key == "enter") s.lock_enter_thresh = value;
    if (key == "exit") s.lock_exit_thresh = value;
    if (key == "enter_hold") s.lock_enter_hold = value;
    if (key == "exit_hold") s.lock_exit_hold = value;
    if (key == "gear_hold") s.gear_hold = value;
    if (key == "clamp_hz") s.freq_clamp = qf::carrier_freq_word(value);
    if (key == "passages") study.passages = value;
    if (key == "loss_bits") study.loss_bits = value;
    if (key == "slip_window") study.slip.window_log2 = value;
    if (key == "slip_thresh") study.slip.thresh = value;
    if (key == "slip_floor") study.slip.snr_floor = value;
    if (key == "quiet_bits") study.quiet_bits = value;
    if (key == "slip_trials") study.slip_trials = value;
    if (key == "settle_bits") study.settle_bits = value;
    if (key == "threads") study.threads = value;
    if (key == "other_runs") study.other_runs = value != 0;
    if (key == "flag_rate") study.flag_rate = std::strtod(eq + 1, nullptr);
    if (key == "reference_threshold") study.reference_threshold = std::strtod(eq + 1, nullptr);
    if (key == "part") study.part = std::string(eq + 1);
  }
}

double percentile(std::vector<double> values, double fraction) {
  if (values.empty()) return NAN;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(fraction * values.size())) - 1;
  return values[std::min(index, values.size() - 1)];
}

// Bits from onset to the lock flag, after a noise-only lead-in
void acquisition(const Study& study, double ebn0_db) {
  std::vector<double> lock_bits;
  std::vector<double> settle_bits;
  int missed = 0;
  const double offsets[] = {-5000.0, 0.0, 5000.0};
  for (int trial = 0; trial < study.passages; ++trial) {
    qf::SourceSettings source_settings;
    source_settings.ebn0_db = ebn0_db;
    source_settings.offset_hz = offsets[trial % 3];
    source_settings.seed = 1000 + trial;
    source_settings.phase_rad = 2.0 * kPi * ((trial * 0.618034) - std::floor(trial * 0.618034));
    source_settings.signal_on = false;
    qf::BasebandSource source(source_settings);
    qf::CarrierModel model(study.settings);
    model.reset();
    int lead_in = 100 * qf::kSamplesPerBit + (trial * 97) % (200 * qf::kSamplesPerBit);
    for (int n = 0; n < lead_in; ++n) model.step(source.next());
    source.set_signal(true);
    double lock_at = -1.0;
    double settle_at = -1.0;
    int quiet = 0;
    for (int n = 0; n < 200 * qf::kSamplesPerBit; ++n) {
      qf::CarrierOutput out = model.step(source.next());
      double carrier = source.carrier_phase_rad() / (2.0 * kPi);
      double error = std::fabs(std::remainder(2.0 * (carrier - out.reference_cycles), 1.0));
      quiet = (error < 0.125) ? quiet + 1 : 0;
      if (settle_at < 0 && quiet == qf::kSamplesPerBit) {
        settle_at = (n + 1.0 - quiet) / qf::kSamplesPerBit;
      }
      if (out.lock && lock_at < 0) {
        lock_at = (n + 1.0) / qf::kSamplesPerBit;
        break;
      }
    }
    if (lock_at < 0) {
      ++missed;
      lock_at = 1e9;
    }
    lock_bits.push_back(lock_at);
    settle_bits.push_back(settle_at < 0 ? 1e9 : settle_at);
  }
  double within = 0;
  for (double bits : lock_bits) within += bits <= 96.0;
  std::printf("acquisition %.1f dB: %d passages, lock mean %.1f p95 %.1f max %.1f bits, "
              "within 96 bits %.1f%%, missed %d, doubled phase within 45 deg for a bit p95 %.1f bits\n",
              ebn0_db, study.passages,
              [&] {
                double sum = 0;
                int count = 0;
                for (double b : lock_bits)
                  if (b < 1e8) sum += b, ++count;
                return count ? sum / count : NAN;
              }(),
              percentile(lock_bits, 0.95), percentile(lock_bits, 1.0),
              100.0 * within / study.passages, missed, percentile(settle_bits, 0.95));
}

// Locked run counting false lock losses and slips
void loss_run(const Study& study, double ebn0_db, double offset_hz) {
  qf::SourceSettings source_settings;
  source_settings.ebn0_db = ebn0_db;
  source_settings.offset_hz = offset_hz;
  source_settings.seed = 77 + static_cast<uint64_t>(ebn0_db * 10);
  qf::BasebandSource source(source_settings);
  qf::CarrierModel model(study.settings);
  model.reset();
  for (int n = 0; n < 200 * qf::kSamplesPerBit && !model.tracking(); ++n) model.step(source.next());
  uint64_t losses = model.lock_loss_count();
  bool tracking_start = model.tracking();
  double metric_sum = 0, metric_sq = 0, metric_min = 1e9;
  long windows = 0;
  double error_sq = 0;
  qf::Complex smooth(0.0, 0.0);
  int half = -1;
  int true_slips = 0;
  for (long n = 0; n < study.loss_bits * qf::kSamplesPerBit; ++n) {
    qf::CarrierOutput out = model.step(source.next());
    double carrier = source.carrier_phase_rad() / (2.0 * kPi);
    double error = std::remainder(2.0 * (carrier - out.reference_cycles), 1.0) * 360.0;
    error_sq += error * error;
    smooth += (std::polar(1.0, 2.0 * kPi * (carrier - out.reference_cycles)) - smooth) / 64.0;
    double offset = std::fabs(std::arg(smooth)) / kPi;
    int now = offset < 0.25 ? 0 : (offset > 0.75 ? 1 : half);
    if (half >= 0 && now != half) ++true_slips;
    half = now;
    if (out.window_end) {
      metric_sum += out.lock_metric;
      metric_sq += out.lock_metric * out.lock_metric;
      metric_min = std::min(metric_min, out.lock_metric);
      ++windows;
    }
  }
  double mean = metric_sum / windows;
  std::printf("loss run %.1f dB %+.0f Hz: tracking at start %d, %ld bits, lock losses %llu, "
              "reference slips %d, metric mean %.3f sd %.3f min %.3f, doubled phase jitter %.1f deg rms\n",
              ebn0_db, offset_hz, tracking_start, study.loss_bits,
              static_cast<unsigned long long>(model.lock_loss_count() - losses), true_slips, mean,
              std::sqrt(metric_sq / windows - mean * mean), metric_min,
              std::sqrt(error_sq / (study.loss_bits * qf::kSamplesPerBit)));
}

// Noise alone: how often the detector declares lock
void noise_only(const Study& study) {
  qf::SourceSettings source_settings;
  source_settings.ebn0_db = 10.0;
  source_settings.signal_on = false;
  source_settings.seed = 5;
  qf::BasebandSource source(source_settings);
  qf::CarrierModel model(study.settings);
  model.reset();
  long bits = 50000;
  int locks = 0;
  bool previous = false;
  double metric_sum = 0, metric_max = -1, metric_sq = 0;
  long windows = 0, above = 0;
  for (long n = 0; n < bits * qf::kSamplesPerBit; ++n) {
    qf::CarrierOutput out = model.step(source.next());
    if (out.lock && !previous) ++locks;
    previous = out.lock;
    if (out.window_end) {
      metric_sum += out.lock_metric;
      metric_max = std::max(metric_max, out.lock_metric);
      metric_sq += out.lock_metric * out.lock_metric;
      above += out.lock_metric * 32768.0 >= study.settings.lock_enter_thresh;
      ++windows;
    }
  }
  double mean = metric_sum / windows;
  std::printf("noise only: %ld bits, false locks %d, metric mean %.3f sd %.3f max %.3f, "
              "windows over entry %ld of %ld, freq %.0f Hz\n",
              bits, locks, mean, std::sqrt(metric_sq / windows - mean * mean), metric_max, above,
              windows,
              model.freq_cycles() * qf::kSampleRate / 2.0);
}

// Carrier model with the hardware slip detector and the reference detector on one stimulus,
// with the bit grid taken from the source as a locked symbol timing would give it. A strobe
// shift moves the grid by whole samples, later when positive.
class SlipBench {
 public:
  SlipBench(const Study& study, const qf::SourceSettings& source_settings, int strobe_shift = 0)
      : source_(source_settings), model_(study.settings), detector_(study.slip),
        reference_(qf::LikelihoodSettings{
            qf::likelihood_gain(source_settings.amplitude, source_.noise_sigma()), 0.0}),
        shift_(strobe_shift) {
    model_.reset();
    detector_.reset();
    reference_.reset();
  }

  // Run samples; on_bit sees the statistics of every bit either detector decides
  void run(long samples, const std::function<void(bool, double, bool, double)>& on_bit = nullptr) {
    for (long n = 0; n < samples; ++n) {
      qf::Complex sample = source_.next();
      size_t depth = static_cast<size_t>(source_.filter_delay() + kMaxShift) + 1;
      bits_.push_back(source_.bit_index());
      if (bits_.size() > depth) bits_.pop_front();
      bool first = false;
      if (bits_.size() == depth) {
        uint64_t bit = bits_[static_cast<size_t>(kMaxShift - shift_)];
        first = bit != last_bit_;
        last_bit_ = bit;
      }
      last_ = model_.step(sample);
      hardware_flags_ += detector_.step(last_.derotated, last_.error_cycles, first, last_.tracking);
      bool decided = reference_.step(last_.derotated, first, last_.tracking);
      if (on_bit && (decided || detector_.decided())) {
        on_bit(detector_.decided(), detector_.statistic(), decided, reference_.statistic());
      }
    }
  }

  double reference_offset() const {
    return std::remainder(source_.carrier_phase_rad() / (2.0 * kPi) - last_.reference_cycles, 1.0);
  }

  long hardware_flags() const { return hardware_flags_; }
  qf::BasebandSource& source() { return source_; }
  qf::CarrierModel& model() { return model_; }

 private:
  static constexpr int kMaxShift = 4;
  qf::BasebandSource source_;
  qf::CarrierModel model_;
  qf::SlipDetector detector_;
  qf::SlipLikelihood reference_;
  qf::CarrierOutput last_;
  std::deque<uint64_t> bits_;
  uint64_t last_bit_ = ~0ull;
  int shift_ = 0;
  long hardware_flags_ = 0;
};

// Statistics of locked bits without a step, the largest kept for each detector
struct QuietTails {
  std::vector<double> hardware;
  std::vector<double> reference;
  long hardware_bits = 0;
  long reference_bits = 0;
  long hardware_flags = 0;
};

void keep_largest(std::vector<double>& values, size_t keep) {
  if (values.size() <= keep) return;
  std::nth_element(values.begin(), values.begin() + keep, values.end(), std::greater<double>());
  values.resize(keep);
}

QuietTails quiet_run(const Study& study, double ebn0_db, double offset_hz, long bits, uint64_t seed,
                     int strobe_shift = 0) {
  qf::SourceSettings source_settings;
  source_settings.ebn0_db = ebn0_db;
  source_settings.offset_hz = offset_hz;
  source_settings.seed = seed;
  SlipBench bench(study, source_settings, strobe_shift);
  for (int n = 0; n < 3000 && !bench.model().tracking(); ++n) bench.run(qf::kSamplesPerBit);
  bench.run(study.settle_bits * qf::kSamplesPerBit);
  QuietTails tails;
  long flags_before = bench.hardware_flags();
  const size_t keep = 5000;
  for (long done = 0; done < bits; done += 10000) {
    bench.run(10000 * qf::kSamplesPerBit, [&](bool hardware, double hardware_value, bool reference,
                                              double reference_value) {
      if (hardware) {
        ++tails.hardware_bits;
        tails.hardware.push_back(hardware_value);
      }
      if (reference) {
        ++tails.reference_bits;
        tails.reference.push_back(reference_value);
      }
    });
    keep_largest(tails.hardware, keep);
    keep_largest(tails.reference, keep);
    if (!bench.model().tracking()) std::printf("locked run %+.0f Hz at %.1f dB lost tracking\n", offset_hz, ebn0_db);
  }
  tails.hardware_flags = bench.hardware_flags() - flags_before;
  return tails;
}

struct StepRecord {
  double angle = 0.0;
  int before = 0;
  int after = 0;
  bool slipped = false;
  double hardware = 0.0;
  double reference = -1e300;
  bool hardware_flag = false;
};

StepRecord step_trial(const Study& study, double ebn0_db, double angle, int trial, std::mt19937_64& draw) {
  qf::SourceSettings source_settings;
  source_settings.ebn0_db = ebn0_db;
  source_settings.offset_hz = (trial % 2) ? 5000.0 : -5000.0;
  source_settings.seed = 500000 + trial;
  SlipBench bench(study, source_settings);
  for (int n = 0; n < 400 && !bench.model().tracking(); ++n) bench.run(qf::kSamplesPerBit);
  bench.run(study.settle_bits * qf::kSamplesPerBit + static_cast<long>(draw() % qf::kSamplesPerBit));
  StepRecord record;
  record.angle = angle;
  double position = bench.source().bit_position();
  record.before = static_cast<int>(std::floor(position));
  record.after = static_cast<int>(std::ceil(bench.source().bit_samples() - position));
  double before = bench.reference_offset();
  long flags_before = bench.hardware_flags();
  double sign = ((trial / 2) % 2) ? 1.0 : -1.0;
  bench.source().step_phase(sign * angle * kPi / 180.0);
  bench.run(30 * qf::kSamplesPerBit, [&](bool hardware, double hardware_value, bool reference,
                                         double reference_value) {
    if (hardware) record.hardware = std::max(record.hardware, hardware_value);
    if (reference) record.reference = std::max(record.reference, reference_value);
  });
  record.slipped = std::fabs(std::remainder(bench.reference_offset() - before, 1.0)) > 0.25;
  record.hardware_flag = bench.hardware_flags() != flags_before;
  return record;
}

// Value exceeded by a fraction of the bits, from the kept largest values
double threshold_at(std::vector<double> values, long bits, double rate) {
  std::sort(values.begin(), values.end(), std::greater<double>());
  size_t index = static_cast<size_t>(std::llround(rate * bits));
  if (index == 0 || index > values.size()) return NAN;
  return values[index - 1];
}

struct Detection {
  int slips = 0;
  int caught = 0;
  int far = 0;
  int far_caught = 0;
  int small = 0;
  int small_flags = 0;
  int middle = 0;
  int middle_flags = 0;
};

Detection detection(const std::vector<StepRecord>& steps, const std::function<bool(const StepRecord&)>& flag) {
  Detection result;
  for (const StepRecord& r : steps) {
    bool flagged = flag(r);
    if (r.angle >= 100.0 && r.slipped) {
      ++result.slips;
      result.caught += flagged;
      if (r.angle >= 150.0 && r.before >= 4 && r.after >= 4) {
        ++result.far;
        result.far_caught += flagged;
      }
    }
    if (r.angle <= 45.0) {
      ++result.small;
      result.small_flags += flagged;
    } else if (r.angle <= 60.0) {
      ++result.middle;
      result.middle_flags += flagged;
    }
  }
  return result;
}

void print_detection(const char* name, const Detection& d) {
  std::printf("%s: %d of %d slips flagged (%.1f%%), %d of %d steps of 150 to 170 deg at least four samples "
              "from a boundary (%.1f%%), %d flags on %d steps up to 45 deg, %d on %d steps of 50 to 60 deg\n",
              name, d.caught, d.slips, 100.0 * d.caught / std::max(d.slips, 1), d.far_caught, d.far,
              100.0 * d.far_caught / std::max(d.far, 1), d.small_flags, d.small, d.middle_flags, d.middle);
}

// Operating point of the slip detector: false flags of the hardware model in locked bits, and
// detection of both detectors at the same false-flag rate
void slip_study(const Study& study) {
  const double ebn0 = 12.0;
  std::mutex lock;
  QuietTails total;
  std::vector<std::thread> workers;
  int threads = std::max(study.threads, 1);

  // Split the locked bits into a fixed set of runs, so that the figures do not depend on the
  // number of threads
  const int parts = 6;
  for (int t = 0; t < threads; ++t) {
    workers.emplace_back([&, t] {
      for (int run = t; run < parts; run += threads) {
        double offset = (run % 2) ? -5000.0 : 5000.0;
        QuietTails tails = quiet_run(study, ebn0, offset, study.quiet_bits / parts, 7000 + run);
        std::lock_guard<std::mutex> guard(lock);
        total.hardware.insert(total.hardware.end(), tails.hardware.begin(), tails.hardware.end());
        total.reference.insert(total.reference.end(), tails.reference.begin(), tails.reference.end());
        total.hardware_bits += tails.hardware_bits;
        total.reference_bits += tails.reference_bits;
        total.hardware_flags += tails.hardware_flags;
      }
    });
  }
  for (std::thread& worker : workers) worker.join();
  workers.clear();
  double hardware_rate = static_cast<double>(total.hardware_flags) / total.hardware_bits;
  std::printf("locked at %.1f dB, +-5 kHz: hardware model %ld flags in %ld tested bits (%.2e), reference "
              "decided %ld bits\n",
              ebn0, total.hardware_flags, total.hardware_bits, hardware_rate, total.reference_bits);
  for (double rate : {1e-4, 3e-5, 1e-5, 5e-6, 2e-6, 1e-6}) {
    std::printf("  false-flag rate %.0e: hardware slip_thresh %.1f, reference threshold %.3f\n", rate,
                threshold_at(total.hardware, total.hardware_bits, rate) / 2.0,
                threshold_at(total.reference, total.reference_bits, rate));
  }
  double rate = study.flag_rate > 0.0 ? study.flag_rate : hardware_rate;
  double reference_threshold = study.reference_threshold > 0.0 ? study.reference_threshold
                                                               : threshold_at(total.reference, total.reference_bits, rate);
  std::printf("reference threshold at the hardware model's rate %.2e: %.3f\n", rate, reference_threshold);
  std::fflush(stdout);

  // Steps at a random sample of the bit, every angle on its own trials
  const double angles[] = {20, 30, 45, 50, 55, 60, 100, 110, 120, 130, 140, 150, 160, 170};
  const int count = sizeof(angles) / sizeof(angles[0]);
  std::vector<StepRecord> steps(study.slip_trials);
  for (int t = 0; t < threads; ++t) {
    workers.emplace_back([&, t] {
      for (int trial = t; trial < study.slip_trials; trial += threads) {
        std::mt19937_64 draw(100 + trial);
        steps[trial] = step_trial(study, ebn0, angles[trial % count], trial, draw);
      }
    });
  }
  for (std::thread& worker : workers) worker.join();
  workers.clear();
  print_detection("hardware model", detection(steps, [](const StepRecord& r) { return r.hardware_flag; }));
  for (double angle : {100.0, 110.0, 120.0, 130.0, 140.0, 150.0, 160.0, 170.0}) {
    int slips = 0, hardware = 0, reference = 0;
    for (const StepRecord& r : steps) {
      if (r.angle != angle || !r.slipped) continue;
      ++slips;
      hardware += r.hardware_flag;
      reference += r.reference > reference_threshold;
    }
    std::printf("  %.0f deg: %d slips, hardware model %d, reference %d\n", angle, slips, hardware, reference);
  }
  print_detection("reference at the same rate",
                  detection(steps, [&](const StepRecord& r) { return r.reference > reference_threshold; }));
  for (double other : {1e-5, 1e-6}) {
    double threshold = threshold_at(total.reference, total.reference_bits, other);
    char name[64];
    std::snprintf(name, sizeof name, "reference at %.0e", other);
    print_detection(name, detection(steps, [&](const StepRecord& r) { return r.reference > threshold; }));
  }
  std::fflush(stdout);

  // Hardware model flags in locked runs at other Eb/N0 and with the strobe off by whole samples
  const struct {
    double ebn0_db;
    int shift;
    long bits;
  } runs[] = {{6.2, 0, 200000}, {10.0, 0, 200000}, {11.0, 0, 200000}, {12.0, 1, 100000},
              {12.0, -1, 100000}, {12.0, 2, 20000}, {12.0, -2, 20000}};
  for (const auto& run : runs) {
    if (!study.other_runs) break;
    long flags = 0;
    long tested = 0;
    for (double offset : {5000.0, -5000.0}) {
      QuietTails tails = quiet_run(study, run.ebn0_db, offset, run.bits / 2, 9000 + (offset > 0), run.shift);
      flags += tails.hardware_flags;
      tested += tails.hardware_bits;
    }
    std::printf("locked at %.1f dB, strobe %+d samples, %ld bits: hardware model tested %ld bits, %ld flags\n",
                run.ebn0_db, run.shift, run.bits, tested, flags);
    std::fflush(stdout);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Study study;
  parse(study, argc, argv);
  const qf::CarrierSettings& s = study.settings;
  std::printf("settings: kp %d/%d ki %d/%d lock window %d enter 0x%04x/%d exit 0x%04x/%d "
              "gear %d clamp %u, slip window %d threshold %d floor %d\n",
              s.kp_acq_shift, s.kp_trk_shift, s.ki_acq_shift, s.ki_trk_shift, s.lock_window_log2,
              s.lock_enter_thresh, s.lock_enter_hold, s.lock_exit_thresh, s.lock_exit_hold,
              s.gear_hold, s.freq_clamp, study.slip.window_log2, study.slip.thresh,
              study.slip.snr_floor);
  qf::BasebandSource probe(qf::SourceSettings{});
  std::printf("noise filter power gain %.4f, per-sample SNR at 10 dB %.2f dB\n",
              probe.filter_power_gain(),
              10.0 - 10.0 * std::log10(16.0 * probe.filter_power_gain()));
  std::fflush(stdout);

  if (study.part == "slip" || study.part == "all") {
    slip_study(study);
    if (study.part == "slip") return 0;
  }

  acquisition(study, 10.0);
  acquisition(study, 6.2);
  std::fflush(stdout);
  for (double ebn0 : {6.2, 10.0, 12.0}) {
    for (double offset : {-5000.0, 5000.0}) loss_run(study, ebn0, offset);
    std::fflush(stdout);
  }
  noise_only(study);
  return 0;
}
