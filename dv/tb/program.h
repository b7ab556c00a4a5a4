// Test program image, symbols and commit log

#ifndef TB_PROGRAM_H
#define TB_PROGRAM_H

#include <cstdint>
#include <string>
#include <vector>

#include "commit_log.h"

namespace tb {

// Every program owns this much memory from its base, stack included
constexpr uint64_t kProgramRegionBytes = 0x100000;

struct Program {
  std::string name;
  uint64_t base = 0;
  uint64_t entry = 0;
  uint64_t tohost = 0;
  std::vector<uint8_t> image;
  // Section .high, for programs whose symbols name _high_start
  uint64_t high_base = 0;
  std::vector<uint8_t> high_image;
  CommitLog log;

  // Read <dir>/<name>.bin, .sym and .log, and .high.bin when the symbols ask for it; false with a message on error
  bool load(const std::string& directory, const std::string& program_name, std::string& error);
};

}  // namespace tb

#endif
