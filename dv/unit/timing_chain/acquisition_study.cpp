// Acquisition time study

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "carrier_model.h"
#include "frontend_model.h"
#include "stim/stim.h"
#include "tb_check.h"
#include "timing_model.h"

using namespace qf;

namespace {

constexpr int kChannels = 3;
constexpr double kAcquisitionBits = 96.0;
constexpr double kTargetShare = 0.95;
constexpr int kSyncMaxErrors = 2;
constexpr int kCyclesPerAdcSample = 10;
constexpr double kCentreLagTicks = kCyclesPerAdcSample * (kFirTaps - 1) / 2.0;
// Front end and carrier latency, so that a model decision is timed as the hardware's flag
constexpr double kFlagLagTicks = 36.0;
constexpr unsigned kDcShift = 10;
constexpr unsigned kGain = 0x100;
constexpr double kNone = 1e9;

struct ChannelResult {
  double carrier_bit = kNone;
  double timing_bit = kNone;
  double sync_bit = kNone;
  double handover_bit = kNone;
  int handovers = 0;

  double worst() const { return std::max({carrier_bit, timing_bit, sync_bit}); }
  bool in_time() const { return worst() <= kAcquisitionBits; }
  bool locks_in_time() const { return std::max(carrier_bit, timing_bit) <= kAcquisitionBits; }
};

// One channel from ADC codes through the front end, carrier loop and symbol timing models
class ChannelModel {
 public:
  ChannelModel(const TimingModelConfig& timing, double delay_ticks)
      : carrier_(carrier_reset_settings()), timing_(timing), delay_ticks_(delay_ticks) {
    carrier_.reset();
  }

  void adc(const stim::Generator& generator, int code, uint64_t tick, double onset_ns, double period_ns,
           ChannelResult* result) {
    FrontendSample sample;
    if (!frontend_.push(code, kDcShift, kGain, &sample)) return;
    CarrierOutput ref = carrier_.step(Complex(sample.i, sample.q));
    double centre = static_cast<double>(tick) - kCentreLagTicks;
    ModelBit bit;
    bool emitted = timing_.step(ref.derotated.real(), ref.derotated.imag(), 2.0 * 3.14159265358979323846 *
                                ref.reference_cycles, centre, &bit);
    double now = ((static_cast<double>(tick) + kFlagLagTicks) * stim::kTickNs - onset_ns) / period_ns;
    if (ref.lock && result->carrier_bit >= kNone) result->carrier_bit = now;
    if (timing_.lock() && result->timing_bit >= kNone) result->timing_bit = now;
    result->handovers = timing_.handovers();
    if (result->handovers > 0 && result->handover_bit >= kNone) result->handover_bit = now;
    if (!emitted) return;

    // Decode differentially and look for the sync word at the first telegram
    double antenna_ns = (bit.boundary_time - delay_ticks_) * stim::kTickNs;
    long boundary = std::lround((antenna_ns - generator.boundary_ns(0)) / period_ns);
    if (have_level_ && boundary == last_boundary_ + 1) {
      shift_ = (shift_ << 1) | ((bit.level < 0.0) != (last_level_ < 0.0) ? 1u : 0u);
      ++shifted_;
    } else {
      shifted_ = 0;
    }
    if (result->sync_bit >= kNone && shifted_ >= 32 && stim::hamming_distance(shift_, stim::kSyncWord) <= kSyncMaxErrors &&
        !sync_seen_) {
      sync_seen_ = true;
      if (boundary - 31 == stim::kPreambleBits) result->sync_bit = now;
    }
    last_level_ = bit.level;
    last_boundary_ = boundary;
    have_level_ = true;
  }

 private:
  FrontendModel frontend_;
  CarrierModel carrier_;
  TimingModel timing_;
  double delay_ticks_;
  uint32_t shift_ = 0;
  int shifted_ = 0;
  double last_level_ = 0.0;
  long last_boundary_ = -1000;
  bool have_level_ = false;
  bool sync_seen_ = false;
};

// Draw a passage as the top-level acquisition target does, or as the chain testbench does
stim::Setup draw_setup(std::mt19937_64& rng, bool top, double offset_hz, double ebn0_db) {
  stim::Setup setup;
  setup.telegrams.push_back(stim::random_payload(rng));
  setup.carrier_offset_hz = offset_hz;
  if (top) {
    setup.linewidth_hz = 10.0;
    setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
    double sigma_per_amplitude = std::sqrt(16.0 / std::pow(10.0, ebn0_db / 10.0));
    double amplitude = (stim::kAdcMax + 1) / (1.0 + 4.5 * sigma_per_amplitude);
    for (int c = 0; c < kChannels; ++c) {
      setup.channel[c].amplitude = amplitude * (1.0 - 0.1 * c);
      setup.channel[c].delay_ns = 5.0 + 3.0 * c;
      setup.channel[c].dc_offset = 3.0 - 2.0 * c;
    }
  } else {
    double lead_bits = std::uniform_real_distribution<double>(20.0, 60.0)(rng);
    setup.start_ns = 2000.0 * lead_bits + std::uniform_real_distribution<double>(0.0, 125.0)(rng);
    for (int c = 0; c < kChannels; ++c) {
      setup.path[c] = stim::AnalogPath::identity();
      setup.channel[c].amplitude = 700.0;
      setup.channel[c].delay_ns = 57 * stim::kTickNs;
      setup.channel[c].dc_offset = 0.0;
    }
  }
  setup.seed = rng();
  for (int c = 0; c < kChannels; ++c) {
    setup.channel[c].noise = true;
    setup.channel[c].ebn0_db = ebn0_db;
  }
  return setup;
}

std::array<ChannelResult, kChannels> run_passage(const stim::Setup& setup, const TimingModelConfig& config,
                                                 double bits) {
  stim::Generator generator(setup);
  double period_ns = generator.bit_period_ns();
  double onset_ns = generator.field_on_ns();
  std::vector<ChannelModel> channels;
  for (int c = 0; c < kChannels; ++c) {
    double delay_ns = setup.channel[c].delay_ns + setup.path[c].group_delay_ns(stim::kCarrierHz);
    channels.emplace_back(config, delay_ns / stim::kTickNs);
  }
  std::array<ChannelResult, kChannels> results;
  uint64_t end = static_cast<uint64_t>((onset_ns + bits * period_ns) / stim::kTickNs);
  for (uint64_t tick = 3; tick < end; tick += kCyclesPerAdcSample) {
    std::array<int, kChannels> codes = generator.sample(tick);
    for (int c = 0; c < kChannels; ++c) channels[c].adc(generator, codes[c], tick, onset_ns, period_ns, &results[c]);
  }
  return results;
}

double percentile(std::vector<double> values, double share) {
  if (values.empty()) return -1.0;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(share * values.size()));
  return values[std::min(index == 0 ? 0 : index - 1, values.size() - 1)];
}

std::string bits_text(double bits) {
  if (bits >= kNone) return "none";
  char text[32];
  std::snprintf(text, sizeof(text), "%.1f", bits);
  return text;
}

struct Tally {
  std::vector<double> handover;
  std::vector<double> carrier;
  std::vector<double> timing;
  std::vector<double> sync;
  std::vector<double> worst;
  int channels_in_time = 0;
  int channels_locked = 0;
  int passages_in_time = 0;
  int passages = 0;

  void add(const std::array<ChannelResult, kChannels>& results) {
    bool all = true;
    for (const ChannelResult& result : results) {
      handover.push_back(result.handover_bit);
      carrier.push_back(result.carrier_bit);
      timing.push_back(result.timing_bit);
      sync.push_back(result.sync_bit);
      worst.push_back(result.worst());
      channels_in_time += result.in_time();
      channels_locked += result.locks_in_time();
      all = all && result.in_time();
    }
    passages_in_time += all;
    ++passages;
  }

  void report(Checker& checker, const char* label) const {
    for (double share : {0.5, 0.9, 0.95, 0.99}) {
      checker.progress("%s: %.0f%% of channels by bit: handover %s, carrier lock %s, timing lock %s, sync %s, "
                       "all three %s", label, 100.0 * share, bits_text(percentile(handover, share)).c_str(),
                       bits_text(percentile(carrier, share)).c_str(),
                       bits_text(percentile(timing, share)).c_str(), bits_text(percentile(sync, share)).c_str(),
                       bits_text(percentile(worst, share)).c_str());
    }
    double channel_share = static_cast<double>(channels_in_time) / (kChannels * passages);
    checker.progress("%s: %d of %d channels in time (%.2f%%), predicted three-channel share %.1f%%, "
                     "measured %d of %d passages (%.1f%%)",
                     label, channels_in_time, kChannels * passages, 100.0 * channel_share,
                     100.0 * std::pow(channel_share, 3), passages_in_time, passages,
                     100.0 * passages_in_time / std::max(passages, 1));
    checker.progress("%s: %d of %d channels with carrier and timing lock in time (%.2f%%)", label, channels_locked,
                     kChannels * passages, 100.0 * channels_locked / (kChannels * passages));
  }
};

struct Variant {
  const char* name;
  bool reversal;
  bool assist;
};

}  // namespace

int main(int argc, char** argv) {
  Checker checker("timing_acquisition_study");
  int passages = static_cast<int>(plusarg(argc, argv, "passages", 300));
  bool top = plusarg_string(argc, argv, "setup", "top") == "top";
  double ebn0_db = plusarg(argc, argv, "ebn0_centi_db", 1000) / 100.0;
  double bits = static_cast<double>(plusarg(argc, argv, "bits", 160));
  bool trace = plusarg(argc, argv, "trace", 0) != 0;
  bool noise_only = plusarg(argc, argv, "noise_only", 0) != 0;
  bool preamble = plusarg(argc, argv, "preamble", 1) != 0;
  int only = static_cast<int>(plusarg(argc, argv, "only", -1));
  uint64_t seed = static_cast<uint64_t>(plusarg(argc, argv, "seed", 5150));

  TimingModelConfig base;
  base.fir_taps = kFirTaps;
  base.acquire_shift = static_cast<int>(plusarg(argc, argv, "acquire_shift", base.acquire_shift));
  base.acquire_thresh = plusarg(argc, argv, "acquire_thresh_milli", std::lround(base.acquire_thresh * 1000)) / 1000.0;
  checker.progress("%s setup, %.1f dB%s, %d passages of %.0f bits, reversal sum shift %d, threshold %.3f",
                   top ? "top-level" : "chain", ebn0_db, noise_only ? " noise alone" : "", passages, bits,
                   base.acquire_shift, base.acquire_thresh);

  // Run the same passages with each acquisition, a third of them at each offset
  const Variant variants[] = {{"crossing histogram", false, false},
                              {"reversal estimate", true, false},
                              {"reversal estimate, lock assist", true, true}};
  const double offsets[] = {-5000.0, 0.0, 5000.0};
  int chosen = static_cast<int>(plusarg(argc, argv, "variant", -1));
  for (int index = 0; index < 3; ++index) {
    if (chosen >= 0 && index != chosen) continue;
    const Variant& variant = variants[index];
    TimingModelConfig config = base;
    config.reversal_acquire = variant.reversal;
    config.lock_assist = variant.assist;
    std::mt19937_64 rng(seed);
    Tally all;
    std::array<Tally, 3> by_offset;
    int handovers = 0;
    int locks = 0;
    for (int passage = 0; passage < passages; ++passage) {
      int which = passage % 3;
      stim::Setup setup = draw_setup(rng, top, offsets[which], ebn0_db);
      if (only >= 0 && passage != only) continue;
      setup.preamble = preamble;
      if (noise_only) {
        // Keep the noise of the drawn carrier and remove the carrier
        for (auto& channel : setup.channel) {
          channel.ebn0_db -= 60.0;
          channel.amplitude /= 1000.0;
        }
      }
      std::array<ChannelResult, kChannels> results = run_passage(setup, config, bits);
      all.add(results);
      by_offset[which].add(results);
      for (const ChannelResult& result : results) {
        handovers += result.handovers;
        locks += result.timing_bit < kNone;
      }
      bool missed = !(results[0].in_time() && results[1].in_time() && results[2].in_time());
      if (trace || (missed && !noise_only && preamble)) {
        for (int c = 0; c < kChannels; ++c)
          checker.progress("%s: passage %d, %+.0f Hz, channel %d: carrier lock %s, timing lock %s, sync %s, "
                           "%d handovers%s",
                           variant.name, passage, offsets[which], c, bits_text(results[c].carrier_bit).c_str(),
                           bits_text(results[c].timing_bit).c_str(), bits_text(results[c].sync_bit).c_str(),
                           results[c].handovers, results[c].in_time() ? "" : " (late)");
      }
    }

    if (noise_only) {
      checker.progress("%s: noise alone over %d channels of %.0f bits: %d handovers, %d timing locks", variant.name,
                       kChannels * all.passages, bits, handovers, locks);
      checker.check(locks == 0, "%s: timing lock declared %d times on noise alone", variant.name, locks);
      continue;
    }
    if (!preamble) {
      // Entered mid-telegram, the first sync is not on air, so only the locks are judged
      checker.progress("%s: entry mid-telegram, %d of %d channels locked within %.0f bits, timing lock 50%% %s, "
                       "95%% %s bits", variant.name, all.channels_locked, kChannels * all.passages,
                       kAcquisitionBits, bits_text(percentile(all.timing, 0.5)).c_str(),
                       bits_text(percentile(all.timing, 0.95)).c_str());
      checker.check(locks == kChannels * all.passages, "%s: %d of %d channels never locked in %.0f bits",
                    variant.name, kChannels * all.passages - locks, kChannels * all.passages, bits);
      continue;
    }
    for (int which = 0; which < 3; ++which) {
      char label[80];
      std::snprintf(label, sizeof(label), "%s, %+.0f Hz", variant.name, offsets[which]);
      by_offset[which].report(checker, label);
    }
    all.report(checker, variant.name);
    if (variant.assist) {
      double share = static_cast<double>(all.channels_locked) / (kChannels * std::max(all.passages, 1));
      checker.check(share * share * share >= kTargetShare,
                    "%s: three-channel share on locks alone %.1f%%, target %.0f%%", variant.name,
                    100.0 * share * share * share, 100.0 * kTargetShare);
    }
  }
  return checker.finish();
}
