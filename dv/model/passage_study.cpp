// Passage centre study

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "frontend_fir_coef.h"
#include "passage_model.h"

namespace {

using qf::kFirCoefFrac;
using qf::kFirHalf;
using qf::kFirTaps;

using Complex = std::complex<double>;

constexpr double kPi = 3.14159265358979323846;
constexpr double kAdcRate = 32.0e6;
constexpr double kBitRate = 500.0e3;
constexpr int kDecimation = 4;
constexpr int kSamplesPerEnvelope = 16;
constexpr int kAdcPerEnvelope = kDecimation * kSamplesPerEnvelope;
constexpr double kEnvelopeNs = 1e9 * kAdcPerEnvelope / kAdcRate;
constexpr int kChannels = 3;
constexpr int kPreambleBits = 56;
constexpr double kContactMetres = 1.0;
constexpr double kTargetShare = 0.005;

// Thresholds as the top-level centre target sets them, in noise envelopes
constexpr double kEntryOverNoise = 2.0;
constexpr double kExitOverNoise = 1.85;
constexpr int kHold = 10;

struct Passage {
  double speed_kmh = 0.0;
  double contact_samples = 0.0;
  double centre_sample = 0.0;
  double noise = 0.0;
  std::vector<std::vector<double>> envelope;
};

std::vector<double> fir_taps() {
  std::vector<double> taps(kFirTaps);
  for (int m = 0; m < kFirTaps / 2; ++m) {
    double value = static_cast<double>(kFirHalf[m]) / (1 << kFirCoefFrac);
    taps[m] = value;
    taps[kFirTaps - 1 - m] = value;
  }
  return taps;
}

// Amplitude factor of the field at distance x from the transponder centre
double profile(double x) {
  double distance = std::abs(x);
  if (distance > 0.5) return 0.0;
  if (distance <= 0.25) return 1.0;
  return 1.0 - 0.75 * (distance - 0.25) / 0.25;
}

// Envelope samples of one passage on three channels, in squared I/Q LSB at the channel output
Passage make_passage(std::mt19937_64& rng, double speed_kmh, double offset_hz, double ebn0_db,
                     const std::vector<double>& taps) {
  Passage passage;
  passage.speed_kmh = speed_kmh;
  double contact_ns = kContactMetres / (speed_kmh / 3.6) * 1e9;
  double lead_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
  double tail_ns = 400.0 * 1e9 / kBitRate;
  double span_ns = lead_ns + contact_ns + tail_ns;
  int envelopes = static_cast<int>(span_ns / kEnvelopeNs);
  int samples = envelopes * kAdcPerEnvelope + kFirTaps;

  // Output sample d takes inputs 4d to 4d + 75, so its delay centre is input 4d + 37.5
  double centre_ns = lead_ns + contact_ns / 2.0;
  double first_centre = (kFirTaps - 1) / 2.0 + kDecimation * (kSamplesPerEnvelope - 1) / 2.0;
  passage.contact_samples = contact_ns / kEnvelopeNs;
  passage.centre_sample = (centre_ns * kAdcRate * 1e-9 - first_centre) / kAdcPerEnvelope;

  double amplitude = 600.0;
  double sigma = std::sqrt(amplitude * amplitude / 2.0 * 32.0 / std::pow(10.0, ebn0_db / 10.0));
  double gain2 = 0.0;
  for (double t : taps) gain2 += t * t;
  passage.noise = 64.0 * sigma * sigma * gain2;

  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  int bits = static_cast<int>(span_ns * 1e-9 * kBitRate) + 2;
  std::vector<int> sign(bits);
  int level = 1;
  for (int b = 0; b < bits; ++b) {
    bool one = b < kPreambleBits || uniform(rng) < 0.5;
    if (one) level = -level;
    sign[b] = level;
  }

  passage.envelope.assign(kChannels, std::vector<double>(envelopes, 0.0));
  std::vector<Complex> input(samples);
  for (int c = 0; c < kChannels; ++c) {
    double phase = 2.0 * kPi * uniform(rng);
    for (int n = 0; n < samples; ++n) {
      double t_ns = n * 1e9 / kAdcRate;
      Complex value = 0.0;
      if (t_ns >= lead_ns && t_ns < lead_ns + contact_ns) {
        double x = -0.5 + (t_ns - lead_ns) / contact_ns;
        int bit = static_cast<int>((t_ns - lead_ns) * 1e-9 * kBitRate);
        double theta = phase + 2.0 * kPi * offset_hz * t_ns * 1e-9;
        value = 0.5 * amplitude * profile(x) * sign[bit] * std::polar(1.0, theta);
      }
      value += sigma * normal(rng) * std::polar(1.0, -kPi * n / 4.0);
      input[n] = value;
    }
    for (int e = 0; e < envelopes; ++e) {
      double sum = 0.0;
      for (int s = 0; s < kSamplesPerEnvelope; ++s) {
        int base = (e * kSamplesPerEnvelope + s) * kDecimation;
        Complex y = 0.0;
        for (int m = 0; m < kFirTaps; ++m) y += taps[m] * input[base + m];
        sum += std::norm(8.0 * y);
      }
      passage.envelope[c][e] = sum / kSamplesPerEnvelope;
    }
  }
  return passage;
}

// One way to form a channel's centre from its envelope
struct Method {
  std::string name;
  bool symmetric = false;     // tentative sums from the first sample above the weight level
  int smooth = 1;             // boxcar length on the envelope, delay taken out of the centre
  double floor_share = 0.0;   // share of the noise floor taken from the weight level
  bool signed_weight = false; // keep negative weights inside the window
  int hold = kHold;           // entry and exit holds in envelope samples
  bool unit_model = false;    // run the unit's reference model instead
};

// Centre in envelope samples, or NaN when the channel never completes a profile
double channel_centre(const std::vector<double>& raw, double noise, const Method& method) {
  double entry = kEntryOverNoise * noise;
  double exit = kExitOverNoise * noise;
  double weight_level = exit - method.floor_share * noise;

  std::vector<double> envelope(raw.size(), 0.0);
  double running = 0.0;
  for (size_t k = 0; k < raw.size(); ++k) {
    running += raw[k];
    if (k >= static_cast<size_t>(method.smooth)) running -= raw[k - method.smooth];
    envelope[k] = running / method.smooth;
  }
  double delay = (method.smooth - 1) / 2.0;

  bool open = false;
  int entry_run = 0;
  int exit_run = 0;
  int quiet_run = method.hold;
  double weight_sum = 0.0;
  double moment_sum = 0.0;
  for (size_t k = 0; k < envelope.size(); ++k) {
    double value = envelope[k];
    bool above_entry = value > entry;
    bool below_exit = value < exit;
    double weight = value - weight_level;
    if (!method.signed_weight) weight = std::max(weight, 0.0);

    if (!open) {
      if (method.symmetric) {
        // Restart the tentative sums after a quiet run as long as the exit hold
        quiet_run = below_exit ? quiet_run + 1 : 0;
        if (quiet_run >= method.hold) {
          entry_run = 0;
          weight_sum = 0.0;
          moment_sum = 0.0;
          continue;
        }
        weight_sum += weight;
        moment_sum += weight * k;
      } else {
        if (!above_entry) {
          entry_run = 0;
          continue;
        }
        if (entry_run == 0) {
          weight_sum = 0.0;
          moment_sum = 0.0;
        }
        weight_sum += weight;
        moment_sum += weight * k;
      }
      entry_run = above_entry ? entry_run + 1 : 0;
      if (entry_run >= method.hold) {
        open = true;
        exit_run = 0;
      }
      continue;
    }

    exit_run = below_exit ? exit_run + 1 : 0;
    weight_sum += weight;
    moment_sum += weight * k;
    if (exit_run >= method.hold) {
      if (weight_sum <= 0.0) return std::nan("");
      return moment_sum / weight_sum - delay;
    }
  }
  return std::nan("");
}

// Centre from the unit's reference model on the envelope rounded down to whole LSB
double model_centre(const std::vector<double>& raw, double noise) {
  qf::passage::Config config;
  config.entry_thresh = static_cast<uint32_t>(std::lround(kEntryOverNoise * noise));
  config.exit_thresh = static_cast<uint32_t>(std::lround(kExitOverNoise * noise));
  config.entry_hold = kHold;
  config.exit_hold = kHold;
  config.stopped_limit = qf::passage::kIndexLimit;
  qf::passage::Channel channel(config);
  for (size_t k = 0; k < raw.size(); ++k) {
    qf::passage::Event event;
    uint64_t stamp = static_cast<uint64_t>(k) * 640;
    if (!channel.sample(static_cast<uint32_t>(raw[k]), stamp, event)) continue;
    if (event.kind != qf::passage::kExit) continue;
    if (!event.centre_valid) return std::nan("");
    return (static_cast<double>(event.stamp) - event.centre_before) / qf::passage::kTicksPerEnvelope;
  }
  return std::nan("");
}

// Median of three, mean of two, or the one value
double fuse(std::vector<double> values) {
  if (values.empty()) return std::nan("");
  std::sort(values.begin(), values.end());
  if (values.size() == 2) return (values[0] + values[1]) / 2.0;
  return values[values.size() / 2];
}

struct Result {
  double rms = 0.0;
  double mean = 0.0;
  double worst = 0.0;
  int missing = 0;
};

Result evaluate(const std::vector<Passage>& passages, const Method& method) {
  Result result;
  double squares = 0.0;
  double sum = 0.0;
  for (const auto& passage : passages) {
    std::vector<double> centres;
    for (int c = 0; c < kChannels; ++c) {
      double centre = method.unit_model ? model_centre(passage.envelope[c], passage.noise)
                                        : channel_centre(passage.envelope[c], passage.noise, method);
      if (!std::isnan(centre)) centres.push_back(centre);
    }
    double share = 1.0;
    if (centres.empty()) {
      ++result.missing;
    } else {
      share = (fuse(centres) - passage.centre_sample) / passage.contact_samples;
    }
    squares += share * share;
    sum += share;
    result.worst = std::max(result.worst, std::abs(share));
  }
  result.rms = std::sqrt(squares / passages.size());
  result.mean = sum / passages.size();
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  int count = argc > 1 ? std::atoi(argv[1]) : 100;
  double ebn0_db = argc > 2 ? std::atof(argv[2]) : 12.0;
  std::vector<double> taps = fir_taps();
  std::mt19937_64 rng(400);

  // Build the passages once, speeds spread evenly over 40 to 400 km/h
  std::vector<Passage> passages;
  for (int i = 0; i < count; ++i) {
    double speed = 40.0 + 360.0 * (i + std::uniform_real_distribution<double>(0.0, 1.0)(rng)) / count;
    double offset = std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    passages.push_back(make_passage(rng, speed, offset, ebn0_db, taps));
    if ((i + 1) % 10 == 0) std::printf("passage-study: %d of %d passages built\n", i + 1, count);
    std::fflush(stdout);
  }

  double plateau = 0.0;
  for (const auto& passage : passages) {
    const auto& envelope = passage.envelope[0];
    int centre = static_cast<int>(passage.centre_sample);
    int half = static_cast<int>(passage.contact_samples / 8);
    double sum = 0.0;
    for (int k = centre - half; k < centre + half; ++k) sum += envelope[k];
    plateau += sum / (2 * half) / passage.noise - 1.0;
  }
  std::printf("passage-study: plateau signal %.2f noise envelopes at %.1f dB\n", plateau / passages.size(), ebn0_db);

  std::vector<Method> methods = {
      {"entry-run start, exit level", false, 1, 0.0, false},
      {"symmetric, exit level", true, 1, 0.0, false},
      {"symmetric, signed weights", true, 1, 0.0, true},
      {"symmetric, level minus floor", true, 1, 1.0, false},
      {"symmetric, smooth 4", true, 4, 0.0, false},
      {"symmetric, smooth 16", true, 16, 0.0, false},
      {"symmetric, smooth 4, hold 14", true, 4, 0.0, false, kHold + 4},
      {"symmetric, smooth 16, hold 26", true, 16, 0.0, false, kHold + 16},
      {"symmetric, smooth 64, hold 74", true, 64, 0.0, false, kHold + 64},
      {"unit reference model", true, 1, 0.0, false, kHold, true},
  };
  // The unit's reference model follows the channel bit for bit up to the centre's last step
  const size_t present = methods.size() - 1;
  Result chosen;
  std::printf("passage-study: %-32s %9s %9s %9s %s\n", "method", "rms %", "mean %", "worst %", "missing");
  for (size_t m = 0; m < methods.size(); ++m) {
    Result result = evaluate(passages, methods[m]);
    if (m == present) chosen = result;
    std::printf("passage-study: %-32s %9.4f %+9.4f %9.4f %d%s\n", methods[m].name.c_str(), 100.0 * result.rms,
                100.0 * result.mean, 100.0 * result.worst, result.missing,
                result.rms <= kTargetShare ? "" : "  above target");
  }

  // Judge the implemented rule against the target
  bool met = chosen.rms <= kTargetShare && chosen.missing == 0;
  std::printf("passage-study: %s %.4f%% RMS over %d passages against %.1f%%, %s\n", methods[present].name.c_str(),
              100.0 * chosen.rms, count, 100.0 * kTargetShare, met ? "met" : "missed");
  std::printf("passage-study: %d passed, %d failed\n", met ? 1 : 0, met ? 0 : 1);
  return met ? 0 : 1;
}
