// Shared helpers of the record-flow tests

#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "../../../sw/qf_regs.h"
#include "Vqf_top.h"
#include "harness/harness.h"
#include "stim/stim.h"
#include "tlm/qf_tlm.h"

namespace qf::flow {

constexpr uint64_t kTelegramCycles = 1024ull * kCyclesPerBit;
constexpr int kAcquireBits = 96;
constexpr uint32_t kIdValue = 0x51464254u;

// Register helpers

inline uint32_t field(uint32_t value, uint32_t mask, uint32_t lsb) { return (value & mask) >> lsb; }

inline void write_reg(Harness& tb, uint32_t address, uint32_t value) {
  tb.checker().check(!tb.apb_write(address, value), "write of 0x%08X to 0x%03X refused", value, address);
}

// Request the shadow configuration and wait for it to become active
inline bool apply_config(Harness& tb, uint64_t max_cycles = 20000) {
  write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
  return tb.step_until(
      [&] { return (tb.apb_read(QF_CFG_STATUS_OFFSET) & QF_CFG_STATUS_APPLY_PENDING_MASK) == 0; }, max_cycles);
}

// Cycles by which the block's time lags the testbench cycle count, from a TIME_LO read.
// Read it a little after reset, because the count may start a few cycles after the release.
inline int64_t measure_time_offset(Harness& tb) {
  tb.step(64);
  const uint64_t setup = tb.cycle();
  const uint32_t time = tb.apb_read(QF_TIME_LO_OFFSET);
  const int64_t offset = int64_t(setup) - int64_t(time);
  tb.checker().progress("time base reads %u in cycle %llu", time, static_cast<unsigned long long>(setup));
  tb.checker().check(offset >= 0 && offset <= 4, "time base %lld cycles behind the testbench count",
                     static_cast<long long>(offset));
  return offset;
}

// Stimulus scene with its truth

// Carrier amplitude of a channel with noise at 12 dB. The noise per sample then has a sigma of
// about the amplitude, and 450 codes leave 4.5 sigma below full scale, so the ADC does not clip
// and the safety monitor does not mask the channel.
constexpr double kNoisyAmplitude = 450.0;

struct Scene {
  stim::Setup setup;
  std::unique_ptr<stim::Generator> generator;
  std::array<int64_t, kChannels> first_bit{};  // first decided bit per channel, -1 for a silent channel
  std::array<int64_t, kChannels> last_bit{};
  std::array<std::vector<int64_t>, kChannels> flipped;  // bits decided wrong on a channel
  std::array<double, kChannels> uncompensated_ns{};     // delay left in the stamps
  std::array<bool, kChannels> stopped{};                // bits stop for good after last_bit
  int64_t time_offset = 0;                              // testbench cycle minus block time

  // A clean scene: identity paths, no noise, one repeated telegram
  static Scene clean(std::mt19937_64& rng, double offset_hz, int telegrams = 1) {
    Scene scene;
    scene.setup.carrier_offset_hz = offset_hz;
    scene.setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 31.25)(rng);
    scene.setup.seed = rng();
    for (int t = 0; t < telegrams; ++t) scene.setup.telegrams.push_back(stim::random_payload(rng));
    for (int c = 0; c < kChannels; ++c) {
      scene.setup.path[c] = stim::AnalogPath::identity();
      scene.setup.channel[c].amplitude = 700.0 + 50.0 * c;
      scene.setup.channel[c].noise = false;
      scene.setup.channel[c].floor_rms = 0.3;
    }
    return scene;
  }

  void start(Harness& tb) {
    generator = std::make_unique<stim::Generator>(setup);
    stim::Generator* source = generator.get();
    tb.set_adc_source([source](uint64_t cycle) { return source->sample(cycle); });
  }

  int64_t bit_at(double t_ns) const {
    return static_cast<int64_t>(std::ceil((t_ns - setup.start_ns) / generator->bit_period_ns() - 1e-9));
  }

  // Decide every channel from onset plus the acquisition allowance to the field end
  void decide_all(double end_ns) {
    const int64_t first = std::max<int64_t>(0, bit_at(generator->field_on_ns())) +
                          (generator->field_on_ns() > setup.start_ns ? kAcquireBits : 0);
    const int64_t last = bit_at(std::min(end_ns, generator->field_off_ns())) - 1;
    for (int c = 0; c < kChannels; ++c) {
      first_bit[c] = first;
      last_bit[c] = last;
    }
  }

  void silence(int channel) { first_bit[channel] = -1; }

  double boundary_ticks(int channel, int64_t bit) const {
    return (generator->boundary_ns(bit) + uncompensated_ns[channel]) / kTickNs - double(time_offset);
  }

  tlm::Prediction predict(const tlm::VoteRules& rules = {}, const tlm::FramerRules& framer_rules = {}) const {
    std::array<tlm::ChannelBits, tlm::kChannels> channels;
    for (int c = 0; c < kChannels; ++c) {
      if (first_bit[c] < 0) continue;
      for (int64_t n = first_bit[c]; n <= last_bit[c]; ++n) {
        uint8_t bit = static_cast<uint8_t>(generator->bit_value(n));
        if (std::find(flipped[c].begin(), flipped[c].end(), n) != flipped[c].end()) bit ^= 1u;
        channels[c].bits.push_back(bit);
        channels[c].boundary.push_back(static_cast<uint64_t>(std::llround(boundary_ticks(c, n))));
      }
      channels[c].stopped = stopped[c];
    }
    return tlm::predict(channels, rules, framer_rules);
  }
};

inline tlm::Telegram to_tlm(const stim::Payload& payload) {
  tlm::Telegram telegram;
  for (int j = 0; j < tlm::kPayloadWords; ++j) telegram.payload[j] = payload[j];
  telegram.seal();
  return telegram;
}

inline stim::Payload to_stim(const tlm::Telegram& telegram) {
  stim::Payload payload{};
  for (int j = 0; j < tlm::kPayloadWords; ++j) payload[j] = telegram.payload[j];
  return payload;
}

inline std::string mask_text(unsigned mask) {
  std::string text;
  for (int c = kChannels - 1; c >= 0; --c) text += (mask >> c & 1u) ? '1' : '0';
  return text;
}

inline unsigned popcount(unsigned value) { return static_cast<unsigned>(__builtin_popcount(value)); }

inline std::string outcome_text(const tlm::StampOutcomes& outcomes) {
  std::string text;
  for (const tlm::StampCheck& check : outcomes.outcomes)
    text += (text.empty() ? "" : " or ") + mask_text(check.apart) + (check.untrusted ? " untrusted" : "");
  return text;
}

// Record invariants, checked on every record in arrival order

class Invariants {
 public:
  explicit Invariants(Harness& tb) : tb_(tb) {}

  void allow_gap(bool allow) { allow_gap_ = allow; }
  void set_stamp_tolerance(uint64_t ticks) { stamp_tolerance_ = ticks; }
  uint64_t gaps() const { return gaps_; }
  uint64_t count() const { return count_; }

  // Start over after a reset of the block
  void restart() {
    last_sequence_.reset();
    last_telegram_stamp_.reset();
    for (auto& stamp : last_passage_stamp_) stamp.reset();
  }

  void check(const Record& record) {
    Checker& checker = tb_.checker();
    ++count_;
    const unsigned type = record.type();
    const unsigned sequence = record.sequence();
    checker.check(type >= 1 && type <= 5, "record %u: type %u", sequence, type);
    checker.check(record.reserved() == 0, "record %u: reserved header bits 0x%02X", sequence, record.reserved());

    // Sequence numbers run without a gap unless records were dropped
    if (last_sequence_) {
      const unsigned step = (sequence - *last_sequence_) & 0xFFFF;
      if (step != 1) ++gaps_;
      checker.check(step == 1 || (allow_gap_ && step > 1), "record %u follows %u", sequence, *last_sequence_);
    }
    last_sequence_ = sequence;

    if (record.is_telegram()) {
      checker.check(record.words.size() == tlm::kTelegramRecordWords, "record %u: %zu words", sequence,
                    record.words.size());
      const unsigned valid_agree = record.agree() & record.crc_ok();
      checker.check(__builtin_popcount(valid_agree) >= 2, "record %u: telegram with agree %u crc_ok %u", sequence,
                    record.agree(), record.crc_ok());
      checker.check((record.agree() & ~record.member()) == 0 && (record.crc_ok() & ~record.member()) == 0 &&
                        (record.repeat() & ~record.member()) == 0 && (record.outlier() & record.member()) == 0 &&
                        (record.prelock() & ~record.member()) == 0,
                    "record %u: masks member %u crc_ok %u agree %u repeat %u outlier %u prelock %u", sequence,
                    record.member(), record.crc_ok(), record.agree(), record.repeat(), record.outlier(),
                    record.prelock());
      checker.check((record.flags() >> 2) == 0, "record %u: telegram flags 0x%02X", sequence, record.flags());

      // A joined channel's copy has 1 to 8 repeats and the others none. The combined mask holds the
      // members whose copy has two or more, so an outlier's depth stays out of it.
      if (record.words.size() > 1) {
        const unsigned joined = record.member() | record.outlier();
        unsigned deep = 0;
        for (int c = 0; c < kChannels; ++c) {
          const unsigned depth = record.depth(c);
          const bool in_range = (joined >> c & 1u) ? depth >= 1 && depth <= unsigned(tlm::kCombMaxDepth) : depth == 0;
          checker.check(in_range, "record %u: channel %d depth %u with joined %s", sequence, c, depth,
                        mask_text(joined).c_str());
          if ((record.member() >> c & 1u) && depth >= 2) deep |= 1u << c;
        }
        checker.check(record.combined() == deep, "record %u: combined %s, members with depth 2 or more %s", sequence,
                      mask_text(record.combined()).c_str(), mask_text(deep).c_str());

        // A valid single copy and a valid combined copy that differ, as one agrees and the other does
        // not, put the group in conflict, and then two valid single copies must carry the telegram
        const unsigned single = record.crc_ok() & record.member() & ~deep & 7u;
        const unsigned merged = record.crc_ok() & deep;
        const unsigned agree = record.agree();
        const bool conflict = ((single & agree) && (merged & ~agree)) || ((single & ~agree) && (merged & agree));
        checker.check(!conflict || popcount(single & agree) >= 2,
                      "record %u: valid single copies %s and combined copies %s differ, but agree %s is not two "
                      "single copies",
                      sequence, mask_text(single).c_str(), mask_text(merged).c_str(), mask_text(agree).c_str());
      }
      const bool self_test = (record.words.size() > 10) && (record.words[10] >> 60) == 0xF;
      checker.check((type == tlm::kRecSelfTest) == self_test, "record %u: type %u for header 0x%04X", sequence, type,
                    static_cast<unsigned>(record.words.size() > 10 ? record.words[10] >> 48 : 0));

      // Recompute the CRC of the payload independently
      if (record.words.size() == tlm::kTelegramRecordWords) {
        tlm::Telegram copy;
        for (int j = 0; j < tlm::kPayloadWords; ++j) copy.payload[j] = record.words[10 + j];
        copy.seal();
        checker.check(copy.crc == record.received_crc(), "record %u: received CRC 0x%08X, payload gives 0x%08X",
                      sequence, record.received_crc(), copy.crc);
        checker.check(record.fused_stamp() == fused_of(record), "record %u: fused stamp %llu, channels give %llu",
                      sequence, static_cast<unsigned long long>(record.fused_stamp()),
                      static_cast<unsigned long long>(fused_of(record)));

        // Trust the fused stamp exactly when a held locked member is kept
        const unsigned kept = record.agree() & ~record.prelock() & ~record.stamp_apart() & 7u;
        checker.check((record.stamp_apart() & ~record.agree()) == 0 && record.stamp_untrusted() == (kept == 0),
                      "record %u: stamp_apart %s untrusted %d with agree %s prelock %s", sequence,
                      mask_text(record.stamp_apart()).c_str(), record.stamp_untrusted(),
                      mask_text(record.agree()).c_str(), mask_text(record.prelock()).c_str());

        // Expect an apart mask that the comparison gives under some lock flags the prelock mask allows
        const tlm::StampOutcomes outcomes = outcomes_of(record);
        checker.check(outcomes.contains(static_cast<uint8_t>(record.stamp_apart()), record.stamp_untrusted()),
                      "record %u: stamp_apart %s untrusted %d, its stamps %+lld/%+lld/%+lld from W2 with agree %s "
                      "prelock %s allow %s",
                      sequence, mask_text(record.stamp_apart()).c_str(), record.stamp_untrusted(),
                      relative(record, 0), relative(record, 1), relative(record, 2), mask_text(record.agree()).c_str(),
                      mask_text(record.prelock()).c_str(), outcome_text(outcomes).c_str());
        for (int c = 0; c < kChannels; ++c)
          if (!((record.member() | record.outlier()) >> c & 1u))
            checker.check(record.channel_stamp(c) == 0 && record.disagree(c) == 0,
                          "record %u: channel %d did not join but has a stamp or count", sequence, c);
      }
      if (last_telegram_stamp_)
        checker.check(record.fused_stamp() > *last_telegram_stamp_, "record %u: telegram stamp not increasing",
                      sequence);
      last_telegram_stamp_ = record.fused_stamp();
    } else if (record.is_passage()) {
      checker.check(record.words.size() == tlm::kPassageRecordWords, "record %u: %zu words", sequence,
                    record.words.size());
      checker.check(record.crc_ok() == 0 && record.repeat() == 0 && record.outlier() == 0 && record.prelock() == 0 &&
                        record.stamp_apart() == 0 && record.combined() == 0,
                    "record %u: passage header with crc_ok %u repeat %u outlier %u prelock %u stamp_apart %u "
                    "combined %u",
                    sequence, record.crc_ok(), record.repeat(), record.outlier(), record.prelock(),
                    record.stamp_apart(), record.combined());
      if (type != tlm::kRecPassExit)
        checker.check(record.flags() == 0 && record.agree() == 0 && record.passage_centre() == 0,
                      "record %u: entry or stopped record with flags %u agree %u", sequence, record.flags(),
                      record.agree());
      else
        checker.check(bool(record.flags() & 1u) == (record.agree() != 0), "record %u: centre flag %u with agree %u",
                      sequence, record.flags(), record.agree());
      if (record.words.size() == tlm::kPassageRecordWords) {
        for (int c = 0; c < kChannels; ++c) {
          const unsigned owners = type == tlm::kRecPassExit ? record.agree() : record.member();
          if (!(owners >> c & 1u))
            checker.check(record.passage_channel_time(c) == 0, "record %u: channel %d time without membership",
                          sequence, c);
        }
        std::array<uint64_t, tlm::kChannels> times{};
        for (int c = 0; c < kChannels; ++c) times[c] = record.passage_channel_time(c);
        if (type == tlm::kRecPassExit && record.agree())
          checker.check(record.passage_centre() == tlm::fuse(times, static_cast<uint8_t>(record.agree())),
                        "record %u: fused centre %llu differs from its channels", sequence,
                        static_cast<unsigned long long>(record.passage_centre()));
        if (type != tlm::kRecPassExit)
          checker.check(record.passage_time() == tlm::fuse(times, static_cast<uint8_t>(record.member())),
                        "record %u: fused entry time %llu differs from its channels", sequence,
                        static_cast<unsigned long long>(record.passage_time()));
      }
      const bool centre_valid = record.flags() & 1u;
      checker.check(centre_valid || record.passage_centre() == 0, "record %u: centre without the valid flag",
                    sequence);
      checker.check(type == tlm::kRecPassExit || !centre_valid, "record %u: centre on a type %u record", sequence,
                    type);
      auto& last = last_passage_stamp_[type - tlm::kRecPassEntry];
      if (last)
        checker.check(record.passage_time() > *last, "record %u: type %u time not increasing", sequence, type);
      last = record.passage_time();
    }
  }

  // Stamp comparison outcomes and fused stamp of a telegram record from its own channel stamps and masks
  tlm::StampOutcomes outcomes_of(const Record& record) const {
    std::array<uint64_t, tlm::kChannels> stamps{};
    for (int c = 0; c < kChannels; ++c) stamps[c] = record.channel_stamp(c);
    return tlm::stamp_outcomes(stamps, static_cast<uint8_t>(record.agree()), static_cast<uint8_t>(record.prelock()),
                               stamp_tolerance_);
  }

  static uint64_t fused_of(const Record& record) {
    std::array<uint64_t, tlm::kChannels> stamps{};
    for (int c = 0; c < kChannels; ++c) stamps[c] = record.channel_stamp(c);
    return tlm::fuse_telegram(stamps, static_cast<uint8_t>(record.agree()), static_cast<uint8_t>(record.prelock()),
                              static_cast<uint8_t>(record.stamp_apart()));
  }

  static long long relative(const Record& record, int channel) {
    const bool joined = (record.member() | record.outlier()) >> channel & 1u;
    return joined ? static_cast<long long>(record.channel_stamp(channel) - record.fused_stamp()) : 0;
  }

 private:
  Harness& tb_;
  bool allow_gap_ = false;
  uint64_t stamp_tolerance_ = QF_VOTE_STAMP_TOLERANCE_RESET;
  uint64_t gaps_ = 0;
  uint64_t count_ = 0;
  std::optional<unsigned> last_sequence_;
  std::optional<uint64_t> last_telegram_stamp_;
  std::array<std::optional<uint64_t>, 3> last_passage_stamp_;
};

// Record integrity against the stimulus

// A held locked stamp lies on its candidate: within half a candidate of the boundary, plus the one
// tick of a noise-free stamp. Any other stamp of a member lies within the join tolerance.
constexpr double kHeldStampTicks = 21.0;
constexpr double kMemberStampTicks = QF_VOTE_CFG_JOIN_TOLERANCE_RESET;

// What a telegram record vouches for, as found on the stimulus
struct Provenance {
  bool judged = false;
  int64_t repeat = -1;   // repeat whose sync word the fused stamp marks
  int content = -1;      // first entry of the stimulus' telegrams with the record's payload
  std::array<int64_t, kChannels> member_repeat{-1, -1, -1};
};

// Repeat whose sync word lies nearest a block-time stamp of a channel, and the stamp's distance
// from that sync boundary in ticks
inline int64_t repeat_of_stamp(const stim::Generator& generator, int64_t time_offset, double delay_ns, uint64_t stamp,
                               double* error_ticks) {
  const double t_ns = double(static_cast<int64_t>(stamp) + time_offset) * kTickNs - delay_ns;
  const double period = generator.bit_period_ns() * stim::kTelegramBits;
  const int64_t guess = std::llround((t_ns - generator.sync_ns(0)) / period);
  int64_t best = guess;
  for (int64_t k = guess - 1; k <= guess + 1; ++k)
    if (std::fabs(t_ns - generator.sync_ns(k)) < std::fabs(t_ns - generator.sync_ns(best))) best = k;
  if (error_ticks) *error_ticks = (t_ns - generator.sync_ns(best)) / kTickNs;
  return best;
}

inline bool same_telegram(const Record& record, const stim::Payload& payload) {
  return record.payload() == payload && record.received_crc() == stim::payload_crc(payload);
}

// Check that a telegram record vouches only for what was on air. Every agreeing member's stamp must
// mark a sync word sent inside the field, held locked stamps within half a candidate of it, and the
// payload must have been sent in one of the member's own repeats: the `depth` repeats that end with
// the one its stamp marks.
inline Provenance check_integrity(Harness& tb, const stim::Generator& generator, int64_t time_offset,
                                  const std::array<double, kChannels>& delay_ns, const Record& record) {
  Provenance out;
  if (!record.is_telegram() || record.words.size() != tlm::kTelegramRecordWords) return out;
  Checker& checker = tb.checker();
  const unsigned seq = record.sequence();
  out.judged = true;

  const std::vector<stim::Payload>& sent = generator.setup().telegrams;
  for (size_t t = 0; t < sent.size() && out.content < 0; ++t)
    if (same_telegram(record, sent[t])) out.content = static_cast<int>(t);
  checker.check(out.content >= 0, "record %u: payload with header 0x%04X and CRC 0x%08X was never sent", seq,
                static_cast<unsigned>(record.words[10] >> 48), record.received_crc());

  // Place the repeats that the field reached
  const double field_on = generator.field_on_ns();
  const double field_off = generator.field_off_ns();
  const int64_t sync_bits = tlm::kSyncBits;
  const int64_t first_sync = generator.setup().preamble ? stim::kPreambleBits : 0;
  auto on_air = [&](int64_t repeat) {
    return repeat >= 0 && generator.sync_ns(repeat) < field_off && generator.sync_ns(repeat + 1) > field_on;
  };
  auto sync_sent = [&](int64_t repeat) {
    const double end = generator.boundary_ns(first_sync + repeat * stim::kTelegramBits + sync_bits);
    return repeat >= 0 && generator.sync_ns(repeat) >= field_on && end <= field_off;
  };

  const unsigned kept = record.agree() & ~record.prelock() & ~record.stamp_apart() & 7u;
  std::array<double, kChannels> truth{};
  for (int c = 0; c < kChannels; ++c) {
    if (!(record.agree() >> c & 1u)) continue;
    double error = 0.0;
    const int64_t repeat = repeat_of_stamp(generator, time_offset, delay_ns[c], record.channel_stamp(c), &error);
    out.member_repeat[c] = repeat;
    truth[c] = double(record.channel_stamp(c)) - error;
    const bool held = kept >> c & 1u;
    const double limit = held ? kHeldStampTicks : kMemberStampTicks;
    checker.check(std::fabs(error) <= limit, "record %u: channel %d %s stamp %+.1f ticks from the sync of repeat %lld",
                  seq, c, held ? "held locked" : "unheld", error, static_cast<long long>(repeat));
    checker.check(sync_sent(repeat), "record %u: channel %d stamp marks repeat %lld, whose sync word was not on air",
                  seq, c, static_cast<long long>(repeat));

    // The copy holds content of its own repeats only
    const unsigned depth = record.depth(c);
    bool found = false;
    for (int64_t j = repeat; j > repeat - int64_t(depth) && !found; --j)
      found = on_air(j) && same_telegram(record, generator.payload_of(j));
    checker.check(found, "record %u: channel %d copy of depth %u at repeat %lld holds content not sent in repeats "
                  "%lld to %lld",
                  seq, c, depth, static_cast<long long>(repeat), static_cast<long long>(repeat - int64_t(depth) + 1),
                  static_cast<long long>(repeat));
  }

  // The fused stamp marks the members' repeat, and a trusted one lies on its candidate
  const uint8_t from = tlm::record_fused_from(static_cast<uint8_t>(record.agree()),
                                              static_cast<uint8_t>(record.prelock()),
                                              static_cast<uint8_t>(record.stamp_apart()));
  std::vector<double> fused_truths;
  for (int c = 0; c < kChannels; ++c)
    if (from >> c & 1u) fused_truths.push_back(truth[c]);
  std::sort(fused_truths.begin(), fused_truths.end());
  double fused_error = 0.0;
  out.repeat = repeat_of_stamp(generator, time_offset, 0.0, record.fused_stamp(), nullptr);
  if (!fused_truths.empty()) {
    const double centre = fused_truths.size() == 2 ? 0.5 * (fused_truths[0] + fused_truths[1])
                                                   : fused_truths[fused_truths.size() / 2];
    fused_error = double(record.fused_stamp()) - centre;
  }
  const double fused_limit = record.stamp_untrusted() ? kMemberStampTicks : kHeldStampTicks + 0.5;
  checker.check(std::fabs(fused_error) <= fused_limit, "record %u: %s fused stamp %+.1f ticks from its members' sync",
                seq, record.stamp_untrusted() ? "untrusted" : "trusted", fused_error);
  for (int c = 0; c < kChannels; ++c)
    if (out.member_repeat[c] >= 0)
      checker.check(out.member_repeat[c] == out.repeat, "record %u: channel %d stamp marks repeat %lld, W2 repeat %lld",
                    seq, c, static_cast<long long>(out.member_repeat[c]), static_cast<long long>(out.repeat));

  checker.progress("record %u: repeat %lld, telegram %d of the stimulus, agree %s, depths %u/%u/%u, combined %s", seq,
                   static_cast<long long>(out.repeat), out.content, mask_text(record.agree()).c_str(), record.depth(0),
                   record.depth(1), record.depth(2), mask_text(record.combined()).c_str());
  return out;
}

inline Provenance check_integrity(Harness& tb, const Scene& scene, const Record& record) {
  return check_integrity(tb, *scene.generator, scene.time_offset, scene.uncompensated_ns, record);
}

// Write the combiner configuration and apply it. Apply it before a field opens a passage, because
// the load waits for the passage to end.
inline void set_combining(Harness& tb, unsigned depth, unsigned distance = QF_COMB_CFG_DISTANCE_RESET,
                          unsigned step_thresh = QF_COMB_CFG_STEP_THRESH_RESET) {
  const uint32_t value = (depth << QF_COMB_CFG_DEPTH_LSB & QF_COMB_CFG_DEPTH_MASK) |
                         (distance << QF_COMB_CFG_DISTANCE_LSB & QF_COMB_CFG_DISTANCE_MASK) |
                         (step_thresh << QF_COMB_CFG_STEP_THRESH_LSB & QF_COMB_CFG_STEP_THRESH_MASK);
  write_reg(tb, QF_COMB_CFG_OFFSET, value);
  tb.checker().check(apply_config(tb), "combiner configuration not applied");
  const uint32_t shadow = tb.apb_read(QF_COMB_CFG_OFFSET);
  const bool match = tb.apb_read(QF_CFG_STATUS_OFFSET) & QF_CFG_STATUS_MATCH_MASK;
  tb.checker().check(shadow == value && match, "COMB_CFG reads 0x%08X after writing 0x%08X, match %d", shadow, value,
                     match);
  tb.checker().progress("combining at depth %u, distance %u, step threshold %u from cycle %llu", depth, distance,
                        step_thresh, static_cast<unsigned long long>(tb.cycle()));
}

// Comparison of telegram records with the model

struct Compare {
  double stamp_tolerance = 1.0;  // ticks, against the true boundary
  bool check_odometer = true;
  std::vector<double> stamp_errors;
  std::vector<int> matched;  // record index per prediction, -1 when missing
  uint64_t prelock_unchecked = 0;  // records whose prelock mask the model could not predict
  uint64_t stamp_open = 0;         // records whose comparison the model and the record's masks leave open
  uint64_t vote_stamp_tolerance = QF_VOTE_STAMP_TOLERANCE_RESET;
  unsigned apart_expected = 0;      // apart channels over the matched records
  unsigned untrusted_expected = 0;
};

// Match each telegram record with the accepted vote of the nearest sync and compare every word the model fixes
inline void compare_telegrams(Harness& tb, const Scene& scene, const std::vector<Record>& records,
                              const std::vector<const tlm::VoteResult*>& expected,
                              const std::vector<tlm::Odometer>& odometers, Compare& compare) {
  Checker& checker = tb.checker();
  compare.matched.assign(expected.size(), -1);
  const double half_telegram = 512.0 * kCyclesPerBit;
  uint64_t prelock_unchecked = 0;
  for (size_t r = 0; r < records.size(); ++r) {
    const Record& record = records[r];
    if (!record.is_telegram()) continue;

    // Find the prediction of this sync
    int found = -1;
    for (size_t e = 0; e < expected.size(); ++e)
      if (std::fabs(double(record.fused_stamp()) - double(expected[e]->fused)) < half_telegram) found = int(e);
    if (!checker.check(found >= 0, "record %u: telegram at stamp %llu not predicted", record.sequence(),
                       static_cast<unsigned long long>(record.fused_stamp())))
      continue;
    checker.check(compare.matched[found] < 0, "record %u: second record for one telegram", record.sequence());
    compare.matched[found] = int(r);
    const tlm::VoteResult& vote = *expected[found];
    std::vector<uint64_t> words = tlm::telegram_record(vote, static_cast<uint16_t>(record.sequence()),
                                                       odometers.empty() ? tlm::Odometer{} : odometers[found]);
    const unsigned seq = record.sequence();

    // Stamp comparison of the model. Without its lock and hold flags, take the outcomes that the
    // prelock mask allows, and the record's own one only where they differ.
    tlm::StampCheck stamps_want;
    if (vote.stamp_known) {
      stamps_want = tlm::check_stamps(vote.stamp, vote.agree, vote.locked, vote.held, compare.vote_stamp_tolerance);
    } else {
      const uint8_t lock_mask = static_cast<uint8_t>(vote.prelock_known ? vote.prelock : record.prelock());
      const tlm::StampOutcomes outcomes =
          tlm::stamp_outcomes(vote.stamp, vote.agree, lock_mask, compare.vote_stamp_tolerance);
      const uint8_t apart = static_cast<uint8_t>(record.stamp_apart());
      stamps_want = outcomes.outcomes.front();
      if (!outcomes.unique() && outcomes.contains(apart, record.stamp_untrusted())) {
        stamps_want.apart = apart;
        stamps_want.untrusted = record.stamp_untrusted();
        stamps_want.fused_from = tlm::record_fused_from(vote.agree, lock_mask, apart);
        checker.progress("record %u: stamp comparison left open by the prelock mask (%s), record gives %s", seq,
                         outcome_text(outcomes).c_str(), mask_text(apart).c_str());
        ++compare.stamp_open;
      }
    }
    compare.apart_expected += popcount(stamps_want.apart);
    compare.untrusted_expected += stamps_want.untrusted ? 1 : 0;
    checker.check(record.stamp_apart() == stamps_want.apart && record.stamp_untrusted() == stamps_want.untrusted,
                  "record %u: stamp_apart %s untrusted %d, expected %s %d", seq, mask_text(record.stamp_apart()).c_str(),
                  record.stamp_untrusted(), mask_text(stamps_want.apart).c_str(), stamps_want.untrusted);

    // Header and CRC word
    tlm::Header want = tlm::Header::unpack(words[0]);
    want.flags = uint8_t((want.flags & ~(1u << tlm::kFlagStampUntrusted)) |
                         (stamps_want.untrusted ? 1u : 0u) << tlm::kFlagStampUntrusted);
    checker.check(record.type() == want.type && record.length() == want.length && record.flags() == want.flags,
                  "record %u: type %u length %u flags %u, expected %u %u %u", seq, record.type(), record.length(),
                  record.flags(), want.type, want.length, want.flags);
    checker.check(record.member() == want.member && record.crc_ok() == want.crc_ok && record.agree() == want.agree &&
                      record.repeat() == want.repeat && record.outlier() == want.outlier,
                  "record %u: member/crc_ok/agree/repeat/outlier %s %s %s %s %s, expected %s %s %s %s %s", seq,
                  mask_text(record.member()).c_str(), mask_text(record.crc_ok()).c_str(),
                  mask_text(record.agree()).c_str(), mask_text(record.repeat()).c_str(),
                  mask_text(record.outlier()).c_str(), mask_text(want.member).c_str(), mask_text(want.crc_ok).c_str(),
                  mask_text(want.agree).c_str(), mask_text(want.repeat).c_str(), mask_text(want.outlier).c_str());
    checker.check(record.combined() == want.combined, "record %u: combined %s, expected %s", seq,
                  mask_text(record.combined()).c_str(), mask_text(want.combined).c_str());

    // Leave out the W1 pre-lock bits (10:8) where the model has no timing-lock flags
    const uint64_t word1_unknown = vote.prelock_known ? 0 : uint64_t(7) << 8;
    checker.check((record.words[1] & ~word1_unknown) == (words[1] & ~word1_unknown),
                  "record %u: W1 0x%016llx, expected 0x%016llx", seq, static_cast<unsigned long long>(record.words[1]),
                  static_cast<unsigned long long>(words[1]));

    // Compare the prelock masks only where the scene gave the model each bit's timing lock
    const unsigned word1_prelock = static_cast<unsigned>(record.words[1] >> 8) & 0x7u;
    if (vote.prelock_known) {
      checker.check(record.prelock() == want.prelock, "record %u: prelock %s, expected %s", seq,
                    mask_text(record.prelock()).c_str(), mask_text(want.prelock).c_str());
    } else {
      checker.progress("record %u: prelock %s, W1 pre-lock bits %s, not predicted", seq,
                       mask_text(record.prelock()).c_str(), mask_text(word1_prelock).c_str());
      checker.check((word1_prelock & ~vote.joined) == 0 && record.prelock() == (word1_prelock & vote.member),
                    "record %u: W1 pre-lock bits %s for joined %s, header prelock %s for members %s", seq,
                    mask_text(word1_prelock).c_str(), mask_text(vote.joined).c_str(),
                    mask_text(record.prelock()).c_str(), mask_text(vote.member).c_str());
      ++prelock_unchecked;
    }

    // Stamps against the continuous truth
    std::array<double, kChannels> truth{};
    for (int c = 0; c < kChannels; ++c) {
      if (!(vote.joined >> c & 1u)) {
        checker.check(record.channel_stamp(c) == 0 && record.quality(c) == 0,
                      "record %u: channel %d stamp %llu quality %u, expected zero", seq, c,
                      static_cast<unsigned long long>(record.channel_stamp(c)), record.quality(c));
        continue;
      }
      truth[c] = scene.boundary_ticks(c, scene.first_bit[c] + static_cast<int64_t>(vote.index[c]));
      const double error = double(record.channel_stamp(c)) - truth[c];
      compare.stamp_errors.push_back(error);
      checker.check(std::fabs(error) <= compare.stamp_tolerance, "record %u: channel %d stamp %llu, truth %.2f", seq,
                    c, static_cast<unsigned long long>(record.channel_stamp(c)), truth[c]);
      tb.checker().progress("record %u: channel %d stamp error %+.2f ticks", seq, c, error);
    }
    // Fuse the truths of the channels that the model's stamp comparison keeps
    const unsigned fused_from = stamps_want.fused_from;
    std::vector<double> agreeing;
    for (int c = 0; c < kChannels; ++c)
      if (fused_from >> c & 1u) agreeing.push_back(truth[c]);
    std::sort(agreeing.begin(), agreeing.end());
    const double fused_truth = agreeing.size() == 2 ? 0.5 * (agreeing[0] + agreeing[1]) : agreeing[agreeing.size() / 2];
    checker.check(std::fabs(double(record.fused_stamp()) - fused_truth) <= compare.stamp_tolerance + 0.5,
                  "record %u: fused stamp %llu, truth %.2f", seq, static_cast<unsigned long long>(record.fused_stamp()),
                  fused_truth);

    // Disagreement, odometer and payload
    checker.check(record.words[7] == words[7], "record %u: W7 0x%016llx, expected 0x%016llx", seq,
                  static_cast<unsigned long long>(record.words[7]), static_cast<unsigned long long>(words[7]));
    if (compare.check_odometer) {
      checker.check(record.odometer_count() == static_cast<uint32_t>(words[8]), "record %u: odometer count %u, expected %u",
                    seq, record.odometer_count(), static_cast<uint32_t>(words[8]));
      // With no pulse yet the stamp stays zero; otherwise it is the pulse's own cycle in block time
      const int64_t want = words[8] == 0 ? 0 : int64_t(words[9]) - scene.time_offset;
      checker.check(std::llabs(int64_t(record.odometer_stamp()) - want) <= 1, "record %u: odometer stamp %llu, expected %lld",
                    seq, static_cast<unsigned long long>(record.odometer_stamp()), static_cast<long long>(want));
    }
    int payload_errors = 0;
    for (int j = 0; j < tlm::kPayloadWords; ++j) payload_errors += record.words[10 + j] != words[10 + j];
    checker.check(payload_errors == 0, "record %u: %d payload words differ", seq, payload_errors);
  }
  if (prelock_unchecked)
    checker.progress("prelock masks of %llu telegram records not compared with the model, the scene gives no "
                     "timing-lock flags",
                     static_cast<unsigned long long>(prelock_unchecked));
  compare.prelock_unchecked += prelock_unchecked;
}

// Report missing predictions, with the truth of each
inline void check_all_delivered(Harness& tb, const std::vector<const tlm::VoteResult*>& expected,
                                const Compare& compare, size_t skip_last = 0) {
  for (size_t e = 0; e + skip_last < expected.size(); ++e)
    tb.checker().check(compare.matched[e] >= 0, "telegram with sync stamp %llu (agree %s) has no record",
                       static_cast<unsigned long long>(expected[e]->fused), mask_text(expected[e]->agree).c_str());
}

// Pull every record the harness collected, checking the invariants on each
inline std::vector<Record> collect(Harness& tb, Invariants& invariants) {
  std::vector<Record> out;
  while (!tb.records().empty()) {
    out.push_back(std::move(tb.records().front()));
    tb.records().pop_front();
    invariants.check(out.back());
    const Record& record = out.back();
    tb.checker().progress("record %u type %u at cycle %llu", record.sequence(), record.type(),
                          static_cast<unsigned long long>(record.last_cycle));
  }
  return out;
}

// Run in slices, reporting progress
inline void run(Harness& tb, uint64_t cycles, const char* what) {
  const uint64_t slice = 250000;
  for (uint64_t done = 0; done < cycles;) {
    const uint64_t now = std::min(slice, cycles - done);
    tb.step(now);
    done += now;
    tb.checker().progress("%s: cycle %llu", what, static_cast<unsigned long long>(tb.cycle()));
  }
}

inline uint64_t ns_to_cycle(double ns) { return static_cast<uint64_t>(std::ceil(ns / kTickNs)); }

// Bit period of a transponder whose carrier is off by offset_hz
inline double bit_period_ns(double offset_hz) {
  return stim::kCarrierCyclesPerBit / (stim::kCarrierHz + offset_hz) * 1e9;
}

// Run to an absolute cycle, if it is still ahead
inline void run_until(Harness& tb, uint64_t cycle, const char* what) {
  if (cycle > tb.cycle()) run(tb, cycle - tb.cycle(), what);
}

// Step until the stream has been idle for 2,000 cycles
inline void drain(Harness& tb, uint64_t max_cycles) {
  uint64_t idle = 0;
  tb.step_until(
      [&] {
        idle = tb.dut().tvalid_o ? 0 : idle + 1;
        return idle > 2000;
      },
      max_cycles);
}

}  // namespace qf::flow
