// Failure and note lines of a case

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>
#include <utility>

namespace runner {

// Base of a bench that supplies cycle(). Every line names the case and the cycle, and only
// the first kShownFailures failures are printed, though all of them are counted.
template <class Bench>
class CaseLog {
 public:
  static constexpr int kShownFailures = 60;

  explicit CaseLog(std::string name) : name_(std::move(name)) {}

  __attribute__((format(printf, 2, 3))) void fail(const char* format, ...) {
    failures_++;
    if (failures_ > kShownFailures) return;
    va_list args;
    va_start(args, format);
    print("FAIL ", format, args);
    va_end(args);
  }

  __attribute__((format(printf, 2, 3))) void note(const char* format, ...) {
    va_list args;
    va_start(args, format);
    print("", format, args);
    va_end(args);
  }

  bool failed() const { return failures_ > 0; }
  int failures() const { return failures_; }
  const std::string& name() const { return name_; }

 private:
  void print(const char* label, const char* format, va_list args) {
    char text[1024];
    std::vsnprintf(text, sizeof text, format, args);
    uint64_t cycle = static_cast<const Bench&>(*this).cycle();
    std::printf("  %s[%s] cycle %llu: %s\n", label, name_.c_str(), static_cast<unsigned long long>(cycle), text);
    std::fflush(stdout);
  }

  std::string name_;
  int failures_ = 0;
};

}  // namespace runner
