// Checks of the design review cases

#ifndef TB_REVIEW_CASES_H
#define TB_REVIEW_CASES_H

#include <array>
#include <cstdint>
#include <map>

#include "checker.h"
#include "test_list.h"
#include "tb_types.h"

namespace tb {

// Fetch room and thread status nets of one cycle
struct FetchRoom {
  std::array<unsigned, kThreads> align_free{};
  std::array<bool, kThreads> first_valid{};
  std::array<uint64_t, kThreads> first_window{};
  std::array<bool, kThreads> second_valid{};
  std::array<uint64_t, kThreads> second_window{};
  unsigned fault_stop = 0;
  unsigned fill_wait = 0;
  unsigned walk_wait = 0;
};

class ReviewCases {
 public:
  ReviewCases(Checker& checker, const TestCase& test);

  void reset();
  void observe(uint64_t cycle, const Slot* slots, unsigned ready, const Redirect& sent, const Observation& seen,
               const FetchRoom& room, const ArRequest& ar, bool ar_ready);
  void report();

  // Enables that this cycle's fetch pick and predictor slot use, from the register writes that transferred before it
  void observe_enables(uint64_t cycle, unsigned enables, const Observation& seen);

 private:
  enum KeptKind : unsigned { KEPT_JUMP_BEFORE_END = 0, KEPT_TAKEN_END_CLOSED = 1, KEPT_KINDS = 2 };

  struct PredictedEntry {
    bool valid = false;
    uint64_t start = 0;
    unsigned length = 0;
    unsigned end_type = END_FALL;
  };

  struct KeptSlot {
    bool armed = false;
    unsigned index = 0;
    unsigned length = 0;
    KeptKind kind = KEPT_JUMP_BEFORE_END;
  };

  // A predecode redirect to a direct jump or call raised while its thread waited for a fill
  struct WaitJump {
    bool armed = false;
    unsigned index = 0;
    uint64_t target = 0;
    uint64_t squash_cycle = 0;
  };

  // The last predecode redirect of a thread, by its entry and length, and a jump raised in a wait or while disabled,
  // until its target is delivered
  struct PredecodeEnd {
    bool valid = false;
    unsigned index = 0;
    unsigned length = 0;
  };

  struct HeldJump {
    bool armed = false;
    unsigned index = 0;
    uint64_t target = 0;
  };

  struct ThreadState {
    bool have_last = false;
    Slot last;
    // PC of the first slot of each entry, from which lengths count
    std::array<uint64_t, kFtqDepth> first_pc{};
    std::array<bool, kFtqDepth> first_known{};
    uint64_t last_cycle = 0;
    uint64_t not_ready_cycle = 0;
    uint64_t squash_cycle = 0;
    bool squashed = false;
    WaitJump wait_jump;
    PredecodeEnd predecode_end;
    HeldJump fault_jump;
    HeldJump disabled_jump;
    uint64_t quiet_until = 0;
    bool redirected = false;
    std::array<PredictedEntry, kFtqDepth> predicted{};
    KeptSlot kept;
  };

  void note_entry(unsigned thread, const Slot& slot);
  bool ends_entry_at(const ThreadState& state, unsigned index, unsigned length, const Slot& slot) const;
  void check_flag(unsigned thread, const Slot& slot);
  void check_kept(unsigned thread, const Slot& slot);
  void arm_kept(unsigned thread, const Squash& squash);
  void check_room(const Observation& seen, const FetchRoom& room);
  void time_wait_jump(unsigned thread, const Slot& slot);
  void check_fault_slot(unsigned thread, const Slot& slot);

  Checker& checker_;
  const TestCase& test_;
  bool flag_rule_ = false;
  bool room_rule_ = false;
  uint64_t cycle_ = 0;
  std::array<ThreadState, kThreads> threads_{};

  // Fetch requests and squashes of the two cycles before
  std::array<std::array<unsigned, kThreads>, 2> windows_before_{};
  std::array<unsigned, 2> squashed_before_{};
  unsigned fill_wait_before_ = 0;
  unsigned walk_or_fault_before_ = 0;
  std::map<uint64_t, uint64_t> line_requested_;
  uint64_t fence_cycle_ = 0;

  // Counts
  uint64_t flag_checks_ = 0;
  uint64_t flag_errors_ = 0;
  std::array<uint64_t, KEPT_KINDS> kept_armed_{};
  std::array<uint64_t, KEPT_KINDS> kept_seen_{};
  uint64_t room_checks_ = 0;
  uint64_t room_errors_ = 0;
  uint64_t pairs_ = 0;
  uint64_t room_one_pairs_ = 0;
  uint64_t room_one_pairs_split_ = 0;
  uint64_t wait_jumps_armed_ = 0;
  uint64_t wait_jumps_ = 0;
  uint64_t wait_jumps_over_ = 0;
  unsigned wait_jump_worst_ = 0;
  uint64_t wait_jump_worst_cycle_ = 0;
  bool wait_rule_ = false;
  bool enable_rule_ = false;
  bool fault_rule_ = false;
  unsigned wait_jump_limit_ = 4;
  uint64_t fill_cycles_ = 0;
  uint64_t straddle_faults_ = 0;
  uint64_t faults_redirected_ = 0;
  uint64_t fault_jumps_armed_ = 0;
  uint64_t fault_jumps_ = 0;
  unsigned enables_ = kThreadEnableMask;
  uint64_t disabled_cycles_ = 0;
  uint64_t disabled_predecodes_ = 0;
  uint64_t disabled_resumed_ = 0;
  uint64_t same_cycle_pairs_ = 0;
  uint64_t same_bank_pairs_ = 0;
};

}  // namespace tb

#endif
