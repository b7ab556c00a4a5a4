// Test program image, symbols and commit log

#include "program.h"

#include <fstream>
#include <iterator>
#include <map>
#include <sstream>

namespace tb {

namespace {

// "0000000080000000 T _start" lines from nm
bool read_symbols(const std::string& path, std::map<std::string, uint64_t>& symbols, std::string& error) {
  std::ifstream input(path);
  if (!input) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(input, line)) {
    std::istringstream words(line);
    std::string address;
    std::string kind;
    std::string name;
    if (!(words >> address >> kind >> name)) {
      continue;
    }
    symbols[name] = std::stoull(address, nullptr, 16);
  }
  return true;
}

// Section .high from NAME.high.bin, for a program whose symbols name _high_start
bool read_high(const std::string& stem, const std::map<std::string, uint64_t>& symbols, uint64_t& base,
               std::vector<uint8_t>& image, std::string& error) {
  auto found = symbols.find("_high_start");
  if (found == symbols.end()) {
    return true;
  }
  base = found->second;
  std::ifstream binary(stem + ".high.bin", std::ios::binary);
  if (!binary) {
    error = "cannot open " + stem + ".high.bin";
    return false;
  }
  image.assign(std::istreambuf_iterator<char>(binary), std::istreambuf_iterator<char>());
  if (image.empty()) {
    error = stem + ".high.bin is empty";
    return false;
  }
  return true;
}

}  // namespace

bool Program::load(const std::string& directory, const std::string& program_name, std::string& error) {
  name = program_name;
  std::string stem = directory + "/" + program_name;

  std::map<std::string, uint64_t> symbols;
  if (!read_symbols(stem + ".sym", symbols, error)) {
    return false;
  }
  for (const char* required : {"_image_base", "_start", "tohost"}) {
    if (!symbols.count(required)) {
      error = stem + ".sym has no symbol " + required;
      return false;
    }
  }
  base = symbols["_image_base"];
  entry = symbols["_start"];
  tohost = symbols["tohost"];

  std::ifstream binary(stem + ".bin", std::ios::binary);
  if (!binary) {
    error = "cannot open " + stem + ".bin";
    return false;
  }
  image.assign(std::istreambuf_iterator<char>(binary), std::istreambuf_iterator<char>());
  if (!read_high(stem, symbols, high_base, high_image, error)) {
    return false;
  }

  std::ifstream log_file(stem + ".log");
  if (!log_file) {
    error = "cannot open " + stem + ".log";
    return false;
  }
  if (!log.parse(log_file, entry, tohost)) {
    error = stem + ".log: " + log.error();
    return false;
  }
  return true;
}

}  // namespace tb
