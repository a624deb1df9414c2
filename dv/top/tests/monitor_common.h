// Helpers of the safety monitor tests at the top level

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vqf_top.h"
#include "tests/flow_common.h"
#include "tlm/qf_tlm_monitor.h"

namespace qf::montest {

using flow::field;
using flow::write_reg;
namespace mon = tlm::mon;

constexpr uint64_t kBit = mon::kCyclesPerBit;
// A frozen channel is flagged when the front end closes its first 4,096-sample window
constexpr uint64_t kFirstWindowEnd = 4096 * kCyclesPerStrobe + 20;
constexpr uint64_t kVoteDelay = 100;  // from the voter's start cycle to its result, generous

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Monitor state as the host reads it

struct HostView {
  uint32_t fault = 0;
  uint8_t healthy = 0;
  bool safe_state = false;
  std::array<std::array<uint8_t, mon::kCounts>, mon::kChannels> level{};
};

// Levels of one channel as adc/lock/crc/missing/stamp
inline std::string level_text(const std::array<uint8_t, mon::kCounts>& level) {
  std::string text;
  for (int k = 0; k < mon::kCounts; ++k) text += (k ? "/" : "") + std::to_string(level[k]);
  return text;
}

inline HostView read_monitor(Harness& tb) {
  HostView view;
  view.fault = tb.apb_read(QF_FAULT_OFFSET);
  const uint32_t status = tb.apb_read(QF_MON_STATUS_OFFSET);
  view.healthy = static_cast<uint8_t>(field(status, QF_MON_STATUS_HEALTHY_MASK, QF_MON_STATUS_HEALTHY_LSB));
  view.safe_state = field(status, QF_MON_STATUS_SAFE_STATE_MASK, QF_MON_STATUS_SAFE_STATE_LSB);
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t level = tb.apb_read(QF_MON_LEVEL_OFFSET(c));
    view.level[c][mon::kCountAdc] = static_cast<uint8_t>(field(level, QF_MON_LEVEL_ADC_MASK, QF_MON_LEVEL_ADC_LSB));
    view.level[c][mon::kCountLock] = static_cast<uint8_t>(field(level, QF_MON_LEVEL_LOCK_MASK, QF_MON_LEVEL_LOCK_LSB));
    view.level[c][mon::kCountCrc] = static_cast<uint8_t>(field(level, QF_MON_LEVEL_CRC_MASK, QF_MON_LEVEL_CRC_LSB));
    view.level[c][mon::kCountMissing] =
        static_cast<uint8_t>(field(level, QF_MON_LEVEL_MISSING_MASK, QF_MON_LEVEL_MISSING_LSB));
  }
  const uint32_t stamp = tb.apb_read(QF_MON_STAMP_LEVEL_OFFSET);
  view.level[0][mon::kCountStamp] =
      static_cast<uint8_t>(field(stamp, QF_MON_STAMP_LEVEL_CHAN0_MASK, QF_MON_STAMP_LEVEL_CHAN0_LSB));
  view.level[1][mon::kCountStamp] =
      static_cast<uint8_t>(field(stamp, QF_MON_STAMP_LEVEL_CHAN1_MASK, QF_MON_STAMP_LEVEL_CHAN1_LSB));
  view.level[2][mon::kCountStamp] =
      static_cast<uint8_t>(field(stamp, QF_MON_STAMP_LEVEL_CHAN2_MASK, QF_MON_STAMP_LEVEL_CHAN2_LSB));
  tb.checker().progress("monitor: fault %08X healthy %s safe %d levels %s %s %s", view.fault,
                        flow::mask_text(view.healthy).c_str(), view.safe_state, level_text(view.level[0]).c_str(),
                        level_text(view.level[1]).c_str(), level_text(view.level[2]).c_str());
  return view;
}

// Compare what the host reads with the model, levels only where the model can fix them
inline void check_view(Harness& tb, const HostView& got, const tlm::MonitorOutputs& want, const char* when,
                       bool levels = true) {
  Checker& checker = tb.checker();
  checker.check(got.fault == want.fault, "%s: FAULT %08X, expected %08X", when, got.fault, want.fault);
  checker.check(got.healthy == want.healthy, "%s: healthy %s, expected %s", when, flow::mask_text(got.healthy).c_str(),
                flow::mask_text(want.healthy).c_str());
  checker.check(got.safe_state == want.safe_state, "%s: safe state %d, expected %d", when, got.safe_state,
                want.safe_state);
  checker.check(tb.dut().safe_state_o == want.safe_state, "%s: safe_state_o %d, expected %d", when,
                tb.dut().safe_state_o, want.safe_state);
  if (!levels) return;
  for (int c = 0; c < kChannels; ++c)
    checker.check(got.level[c] == want.level[c], "%s: channel %d levels %s, expected %s", when, c,
                  level_text(got.level[c]).c_str(), level_text(want.level[c]).c_str());
}

// Monitor configuration through the shadow registers and one apply
inline void configure(Harness& tb, const tlm::MonitorConfig& cfg) {
  write_reg(tb, QF_MON_LIMIT_OFFSET,
            uint32_t(cfg.adc_limit) << QF_MON_LIMIT_ADC_LSB | uint32_t(cfg.lock_limit) << QF_MON_LIMIT_LOCK_LSB |
                uint32_t(cfg.crc_limit) << QF_MON_LIMIT_CRC_LSB |
                uint32_t(cfg.missing_limit) << QF_MON_LIMIT_MISSING_LSB);
  write_reg(tb, QF_MON_LEAK_OFFSET,
            uint32_t(cfg.leak_period) << QF_MON_LEAK_PERIOD_LSB |
                uint32_t(cfg.leak_telegrams) << QF_MON_LEAK_TELEGRAMS_LSB);
  write_reg(tb, QF_MON_WATCHDOG_OFFSET, cfg.watchdog_time);
  write_reg(tb, QF_MON_SPREAD_OFFSET, cfg.spread_limit);
  write_reg(tb, QF_MON_OVERDUE_OFFSET, cfg.overdue_time);
  write_reg(tb, QF_MON_SAFE_MASK_OFFSET, cfg.safe_mask);
  write_reg(tb, QF_MON_STAMP_OFFSET, uint32_t(cfg.stamp_limit) << QF_MON_STAMP_LIMIT_LSB);
  tb.checker().check(flow::apply_config(tb), "monitor configuration not applied");
  tb.checker().progress("monitor configured: limits %u %u %u %u %u, leak %u, watchdog %u, mask %08X at cycle %llu",
                        cfg.adc_limit, cfg.lock_limit, cfg.crc_limit, cfg.missing_limit, cfg.stamp_limit,
                        cfg.leak_period, cfg.watchdog_time, cfg.safe_mask, ull(tb.cycle()));
}

// Watch safe_state_o in every cycle and remember its edges
class SafeWatch {
 public:
  explicit SafeWatch(Harness& tb) {
    tb.add_monitor([this](Harness& h) {
      const bool level = h.dut().safe_state_o;
      if (level != last_) (level ? rises_ : falls_).push_back(h.cycle());
      last_ = level;
    });
  }
  void forget() {
    rises_.clear();
    falls_.clear();
  }
  const std::vector<uint64_t>& rises() const { return rises_; }
  const std::vector<uint64_t>& falls() const { return falls_; }
  bool level() const { return last_; }

 private:
  bool last_ = true;
  std::vector<uint64_t> rises_;
  std::vector<uint64_t> falls_;
};

// Record handshakes on the stream, for the watchdog's side of the model
class StreamWatch {
 public:
  struct End {
    uint64_t first = 0;
    uint64_t last = 0;
    unsigned type = 0;
  };

  explicit StreamWatch(Harness& tb) {
    tb.add_monitor([this](Harness& h) {
      // A record the harness completed in the cycle just clocked is the last one in its list
      if (h.records().empty()) return;
      const Record& record = h.records().back();
      if (record.last_cycle + 1 == h.cycle()) ends_.push_back({record.first_cycle, record.last_cycle, record.type()});
    });
  }
  const std::vector<End>& ends() const { return ends_; }

 private:
  std::vector<End> ends_;
};

// The monitor model driven by inputs rebuilt from the scene and the stream

class Replay {
 public:
  explicit Replay(const tlm::MonitorConfig& cfg, uint8_t enable = 7) {
    base_.cfg = cfg;
    base_.chan_enable = enable;
  }

  tlm::MonitorModel& model() { return model_; }
  tlm::MonitorInputs& base() { return base_; }

  // One-cycle inputs at a given cycle
  void at(uint64_t cycle, std::function<void(tlm::MonitorInputs&, const tlm::MonitorOutputs&)> event) {
    events_[cycle].push_back(std::move(event));
  }
  // Level inputs over a cycle range [from, to)
  void open(int channel, uint64_t from, uint64_t to) { open_[channel].push_back({from, to}); }
  void active(uint64_t from, uint64_t to) { active_.push_back({from, to}); }

  // A frozen window result from the given cycle on
  void adc_fault(uint64_t cycle, int channel) { frozen_[channel].push_back({cycle, ~0ull}); }

  // A dropped strobe, seen by every channel's count
  void strobe_dropped(uint64_t cycle) {
    dropped_.push_back(cycle);
  }

  // A vote outcome, without the channels that are not eligible when it is decided
  void vote(uint64_t cycle, const tlm::VoteResult& vote) {
    at(cycle, [vote](tlm::MonitorInputs& in, const tlm::MonitorOutputs& out) {
      tlm::MonitorResult& r = in.result;
      const uint8_t eligible = in.chan_enable & out.healthy & 7u;
      r.valid = true;
      r.eligible = eligible;
      r.joined = vote.joined & eligible;
      r.member = vote.member & eligible;
      r.crc_ok = vote.crc_ok & eligible;
      r.agree = vote.agree & eligible;
      r.stamp_apart = vote.stamp_apart & eligible;
      r.accepted = vote.accepted;
    });
  }

  void record(const StreamWatch::End& end) {
    const unsigned type = end.type;
    at(end.first, [type](tlm::MonitorInputs& in, const tlm::MonitorOutputs&) {
      in.tvalid = true;
      in.tready = true;
      in.tdata = uint64_t(type) << 60;
    });
    at(end.last, [](tlm::MonitorInputs& in, const tlm::MonitorOutputs&) {
      in.tvalid = true;
      in.tready = true;
      in.tlast = true;
    });
  }

  // A new configuration from the given cycle on
  void configure_at(uint64_t cycle, const tlm::MonitorConfig& cfg) { configs_.push_back({cycle, cfg}); }

  void clear(uint64_t cycle, uint32_t bits) {
    at(cycle, [bits](tlm::MonitorInputs& in, const tlm::MonitorOutputs&) { in.fault_clear |= bits; });
  }

  // Advance the model to the start of the given cycle
  const tlm::MonitorOutputs& run_to(uint64_t cycle) {
    while (model_.cycle() < cycle) {
      const uint64_t now = model_.cycle();
      tlm::MonitorInputs in = base_;
      for (const auto& change : configs_)
        if (now >= change.first) in.cfg = change.second;
      in.chan_open = 0;
      for (int c = 0; c < kChannels; ++c)
        for (const auto& range : open_[c])
          if (now >= range.first && now < range.second) in.chan_open |= uint8_t(1u << c);
      in.passage_active = false;
      for (const auto& range : active_)
        if (now >= range.first && now < range.second) in.passage_active = true;
      for (int c = 0; c < kChannels; ++c)
        for (const auto& range : frozen_[c])
          if (now >= range.first && now < range.second) in.frozen |= uint8_t(1u << c);
      uint16_t early = 0;
      for (uint64_t cycle : dropped_)
        if (now >= cycle && early < 0xFFFF) ++early;
      in.strobe_early_count.fill(early);
      auto found = events_.find(now);
      if (found != events_.end())
        for (auto& event : found->second) event(in, model_.outputs());
      model_.clock(in);
    }
    return model_.outputs();
  }

 private:
  tlm::MonitorModel model_;
  tlm::MonitorInputs base_;
  std::map<uint64_t, std::vector<std::function<void(tlm::MonitorInputs&, const tlm::MonitorOutputs&)>>> events_;
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, kChannels> open_;
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, kChannels> frozen_;
  std::vector<uint64_t> dropped_;
  std::vector<std::pair<uint64_t, tlm::MonitorConfig>> configs_;
  std::vector<std::pair<uint64_t, uint64_t>> active_;
};

// Reset values of the monitor registers
inline tlm::MonitorConfig reset_config() {
  tlm::MonitorConfig cfg;
  cfg.adc_limit = QF_MON_LIMIT_ADC_RESET;
  cfg.lock_limit = QF_MON_LIMIT_LOCK_RESET;
  cfg.crc_limit = QF_MON_LIMIT_CRC_RESET;
  cfg.missing_limit = QF_MON_LIMIT_MISSING_RESET;
  cfg.leak_period = QF_MON_LEAK_PERIOD_RESET;
  cfg.leak_telegrams = QF_MON_LEAK_TELEGRAMS_RESET;
  cfg.watchdog_time = QF_MON_WATCHDOG_TIME_RESET;
  cfg.spread_limit = QF_MON_SPREAD_LIMIT_RESET;
  cfg.overdue_time = QF_MON_OVERDUE_TIME_RESET;
  cfg.safe_mask = QF_MON_SAFE_MASK_MASK_RESET;
  cfg.stamp_limit = QF_MON_STAMP_LIMIT_RESET;
  return cfg;
}

// A receiver with no field: noise on every channel, below the passage thresholds
inline flow::Scene quiet_scene(std::mt19937_64& rng) {
  flow::Scene scene = flow::Scene::clean(rng, 0.0);
  scene.setup.start_ns = 1e12;
  for (int c = 0; c < kChannels; ++c) {
    scene.setup.channel[c].noise = true;
    scene.setup.channel[c].ebn0_db = 30.0;
  }
  return scene;
}

// End the field a few bits after the CRC of the given telegram
inline void end_after(flow::Scene& scene, int telegrams) {
  const int64_t bits = (scene.setup.preamble ? stim::kPreambleBits : 0) + int64_t(telegrams) * stim::kTelegramBits + 4;
  const double period = stim::kCarrierCyclesPerBit / (stim::kCarrierHz + scene.setup.carrier_offset_hz) * 1e9;
  scene.setup.field_off_ns = scene.setup.start_ns + bits * period;
}

// Open state of a clean channel: from the field onset to its end, with room for the hold counts
inline std::pair<uint64_t, uint64_t> field_window(const flow::Scene& scene) {
  const uint64_t on = flow::ns_to_cycle(scene.generator->field_on_ns()) + 4000;
  const uint64_t off = flow::ns_to_cycle(scene.generator->field_off_ns()) + 4000;
  return {on, off};
}

// Feed the model every vote of a prediction, at the voter's decision in testbench cycles
inline void add_votes(Replay& replay, const flow::Scene& scene, const tlm::Prediction& prediction) {
  for (const tlm::VoteResult& vote : prediction.votes)
    replay.vote(vote.start_cycle + uint64_t(scene.time_offset) + kVoteDelay, vote);
}

}  // namespace qf::montest
