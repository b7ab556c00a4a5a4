// Register port driver

#ifndef TB_REG_DRIVER_H
#define TB_REG_DRIVER_H

#include <array>
#include <cstdint>
#include <functional>

#include "checker.h"
#include "tb_types.h"

namespace tb {

struct RegDriverConfig {
  bool writes = true;
  unsigned access_percent = 2;
  unsigned disable_min = 50;
  unsigned disable_max = 300;
  // Mean cycles between scheduled CTRL and AGING_LIMIT writes, 0 for none
  unsigned policy_period = 0;
};

class RegDriver {
 public:
  // Expected running bit of a thread, or -1 while it may be changing
  using RunningQuery = std::function<int(unsigned)>;

  RegDriver(Checker& checker, uint64_t seed, const RegDriverConfig& config);

  void set_running_query(RunningQuery query) { running_query_ = std::move(query); }
  void reset();
  void drive(uint64_t cycle, bool in_reset, RegRequest& request);
  void observe(uint64_t cycle, bool in_reset, bool ready, bool rvalid, uint32_t rdata);

  // Enable bits the block holds, and the cycle they last changed
  unsigned enables() const { return enable_; }
  uint64_t enables_changed() const { return enable_changed_; }
  uint64_t accesses() const { return accesses_; }
  // Writes to CTRL, THREAD_ENABLE and AGING_LIMIT
  const std::array<uint64_t, 3>& writes() const { return writes_; }

 private:
  void choose(uint64_t cycle);
  uint32_t expected(unsigned address) const;

  Checker& checker_;
  Random random_;
  RegDriverConfig config_;
  RunningQuery running_query_;
  RegRequest request_;
  bool read_pending_ = false;
  unsigned read_address_ = 0;
  uint32_t read_expected_ = 0;
  bool first_access_ = true;
  bool first_cycle_ = true;
  unsigned ctrl_ = 0;
  unsigned enable_ = 0xF;
  unsigned aging_ = 8;
  uint64_t enable_changed_ = 0;
  uint64_t reenable_cycle_ = 0;
  bool disabled_ = false;
  uint32_t drops_ = 0;
  uint64_t accesses_ = 0;
  std::array<uint64_t, 3> writes_{};

  // Scheduled policy writes
  uint64_t next_policy_write_ = 0;
  unsigned policy_step_ = 0;
};

}  // namespace tb

#endif
