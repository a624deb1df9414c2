// Top-level testbench harness

#include "harness/harness.h"

#include <algorithm>
#include <cmath>
#include <map>

#include "Vqf_top.h"
#include "verilated.h"

namespace qf {

uint32_t Record::odometer_count() const { return static_cast<uint32_t>(words.at(8)); }

uint64_t Record::odometer_stamp() const { return words.at(9); }

std::array<uint64_t, 15> Record::payload() const {
  std::array<uint64_t, 15> payload{};
  for (int j = 0; j < 15; ++j) payload[j] = words.at(10 + j);
  return payload;
}

// Loop coupler

void Coupler::configure(const CouplerSetup& setup) {
  setup_ = setup;
  std::mt19937_64 gain_rng(setup.seed * 6151 + 3);
  for (double& gain : gain_) gain = 1.0 + setup.mismatch_rms * normal_(gain_rng);
  noise_rng_.seed(setup.seed * 92821 + 7);

  // Butterworth low-pass as second-order sections, bilinear with the cutoff prewarped
  sections_.clear();
  const int pairs = std::max(1, setup.order / 2);
  const double k = std::tan(M_PI * setup.cutoff_hz / 320.0e6);
  for (int p = 0; p < pairs; ++p) {
    const double theta = M_PI * (2 * p + 1) / (4.0 * pairs);
    const double q = 1.0 / (2.0 * std::cos(theta));
    const double norm = 1.0 / (1.0 + k / q + k * k);
    Section section;
    section.b0 = k * k * norm;
    section.b1 = 2.0 * section.b0;
    section.b2 = section.b0;
    section.a1 = 2.0 * (k * k - 1.0) * norm;
    section.a2 = (1.0 - k / q + k * k) * norm;
    sections_.push_back(section);
  }

  // Add a Butterworth high-pass, bilinear with the corner prewarped
  if (setup.highpass_hz > 0.0) {
    const double w = std::tan(M_PI * setup.highpass_hz / 320.0e6);
    const double norm = 1.0 / (1.0 + std::sqrt(2.0) * w + w * w);
    Section section;
    section.b0 = norm;
    section.b1 = -2.0 * norm;
    section.b2 = norm;
    section.a1 = 2.0 * (w * w - 1.0) * norm;
    section.a2 = (1.0 - std::sqrt(2.0) * w + w * w) * norm;
    sections_.push_back(section);
  }
  output_ = 0.0;
}

void Coupler::clock(bool enable, uint32_t units, uint64_t cycle) {
  units &= (1u << kDacUnits) - 1;

  // Check the port rules on every cycle
  const int sum = __builtin_popcount(units);
  if (enable) {
    ++stats_.enabled_cycles;
    if (!last_enable_ || !started_) ++stats_.enable_rises;
    stats_.first_enabled = std::min(stats_.first_enabled, cycle);
    stats_.last_enabled = cycle;
    if (stats_.capture) {
      stats_.sums.push_back(static_cast<uint8_t>(sum));
      stats_.codes.push_back(static_cast<uint16_t>(units));
    }
  } else {
    if (units != 0) ++stats_.idle_active;
    if (started_ && !last_enable_ && units != last_units_) ++stats_.idle_toggles;
  }
  last_enable_ = enable;
  last_units_ = units;
  started_ = true;
  if (!setup_.enable) return;

  // Switch each element's current on or off, and nothing while disabled. The element count
  // carries the DAC's offset of 8 elements, which the high-pass section removes.
  double drive = 0.0;
  if (enable)
    for (int u = 0; u < kDacUnits; ++u) drive += gain_[u] * ((units >> u) & 1u);
  for (Section& section : sections_) drive = section.run(drive);
  output_ = drive;
}

std::array<int, kChannels> Coupler::apply(const std::array<int, kChannels>& codes) {
  std::array<int, kChannels> out = codes;
  if (!setup_.enable) return out;
  for (int c = 0; c < kChannels; ++c) {
    const double noise = setup_.noise_rms[c] * normal_(noise_rng_);
    if (setup_.frozen[c]) {
      out[c] = setup_.frozen_code;
      continue;
    }
    const long code = std::lround(double(codes[c]) + setup_.coupling[c] * output_ + noise);
    out[c] = static_cast<int>(std::clamp<long>(code, -2048, 2047));
  }
  return out;
}

Harness::Harness(const TestArgs& args)
    : args_(args), checker_(args.test.c_str()), rng_(args.seed), ready_rng_(args.seed * 7919 + 13) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(args.argc, args.argv);
  dut_ = std::make_unique<Vqf_top>(context_.get());
  cycle_cap_ = static_cast<uint64_t>(args.value("cycle_cap", -1));
  set_cycle_limit(static_cast<uint64_t>(args.value("cycle_limit", static_cast<long long>(cycle_limit_))));

  // Park every input
  dut_->clk_i = 0;
  dut_->rst_ni = 0;
  dut_->adc_strobe_i = 0;
  dut_->adc_data_i = 0;
  dut_->pps_i = 0;
  dut_->odo_pulse_i = 0;
  dut_->psel_i = 0;
  dut_->penable_i = 0;
  dut_->pwrite_i = 0;
  dut_->paddr_i = 0;
  dut_->pwdata_i = 0;
  dut_->pstrb_i = 0;
  dut_->pprot_i = 0;
  dut_->tready_i = 0;

  // Give the reset pin a falling edge before the first clock, as at power-up, so that the
  // asynchronous resets act on the random start state
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
}

Harness::~Harness() { dut_->final(); }

void Harness::reset(int low_cycles) {
  // Hold the pin low, then let the two release cycles pass
  dut_->rst_ni = 0;
  dut_->eval();
  for (int i = 0; i < low_cycles; ++i) edge();
  checker_.check(!dut_->pready_o && !dut_->tvalid_o && !dut_->irq_o, "outputs active while the pin is in reset");
  checker_.check(dut_->safe_state_o, "safe state low while the pin is in reset");
  checker_.check(!dut_->dac_en_o && dut_->dac_unit_o == 0, "self-test DAC driven while the pin is in reset");
  dut_->rst_ni = 1;
  for (int i = 0; i < 2; ++i) {
    edge();
    checker_.check(!dut_->tvalid_o && !dut_->irq_o, "outputs active in the release cycles");
    checker_.check(dut_->safe_state_o, "safe state low in the release cycles");
    checker_.check(!dut_->dac_en_o && dut_->dac_unit_o == 0, "self-test DAC driven in the release cycles");
  }

  // Forget the stream state; a record cut by reset is dropped
  partial_ = Record();
  hold_valid_ = false;
  cycle_ = 0;
}

void Harness::drive_inputs() {
  // ADC strobe and data
  bool strobe = false;
  if (adc_enable_) strobe = strobe_schedule_ ? strobe_schedule_(cycle_) : (cycle_ % kCyclesPerStrobe) == static_cast<uint64_t>(strobe_phase_);
  dut_->adc_strobe_i = strobe;
  if (strobe && (adc_source_ || coupler_.setup().enable)) {
    std::array<int, kChannels> codes{};
    if (adc_source_) codes = adc_source_(cycle_);
    codes = coupler_.apply(codes);
    uint64_t packed = 0;
    for (int c = 0; c < kChannels; ++c) packed |= static_cast<uint64_t>(codes[c] & 0xFFF) << (12 * c);
    dut_->adc_data_i = packed;
  } else if (strobe) {
    dut_->adc_data_i = 0;
  }

  // 1PPS and odometer pins
  auto level = [&](const std::vector<std::pair<uint64_t, int>>& pulses) {
    for (const auto& pulse : pulses)
      if (cycle_ >= pulse.first && cycle_ < pulse.first + static_cast<uint64_t>(pulse.second)) return 1;
    return 0;
  };
  dut_->pps_i = level(pps_pulses_);
  dut_->odo_pulse_i = level(odometer_pulses_);

  // Random backpressure
  ready_ = ready_probability_ >= 1.0 || std::uniform_real_distribution<double>(0.0, 1.0)(ready_rng_) < ready_probability_;
  dut_->tready_i = ready_;
}

void Harness::sample_outputs() {
  // Check the stream rules on what this cycle presents
  bool valid = dut_->tvalid_o;
  uint64_t data = dut_->tdata_o;
  bool last = dut_->tlast_o;
  if (hold_valid_) {
    checker_.check(valid, "cycle %llu: tvalid dropped before the handshake", static_cast<unsigned long long>(cycle_));
    checker_.check(data == hold_data_ && last == hold_last_, "cycle %llu: tdata changed while stalled",
                   static_cast<unsigned long long>(cycle_));
  }
  if (valid && ready_) {
    // Collect the word and close the record on tlast
    if (partial_.words.empty()) partial_.first_cycle = cycle_;
    partial_.words.push_back(data);
    ++stream_words_;
    if (last) {
      partial_.last_cycle = cycle_;
      unsigned length = partial_.length();
      checker_.check(length == partial_.words.size(), "record %u: length field %u, %zu words before tlast",
                     partial_.sequence(), length, partial_.words.size());
      records_.push_back(std::move(partial_));
      partial_ = Record();
    } else {
      checker_.check(partial_.words.size() < 64, "cycle %llu: record runs past 63 words without tlast",
                     static_cast<unsigned long long>(cycle_));
    }
  }
  hold_valid_ = valid && !ready_;
  hold_data_ = data;
  hold_last_ = last;

  // Self-test DAC into the loop coupler
  coupler_.clock(dut_->dac_en_o, dut_->dac_unit_o, cycle_);
}

void Harness::edge() {
  // Follow the reset pin for the wait-state check
  release_edges_ = dut_->rst_ni ? std::min(release_edges_ + 1, 2) : 0;

  dut_->clk_i = 1;
  dut_->eval();
  dut_->clk_i = 0;
  dut_->eval();
  ++total_cycles_;
  if (total_cycles_ > cycle_limit_) {
    throw WatchdogExpired("watchdog expired after " + std::to_string(cycle_limit_) + " cycles");
  }
}

void Harness::step(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    // Drive, look at what this cycle presents, then clock
    drive_inputs();
    dut_->eval();
    sample_outputs();
    edge();
    ++cycle_;
    for (auto& monitor : monitors_) monitor(*this);
  }
}

bool Harness::step_until(const std::function<bool()>& done, uint64_t max_cycles) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (done()) return true;
    step();
  }
  return done();
}

void Harness::pps_at(uint64_t cycle, int width) { pps_pulses_.push_back({cycle, width}); }

void Harness::odometer_at(uint64_t cycle, int width) { odometer_pulses_.push_back({cycle, width}); }

uint32_t Harness::apb_read(uint32_t address, bool* error) {
  // Setup phase
  const bool setup_in_reset = release_edges_ < 2;
  dut_->psel_i = 1;
  dut_->penable_i = 0;
  dut_->pwrite_i = 0;
  dut_->paddr_i = address & 0xFFF;
  dut_->pstrb_i = 0;
  dut_->pprot_i = 0;
  step();

  // Access phase, waiting for pready
  dut_->penable_i = 1;
  dut_->eval();
  checker_.check(dut_->pready_o || setup_in_reset, "APB read of 0x%03X: wait state at cycle %llu",
                 address, static_cast<unsigned long long>(cycle_));
  uint32_t data = 0;
  bool slverr = false;
  for (int wait = 0; wait < 64; ++wait) {
    dut_->eval();
    if (dut_->pready_o) {
      data = dut_->prdata_o;
      slverr = dut_->pslverr_o;
      step();
      dut_->psel_i = 0;
      dut_->penable_i = 0;
      if (error) *error = slverr;
      return data;
    }
    step();
  }
  dut_->psel_i = 0;
  dut_->penable_i = 0;
  checker_.check(false, "APB read of 0x%03X got no pready in 64 cycles", address);
  if (error) *error = true;
  return 0;
}

bool Harness::apb_write(uint32_t address, uint32_t data, uint8_t strobe) {
  const bool setup_in_reset = release_edges_ < 2;
  dut_->psel_i = 1;
  dut_->penable_i = 0;
  dut_->pwrite_i = 1;
  dut_->paddr_i = address & 0xFFF;
  dut_->pwdata_i = data;
  dut_->pstrb_i = strobe & 0xF;
  dut_->pprot_i = 0;
  step();

  dut_->penable_i = 1;
  dut_->eval();
  checker_.check(dut_->pready_o || setup_in_reset, "APB write of 0x%03X: wait state at cycle %llu",
                 address, static_cast<unsigned long long>(cycle_));
  for (int wait = 0; wait < 64; ++wait) {
    dut_->eval();
    if (dut_->pready_o) {
      bool slverr = dut_->pslverr_o;
      step();
      dut_->psel_i = 0;
      dut_->penable_i = 0;
      dut_->pwrite_i = 0;
      return slverr;
    }
    step();
  }
  dut_->psel_i = 0;
  dut_->penable_i = 0;
  dut_->pwrite_i = 0;
  checker_.check(false, "APB write of 0x%03X got no pready in 64 cycles", address);
  return true;
}

bool Harness::wait_record(Record& record, uint64_t max_cycles) {
  if (!step_until([&] { return !records_.empty(); }, max_cycles)) return false;
  record = std::move(records_.front());
  records_.pop_front();
  return true;
}

// Test registry

namespace {

std::map<std::string, TestBody>& registry() {
  static std::map<std::string, TestBody> tests;
  return tests;
}

}  // namespace

bool register_test(const char* name, TestBody body) {
  registry()[name] = body;
  return true;
}

TestBody find_test(const std::string& name) {
  auto found = registry().find(name);
  return found == registry().end() ? nullptr : found->second;
}

}  // namespace qf
