// Top-level testbench harness

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "tb_check.h"

class Vqf_top;
class VerilatedContext;

namespace qf {

constexpr int kChannels = 3;
constexpr int kCyclesPerStrobe = 10;
constexpr int kCyclesPerBit = 640;
constexpr double kTickNs = 3.125;

// Record as seen on the stream

struct Record {
  std::vector<uint64_t> words;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;

  unsigned type() const { return static_cast<unsigned>(words.at(0) >> 60) & 0xF; }
  unsigned length() const { return static_cast<unsigned>(words.at(0) >> 54) & 0x3F; }
  unsigned sequence() const { return static_cast<unsigned>(words.at(0) >> 38) & 0xFFFF; }
  unsigned flags() const { return static_cast<unsigned>(words.at(0) >> 32) & 0x3F; }
  unsigned member() const { return static_cast<unsigned>(words.at(0) >> 29) & 0x7; }
  unsigned crc_ok() const { return static_cast<unsigned>(words.at(0) >> 26) & 0x7; }
  unsigned agree() const { return static_cast<unsigned>(words.at(0) >> 23) & 0x7; }
  unsigned repeat() const { return static_cast<unsigned>(words.at(0) >> 20) & 0x7; }
  unsigned outlier() const { return static_cast<unsigned>(words.at(0) >> 17) & 0x7; }
  unsigned prelock() const { return static_cast<unsigned>(words.at(0) >> 14) & 0x7; }
  unsigned stamp_apart() const { return static_cast<unsigned>(words.at(0) >> 11) & 0x7; }
  unsigned combined() const { return static_cast<unsigned>(words.at(0) >> 8) & 0x7; }
  uint32_t reserved() const { return static_cast<uint32_t>(words.at(0) & 0xFF); }
  bool stamp_untrusted() const { return (flags() >> 1) & 1u; }

  bool is_telegram() const { return type() == 1 || type() == 2; }
  bool is_passage() const { return type() >= 3 && type() <= 5; }

  // Telegram and self-test records
  uint32_t received_crc() const { return static_cast<uint32_t>(words.at(1) >> 32); }
  unsigned sync_errors(int channel) const {
    return static_cast<unsigned>(words.at(1) >> (2 * channel)) & 0x3;
  }
  // Repeats in the channel's copy: 1 single, 2 to 8 combined, 0 when the channel did not join
  unsigned depth(int channel) const { return static_cast<unsigned>(words.at(1) >> (16 + 4 * channel)) & 0xF; }
  uint64_t fused_stamp() const { return words.at(2); }
  uint64_t channel_stamp(int channel) const { return words.at(3 + channel); }
  unsigned quality(int channel) const {
    return static_cast<unsigned>(words.at(6) >> (16 * channel)) & 0xFFFF;
  }
  unsigned disagree(int channel) const {
    return static_cast<unsigned>(words.at(7) >> (16 * channel)) & 0xFFFF;
  }
  uint32_t odometer_count() const;
  uint64_t odometer_stamp() const;
  // Payload word j holds P[959-64j : 896-64j]
  std::array<uint64_t, 15> payload() const;

  // Passage records
  uint64_t passage_time() const { return words.at(1); }
  uint64_t passage_centre() const { return words.at(2); }
  uint64_t passage_channel_time(int channel) const { return words.at(3 + channel); }
};

// Plusargs and test identity

struct TestArgs {
  int argc = 0;
  char** argv = nullptr;
  std::string test;
  uint64_t seed = 1;
  int part = 0;

  long long value(const char* name, long long fallback) const {
    return plusarg(argc, argv, name, fallback);
  }
  std::string text(const char* name, const char* fallback) const {
    return plusarg_string(argc, argv, name, fallback);
  }
};

// Thrown by the watchdog; main reports it as a failure
struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// ADC samples of all three channels for the strobe at the given cycle
using AdcSource = std::function<std::array<int, kChannels>(uint64_t cycle)>;

constexpr int kDacUnits = 15;

// Loop coupler from the self-test DAC to the three antenna channels
struct CouplerSetup {
  bool enable = false;
  double mismatch_rms = 0.01;   // relative gain error of each unit element
  int order = 4;                // Butterworth reconstruction low-pass, even order
  double cutoff_hz = 10.0e6;
  double highpass_hz = 1.0e6;   // second-order Butterworth high-pass, so the band-pass blocks the offset
  std::array<double, kChannels> coupling{100.0, 100.0, 100.0};  // ADC codes per unit element
  std::array<double, kChannels> noise_rms{1.0, 1.0, 1.0};       // ADC codes, added to every sample
  std::array<bool, kChannels> frozen{};                         // hold the channel's ADC word
  int frozen_code = 37;
  uint64_t seed = 1;
};

// What the coupler saw of the DAC port since the last reset of its counters
struct CouplerStats {
  uint64_t enabled_cycles = 0;
  uint64_t first_enabled = UINT64_MAX;  // testbench cycles
  uint64_t last_enabled = 0;
  uint64_t enable_rises = 0;
  uint64_t idle_active = 0;     // cycles with an element on while the DAC is disabled
  uint64_t idle_toggles = 0;    // element changes while the DAC is disabled
  bool capture = false;
  std::vector<uint8_t> sums;    // element count of every enabled cycle, when capturing
  std::vector<uint16_t> codes;  // element controls of every enabled cycle, when capturing
};

class Coupler {
 public:
  void configure(const CouplerSetup& setup);
  const CouplerSetup& setup() const { return setup_; }

  // One 320 MHz cycle of the DAC port
  void clock(bool enable, uint32_t units, uint64_t cycle);
  // Add the coupled field and the noise to the ADC codes of one strobe
  std::array<int, kChannels> apply(const std::array<int, kChannels>& codes);

  CouplerStats& stats() { return stats_; }

 private:
  struct Section {
    double b0 = 0, b1 = 0, b2 = 0, a1 = 0, a2 = 0;
    double z1 = 0, z2 = 0;
    double run(double x) {
      const double y = b0 * x + z1;
      z1 = b1 * x - a1 * y + z2;
      z2 = b2 * x - a2 * y;
      return y;
    }
  };

  CouplerSetup setup_;
  std::array<double, kDacUnits> gain_{};
  std::vector<Section> sections_;
  std::mt19937_64 noise_rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  double output_ = 0.0;
  bool last_enable_ = false;
  uint32_t last_units_ = 0;
  bool started_ = false;
  CouplerStats stats_;
};

class Harness {
 public:
  explicit Harness(const TestArgs& args);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  Checker& checker() { return checker_; }
  const TestArgs& args() const { return args_; }
  std::mt19937_64& rng() { return rng_; }
  Vqf_top& dut() { return *dut_; }

  // Clock and reset. Cycle 0 is the first cycle after the block leaves reset,
  // where the time base reads zero. reset() may be called again in mid-traffic.
  void reset(int low_cycles = 5);
  void step(uint64_t cycles = 1);
  uint64_t cycle() const { return cycle_; }
  uint64_t total_cycles() const { return total_cycles_; }
  bool step_until(const std::function<bool()>& done, uint64_t max_cycles);

  // Watchdog on simulated cycles since construction (never wall clock). A +cycle_cap plusarg
  // bounds every limit a test sets, which cuts a run short for profiling.
  void set_cycle_limit(uint64_t cycles) { cycle_limit_ = cycles < cycle_cap_ ? cycles : cycle_cap_; }

  // ADC strobe on every cycle where cycle % 10 == strobe_phase, data from the source
  void set_adc_source(AdcSource source) { adc_source_ = std::move(source); }
  void set_strobe_phase(int phase) { strobe_phase_ = phase; }
  void set_adc_enable(bool enable) { adc_enable_ = enable; }
  // Overrides the regular schedule: strobe where the function returns true
  void set_strobe_schedule(std::function<bool(uint64_t cycle)> schedule) {
    strobe_schedule_ = std::move(schedule);
  }

  // Self-test DAC through the loop coupler into the ADC inputs, off unless configured
  void set_coupler(const CouplerSetup& setup) { coupler_.configure(setup); }
  Coupler& coupler() { return coupler_; }

  // 1PPS and odometer: a rising edge at the given cycle, high for `width` cycles
  void pps_at(uint64_t cycle, int width = 8);
  void odometer_at(uint64_t cycle, int width = 8);

  // APB4 master. Returns the read data; pslverr is stored in *error when given.
  uint32_t apb_read(uint32_t address, bool* error = nullptr);
  bool apb_write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);  // returns pslverr

  // Stream sink. TREADY is high with the given probability each cycle (seeded).
  void set_ready_probability(double probability) { ready_probability_ = probability; }
  std::deque<Record>& records() { return records_; }
  // Steps until a record is available (returns false on max_cycles), then pops it
  bool wait_record(Record& record, uint64_t max_cycles);
  uint64_t stream_words() const { return stream_words_; }

  // Called after every rising edge, for monitors in tests
  void add_monitor(std::function<void(Harness&)> monitor) { monitors_.push_back(std::move(monitor)); }

 private:
  void drive_inputs();
  void sample_outputs();
  void edge();

  TestArgs args_;
  Checker checker_;
  std::mt19937_64 rng_;
  std::mt19937_64 ready_rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vqf_top> dut_;

  uint64_t cycle_ = 0;
  uint64_t total_cycles_ = 0;
  int release_edges_ = 0;  // edges with the reset pin high, up to the two release cycles
  uint64_t cycle_limit_ = 200'000'000;
  uint64_t cycle_cap_ = UINT64_MAX;

  AdcSource adc_source_;
  std::function<bool(uint64_t)> strobe_schedule_;
  int strobe_phase_ = 0;
  bool adc_enable_ = true;

  Coupler coupler_;

  std::vector<std::pair<uint64_t, int>> pps_pulses_;
  std::vector<std::pair<uint64_t, int>> odometer_pulses_;

  double ready_probability_ = 1.0;
  bool ready_ = true;
  bool hold_valid_ = false;
  uint64_t hold_data_ = 0;
  bool hold_last_ = false;
  Record partial_;
  std::deque<Record> records_;
  uint64_t stream_words_ = 0;

  std::vector<std::function<void(Harness&)>> monitors_;
};

// Test registry: QF_TEST(name) { ... } defines a test run by +test=name
using TestBody = void (*)(Harness&);
bool register_test(const char* name, TestBody body);
TestBody find_test(const std::string& name);

}  // namespace qf

#define QF_TEST(name)                                                          \
  static void qf_test_##name(qf::Harness& tb);                                 \
  static const bool qf_test_registered_##name = qf::register_test(#name, qf_test_##name); \
  static void qf_test_##name(qf::Harness& tb)
