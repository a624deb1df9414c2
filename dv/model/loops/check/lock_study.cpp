// Timing lock margin

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "loops/loops.h"
#include "stim/stim.h"
#include "tb_check.h"

using namespace qf;

namespace {

constexpr int kQualityBits = 16;
constexpr int kSettleWindows = 12;
constexpr int kSamplesPerBit = 16;
constexpr double kAdcSampleNs = 31.25;
// I/Q sample k of the model is centred on ADC sample 4k + 37.5 (the filter's own delay)
constexpr double kFilterDelaySamples = 37.5;
// Delay of the stimulus' analog path to the crossing, taken from the 12 dB runs
constexpr double kPathDelayNs = 40.0;
// A window of the loop this far or further from the true boundary counts as off track
constexpr double kOffTrackSamples = 0.75;
// Bits of a loss-target part, and the margins asked of the exit threshold in standard deviations.
// Less is asked on the noise side, where a window that reads good only delays the drop by one
// exit window.
constexpr int kPartBits = 26000;
constexpr double kLockedMarginSigma = 4.0;
constexpr double kNoiseMarginSigma = 3.5;

// Filter, loop gains and lock decision of the RTL's reset configuration, integral gain per bit
loops::LoopConfig rtl_config() {
  loops::LoopConfig config;
  config.rtl_fir = true;
  config.cr_kp_acq_shift = 4;
  config.cr_ki_acq_shift = 9;
  config.cr_kp_trk_shift = 7;
  config.cr_ki_trk_shift = 14;
  config.cr_enter = 0.25;
  config.cr_exit = 0.0625;
  config.cr_gear_hold = 1;
  config.st_kp_acq_shift = 2;
  config.st_ki_acq_shift = 7;
  config.st_kp_trk_shift = 4;
  config.st_ki_trk_shift = 9;
  config.st_window_samples = 1.5;
  config.st_quality_span_samples = 3.0;
  config.st_hist_crossings = 16;
  config.st_gear_hold = 16;
  config.rtl_lock = true;
  return config;
}

// One channel's windows and lock events, with what the stimulus knew about them
struct Channel {
  std::vector<loops::QualityWindow> windows;
  std::vector<double> track_error;  // loop boundary minus true boundary, samples
  std::vector<double> entries;      // bits from onset at which lock was declared
  std::vector<double> exits;        // bits from onset at which lock was dropped
  double off_bit = -1.0;            // field end in bits from onset, negative if none
  double onset_sample = 0.0;        // field onset in model I/Q samples
};

struct RunSetup {
  double ebn0_db = 6.2;
  bool signal = true;
  double offset_hz = 0.0;  // fixed offset, or drawn from +/-5 kHz when random_offset
  bool random_offset = true;
  bool wait_for_carrier = true;
  int passages = 20;
  int bits = 2000;       // bits from onset
  int signal_bits = -1;  // field ends after this many bits, negative for never
  uint64_t seed = 31;
};

double iq_position(double t_ns) { return ((t_ns + kPathDelayNs) / kAdcSampleNs - kFilterDelaySamples) / 4.0; }

std::vector<Channel> run(const RunSetup& run_setup, const loops::LoopConfig& base) {
  std::vector<Channel> kept;
  std::mt19937_64 rng(run_setup.seed);
  loops::LoopConfig config = base;
  config.st_wait_for_carrier = run_setup.signal && run_setup.wait_for_carrier;
  for (int passage = 0; passage < run_setup.passages; ++passage) {
    stim::Setup setup;
    setup.telegrams.push_back(stim::random_payload(rng));
    double drawn = std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    setup.carrier_offset_hz = run_setup.random_offset ? drawn : run_setup.offset_hz;
    setup.linewidth_hz = 10.0;
    setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
    setup.seed = rng();
    for (auto& channel : setup.channel) {
      channel.noise = true;
      channel.ebn0_db = run_setup.ebn0_db;
      // Noise alone keeps the noise power of a 700-code carrier at 10 dB with the carrier removed
      channel.amplitude = run_setup.signal ? 700.0 : 0.7;
      if (!run_setup.signal) channel.ebn0_db = 10.0 - 60.0;
    }
    double bit_ns = stim::kCarrierCyclesPerBit / (stim::kCarrierHz + setup.carrier_offset_hz) * 1e9;
    if (run_setup.signal_bits >= 0) setup.field_off_ns = setup.start_ns + run_setup.signal_bits * bit_ns;
    stim::Generator generator(setup);
    std::vector<loops::ChannelLoops> model(3, loops::ChannelLoops(config));
    double onset = generator.field_on_ns() / stim::kTickNs;
    double bit = generator.bit_period_ns() / stim::kTickNs;
    uint64_t end = static_cast<uint64_t>(onset + run_setup.bits * bit);
    for (uint64_t tick = 0; tick < end; tick += 10) {
      auto codes = generator.sample(tick);
      for (int c = 0; c < 3; ++c) model[c].adc(codes[c]);
    }

    // Refer lock events to onset and compare each window's boundary with the nearest true one
    double onset_sample = iq_position(generator.field_on_ns());
    for (int c = 0; c < 3; ++c) {
      Channel channel;
      channel.onset_sample = onset_sample;
      channel.windows = model[c].quality_windows();
      for (int64_t sample : model[c].lock_entries()) channel.entries.push_back((sample - onset_sample) / kSamplesPerBit);
      for (int64_t sample : model[c].lock_exits()) channel.exits.push_back((sample - onset_sample) / kSamplesPerBit);
      if (run_setup.signal_bits >= 0)
        channel.off_bit = (iq_position(generator.field_off_ns()) - onset_sample) / kSamplesPerBit;
      for (const auto& window : channel.windows) {
        double t_ns = (kFilterDelaySamples + 4.0 * window.end_sample) * kAdcSampleNs - kPathDelayNs;
        int64_t near = generator.bit_at(t_ns);
        double best = 1e9;
        for (int64_t b = near - 1; b <= near + 1; ++b) {
          double truth = std::fmod(iq_position(generator.boundary_ns(b)), kSamplesPerBit);
          double error = window.boundary - truth;
          error -= kSamplesPerBit * std::round(error / kSamplesPerBit);
          if (std::abs(error) < std::abs(best)) best = error;
        }
        channel.track_error.push_back(best);
      }
      kept.push_back(std::move(channel));
    }
  }
  return kept;
}

int far_count(const loops::QualityWindow& window, int far) {
  return static_cast<int>(std::count_if(window.errors.begin(), window.errors.end(), [far](int e) { return e > far; }));
}

double percentile(std::vector<double> values, double share) {
  if (values.empty()) return -1.0;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(share * values.size()));
  return values[std::min(index == 0 ? 0 : index - 1, values.size() - 1)];
}

double mean(const std::vector<double>& values) {
  double sum = 0.0;
  for (double v : values) sum += v;
  return values.empty() ? 0.0 : sum / values.size();
}

double deviation(const std::vector<double>& values) {
  double m = mean(values);
  double sum = 0.0;
  for (double v : values) sum += (v - m) * (v - m);
  return values.empty() ? 0.0 : std::sqrt(sum / values.size());
}

// Settled windows, either all of them or only those with the loop on track
std::vector<double> quality_values(const std::vector<Channel>& channels, bool on_track_only) {
  std::vector<double> values;
  for (const auto& channel : channels)
    for (size_t w = kSettleWindows; w < channel.windows.size(); ++w)
      if (!on_track_only || std::abs(channel.track_error[w]) < kOffTrackSamples)
        values.push_back(std::min(channel.windows[w].value, 768));
  return values;
}

// Far counts over runs of consecutive windows that make one exit window, optionally on track only
std::vector<double> far_blocks(const std::vector<Channel>& channels, int window_bits, int far, bool on_track_only) {
  std::vector<double> values;
  size_t per_block = static_cast<size_t>(window_bits / kQualityBits);
  for (const auto& channel : channels) {
    for (size_t w = kSettleWindows; w + per_block <= channel.windows.size(); w += per_block) {
      int count = 0;
      bool on_track = true;
      bool consecutive = true;
      for (size_t k = 0; k < per_block; ++k) {
        count += far_count(channel.windows[w + k], far);
        on_track = on_track && std::abs(channel.track_error[w + k]) < kOffTrackSamples;
        if (k > 0)
          consecutive = consecutive && channel.windows[w + k].end_sample - channel.windows[w + k - 1].end_sample ==
                                           kQualityBits * kSamplesPerBit;
      }
      if (consecutive && (!on_track_only || on_track)) values.push_back(count);
    }
  }
  return values;
}

}  // namespace

int main(int argc, char** argv) {
  Checker checker("lock_study");
  int passages = static_cast<int>(plusarg(argc, argv, "passages", 20));
  int bits = static_cast<int>(plusarg(argc, argv, "bits", 2000));
  int long_runs = static_cast<int>(plusarg(argc, argv, "long_runs", 4));
  loops::LoopConfig config = rtl_config();
  checker.progress("exit window %d bits, far beyond %d/16 sample, exit at %d far crossings, hold %d; entry on %d "
                   "windows below %d, new histogram on a bad window at or above %d",
                   config.exit_window_bits, config.exit_far, config.exit_thresh, config.exit_hold, config.lock_hold,
                   config.lock_thresh, config.reacquire_thresh);

  // Run the loops at the three levels, and on noise alone with the histogram free to fire
  std::vector<std::vector<Channel>> levels;
  const double level_db[] = {6.2, 10.0, 12.0};
  for (double ebn0 : level_db) {
    RunSetup setup;
    setup.ebn0_db = ebn0;
    setup.passages = passages;
    setup.bits = bits;
    levels.push_back(run(setup, config));
  }
  RunSetup noise_setup;
  noise_setup.signal = false;
  noise_setup.passages = passages;
  noise_setup.bits = bits;
  noise_setup.seed = 37;
  std::vector<Channel> noise = run(noise_setup, config);
  loops::LoopConfig free_config = config;
  free_config.reacquire_thresh = 0xFFFF;
  std::vector<Channel> noise_free = run(noise_setup, free_config);

  // Run parts of the loss target at +/-5 kHz, the loop closed through the lock decision
  std::vector<std::vector<Channel>> parts;
  for (double offset : {5000.0, -5000.0}) {
    RunSetup setup;
    setup.ebn0_db = 6.2;
    setup.random_offset = false;
    setup.offset_hz = offset;
    setup.passages = long_runs;
    setup.bits = kPartBits;
    setup.seed = offset > 0 ? 41 : 43;
    parts.push_back(run(setup, config));
  }
  std::vector<Channel> part_channels = parts[0];
  part_channels.insert(part_channels.end(), parts[1].begin(), parts[1].end());

  // Report the quality windows against the lock threshold
  checker.progress("quality windows of %d bits, mean |crossing error| in 1/256 sample", kQualityBits);
  for (size_t level = 0; level < levels.size(); ++level) {
    std::vector<double> errors;
    for (const auto& channel : levels[level])
      for (size_t w = kSettleWindows; w < channel.windows.size(); ++w) errors.push_back(std::abs(channel.track_error[w]));
    long off = std::count_if(errors.begin(), errors.end(), [](double e) { return e >= kOffTrackSamples; });
    std::vector<double> values = quality_values(levels[level], true);
    long bad = std::count_if(values.begin(), values.end(), [&config](double v) { return v >= config.lock_thresh; });
    checker.progress("%.1f dB: %zu windows, loop off track in %.1f%%; on track median %.0f, 90%% %.0f, 99%% %.0f, "
                     "%.1f%% at or above %d",
                     level_db[level], errors.size(), 100.0 * off / std::max<size_t>(errors.size(), 1),
                     percentile(values, 0.5), percentile(values, 0.9), percentile(values, 0.99),
                     values.empty() ? 0.0 : 100.0 * bad / values.size(), config.lock_thresh);
    checker.check(values.size() > 500, "%.1f dB: only %zu windows on track", level_db[level], values.size());
  }
  std::vector<double> noise_values = quality_values(noise, false);
  long noise_good =
      std::count_if(noise_values.begin(), noise_values.end(), [&config](double v) { return v < config.lock_thresh; });
  checker.progress("noise alone: %zu windows, 1%% %.0f, 10%% %.0f, median %.0f, %.2f%% below %d", noise_values.size(),
                   percentile(noise_values, 0.01), percentile(noise_values, 0.1), percentile(noise_values, 0.5),
                   noise_values.empty() ? 0.0 : 100.0 * noise_good / noise_values.size(), config.lock_thresh);

  // Compare far counts per exit window with the exit threshold
  checker.progress("far crossings per exit window of %d bits, 6.2 dB from the loss-target parts, noise with the "
                   "histogram never restarted",
                   config.exit_window_bits);
  double locked_margin = 1e9;
  for (size_t level = 0; level < levels.size(); ++level) {
    const std::vector<Channel>& source = level == 0 ? part_channels : levels[level];
    std::vector<double> on_track = far_blocks(source, config.exit_window_bits, config.exit_far, true);
    double sigma = deviation(on_track);
    double margin = sigma > 0.0 ? (config.exit_thresh - mean(on_track)) / sigma : 1e9;
    locked_margin = std::min(locked_margin, margin);
    checker.progress("%.1f dB on track: %zu exit windows, mean %.1f, sigma %.1f, worst %.0f, threshold %.1f sigma "
                     "above the mean",
                     level_db[level], on_track.size(), mean(on_track), sigma, percentile(on_track, 1.0), margin);
    checker.check(on_track.size() >= 20, "%.1f dB: only %zu exit windows on track", level_db[level], on_track.size());
  }
  std::vector<double> noise_far = far_blocks(noise_free, config.exit_window_bits, config.exit_far, false);
  double noise_sigma = deviation(noise_far);
  double noise_margin = noise_sigma > 0.0 ? (mean(noise_far) - config.exit_thresh) / noise_sigma : 0.0;
  checker.progress("noise alone: %zu exit windows, mean %.1f, sigma %.1f, least %.0f, threshold %.1f sigma below the "
                   "mean",
                   noise_far.size(), mean(noise_far), noise_sigma, percentile(noise_far, 0.0), noise_margin);
  checker.check(locked_margin >= kLockedMarginSigma, "exit threshold only %.1f sigma above the far count at 6.2 dB",
                locked_margin);
  checker.check(noise_margin >= kNoiseMarginSigma, "exit threshold only %.1f sigma below the far count on noise",
                noise_margin);

  // Sweep the far limit and the exit window on the same windows
  for (int window_bits : {128, 256, 512}) {
    for (int far : {12, 16, 20, 24}) {
      std::vector<double> locked = far_blocks(part_channels, window_bits, far, true);
      std::vector<double> off_noise = far_blocks(noise_free, window_bits, far, false);
      double ml = mean(locked);
      double sl = deviation(locked);
      double mn = mean(off_noise);
      double sn = deviation(off_noise);
      double best = (ml * sn + mn * sl) / std::max(sl + sn, 1e-9);
      checker.progress("window %3d bits, far beyond %2d/16: 6.2 dB mean %.1f sigma %.1f, noise mean %.1f sigma %.1f, "
                       "best threshold %.1f at %.2f sigma either side",
                       window_bits, far, ml, sl, mn, sn, best, sl > 0.0 ? (best - ml) / sl : 0.0);
    }
  }

  // Hold lock through the parts of the loss target
  long losses = 0;
  long losses_on_track = 0;
  long never = 0;
  double locked_bits = 0.0;
  std::vector<double> first_lock;
  for (size_t part = 0; part < parts.size(); ++part) {
    double offset = part == 0 ? 5000.0 : -5000.0;
    for (const auto& channel : parts[part]) {
      if (channel.entries.empty()) {
        ++never;
        continue;
      }
      first_lock.push_back(channel.entries.front());
      locked_bits += kPartBits - channel.entries.front();
      for (double exit : channel.exits) {
        // Judge the loop over the exit window that dropped lock
        double worst = 0.0;
        for (size_t w = 0; w < channel.windows.size(); ++w) {
          double end_bit = (channel.windows[w].end_sample - channel.onset_sample) / kSamplesPerBit;
          if (end_bit > exit - config.exit_window_bits && end_bit <= exit)
            worst = std::max(worst, std::abs(channel.track_error[w]));
        }
        ++losses;
        losses_on_track += worst < kOffTrackSamples;
        checker.progress("%+.0f Hz: lock lost at bit %.0f under signal, loop up to %.2f samples off in that window",
                         offset, exit, worst);
      }
    }
  }
  checker.progress("6.2 dB at +/-5 kHz: %ld lock losses (%ld with the loop on track) in %.0f locked bits over %zu "
                   "channels of %d bits, %ld channels never locked; first lock median %.0f, 90%% %.0f, worst %.0f bits",
                   losses, losses_on_track, locked_bits, first_lock.size() + never, kPartBits, never,
                   percentile(first_lock, 0.5), percentile(first_lock, 0.9), percentile(first_lock, 1.0));
  // Only a loss with the loop on track is the exit rule's own. A loop that has walked off track is
  // counted above and left to the loop's design.
  checker.check(losses_on_track == 0, "%ld lock losses at 6.2 dB with the loop on track", losses_on_track);

  // Time to drop lock once the field ends
  int worst_bound = (config.exit_hold + 1) * config.exit_window_bits;
  for (double ebn0 : level_db) {
    RunSetup setup;
    setup.ebn0_db = ebn0;
    setup.passages = passages;
    setup.signal_bits = ebn0 < 7.0 ? 6000 : 1500;
    setup.bits = setup.signal_bits + 2 * worst_bound;
    setup.seed = 53;
    std::vector<double> drops;
    int held = 0;
    int unlocked = 0;
    for (const auto& channel : run(setup, config)) {
      long entered = std::count_if(channel.entries.begin(), channel.entries.end(),
                                   [&channel](double bit) { return bit < channel.off_bit; });
      long left = std::count_if(channel.exits.begin(), channel.exits.end(),
                                [&channel](double bit) { return bit < channel.off_bit; });
      if (entered == left) {
        ++unlocked;
        continue;
      }
      auto after = std::find_if(channel.exits.begin(), channel.exits.end(),
                                [&channel](double bit) { return bit >= channel.off_bit; });
      if (after == channel.exits.end()) {
        ++held;
      } else {
        drops.push_back(*after - channel.off_bit);
      }
    }
    checker.progress("%.1f dB, then the field ends: lock dropped after median %.0f, worst %.0f bits (bound %d) in %zu "
                     "channels, %d still locked, %d not locked at the end",
                     ebn0, percentile(drops, 0.5), percentile(drops, 1.0), worst_bound, drops.size(), held, unlocked);
    checker.check(held == 0 && percentile(drops, 1.0) <= worst_bound, "%.1f dB: lock not dropped within %d bits", ebn0,
                  worst_bound);
  }

  // False lock on noise alone
  long false_locks = 0;
  long noise_windows = 0;
  for (const auto& channel : noise) {
    false_locks += static_cast<long>(channel.entries.size());
    noise_windows += static_cast<long>(channel.windows.size());
  }
  checker.progress("noise alone: %ld false locks in %ld quality windows", false_locks, noise_windows);

  // Acquisition at 10 dB depends only on the entry rule, which is unchanged
  RunSetup acquisition;
  acquisition.ebn0_db = 10.0;
  acquisition.passages = 100;
  acquisition.bits = 300;
  acquisition.seed = 61;
  std::vector<double> entry_bits;
  for (const auto& channel : run(acquisition, config))
    entry_bits.push_back(channel.entries.empty() ? 1e9 : channel.entries.front());
  long late = std::count_if(entry_bits.begin(), entry_bits.end(), [](double bit) { return bit > 96.0; });
  checker.progress("10 dB: timing lock after median %.1f, 95%% %.1f bits from onset, %ld of %zu channels after 96 "
                   "bits (entry rule unchanged)",
                   percentile(entry_bits, 0.5), percentile(entry_bits, 0.95), late, entry_bits.size());
  return checker.finish();
}
