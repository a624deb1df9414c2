// Framer testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_framer_top.h"
#include "framer_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kDoneLatency = 9;
constexpr int kStartLatency = 7;
constexpr int kFadeDropLatency = 7;
constexpr int kCombLatency = 5;
constexpr int kRestartQuiet = 10;
constexpr int kMinSpacing = 10;
constexpr int kPreambleBits = 56;
constexpr int kPortFreePeriod = 300;
constexpr std::array<int, 4> kTrafficWatchLog2 = {1, 0, 8, 4};

struct Telegram {
  std::vector<uint8_t> bits;  // sync, payload and CRC in air order
};

// Frame a payload behind the sync word and append its CRC
Telegram frame_payload(const std::vector<uint8_t>& payload) {
  uint32_t crc = qf::crc32_bits(payload.data(), qf::kPayloadBits);
  Telegram t;
  for (int i = 0; i < qf::kSyncBits; ++i) t.bits.push_back((qf::kSyncWord >> (31 - i)) & 1);
  t.bits.insert(t.bits.end(), payload.begin(), payload.end());
  for (int i = 0; i < qf::kCrcBits; ++i) t.bits.push_back((crc >> (31 - i)) & 1);
  return t;
}

// Build a telegram with a valid CRC, optionally planting a sync-like pattern in the data
Telegram make_telegram(std::mt19937_64& rng, int plant_offset = -1, int plant_errors = 0,
                       bool selftest = false) {
  std::vector<uint8_t> payload(qf::kPayloadBits);
  for (auto& b : payload) b = rng() & 1;
  if (!selftest && payload[0] && payload[1] && payload[2] && payload[3]) payload[0] = 0;
  if (plant_offset >= 0) {
    uint32_t pattern = qf::kSyncWord;
    for (int e = 0; e < plant_errors; ++e) pattern ^= 1u << (3 + 7 * e);
    for (int i = 0; i < qf::kSyncBits; ++i) payload[plant_offset + i] = (pattern >> (31 - i)) & 1;
  }
  return frame_payload(payload);
}

struct Expected {
  uint64_t due;
  qf::FrameDone done;
};

// Stamp marks of one completion as the framer gave them
struct Seen {
  bool stamp_locked;
  bool stamp_held;
};

// Pulses of comb_ctl_o, one bit each
constexpr unsigned kCtlStart = 1;
constexpr unsigned kCtlCoasted = 2;
constexpr unsigned kCtlSamePhase = 4;
constexpr unsigned kCtlDrop = 8;
constexpr unsigned kCtlFinish = 16;
constexpr unsigned kCtlCombined = 32;
constexpr unsigned kCtlContent = 64;

struct Pulse {
  uint64_t cycle;
  unsigned bits;
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : checker_("framer"),
        rng_(qf::plusarg(argc, argv, "seed", 1)),
        lock_rng_(qf::plusarg(argc, argv, "seed", 1) + 0x10C6) {
    context_.commandArgs(argc, argv);
    dut_ = new Vtb_framer_top(&context_);
    model_.set_watch_log2(watch_log2_);
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  qf::Checker& checker() { return checker_; }
  std::mt19937_64& rng() { return rng_; }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    ctl_expected_.clear();
    idle_inputs();
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_ni = 1;
    dut_->watch_log2_i = watch_log2_;
    model_.reset();
    expected_.clear();
    have_last_bit_ = false;
    comb_due_ = ~0ull;
    previous_sign_ = 1;
    hold_ = 0;
    hold_bits_ = 0;
    hold_words_ = {};
    pending_hold_.clear();
    burst_word_ = -1;
  }

  // Send differential bits as soft levels, the sign flipping on every one. The combined bit of
  // each comes from the script when one is set, else it repeats the bit sent.
  void send_bits(const std::vector<uint8_t>& bits, bool noisy = false) {
    for (uint8_t b : bits) {
      bool combined_bit = next_combined_bit(b);
      if (b) previous_sign_ = -previous_sign_;
      int32_t magnitude;
      if (noisy && (rng_() % 8) == 0) {
        magnitude = static_cast<int32_t>(rng_() % 300);
      } else {
        magnitude = 1500 + static_cast<int32_t>(rng_() % 31268);
      }
      int32_t level = previous_sign_ * magnitude;
      if (!noisy && (rng_() % 97) == 0) level = previous_sign_ < 0 ? -32768 : 32767;
      send_level(static_cast<int16_t>(level), combined_bit);
    }
  }

  // Send bits with a scripted combined bit for each
  void send_combined(const std::vector<uint8_t>& bits, const std::vector<uint8_t>& combined) {
    combined_script_.assign(combined.begin(), combined.end());
    send_bits(bits);
    combined_script_.clear();
  }

  void send_noise(int count) {
    std::vector<uint8_t> bits(count);
    for (auto& b : bits) b = rng_() & 1;
    send_bits(bits, true);
  }

  void send_preamble() { send_bits(std::vector<uint8_t>(kPreambleBits, 1)); }

  // Send bits with one timing-lock flag each, in place of the running flag
  void send_marked(const std::vector<uint8_t>& bits, const std::vector<uint8_t>& marks) {
    marks_.assign(marks.begin(), marks.end());
    send_bits(bits);
    marks_.clear();
  }

  // Bits with soft levels scaled down by a power of two, or noise of at most the given magnitude
  void send_scaled(const std::vector<uint8_t>& bits, int shift) {
    for (uint8_t b : bits) {
      bool combined_bit = next_combined_bit(b);
      if (b) previous_sign_ = -previous_sign_;
      int32_t magnitude = (1500 + static_cast<int32_t>(rng_() % 31268)) >> shift;
      send_level(static_cast<int16_t>(previous_sign_ * magnitude), combined_bit);
    }
  }

  void send_faded(int count, int magnitude) {
    for (int i = 0; i < count; ++i) {
      int32_t level = magnitude ? static_cast<int32_t>(rng_() % (2 * magnitude + 1)) - magnitude : 0;
      send_level(static_cast<int16_t>(level), next_combined_bit(level < 0));
    }
  }

  void set_spacing(int low, int high) {
    spacing_low_ = low;
    spacing_high_ = high;
  }

  void set_long_holds(bool enable) { long_holds_ = enable; }

  // Timing-lock flag of the next bits, and a random flip of it on one bit in `rate`
  void set_locked(bool locked) { locked_ = locked; }
  void set_lock_flips(int rate) { lock_flip_rate_ = rate; }

  // Watch block length of the symbol timing, which sets the reversals of the hold
  void set_watch_log2(int value) {
    watch_log2_ = value;
    dut_->watch_log2_i = value;
    model_.set_watch_log2(value);
  }

  // Combining configuration and the combiner's accumulation state, driven from the next bit on
  void set_comb_config(int depth, int distance) {
    cfg_depth_ = depth;
    cfg_distance_ = distance;
  }
  void set_comb_state(int depth, bool voided) {
    comb_depth_ = depth;
    comb_voided_ = voided;
  }

  // Flip the unscripted combined bits at random, one in `rate`, 0 for none
  void set_combined_flips(int rate) { combined_flip_rate_ = rate; }

  // Hold a bank for some bits as the voter would, and read it while held
  void force_hold(int bank, int bits) {
    hold_ = 1u << bank;
    hold_bits_ = bits;
    for (int w = 0; w < qf::kBankWords; ++w) hold_words_[w] = model_.bank_word(bank, w);
    burst_word_ = 0;
    burst_delay_ = 0;
  }

  // Keep the read port busy in every cycle but one in `period`, 0 to read only in bursts
  void set_busy_port(int period) { busy_period_ = period; }

  // Make the next bit come this many cycles after the last one
  void set_gap(int cycles) { next_gap_ = cycles; }

  // Pulse the restart input some cycles after the last bit, then leave the pipeline quiet; a
  // pulse within the last bit's pipeline time is taken once that bit has closed
  void restart(int delay) {
    // The restart is taken at least 10 cycles after the last bit, and the drop follows it
    uint64_t pulse = cycle_ + delay;
    uint64_t take = have_last_bit_ ? std::max(pulse, last_bit_cycle_ + kRestartQuiet) : pulse;
    expect_ctl(take + 1, kCtlDrop);
    for (int i = 0; i < delay; ++i) idle_tick();
    dut_->restart_i = 1;
    idle_tick();
    dut_->restart_i = 0;
    for (int i = delay + 1; i < 12; ++i) idle_tick();
    if (model_.timeout()) ++restarted_captures_;
    check_status();
  }

  // Let the last telegram close
  void flush() {
    for (int i = 0; i < 2 * kDoneLatency; ++i) idle_tick();
  }

  const std::vector<qf::FrameDone>& log() const { return log_; }
  const std::vector<Seen>& seen() const { return seen_; }
  const qf::FramerModel& model() const { return model_; }
  void clear_log() {
    log_.clear();
    seen_.clear();
    pulses_.clear();
    bit_cycles_.clear();
    done_cycles_.clear();
  }
  const std::vector<Pulse>& pulses() const { return pulses_; }
  const std::vector<uint64_t>& bit_cycles() const { return bit_cycles_; }
  const std::vector<uint64_t>& done_cycles() const { return done_cycles_; }
  uint64_t combined_deliveries() const { return combined_deliveries_; }
  uint64_t content_trips() const { return content_trips_; }
  uint64_t same_phase_starts() const { return same_phase_starts_; }
  uint64_t drops() const { return drops_; }
  uint64_t stamp_of_next_bit() const { return stamp_ + stamp_step_; }
  int state() const { return dut_->state_o; }
  int timeouts() const { return dut_->timeout_count_o; }
  uint64_t dropped_captures() const { return dropped_captures_; }
  uint64_t restarted_captures() const { return restarted_captures_; }
  int crc_failures() const { return dut_->crc_fail_count_o; }
  uint64_t locked_completions() const { return locked_completions_; }
  uint64_t prelock_completions() const { return prelock_completions_; }
  uint64_t held_completions() const { return held_completions_; }

 private:
  void idle_inputs() {
    dut_->restart_i = 0;
    dut_->bit_valid_i = 0;
    dut_->comb_valid_i = 0;
    dut_->read_enable_i = 0;
    dut_->hold_i = hold_;
    drive_comb_levels();
  }

  void drive_comb_levels() {
    dut_->comb_depth_cfg_i = cfg_depth_;
    dut_->comb_distance_cfg_i = cfg_distance_;
    dut_->comb_depth_i = comb_depth_;
    dut_->comb_voided_i = comb_voided_;
    model_.set_comb_config(cfg_depth_, cfg_distance_);
  }

  bool next_combined_bit(uint8_t sent) {
    if (!combined_script_.empty()) {
      bool value = combined_script_.front() != 0;
      combined_script_.pop_front();
      return value;
    }
    bool flip = combined_flip_rate_ > 0 && rng_() % combined_flip_rate_ == 0;
    return (sent != 0) != flip;
  }

  void expect_ctl(uint64_t cycle, unsigned bits) { ctl_expected_[cycle] |= bits; }

  void send_level(int16_t level, bool combined_bit) {
    int spacing = spacing_low_ + static_cast<int>(rng_() % (spacing_high_ - spacing_low_ + 1));
    if (next_gap_ > 0) spacing = next_gap_;
    next_gap_ = 0;

    // A gap beyond the limit times out in its 2,560th cycle, and the drop follows it
    uint64_t bit_cycle = cycle_ + spacing - 1;
    bool gap_timeout = have_last_bit_ && bit_cycle - last_bit_cycle_ > qf::kFramerIdleCycles;
    if (gap_timeout) expect_ctl(last_bit_cycle_ + qf::kFramerIdleCycles + 1, kCtlDrop);
    for (int i = 1; i < spacing; ++i) idle_tick();
    if (gap_timeout && model_.timeout()) ++dropped_captures_;
    check_status();

    // Update the voter stand-in's hold at the bit
    if (hold_ && --hold_bits_ <= 0) hold_ = 0;
    if (!hold_ && !pending_hold_.empty()) {
      const qf::FrameDone& d = pending_hold_.front();
      hold_ = 1u << d.bank;
      hold_words_ = d.words;
      hold_bits_ = 1 + static_cast<int>(rng_() % 8);
      if (long_holds_ && (rng_() % 3) == 0) hold_bits_ = 40 + static_cast<int>(rng_() % 200);
      burst_word_ = 0;
      burst_delay_ = static_cast<int>(rng_() % 4);
    }
    pending_hold_.clear();

    stamp_ += stamp_step_ + (rng_() % 5);
    if (lock_flip_rate_ > 0 && lock_rng_() % lock_flip_rate_ == 0) locked_ = !locked_;
    bool locked = locked_;
    if (!marks_.empty()) {
      locked = marks_.front() != 0;
      marks_.pop_front();
    }
    dut_->bit_valid_i = 1;
    dut_->bit_level_i = static_cast<uint16_t>(level);
    dut_->bit_stamp_i = stamp_;
    dut_->bit_locked_i = locked;
    dut_->hold_i = hold_;
    drive_comb_levels();
    if (busy_period_ > 0) drive_busy();
    qf::FrameDone done;
    qf::CombInput comb{combined_bit, comb_depth_, comb_voided_};
    qf::CombEvents events;
    if (model_.step(level, stamp_, locked, hold_, comb, &done, &events)) {
      expected_.push_back({cycle_ + kDoneLatency, done});
      expect_ctl(cycle_ + kDoneLatency,
                 kCtlFinish | (done.combined ? kCtlCombined : 0u) | (done.content ? kCtlContent : 0u));
    }
    if (events.start) {
      expect_ctl(cycle_ + kStartLatency,
                 kCtlStart | (events.coasted ? kCtlCoasted : 0u) | (events.same_phase ? kCtlSamePhase : 0u));
    }
    if (events.drop) expect_ctl(cycle_ + kFadeDropLatency, kCtlDrop);

    // The combined bit follows its bit by the combiner's latency
    comb_due_ = cycle_ + kCombLatency;
    comb_value_ = combined_bit;
    have_last_bit_ = true;
    last_bit_cycle_ = cycle_;
    bit_cycles_.push_back(cycle_);
    tick();
    dut_->bit_valid_i = 0;
  }

  void idle_tick() {
    dut_->bit_valid_i = 0;
    dut_->read_enable_i = 0;
    // Read the held bank in a burst, then now and then one word
    if (busy_period_ > 0) {
      drive_busy();
    } else if (hold_ && burst_word_ >= 0) {
      if (burst_delay_ > 0) {
        --burst_delay_;
      } else {
        drive_read(burst_word_);
        if (++burst_word_ == qf::kBankWords) burst_word_ = -1;
      }
    } else if (hold_ && (rng_() % 5) == 0) {
      drive_read(static_cast<int>(rng_() % qf::kBankWords));
    }
    tick();
  }

  void drive_read(int word) {
    int bank = __builtin_ctz(hold_);
    dut_->read_enable_i = 1;
    dut_->read_bank_i = bank;
    dut_->read_word_i = word;
    read_expect_ = hold_words_[word];
    read_due_ = cycle_ + 1;
  }

  // Read in every cycle but one in the busy period, the held bank when there is one
  void drive_busy() {
    dut_->read_enable_i = 0;
    if (cycle_ % busy_period_ == 0) return;
    if (hold_) {
      drive_read(static_cast<int>(cycle_ % qf::kBankWords));
    } else {
      dut_->read_enable_i = 1;
      dut_->read_bank_i = static_cast<int>(rng_() % qf::kNumBanks);
      dut_->read_word_i = static_cast<int>(rng_() % qf::kBankWords);
    }
  }

  void tick() {
    dut_->comb_valid_i = cycle_ == comb_due_;
    dut_->comb_bit_i = comb_value_;
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    ++cycle_;
    dut_->clk_i = 0;
    dut_->eval();
    check_outputs();
  }

  void check_outputs() {
    if (read_due_ == cycle_) {
      checker_.check(dut_->read_data_o == read_expect_, "cycle %llu read data %016llx expected %016llx",
                     ull(cycle_), ull(dut_->read_data_o), ull(read_expect_));
    }
    bool due = !expected_.empty() && expected_.front().due == cycle_;
    if (due) {
      const qf::FrameDone& e = expected_.front().done;
      checker_.check(dut_->ev_crc_fail_o == !e.crc_ok, "cycle %llu crc fail event", ull(cycle_));
      checker_.check(dut_->done_valid_o == e.stored, "cycle %llu done valid %d expected %d", ull(cycle_),
                     dut_->done_valid_o, e.stored);
      if (dut_->done_valid_o) {
        checker_.check(dut_->done_bank_o == e.bank, "cycle %llu bank %d expected %d", ull(cycle_),
                       dut_->done_bank_o, e.bank);
        checker_.check(dut_->done_depth_o == e.depth, "cycle %llu depth %d expected %d", ull(cycle_),
                       dut_->done_depth_o, e.depth);
        checker_.check(dut_->done_crc_ok_o == e.crc_ok, "cycle %llu crc_ok %d expected %d", ull(cycle_),
                       dut_->done_crc_ok_o, e.crc_ok);
        checker_.check(dut_->done_repeat_match_o == e.repeat_match, "cycle %llu repeat %d expected %d",
                       ull(cycle_), dut_->done_repeat_match_o, e.repeat_match);
        checker_.check(dut_->done_sync_errors_o == e.sync_errors, "cycle %llu sync errors %d expected %d",
                       ull(cycle_), dut_->done_sync_errors_o, e.sync_errors);
        checker_.check(dut_->done_quality_o == e.quality, "cycle %llu quality %u expected %u", ull(cycle_),
                       dut_->done_quality_o, e.quality);
        checker_.check(dut_->done_stamp_o == e.stamp, "cycle %llu stamp %llu expected %llu", ull(cycle_),
                       ull(dut_->done_stamp_o), ull(e.stamp));
        checker_.check(dut_->done_stamp_locked_o == e.stamp_locked, "cycle %llu stamp_locked %d expected %d",
                       ull(cycle_), dut_->done_stamp_locked_o, e.stamp_locked);
        checker_.check(dut_->done_stamp_held_o == e.stamp_held, "cycle %llu stamp_held %d expected %d",
                       ull(cycle_), dut_->done_stamp_held_o, e.stamp_held);
        ++(e.stamp_locked ? locked_completions_ : prelock_completions_);
        if (dut_->done_stamp_held_o) ++held_completions_;
        checker_.check(!dut_->done_stamp_held_o || dut_->done_stamp_locked_o,
                       "cycle %llu stamp_held without stamp_locked", ull(cycle_));
        seen_.push_back({dut_->done_stamp_locked_o != 0, dut_->done_stamp_held_o != 0});
        pending_hold_.push_back(e);
        done_cycles_.push_back(cycle_);
      }
      log_.push_back(e);
      expected_.pop_front();
    } else {
      checker_.check(!dut_->done_valid_o, "cycle %llu unexpected done", ull(cycle_));
      checker_.check(!dut_->ev_crc_fail_o, "cycle %llu unexpected crc fail event", ull(cycle_));
    }
    check_ctl();
  }

  // Compare the pulses to the combiner with those the model caused, in every cycle either has one
  void check_ctl() {
    unsigned seen = (dut_->ctl_start_o ? kCtlStart : 0u) | (dut_->ctl_coasted_o ? kCtlCoasted : 0u) |
                    (dut_->ctl_same_phase_o ? kCtlSamePhase : 0u) | (dut_->ctl_drop_o ? kCtlDrop : 0u) |
                    (dut_->ctl_finish_o ? kCtlFinish : 0u) | (dut_->ctl_combined_o ? kCtlCombined : 0u) |
                    (dut_->ctl_content_o ? kCtlContent : 0u);
    unsigned want = 0;
    auto it = ctl_expected_.find(cycle_);
    if (it != ctl_expected_.end()) {
      want = it->second;
      ctl_expected_.erase(it);
    }
    if (seen == 0 && want == 0) return;
    checker_.check(seen == want, "cycle %llu comb_ctl %02x expected %02x", ull(cycle_), seen, want);
    pulses_.push_back({cycle_, seen});
    if (seen & kCtlCombined) ++combined_deliveries_;
    if (seen & kCtlContent) ++content_trips_;
    if (seen & kCtlSamePhase) ++same_phase_starts_;
    if (seen & kCtlDrop) ++drops_;
  }

  void check_status() {
    const qf::FramerStatus& s = model_.status();
    bool ok = dut_->state_o == s.state && dut_->sync_count_o == s.sync_count &&
              dut_->crc_ok_count_o == s.crc_ok_count && dut_->crc_fail_count_o == s.crc_fail_count &&
              dut_->repeat_count_o == s.repeat_count && dut_->timeout_count_o == s.timeout_count;
    checker_.check(ok, "bit %llu status state %d/%d sync %u/%u ok %u/%u fail %u/%u repeat %u/%u timeout %u/%u",
                   ull(model_.bits_seen()), dut_->state_o, s.state, dut_->sync_count_o, s.sync_count,
                   dut_->crc_ok_count_o, s.crc_ok_count, dut_->crc_fail_count_o, s.crc_fail_count,
                   dut_->repeat_count_o, s.repeat_count, dut_->timeout_count_o, s.timeout_count);
  }

  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

  VerilatedContext context_;
  Vtb_framer_top* dut_ = nullptr;
  qf::Checker checker_;
  std::mt19937_64 rng_;
  std::mt19937_64 lock_rng_;
  qf::FramerModel model_;
  uint64_t cycle_ = 0;
  uint64_t stamp_ = 1000;
  uint64_t stamp_step_ = 640;
  int previous_sign_ = 1;
  int spacing_low_ = kMinSpacing;
  int spacing_high_ = 30;
  bool long_holds_ = false;
  int next_gap_ = 0;
  int busy_period_ = 0;
  uint64_t dropped_captures_ = 0;
  uint64_t restarted_captures_ = 0;
  std::deque<Expected> expected_;
  std::vector<qf::FrameDone> log_;
  std::vector<qf::FrameDone> pending_hold_;
  unsigned hold_ = 0;
  int hold_bits_ = 0;
  std::array<uint64_t, qf::kBankWords> hold_words_{};
  int burst_word_ = -1;
  int burst_delay_ = 0;
  uint64_t read_expect_ = 0;
  uint64_t read_due_ = ~0ull;
  bool locked_ = true;
  std::deque<uint8_t> marks_;
  int watch_log2_ = 4;
  std::vector<Seen> seen_;
  uint64_t held_completions_ = 0;
  int lock_flip_rate_ = 0;
  uint64_t locked_completions_ = 0;
  uint64_t prelock_completions_ = 0;
  std::map<uint64_t, unsigned> ctl_expected_;
  std::vector<Pulse> pulses_;
  std::vector<uint64_t> bit_cycles_;
  std::vector<uint64_t> done_cycles_;
  bool have_last_bit_ = false;
  uint64_t last_bit_cycle_ = 0;
  uint64_t comb_due_ = ~0ull;
  bool comb_value_ = false;
  std::deque<uint8_t> combined_script_;
  int combined_flip_rate_ = 0;
  int cfg_depth_ = qf::kCombDepthReset;
  int cfg_distance_ = qf::kCombDistanceReset;
  int comb_depth_ = 1;
  bool comb_voided_ = false;
  uint64_t combined_deliveries_ = 0;
  uint64_t content_trips_ = 0;
  uint64_t same_phase_starts_ = 0;
  uint64_t drops_ = 0;
};

std::vector<uint8_t> with_sync_errors(const Telegram& t, int errors) {
  std::vector<uint8_t> bits = t.bits;
  for (int e = 0; e < errors; ++e) bits[(5 + 11 * e) % qf::kSyncBits] ^= 1;
  return bits;
}

std::vector<uint8_t> with_payload_error(const Telegram& t, int position) {
  std::vector<uint8_t> bits = t.bits;
  bits[qf::kSyncBits + position] ^= 1;
  return bits;
}

// Index of the n-th hard 1 counted from the first bit, or -1 when there are fewer
int reversal_index(const std::vector<uint8_t>& bits, int n) {
  int ones = 0;
  for (size_t i = 0; i < bits.size(); ++i) {
    if (bits[i] && ++ones == n) return static_cast<int>(i);
  }
  return -1;
}

// Timing-lock flags of one telegram, all set except from `first` to `last`
std::vector<uint8_t> unlocked_span(int first, int last) {
  std::vector<uint8_t> marks(qf::kTelegramBits, 1);
  for (int i = first; i >= 0 && i <= last && i < qf::kTelegramBits; ++i) marks[i] = 0;
  return marks;
}

std::vector<uint8_t> unlocked_at(int index) { return unlocked_span(index, index); }

// Flip `count` distinct bits among positions 0 to 991 of a copy, spread from `first` on
std::vector<uint8_t> with_errors(const std::vector<uint8_t>& bits, int count, int first) {
  std::vector<uint8_t> out = bits;
  for (int e = 0; e < count; ++e) out[qf::kSyncBits + (first + 29 * e) % qf::kCombPositions] ^= 1;
  return out;
}

// Positions 0 to 991 at which two copies of a telegram differ
int distance_of(const std::vector<uint8_t>& single, const std::vector<uint8_t>& combined) {
  int distance = 0;
  for (int p = 0; p < qf::kCombPositions; ++p) distance += single[qf::kSyncBits + p] != combined[qf::kSyncBits + p];
  return distance;
}

// Start pulses of the log, in order, with their qualifiers
std::vector<unsigned> starts_of(const std::vector<Pulse>& pulses) {
  std::vector<unsigned> starts;
  for (const Pulse& p : pulses) {
    if (p.bits & kCtlStart) starts.push_back(p.bits);
  }
  return starts;
}

std::vector<Pulse> pulses_with(const std::vector<Pulse>& pulses, unsigned bit) {
  std::vector<Pulse> out;
  for (const Pulse& p : pulses) {
    if (p.bits & bit) out.push_back(p);
  }
  return out;
}

// Version 1.0 cases with combining off, then random traffic
void run_base(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64& rng = bench.rng();
  bench.reset(4);

  // Clean passage: repeated telegram, repeat match from the second copy
  checker.progress("clean passage");
  bench.send_noise(300);
  bench.send_preamble();
  Telegram a = make_telegram(rng);
  for (int i = 0; i < 4; ++i) bench.send_bits(a.bits);
  bench.send_noise(40);
  {
    const auto& log = bench.log();
    bool ok = log.size() == 4;
    for (size_t i = 0; ok && i < log.size(); ++i) {
      ok = log[i].crc_ok && log[i].sync_errors == 0 && log[i].repeat_match == (i > 0);
    }
    checker.check(ok, "clean passage gives four good telegrams, repeats from the second");
    checker.check(bench.state() == qf::kFrameConfirmed, "clean passage ends confirmed");
  }

  // Sync errors within and beyond the limit while hunting
  checker.progress("sync errors in hunt");
  for (int errors = 0; errors <= 4; ++errors) {
    bench.reset(3);
    bench.clear_log();
    bench.send_noise(80);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(with_sync_errors(t, errors));
    bench.send_noise(40);
    bool detected = !bench.log().empty();
    checker.check(detected == (errors <= qf::kSyncMaxErrors), "hunt with %d sync errors detected %d", errors,
                  detected);
    if (detected) {
      checker.check(bench.log()[0].sync_errors == errors && bench.log()[0].crc_ok,
                    "hunt with %d sync errors reports them", errors);
    }
  }

  // False sync inside the data, entry mid-telegram
  checker.progress("sync-like pattern in the data, entry mid-telegram");
  for (int errors = 0; errors <= 2; ++errors) {
    bench.reset(3);
    bench.clear_log();
    Telegram t = make_telegram(rng, 300 + 100 * errors, errors);
    std::vector<uint8_t> cut(t.bits.begin() + 150, t.bits.end());
    bench.send_noise(50);
    bench.send_bits(cut);
    for (int i = 0; i < 5; ++i) bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    bool ok = log.size() == 5 && !log[0].crc_ok && log[0].sync_errors == errors;
    for (size_t i = 1; ok && i < log.size(); ++i) ok = log[i].crc_ok && log[i].sync_errors == 0;
    checker.check(ok, "planted pattern with %d errors: one failed capture, then the true phase (%zu dones)",
                  errors, log.size());
  }

  // CRC failures at an unconfirmed phase with no other sync in sight: every copy is captured
  checker.progress("crc failures before the phase is confirmed");
  {
    bench.reset(3);
    bench.clear_log();
    bench.send_noise(60);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    for (int i = 0; i < 5; ++i) bench.send_bits(with_payload_error(t, 100 + 150 * i));
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    bool ok = log.size() == 7 && log[5].crc_ok && log[6].repeat_match;
    for (int i = 0; ok && i < 5; ++i) ok = !log[i].crc_ok;
    checker.check(ok, "five failed copies then two good ones give seven completions (%zu)", log.size());
  }

  // Coasting through two missing sync words, hunt after the third
  checker.progress("coasting");
  {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(with_sync_errors(t, 3));
    bench.send_bits(with_sync_errors(t, 6));
    bench.send_bits(with_sync_errors(t, 4));
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    bool ok = log.size() == 5 && log[0].crc_ok && log[1].sync_errors == 3 && log[1].crc_ok &&
              log[1].repeat_match && log[2].sync_errors == 3 && log[2].crc_ok && log[3].sync_errors == 0 &&
              log[3].repeat_match && log[4].repeat_match;
    checker.check(ok, "two coasted telegrams, the third missing sync drops to hunt (%zu dones)", log.size());
  }

  // Two CRC failures in a row at a confirmed phase
  checker.progress("crc failures");
  {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(with_payload_error(t, 17));
    bench.send_bits(t.bits);
    bench.flush();
    int state_after_single = bench.state();
    bench.send_bits(with_payload_error(t, 500));
    bench.send_bits(with_payload_error(t, 959));
    bench.flush();
    int state_after_double = bench.state();
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    checker.check(state_after_single == qf::kFrameConfirmed, "one failure keeps the phase");
    checker.check(state_after_double == qf::kFrameHunt, "two failures in a row return to hunt");
    bool ok = log.size() == 7 && !log[1].crc_ok && log[2].crc_ok && log[2].repeat_match && !log[3].crc_ok &&
              !log[4].crc_ok && log[5].crc_ok && log[6].repeat_match;
    checker.check(ok, "crc failure sequence (%zu dones)", log.size());
  }

  // Bits stop in mid-telegram: the capture ends with no completion and no CRC failure
  checker.progress("bits stop in mid-telegram");
  for (int cut : {1, 40, 500, 991, 1000}) {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + cut));
    bench.flush();
    size_t before = bench.log().size();
    int failures_before = bench.crc_failures();
    bench.set_gap(qf::kFramerIdleCycles + 1 + static_cast<int>(rng() % 3000));
    bench.send_noise(20);
    bench.flush();
    checker.check(bench.log().size() == before && bench.crc_failures() == failures_before,
                  "cut after %d bits: no completion and no CRC failure at the time-out", cut);
    checker.check(bench.timeouts() == (cut >= qf::kSyncBits ? 1 : 0) &&
                      bench.state() == qf::kFrameHunt,
                  "cut after %d bits: time-outs %d, state %d", cut, bench.timeouts(), bench.state());
    bench.send_preamble();
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    bool ok = log.size() == before + 2 && log[before].crc_ok && log[before + 1].crc_ok &&
              log[before + 1].repeat_match;
    checker.check(ok, "cut after %d bits: the next passage decodes (%zu dones)", cut, log.size() - before);
    checker.progress("cut after %d bits: %d time-out, %d CRC failures", cut, bench.timeouts(),
                     bench.crc_failures());
  }

  // The field drops in mid-telegram while bits keep coming: the capture ends on the fade
  checker.progress("field drops in mid-telegram");
  for (int faded : {0, 200, 1000}) {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 400));
    int failures_before = bench.crc_failures();
    bench.send_faded(1200, faded);
    bench.flush();
    checker.check(bench.log().size() == 1 && bench.crc_failures() == failures_before,
                  "noise of %d after the field: %zu completions, %d CRC failures", faded,
                  bench.log().size(), bench.crc_failures());
    checker.check(bench.timeouts() == 1 && bench.state() == qf::kFrameHunt,
                  "noise of %d after the field: %d dropped captures, state %d", faded, bench.timeouts(),
                  bench.state());
    bench.send_preamble();
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    checker.check(log.size() == 3 && log[1].crc_ok && log[2].repeat_match,
                  "noise of %d after the field: the next passage decodes (%zu completions)", faded, log.size());
    checker.progress("noise of at most %d after the field: %d dropped capture, %d CRC failures", faded,
                     bench.timeouts(), bench.crc_failures());
  }

  // A 6 dB fade inside a telegram keeps the capture
  checker.progress("6 dB fade in mid-telegram");
  {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 500));
    bench.send_scaled(std::vector<uint8_t>(t.bits.begin() + 500, t.bits.end()), 1);
    bench.send_scaled(t.bits, 1);
    bench.flush();
    const auto& log = bench.log();
    checker.check(log.size() == 3 && log[1].crc_ok && log[2].crc_ok && log[2].repeat_match &&
                      bench.timeouts() == 0,
                  "a 6 dB fade keeps the phase (%zu completions, %d dropped)", log.size(), bench.timeouts());
  }

  // A restart pulse acts as a bit-gap time-out, after the last bit has closed
  checker.progress("restart pulses");
  for (int delay : {0, 3, 9, 20}) {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 600));
    int failures_before = bench.crc_failures();
    bench.restart(delay);
    bench.flush();
    checker.check(bench.log().size() == 1 && bench.crc_failures() == failures_before &&
                      bench.timeouts() == 1 && bench.state() == qf::kFrameHunt,
                  "restart %d cycles after a bit: %zu completions, %d CRC failures, %d dropped, state %d",
                  delay, bench.log().size(), bench.crc_failures(), bench.timeouts(), bench.state());
    bench.send_bits(std::vector<uint8_t>(t.bits.begin() + 600, t.bits.end()));
    bench.send_preamble();
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    checker.check(log.size() == 2 && log[1].crc_ok && log[1].repeat_match,
                  "restart %d cycles after a bit: the next telegram decodes (%zu completions)", delay,
                  log.size());
  }

  // A restart right after the last CRC bit does not stop that telegram's completion
  {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.restart(0);
    bench.flush();
    checker.check(bench.log().size() == 1 && bench.log()[0].crc_ok && bench.timeouts() == 0 &&
                      bench.state() == qf::kFrameHunt,
                  "restart at the last CRC bit: %zu completions, %d dropped, state %d", bench.log().size(),
                  bench.timeouts(), bench.state());
  }

  // A gap of exactly the limit is not a time-out
  checker.progress("gap at the time-out limit");
  {
    bench.reset(3);
    bench.clear_log();
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 300));
    bench.set_gap(qf::kFramerIdleCycles);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin() + 300, t.bits.end()));
    bench.flush();
    const auto& log = bench.log();
    checker.check(log.size() == 2 && log[1].crc_ok && log[1].repeat_match && bench.timeouts() == 0,
                  "a %d-cycle gap keeps the capture (%zu dones, %d time-outs)", qf::kFramerIdleCycles,
                  log.size(), bench.timeouts());
  }

  // Timing lock rises inside the sync word: only the flag of its first bit reaches the completion
  checker.progress("timing lock at the sync word");
  for (int lock_bit : {0, 1, 16, 31}) {
    bench.reset(3);
    bench.clear_log();
    bench.set_locked(false);
    bench.send_noise(60);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + lock_bit));
    bench.set_locked(true);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin() + lock_bit, t.bits.end()));
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    bool want_first = lock_bit == 0;
    checker.check(log.size() == 2 && log[0].stamp_locked == want_first && log[1].stamp_locked,
                  "lock from sync bit %d: stamp_locked %d then %d, expected %d then 1 (%zu dones)", lock_bit,
                  log.size() > 0 && log[0].stamp_locked, log.size() > 1 && log[1].stamp_locked, want_first,
                  log.size());
  }
  for (int first_locked = 0; first_locked < 2; ++first_locked) {
    bench.reset(3);
    bench.clear_log();
    bench.set_locked(!first_locked);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.set_locked(first_locked);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 1));
    bench.set_locked(!first_locked);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin() + 1, t.bits.end()));
    bench.flush();
    const auto& log = bench.log();
    checker.check(log.size() == 1 && log[0].stamp_locked == static_cast<bool>(first_locked),
                  "first sync bit alone %s: stamp_locked %d", first_locked ? "locked" : "unlocked",
                  log.size() == 1 && log[0].stamp_locked);
  }
  bench.set_locked(true);

  // Hold of the sync stamp's locked mark: expected values from the bit index of the H-th hard 1,
  // counted from the first sync bit. The sync word holds its 4th, 8th and 16th hard 1 at bits 5, 10
  // and 30, and 17 hard 1s in all.
  checker.progress("hold of the locked mark");
  auto hold_case = [&](const char* name, int watch_log2, const std::vector<uint8_t>& bits,
                       const std::vector<uint8_t>& marks, bool held) {
    bench.reset(3);
    bench.clear_log();
    bench.set_watch_log2(watch_log2);
    bench.send_noise(60);
    bench.send_preamble();
    bench.send_marked(bits, marks);
    bench.flush();
    const auto& seen = bench.seen();
    bool locked = marks[0] != 0;
    checker.check(seen.size() == 1 && seen[0].stamp_locked == locked && seen[0].stamp_held == held,
                  "%s: stamp_locked %d stamp_held %d, expected %d and %d (%zu dones)", name,
                  seen.size() == 1 && seen[0].stamp_locked, seen.size() == 1 && seen[0].stamp_held, locked, held,
                  seen.size());
  };
  {
    Telegram t = make_telegram(rng);
    checker.check(reversal_index(t.bits, 4) == 5 && reversal_index(t.bits, 8) == 10 &&
                      reversal_index(t.bits, 16) == 30 && reversal_index(t.bits, 18) >= qf::kSyncBits,
                  "hard 1s of the sync word at the expected bits");

    // Hold decided inside the sync word
    hold_case("H 4, unlocked at bit 2", 0, t.bits, unlocked_at(2), false);
    hold_case("H 4, unlocked at its bit 5", 0, t.bits, unlocked_at(5), false);
    hold_case("H 4, unlocked at bit 6", 0, t.bits, unlocked_at(6), true);
    hold_case("H 4, unlocked from bit 6 on", 0, t.bits, unlocked_span(6, qf::kTelegramBits - 1), true);
    hold_case("H 8, unlocked at its bit 10", 1, t.bits, unlocked_at(10), false);
    hold_case("H 8, unlocked at bit 11", 1, t.bits, unlocked_at(11), true);
    hold_case("H 16, unlocked at bit 29", 2, t.bits, unlocked_at(29), false);
    hold_case("H 16, unlocked at its bit 30", 2, t.bits, unlocked_at(30), false);
    hold_case("H 16, unlocked at bit 31", 2, t.bits, unlocked_at(31), true);
    hold_case("H 16, unlocked at bit 32", 2, t.bits, unlocked_at(32), true);
    hold_case("first sync bit unlocked", 0, t.bits, unlocked_at(0), false);

    // Hold running on into the data, the sync word's 17 hard 1s counted
    int h32 = reversal_index(t.bits, 32);
    checker.check(h32 > qf::kSyncBits && h32 + 1 < qf::kTelegramBits, "32nd hard 1 at bit %d after the sync word",
                  h32);
    hold_case("H 32, unlocked at its bit", 3, t.bits, unlocked_at(h32), false);
    hold_case("H 32, unlocked at the bit after it", 3, t.bits, unlocked_at(h32 + 1), true);
    int h64 = reversal_index(t.bits, 64);
    checker.check(h64 > 40, "64th hard 1 at bit %d", h64);
    checker.progress("hold: 32nd hard 1 at bit %d, 64th at bit %d", h32, h64);
    hold_case("H 64, locked throughout", 4, t.bits, unlocked_at(-1), true);
    hold_case("H 64, unlocked at bit 40", 4, t.bits, unlocked_at(40), false);
    hold_case("H 64, unlocked at its bit", 4, t.bits, unlocked_at(h64), false);
    hold_case("H 64, unlocked at the bit after it", 4, t.bits, unlocked_at(h64 + 1), true);
    hold_case("H 64, unlocked from the bit after it on", 4, t.bits, unlocked_span(h64 + 1, qf::kTelegramBits - 1),
              true);
    hold_case("H 64, last CRC bit unlocked", 4, t.bits, unlocked_at(qf::kTelegramBits - 1), true);
  }

  checker.progress("hold: data of ones, data of zeros, sync errors, coasting");

  // A data field of ones reaches H 512 at bit 32 + 512 - 17 - 1 = 526, and never reaches 1,023
  {
    Telegram ones = frame_payload(std::vector<uint8_t>(qf::kPayloadBits, 1));
    checker.check(reversal_index(ones.bits, 512) == 526 && reversal_index(ones.bits, 1023) < 0,
                  "telegram of ones: 512th hard 1 at bit %d", reversal_index(ones.bits, 512));
    hold_case("H 512, unlocked at its bit 526", 7, ones.bits, unlocked_at(526), false);
    hold_case("H 512, unlocked at bit 527", 7, ones.bits, unlocked_at(527), true);
    hold_case("H limited to 1,023 at watch_log2 8", 8, ones.bits, unlocked_at(-1), false);
    hold_case("H limited to 1,023 at watch_log2 9", 9, ones.bits, unlocked_at(-1), false);
    hold_case("H limited to 1,023 at watch_log2 12", 12, ones.bits, unlocked_at(-1), false);
    hold_case("H limited to 1,023 at watch_log2 15", 15, ones.bits, unlocked_at(-1), false);
  }

  // Only a coasted capture can reach H 1,023: 1,024 hard 1s in place of a telegram put the
  // 1,023rd at bit 1,022, which is the last CRC bit but one
  for (int watch_log2 : {8, 15}) {
    bench.reset(3);
    bench.clear_log();
    bench.set_watch_log2(watch_log2);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    std::vector<uint8_t> ones(qf::kTelegramBits, 1);
    for (int unlocked : {-1, 1022, 1023}) {
      bench.send_bits(t.bits);
      bench.send_marked(ones, unlocked_at(unlocked));
    }
    bench.flush();
    const auto& seen = bench.seen();
    const auto& log = bench.log();
    bool ok = seen.size() == 6 && log.size() == 6 && seen[1].stamp_held && !seen[3].stamp_held &&
              seen[5].stamp_held && log[1].sync_errors == 3 && !log[1].crc_ok;
    for (size_t i = 0; ok && i < 6; i += 2) ok = !seen[i].stamp_held && log[i].crc_ok;
    checker.check(ok, "H 1,023 on coasted ones at watch_log2 %d: held %d %d %d (%zu dones)", watch_log2,
                  seen.size() > 1 && seen[1].stamp_held, seen.size() > 3 && seen[3].stamp_held,
                  seen.size() > 5 && seen[5].stamp_held, seen.size());
  }

  // Too few reversals in the data: the capture completes before the H-th hard 1, which the next
  // telegram would bring
  {
    Telegram zeros = frame_payload(std::vector<uint8_t>(qf::kPayloadBits, 0));
    checker.check(reversal_index(zeros.bits, 64) < 0, "telegram of zeros holds fewer than 64 hard 1s");
    hold_case("H 64, too few reversals", 4, zeros.bits, unlocked_at(-1), false);
    bench.reset(3);
    bench.clear_log();
    bench.set_watch_log2(4);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(zeros.bits);
    bench.send_bits(t.bits);
    bench.flush();
    const auto& seen = bench.seen();
    checker.check(seen.size() == 2 && !seen[0].stamp_held && seen[0].stamp_locked && seen[1].stamp_held,
                  "too few reversals, then a full telegram: held %d then %d (%zu dones)",
                  !seen.empty() && seen[0].stamp_held, seen.size() > 1 && seen[1].stamp_held, seen.size());
  }

  // Sync errors: the window's own hard bits are counted, here the 8th at bit 11
  {
    Telegram t = make_telegram(rng);
    std::vector<uint8_t> bits = with_sync_errors(t, 2);
    checker.check(reversal_index(bits, 8) == 11, "two sync errors move the 8th hard 1 to bit 11");
    hold_case("two sync errors, H 8, unlocked at bit 11", 1, bits, unlocked_at(11), false);
    hold_case("two sync errors, H 8, unlocked at bit 12", 1, bits, unlocked_at(12), true);
  }

  // Coasted captures count the hard bits at the expected sync position, the 8th at bit 13
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_watch_log2(1);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    std::vector<uint8_t> coasted = with_sync_errors(t, 4);
    checker.check(reversal_index(coasted, 8) == 13, "four sync errors move the 8th hard 1 to bit 13");
    bench.send_marked(t.bits, unlocked_at(11));
    bench.send_marked(coasted, unlocked_at(13));
    bench.send_marked(coasted, unlocked_at(14));
    bench.flush();
    const auto& seen = bench.seen();
    const auto& log = bench.log();
    bool ok = seen.size() == 3 && log.size() == 3 && seen[0].stamp_held && !seen[1].stamp_held &&
              seen[1].stamp_locked && seen[2].stamp_held && log[1].sync_errors == 3 && log[2].sync_errors == 3;
    checker.check(ok, "coasted captures: held %d %d %d (%zu dones)", seen.size() > 0 && seen[0].stamp_held,
                  seen.size() > 1 && seen[1].stamp_held, seen.size() > 2 && seen[2].stamp_held, seen.size());
  }

  // A new watch length applies from the next capture, and H is taken at the sync position
  checker.progress("hold: watch_log2 changes, restart and bit gap after the H-th reversal");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_watch_log2(0);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    int h64 = reversal_index(t.bits, 64);
    checker.check(h64 > 40, "64th hard 1 at bit %d", h64);
    auto send_split = [&](int sync_watch, int data_watch, int unlocked) {
      std::vector<uint8_t> marks = unlocked_at(unlocked);
      bench.set_watch_log2(sync_watch);
      bench.send_marked(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + qf::kSyncBits),
                        std::vector<uint8_t>(marks.begin(), marks.begin() + qf::kSyncBits));
      bench.set_watch_log2(data_watch);
      bench.send_marked(std::vector<uint8_t>(t.bits.begin() + qf::kSyncBits, t.bits.end()),
                        std::vector<uint8_t>(marks.begin() + qf::kSyncBits, marks.end()));
    };
    send_split(0, 0, 6);
    send_split(4, 4, 6);
    send_split(0, 4, 40);
    send_split(4, 0, 40);
    bench.flush();
    const auto& seen = bench.seen();
    bool ok = seen.size() == 4 && seen[0].stamp_held && !seen[1].stamp_held && seen[2].stamp_held &&
              !seen[3].stamp_held;
    checker.check(ok, "watch_log2 0, 4, and changed after the sync position: held %d %d %d %d (%zu dones)",
                  seen.size() > 0 && seen[0].stamp_held, seen.size() > 1 && seen[1].stamp_held,
                  seen.size() > 2 && seen[2].stamp_held, seen.size() > 3 && seen[3].stamp_held, seen.size());
  }

  // A restart or a bit gap ends a held capture, and the next capture starts its own hold
  for (int gap = 0; gap < 2; ++gap) {
    bench.reset(3);
    bench.clear_log();
    bench.set_watch_log2(4);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    int h64 = reversal_index(t.bits, 64);
    int cut = std::max(h64 + 8, 100);
    bench.send_bits(t.bits);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + cut));
    if (gap) {
      bench.set_gap(qf::kFramerIdleCycles + 1);
    } else {
      bench.restart(4);
    }
    bench.send_noise(40);
    bench.send_preamble();
    bench.send_marked(t.bits, unlocked_at(h64));
    bench.send_marked(t.bits, unlocked_at(h64 + 1));
    bench.flush();
    const auto& seen = bench.seen();
    bool ok = seen.size() == 3 && seen[0].stamp_held && !seen[1].stamp_held && seen[1].stamp_locked &&
              seen[2].stamp_held && bench.timeouts() == 1;
    checker.check(ok, "%s after the H-th reversal: held %d then %d %d (%zu dones, %d time-outs)",
                  gap ? "bit gap" : "restart", seen.size() > 0 && seen[0].stamp_held,
                  seen.size() > 1 && seen[1].stamp_held, seen.size() > 2 && seen[2].stamp_held, seen.size(),
                  bench.timeouts());
  }
  bench.set_watch_log2(4);

  // A read port left free in only one cycle of 300 still lets every repeat match, at the closest bits
  checker.progress("read port free in one cycle of %d", kPortFreePeriod);
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_spacing(kMinSpacing, kMinSpacing);
    bench.set_busy_port(kPortFreePeriod);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    for (int i = 0; i < 4; ++i) bench.send_bits(t.bits);
    bench.flush();
    bench.set_busy_port(0);
    bench.set_spacing(kMinSpacing, 30);
    const auto& log = bench.log();
    bool ok = log.size() == 4;
    for (size_t i = 0; ok && i < log.size(); ++i) ok = log[i].crc_ok && log[i].repeat_match == (i > 0);
    checker.check(ok, "busy read port: four good telegrams, repeats from the second (%zu dones)", log.size());
  }

  // Random traffic against the model: telegram changes, errors, long holds, resets
  checker.progress("random traffic");
  bench.set_long_holds(true);
  bench.set_lock_flips(40);
  for (int round = 0; round < 24; ++round) {
    if (round % 6 == 5) {
      int watch_log2 = kTrafficWatchLog2[(round / 6) % kTrafficWatchLog2.size()];
      checker.progress("reset in mid-traffic, round %d, watch_log2 %d", round, watch_log2);
      bench.set_watch_log2(watch_log2);
      bench.reset(2 + static_cast<int>(rng() % 3));
    }
    bench.send_noise(static_cast<int>(rng() % 200));
    if (rng() % 2) bench.send_preamble();
    Telegram t = make_telegram(rng, (rng() % 3 == 0) ? static_cast<int>(rng() % 900) : -1,
                               static_cast<int>(rng() % 3));
    int copies = 2 + static_cast<int>(rng() % 5);
    int start = (rng() % 3 == 0) ? static_cast<int>(rng() % 1000) : 0;
    for (int i = 0; i < copies; ++i) {
      std::vector<uint8_t> bits = t.bits;
      int kind = static_cast<int>(rng() % 10);
      if (kind == 0) bits = with_payload_error(t, static_cast<int>(rng() % 992));
      if (kind == 1) bits = with_sync_errors(t, 1 + static_cast<int>(rng() % 5));
      if (kind == 2) {
        for (int e = 0; e < 6; ++e) bits[rng() % bits.size()] ^= 1;
      }
      if (i == 0 && start > 0) bits.erase(bits.begin(), bits.begin() + std::min<size_t>(start, bits.size()));
      if (rng() % 10 == 0) {
        size_t cut = rng() % bits.size();
        bench.send_bits(std::vector<uint8_t>(bits.begin(), bits.begin() + cut));
        bench.restart(static_cast<int>(rng() % 15));
        bits.erase(bits.begin(), bits.begin() + cut);
      } else if (rng() % 12 == 0) {
        size_t cut = rng() % bits.size();
        bench.send_bits(std::vector<uint8_t>(bits.begin(), bits.begin() + cut));
        bench.send_faded(40 + static_cast<int>(rng() % 100), static_cast<int>(rng() % 400));
        bits.erase(bits.begin(), bits.begin() + cut);
      } else if (rng() % 8 == 0) {
        size_t cut = rng() % bits.size();
        bench.send_bits(std::vector<uint8_t>(bits.begin(), bits.begin() + cut));
        int gap = qf::kFramerIdleCycles - 2 + static_cast<int>(rng() % 5);
        if (rng() % 2) gap += static_cast<int>(rng() % 4000);
        bench.set_gap(gap);
        bits.erase(bits.begin(), bits.begin() + cut);
      }
      bench.send_bits(bits);
    }
  }

  // Realistic bit spacing with long holds over the next capture
  checker.progress("realistic bit spacing");
  bench.set_spacing(600, 700);
  {
    Telegram t = make_telegram(rng);
    bench.send_preamble();
    for (int i = 0; i < 3; ++i) bench.send_bits(t.bits);
    bench.flush();
  }

  // Make sure the random traffic reached the rarer paths
  checker.check(bench.locked_completions() > 0 && bench.prelock_completions() > 0,
                "completions with both lock flags, %llu locked and %llu pre-lock",
                (unsigned long long)bench.locked_completions(), (unsigned long long)bench.prelock_completions());
  checker.check(bench.model().skipped_count() > 0, "a held bank moved the bank choice of a capture");
  checker.check(bench.model().coast_count() > 0, "random traffic coasted through a missing sync");
  checker.check(bench.dropped_captures() > 0, "random traffic ended a capture on a time-out");
  checker.check(bench.model().fade_count() > 0, "random traffic dropped a phase on a fade");
  checker.check(bench.restarted_captures() > 0, "random traffic dropped a capture on a restart");
  checker.progress("held banks skipped %llu, coasted captures %llu, captures ended on a time-out %llu, phases "
                   "dropped on a fade %llu, captures dropped on a restart %llu",
                   (unsigned long long)bench.model().skipped_count(), (unsigned long long)bench.model().coast_count(),
                   (unsigned long long)bench.dropped_captures(), (unsigned long long)bench.model().fade_count(),
                   (unsigned long long)bench.restarted_captures());
  checker.progress("completions with a locked sync stamp %llu, with a pre-lock one %llu, held %llu",
                   (unsigned long long)bench.locked_completions(), (unsigned long long)bench.prelock_completions(),
                   (unsigned long long)bench.held_completions());
  checker.check(bench.combined_deliveries() == 0 && bench.content_trips() == 0,
                "combining off: %llu combined copies, %llu content trips", (unsigned long long)bench.combined_deliveries(),
                (unsigned long long)bench.content_trips());
}

// One repeat of the delivery table and the outcome the rules give for it
struct RepeatCase {
  const char* name;
  int single_errors;
  int combined_errors;
  bool coasted;
  int depth;
  bool voided;
  bool combined;
  bool crc_ok;
  bool content;
  int state;
};

// Combining cases: delivery, content rule, banks, phase rules, pulses to the combiner, random
// traffic
void run_combining(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64& rng = bench.rng();
  constexpr int kLimit = 32;

  // Each delivery path in turn at a confirmed phase, D = 4 and a limit of 32. Single errors
  // start at position 7 and combined errors at 500, so they never meet.
  checker.progress("combining: delivery paths and the content rule");
  {
    const std::vector<RepeatCase> cases = {
        {"single copy valid", 0, 0, false, 3, false, false, true, false, qf::kFrameConfirmed},
        {"combined copy at depth 2", 1, 0, false, 2, false, true, true, false, qf::kFrameConfirmed},
        {"single copy valid, distance 1", 0, 1, false, 2, false, false, true, true, qf::kFrameConfirmed},
        {"combined copy refused at depth 1", 1, 0, false, 1, false, false, false, false, qf::kFrameConfirmed},
        {"combined copy at depth 8", 3, 0, false, 8, false, true, true, false, qf::kFrameConfirmed},
        {"combined copy refused, voided", 1, 0, false, 3, true, false, false, false, qf::kFrameConfirmed},
        {"combined copy at the distance limit", kLimit, 0, false, 2, false, true, true, false,
         qf::kFrameConfirmed},
        {"combined copy refused, coasted", 1, 0, true, 3, false, false, false, false, qf::kFrameConfirmed},
        {"combined copy after a coasted failure", 2, 0, false, 4, false, true, true, false, qf::kFrameConfirmed},
        {"combined copy refused over the distance limit", kLimit + 1, 0, false, 2, false, false, false, true,
         qf::kFrameConfirmed},
        {"neither copy valid, second failure in a row", 1, 1, false, 3, false, false, false, false,
         qf::kFrameHunt},
    };
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(4, kLimit);
    bench.set_comb_state(1, false);
    bench.send_noise(40);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.flush();
    checker.check(bench.log().size() == 1 && bench.log()[0].crc_ok && bench.state() == qf::kFrameConfirmed,
                  "delivery: the first copy confirms the phase");
    for (size_t i = 0; i < cases.size(); ++i) {
      const RepeatCase& c = cases[i];
      std::vector<uint8_t> single = with_errors(t.bits, c.single_errors, 7);
      if (c.coasted) single = with_sync_errors(Telegram{single}, 4);
      std::vector<uint8_t> combined = with_errors(t.bits, c.combined_errors, 500);
      int distance = distance_of(single, combined);
      checker.check(distance == c.single_errors + c.combined_errors, "%s: distance %d", c.name, distance);
      bench.set_comb_state(c.depth, c.voided);
      bench.send_combined(single, combined);
      bench.flush();
      const auto& log = bench.log();
      std::vector<Pulse> finishes = pulses_with(bench.pulses(), kCtlFinish);
      bool ok = log.size() == i + 2 && finishes.size() == i + 2;
      if (ok) {
        const qf::FrameDone& d = log.back();
        unsigned f = finishes.back().bits;
        ok = d.crc_ok == c.crc_ok && d.depth == (c.combined ? c.depth : 1) &&
             ((f & kCtlCombined) != 0) == c.combined && ((f & kCtlContent) != 0) == c.content &&
             d.repeat_match == c.crc_ok && d.sync_errors == (c.coasted ? 3 : 0) && bench.state() == c.state;
      }
      checker.check(ok, "delivery: %s (%zu dones, state %d)", c.name, log.size(), bench.state());
    }

    // Back in hunt, the next copy lands on the phase of the accumulation
    bench.set_comb_state(1, false);
    bench.send_bits(t.bits);
    bench.flush();
    std::vector<unsigned> starts = starts_of(bench.pulses());
    checker.check(!starts.empty() && (starts.back() & kCtlSamePhase) && bench.log().back().crc_ok,
                  "delivery: a capture in hunt at the old phase starts with same_phase");
  }

  // The configured depth turns combining off at 1, and 0 acts as 1
  checker.progress("combining: depth 1 and 0 deliver no combined copy");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(1, kLimit);
    bench.set_comb_state(1, false);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.set_comb_state(2, false);
    bench.send_combined(with_payload_error(t, 40), t.bits);
    bench.set_comb_config(0, kLimit);
    bench.send_combined(with_payload_error(t, 41), t.bits);
    bench.flush();
    const auto& log = bench.log();
    bool ok = log.size() == 3 && log[0].crc_ok && !log[1].crc_ok && !log[2].crc_ok && log[1].depth == 1 &&
              log[2].depth == 1 && pulses_with(bench.pulses(), kCtlCombined).empty() &&
              bench.state() == qf::kFrameHunt;
    checker.check(ok, "depth 1 and 0: the single copies fail and the phase is lost (%zu dones)", log.size());
  }

  // Bank choice around a held bank: the first capture writes banks 0 and 1, then the voter holds
  // bank 1 over two captures, which take banks 2 and 3, then 0 and 3
  checker.progress("combining: bank choice with a held bank");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(4, kLimit);
    bench.set_comb_state(1, false);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.flush();
    bench.force_hold(1, 2 * qf::kTelegramBits + 12);
    bench.send_bits(t.bits);
    bench.set_comb_state(2, false);
    bench.send_combined(with_payload_error(t, 600), t.bits);
    bench.set_comb_state(3, false);
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    bool ok = log.size() == 4 && log[0].bank == 0 && log[1].bank == 2 && log[2].bank == 3 && log[2].depth == 2 &&
              log[3].bank == 0 && log[1].repeat_match && log[2].repeat_match && log[3].repeat_match;
    checker.check(ok, "banks 0, 2, 3 and 0 with bank 1 held, repeats of the combined copy match (%zu dones)",
                  log.size());
  }

  // A confirmed phase stays confirmed while only combined copies are valid, and each combined copy
  // matches the one before it
  checker.progress("combining: a confirmed phase kept by combined copies");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(8, kLimit);
    bench.set_comb_state(1, false);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bool confirmed = true;
    for (int i = 0; i < 6; ++i) {
      bench.set_comb_state(2 + i, false);
      bench.send_combined(with_errors(t.bits, 1 + i, 11 * i), t.bits);
      bench.flush();
      confirmed = confirmed && bench.state() == qf::kFrameConfirmed;
    }
    const auto& log = bench.log();
    bool ok = log.size() == 7 && confirmed;
    for (size_t i = 1; ok && i < log.size(); ++i) {
      ok = log[i].crc_ok && log[i].depth == static_cast<int>(i) + 1 && log[i].repeat_match;
    }
    checker.check(ok, "six combined copies keep the phase confirmed and match (%zu dones)", log.size());
  }

  // An unconfirmed phase confirmed by its combined copy
  checker.progress("combining: unconfirmed phase confirmed by a combined copy");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(2, kLimit);
    bench.set_comb_state(2, false);
    bench.send_noise(50);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_combined(with_payload_error(t, 10), t.bits);
    bench.flush();
    const auto& log = bench.log();
    checker.check(log.size() == 1 && log[0].crc_ok && log[0].depth == 2 && !log[0].repeat_match &&
                      bench.state() == qf::kFrameConfirmed,
                  "first capture delivered combined at depth 2 confirms the phase (%zu dones)", log.size());
  }

  // A false sync in the data is held for D failed repeats, the D-th sets the ignored position and
  // the true phase follows within the next telegram
  checker.progress("combining: false sync held for D repeats");
  for (int depth : {2, 3, 8}) {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(depth, kLimit);
    bench.set_comb_state(2, false);
    Telegram t = make_telegram(rng, 300, 0);
    int false_end = qf::kSyncBits + 300 + qf::kSyncBits - 1;
    int close = false_end + qf::kCombPositions - qf::kTelegramBits;
    bench.send_noise(50);
    bench.send_bits(std::vector<uint8_t>(t.bits.begin() + 150, t.bits.end()));
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + close + 1));
    bench.flush();
    int held_state = bench.state();
    bench.send_bits(std::vector<uint8_t>(t.bits.begin() + close + 1, t.bits.end()));
    for (int i = 0; i < depth + 1; ++i) bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    std::vector<unsigned> starts = starts_of(bench.pulses());
    bool ok = log.size() == static_cast<size_t>(depth + 2) && starts.size() == log.size() &&
              held_state == qf::kFrameUnconfirmed;
    for (int i = 0; ok && i < depth; ++i) {
      ok = !log[i].crc_ok && ((starts[i] & kCtlSamePhase) != 0) == (i > 0);
    }
    if (ok) {
      ok = log[depth].crc_ok && log[depth + 1].crc_ok && log[depth + 1].repeat_match &&
           !(starts[depth] & kCtlSamePhase) && (starts[depth + 1] & kCtlSamePhase);
    }
    checker.check(ok, "D %d: %d failed captures at the false sync, then the true phase (%zu dones, held state %d)",
                  depth, depth, log.size(), held_state);
  }

  // A held phase whose expected window does not qualify returns to hunt with no ignored position,
  // so the next copy is taken at the old phase
  checker.progress("combining: held phase with a missing sync");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(3, kLimit);
    bench.set_comb_state(2, false);
    bench.send_noise(60);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(with_payload_error(t, 100));
    bench.flush();
    int held_state = bench.state();
    bench.send_bits(with_sync_errors(t, 4));
    bench.flush();
    int missed_state = bench.state();
    bench.send_bits(t.bits);
    bench.flush();
    const auto& log = bench.log();
    std::vector<unsigned> starts = starts_of(bench.pulses());
    bool ok = log.size() == 2 && !log[0].crc_ok && log[1].crc_ok && held_state == qf::kFrameUnconfirmed &&
              missed_state == qf::kFrameHunt && starts.size() == 2 && (starts[1] & kCtlSamePhase) &&
              bench.state() == qf::kFrameConfirmed;
    checker.check(ok, "held, then hunt on the missing sync, then the old phase (%zu dones, states %d %d)", log.size(),
                  held_state, missed_state);
  }

  // The effective depth: 15 acts as 8 and 0 as 1, at a phase with no rival
  checker.progress("combining: hold of an unconfirmed phase at depth 15 and 0");
  for (int configured : {15, 0}) {
    int depth = configured == 0 ? 1 : 8;
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(configured, kLimit);
    bench.set_comb_state(1, false);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    std::vector<int> states;
    for (int i = 0; i < 10; ++i) {
      bench.send_bits(with_payload_error(t, 100 + 50 * i));
      bench.flush();
      states.push_back(bench.state());
    }
    bool ok = bench.log().size() == 10;
    for (int i = 0; ok && i < 10; ++i) {
      int failures = i < depth ? i + 1 : (i - depth) % depth + 1;
      int want = failures == depth ? qf::kFrameHunt : qf::kFrameUnconfirmed;
      ok = !bench.log()[i].crc_ok && states[i] == want;
    }
    std::vector<unsigned> starts = starts_of(bench.pulses());
    for (size_t i = 1; ok && i < starts.size(); ++i) ok = (starts[i] & kCtlSamePhase) != 0;
    checker.check(ok && starts.size() == 10, "depth %d: every copy captured, hunt after each %d-th failure",
                  configured, depth);
  }

  // same_phase: set a whole number of telegrams after the last start, clear at a new phase and
  // after a time-out
  checker.progress("combining: same_phase at new phases and after a time-out");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(4, kLimit);
    bench.set_comb_state(1, false);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.send_bits(with_payload_error(t, 5));
    bench.send_bits(with_payload_error(t, 6));
    bench.send_preamble();
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    // The first sync after the time-out ends exactly 1,024 bits after it, where the lost phase
    // would have put it
    bench.set_gap(qf::kFramerIdleCycles + 100);
    bench.send_bits(std::vector<uint8_t>(qf::kTelegramBits - qf::kSyncBits, 1));
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    std::vector<unsigned> starts = starts_of(bench.pulses());
    const std::vector<bool> want = {false, true, true, true, false, true, false, true};
    bool ok = starts.size() == want.size() && bench.log().size() == want.size() &&
              pulses_with(bench.pulses(), kCtlDrop).size() == 1;
    for (size_t i = 0; ok && i < want.size(); ++i) ok = ((starts[i] & kCtlSamePhase) != 0) == want[i];
    checker.check(ok, "same_phase of eight starts across a new phase and a time-out (%zu starts)", starts.size());
  }

  // Cycles of the pulses: start 7 cycles after the sync position's bit, finish with done_o 9
  // cycles after the last CRC bit, drop after a gap, a restart and a fade
  checker.progress("combining: cycles of the pulses to the combiner");
  {
    bench.reset(3);
    bench.clear_log();
    bench.set_comb_config(2, kLimit);
    bench.set_comb_state(1, false);
    bench.send_noise(20);
    bench.send_preamble();
    Telegram t = make_telegram(rng);
    bench.send_bits(t.bits);
    bench.send_bits(t.bits);
    bench.flush();
    const std::vector<uint64_t>& bits = bench.bit_cycles();
    int sync = 20 + kPreambleBits + qf::kSyncBits - 1;
    std::vector<Pulse> starts = pulses_with(bench.pulses(), kCtlStart);
    std::vector<Pulse> finishes = pulses_with(bench.pulses(), kCtlFinish);
    bool ok = starts.size() == 2 && finishes.size() == 2 && bench.done_cycles().size() == 2;
    for (int i = 0; ok && i < 2; ++i) {
      int position = sync + i * qf::kTelegramBits;
      ok = starts[i].cycle == bits[position] + 7 && finishes[i].cycle == bits[position + qf::kCombPositions] + 9 &&
           finishes[i].cycle == bench.done_cycles()[i];
    }
    checker.check(ok, "start 7 and finish 9 cycles after their bits, finish with done_o");

    // Drop after a gap, in the 2,561st cycle after the last bit
    bench.clear_log();
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 300));
    uint64_t last = bench.bit_cycles().back();
    bench.set_gap(qf::kFramerIdleCycles + 17);
    bench.send_noise(1);
    std::vector<Pulse> drops = pulses_with(bench.pulses(), kCtlDrop);
    checker.check(drops.size() == 1 && drops[0].cycle == last + qf::kFramerIdleCycles + 1,
                  "gap: one drop, %llu cycles after the last bit",
                  drops.empty() ? 0ull : (unsigned long long)(drops[0].cycle - last));

    // Drop after a restart 3 cycles after a bit, taken 10 cycles after it
    bench.clear_log();
    bench.send_preamble();
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 600));
    last = bench.bit_cycles().back();
    bench.restart(3);
    drops = pulses_with(bench.pulses(), kCtlDrop);
    checker.check(drops.size() == 1 && drops[0].cycle == last + 11, "restart: one drop, %llu cycles after the last bit",
                  drops.empty() ? 0ull : (unsigned long long)(drops[0].cycle - last));

    // Drop 7 cycles after the faded bit
    bench.clear_log();
    bench.send_preamble();
    bench.send_bits(std::vector<uint8_t>(t.bits.begin(), t.bits.begin() + 400));
    size_t first_faded = bench.bit_cycles().size();
    bench.send_faded(200, 0);
    bench.flush();
    drops = pulses_with(bench.pulses(), kCtlDrop);
    const std::vector<uint64_t>& faded = bench.bit_cycles();
    ok = drops.size() == 1;
    bool on_bit = false;
    for (size_t k = first_faded; ok && k < faded.size(); ++k) on_bit = on_bit || drops[0].cycle == faded[k] + 7;
    checker.check(ok && on_bit && bench.timeouts() == 3, "fade: one drop 7 cycles after a faded bit (%d time-outs)",
                  bench.timeouts());
  }

  // Random traffic with combining: every completion, pulse and status field against the model
  checker.progress("combining: random traffic");
  const std::array<int, 9> kDepths = {0, 1, 2, 3, 4, 5, 8, 9, 15};
  const std::array<int, 4> kDistances = {0, 3, 32, 255};
  bench.set_long_holds(true);
  bench.set_lock_flips(40);
  bench.set_combined_flips(4);
  for (int round = 0; round < 40; ++round) {
    if (round % 8 == 0) {
      int depth = kDepths[rng() % kDepths.size()];
      int distance = kDistances[rng() % kDistances.size()];
      checker.progress("reset, round %d, depth %d, distance %d", round, depth, distance);
      bench.set_comb_config(depth, distance);
      bench.reset(2 + static_cast<int>(rng() % 3));
    }
    bench.send_noise(static_cast<int>(rng() % 200));
    if (rng() % 2) bench.send_preamble();
    Telegram t = make_telegram(rng, (rng() % 4 == 0) ? static_cast<int>(rng() % 900) : -1,
                               static_cast<int>(rng() % 3));
    int copies = 3 + static_cast<int>(rng() % 6);
    int start = (rng() % 3 == 0) ? static_cast<int>(rng() % 1000) : 0;
    int accumulated = 1;
    for (int i = 0; i < copies; ++i) {
      std::vector<uint8_t> single = t.bits;
      int kind = static_cast<int>(rng() % 10);
      if (kind <= 1) single = with_errors(t.bits, 1 + static_cast<int>(rng() % 3), static_cast<int>(rng() % 992));
      if (kind == 2) single = with_errors(t.bits, 20 + static_cast<int>(rng() % 20), static_cast<int>(rng() % 992));
      if (kind == 3) single = with_sync_errors(t, 1 + static_cast<int>(rng() % 5));
      if (kind == 4) single = with_sync_errors(Telegram{with_errors(t.bits, 2, static_cast<int>(rng() % 992))}, 4);
      std::vector<uint8_t> combined = t.bits;
      int comb_kind = static_cast<int>(rng() % 10);
      if (comb_kind == 0) combined = with_errors(t.bits, 1 + static_cast<int>(rng() % 3), static_cast<int>(rng() % 992));
      if (comb_kind == 1) combined = single;
      if (comb_kind == 2) {
        for (auto& b : combined) b = rng() & 1;
      }
      accumulated = (rng() % 4 == 0) ? 1 : std::min(accumulated + 1, 8);
      bench.set_comb_state(accumulated, rng() % 6 == 0);
      if (i == 0 && start > 0) {
        single.erase(single.begin(), single.begin() + start);
        combined.erase(combined.begin(), combined.begin() + start);
      }
      size_t cut = rng() % single.size();
      auto head = [&](const std::vector<uint8_t>& v) { return std::vector<uint8_t>(v.begin(), v.begin() + cut); };
      auto tail = [&](const std::vector<uint8_t>& v) { return std::vector<uint8_t>(v.begin() + cut, v.end()); };
      int event = static_cast<int>(rng() % 24);
      if (event == 0) {
        bench.send_combined(head(single), head(combined));
        bench.restart(static_cast<int>(rng() % 15));
      } else if (event == 1) {
        bench.send_combined(head(single), head(combined));
        bench.send_faded(40 + static_cast<int>(rng() % 100), static_cast<int>(rng() % 400));
      } else if (event == 2) {
        bench.send_combined(head(single), head(combined));
        int gap = qf::kFramerIdleCycles - 2 + static_cast<int>(rng() % 5);
        if (rng() % 2) gap += static_cast<int>(rng() % 4000);
        bench.set_gap(gap);
      } else {
        cut = 0;
      }
      bench.send_combined(tail(single), tail(combined));
    }
  }
  bench.flush();
  bench.set_long_holds(false);
  bench.set_lock_flips(0);
  bench.set_combined_flips(0);

  // Make sure the random traffic reached the combining paths
  checker.check(bench.combined_deliveries() > 0, "random traffic delivered combined copies");
  checker.check(bench.content_trips() > 0, "random traffic tripped the content rule");
  checker.check(bench.same_phase_starts() > 0, "random traffic started repeats at the same phase");
  checker.check(bench.model().held_phase_count() > 0, "random traffic held an unconfirmed phase");
  checker.check(bench.drops() > 0, "random traffic dropped the frame phase");
  checker.progress("combined copies %llu, content trips %llu, same-phase starts %llu, held phases %llu, drops %llu",
                   (unsigned long long)bench.combined_deliveries(), (unsigned long long)bench.content_trips(),
                   (unsigned long long)bench.same_phase_starts(),
                   (unsigned long long)bench.model().held_phase_count(), (unsigned long long)bench.drops());
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  std::string part = qf::plusarg_string(argc, argv, "part", "all");
  if (part == "all" || part == "base") run_base(bench);
  if (part == "all" || part == "combining") run_combining(bench);
  bench.checker().check(part == "all" || part == "base" || part == "combining", "unknown part %s", part.c_str());
  return bench.checker().finish();
}
