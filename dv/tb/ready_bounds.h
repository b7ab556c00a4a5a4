// Delivery bounds under a ready pattern

#ifndef TB_READY_BOUNDS_H
#define TB_READY_BOUNDS_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "checker.h"
#include "tb_types.h"

namespace tb {

struct BoundsSetup {
  uint64_t from = 0;
  uint64_t to = 0;
  unsigned programs = 0;
  // Period of each thread whose ready follows the pattern, 0 for the others
  std::array<unsigned, kThreads> period{};
  unsigned width = 1;
  unsigned held_low = 0;
  // Threads outside the pattern whose ready stays high
  unsigned always_ready = 0;
  // Squashes and wait counts are seen, so the cycles that a bound leaves out can be told
  bool observed = true;
};

class ReadyBounds {
 public:
  ReadyBounds(Checker& checker, const BoundsSetup& setup);

  // Print the bound that each thread is judged against
  void announce() const;
  // One cycle out of reset: the port, the ready driven, the squash bus, and each thread's wait count with the
  // aging limit in effect
  void observe(uint64_t cycle, const Slot* slots, unsigned ready, const Squash* squashes,
               const std::array<unsigned, kThreads>& waits, unsigned aging_limit);
  void report(uint64_t end_cycle);

 private:
  enum class Row { None, Frequent, OneSlow, SlowSet, HeldLow };

  // A restart from its squash until the slot at its target is on the port. Older slots that a predecode squash
  // left in place go first, and while they wait the thread offers no first slot (blocked).
  struct Restart {
    bool pending = false;
    bool backend = false;
    bool blocked = false;
    uint64_t target = 0;
    unsigned index = 0;
    uint64_t squashed = 0;
    uint64_t since = 0;
    uint64_t count = 0;
    uint64_t longest = 0;
  };

  struct Judge {
    unsigned thread = 0;
    Row row = Row::None;
    uint64_t window = 0;
    uint64_t judge_from = 0;
    uint64_t spanned = 0;
    uint64_t judged = 0;
    uint64_t own_restart = 0;
    uint64_t other_restart = 0;
    uint64_t aged = 0;
    uint64_t transfers = 0;
    // Windows of judged cycles only (frequent and slow sets), and every cycle without a transfer
    uint64_t run = 0;
    uint64_t longest_run = 0;
    uint64_t longest_run_from = 0;
    uint64_t gap = 0;
    uint64_t longest_gap = 0;
    uint64_t longest_gap_from = 0;
    // Ready cycles of a lone slow thread
    uint64_t readies = 0;
    uint64_t ready_misses = 0;
    uint64_t misses = 0;
    uint64_t first_miss = 0;
    // Held low: the stretch since the last back-end squash, the pause ends found in it and the hold after the last
    uint64_t stretch_from = 0;
    uint64_t on_port = 0;
    uint64_t off_run = 0;
    uint64_t hold_from = 0;
    uint64_t on_port_before_hold = 0;
    uint64_t pause_ends = 0;
    uint64_t worst_on_port = 0;
    uint64_t worst_cycles = 0;
    uint64_t redirects = 0;
  };

  std::string row_text(const Judge& judge) const;
  void judge_window(Judge& judge, uint64_t cycle, bool transfer, bool excluded);
  void judge_ready(Judge& judge, uint64_t cycle, bool ready, bool transfer, bool excluded);
  void judge_held_low(Judge& judge, uint64_t cycle, bool on_port, bool squashed);

  Checker& checker_;
  BoundsSetup setup_;
  // A lone slow thread is judged against two rows, every other thread against one at most
  std::vector<Judge> judges_;
  unsigned judged_threads_ = 0;
  std::array<Restart, kThreads> restarts_{};
  std::array<uint64_t, kThreads> last_transfer_{};
  std::array<bool, kThreads> transferred_{};
  unsigned aged_before_ = 0;
  unsigned on_port_before_ = 0;
};

}  // namespace tb

#endif
