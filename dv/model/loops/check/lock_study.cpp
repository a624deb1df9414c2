// Timing lock margin

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "loops/loops.h"
#include "stim/stim.h"
#include "tb_check.h"

using namespace qf;

namespace {

constexpr int kLockThreshold = 256;
constexpr int kEntryHold = 2;
constexpr int kExitHold = 4;
constexpr int kSettleWindows = 12;

// Loop settings of the RTL's reset configuration, with the integral gain taken per bit
loops::LoopConfig rtl_config(bool wait_for_carrier) {
  loops::LoopConfig config;
  config.st_kp_acq_shift = 2;
  config.st_ki_acq_shift = 7;
  config.st_kp_trk_shift = 4;
  config.st_ki_trk_shift = 9;
  config.st_window_samples = 1.5;
  config.st_quality_span_samples = 3.0;
  config.st_hist_crossings = 16;
  config.st_gear_hold = 16;
  config.st_wait_for_carrier = wait_for_carrier;
  return config;
}

struct Windows {
  std::vector<int> values;
  long runs_of_entry = 0;  // places where kEntryHold windows in a row read good
  long runs_of_exit = 0;   // places where kExitHold windows in a row read bad
};

// Count the places where a run of the given length reads good (or bad) against a threshold
long count_runs(const std::vector<std::vector<int>>& passages, int threshold, int length, bool good) {
  long found = 0;
  for (const auto& values : passages) {
    int run = 0;
    for (int value : values) {
      bool hit = good ? value < threshold : value >= threshold;
      run = hit ? run + 1 : 0;
      if (run == length) {
        ++found;
        run = 0;
      }
    }
  }
  return found;
}

// Run passages and keep the settled quality windows of every channel
std::vector<std::vector<int>> run(double ebn0_db, bool signal, int passages, int bits, uint64_t seed) {
  std::vector<std::vector<int>> kept;
  std::mt19937_64 rng(seed);
  for (int passage = 0; passage < passages; ++passage) {
    stim::Setup setup;
    setup.telegrams.push_back(stim::random_payload(rng));
    setup.carrier_offset_hz = std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    setup.linewidth_hz = 10.0;
    setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
    setup.seed = rng();
    for (auto& channel : setup.channel) {
      channel.noise = true;
      channel.ebn0_db = ebn0_db;
      // Noise alone keeps the noise power of a 700-code carrier at 10 dB with the carrier removed
      channel.amplitude = signal ? 700.0 : 0.7;
      if (!signal) channel.ebn0_db = 10.0 - 60.0;
    }
    stim::Generator generator(setup);
    std::array<loops::ChannelLoops, 3> model{loops::ChannelLoops(rtl_config(signal)),
                                           loops::ChannelLoops(rtl_config(signal)),
                                           loops::ChannelLoops(rtl_config(signal))};
    double onset = generator.field_on_ns() / stim::kTickNs;
    double bit = generator.bit_period_ns() / stim::kTickNs;
    uint64_t end = static_cast<uint64_t>(onset + bits * bit);
    for (uint64_t tick = 0; tick < end; tick += 10) {
      auto codes = generator.sample(tick);
      for (int c = 0; c < 3; ++c) model[c].adc(codes[c]);
    }
    for (int c = 0; c < 3; ++c) {
      std::vector<int> values;
      const auto& windows = model[c].quality_windows();
      for (size_t w = kSettleWindows; w < windows.size(); ++w)
        if (!signal || windows[w].locked) values.push_back(windows[w].value);
      kept.push_back(values);
    }
  }
  return kept;
}

double percentile(std::vector<int> values, double share) {
  if (values.empty()) return -1.0;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(share * values.size()));
  return values[std::min(index == 0 ? 0 : index - 1, values.size() - 1)];
}

// Smooth each passage's windows as an exit detector would, a window without crossings counting as
// the largest error the span allows
std::vector<std::vector<int>> smooth(const std::vector<std::vector<int>>& passages, int shift) {
  std::vector<std::vector<int>> smoothed;
  for (const auto& values : passages) {
    std::vector<int> out;
    double mean = -1.0;
    for (int value : values) {
      double clamped = std::min(value, 768);
      mean = mean < 0.0 ? clamped : mean + (clamped - mean) / (1 << shift);
      out.push_back(static_cast<int>(mean));
    }
    smoothed.push_back(out);
  }
  return smoothed;
}

std::vector<int> flatten(const std::vector<std::vector<int>>& passages) {
  std::vector<int> all;
  for (const auto& values : passages) all.insert(all.end(), values.begin(), values.end());
  return all;
}

}  // namespace

int main(int argc, char** argv) {
  Checker checker("lock_study");
  int passages = static_cast<int>(plusarg(argc, argv, "passages", 20));
  int bits = static_cast<int>(plusarg(argc, argv, "bits", 2000));

  // Locked loops at the three levels of the requirements, windows after the settling time
  std::vector<std::vector<std::vector<int>>> locked;
  for (double ebn0 : {6.2, 10.0, 12.0}) {
    auto windows = run(ebn0, true, passages, bits, 31);
    std::vector<int> all = flatten(windows);
    long bad = std::count_if(all.begin(), all.end(), [](int v) { return v >= kLockThreshold; });
    checker.progress("%.1f dB locked: %zu windows, median %.0f, 90%% %.0f, 99%% %.0f, %.2f%% at or above %d, "
                     "%ld runs of %d bad windows",
                     ebn0, all.size(), percentile(all, 0.5), percentile(all, 0.9), percentile(all, 0.99),
                     all.empty() ? 0.0 : 100.0 * bad / all.size(), kLockThreshold,
                     count_runs(windows, kLockThreshold, kExitHold, false), kExitHold);
    checker.check(all.size() > 1000, "%.1f dB: only %zu locked windows", ebn0, all.size());
    locked.push_back(windows);
  }

  // Noise alone, with the loop free to chase noise crossings as the RTL's loop does
  auto noise = run(0.0, false, passages, bits, 37);
  std::vector<int> noise_all = flatten(noise);
  long good = std::count_if(noise_all.begin(), noise_all.end(), [](int v) { return v < kLockThreshold; });
  checker.progress("noise alone: %zu windows, 1%% %.0f, 10%% %.0f, median %.0f, %.2f%% below %d, %ld runs of %d good "
                   "windows",
                   noise_all.size(), percentile(noise_all, 0.01), percentile(noise_all, 0.1),
                   percentile(noise_all, 0.5), noise_all.empty() ? 0.0 : 100.0 * good / noise_all.size(),
                   kLockThreshold, count_runs(noise, kLockThreshold, kEntryHold, true), kEntryHold);
  checker.check(noise_all.size() > 1000, "noise alone: only %zu windows", noise_all.size());

  // Compare thresholds on the same windows
  for (int threshold : {224, 256, 288, 320}) {
    double worst_locked = 0.0;
    for (const auto& windows : locked) {
      std::vector<int> all = flatten(windows);
      long bad = std::count_if(all.begin(), all.end(), [threshold](int v) { return v >= threshold; });
      worst_locked = std::max(worst_locked, all.empty() ? 1.0 : double(bad) / all.size());
    }
    long noise_good = std::count_if(noise_all.begin(), noise_all.end(), [threshold](int v) { return v < threshold; });
    checker.progress("threshold %d: worst locked level reads bad in %.2f%% of windows (6.2 dB), noise reads good in "
                     "%.2f%%, %ld false entries and %ld false exits (%d and %d windows in a row)",
                     threshold, 100.0 * worst_locked,
                     noise_all.empty() ? 0.0 : 100.0 * noise_good / noise_all.size(),
                     count_runs(noise, threshold, kEntryHold, true),
                     count_runs(locked[0], threshold, kExitHold, false), kEntryHold, kExitHold);
  }
  // Exit on a smoothed quality instead of single windows
  for (int shift : {2, 3}) {
    std::vector<std::vector<int>> noise_smoothed = smooth(noise, shift);
    std::vector<int> noise_flat = flatten(noise_smoothed);
    checker.progress("smoothed over 2^%d windows, noise alone: 0.1%% %.0f, 1%% %.0f, median %.0f", shift,
                     percentile(noise_flat, 0.001), percentile(noise_flat, 0.01), percentile(noise_flat, 0.5));
    const double levels[] = {6.2, 10.0, 12.0};
    for (size_t level = 0; level < locked.size(); ++level) {
      std::vector<int> flat = flatten(smooth(locked[level], shift));
      checker.progress("smoothed over 2^%d windows, %.1f dB locked: median %.0f, 99%% %.0f, 99.9%% %.0f, worst %.0f",
                       shift, levels[level], percentile(flat, 0.5), percentile(flat, 0.99), percentile(flat, 0.999),
                       percentile(flat, 1.0));
    }
  }
  return checker.finish();
}
