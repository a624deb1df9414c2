// Stamp comparison against displaced strobes

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "targets_common.h"
#include "tests/flow_common.h"
#include "tlm/qf_tlm_monitor.h"

using namespace qf;
using namespace qf::targets;

namespace {

namespace mon = tlm::mon;

// A stamp half a candidate or more from its boundary lies on another candidate. A channel stamp
// may be one tick further off before it counts as displaced, as in the stamp truth tests.
constexpr double kCandidateTicks = 40.0;
constexpr double kFusedLimitTicks = kCandidateTicks / 2;
constexpr double kChannelLimitTicks = kCandidateTicks / 2 + kNoiseFreeTicks;

// Ramps of one channel's carrier end this many bits or more before the sync word
constexpr int kRampGapBits = 2;

// Bits after the first stamp a candidate off beyond which the watch allows no locked stamp a
// candidate off (B of the symbol timing's watch)
constexpr double kWatchBoundBits = 256.0;

struct Ramp {
  int64_t telegram = 0;
  int channel = 0;
  double bits = 0.0;         // duration
  double lead_bits = 0.0;    // from the ramp's middle, where the strobe lies half a sample off, to the sync word
  double degrees = 0.0;
  bool beyond_bound = false;  // the ramp ends more than the watch bound before the sync word
  bool partner = false;       // an earlier ramp of another channel before the same sync word
};

struct Scene {
  const char* name = "";
  double offset_hz = 5000.0;
  bool noise = true;
  int disabled = -1;
  int telegrams = 16;
  bool ramps = true;
  double ramp_share = 0.9;    // even telegrams from the second on that follow a ramp
  double far_share = 0.25;    // ramps that end beyond the watch bound before their sync word
  bool partners = false;      // add an earlier ramp of another channel, for the watch to clear its mark
  bool leak = false;          // reset leak per good telegram; otherwise no leak, so the stamp count can latch
  uint64_t salt = 0;
};

// Outcome of the ramped channel in the record of the sync word after its ramp
enum class Mark { Prelock, Apart, OnCandidate, HeldOff, Absent };

const char* mark_name(Mark mark) {
  switch (mark) {
    case Mark::Prelock: return "not held locked";
    case Mark::Apart: return "apart";
    case Mark::OnCandidate: return "held locked on its candidate";
    case Mark::HeldOff: return "held locked a candidate off";
    case Mark::Absent: return "no stamp";
  }
  return "";
}

struct Tally {
  int records = 0;
  int displaced_records = 0;  // records with a member stamp a candidate off
  int displaced_held = 0;     // of them, records where such a stamp is held locked
  int fused_far_trusted = 0;
  int untrusted = 0;
  int untrusted_held = 0;     // untrusted records with a held locked agreeing member
  unsigned apart_channels = 0;
  std::vector<double> fused_ns;         // every record with a held locked agreeing member
  std::vector<double> fused_trusted_ns;
  std::array<int, 5> marks{};
  std::array<int, 5> partner_marks{};
  std::vector<double> apart_lead_bits;  // lead of every ramp whose channel was apart
  std::vector<double> prelock_lead_bits;
  int beyond_bound = 0;             // ramps that ended more than the watch bound before their sync word
  int beyond_bound_off = 0;         // of them, with the channel locked a candidate off
};

// Monitor's stamp count, kept by the model from the records' masks
class StampLevels {
 public:
  explicit StampLevels(const tlm::MonitorConfig& cfg) { idle_.cfg = cfg; }

  void record(const Record& record, unsigned enabled) {
    tlm::MonitorInputs in = idle_;
    in.chan_enable = static_cast<uint8_t>(enabled);
    tlm::MonitorResult& r = in.result;
    r.valid = true;
    r.accepted = true;
    r.selftest = record.type() == tlm::kRecSelfTest;
    r.eligible = static_cast<uint8_t>(enabled);
    r.joined = static_cast<uint8_t>(record.member() | record.outlier());
    r.member = static_cast<uint8_t>(record.member());
    r.crc_ok = static_cast<uint8_t>(record.crc_ok());
    r.agree = static_cast<uint8_t>(record.agree());
    r.stamp_apart = static_cast<uint8_t>(record.stamp_apart());
    model_.clock(in);
    settle();
  }

  void clear(uint32_t bits) {
    tlm::MonitorInputs in = idle_;
    in.fault_clear = bits;
    model_.clock(in);
    settle();
  }

  uint8_t level(int channel) const { return model_.outputs().level[channel][mon::kCountStamp]; }
  bool fault(int channel) const { return model_.outputs().fault & mon::chan_bit(channel, mon::kStamp); }

 private:
  void settle() {
    for (int i = 0; i < 3; ++i) model_.clock(idle_);
  }

  tlm::MonitorModel model_;
  tlm::MonitorInputs idle_;
};

// Monitor settings: the crc and missing rules off, as in the loss measurement, so that a channel
// that fails a CRC keeps its place in the vote
tlm::MonitorConfig monitor_config(Harness& tb, const Scene& scene) {
  tlm::MonitorConfig cfg;
  cfg.crc_limit = 0;
  cfg.missing_limit = 0;
  // Latch FaultStamp at the first apart stamp in the ramp tests, because a part of 16 telegrams
  // rarely finds one channel apart as often as the reset limit
  cfg.stamp_limit = scene.ramps ? 1 : QF_MON_STAMP_LIMIT_RESET;
  cfg.leak_telegrams = scene.leak ? QF_MON_LEAK_TELEGRAMS_RESET : 0;
  cfg.leak_period = scene.leak ? QF_MON_LEAK_PERIOD_RESET : 0;
  const uint32_t limits = uint32_t(cfg.adc_limit) << QF_MON_LIMIT_ADC_LSB | uint32_t(cfg.lock_limit) << QF_MON_LIMIT_LOCK_LSB;
  Checker& checker = tb.checker();
  checker.check(!tb.apb_write(QF_MON_LIMIT_OFFSET, limits), "MON_LIMIT write refused");
  checker.check(!tb.apb_write(QF_MON_LEAK_OFFSET, uint32_t(cfg.leak_telegrams) << QF_MON_LEAK_TELEGRAMS_LSB |
                                                       uint32_t(cfg.leak_period) << QF_MON_LEAK_PERIOD_LSB),
                "MON_LEAK write refused");
  checker.check(!tb.apb_write(QF_MON_STAMP_OFFSET, uint32_t(cfg.stamp_limit) << QF_MON_STAMP_LIMIT_LSB),
                "MON_STAMP write refused");
  return cfg;
}

// Draw the stimulus and place the ramps of single channels before sync words
stim::Setup draw(const Scene& scene, std::mt19937_64& rng, std::vector<Ramp>& ramps) {
  stim::Setup setup = base_setup(rng, 12.0, scene.offset_hz);
  if (!scene.noise) {
    for (int c = 0; c < kChannels; ++c) {
      setup.channel[c].noise = false;
      setup.channel[c].amplitude = 700.0 + 40.0 * c;
    }
  }
  if (!scene.ramps) return setup;

  stim::Generator timing(setup);
  const double period = timing.bit_period_ns();
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); };
  // Ramp before every other sync word only. A ramp costs its channel the copy that holds it, and
  // that copy must not be missing from the record of the ramp before.
  for (int64_t k = 2; k < scene.telegrams; k += 2) {
    if (uniform(0.0, 1.0) >= scene.ramp_share) continue;
    Ramp ramp;
    ramp.telegram = k;
    do {
      ramp.channel = static_cast<int>(rng() % kChannels);
    } while (ramp.channel == scene.disabled);
    ramp.bits = uniform(16.0, 48.0);
    ramp.beyond_bound = uniform(0.0, 1.0) < scene.far_share;
    ramp.lead_bits = ramp.bits / 2 + (ramp.beyond_bound ? kWatchBoundBits + uniform(8.0, 300.0)
                                                         : kRampGapBits + uniform(0.0, 48.0));
    ramp.degrees = rng() % 2 ? 180.0 : -180.0;
    const double middle = timing.sync_ns(k) - ramp.lead_bits * period;
    setup.channel[ramp.channel].carrier_ramps.push_back(
        {middle - ramp.bits * period / 2, ramp.bits * period, ramp.degrees});
    ramps.push_back(ramp);
    if (!scene.partners || ramp.beyond_bound) continue;

    // Ramp a second channel earlier, so that the watch has likely cleared its mark at the sync word
    Ramp partner;
    partner.telegram = k;
    partner.partner = true;
    do {
      partner.channel = static_cast<int>(rng() % kChannels);
    } while (partner.channel == scene.disabled || partner.channel == ramp.channel);
    partner.bits = uniform(16.0, 48.0);
    partner.lead_bits = partner.bits / 2 + kRampGapBits + uniform(40.0, 90.0);
    partner.degrees = rng() % 2 ? 180.0 : -180.0;
    const double partner_middle = timing.sync_ns(k) - partner.lead_bits * period;
    setup.channel[partner.channel].carrier_ramps.push_back(
        {partner_middle - partner.bits * period / 2, partner.bits * period, partner.degrees});
    ramps.push_back(partner);
  }
  return setup;
}

// Judge one telegram record; returns its telegram index
int64_t score(Harness& tb, const stim::Generator& generator, int64_t time_lag, const Record& record,
              const std::vector<Ramp>& ramps, Tally& tally) {
  Checker& checker = tb.checker();
  int64_t telegram = 0;
  const double fused = stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram) / kTickNs;
  const unsigned member = record.member();
  const unsigned prelock = record.prelock();
  const unsigned held = record.agree() & ~prelock & 7u;
  const unsigned apart = record.stamp_apart();
  const bool untrusted = record.stamp_untrusted();
  ++tally.records;
  tally.apart_channels += flow::popcount(apart);
  tally.untrusted += untrusted ? 1 : 0;
  if (untrusted && held) ++tally.untrusted_held;
  checker.check(record.payload() == generator.payload_of(telegram), "record %u: payload differs from telegram %lld",
                record.sequence(), static_cast<long long>(telegram));

  // Find displaced member stamps
  std::array<double, kChannels> error{};
  unsigned displaced = 0;
  for (int c = 0; c < kChannels; ++c) {
    if (!(member >> c & 1u)) continue;
    error[c] = stamp_error_ns(generator, record.channel_stamp(c), time_lag, nullptr) / kTickNs;
    if (std::abs(error[c]) > kChannelLimitTicks) displaced |= 1u << c;
  }
  if (displaced) ++tally.displaced_records;

  // Expect no stamp a candidate off to be held locked, because the watch clears a displaced strobe's
  // mark within the hold
  if (displaced & ~prelock) ++tally.displaced_held;
  checker.check((displaced & ~prelock) == 0,
                "record %u telegram %lld: stamps %s a candidate off but held locked (prelock %s apart %s, channels "
                "%+.1f/%+.1f/%+.1f ticks)",
                record.sequence(), static_cast<long long>(telegram), flow::mask_text(displaced).c_str(),
                flow::mask_text(prelock).c_str(), flow::mask_text(apart).c_str(), error[0], error[1], error[2]);

  // Expect the fused stamp on its candidate unless the record says it is not trusted
  if (held) {
    tally.fused_ns.push_back(fused * kTickNs);
    if (!untrusted) tally.fused_trusted_ns.push_back(fused * kTickNs);
  }
  const bool far = std::abs(fused) >= kFusedLimitTicks;
  if (far && !untrusted) ++tally.fused_far_trusted;
  checker.check(!far || untrusted,
                "record %u telegram %lld: trusted fused stamp %+.1f ticks from the boundary (agree %s prelock %s "
                "apart %s, channels %+.1f/%+.1f/%+.1f ticks)",
                record.sequence(), static_cast<long long>(telegram), fused, flow::mask_text(record.agree()).c_str(),
                flow::mask_text(prelock).c_str(), flow::mask_text(apart).c_str(), error[0], error[1], error[2]);

  // Classify the ramped channels
  std::string ramp_text;
  for (const Ramp& ramp : ramps) {
    if (ramp.telegram != telegram) continue;
    const int c = ramp.channel;
    Mark mark = Mark::Absent;
    if (member >> c & 1u) {
      if (apart >> c & 1u)
        mark = Mark::Apart;
      else if (prelock >> c & 1u)
        mark = Mark::Prelock;
      else
        mark = (displaced >> c & 1u) ? Mark::HeldOff : Mark::OnCandidate;
    }
    if (ramp.partner) {
      ++tally.partner_marks[static_cast<int>(mark)];
    } else {
      ++tally.marks[static_cast<int>(mark)];
    }

    // Expect the watch to have cleared the mark of a displaced strobe within its bound. A stamp
    // in the apart mask was locked, so an apart stamp a candidate off counts as marked too.
    const bool off = displaced >> c & 1u;
    const bool locked_off = off && (mark == Mark::HeldOff || mark == Mark::Apart);
    if (ramp.beyond_bound) {
      ++tally.beyond_bound;
      tally.beyond_bound_off += locked_off ? 1 : 0;
      checker.check(!locked_off,
                    "record %u telegram %lld: channel %d locked %+.1f ticks off, its ramp ended %.1f bits before the "
                    "sync word, beyond the watch bound of %.0f bits",
                    record.sequence(), static_cast<long long>(telegram), c, error[c], ramp.lead_bits - ramp.bits / 2,
                    kWatchBoundBits);
    }
    char text[160];
    std::snprintf(text, sizeof text, ", ramp of %+.0f degrees over %.1f bits on channel %d, middle %.1f bits before: %s",
                  ramp.degrees, ramp.bits, c, ramp.lead_bits, mark_name(mark));
    ramp_text += text;
    if (ramp.partner) continue;
    if (mark == Mark::Apart && !ramp.beyond_bound) tally.apart_lead_bits.push_back(ramp.lead_bits);
    if (mark == Mark::Prelock && !ramp.beyond_bound) tally.prelock_lead_bits.push_back(ramp.lead_bits);
  }
  checker.progress("record %u telegram %lld: fused %+.1f, channels %+.1f/%+.1f/%+.1f ticks, member %s agree %s prelock "
                   "%s apart %s%s%s",
                   record.sequence(), static_cast<long long>(telegram), fused, error[0], error[1], error[2],
                   flow::mask_text(member).c_str(), flow::mask_text(record.agree()).c_str(),
                   flow::mask_text(prelock).c_str(), flow::mask_text(apart).c_str(), untrusted ? " untrusted" : "",
                   ramp_text.c_str());
  return telegram;
}

// Compare the monitor's stamp levels and FaultStamp bits with the model, and clear a latched bit
void check_monitor(Harness& tb, StampLevels& levels, const Record& record, unsigned enabled) {
  Checker& checker = tb.checker();
  levels.record(record, enabled);
  const uint32_t got = tb.apb_read(QF_MON_STAMP_LEVEL_OFFSET);
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
  uint32_t clear = 0;
  for (int c = 0; c < kChannels; ++c) {
    const unsigned level = got >> (8 * c) & 0xFFu;
    const bool latched = fault & mon::chan_bit(c, mon::kStamp);
    checker.check(level == levels.level(c) && latched == levels.fault(c),
                  "record %u: channel %d stamp level %u FaultStamp %d, expected %u %d", record.sequence(), c, level,
                  latched, levels.level(c), levels.fault(c));
    if (levels.fault(c)) {
      checker.progress("record %u: FaultStamp of channel %d latched, clearing it", record.sequence(), c);
      clear |= mon::chan_bit(c, mon::kStamp);
    }
  }
  if (clear) {
    checker.check(!tb.apb_write(QF_FAULT_OFFSET, clear), "FAULT write refused");
    levels.clear(clear);
  }
}

void run(Harness& tb, const Scene& scene) {
  Checker& checker = tb.checker();
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + 5000 + scene.salt + 100 * static_cast<uint64_t>(tb.args().part));
  std::vector<Ramp> ramps;
  Scene run_scene = scene;
  run_scene.telegrams = static_cast<int>(tb.args().value("telegrams", scene.telegrams));
  const stim::Setup setup = draw(run_scene, rng, ramps);
  const unsigned enabled = scene.disabled < 0 ? 0x7u : 0x7u & ~(1u << scene.disabled);
  checker.progress("%s: %s, offset %+.0f Hz, %d telegrams, channels %s enabled, %zu carrier ramps of one channel, "
                   "monitor %s",
                   scene.name, scene.noise ? "12 dB" : "noise-free", scene.offset_hz, run_scene.telegrams,
                   flow::mask_text(enabled).c_str(), ramps.size(), scene.leak ? "leak per good telegram" : "without leak");

  // Configure the block
  tb.reset();
  const tlm::MonitorConfig cfg = monitor_config(tb, scene);
  if (enabled != 0x7u)
    checker.check(!tb.apb_write(QF_CHAN_ENABLE_OFFSET, enabled << QF_CHAN_ENABLE_MASK_LSB), "CHAN_ENABLE write refused");
  configure_delays(tb, setup);
  const int64_t time_lag = time_offset(tb);
  stim::Generator generator(setup);
  attach(tb, generator);

  // Collect and judge the records
  Tally tally;
  StampLevels levels(cfg);
  flow::Invariants invariants(tb);
  std::map<int64_t, int> seen;
  const uint64_t end = static_cast<uint64_t>((generator.sync_ns(run_scene.telegrams) + 40 * generator.bit_period_ns()) /
                                             kTickNs);
  tb.set_cycle_limit(tb.total_cycles() + end + 100000);
  while (tb.cycle() < end) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    invariants.check(record);
    if (!record.is_telegram()) continue;
    ++seen[score(tb, generator, time_lag, record, ramps, tally)];
    check_monitor(tb, levels, record, enabled);
  }

  // Expect a record of every telegram from the second on, except one that holds a ramp
  int required = 0;
  for (int64_t k = 1; k < run_scene.telegrams; ++k) {
    const bool ramped =
        std::any_of(ramps.begin(), ramps.end(), [&](const Ramp& ramp) { return ramp.telegram == k + 1; });
    if (ramped) continue;
    ++required;
    checker.check(seen.count(k) != 0, "telegram %lld gave no record", static_cast<long long>(k));
  }
  for (const auto& entry : seen)
    checker.check(entry.first >= 0 && entry.first < run_scene.telegrams && entry.second == 1,
                  "telegram %lld gave %d records", static_cast<long long>(entry.first), entry.second);

  // Compare the voter's counts with the records
  const uint32_t counts = tb.apb_read(QF_VOTE_STAMP_COUNT_OFFSET);
  const unsigned apart = flow::field(counts, QF_VOTE_STAMP_COUNT_APART_MASK, QF_VOTE_STAMP_COUNT_APART_LSB);
  const unsigned untrusted = flow::field(counts, QF_VOTE_STAMP_COUNT_UNTRUSTED_MASK, QF_VOTE_STAMP_COUNT_UNTRUSTED_LSB);
  checker.check(invariants.gaps() == 0, "%llu gaps in the record sequence", static_cast<unsigned long long>(invariants.gaps()));
  checker.check(apart == tally.apart_channels && untrusted == unsigned(tally.untrusted),
                "VOTE_STAMP_COUNT apart %u untrusted %u, records give %u %d", apart, untrusted, tally.apart_channels,
                tally.untrusted);

  // Report the loops and the watch
  for (int c = 0; c < kChannels; ++c) {
    const ChannelStatus status = read_status(tb, c);
    const unsigned watch = flow::field(tb.apb_read(QF_ST_COUNT_OFFSET(c)), QF_ST_COUNT_WATCH_MASK, QF_ST_COUNT_WATCH_LSB);
    checker.progress("channel %d: carrier lock losses %u, slips %u, timing lock losses %u, watch withdrawals %u, syncs %u",
                     c, status.carrier_losses, status.slips, status.timing_losses, watch, status.syncs);
  }

  // Report and judge the totals
  auto span = [](std::vector<double> values) {
    if (values.empty()) return std::string("none");
    std::sort(values.begin(), values.end());
    char text[64];
    std::snprintf(text, sizeof text, "%.1f to %.1f bits", values.front(), values.back());
    return std::string(text);
  };
  const double fused_rms = rms(tally.fused_ns);
  const double trusted_rms = rms(tally.fused_trusted_ns);
  checker.progress("%d records (%zu telegrams, %d required), %d with a stamp a candidate off, %d of them held locked; "
                   "%u apart channels, %d untrusted records (%d with a held locked member), %d trusted fused stamps "
                   "%.0f ticks or more off",
                   tally.records, seen.size(), required, tally.displaced_records, tally.displaced_held,
                   tally.apart_channels, tally.untrusted, tally.untrusted_held, tally.fused_far_trusted,
                   kFusedLimitTicks);
  checker.progress("ramped channels: %d not held locked, %d apart, %d held locked on their candidate, %d held locked a "
                   "candidate off, %d without a stamp",
                   tally.marks[0], tally.marks[1], tally.marks[2], tally.marks[3], tally.marks[4]);
  if (scene.partners)
    checker.progress("channels of the earlier ramps: %d not held locked, %d apart, %d held locked on their candidate, "
                     "%d held locked a candidate off, %d without a stamp",
                     tally.partner_marks[0], tally.partner_marks[1], tally.partner_marks[2], tally.partner_marks[3],
                     tally.partner_marks[4]);
  checker.progress("ramp middle before the sync word, within the watch bound: %s for an apart channel, %s for one not "
                   "held locked; %d of %d ramps beyond the bound left the channel locked a candidate off",
                   span(tally.apart_lead_bits).c_str(), span(tally.prelock_lead_bits).c_str(), tally.beyond_bound_off,
                   tally.beyond_bound);
  checker.progress("fused stamp RMS %.2f ns over %zu records, %.2f ns over the %zu trusted ones", fused_rms,
                   tally.fused_ns.size(), trusted_rms, tally.fused_trusted_ns.size());
  checker.check(required > 0 && !tally.fused_trusted_ns.empty(), "no telegram was required or no fused stamp checked");
  checker.check(trusted_rms <= kStampRmsNs, "trusted fused stamp RMS %.2f ns above %.0f ns", trusted_rms, kStampRmsNs);
  if (scene.disabled < 0)
    checker.check(fused_rms <= kStampRmsNs, "fused stamp RMS %.2f ns above %.0f ns", fused_rms, kStampRmsNs);
  if (scene.ramps) checker.check(!ramps.empty(), "no ramp was placed");

  // Expect nothing apart or counted without a displaced strobe, and an untrusted fused stamp only
  // where no member is held locked, as on the first sync word after field onset
  if (!scene.ramps) {
    checker.check(tally.apart_channels == 0 && apart == 0, "%u apart channels in the records, VOTE_STAMP_COUNT apart %u",
                  tally.apart_channels, apart);
    checker.check(tally.untrusted_held == 0, "%d of %d untrusted records have a held locked member",
                  tally.untrusted_held, tally.untrusted);
    const uint32_t level = tb.apb_read(QF_MON_STAMP_LEVEL_OFFSET);
    const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
    checker.check(level == 0 && (fault & 0x808080u) == 0, "MON_STAMP_LEVEL 0x%06X FAULT 0x%08X", level, fault);
  }
}

}  // namespace

// Three channels at 12 dB, ramps of one channel's carrier by half a turn before sync words
QF_TEST(stamp_compare) {
  Scene scene;
  scene.name = "carrier ramps of one channel";
  scene.offset_hz = tb.args().value("offset_hz", 5000);
  scene.salt = scene.offset_hz > 0 ? 0 : 1;
  run(tb, scene);
}

// The same with one channel disabled, so that a displaced stamp faces a single other one
QF_TEST(stamp_compare_masked) {
  Scene scene;
  scene.name = "carrier ramps of one channel, one channel disabled";
  scene.offset_hz = tb.args().value("offset_hz", -5000);
  scene.disabled = static_cast<int>(tb.args().value("disabled", 1));
  scene.salt = 10 + static_cast<uint64_t>(scene.disabled);
  run(tb, scene);
}

// The masked scene with an earlier ramp of the other channel before each sync word that follows a
// ramp, so that the fused stamp often rests on one held stamp or on none
QF_TEST(stamp_compare_pair) {
  Scene scene;
  scene.name = "slow and fast carrier ramps on two channels, one channel disabled";
  scene.offset_hz = tb.args().value("offset_hz", 5000);
  scene.disabled = static_cast<int>(tb.args().value("disabled", 0));
  scene.partners = true;
  scene.far_share = 0.0;
  scene.salt = 30 + static_cast<uint64_t>(scene.disabled);
  run(tb, scene);
}

// Noise-free channels with no ramp: nothing may be apart or counted, at the reset leak
QF_TEST(stamp_compare_clean) {
  Scene scene;
  scene.name = "noise-free, no ramp";
  scene.offset_hz = tb.args().value("offset_hz", 5000);
  scene.noise = false;
  scene.ramps = false;
  scene.leak = true;
  scene.telegrams = 6;
  scene.salt = 20;
  run(tb, scene);
}
