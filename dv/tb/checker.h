// Pass and fail accounting

#ifndef TB_CHECKER_H
#define TB_CHECKER_H

#include <cstdarg>
#include <cstdint>
#include <random>
#include <string>

namespace tb {

class Checker {
 public:
  explicit Checker(uint64_t max_failures = 20) : max_failures_(max_failures) {}

  // Count one check; print the message when it fails
  bool check(bool ok, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void pass() { ++passed_; }

  void set_cycle(uint64_t cycle) { cycle_ = cycle; }
  uint64_t cycle() const { return cycle_; }
  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }
  bool exhausted() const { return failed_ >= max_failures_; }
  void set_quiet(bool quiet) { quiet_ = quiet; }

 private:
  void report(const char* format, va_list args);

  uint64_t max_failures_;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  uint64_t cycle_ = 0;
  bool quiet_ = false;
};

// Random source with the ranges the models need
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}

  uint64_t next() { return engine_(); }
  uint64_t range(uint64_t low, uint64_t high) {
    return low + (high > low ? engine_() % (high - low + 1) : 0);
  }
  bool percent(unsigned chance) { return engine_() % 100 < chance; }

 private:
  std::mt19937_64 engine_;
};

}  // namespace tb

#endif
