// Spike commit log parser

#ifndef TB_COMMIT_LOG_H
#define TB_COMMIT_LOG_H

#include <cstdint>
#include <istream>
#include <string>
#include <vector>

namespace tb {

struct Store {
  uint64_t address = 0;
  uint64_t data = 0;
  unsigned bytes = 0;
};

// One instruction of the program's path, or a fetch that faulted
struct Record {
  uint64_t pc = 0;
  uint32_t raw = 0;
  bool compressed = false;
  bool committed = false;
  bool fetch_fault = false;
  bool trap = false;
  std::string trap_name;
  uint64_t tval = 0;
  unsigned priv = 3;
  unsigned next_priv = 3;
  bool satp_write = false;
  uint64_t satp = 0;
  uint64_t rs1_value = 0;
  uint64_t rs2_value = 0;
  std::vector<Store> stores;
  unsigned line = 0;
};

class CommitLog {
 public:
  // Parse a log written by spike -l --log-commits; the program runs from entry
  // and ends with the store to tohost. Returns false and sets error() on any
  // line it does not understand.
  bool parse(std::istream& input, uint64_t entry, uint64_t tohost);
  bool parse_text(const std::string& text, uint64_t entry, uint64_t tohost);

  const std::vector<Record>& records() const { return records_; }
  const std::string& error() const { return error_; }
  bool passed() const { return pass_code_ == 1; }

 private:
  bool fail(unsigned line, const std::string& message);
  bool parse_commit(const std::string& body, unsigned line);
  bool parse_trace(const std::string& body, unsigned line);
  bool parse_exception(const std::string& body, unsigned line);
  bool parse_tval(const std::string& body, unsigned line);
  bool flush_pending(unsigned line);
  void add(Record record);
  bool finish(unsigned last_line);

  std::vector<Record> all_;
  std::vector<Record> records_;
  std::string error_;
  uint64_t registers_[32] = {};
  bool pending_ = false;
  Record pending_record_;
  uint64_t pass_code_ = 0;
  uint64_t tohost_ = 0;
  bool ended_ = false;
  size_t end_index_ = 0;
};

}  // namespace tb

#endif
