// Back-end model

#ifndef TB_BACKEND_H
#define TB_BACKEND_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "checker.h"
#include "memory.h"
#include "program.h"
#include "tb_types.h"

namespace tb {

// A back end held low in cycles from to to - 1. A slow thread, when given, is ready in that time only in the
// cycles whose number modulo slow_period is slow_phase.
struct ReadyStall {
  unsigned thread = 0;
  uint64_t from = 0;
  uint64_t to = 0;
  int slow = -1;
  unsigned slow_period = 0;
  unsigned slow_phase = 0;
};

struct BackendConfig {
  unsigned ready_percent = 90;
  unsigned ready_stall_percent = 1;
  unsigned resolve_min = 1;
  unsigned resolve_max = 12;
  unsigned retire_percent = 80;
  unsigned start_delay_max = 20;
  unsigned stop_delay_max = 10;
  unsigned icount_max = 40;
  // Threads whose instruction count stays in the top tenth of its range
  unsigned icount_high = 0;
  bool start_in_first_cycle = false;
  // Periodic ready for ready_cycles cycles from cycle ready_from: thread t of ready_threads is ready in
  // ready_width cycles of every ready_period, from each cycle c with c mod ready_period equal to t mod ready_period
  unsigned ready_period = 0;
  unsigned ready_width = 1;
  unsigned ready_threads = 0;
  uint64_t ready_from = 0;
  uint64_t ready_cycles = 0;
  uint64_t max_transfer_wait = 300;
  // A thread with a period of its own is ready in ready_width cycles of every thread_period, from each cycle whose
  // offset from ready_from modulo the period is thread_phase. It takes no part in ready_period.
  std::array<unsigned, kThreads> thread_period{};
  std::array<unsigned, kThreads> thread_phase{};
  // Threads whose ready stays low for the whole pattern
  unsigned held_low = 0;
  // Stalls one after another, outside the pattern
  std::vector<ReadyStall> stalls;
};

// Inputs of the top that the back end drives in one cycle
struct BackendDrive {
  unsigned ready = 0;
  std::array<unsigned, kThreads> icount{};
  Redirect redirect;
  Retire retire;
  std::array<unsigned, kThreads> priv{};
  std::array<uint64_t, kThreads> satp{};
};

struct BackendStats {
  uint64_t records = 0;
  uint64_t correct_slots = 0;
  uint64_t wrong_slots = 0;
  uint64_t wrong_checked = 0;
  uint64_t ignored_slots = 0;
  uint64_t retirements = 0;
  uint64_t injected_faults = 0;
  std::array<uint64_t, 7> redirects{};
};

// Transfers of one thread while the ready pattern runs
struct PatternStats {
  uint64_t slots = 0;
  uint64_t ready_cycles = 0;
  uint64_t wait = 0;
  uint64_t longest_wait = 0;
  uint64_t longest_wait_from = 0;
  // First cycle of the pattern in which the thread held no undelivered work, 0 if none
  uint64_t idle_from = 0;
  bool over_bound = false;
};

class Backend {
 public:
  // True when the L2 answered the half line holding this physical address with an error
  using ErrorQuery = std::function<bool(uint64_t)>;

  Backend(Checker& checker, uint64_t seed, Memory& memory, const BackendConfig& config);

  void assign(unsigned thread, const Program* program);
  void set_error_query(ErrorQuery query) { error_query_ = std::move(query); }

  // Back to the state after reset; threads start after a random delay from now
  void reset(uint64_t cycle);
  void drive(uint64_t cycle, BackendDrive& drive);
  // Redirect a thread in this cycle at its last received instruction, to the next PC of its path; false when the
  // thread is not on its path or a redirect is already driven
  bool cut(uint64_t cycle, unsigned thread, BackendDrive& drive);
  // Target that a cut or start of the thread would have now; false past the end of its log
  bool next_target(unsigned thread, uint64_t& target) const;
  // Start a running thread again in this cycle at the next instruction it has not received, or stop it now and
  // start it there after a random delay; false when the thread is not on its path or a redirect is already driven
  bool restart(uint64_t cycle, unsigned thread, bool stop_first, BackendDrive& drive);
  // Slots on the port in this cycle; those of ready threads transfer
  void observe(uint64_t cycle, const Slot* slots, unsigned lanes);

  bool finished() const;
  bool started(unsigned thread) const;
  // Stopped, and not waiting to be started again
  bool done(unsigned thread) const;
  bool stopped(unsigned thread) const;
  size_t position(unsigned thread) const { return threads_[thread].position; }
  size_t length(unsigned thread) const;
  // PC of the next instruction the thread has not received, 0 past its log
  uint64_t next_pc(unsigned thread) const;
  uint64_t last_progress() const { return last_progress_; }
  const BackendStats& stats(unsigned thread) const { return threads_[thread].stats; }
  const Redirect& sent() const { return sent_; }
  unsigned ready() const { return ready_; }
  bool pattern_set() const;
  // Threads whose ready follows the pattern, and the pattern's own period of a thread (0 when it has none)
  unsigned patterned() const;
  unsigned pattern_period(unsigned id) const;
  const BackendConfig& config() const { return config_; }
  bool in_pattern(uint64_t cycle) const;
  // Print the transfers of each thread under the ready pattern and fail a thread that waited too long
  void report_pattern(uint64_t end_cycle);

 private:
  enum class Phase { Idle, Running, Diverged, Finishing, Stopped };

  struct Entry {
    unsigned index = 0;
    uint64_t start = 0;
    unsigned parcels = 0;
    unsigned last_end = END_FALL;
    bool closed = false;
    unsigned length = 0;
    uint64_t target = 0;
    unsigned end_type = END_FALL;
    bool waiting_redirect = false;
    uint64_t retire_after = 0;
  };

  struct Pending {
    bool valid = false;
    Redirect redirect;
    uint64_t ready_cycle = 0;
    bool change_priv = false;
    unsigned priv = PRIV_M;
    bool resume = false;
  };

  // Last sfence.vma of the thread, pending until its redirect is sent
  struct Fence {
    bool seen = false;
    bool pending = false;
    uint64_t pc = 0;
    uint64_t sent_cycle = 0;
    Redirect redirect;
    bool leaf_found = false;
    unsigned leaf_level = 0;
  };

  struct Thread {
    const Program* program = nullptr;
    Phase phase = Phase::Idle;
    size_t position = 0;
    bool shadow = false;
    uint64_t shadow_until = 0;
    bool expect_first = false;
    uint64_t first_pc = 0;
    unsigned first_index = 0;
    bool have_last = false;
    Slot last;
    bool check_target = false;
    size_t target_record = 0;
    std::deque<Entry> entries;
    Pending pending;
    Redirect last_redirect;
    unsigned priv = PRIV_M;
    uint64_t satp = 0;
    bool satp_changed = false;
    Fence fence;
    // Doublewords stored under translation since the thread's last sfence.vma redirect
    std::set<uint64_t> table_stores;
    bool ready = true;
    unsigned stall = 0;
    unsigned icount = 0;
    BackendStats stats;
  };

  const std::vector<Record>& records(const Thread& thread) const { return thread.program->log.records(); }
  void take_slot(unsigned id, const Slot& slot);
  void check_path(unsigned id, const Slot& slot);
  void check_memory(unsigned id, const Slot& slot);
  void match(unsigned id, const Slot& slot);
  void resync(unsigned id);
  void apply_side_effects(Thread& thread, const Record& record);
  void note_fence(Thread& thread, const Record& record, const Redirect& redirect);
  std::string fence_note(const Thread& thread) const;
  bool walk_reads_store(const Thread& thread, uint64_t va) const;
  bool injected_fault(const Thread& thread, uint64_t pc);
  Redirect path_redirect(unsigned id) const;
  void schedule(unsigned id, Redirect redirect, bool change_priv, unsigned priv, bool close_entry);
  void close_entry(Entry& entry, unsigned length, unsigned end_type, uint64_t target, bool by_redirect);
  void send_redirect(uint64_t cycle, Redirect& out);
  void issue(uint64_t cycle, unsigned id, const Pending& pending, Redirect& out);
  void send_retire(uint64_t cycle, Retire& out);
  void drive_thread(unsigned id, BackendDrive& drive);
  bool pattern_ready(unsigned id, uint64_t cycle) const;
  std::string pattern_text() const;
  bool holds_work(unsigned id) const;
  void watch_transfers(uint64_t cycle, const Slot* slots, unsigned lanes);

  Checker& checker_;
  Random random_;
  Memory& memory_;
  BackendConfig config_;
  ErrorQuery error_query_;
  std::array<Thread, kThreads> threads_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  unsigned ready_ = 0;
  Redirect sent_;
  std::array<PatternStats, kThreads> pattern_{};
};

}  // namespace tb

#endif
