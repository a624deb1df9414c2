// Record stamps against the true sync boundaries

#include <cstdio>
#include <map>
#include <string>

#include "selftest_common.h"
#include "targets_common.h"
#include "tlm/qf_tlm_record.h"

using namespace qf;
using namespace qf::targets;

namespace {

// A held locked stamp, one outside the prelock mask, and a trusted fused stamp must lie on their true
// candidate: within half a candidate of the boundary, plus the one tick that a noise-free stamp may
// be off
constexpr double kCandidateTicks = 40.0;
constexpr double kLimitTicks = kCandidateTicks / 2 + kNoiseFreeTicks;

// Earliest confirmed candidate after field onset with the reset values, in bits: a quality window
// after the handover, the gear hold and a confirmation window. A sync word that starts earlier,
// like the first one after the preamble, can never carry a locked stamp.
constexpr int kFirstLockableBit = 16 + 16 + 32;

struct Scene {
  const char* name = "";
  double offset_hz = 5000.0;
  double ebn0_db = 12.0;
  int noisy = -1;                 // the only noisy channel, or -1 for all three
  int disabled = -1;
  int telegrams = 6;
  std::vector<int> ramp_before;   // telegrams whose sync word follows a carrier phase ramp
  double ramp_sign = 1.0;         // of the first ramp, the next ones alternate
  int onset_telegram = 0;         // field onset this many bits before that telegram's sync word,
  int onset_lead_bits = 0;        // or at the preamble when the telegram is 0
  int onset_step_bits = 0;        // lead added per passage
  bool random_lead = false;       // lead drawn over a whole telegram instead
  int passages = 1;
  bool check_word1 = false;       // compare the W1 prelock bits with the header
  uint64_t salt = 0;
};

constexpr int kRampLeadBits = 48;
constexpr double kRampDegrees = 135.0;

struct Tally {
  int records = 0;
  int channel_checked = 0;
  int channel_prelock = 0;
  int fused_checked = 0;
  int untrusted = 0;
  int channel_wrong = 0;
  int fused_wrong = 0;
  double worst_ticks = 0.0;
  std::vector<double> fused_ns;
};

// Drop the vote limits on CRC failures and missing copies, as the loss measurement does, so that a
// channel that fails its CRC keeps its stamp in the records
void open_monitor_limits(Harness& tb) {
  uint32_t limits = (QF_MON_LIMIT_ADC_RESET << QF_MON_LIMIT_ADC_LSB) | (QF_MON_LIMIT_LOCK_RESET << QF_MON_LIMIT_LOCK_LSB);
  tb.checker().check(!tb.apb_write(QF_MON_LIMIT_OFFSET, limits), "monitor limit write refused");
}

// Judge one telegram record against the stimulus and return its telegram
int64_t score(Harness& tb, const stim::Generator& generator, int64_t time_lag, const Record& record, unsigned enabled,
              bool check_word1, Tally& tally) {
  Checker& checker = tb.checker();
  int64_t telegram = 0;
  const double fused = stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram) / kTickNs;
  const unsigned member = record.member();
  const unsigned joined = member | record.outlier();
  const unsigned prelock = record.prelock();
  const unsigned channel_prelock = static_cast<unsigned>(record.words.at(1) >> 8) & 0x7;
  ++tally.records;

  // Check content and masks
  checker.check(record.type() == 1, "record %u: type %u", record.sequence(), record.type());
  checker.check(record.payload() == generator.payload_of(telegram), "record %u: payload differs from telegram %lld",
                record.sequence(), static_cast<long long>(telegram));
  checker.check((joined & ~enabled) == 0, "record %u: disabled channel joined (member %u outlier %u)",
                record.sequence(), member, record.outlier());
  if (check_word1) {
    checker.check((channel_prelock & ~joined) == 0, "record %u: W1 prelock bits %u outside the joined channels %u",
                  record.sequence(), channel_prelock, joined);
    checker.check(prelock == (channel_prelock & member),
                  "record %u: header prelock %u, W1 bits 10:8 give %u for members %u (W1 bits 31:0 0x%08X)",
                  record.sequence(), prelock, channel_prelock & member, member,
                  static_cast<unsigned>(record.words.at(1) & 0xFFFFFFFFu));
  }
  std::array<uint64_t, kChannels> stamps{};
  for (int c = 0; c < kChannels; ++c) {
    stamps[c] = record.channel_stamp(c);
    if (!(joined >> c & 1u))
      checker.check(stamps[c] == 0, "record %u: channel %d did not join but has a stamp", record.sequence(), c);
  }
  // Fuse the held locked agreeing stamps that are not apart, and trust the result, when there is one
  const unsigned apart = record.stamp_apart();
  const bool trusted = !record.stamp_untrusted();
  const unsigned kept = record.agree() & ~prelock & ~apart & 0x7u;
  checker.check(record.fused_stamp() == tlm::fuse_telegram(stamps, static_cast<uint8_t>(record.agree()),
                                                            static_cast<uint8_t>(prelock), static_cast<uint8_t>(apart)),
                "record %u: fused stamp %llu is not the centre of the held locked agreeing stamps kept (agree %u "
                "prelock %u apart %u)",
                record.sequence(), static_cast<unsigned long long>(record.fused_stamp()), record.agree(), prelock,
                apart);
  checker.check(trusted == (kept != 0), "record %u: untrusted flag %d with held locked members %u kept",
                record.sequence(), record.stamp_untrusted(), kept);

  // Expect no locked stamp, so no trusted fused stamp, on a sync word that starts too soon after onset
  const double onset_bits = (generator.sync_ns(telegram) - generator.field_on_ns()) / generator.bit_period_ns();
  if (onset_bits < kFirstLockableBit) {
    checker.check(prelock == member && apart == 0 && !trusted,
                  "record %u: sync %.0f bits after field onset, but header prelock %u for members %u, apart %u, "
                  "untrusted %d",
                  record.sequence(), onset_bits, prelock, member, apart, record.stamp_untrusted());
    if (check_word1)
      checker.check(channel_prelock == joined,
                    "record %u: sync %.0f bits after field onset, but W1 prelock bits %u for joined channels %u",
                    record.sequence(), onset_bits, channel_prelock, joined);
  }

  // Check every member stamp outside the header's prelock mask. An outlier's stamp is left out of
  // the vote and only reported.
  std::array<double, kChannels> error{};
  for (int c = 0; c < kChannels; ++c) {
    if (!(joined >> c & 1u)) continue;
    error[c] = stamp_error_ns(generator, record.channel_stamp(c), time_lag, nullptr) / kTickNs;
    if (!(member >> c & 1u)) continue;
    if (prelock >> c & 1u) {
      ++tally.channel_prelock;
      continue;
    }
    ++tally.channel_checked;
    tally.worst_ticks = std::max(tally.worst_ticks, std::abs(error[c]));
    if (std::abs(error[c]) > kLimitTicks) ++tally.channel_wrong;
    checker.check(std::abs(error[c]) <= kLimitTicks,
                  "record %u telegram %lld channel %d: held locked stamp %+.1f ticks from the boundary (prelock %u)",
                  record.sequence(), static_cast<long long>(telegram), c, error[c], prelock);
  }

  // Check the fused stamp when the record trusts it
  if (trusted) {
    ++tally.fused_checked;
    tally.fused_ns.push_back(fused * kTickNs);
    tally.worst_ticks = std::max(tally.worst_ticks, std::abs(fused));
    if (std::abs(fused) > kLimitTicks) ++tally.fused_wrong;
    checker.check(std::abs(fused) <= kLimitTicks,
                  "record %u telegram %lld: trusted fused stamp %+.1f ticks from the boundary (agree %u prelock %u "
                  "apart %u)",
                  record.sequence(), static_cast<long long>(telegram), fused, record.agree(), prelock, apart);
  } else {
    ++tally.untrusted;
  }
  checker.progress("record %u telegram %lld: fused %+.1f%s, channels %+.1f/%+.1f/%+.1f ticks, member %u agree %u "
                   "crc_ok %u outlier %u prelock %u apart %u (W1 %u)",
                   record.sequence(), static_cast<long long>(telegram), fused, trusted ? "" : " (untrusted, unchecked)",
                   error[0], error[1], error[2], member, record.agree(), record.crc_ok(), record.outlier(), prelock,
                   apart, channel_prelock);
  return telegram;
}

struct Counts {
  size_t required = 0;
  int present = 0;
};

// Draw one passage's stimulus and its onset lead in bits
stim::Setup draw_passage(const Scene& scene, int passage, std::mt19937_64& rng, int& lead) {
  stim::Setup setup = base_setup(rng, scene.ebn0_db, scene.offset_hz);
  if (scene.noisy >= 0) {
    for (int c = 0; c < kChannels; ++c)
      if (c != scene.noisy) setup.channel[c].noise = false;
    // Keep the noisy channel out of clipping, as in the loss measurement
    setup.channel[scene.noisy].amplitude = 250.0;
  }
  lead = scene.onset_lead_bits + passage * scene.onset_step_bits;
  if (scene.random_lead) lead = static_cast<int>(rng() % stim::kTelegramBits);
  if (scene.onset_telegram > 0) {
    // Start the transponder early, so that the field comes on soon after reset
    stim::Generator timing(setup);
    const double onset = setup.start_ns;
    setup.start_ns = onset + lead * timing.bit_period_ns() - (timing.sync_ns(scene.onset_telegram) - setup.start_ns);
    setup.field_on_ns = onset;
  }
  {
    stim::Generator timing(setup);
    const double period = timing.bit_period_ns();
    double sign = scene.ramp_sign;
    for (int k : scene.ramp_before) {
      setup.phase_ramps.push_back({timing.sync_ns(k) - kRampLeadBits * period, period, sign * kRampDegrees});
      sign = -sign;
    }
  }
  return setup;
}

void run_passage(Harness& tb, const Scene& scene, int passage, const stim::Setup& setup, int lead, Tally& tally,
                 Counts& counts) {
  Checker& checker = tb.checker();
  const unsigned enabled = scene.disabled < 0 ? 0x7u : 0x7u & ~(1u << scene.disabled);
  const int telegrams = static_cast<int>(tb.args().value("telegrams", scene.telegrams));
  checker.progress("%s, passage %d: %.1f dB%s, offset %+.0f Hz, phase noise %.0f Hz, %d telegrams, channels %u "
                   "enabled, %zu phase ramps of %.0f degrees, field onset %d bits before sync %d",
                   scene.name, passage, scene.ebn0_db,
                   scene.noisy >= 0 ? (" on channel " + std::to_string(scene.noisy) + " alone").c_str() : "",
                   scene.offset_hz, setup.linewidth_hz, telegrams, enabled, setup.phase_ramps.size(), kRampDegrees,
                   scene.onset_telegram > 0 ? lead : stim::kPreambleBits, scene.onset_telegram);

  // Configure the block
  tb.reset();
  open_monitor_limits(tb);
  if (enabled != 0x7u)
    checker.check(!tb.apb_write(QF_CHAN_ENABLE_OFFSET, enabled << QF_CHAN_ENABLE_MASK_LSB), "CHAN_ENABLE write refused");
  configure_delays(tb, setup);
  const unsigned applied = (tb.apb_read(QF_CHAN_ENABLE_OFFSET) & QF_CHAN_ENABLE_MASK_MASK) >> QF_CHAN_ENABLE_MASK_LSB;
  checker.check(applied == enabled, "CHAN_ENABLE reads %u, expected %u", applied, enabled);
  int64_t time_lag = time_offset(tb);
  stim::Generator generator(setup);
  attach(tb, generator);

  // Collect the records
  std::map<int64_t, int> seen;
  const uint64_t end = static_cast<uint64_t>((generator.sync_ns(telegrams) + 40 * generator.bit_period_ns()) / kTickNs);
  tb.set_cycle_limit(tb.total_cycles() + end + 100000);
  while (tb.cycle() < end) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    if (record.is_telegram()) ++seen[score(tb, generator, time_lag, record, enabled, scene.check_word1, tally)];
  }

  // List the telegrams that must have given a record. Those within a telegram of field onset are
  // left to acquisition, and a telegram that holds a ramp carries its slip's bit error.
  for (int k = 0; k < telegrams; ++k) {
    if (generator.sync_ns(k) - generator.field_on_ns() < stim::kTelegramBits * generator.bit_period_ns()) continue;
    bool ramped = false;
    for (const auto& ramp : setup.phase_ramps)
      ramped = ramped || (ramp.start_ns + ramp.duration_ns >= generator.sync_ns(k) - 2 * generator.bit_period_ns() &&
                          ramp.start_ns <= generator.sync_ns(k + 1));
    if (ramped) continue;
    ++counts.required;
    counts.present += seen.count(k) != 0;
    checker.check(seen.count(k) != 0, "passage %d: telegram %d gave no record", passage, k);
  }
  for (const auto& entry : seen) {
    checker.check(entry.first >= 0 && entry.first < telegrams, "passage %d: record for telegram %lld, never sent",
                  passage, static_cast<long long>(entry.first));
    checker.check(entry.second == 1, "passage %d: telegram %lld gave %d records", passage,
                  static_cast<long long>(entry.first), entry.second);
  }

  // Report the loops
  for (int c = 0; c < kChannels; ++c) {
    ChannelStatus status = read_status(tb, c);
    checker.progress("passage %d channel %d: carrier lock losses %u, slips %u, timing lock losses %u, syncs %u", passage,
                     c, status.carrier_losses, status.slips, status.timing_losses, status.syncs);
  }
}

void run(Harness& tb, const Scene& scene) {
  Checker& checker = tb.checker();
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + 3000 + scene.salt);
  const int passages = static_cast<int>(tb.args().value("passages", scene.passages));
  const int first = static_cast<int>(tb.args().value("first_passage", 0));
  Tally tally;
  Counts counts;

  // Draw the passages before the first one run too, so that each passage keeps its stimulus
  for (int passage = 0; passage < passages; ++passage) {
    int lead = 0;
    const stim::Setup setup = draw_passage(scene, passage, rng, lead);
    if (passage >= first) run_passage(tb, scene, passage, setup, lead, tally, counts);
  }

  // Report and judge the totals
  const double fused_rms = rms(tally.fused_ns);
  checker.progress("%d passages, %d records (%d of %zu required telegrams), %d held locked channel stamps checked, "
                   "%d not held locked, %d trusted fused stamps checked, %d untrusted",
                   passages - first, tally.records, counts.present, counts.required, tally.channel_checked,
                   tally.channel_prelock, tally.fused_checked, tally.untrusted);
  checker.progress("stamps beyond %.0f ticks: %d channel, %d fused; worst %.1f ticks; fused RMS %.2f ns", kLimitTicks,
                   tally.channel_wrong, tally.fused_wrong, tally.worst_ticks, fused_rms);
  checker.check(counts.required > 0, "no telegram was required to give a record");
  checker.check(tally.fused_checked > 0, "no trusted fused stamp");
  checker.check(fused_rms <= kStampRmsNs, "fused stamp error RMS %.2f ns above %.0f ns", fused_rms, kStampRmsNs);
}

}  // namespace

// Three channels at 12 dB with phase noise
QF_TEST(stamp_truth) {
  Scene scene;
  scene.name = "three channels";
  scene.offset_hz = tb.args().value("offset_hz", 5000);
  scene.telegrams = 3;
  scene.salt = scene.offset_hz > 0 ? 0 : 1;
  run(tb, scene);
}

// One channel disabled, so the fused stamp is the mean of two
QF_TEST(stamp_truth_masked) {
  Scene scene;
  scene.name = "one channel disabled";
  scene.offset_hz = tb.args().value("offset_hz", -5000);
  scene.telegrams = 3;
  scene.disabled = static_cast<int>(tb.args().value("disabled", 1));
  scene.salt = 10 + scene.disabled;
  run(tb, scene);
}

// One channel at the implementation-loss level, the other two clean so that they carry the vote.
// Each passage starts at a random point of a telegram, so that the first sync word falls anywhere
// in the time after the strobe is slaved.
QF_TEST(stamp_truth_weak) {
  Scene scene;
  scene.name = "weak channel";
  const int part = tb.args().part;
  scene.offset_hz = tb.args().value("offset_hz", (part / kChannels) % 2 ? -5000 : 5000);
  scene.ebn0_db = debpsk_ebn0_db(kLossTargetPb) + kLossMarginDb;
  scene.noisy = static_cast<int>(tb.args().value("noisy", part % kChannels));
  scene.salt = 20 + 2 * scene.noisy + (scene.offset_hz > 0 ? 0 : 1) + 100 * part;
  scene.telegrams = 3;
  scene.onset_telegram = 1;
  scene.random_lead = true;
  scene.passages = 2;
  run(tb, scene);
}

// Fast carrier phase ramps of 135 degrees, which the carrier loop follows by slipping to the
// nearer of its two points. The bit boundaries move with the carrier, so the stamps must too. A
// ramp common to all channels may leave no stamp of the next sync word held, so a third telegram
// gives a trusted fused stamp after it.
QF_TEST(stamp_truth_ramp) {
  Scene scene;
  scene.name = "carrier phase ramps";
  scene.offset_hz = tb.args().value("offset_hz", 5000);
  scene.telegrams = 3;
  scene.ramp_before = {1};
  scene.ramp_sign = tb.args().value("ramp_sign", 1) < 0 ? -1.0 : 1.0;
  scene.salt = scene.ramp_sign > 0 ? 40 : 41;
  run(tb, scene);
}

// Field onset shortly before a sync word in mid-telegram, so that sync cannot carry a locked stamp
QF_TEST(stamp_truth_onset) {
  Scene scene;
  scene.name = "onset before a sync word";
  scene.offset_hz = tb.args().value("offset_hz", -5000);
  scene.telegrams = 3;
  scene.onset_telegram = 1;
  scene.onset_lead_bits = static_cast<int>(tb.args().value("lead_bits", 40));
  scene.onset_step_bits = 16;
  scene.passages = 2;
  scene.salt = 50;
  run(tb, scene);
}

// The same onset, with the prelock bits of W1 compared with the header
QF_TEST(stamp_truth_word1) {
  Scene scene;
  scene.name = "W1 prelock bits";
  scene.offset_hz = tb.args().value("offset_hz", 5000);
  scene.telegrams = 3;
  scene.onset_telegram = 1;
  scene.onset_lead_bits = static_cast<int>(tb.args().value("lead_bits", 48));
  scene.check_word1 = true;
  scene.salt = 60;
  run(tb, scene);
}

// A transponder arrives while a self-test sends, half a copy in. The abort restarts the channels,
// which releases a strobe slaved to the injected carrier, so the first sync word after onset must
// be in the prelock mask and every later held locked stamp on the transponder's own boundaries.
QF_TEST(stamp_truth_selftest) {
  Checker& checker = tb.checker();
  const int telegrams = 2;
  tb.set_cycle_limit(12'000'000);
  tb.set_coupler(selftest::coupler_setup(tb.args().seed + 37));
  std::mt19937_64 rng(tb.args().seed * 1000 + 3070);
  stim::Setup setup = base_setup(rng, 12.0, tb.args().value("offset_hz", 5000));
  for (int c = 0; c < kChannels; ++c) {
    setup.channel[c].noise = false;
    setup.channel[c].amplitude = 700.0 + 40.0 * c;
  }

  // Configure the injector and the delays, then send a self-test
  tb.reset();
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  selftest::configure(tb, config);
  configure_delays(tb, setup);
  const int64_t time_lag = time_offset(tb);
  selftest::request(tb);
  checker.check(selftest::wait_send(tb, 400000, "waiting for the quiet time"), "no self-test sent");

  // Start the transponder's preamble half a copy into the self-test
  const uint64_t send_start = tb.coupler().stats().first_enabled;
  setup.start_ns = (double(send_start) + double(tlm::dac_bit_start(stim::kPreambleBits + 512, config)) + 0.37) * kTickNs;
  stim::Generator generator(setup);
  attach(tb, generator);
  checker.progress("self-test sends from cycle %llu, transponder from %.0f ns, noise-free, offset %+.0f Hz",
                   static_cast<unsigned long long>(send_start), setup.start_ns, setup.carrier_offset_hz);

  // Collect the transponder's records
  Tally tally;
  std::map<int64_t, int> seen;
  int selftest_records = 0;
  const uint64_t end = static_cast<uint64_t>((generator.sync_ns(telegrams) + 40 * generator.bit_period_ns()) / kTickNs);
  while (tb.cycle() < end) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    if (record.type() == 2) ++selftest_records;
    if (record.type() == 1) ++seen[score(tb, generator, time_lag, record, 0x7u, false, tally)];
  }
  const uint64_t dac_off = tb.coupler().stats().last_enabled;
  const double dac_off_bits = (double(dac_off) * kTickNs - setup.start_ns) / generator.bit_period_ns();
  checker.progress("DAC last on %.1f bits after the transponder's onset, %d self-test records", dac_off_bits,
                   selftest_records);
  checker.check(dac_off_bits > 0.0 && dac_off_bits < stim::kPreambleBits,
                "DAC last on %.1f bits after onset, expected an abort within the preamble", dac_off_bits);

  // Expect every telegram from the second on
  for (int k = 1; k < telegrams; ++k)
    checker.check(seen.count(k) != 0, "telegram %d gave no record", k);
  for (const auto& entry : seen)
    checker.check(entry.first >= 0 && entry.first < telegrams && entry.second == 1, "telegram %lld gave %d records",
                  static_cast<long long>(entry.first), entry.second);
  checker.progress("%d records, %d held locked channel stamps checked, %d not held locked, %d trusted fused stamps "
                   "checked; "
                   "stamps beyond %.0f ticks: %d channel, %d fused; worst %.1f ticks",
                   tally.records, tally.channel_checked, tally.channel_prelock, tally.fused_checked, kLimitTicks,
                   tally.channel_wrong, tally.fused_wrong, tally.worst_ticks);
  checker.check(tally.fused_checked > 0, "no trusted fused stamp");
}
