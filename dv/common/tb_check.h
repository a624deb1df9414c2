// Testbench check counting and reporting

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>

namespace qf {

class Checker {
 public:
  // Planted-fault runs set QF_STOP_ON_FAIL=1, because one failed check settles their verdict
  explicit Checker(const char* name) : name_(name) {
    const char* stop = std::getenv("QF_STOP_ON_FAIL");
    stop_on_fail_ = stop != nullptr && std::string(stop) == "1";
  }

  // Record one named check. Format the message only for a printed failure, because some tests
  // make millions of passing checks.
  bool check(bool ok, const char* fmt, ...) {
    if (ok) {
      ++passed_;
      return true;
    }
    ++failed_;
    if (failed_ <= kMaxPrinted) {
      char text[512];
      va_list args;
      va_start(args, fmt);
      vsnprintf(text, sizeof text, fmt, args);
      va_end(args);
      std::printf("[%s] FAIL: %s\n", name_.c_str(), text);
    }
    if (stop_on_fail_) stop();
    return false;
  }

  void progress(const char* fmt, ...) {
    char text[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    std::printf("[%s] %s\n", name_.c_str(), text);
    std::fflush(stdout);
  }

  // Print the closing line and return the process exit code
  int finish() const {
    std::printf("[%s] %llu passed, %llu failed\n", name_.c_str(),
                static_cast<unsigned long long>(passed_), static_cast<unsigned long long>(failed_));
    std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(passed_),
                static_cast<unsigned long long>(failed_));
    std::fflush(stdout);
    return (failed_ == 0 && passed_ > 0) ? 0 : 1;
  }

  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }

 private:
  // End the process at once. Static destructors and the model's final blocks are skipped on
  // purpose, because the check may fail inside a model evaluation.
  [[noreturn]] void stop() const {
    std::printf("[%s] stopping at the first failed check\n", name_.c_str());
    finish();
    std::fflush(stderr);
    std::_Exit(1);
  }

  static constexpr uint64_t kMaxPrinted = 40;
  std::string name_;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  bool stop_on_fail_ = false;
};

// Read a +name=value plusarg, or return the fallback
inline long long plusarg(int argc, char** argv, const char* name, long long fallback) {
  std::string key = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i) {
    std::string arg(argv[i]);
    if (arg.rfind(key, 0) == 0) return std::stoll(arg.substr(key.size()), nullptr, 0);
  }
  return fallback;
}

inline std::string plusarg_string(int argc, char** argv, const char* name, const char* fallback) {
  std::string key = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i) {
    std::string arg(argv[i]);
    if (arg.rfind(key, 0) == 0) return arg.substr(key.size());
  }
  return fallback;
}

}  // namespace qf
