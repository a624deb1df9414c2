// Carrier loop settings study

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "carrier_model.h"

namespace {

constexpr double kPi = 3.14159265358979323846;

struct Study {
  qf::CarrierSettings settings = qf::carrier_reset_settings();
  int passages = 300;
  long loss_bits = 50000;
  int step_trials = 200;
  qf::SlipSettings slip = qf::slip_reset_settings();
  long slip_bits = 50000;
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
    if (key == "step_trials") study.step_trials = value;
    if (key == "slip_window") study.slip.window_log2 = value;
    if (key == "slip_thresh") study.slip.thresh = value;
    if (key == "slip_floor") study.slip.snr_floor = value;
    if (key == "slip_rotate") study.slip.rotate = value != 0;
    if (key == "slip_segments") study.slip.segments = value;
    if (key == "slip_guard") study.slip.guard = value != 0;
    if (key == "slip_bits") study.slip_bits = value;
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

// Carrier model and within-bit slip detector on one stimulus, with the bit grid taken from the
// source as a locked symbol timing would give it
class SlipBench {
 public:
  SlipBench(const Study& study, const qf::SourceSettings& source_settings)
      : source_(source_settings), model_(study.settings), detector_(study.slip) {
    model_.reset();
    detector_.reset();
  }

  // Run samples, returning the number of bits flagged
  int run(long samples) {
    int flags = 0;
    for (long n = 0; n < samples; ++n) {
      qf::Complex sample = source_.next();
      bits_.push_back(source_.bit_index());
      if (bits_.size() > static_cast<size_t>(source_.filter_delay()) + 1) bits_.pop_front();
      bool first = bits_.front() != last_bit_;
      last_bit_ = bits_.front();
      last_ = model_.step(sample);
      flags += detector_.step(last_.derotated, last_.error_cycles, first, last_.tracking);
    }
    return flags;
  }

  // Reference against the carrier in cycles, 0.5 apart for the two lock points
  double reference_offset() const {
    return std::remainder(source_.carrier_phase_rad() / (2.0 * kPi) - last_.reference_cycles, 1.0);
  }

  qf::BasebandSource& source() { return source_; }
  qf::CarrierModel& model() { return model_; }

 private:
  qf::BasebandSource source_;
  qf::CarrierModel model_;
  qf::SlipDetector detector_;
  qf::CarrierOutput last_;
  std::deque<uint64_t> bits_;
  uint64_t last_bit_ = ~0ull;
};

// Carrier phase steps at a random sample: true reference slips against the slip flag
void slip_steps(const Study& study, double ebn0_db, double step_deg) {
  int slipped = 0;
  int caught = 0;
  int false_flags = 0;
  for (int trial = 0; trial < study.step_trials; ++trial) {
    qf::SourceSettings source_settings;
    source_settings.ebn0_db = ebn0_db;
    source_settings.offset_hz = (trial % 2) ? 5000.0 : -5000.0;
    source_settings.seed = 300 + trial;
    source_settings.noise_on = ebn0_db < 90.0;
    SlipBench bench(study, source_settings);
    for (int n = 0; n < 400 && !bench.model().tracking(); ++n) bench.run(qf::kSamplesPerBit);
    bench.run(40 * qf::kSamplesPerBit + (trial * 13) % (4 * qf::kSamplesPerBit));
    double before = bench.reference_offset();
    double sign = (trial % 4 < 2) ? 1.0 : -1.0;
    bench.source().step_phase(sign * step_deg * kPi / 180.0);
    int flags = bench.run(60 * qf::kSamplesPerBit);
    bool slip = std::fabs(std::remainder(bench.reference_offset() - before, 1.0)) > 0.25;
    slipped += slip;
    caught += slip && flags > 0;
    false_flags += !slip && flags > 0;
  }
  std::printf("slip step %5.1f deg at %.1f dB: reference slipped in %d of %d, flagged %d of those, "
              "flags without a slip %d\n",
              step_deg, ebn0_db, slipped, study.step_trials, caught, false_flags);
}

// Long locked run: slip flags against true reference slips
void slip_run(const Study& study, double ebn0_db, double offset_hz) {
  qf::SourceSettings source_settings;
  source_settings.ebn0_db = ebn0_db;
  source_settings.offset_hz = offset_hz;
  source_settings.seed = 91 + static_cast<uint64_t>(offset_hz > 0);
  SlipBench bench(study, source_settings);
  for (int n = 0; n < 3000 && !bench.model().tracking(); ++n) bench.run(qf::kSamplesPerBit);
  long flags = 0;
  int slips = 0;
  double previous = bench.reference_offset();
  for (long bit = 0; bit < study.slip_bits; ++bit) {
    flags += bench.run(qf::kSamplesPerBit);
    double offset = bench.reference_offset();
    slips += std::fabs(std::remainder(offset - previous, 1.0)) > 0.25;
    previous = offset;
  }
  std::printf("slip run %.1f dB %+.0f Hz over %ld bits: slip flags %ld, reference slips %d\n", ebn0_db,
              offset_hz, study.slip_bits, flags, slips);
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
    for (double step : {20.0, 40.0, 60.0, 80.0, 100.0, 120.0, 135.0, 150.0, 170.0, 180.0}) {
      slip_steps(study, 12.0, step);
      std::fflush(stdout);
    }
    slip_steps(study, 99.0, 120.0);
    slip_steps(study, 99.0, 170.0);
    for (double ebn0 : {6.2, 9.0, 10.0, 12.0}) {
      slip_run(study, ebn0, 5000.0);
      slip_run(study, ebn0, -5000.0);
      std::fflush(stdout);
    }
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
