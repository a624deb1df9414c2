// Top-level simulation speed

#include <chrono>
#include <cmath>
#include <cstdint>
#include <ctime>
#include <random>

#include "Vqf_top.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kCyclesPerAdcSample = 10;
constexpr int kSamplesPerBit = 64;
constexpr int kChannels = 3;
constexpr double kAmplitude = 1200.0;
constexpr double kNoise = 20.0;
constexpr double kPi = 3.14159265358979323846;

constexpr uint32_t kAddrId = 0x000;
constexpr uint32_t kIdValue = 0x51464254;
constexpr uint32_t kAddrFeStatus = 0x400;
constexpr uint32_t kAddrCrStatus = 0x40C;
constexpr uint32_t kChanStride = 0x040;

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : dut_(context), rng_(seed) {}

  // Advance one clock with the tone on every channel
  void tick() {
    bool strobe = (cycle_ % kCyclesPerAdcSample) == 0;
    dut_.adc_strobe_i = strobe;
    if (strobe) drive_sample();

    // Settle the inputs before the edge so that assertions sample them in this cycle
    dut_.eval();
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
    ++cycle_;
  }

  void reset() {
    dut_.clk_i = 0;
    dut_.rst_ni = 1;
    dut_.adc_strobe_i = 0;
    dut_.pps_i = 0;
    dut_.odo_pulse_i = 0;
    dut_.psel_i = 0;
    dut_.penable_i = 0;
    dut_.pwrite_i = 0;
    dut_.paddr_i = 0;
    dut_.pwdata_i = 0;
    dut_.pstrb_i = 0;
    dut_.pprot_i = 0;
    dut_.tready_i = 1;
    dut_.eval();

    // Give the asynchronous reset a real falling edge
    dut_.rst_ni = 0;
    dut_.eval();
    for (int i = 0; i < 8; ++i) tick();
    dut_.rst_ni = 1;
    for (int i = 0; i < 8; ++i) tick();
  }

  // Read one register, setup then access phase
  uint32_t read(uint32_t addr, bool* error) {
    dut_.psel_i = 1;
    dut_.penable_i = 0;
    dut_.pwrite_i = 0;
    dut_.paddr_i = addr;
    tick();
    dut_.penable_i = 1;
    dut_.eval();
    int waits = 0;
    while (!dut_.pready_o && waits++ < 16) {
      tick();
      dut_.eval();
    }
    uint32_t data = dut_.prdata_o;
    *error = dut_.pslverr_o || !dut_.pready_o;
    tick();
    dut_.psel_i = 0;
    dut_.penable_i = 0;
    return data;
  }

  uint64_t cycle() const { return cycle_; }
  uint64_t tvalid_count() const { return tvalid_count_; }
  void count_stream() { tvalid_count_ += dut_.tvalid_o; }
  void final() { dut_.final(); }

 private:
  // DBPSK at 4 MHz, eight ADC samples per carrier cycle, random bits
  void drive_sample() {
    if (sample_ % kSamplesPerBit == 0 && (rng_() & 1)) flip_ ^= 1;
    for (int c = 0; c < kChannels; ++c) {
      double phase = 2.0 * kPi * static_cast<double>(sample_ % 8) / 8.0 + kPi * flip_ + 0.7 * c;
      double value = kAmplitude * std::cos(phase) + kNoise * noise_(rng_);
      long code = std::lround(value);
      set_code(c, static_cast<uint32_t>(code) & 0xFFF);
    }
    ++sample_;
  }

  // Pack a 12-bit code into the 36-bit port
  void set_code(int channel, uint32_t code) {
    uint64_t word = dut_.adc_data_i;
    word &= ~(uint64_t{0xFFF} << (12 * channel));
    word |= uint64_t{code} << (12 * channel);
    dut_.adc_data_i = word;
  }

  Vqf_top dut_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> noise_{0.0, 1.0};
  uint64_t cycle_ = 0;
  uint64_t sample_ = 0;
  int flip_ = 0;
  uint64_t tvalid_count_ = 0;
};

// Processor time of this process, which a loaded machine disturbs less than the wall clock
double cpu_seconds() {
  timespec now{};
  clock_gettime(CLOCK_PROCESS_CPUTIME_ID, &now);
  return static_cast<double>(now.tv_sec) + 1e-9 * static_cast<double>(now.tv_nsec);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  qf::Checker checker("perf");
  const uint64_t cycles = qf::plusarg(argc, argv, "cycles", 200000);
  const uint64_t report_every = cycles / 10 ? cycles / 10 : 1;
  Bench bench(&context, qf::plusarg(argc, argv, "seed", 1));

  bench.reset();
  checker.progress("reset released, running %llu cycles", static_cast<unsigned long long>(cycles));

  // Run the tone with no register or stream traffic
  auto start = std::chrono::steady_clock::now();
  const double cpu_start = cpu_seconds();
  auto last = start;
  uint64_t last_cycle = bench.cycle();
  const uint64_t first_cycle = bench.cycle();
  for (uint64_t n = 1; n <= cycles; ++n) {
    bench.tick();
    bench.count_stream();
    if (n % report_every == 0) {
      auto now = std::chrono::steady_clock::now();
      double seconds = std::chrono::duration<double>(now - last).count();
      checker.progress("cycle %llu, %.0f cycles/s", static_cast<unsigned long long>(n),
                       static_cast<double>(bench.cycle() - last_cycle) / seconds);
      last = now;
      last_cycle = bench.cycle();
    }
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  double cpu = cpu_seconds() - cpu_start;
  double run = static_cast<double>(bench.cycle() - first_cycle);
  checker.progress("speed: %.0f cycles in %.2f s wall, %.2f s cpu: %.0f cycles/s wall, %.0f cycles/s cpu", run,
                   seconds, cpu, run / seconds, run / cpu);

  // Check that the channels saw a clean, locked carrier
  bool error = false;
  uint32_t id = bench.read(kAddrId, &error);
  checker.check(!error && id == kIdValue, "id register 0x%08x", id);
  for (uint32_t c = 0; c < kChannels; ++c) {
    uint32_t fe = bench.read(kAddrFeStatus + c * kChanStride, &error);
    checker.check(!error && (fe & 0x7FFFF) == 0, "channel %u front-end status 0x%08x", c, fe);
    uint32_t cr = bench.read(kAddrCrStatus + c * kChanStride, &error);
    checker.check(!error && (cr & 1) != 0, "channel %u carrier status 0x%08x not locked", c, cr);
  }
  checker.progress("stream words %llu", static_cast<unsigned long long>(bench.tvalid_count()));

  bench.final();
  return checker.finish();
}
