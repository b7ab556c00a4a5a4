// L2 TLB model

#ifndef TB_L2_TLB_H
#define TB_L2_TLB_H

#include <cstdint>
#include <vector>

#include "checker.h"
#include "memory.h"
#include "tb_types.h"

namespace tb {

struct L2TlbConfig {
  unsigned latency_min = 2;
  unsigned latency_max = 30;
  unsigned ready_percent = 80;
};

class L2Tlb {
 public:
  L2Tlb(Checker& checker, uint64_t seed, const Memory& memory, const L2TlbConfig& config);

  void reset();
  void drive(uint64_t cycle, bool& ready, PtwResponse& response);
  void observe(uint64_t cycle, const PtwRequest& request);

  bool idle() const { return walks_.empty(); }
  uint64_t walks() const { return total_; }
  uint64_t faults() const { return faults_; }

 private:
  struct Walk {
    PtwRequest request;
    uint64_t ready_cycle = 0;
  };

  Checker& checker_;
  Random random_;
  const Memory& memory_;
  L2TlbConfig config_;
  std::vector<Walk> walks_;
  bool ready_ = false;
  uint64_t total_ = 0;
  uint64_t faults_ = 0;
};

}  // namespace tb

#endif
