// Top-level test list

#ifndef TB_TEST_LIST_H
#define TB_TEST_LIST_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "checker.h"
#include "tb_types.h"

namespace tb {

// One line: name, seeds, one program per thread ("-" leaves a thread idle), options
struct TestCase {
  std::string name;
  uint64_t seed = 1;
  std::vector<uint64_t> seeds;
  std::string programs[kThreads];
  std::map<std::string, std::string> options;

  double number(const std::string& key, double fallback) const;
  bool flag(const std::string& key, bool fallback) const;
};

bool read_test_list(const std::string& path, std::vector<TestCase>& tests, std::string& error);
bool parse_test_line(const std::string& line, TestCase& test, std::string& error);

// Fail a test that names a minimum for a corner case and reached it fewer times
void check_minimum(Checker& checker, const TestCase& test, const char* option, uint64_t count,
                   const std::string& what);

}  // namespace tb

#endif
