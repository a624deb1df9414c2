// Safety monitor model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>

namespace qf::tlm {

namespace mon {

constexpr int kChannels = 3;
constexpr int kChanBits = 8;
constexpr uint64_t kCyclesPerBit = 640;
constexpr int kLevelMax = 255;

// Fault word bits
constexpr int kAdc = 0;
constexpr int kLock = 1;
constexpr int kCrc = 2;
constexpr int kMissing = 3;
constexpr int kContent = 4;
constexpr int kSelfTest = 5;
constexpr int kPassage = 6;
constexpr int kStamp = 7;
constexpr int kWatchdog = 24;
constexpr int kOverflow = 25;
constexpr int kOverdue = 26;
constexpr int kSelfTestOutside = 27;
constexpr int kStrobe = 28;
constexpr uint32_t kChanFaultMask = 0xFF;
constexpr uint32_t kDefinedBits = 0x1FFFFFFFu;
constexpr uint16_t kStuckMask = 0x0FFF;
constexpr uint16_t kEarlyMax = 0xFFFF;

constexpr uint32_t chan_bit(int channel, int bit) { return 1u << (kChanBits * channel + bit); }

// Counts in the order of the status level fields
enum Count { kCountAdc = 0, kCountLock = 1, kCountCrc = 2, kCountMissing = 3, kCountStamp = 4, kCounts = 5 };
constexpr std::array<int, kCounts> kCountFault = {kAdc, kLock, kCrc, kMissing, kStamp};

enum PassKind : uint8_t { kPassEntry = 0, kPassExit = 1, kPassStopped = 2 };

constexpr uint8_t kRecTelegram = 1;

}  // namespace mon

struct MonitorConfig {
  uint8_t adc_limit = 1;
  uint8_t lock_limit = 4;
  uint8_t crc_limit = 4;
  uint8_t missing_limit = 4;
  uint16_t leak_period = 8192;
  uint32_t watchdog_time = 3072;
  uint32_t spread_limit = 3'200'000;
  uint32_t overdue_time = 0;
  uint32_t safe_mask = 0x0900'0000u;
  uint8_t leak_telegrams = 1;
  uint8_t stamp_limit = 4;

  uint8_t limit(int count) const {
    const std::array<uint8_t, mon::kCounts> limits = {adc_limit, lock_limit, crc_limit, missing_limit, stamp_limit};
    return limits[count];
  }
};

struct MonitorResult {
  bool valid = false;
  bool accepted = false;
  bool selftest = false;
  uint8_t eligible = 0;
  uint8_t joined = 0;
  uint8_t member = 0;
  uint8_t crc_ok = 0;
  uint8_t agree = 0;
  uint8_t expect_match = 0;
  uint8_t stamp_apart = 0;
  uint8_t combined = 0;  // members whose copy is combined, never a content fault
};

struct MonitorPassEvent {
  bool valid = false;
  uint8_t kind = mon::kPassEntry;
  uint64_t stamp = 0;
};

// Every input of one cycle
struct MonitorInputs {
  MonitorConfig cfg;
  uint8_t chan_enable = 7;
  std::array<uint16_t, mon::kChannels> stuck_mask{};
  uint8_t frozen = 0;
  uint8_t clip_fault = 0;
  std::array<uint16_t, mon::kChannels> strobe_early_count{};
  uint8_t cr_ev_lock_loss = 0;
  uint8_t st_ev_lock_loss = 0;
  uint8_t chan_open = 0;
  bool passage_active = false;
  std::array<MonitorPassEvent, mon::kChannels> pass_event{};
  MonitorResult result;
  bool selftest_outside = false;
  bool inj_ev_done = false;
  bool inj_ev_abort = false;
  uint8_t inj_last_pass = 0;
  uint8_t inj_last_fail = 0;
  bool ev_drop = false;
  bool tvalid = false;
  bool tready = false;
  bool tlast = false;
  uint64_t tdata = 0;
  uint32_t fault_clear = 0;
};

struct MonitorOutputs {
  uint32_t fault = 0;
  uint8_t healthy = 7;
  bool safe_state = true;
  bool ev_fault = false;
  std::array<std::array<uint8_t, mon::kCounts>, mon::kChannels> level{};

  bool operator==(const MonitorOutputs& other) const {
    return fault == other.fault && healthy == other.healthy && safe_state == other.safe_state &&
           ev_fault == other.ev_fault && level == other.level;
  }
  bool operator!=(const MonitorOutputs& other) const { return !(*this == other); }
};

// Cycle model of the monitor. Call outputs() for what the current cycle shows, then
// clock() with the inputs of that cycle to move to the next one.
class MonitorModel {
 public:
  MonitorModel() { reset(); }

  void reset() {
    out_ = MonitorOutputs{};
    out_.healthy = 7;
    out_.safe_state = true;
    registered_ = MonitorInputs{};
    registered_.chan_enable = 0;
    older_ = registered_;
    cycle_ = 0;
    leak_count_ = 0;
    good_count_.fill(0);
    healthy_before_ = 7;
    run_.fill(false);
    seen_ = 0;
    entry_.fill(Stamp{});
    exit_.fill(Stamp{});
    active_before_ = false;
    evaluate_at_ = kNever;
    passage_fire_ = {0, 0};
    in_record_ = false;
    telegram_record_ = false;
    watchdog_count_ = 0;
    watchdog_fire_ = false;
    watchdog_opened_ = false;
    watchdog_fed_ = false;
    watchdog_spent_ = false;
    overdue_count_ = 0;
    overdue_held_ = false;
    overdue_still_ = false;
  }

  const MonitorOutputs& outputs() const { return out_; }
  uint64_t cycle() const { return cycle_; }

  // Rules that fired in the last update cycle
  uint32_t last_fire() const { return last_fire_; }

  void clock(const MonitorInputs& in) {
    const MonitorInputs& seen = registered_;
    const MonitorInputs& before = older_;
    uint32_t fire = 0;
    uint32_t renew = 0;
    const uint32_t clear = in.fault_clear;

    // Bit tick and leak
    bool leak = false;
    const bool tick = cycle_ % mon::kCyclesPerBit == mon::kCyclesPerBit - 1;
    if (in.cfg.leak_period == 0) {
      leak_count_ = 0;
    } else if (tick) {
      const uint32_t next = leak_count_ + 1;
      if (next >= in.cfg.leak_period) {
        leak = true;
        leak_count_ = 0;
      } else {
        leak_count_ = next;
      }
    }

    // Counted events of the registered inputs
    std::array<std::array<uint8_t, mon::kCounts>, mon::kChannels> level = out_.level;
    for (int c = 0; c < mon::kChannels; ++c) {
      const uint8_t bit = uint8_t(1u << c);
      const bool open = seen.chan_open & bit;
      const MonitorResult& r = seen.result;

      // Leak on the channel's own good telegrams, or on time while that is off. A telegram whose
      // stamp of this channel is apart is not a good one, so the stamp count can rise.
      const bool good =
          r.valid && r.accepted && !r.selftest && (r.member & r.crc_ok & r.agree & bit) && !(r.stamp_apart & bit);
      bool chan_leak = leak;
      if (in.cfg.leak_telegrams != 0) {
        chan_leak = good && good_count_[c] + 1u >= in.cfg.leak_telegrams;
        if (chan_leak)
          good_count_[c] = 0;
        else if (good)
          ++good_count_[c];
      } else {
        good_count_[c] = 0;
      }
      std::array<bool, mon::kCounts> event{};
      const bool stuck_rise = (seen.stuck_mask[c] & ~before.stuck_mask[c] & mon::kStuckMask) != 0;
      const bool frozen_rise = (seen.frozen & ~before.frozen & bit) != 0;
      const bool clip_rise = (seen.clip_fault & ~before.clip_fault & bit) != 0;
      event[mon::kCountAdc] = stuck_rise || frozen_rise || clip_rise;
      event[mon::kCountLock] = open && ((seen.cr_ev_lock_loss | seen.st_ev_lock_loss) & bit);
      event[mon::kCountCrc] = r.valid && (r.joined & bit) && !(r.crc_ok & bit) && open && (r.crc_ok & ~bit & 7);
      event[mon::kCountMissing] =
          r.valid && r.accepted && (r.eligible & bit) && open && !((r.joined & bit) && (r.crc_ok & bit));
      event[mon::kCountStamp] = r.valid && r.accepted && (r.stamp_apart & bit);
      for (int k = 0; k < mon::kCounts; ++k) {
        const int old = out_.level[c][k];
        const int e = event[k] ? 1 : 0;
        const uint32_t fault_bit = mon::chan_bit(c, mon::kCountFault[k]);
        const int d = (chan_leak && old > 0) ? 1 : 0;
        const uint8_t limit = in.cfg.limit(k);
        if (e && limit != 0 && std::min(mon::kLevelMax, old + e - d) >= limit) fire |= fault_bit;
        const int base = (clear & out_.fault & fault_bit) ? 0 : old;
        const int d2 = (chan_leak && base > 0) ? 1 : 0;
        level[c][k] = static_cast<uint8_t>(std::min(mon::kLevelMax, base + e - d2));
      }

      // Window results that stay set renew a cleared ADC bit
      const bool held = ((seen.stuck_mask[c] & mon::kStuckMask) != 0) || (seen.frozen & bit) || (seen.clip_fault & bit);
      if (held && in.cfg.adc_limit != 0) renew |= mon::chan_bit(c, mon::kAdc);

      // Content at once
      if (r.valid && r.accepted && (r.member & bit) && (r.crc_ok & bit) && !(r.agree & bit) && !(r.combined & bit))
        fire |= mon::chan_bit(c, mon::kContent);

      // Self-test run, judged before a clear of its bit
      const bool finished = seen.inj_ev_done && !seen.inj_ev_abort;
      const bool run_clear = clear & out_.fault & mon::chan_bit(c, mon::kSelfTest);
      bool run = run_clear ? false : run_[c];
      if (finished && (seen.inj_last_fail & bit)) {
        if (run_[c]) fire |= mon::chan_bit(c, mon::kSelfTest);
        run = true;
      } else if (finished && (seen.inj_last_pass & bit)) {
        run = false;
      }
      run_[c] = run;
    }

    // Block inputs
    if (seen.ev_drop) fire |= 1u << mon::kOverflow;
    if (seen.selftest_outside) fire |= 1u << mon::kSelfTestOutside;
    if (seen.strobe_early_count != before.strobe_early_count) fire |= 1u << mon::kStrobe;
    for (int c = 0; c < mon::kChannels; ++c)
      if (seen.strobe_early_count[c] == mon::kEarlyMax) renew |= 1u << mon::kStrobe;

    // A clear of a bit whose cause persists meets a new firing
    fire |= renew & out_.fault & clear;

    // Timers and the passage check, each firing in its own delayed update cycle
    if (watchdog_fire_) fire |= 1u << mon::kWatchdog;
    if (overdue(in, seen)) fire |= 1u << mon::kOverdue;
    fire |= passage_fire_[0];
    watchdog_fire_ = watchdog(in);
    passage_fire_[0] = passage_fire_[1];
    passage_fire_[1] = passage(in);

    // Fault word, health and safe state of the next cycle
    MonitorOutputs next;
    next.fault = (out_.fault & ~clear) | fire;
    next.fault &= mon::kDefinedBits;
    next.ev_fault = (fire & (~out_.fault | clear) & mon::kDefinedBits) != 0;
    next.healthy = healthy_of(next.fault);
    next.level = level;
    const unsigned healthy_enabled = __builtin_popcount(in.chan_enable & out_.healthy & 7u);
    next.safe_state = (out_.fault & in.cfg.safe_mask) != 0 || healthy_enabled < 2;
    last_fire_ = fire;

    healthy_before_ = out_.healthy;
    out_ = next;
    older_ = registered_;
    registered_ = in;
    ++cycle_;
  }

  static uint8_t healthy_of(uint32_t fault) {
    uint8_t healthy = 0;
    for (int c = 0; c < mon::kChannels; ++c)
      if (!((fault >> (mon::kChanBits * c)) & mon::kChanFaultMask)) healthy |= uint8_t(1u << c);
    return healthy;
  }

  // Largest signed distance check of two stamps
  static bool apart(uint64_t a, uint64_t b, uint32_t limit) {
    const int64_t diff = static_cast<int64_t>(a - b);
    const uint64_t magnitude = diff < 0 ? 0 - static_cast<uint64_t>(diff) : static_cast<uint64_t>(diff);
    return magnitude > limit;
  }

  // Channels at fault among those holding a stamp
  static uint8_t spread_fault(const std::array<uint64_t, mon::kChannels>& stamp, uint8_t holding, uint32_t limit) {
    std::array<int, mon::kChannels> disagreeing{};
    int others = __builtin_popcount(holding) - 1;
    for (int a = 0; a < mon::kChannels; ++a)
      for (int b = 0; b < mon::kChannels; ++b)
        if (a != b && (holding >> a & 1u) && (holding >> b & 1u) && apart(stamp[a], stamp[b], limit)) ++disagreeing[a];
    uint8_t against_all = 0;
    uint8_t against_some = 0;
    for (int c = 0; c < mon::kChannels; ++c) {
      if (!(holding >> c & 1u) || disagreeing[c] == 0) continue;
      against_some |= uint8_t(1u << c);
      if (disagreeing[c] == others) against_all |= uint8_t(1u << c);
    }
    return against_all ? against_all : against_some;
  }

 private:
  static constexpr uint64_t kNever = ~0ull;

  struct Stamp {
    bool valid = false;
    uint64_t value = 0;
  };

  // Telegram records ending on the stream, then the watchdog timer
  bool watchdog(const MonitorInputs& in) {
    bool telegram_end = false;
    if (in.tvalid && in.tready) {
      if (!in_record_) {
        in_record_ = true;
        telegram_record_ = (in.tdata >> 60) == mon::kRecTelegram;
      }
      if (in.tlast) {
        telegram_end = telegram_record_;
        in_record_ = false;
      }
    }
    // A passage that has ended keeps the timer running until a telegram record or one expiry
    const bool rising = in.passage_active && !active_before_;
    if (rising) {
      watchdog_opened_ = true;
      watchdog_fed_ = false;
      watchdog_spent_ = false;
    }
    if (telegram_end) watchdog_fed_ = true;
    const bool running =
        in.passage_active || (watchdog_opened_ && !watchdog_fed_ && !watchdog_spent_);

    bool expired = false;
    const uint64_t span = uint64_t(in.cfg.watchdog_time) * mon::kCyclesPerBit;
    if (!running || in.cfg.watchdog_time == 0) {
      watchdog_count_ = 0;
    } else if (rising || telegram_end) {
      watchdog_count_ = 0;
    } else if (++watchdog_count_ >= span) {
      expired = true;
      watchdog_count_ = 0;
      if (!in.passage_active) watchdog_spent_ = true;
    }
    return expired;
  }

  // Overdue timer in update cycles, standing still while the registered passage_active is high
  bool overdue(const MonitorInputs& in, const MonitorInputs& seen) {
    // Judged over the channels enabled and healthy in the cycle of ev_done, two of which must pass
    const uint8_t judged = seen.chan_enable & healthy_before_ & 7u;
    const bool passed = seen.inj_ev_done && !seen.inj_ev_abort && (seen.inj_last_fail & judged) == 0 &&
                        __builtin_popcount(seen.inj_last_pass & judged) >= 2;
    const bool still = seen.passage_active;
    bool expired = false;
    if (in.cfg.overdue_time == 0) {
      overdue_count_ = 0;
      overdue_held_ = true;
    } else if (cycle_ == 0 || overdue_held_ || passed) {
      overdue_count_ = 0;
      overdue_held_ = false;
    } else {
      if (!overdue_still_) ++overdue_count_;
      if (!still && overdue_count_ % mon::kCyclesPerBit == 0 &&
          overdue_count_ >= uint64_t(in.cfg.overdue_time) * mon::kCyclesPerBit) {
        expired = true;
        overdue_count_ = 0;
      }
    }
    overdue_still_ = still;
    return expired;
  }

  // Passage flags and stamps, with the FaultPassage bits of an evaluation cycle
  uint32_t passage(const MonitorInputs& in) {
    uint8_t fault = 0;
    if (cycle_ == evaluate_at_) {
      const uint8_t included = in.chan_enable & out_.healthy & 7u;
      std::array<uint64_t, mon::kChannels> entries{};
      std::array<uint64_t, mon::kChannels> exits{};
      uint8_t has_entry = 0;
      uint8_t has_exit = 0;
      for (int c = 0; c < mon::kChannels; ++c) {
        const uint8_t bit = uint8_t(1u << c);
        if (!(included & bit)) continue;
        if (!(seen_ & bit)) fault |= bit;
        if (entry_[c].valid) {
          has_entry |= bit;
          entries[c] = entry_[c].value;
        }
        if (exit_[c].valid) {
          has_exit |= bit;
          exits[c] = exit_[c].value;
        }
      }
      fault |= spread_fault(entries, has_entry, in.cfg.spread_limit);
      fault |= spread_fault(exits, has_exit, in.cfg.spread_limit);
      seen_ = 0;
      entry_.fill(Stamp{});
      exit_.fill(Stamp{});
      evaluate_at_ = kNever;
    }

    // Gather this cycle's inputs for the next evaluation
    if (in.passage_active) seen_ |= in.chan_open & 7u;
    for (int c = 0; c < mon::kChannels; ++c) {
      const MonitorPassEvent& event = in.pass_event[c];
      if (!event.valid) continue;
      if (event.kind == mon::kPassEntry) {
        entry_[c] = {true, event.stamp};
        exit_[c] = Stamp{};
      } else if (event.kind == mon::kPassExit) {
        exit_[c] = {true, event.stamp};
      }
    }
    if (active_before_ && !in.passage_active) evaluate_at_ = cycle_ + 64;
    active_before_ = in.passage_active;

    uint32_t bits = 0;
    for (int c = 0; c < mon::kChannels; ++c)
      if (fault >> c & 1u) bits |= mon::chan_bit(c, mon::kPassage);
    return bits;
  }

  MonitorOutputs out_;
  MonitorInputs registered_;
  MonitorInputs older_;
  uint64_t cycle_ = 0;
  uint32_t leak_count_ = 0;
  std::array<uint32_t, mon::kChannels> good_count_{};
  uint8_t healthy_before_ = 7;
  std::array<bool, mon::kChannels> run_{};
  uint8_t seen_ = 0;
  std::array<Stamp, mon::kChannels> entry_{};
  std::array<Stamp, mon::kChannels> exit_{};
  bool active_before_ = false;
  uint64_t evaluate_at_ = kNever;
  std::array<uint32_t, 2> passage_fire_{};
  bool in_record_ = false;
  bool telegram_record_ = false;
  uint64_t watchdog_count_ = 0;
  bool watchdog_fire_ = false;
  bool watchdog_opened_ = false;
  bool watchdog_fed_ = false;
  bool watchdog_spent_ = false;
  uint64_t overdue_count_ = 0;
  bool overdue_held_ = false;
  bool overdue_still_ = false;
  uint32_t last_fire_ = 0;
};

}  // namespace qf::tlm
