// Telegram record flow at the top level

#include <cmath>
#include <vector>

#include "tests/flow_common.h"
#include "Vqf_top.h"

namespace qf::flow {
namespace {

constexpr uint64_t kDrainCycles = 40000;

// End the field a few bits after the CRC of the given telegram
void end_after(Scene& scene, int telegrams) {
  const int64_t bits = (scene.setup.preamble ? stim::kPreambleBits : 0) + int64_t(telegrams) * stim::kTelegramBits + 4;
  scene.setup.field_off_ns = scene.setup.start_ns + bits * bit_period_ns(scene.setup.carrier_offset_hz);
}

// Odometer count and last stamp latched at each vote
std::vector<tlm::Odometer> odometers_at(const std::vector<uint64_t>& pulses,
                                        const std::vector<const tlm::VoteResult*>& votes) {
  std::vector<tlm::Odometer> out;
  for (const tlm::VoteResult* vote : votes) {
    tlm::Odometer odo;
    for (uint64_t pulse : pulses)
      if (pulse < vote->start_cycle) {
        ++odo.count;
        odo.stamp = pulse;
      }
    out.push_back(odo);
  }
  return out;
}

struct Outcome {
  std::vector<Record> records;
  tlm::Prediction prediction;
  Compare compare;
};

// Run a scene to its end and compare every telegram record with the model
Outcome run_scene(Harness& tb, Scene& scene, Invariants& invariants, const std::vector<uint64_t>& odometer,
                  double tolerance, const tlm::VoteRules& rules = {}) {
  Outcome outcome;
  const uint64_t end = ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles;
  for (uint64_t pulse : odometer) tb.odometer_at(pulse);
  run(tb, end - tb.cycle(), "scene");
  drain(tb, 400000);
  outcome.records = collect(tb, invariants);

  // Predict and compare
  outcome.prediction = scene.predict(rules);
  const auto accepted = outcome.prediction.accepted();
  tb.checker().progress("%zu records, model accepts %zu of %zu groups", outcome.records.size(), accepted.size(),
                        outcome.prediction.votes.size());
  outcome.compare.stamp_tolerance = tolerance;
  compare_telegrams(tb, scene, outcome.records, accepted, odometers_at(odometer, accepted), outcome.compare);
  check_all_delivered(tb, accepted, outcome.compare);
  return outcome;
}

// Start a scene from reset and run it against the model, with every telegram of the field decided
Outcome run_from_reset(Harness& tb, Scene& scene) {
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());
  return run_scene(tb, scene, invariants, {}, 1.0);
}

// Vote counters against the model
void check_vote_counts(Harness& tb, const tlm::Prediction& prediction, const Compare& compare) {
  const uint32_t counts = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  const unsigned accepted = field(counts, QF_VOTE_COUNT_ACCEPTED_MASK, QF_VOTE_COUNT_ACCEPTED_LSB);
  const unsigned rejected = field(counts, QF_VOTE_COUNT_REJECTED_MASK, QF_VOTE_COUNT_REJECTED_LSB);
  const size_t want_accepted = prediction.accepted().size();
  const size_t want_rejected = prediction.votes.size() - want_accepted;
  tb.checker().check(accepted == want_accepted, "accepted count %u, expected %zu", accepted, want_accepted);
  tb.checker().check(rejected == want_rejected, "rejected count %u, expected %zu", rejected, want_rejected);

  // Stamp comparison counts, summed over the records' expected comparisons
  const uint32_t stamp = tb.apb_read(QF_VOTE_STAMP_COUNT_OFFSET);
  const unsigned apart = field(stamp, QF_VOTE_STAMP_COUNT_APART_MASK, QF_VOTE_STAMP_COUNT_APART_LSB);
  const unsigned untrusted = field(stamp, QF_VOTE_STAMP_COUNT_UNTRUSTED_MASK, QF_VOTE_STAMP_COUNT_UNTRUSTED_LSB);
  const size_t unmatched = std::count(compare.matched.begin(), compare.matched.end(), -1);
  tb.checker().check(unmatched == 0 && compare.matched.size() == want_accepted,
                     "stamp counts not predicted: %zu of %zu accepted telegrams without a record", unmatched,
                     want_accepted);
  tb.checker().check(apart == compare.apart_expected && untrusted == compare.untrusted_expected,
                     "stamp counts %u apart %u untrusted, expected %u %u", apart, untrusted, compare.apart_expected,
                     compare.untrusted_expected);
}

void check_disagree_counts(Harness& tb, const tlm::Prediction& prediction) {
  for (int c = 0; c < kChannels; ++c) {
    unsigned want = 0;
    for (const tlm::VoteResult* vote : prediction.accepted()) want += (vote->member >> c & 1u) && !(vote->agree >> c & 1u);
    const unsigned got = field(tb.apb_read(QF_VOTE_DISAGREE_OFFSET(c)), QF_VOTE_DISAGREE_COUNT_MASK,
                               QF_VOTE_DISAGREE_COUNT_LSB);
    tb.checker().check(got == want, "channel %d disagreement count %u, expected %u", c, got, want);
  }
}

void check_crc_counts(Harness& tb, const tlm::Prediction& prediction) {
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
    const unsigned ok = field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB);
    tb.checker().check(ok == prediction.counters[c].crc_ok, "channel %d CRC-valid count %u, expected %llu", c, ok,
                       static_cast<unsigned long long>(prediction.counters[c].crc_ok));
  }
}

// Three channels on a clean stimulus, with optional backpressure
QF_TEST(flow_clean) {
  const double ready = tb.args().value("ready_percent", 100) / 100.0;
  Scene scene = Scene::clean(tb.rng(), 3000.0);
  end_after(scene, 3);
  scene.start(tb);
  tb.set_ready_probability(ready);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());

  // Odometer pulses well inside each telegram
  std::vector<uint64_t> odometer;
  for (int k = 0; k < 3; ++k) odometer.push_back(ns_to_cycle(scene.generator->sync_ns(k)) + 300000 + 17 * k);
  Outcome outcome = run_scene(tb, scene, invariants, odometer, 1.0);
  tb.checker().check(outcome.prediction.accepted().size() == 3, "model accepts %zu telegrams, expected 3",
                     outcome.prediction.accepted().size());
  check_vote_counts(tb, outcome.prediction, outcome.compare);
  check_crc_counts(tb, outcome.prediction);
  check_disagree_counts(tb, outcome.prediction);
}

// A 180 degree step of one channel's carrier inside the second telegram
QF_TEST(flow_phase_step) {
  const int channel = static_cast<int>(tb.args().value("channel", 1));
  Scene scene = Scene::clean(tb.rng(), -2000.0);
  end_after(scene, 3);
  const double period = bit_period_ns(scene.setup.carrier_offset_hz);
  const int64_t step_bit = stim::kPreambleBits + stim::kTelegramBits + 500;
  scene.setup.channel[channel].phase_steps_ns = {scene.setup.start_ns + (step_bit + 0.4) * period};
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());

  // One differential error on that channel, at the step's bit or the next
  scene.flipped[channel] = {step_bit};
  Outcome outcome = run_scene(tb, scene, invariants, {}, 1.0);
  const auto accepted = outcome.prediction.accepted();
  if (tb.checker().check(accepted.size() == 3, "model accepts %zu telegrams, expected 3", accepted.size()))
    tb.checker().check(accepted[1]->agree == (7u & ~(1u << channel)) && accepted[1]->disagree[channel] == 1,
                       "model leaves channel %d out of the second telegram", channel);
  check_vote_counts(tb, outcome.prediction, outcome.compare);
  check_crc_counts(tb, outcome.prediction);
  check_disagree_counts(tb, outcome.prediction);

  // Show what the record and the channel status report for the stepped channel
  if (accepted.size() == 3 && outcome.compare.matched[1] >= 0) {
    const Record& record = outcome.records[static_cast<size_t>(outcome.compare.matched[1])];
    tb.checker().progress("second telegram, channel %d: member %u crc_ok %u agree %u, %u disagreeing bits, "
                          "stamp %llu", channel, record.member() >> channel & 1u, record.crc_ok() >> channel & 1u,
                          record.agree() >> channel & 1u, record.disagree(channel),
                          static_cast<unsigned long long>(record.channel_stamp(channel)));
    tb.checker().check(record.disagree(channel) == 1 && !(record.crc_ok() >> channel & 1u),
                       "channel %d: %u disagreeing bits and crc_ok %u in the second telegram, expected 1 and 0",
                       channel, record.disagree(channel), record.crc_ok() >> channel & 1u);
  }
  const uint32_t counts = tb.apb_read(QF_CR_COUNT_OFFSET(channel));
  const unsigned slips = field(counts, QF_CR_COUNT_SLIP_MASK, QF_CR_COUNT_SLIP_LSB);
  const unsigned losses = field(counts, QF_CR_COUNT_LOCK_LOSS_MASK, QF_CR_COUNT_LOCK_LOSS_LSB);
  const unsigned disagreements =
      field(tb.apb_read(QF_VOTE_DISAGREE_OFFSET(channel)), QF_VOTE_DISAGREE_COUNT_MASK, QF_VOTE_DISAGREE_COUNT_LSB);
  tb.checker().progress("channel %d status: %u slip flags, %u carrier lock losses, %u disagreeing telegrams", channel,
                        slips, losses, disagreements);
  // The step lies 0.4 bit after a boundary, far enough for the sign change inside the bit to be flagged once
  tb.checker().check(slips == 1 && losses == 0,
                     "channel %d: %u slip flags and %u lock losses after a 180 degree step, expected 1 and 0", channel,
                     slips, losses);
}

// Steps 4, 8 and 12 samples into a bit, on channel c in telegram c + 1, each followed by a clean telegram
QF_TEST(flow_phase_step_bits) {
  const double offset = static_cast<double>(tb.args().value("offset_hz", 5000));
  Scene scene = Scene::clean(tb.rng(), offset);
  end_after(scene, 5);
  const double period = bit_period_ns(offset);
  const int samples[kChannels] = {4, 8, 12};
  std::array<int, kChannels> telegram{};
  std::array<int, kChannels> sample{};
  for (int c = 0; c < kChannels; ++c) {
    telegram[c] = c + 1;
    sample[c] = samples[(c + (offset < 0 ? 2 : 0)) % kChannels];
    const int64_t bit = stim::kPreambleBits + int64_t(telegram[c]) * stim::kTelegramBits + 500;
    scene.setup.channel[c].phase_steps_ns = {scene.setup.start_ns + (bit + sample[c] / 16.0) * period};

    // Expect the differential error at the stepped bit when the step falls in its first half, else at the next.
    // At eight samples either bit may take it, and the record shows only the count.
    scene.flipped[c] = {bit + (sample[c] > 8 ? 1 : 0)};
    tb.checker().progress("channel %d: 180 degree step %d samples into bit %lld, in telegram %d", c, sample[c],
                          static_cast<long long>(bit), telegram[c]);
  }

  // Compare every record with the model
  Outcome outcome = run_from_reset(tb, scene);
  const auto accepted = outcome.prediction.accepted();
  if (!tb.checker().check(accepted.size() == 5, "model accepts %zu telegrams, expected 5", accepted.size())) return;
  check_vote_counts(tb, outcome.prediction, outcome.compare);
  check_crc_counts(tb, outcome.prediction);
  check_disagree_counts(tb, outcome.prediction);

  // Read each stepped channel's copies from the records
  for (int c = 0; c < kChannels; ++c) {
    for (int t = telegram[c]; t < 5; ++t) {
      if (!tb.checker().check(outcome.compare.matched[t] >= 0, "telegram %d has no record", t)) continue;
      const Record& record = outcome.records[static_cast<size_t>(outcome.compare.matched[t])];
      const unsigned bit = 1u << c;
      const bool member = record.member() & bit;
      const bool valid = record.crc_ok() & bit;
      const bool agrees = record.agree() & bit;
      tb.checker().progress("channel %d, telegram %d: member %d crc_ok %d agree %d, %u disagreeing bits, "
                            "sync errors %u", c, t, member, valid, agrees, record.disagree(c), record.sync_errors(c));
      if (t == telegram[c]) {
        tb.checker().check(member && !valid && !agrees && record.disagree(c) == 1,
                           "channel %d, step %d samples into a bit: member %d crc_ok %d agree %d with %u disagreeing "
                           "bits, expected a member with one differential error", c, sample[c], member, valid, agrees,
                           record.disagree(c));
      } else {
        tb.checker().check(member && valid && agrees && record.disagree(c) == 0 && record.sync_errors(c) == 0,
                           "channel %d, telegram %d after its step: member %d crc_ok %d agree %d, %u disagreeing bits, "
                           "sync errors %u, expected a valid agreeing member at a found sync", c, t, member, valid,
                           agrees, record.disagree(c), record.sync_errors(c));
      }
      if (t == telegram[c] || !member) continue;

      // Hold the stepped channel's stamp on the candidate of the others after its step
      const tlm::VoteResult& vote = *accepted[static_cast<size_t>(t)];
      const double truth = scene.boundary_ticks(c, scene.first_bit[c] + static_cast<int64_t>(vote.index[c]));
      const double error = double(record.channel_stamp(c)) - truth;
      double others = 0.0;
      for (int o = 0; o < kChannels; ++o)
        if (o != c) others += 0.5 * double(record.channel_stamp(o));
      const double apart = double(record.channel_stamp(c)) - others;
      tb.checker().progress("channel %d, telegram %d: stamp error %+.2f ticks, %+.2f ticks from the other channels", c,
                            t, error, apart);
      tb.checker().check(std::fabs(apart) < 20.0, "channel %d, telegram %d: stamp %+.1f ticks from the other channels, "
                         "a candidate jump", c, t, apart);
      tb.checker().check(std::fabs(error) <= 1.0, "channel %d, telegram %d: stamp error %+.2f ticks after the step, "
                         "target one tick", c, t, error);
    }
  }

  // Count one slip flag per channel and no lost lock
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t carrier = tb.apb_read(QF_CR_COUNT_OFFSET(c));
    const unsigned slips = field(carrier, QF_CR_COUNT_SLIP_MASK, QF_CR_COUNT_SLIP_LSB);
    const unsigned carrier_losses = field(carrier, QF_CR_COUNT_LOCK_LOSS_MASK, QF_CR_COUNT_LOCK_LOSS_LSB);
    const unsigned timing_losses =
        field(tb.apb_read(QF_ST_COUNT_OFFSET(c)), QF_ST_COUNT_LOCK_LOSS_MASK, QF_ST_COUNT_LOCK_LOSS_LSB);
    const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
    const unsigned failed = field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB);
    const unsigned syncs = field(tb.apb_read(QF_FR_STATUS_OFFSET(c)), QF_FR_STATUS_SYNC_MASK, QF_FR_STATUS_SYNC_LSB);
    tb.checker().progress("channel %d: %u slip flags, %u carrier and %u timing lock losses, %u syncs, %u CRC failures",
                          c, slips, carrier_losses, timing_losses, syncs, failed);
    tb.checker().check(slips == 1 && carrier_losses == 0 && timing_losses == 0,
                       "channel %d: %u slip flags, %u carrier and %u timing lock losses, expected 1, 0 and 0", c, slips,
                       carrier_losses, timing_losses);
    tb.checker().check(failed == 1 && syncs == outcome.prediction.counters[c].sync,
                       "channel %d: %u CRC failures and %u syncs, expected 1 and %llu", c, failed, syncs,
                       static_cast<unsigned long long>(outcome.prediction.counters[c].sync));
  }
}

// Channel faults: a frozen channel, a noise-only channel, or both at once
QF_TEST(flow_faults) {
  const int part = tb.args().part;
  int frozen = -1;
  int noisy = -1;
  if (part < 3) frozen = part;
  else if (part < 6) noisy = part - 3;
  else {
    frozen = (part - 6) % 3;
    noisy = (frozen + 1 + (part - 6) / 3) % 3;
  }
  tb.checker().progress("frozen channel %d, noise-only channel %d", frozen, noisy);

  Scene scene = Scene::clean(tb.rng(), 1500.0);
  end_after(scene, 2);
  if (frozen >= 0) scene.setup.channel[frozen].fault = stim::Fault::FrozenWord;
  if (noisy >= 0) {
    scene.setup.channel[noisy].fault = stim::Fault::NoiseOnly;
    scene.setup.channel[noisy].noise = true;
    scene.setup.channel[noisy].ebn0_db = 10.0;
  }
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());
  if (frozen >= 0) scene.silence(frozen);
  if (noisy >= 0) scene.silence(noisy);

  Outcome outcome = run_scene(tb, scene, invariants, {}, 1.0);
  const size_t decoding = 3 - (frozen >= 0) - (noisy >= 0);
  tb.checker().check(outcome.prediction.accepted().size() == (decoding >= 2 ? 2u : 0u),
                     "model accepts %zu telegrams with %zu decoding channels", outcome.prediction.accepted().size(),
                     decoding);
  check_vote_counts(tb, outcome.prediction, outcome.compare);
  check_crc_counts(tb, outcome.prediction);

  // The frozen channel shows as frozen and the others do not
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t status = tb.apb_read(QF_FE_STATUS_OFFSET(c));
    const bool flagged = field(status, QF_FE_STATUS_FROZEN_MASK, QF_FE_STATUS_FROZEN_LSB);
    tb.checker().check(flagged == (c == frozen), "channel %d frozen flag %d", c, flagged);
  }
}

// Field onset mid-telegram, so the first sync is never seen
QF_TEST(flow_entry_mid) {
  Scene scene = Scene::clean(tb.rng(), -4000.0);
  const double period = bit_period_ns(scene.setup.carrier_offset_hz);
  scene.setup.field_on_ns = scene.setup.start_ns + (stim::kPreambleBits + 300 + 0.37) * period;
  end_after(scene, 3);
  Outcome outcome = run_from_reset(tb, scene);
  const auto accepted = outcome.prediction.accepted();
  if (tb.checker().check(accepted.size() == 2, "model accepts %zu telegrams, expected 2", accepted.size()))
    tb.checker().check(accepted[0]->index[0] + scene.first_bit[0] == stim::kPreambleBits + stim::kTelegramBits,
                       "model starts with the second telegram");
  check_vote_counts(tb, outcome.prediction, outcome.compare);
}

// A near-copy of the sync word inside the data, entered ahead of it
QF_TEST(flow_false_sync) {
  Scene scene = Scene::clean(tb.rng(), 2500.0);
  tlm::Telegram telegram = to_tlm(scene.setup.telegrams[0]);
  tlm::plant_bits(telegram, 500, tlm::kSyncWord ^ 0x00100000u, tlm::kSyncBits);
  scene.setup.telegrams[0] = to_stim(telegram);
  const double period = bit_period_ns(scene.setup.carrier_offset_hz);
  scene.setup.field_on_ns = scene.setup.start_ns + (stim::kPreambleBits + 200 + 0.5) * period;
  end_after(scene, 4);
  Outcome outcome = run_from_reset(tb, scene);
  const auto accepted = outcome.prediction.accepted();
  tb.checker().check(accepted.size() == 2, "model accepts %zu telegrams, expected 2", accepted.size());
  tb.checker().check(outcome.prediction.votes.size() == 3 && !outcome.prediction.votes[0].accepted,
                     "model rejects the false capture first");
  check_vote_counts(tb, outcome.prediction, outcome.compare);
}

// Four bits of skew at -5 kHz with noise; part 1 puts two channels late
QF_TEST(flow_skew) {
  const int part = tb.args().part;
  Scene scene = Scene::clean(tb.rng(), -5000.0);
  const double period = bit_period_ns(scene.setup.carrier_offset_hz);
  end_after(scene, 3);
  scene.setup.field_off_ns += 4 * period;
  for (int c = 0; c < kChannels; ++c) {
    scene.setup.channel[c].noise = true;
    scene.setup.channel[c].ebn0_db = 12.0;
    scene.setup.channel[c].amplitude = kNoisyAmplitude;
  }
  const std::vector<int> late = part == 0 ? std::vector<int>{2} : std::vector<int>{1, 2};
  for (int c : late) {
    scene.setup.channel[c].delay_ns = 4 * period;
    scene.uncompensated_ns[c] = 4 * period;
  }
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.setup.field_off_ns - 4 * period);

  // A stamp nearer the next carrier candidate (40 ticks away) than the right one is wrong
  Outcome outcome = run_scene(tb, scene, invariants, {}, 20.0);
  const auto accepted = outcome.prediction.accepted();
  tb.checker().check(accepted.size() == 3, "model accepts %zu telegrams, expected 3", accepted.size());
  for (const tlm::VoteResult* vote : accepted)
    tb.checker().check(vote->member == 7 && vote->outlier == 0, "model joins the late channels");

  // Stamp error against the requirement, over the few stamps of this run
  double sum = 0.0;
  for (double error : outcome.compare.stamp_errors) sum += error * error;
  const double rms_ns =
      outcome.compare.stamp_errors.empty() ? 1e9 : std::sqrt(sum / outcome.compare.stamp_errors.size()) * kTickNs;
  tb.checker().progress("stamp error %.2f ns RMS over %zu stamps", rms_ns, outcome.compare.stamp_errors.size());
  tb.checker().check(rms_ns <= 25.0, "stamp error %.2f ns RMS, target 25 ns", rms_ns);
  check_vote_counts(tb, outcome.prediction, outcome.compare);
}

// Stalled host: the buffer fills, later records are dropped and counted, and numbers show the gap
QF_TEST(flow_overflow) {
  Scene scene = Scene::clean(tb.rng(), 1000.0);
  end_after(scene, 9);
  scene.start(tb);
  tb.reset();
  Invariants invariants(tb);
  invariants.allow_gap(true);
  scene.time_offset = measure_time_offset(tb);
  scene.decide_all(scene.generator->field_off_ns());

  // Hold TREADY low through the whole field
  tb.set_ready_probability(0.0);
  const uint64_t end = ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles;
  run(tb, end, "stalled");
  const uint32_t buffer = tb.apb_read(QF_BUF_STATUS_OFFSET);
  const unsigned slots = field(buffer, QF_BUF_STATUS_SLOTS_MASK, QF_BUF_STATUS_SLOTS_LSB);
  const unsigned lost = field(buffer, QF_BUF_STATUS_LOST_MASK, QF_BUF_STATUS_LOST_LSB);
  const bool overflow = field(buffer, QF_BUF_STATUS_OVERFLOW_MASK, QF_BUF_STATUS_OVERFLOW_LSB);
  const unsigned next = field(tb.apb_read(QF_REC_SEQ_OFFSET), QF_REC_SEQ_NEXT_MASK, QF_REC_SEQ_NEXT_LSB);
  tb.checker().progress("stalled: %u slots, %u lost, next sequence %u", slots, lost, next);
  tb.checker().check(slots == 8, "%u slots full, expected 8", slots);
  tb.checker().check(overflow, "overflow flag not set");
  tb.checker().check(lost + 8 == next, "lost %u plus 8 stored differs from %u records built", lost, next);
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check(irq & QF_IRQ_STATUS_OVERFLOW_MASK, "overflow cause not latched");

  // Release the host and read the eight stored records
  tb.set_ready_probability(1.0);
  drain(tb, 200000);
  std::vector<Record> records = collect(tb, invariants);
  tb.checker().check(records.size() == 8, "%zu records after the stall, expected 8", records.size());
  for (size_t i = 0; i < records.size(); ++i)
    tb.checker().check(records[i].sequence() == i, "stored record %zu has number %u", i, records[i].sequence());

  // The stored telegrams are the first ones the model accepts
  const tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  Compare compare;
  compare_telegrams(tb, scene, records, accepted, {}, compare);
  size_t telegrams = 0;
  for (const Record& record : records) telegrams += record.is_telegram();
  for (size_t e = 0; e < telegrams && e < accepted.size(); ++e)
    tb.checker().check(compare.matched[e] >= 0, "accepted telegram %zu not among the stored records", e);
  tb.checker().check(telegrams < accepted.size(), "no telegram was dropped (%zu stored, %zu accepted)", telegrams,
                     accepted.size());
}

// Reset with a record half sent and an APB transfer open, then a fresh run
QF_TEST(flow_reset) {
  Scene scene = Scene::clean(tb.rng(), 0.0);
  end_after(scene, 2);
  scene.start(tb);
  tb.reset();
  Invariants invariants(tb);

  // Stall the stream at the head of the first telegram record, then take five of its words
  const uint64_t first_vote = ns_to_cycle(scene.generator->sync_ns(1));
  run(tb, first_vote - 100000, "before the first vote");
  collect(tb, invariants);
  tb.set_ready_probability(0.0);
  bool valid = tb.step_until([&] { return tb.dut().tvalid_o && (tb.dut().tdata_o >> 60) == 1; }, 300000);
  tb.checker().check(valid, "no telegram record offered before the reset");
  const uint64_t words = tb.stream_words();
  tb.set_ready_probability(1.0);
  tb.step(5);
  tb.set_ready_probability(0.0);
  tb.step(3);
  tb.checker().check(tb.stream_words() == words + 5 && tb.records().empty(),
                     "expected five words of an open record, got %llu words",
                     static_cast<unsigned long long>(tb.stream_words() - words));

  // Open an APB write to the interrupt enable and reset in its access phase
  tb.dut().psel_i = 1;
  tb.dut().pwrite_i = 1;
  tb.dut().paddr_i = QF_IRQ_ENABLE_OFFSET;
  tb.dut().pwdata_i = 0xFF;
  tb.dut().pstrb_i = 0xF;
  tb.step();
  tb.dut().penable_i = 1;
  tb.dut().eval();

  // Assert reset without a clock edge, then drop the transfer while reset holds
  tb.dut().rst_ni = 0;
  tb.dut().eval();
  tb.dut().psel_i = 0;
  tb.dut().penable_i = 0;
  tb.dut().pwrite_i = 0;
  tb.reset(3);
  tb.set_ready_probability(1.0);
  invariants.restart();

  // The aborted write left the register at its reset value
  const uint32_t enable = tb.apb_read(QF_IRQ_ENABLE_OFFSET);
  tb.checker().check(enable == QF_IRQ_ENABLE_ENABLE_RESET, "interrupt enable 0x%02X after reset", enable);

  // The stimulus restarts with the time base, so the fresh run must match the model exactly
  scene.start(tb);
  scene.time_offset = measure_time_offset(tb);
  scene.decide_all(scene.generator->field_off_ns());
  Outcome outcome = run_scene(tb, scene, invariants, {}, 1.0);
  tb.checker().check(!outcome.records.empty() && outcome.records.front().sequence() == 0,
                     "first record after reset is not number 0");
  for (const Record& record : outcome.records)
    tb.checker().check(record.words.size() == record.length(), "record %u cut by the reset reached the host",
                       record.sequence());
  check_vote_counts(tb, outcome.prediction, outcome.compare);
}

// An APB access in the first cycle after reset
QF_TEST(flow_first_cycle) {
  tb.reset();
  const uint64_t at = tb.cycle();
  bool error = true;
  const uint32_t id = tb.apb_read(QF_ID_OFFSET, &error);
  tb.checker().check(at == 0, "read issued in cycle %llu", static_cast<unsigned long long>(at));
  tb.checker().check(id == kIdValue && !error, "ID 0x%08X error %d in the first cycle", id, error);

  // A write in the first cycle after a second reset takes effect
  tb.step(100);
  tb.reset();
  const bool refused = tb.apb_write(QF_IRQ_ENABLE_OFFSET, 0x5A);
  tb.checker().check(!refused, "first-cycle write refused");
  const uint32_t enable = tb.apb_read(QF_IRQ_ENABLE_OFFSET);
  tb.checker().check(enable == 0x5A, "first-cycle write reads back 0x%02X", enable);

  // The time base restarts at zero and rises by one tick per cycle
  tb.reset();
  std::vector<uint32_t> times;
  for (int i = 0; i < 4; ++i) times.push_back(tb.apb_read(QF_TIME_LO_OFFSET));
  tb.checker().progress("time base reads %u %u %u %u in cycles 0, 2, 4 and 6", times[0], times[1], times[2], times[3]);
  // The count holds zero for three cycles and then counts from one
  for (int i = 0; i < 4; ++i) {
    const uint32_t want = 2 * i >= 2 ? 2 * i - 2 : 0;
    tb.checker().check(times[i] == want, "time %u in cycle %d after reset, expected %u", times[i], 2 * i, want);
  }
}

// A telegram with a header in the self-test range, sent while no self-test runs
QF_TEST(flow_selftest_header) {
  Scene scene = Scene::clean(tb.rng(), 1200.0);
  scene.setup.telegrams = {stim::random_payload(tb.rng(), true)};
  end_after(scene, 2);
  Outcome outcome = run_from_reset(tb, scene);
  const auto accepted = outcome.prediction.accepted();
  tb.checker().check(accepted.size() == 2 && accepted[0]->copy.self_test(), "model accepts %zu self-test telegrams",
                     accepted.size());
  check_vote_counts(tb, outcome.prediction, outcome.compare);
  const unsigned selftests = field(tb.apb_read(QF_VOTE_CLASS_OFFSET), QF_VOTE_CLASS_SELFTEST_MASK,
                                   QF_VOTE_CLASS_SELFTEST_LSB);
  tb.checker().check(selftests == accepted.size(), "self-test count %u, expected %zu", selftests, accepted.size());
  tb.checker().check(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_SELFTEST_OUTSIDE_MASK,
                     "self-test-outside cause not latched");
}

// Random scenes on fixed seeds: offset, entry, skew, one faulted channel, noise and backpressure.
// A +depth argument above 1 combines repeats, and every record must then vouch only for what was sent.
QF_TEST(flow_random) {
  const unsigned depth = static_cast<unsigned>(tb.args().value("depth", 1));
  std::mt19937_64 rng(tb.args().seed * 7777 + static_cast<uint64_t>(tb.args().part));
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); };
  const double offset = uniform(-5000.0, 5000.0);
  const int payloads = 1 + static_cast<int>(rng() % 2);
  Scene scene = Scene::clean(rng, offset, payloads);
  const double period = bit_period_ns(offset);

  // Entry at the preamble or mid-telegram
  const bool mid = rng() % 3 == 0;
  if (mid) scene.setup.field_on_ns = scene.setup.start_ns + (stim::kPreambleBits + uniform(50.0, 900.0)) * period;
  end_after(scene, 3);

  // Skew up to four bits, one faulted channel at most, noise on some scenes
  const bool noisy = rng() % 2 == 0;
  const int faulted = static_cast<int>(rng() % 5);  // 3 and 4 mean none
  const bool frozen = rng() % 2 == 0;
  double latest = 0.0;
  for (int c = 0; c < kChannels; ++c) {
    const double skew = uniform(0.0, 4.0) * period;
    latest = std::max(latest, skew);
    scene.setup.channel[c].delay_ns = skew;
    scene.uncompensated_ns[c] = skew;
    scene.setup.channel[c].noise = noisy;
    scene.setup.channel[c].ebn0_db = 12.0;
    if (noisy) scene.setup.channel[c].amplitude = kNoisyAmplitude;
  }
  if (faulted < kChannels) {
    scene.setup.channel[faulted].fault = frozen ? stim::Fault::FrozenWord : stim::Fault::NoiseOnly;
    scene.setup.channel[faulted].noise = true;
  }
  const double bits_end = scene.setup.field_off_ns;
  scene.setup.field_off_ns += latest;
  const double ready = uniform(0.2, 1.0);
  tb.checker().progress("offset %.0f Hz, %d payloads, %s entry, %s, faulted channel %d (%s), ready %.2f", offset,
                        payloads, mid ? "mid-telegram" : "preamble", noisy ? "12 dB" : "clean", faulted,
                        frozen ? "frozen" : "noise only", ready);

  scene.start(tb);
  tb.set_ready_probability(ready);
  tb.reset();
  if (depth != 1) set_combining(tb, depth);
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(bits_end);
  if (faulted < kChannels) scene.silence(faulted);

  // A stamp nearer the next carrier candidate than the right one is wrong
  Outcome outcome = run_scene(tb, scene, invariants, {}, noisy ? 20.0 : 1.0);
  if (depth != 1)
    for (const Record& record : outcome.records) check_integrity(tb, scene, record);
  check_vote_counts(tb, outcome.prediction, outcome.compare);
  check_crc_counts(tb, outcome.prediction);
  check_disagree_counts(tb, outcome.prediction);

  // Report the loops' counters for a failing case
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t cr = tb.apb_read(QF_CR_COUNT_OFFSET(c));
    const uint32_t st = tb.apb_read(QF_ST_COUNT_OFFSET(c));
    const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
    tb.checker().progress("channel %d: carrier lock losses %u slips %u, timing lock losses %u, CRC ok %u fail %u", c,
                          field(cr, QF_CR_COUNT_LOCK_LOSS_MASK, QF_CR_COUNT_LOCK_LOSS_LSB),
                          field(cr, QF_CR_COUNT_SLIP_MASK, QF_CR_COUNT_SLIP_LSB),
                          field(st, QF_ST_COUNT_LOCK_LOSS_MASK, QF_ST_COUNT_LOCK_LOSS_LSB),
                          field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB), field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB));
  }
}

}  // namespace
}  // namespace qf::flow
