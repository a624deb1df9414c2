// Testbench check counting and reporting

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace qf {

class Checker {
 public:
  explicit Checker(const char* name) : name_(name) {}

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
  static constexpr uint64_t kMaxPrinted = 40;
  std::string name_;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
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
