// Stalls of a held back end

#ifndef TB_HELD_STALLS_H
#define TB_HELD_STALLS_H

#include <array>
#include <cstdint>
#include <vector>

#include "backend.h"
#include "checker.h"
#include "tb_types.h"

namespace tb {

struct StallLimits {
  // Slots per cycle that the threads not held must take over each stall, 0 for no limit
  double min_other_slots = 0.0;
};

class HeldStalls {
 public:
  HeldStalls(Checker& checker, const std::vector<ReadyStall>& stalls, const StallLimits& limits);

  // Print the stalls and the bounds that each is judged against
  void announce() const;
  // One cycle out of reset, with each thread's wait count and the aging limit in effect
  void observe(uint64_t cycle, const Slot* slots, unsigned ready, const Squash* squashes,
               const std::array<unsigned, kThreads>& waits, unsigned aging_limit);
  void report(uint64_t end_cycle);

 private:
  struct Stall {
    ReadyStall plan;
    bool done = false;
    // Level that the held thread's last ready set, and its long hold
    unsigned level = 1;
    uint64_t hold = 16;
    // Held thread: its stretch from the stall start or its last back-end squash
    uint64_t stretch_from = 0;
    uint64_t on_port = 0;
    uint64_t off_run = 0;
    uint64_t pause_ends = 0;
    uint64_t on_port_at_pause_end = 0;
    uint64_t worst_on_port = 0;
    uint64_t worst_cycles = 0;
    uint64_t share_misses = 0;
    uint64_t redirects = 0;
    // First pause of the held thread, and the cycles it lost before it to threads ranked out of turn
    bool first_pause = false;
    bool first_late = false;
    uint64_t first_pause_from = 0;
    uint64_t first_on_port = 0;
    uint64_t lost = 0;
    // Slow thread
    uint64_t slow_readies = 0;
    uint64_t slow_transfers = 0;
    uint64_t slow_run = 0;
    uint64_t slow_longest = 0;
    uint64_t slow_longest_from = 0;
    bool slow_over = false;
    // Slots that transferred, of every thread and of the threads not held
    uint64_t slots = 0;
    uint64_t other_slots = 0;
  };

  // Gaps between a thread's readies, the last four of them
  struct Readies {
    uint64_t last = 0;
    std::array<uint64_t, 4> gaps{1, 1, 1, 1};
    unsigned next = 0;
    unsigned level = 1;
  };

  struct Restart {
    bool pending = false;
    uint64_t target = 0;
    uint64_t since = 0;
  };

  uint64_t first_pause_latest(const Stall& stall) const;
  uint64_t slow_bound(const Stall& stall) const;
  void note_ready(unsigned id, uint64_t cycle);
  void judge_held(Stall& stall, uint64_t cycle, bool on_port, bool squashed, bool out_of_turn);
  void judge_slow(Stall& stall, uint64_t cycle, bool ready, bool transfer);
  void close(Stall& stall, uint64_t end_cycle);

  Checker& checker_;
  StallLimits limits_;
  std::vector<Stall> stalls_;
  std::array<Restart, kThreads> restarts_{};
  std::array<Readies, kThreads> readies_{};
  bool observed_ = false;
  unsigned aged_before_ = 0;
};

}  // namespace tb

#endif
