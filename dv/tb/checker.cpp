// Pass and fail accounting

#include "checker.h"

#include <cstdio>

#include "tb_types.h"

namespace tb {

bool Checker::check(bool ok, const char* format, ...) {
  if (ok) {
    ++passed_;
    return true;
  }
  ++failed_;
  va_list args;
  va_start(args, format);
  report(format, args);
  va_end(args);
  return false;
}

void Checker::fail(const char* format, ...) {
  ++failed_;
  va_list args;
  va_start(args, format);
  report(format, args);
  va_end(args);
}

void Checker::report(const char* format, va_list args) {
  if (quiet_) {
    return;
  }
  std::printf("ERROR: cycle %llu: ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  std::fflush(stdout);
}

const char* end_type_name(unsigned end_type) {
  static const char* const names[] = {"fall", "cond", "jump", "call", "ijump", "icall", "ret", "trap"};
  return end_type < 8 ? names[end_type] : "?";
}

const char* cause_name(unsigned cause) {
  static const char* const names[] = {"mispredict", "trap", "trap-return", "fence.i",
                                      "sfence.vma", "thread-start", "thread-stop"};
  return cause < 7 ? names[cause] : "?";
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace tb
