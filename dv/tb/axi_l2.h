// L2 model: AXI4 read slave

#ifndef TB_AXI_L2_H
#define TB_AXI_L2_H

#include <array>
#include <cstdint>
#include <set>
#include <vector>

#include "checker.h"
#include "memory.h"
#include "tb_types.h"

namespace tb {

struct AxiL2Config {
  unsigned latency_min = 4;
  unsigned latency_max = 40;
  unsigned arready_percent = 70;
  unsigned gap_percent = 25;
  unsigned error_percent = 0;
  bool interleave = true;
};

struct AxiL2Stats {
  uint64_t bursts = 0;
  uint64_t beats = 0;
  uint64_t errors = 0;
  unsigned max_outstanding = 0;
};

class AxiL2 {
 public:
  AxiL2(Checker& checker, uint64_t seed, const Memory& memory, const AxiL2Config& config);

  void reset();
  // Outputs of the slave for this cycle
  void drive(uint64_t cycle, bool& arready, RBeat& beat);
  // Channel state seen in this cycle; completes the handshakes
  void observe(uint64_t cycle, const ArRequest& request, bool rready);

  // True when a half line holding this address was answered with an error
  bool errored(uint64_t address) const { return errored_halves_.count(address / 32) != 0; }
  bool idle() const { return bursts_.empty(); }
  // Bursts accepted and not yet answered in full whose line a store has changed since the request
  unsigned stale_bursts() const;
  const AxiL2Stats& stats() const { return stats_; }

 private:
  struct Burst {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t ready_cycle = 0;
    unsigned beats_sent = 0;
    bool error_half[2] = {false, false};
    unsigned error_resp = 2;
    bool in_range = false;
    std::array<uint64_t, 8> data{};
  };

  uint64_t beat_address(const Burst& burst, unsigned beat) const;

  Checker& checker_;
  Random random_;
  const Memory& memory_;
  AxiL2Config config_;
  std::vector<Burst> bursts_;
  std::set<uint64_t> errored_halves_;
  bool arready_ = false;
  RBeat beat_;
  int beat_burst_ = -1;
  ArRequest held_;
  bool holding_ = false;
  AxiL2Stats stats_;
};

}  // namespace tb

#endif
