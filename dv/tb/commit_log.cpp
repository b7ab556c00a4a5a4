// Spike commit log parser

#include "commit_log.h"

#include <cctype>
#include <cstdlib>
#include <sstream>

#include "riscv.h"
#include "tb_types.h"

namespace tb {

namespace {

constexpr unsigned kSatpCsr = 0x180;

bool parse_hex(const std::string& token, uint64_t& value, unsigned* digits = nullptr) {
  if (token.size() < 3 || token[0] != '0' || token[1] != 'x' || token.size() > 18) {
    return false;
  }
  value = 0;
  for (size_t index = 2; index < token.size(); ++index) {
    char c = token[index];
    if (!std::isxdigit(static_cast<unsigned char>(c))) {
      return false;
    }
    value = (value << 4) | static_cast<uint64_t>(std::isdigit(static_cast<unsigned char>(c))
                                                     ? c - '0'
                                                     : std::tolower(static_cast<unsigned char>(c)) - 'a' + 10);
  }
  if (digits) {
    *digits = static_cast<unsigned>(token.size() - 2);
  }
  return true;
}

// "(0x0000abcd)" with its digit count
bool parse_raw(const std::string& token, uint32_t& raw, unsigned& digits) {
  if (token.size() < 5 || token.front() != '(' || token.back() != ')') {
    return false;
  }
  uint64_t value = 0;
  if (!parse_hex(token.substr(1, token.size() - 2), value, &digits) || value > 0xFFFFFFFFull) {
    return false;
  }
  raw = static_cast<uint32_t>(value);
  return true;
}

bool parse_register(const std::string& token, char prefix, unsigned& number) {
  if (token.size() < 2 || token.size() > 3 || token[0] != prefix) {
    return false;
  }
  number = 0;
  for (size_t index = 1; index < token.size(); ++index) {
    if (!std::isdigit(static_cast<unsigned char>(token[index]))) {
      return false;
    }
    number = number * 10 + static_cast<unsigned>(token[index] - '0');
  }
  return number < 32;
}

// "c384_satp" gives 0x180
bool parse_csr(const std::string& token, unsigned& number) {
  if (token.size() < 3 || token[0] != 'c') {
    return false;
  }
  size_t underscore = token.find('_');
  if (underscore == std::string::npos || underscore < 2) {
    return false;
  }
  number = 0;
  for (size_t index = 1; index < underscore; ++index) {
    if (!std::isdigit(static_cast<unsigned char>(token[index]))) {
      return false;
    }
    number = number * 10 + static_cast<unsigned>(token[index] - '0');
  }
  return number < 4096;
}

std::vector<std::string> split(const std::string& text) {
  std::istringstream stream(text);
  std::vector<std::string> words;
  std::string word;
  while (stream >> word) {
    words.push_back(word);
  }
  return words;
}

bool is_fetch_fault_name(const std::string& name) {
  return name == "trap_instruction_page_fault" || name == "trap_instruction_access_fault" ||
         name == "trap_instruction_address_misaligned";
}

bool is_known_trap(const std::string& name) {
  static const char* const names[] = {
      "trap_instruction_address_misaligned", "trap_instruction_access_fault", "trap_illegal_instruction",
      "trap_breakpoint", "trap_load_address_misaligned", "trap_load_access_fault",
      "trap_store_address_misaligned", "trap_store_access_fault", "trap_user_ecall", "trap_supervisor_ecall",
      "trap_machine_ecall", "trap_instruction_page_fault", "trap_load_page_fault", "trap_store_page_fault"};
  for (const char* known : names) {
    if (name == known) {
      return true;
    }
  }
  return false;
}

}  // namespace

bool CommitLog::fail(unsigned line, const std::string& message) {
  if (error_.empty()) {
    error_ = "line " + std::to_string(line) + ": " + message;
  }
  return false;
}

bool CommitLog::parse_text(const std::string& text, uint64_t entry, uint64_t tohost) {
  std::istringstream stream(text);
  return parse(stream, entry, tohost);
}

bool CommitLog::parse(std::istream& input, uint64_t entry, uint64_t tohost) {
  all_.clear();
  records_.clear();
  error_.clear();
  for (uint64_t& value : registers_) {
    value = 0;
  }
  pending_ = false;
  pass_code_ = 0;
  tohost_ = tohost;
  ended_ = false;

  std::string text;
  unsigned line = 0;
  while (std::getline(input, text)) {
    ++line;

    // Every line names hart 0: "core   0: ..."
    const std::string prefix = "core";
    size_t colon = text.find(':');
    if (text.compare(0, prefix.size(), prefix) != 0 || colon == std::string::npos) {
      return fail(line, "not a Spike log line: " + text);
    }
    std::vector<std::string> core = split(text.substr(prefix.size(), colon - prefix.size()));
    if (core.size() != 1 || core[0] != "0") {
      return fail(line, "only hart 0 is expected: " + text);
    }
    std::string body = text.substr(colon + 1);
    std::vector<std::string> words = split(body);
    if (words.empty()) {
      return fail(line, "empty log entry");
    }

    bool ok = false;
    if (words[0] == ">>>>") {
      ok = words.size() == 2;
    } else if (words[0] == "exception") {
      ok = parse_exception(body, line);
    } else if (words[0] == "tval") {
      ok = parse_tval(body, line);
    } else if (words[0].size() == 1 && std::isdigit(static_cast<unsigned char>(words[0][0]))) {
      ok = parse_commit(body, line);
    } else if (words[0].compare(0, 2, "0x") == 0) {
      ok = parse_trace(body, line);
    }
    if (!ok) {
      return error_.empty() ? fail(line, "unrecognized log line: " + text) : false;
    }
  }
  if (!flush_pending(line)) {
    return false;
  }

  // Keep the program from its entry to the tohost store
  size_t first = 0;
  while (first < all_.size() && all_[first].pc != entry) {
    ++first;
  }
  if (first == all_.size()) {
    return fail(line, "entry point " + hex(entry) + " never executed");
  }
  if (!ended_) {
    return fail(line, "no store to tohost at " + hex(tohost));
  }
  records_.assign(all_.begin() + static_cast<long>(first), all_.begin() + static_cast<long>(end_index_) + 1);
  all_.clear();
  return finish(line);
}

// Privilege of records without a commit line, and after traps and returns
bool CommitLog::finish(unsigned last_line) {
  for (size_t index = 0; index < records_.size(); ++index) {
    Record& record = records_[index];
    if (index > 0 && !record.committed) {
      record.priv = records_[index - 1].next_priv;
    }
    if (index > 0 && record.committed && record.priv != records_[index - 1].next_priv) {
      return fail(record.line, "privilege changed without a trap or return");
    }
    bool changes = record.trap || is_mret(record.raw) || is_sret(record.raw);
    if (!changes) {
      record.next_priv = record.priv;
      continue;
    }
    if (index + 1 >= records_.size()) {
      return fail(last_line, "log ends in a trap or return");
    }
    const Record& next = records_[index + 1];
    if (!next.committed) {
      return fail(next.line, "privilege after a trap or return is unknown");
    }
    record.next_priv = next.priv;
  }
  if (!passed()) {
    return fail(last_line, "program wrote failure code " + hex(pass_code_) + " to tohost");
  }
  return true;
}

void CommitLog::add(Record record) {
  all_.push_back(std::move(record));
  const Record& last = all_.back();
  if (ended_) {
    return;
  }
  for (const Store& store : last.stores) {
    if (store.address == tohost_) {
      ended_ = true;
      end_index_ = all_.size() - 1;
      pass_code_ = store.data;
    }
  }
}

bool CommitLog::flush_pending(unsigned line) {
  if (pending_) {
    return fail(line, "instruction at " + hex(pending_record_.pc) + " neither committed nor trapped");
  }
  return true;
}

// "0x0000000080000000 (0x00000297) auipc t0, 0x0"
bool CommitLog::parse_trace(const std::string& body, unsigned line) {
  std::vector<std::string> words = split(body);
  uint64_t pc = 0;
  uint32_t raw = 0;
  unsigned digits = 0;
  if (words.size() < 3 || !parse_hex(words[0], pc) || !parse_raw(words[1], raw, digits)) {
    return fail(line, "malformed instruction line");
  }
  if (!flush_pending(line)) {
    return false;
  }
  pending_ = true;
  pending_record_ = Record();
  pending_record_.pc = pc;
  pending_record_.raw = is_compressed(raw) ? raw & 0xFFFF : raw;
  pending_record_.compressed = is_compressed(raw);
  pending_record_.line = line;
  if (is_sfence_vma(raw)) {
    pending_record_.rs1_value = registers_[rs1_of(raw)];
    pending_record_.rs2_value = registers_[rs2_of(raw)];
  }
  return true;
}

// "3 0x0000000080000000 (0x00000297) x5  0x0000000080000000 mem 0x... 0x..."
bool CommitLog::parse_commit(const std::string& body, unsigned line) {
  std::vector<std::string> words = split(body);
  uint64_t pc = 0;
  uint32_t raw = 0;
  unsigned digits = 0;
  unsigned priv = static_cast<unsigned>(words[0][0] - '0');
  if (words.size() < 3 || !parse_hex(words[1], pc) || !parse_raw(words[2], raw, digits)) {
    return fail(line, "malformed commit line");
  }
  if (priv != PRIV_U && priv != PRIV_S && priv != PRIV_M) {
    return fail(line, "unknown privilege " + words[0]);
  }
  // Spike prints a jump to itself once and then only its commits
  bool repeat = !pending_ && !all_.empty() && all_.back().committed && all_.back().pc == pc &&
                all_.back().raw == (is_compressed(raw) ? raw & 0xFFFF : raw) && all_.back().stores.empty();
  if (repeat) {
    pending_ = true;
    pending_record_ = all_.back();
  }
  if (!pending_ || pending_record_.pc != pc) {
    return fail(line, "commit of " + hex(pc) + " without its instruction line");
  }
  bool compressed = digits == 4;
  if ((digits != 4 && digits != 8) || compressed != pending_record_.compressed || raw != pending_record_.raw) {
    return fail(line, "commit encoding differs from the instruction line");
  }
  Record record = pending_record_;
  pending_ = false;
  record.committed = true;
  record.priv = priv;
  record.line = line;

  for (size_t index = 3; index < words.size();) {
    const std::string& word = words[index];
    unsigned number = 0;
    uint64_t value = 0;
    if (word == "mem") {
      uint64_t address = 0;
      if (index + 1 >= words.size() || !parse_hex(words[index + 1], address)) {
        return fail(line, "malformed memory access");
      }
      index += 2;
      unsigned data_digits = 0;
      if (index < words.size() && parse_hex(words[index], value, &data_digits)) {
        if (data_digits != 2 && data_digits != 4 && data_digits != 8 && data_digits != 16) {
          return fail(line, "store data of odd width");
        }
        record.stores.push_back(Store{address, value, data_digits / 2});
        ++index;
      }
      continue;
    }
    if (index + 1 >= words.size() || !parse_hex(words[index + 1], value)) {
      return fail(line, "write without a value: " + word);
    }
    if (parse_register(word, 'x', number)) {
      if (number != 0) {
        registers_[number] = value;
      }
    } else if (parse_register(word, 'f', number)) {
      // Floating-point results do not matter to fetch
    } else if (parse_csr(word, number)) {
      if (number == kSatpCsr) {
        record.satp_write = true;
        record.satp = value;
      }
    } else {
      return fail(line, "unknown write target " + word);
    }
    index += 2;
  }
  add(std::move(record));
  return true;
}

// "exception trap_machine_ecall, epc 0x0000000080000014"
bool CommitLog::parse_exception(const std::string& body, unsigned line) {
  std::vector<std::string> words = split(body);
  uint64_t epc = 0;
  if (words.size() != 4 || words[1].back() != ',' || words[2] != "epc" || !parse_hex(words[3], epc)) {
    return fail(line, "malformed exception line");
  }
  std::string name = words[1].substr(0, words[1].size() - 1);
  if (!is_known_trap(name)) {
    return fail(line, "unexpected exception " + name);
  }
  Record record;
  if (pending_) {
    if (pending_record_.pc != epc) {
      return fail(line, "exception at " + hex(epc) + " while " + hex(pending_record_.pc) + " executes");
    }
    record = pending_record_;
    pending_ = false;
  } else {
    if (!is_fetch_fault_name(name)) {
      return fail(line, "exception " + name + " without an instruction");
    }
    record.pc = epc;
    record.fetch_fault = true;
  }
  record.trap = true;
  record.trap_name = name;
  record.tval = 0;
  record.line = line;
  add(std::move(record));
  return true;
}

// "tval 0x0000000040001000" after an exception
bool CommitLog::parse_tval(const std::string& body, unsigned line) {
  std::vector<std::string> words = split(body);
  uint64_t value = 0;
  if (words.size() != 2 || !parse_hex(words[1], value)) {
    return fail(line, "malformed tval line");
  }
  if (all_.empty() || !all_.back().trap || pending_) {
    return fail(line, "tval without an exception");
  }
  all_.back().tval = value;
  return true;
}

}  // namespace tb
