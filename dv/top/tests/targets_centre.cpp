// Passage centre target

#include "targets_common.h"

using namespace qf;
using namespace qf::targets;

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

    tb.reset();
    configure_delays(tb, setup);
    int64_t time_lag = time_offset(tb);
    stim::Generator generator(setup);
    attach(tb, generator);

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
  }

  double error = rms(shares);
  double squares = error * error * shares.size();
  tb.checker().progress("centre error RMS %.4f%% of contact over %zu passages (target %.1f%%), sum of squares %.6e",
                        100.0 * error, shares.size(), 100.0 * kCentreRmsShare, squares);
  tb.checker().check(error <= kCentreRmsShare, "centre error RMS %.4f%% above %.1f%%", 100.0 * error,
                     100.0 * kCentreRmsShare);
}
