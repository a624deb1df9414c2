// Passage centre target

#include "frontend_fir_coef.h"
#include "targets_common.h"

using namespace qf;
using namespace qf::targets;

namespace {

// Thresholds as multiples of the noise envelope. At 12 dB the noise alone lies above the reset entry
// threshold, so the reset values would open every channel before onset and never close it. Lower
// exit thresholds or longer holds than these leave channels open after the field ends, and a
// narrower gap lets a channel close on the rising ramp.
constexpr double kEntryOverNoise = 2.0;
constexpr double kExitOverNoise = 1.85;
constexpr uint32_t kPassageHold = 10;

// Mean envelope of noise alone: the filter's noise gain on the mixed ADC noise, in squared I/Q LSB
double noise_envelope(const stim::Generator& generator, int channel, double gain) {
  double taps = 0.0;
  for (int32_t half : kFirHalf) taps += 2.0 * std::pow(static_cast<double>(half) / (1 << kFirCoefFrac), 2);
  double sigma = 8.0 * generator.noise_sigma(channel) * gain;
  return sigma * sigma * taps;
}

// Equalize the channel levels by their gains, then set the thresholds and holds for this noise
void configure_passage(Harness& tb, const stim::Generator& generator) {
  double reference = generator.setup().channel[0].amplitude;
  double noise = 0.0;
  for (int c = 0; c < kChannels; ++c) {
    uint32_t gain = static_cast<uint32_t>(std::lround(256.0 * reference / generator.setup().channel[c].amplitude));
    tb.checker().check(!tb.apb_write(QF_CHAN_GAIN_OFFSET(c), gain), "channel %d gain write refused", c);
    noise = std::max(noise, noise_envelope(generator, c, gain / 256.0));
  }
  uint32_t entry = static_cast<uint32_t>(std::lround(kEntryOverNoise * noise));
  uint32_t exit = static_cast<uint32_t>(std::lround(kExitOverNoise * noise));
  tb.checker().progress("noise envelope %.0f, entry threshold %u, exit threshold %u", noise, entry, exit);
  tb.checker().check(!tb.apb_write(QF_PASS_ENTRY_THRESH_OFFSET, entry), "entry threshold write refused");
  tb.checker().check(!tb.apb_write(QF_PASS_EXIT_THRESH_OFFSET, exit), "exit threshold write refused");
  uint32_t hold = (kPassageHold << QF_PASS_HOLD_ENTRY_HOLD_LSB) | (kPassageHold << QF_PASS_HOLD_EXIT_HOLD_LSB);
  tb.checker().check(!tb.apb_write(QF_PASS_HOLD_OFFSET, hold), "passage hold write refused");
}

}  // namespace

// Passage centre within 0.5% of contact duration RMS at 12 dB on the plateau, 4 passages in each of 25 parts
QF_TEST(targets_centre) {
  const int passages = 4;
  const int parts = 25;
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + 400 + tb.args().part);
  std::vector<double> shares;

  for (int i = 0; i < passages; ++i) {
    // Spread the speeds of all parts evenly over 40 to 400 km/h
    int index = tb.args().part + parts * i;
    double speed = 40.0 + 360.0 * (index + std::uniform_real_distribution<double>(0.0, 1.0)(rng)) / (parts * passages);
    double offset = std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    stim::Setup setup = base_setup(rng, 12.0, offset);
    setup.speed_kmh = speed;

    stim::Generator generator(setup);
    attach(tb, generator);
    tb.reset();
    tb.records().clear();
    configure_passage(tb, generator);
    configure_delays(tb, setup);
    int64_t time_lag = time_offset(tb);

    // Run through the passage and collect its records
    uint64_t end = static_cast<uint64_t>((generator.field_off_ns() + 400 * generator.bit_period_ns()) / kTickNs);
    tb.set_cycle_limit(tb.total_cycles() + end + 100000);
    bool entry = false;
    bool exit = false;
    double share = 1.0;
    while (!exit && tb.cycle() < end) {
      Record record;
      if (!tb.wait_record(record, end - tb.cycle())) break;
      if (record.type() == 3) entry = true;
      if (record.type() != 4) continue;
      exit = true;
      bool valid = record.flags() & 1;
      double error = static_cast<double>(static_cast<int64_t>(record.passage_centre()) + time_lag) * kTickNs -
                   generator.centre_ns();
      share = error / generator.contact_ns();
      tb.checker().check(valid, "passage %d: exit record without a valid centre", index);
      if (!valid) share = 1.0;
    }
    tb.checker().check(entry, "passage %d: no entry record", index);
    tb.checker().check(exit, "passage %d: no exit record", index);
    shares.push_back(share);
    tb.checker().progress("passage %d at %.1f km/h: contact %.3f ms, centre error %+.4f%% of contact", index, speed,
                          generator.contact_ns() * 1e-6, 100.0 * share);
    tb.set_adc_source(nullptr);
  }

  double error = rms(shares);
  double squares = error * error * shares.size();
  double sum = 0.0;
  for (double share : shares) sum += share;
  tb.checker().progress("centre error RMS %.4f%% of contact over %zu passages (target %.1f%%), sum of squares %.6e",
                        100.0 * error, shares.size(), 100.0 * kCentreRmsShare, squares);
  tb.checker().progress("centre-sum part=%d passages=%zu sum=%.9e squares=%.9e", tb.args().part, shares.size(), sum,
                        squares);
  tb.checker().check(error <= kCentreRmsShare, "centre error RMS %.4f%% above %.1f%%", 100.0 * error,
                     100.0 * kCentreRmsShare);
}
