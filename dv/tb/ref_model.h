// Fetch unit reference model

#ifndef MNU_REF_MODEL_H
#define MNU_REF_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "tb_types.h"

namespace mnu_ref {

// Build sizes and port encodings of the testbench
using namespace tb;

// pred_result.meta.provider, or unknown when the harness does not read it
enum : int { kProviderUnknown = -1, kProviderNone = 0, kProviderL1 = 1, kProviderL2 = 2 };

// Path history after a stream with this start
unsigned hist_next(unsigned history, uint64_t start);

// ras_ptr_t: a committed slot (node 0) or the call node of an FTQ entry (node 1)
struct RasPointer {
  bool node = false;
  unsigned index = 0;
  bool operator==(const RasPointer& other) const { return node == other.node && index == other.index; }
  bool operator!=(const RasPointer& other) const { return !(*this == other); }
};

struct RedirectObs {
  bool valid = false;
  unsigned thread = 0;
  unsigned ftq_index = 0;
  uint64_t target = 0;
  unsigned cause = CAUSE_MISPREDICT;
  unsigned end_type = END_FALL;
  unsigned length = 0;
};

struct RetireObs {
  bool valid = false;
  unsigned thread = 0;
  unsigned ftq_index = 0;
  unsigned length = 0;
  uint64_t target = 0;
  unsigned end_type = END_FALL;
};

// One lane of be_slot_o; it transfers when be_ready of its thread is high
struct SlotObs {
  bool valid = false;
  uint64_t pc = 0;
  unsigned thread = 0;
  unsigned ftq_index = 0;
  bool compressed = false;
  bool pred_taken = false;
  unsigned fault = 0;
};

struct SquashObs {
  bool valid = false;
  bool backend = false;
  bool flush = false;
  bool stop = false;
  unsigned index = 0;
  unsigned length = 0;
  unsigned end_type = END_FALL;
  uint64_t target = 0;
};

// obs_restore[t], a ckpt_t
struct RestoreObs {
  unsigned history = 0;
  RasPointer top;
};

struct PredRequestObs {
  unsigned kind = SLOT_IDLE;
  bool restart = false;
  unsigned thread = 0;
  unsigned index = 0;
  uint64_t start = 0;
  unsigned history = 0;
  bool train_forced = false;
};

struct PredResultObs {
  bool valid = false;
  bool restart = false;
  unsigned thread = 0;
  unsigned index = 0;
  uint64_t start = 0;
  unsigned history = 0;
  unsigned length = 0;
  uint64_t target = 0;
  unsigned end_type = END_FALL;
  int provider = kProviderUnknown;
};

struct FetchRequestObs {
  bool valid = false;
  unsigned thread = 0;
  unsigned index = 0;
  uint64_t window = 0;
  bool restart = false;
  bool speculative = false;
};

// A register write that transfers in this cycle
struct RegWriteObs {
  bool valid = false;
  unsigned addr = 0;
  uint32_t data = 0;
};

struct OfferObs {
  bool valid = false;
  unsigned index = 0;
  uint64_t window = 0;
};

// ftq_extend[p]
struct ExtendObs {
  bool valid = false;
  unsigned thread = 0;
  unsigned index = 0;
};

// Observation points that the prediction and fetch policies read
struct PolicyObs {
  RegWriteObs reg_write;
  std::array<unsigned, kThreads> icount{};
  bool train_valid = false;
  bool train_write = false;
  bool train_forced = false;
  std::array<OfferObs, kThreads> first{};
  std::array<OfferObs, kThreads> second{};
  unsigned issued = 0;
  // fetch_issue[t], or -1 when the harness does not read it
  std::array<int, kThreads> issue_count{-1, -1, -1, -1};
  std::array<unsigned, kThreads> align_free{};
  unsigned fault_stop = 0;
  unsigned fill_wait = 0;
  unsigned walk_wait = 0;
  bool fill_valid = false;
  unsigned fill_bank = 0;
  bool fill_grant = false;
  std::array<bool, kFetchPorts> stall_valid{};
  std::array<unsigned, kFetchPorts> stall_thread{};
  std::array<ExtendObs, kFetchPorts> extend{};
};

// Everything the model sees of one clock cycle, sampled before the rising edge that ends it
struct CycleObs {
  uint64_t cycle = 0;
  bool in_reset = false;
  RedirectObs redirect;
  RetireObs retire;
  std::array<SlotObs, kLanes> slot{};
  unsigned be_ready = 0;
  unsigned pred_eligible = 0;
  PredRequestObs pred_req;
  PredResultObs pred_result;
  std::array<RasPointer, kThreads> live_top{};
  std::array<SquashObs, kThreads> squash{};
  std::array<RestoreObs, kThreads> restore{};
  unsigned fetchable = 0;
  std::array<FetchRequestObs, kFetchPorts> fetch_req{};
  // THREAD_ENABLE in effect this cycle, or -1 when the harness does not track it
  int thread_enable = -1;
  PolicyObs policy;
};

struct Options {
  unsigned warmup_slots = 200;
  unsigned window_threads = 0xF;
  unsigned latency_limit = 6;
  unsigned predecode_cost_limit = 4;
  unsigned fetch_wait_limit = 16;
  double throughput_target = 6.0;
  double predictor_use_target = 0.95;
  bool check_eligibility = true;
  bool check_restart_order = true;
  // Predict every pick of the predictor slot and of the fetch slots from CycleObs::policy
  bool check_pred_policy = false;
  bool check_fetch_policy = false;
  size_t max_messages = 100;
};

// Picks of the selection policies that the model checked, where more than one user competed
struct PolicyCoverage {
  std::array<uint64_t, 4> pred_picks{};
  std::array<uint64_t, 4> pred_decided{};
  std::array<uint64_t, 2> fetch_picks{};
  std::array<uint64_t, 2> fetch_decided{};
  uint64_t pred_restarts = 0;
  uint64_t pred_overrides = 0;
  uint64_t pred_held_empty = 0;
  uint64_t forced_trainings = 0;
  uint64_t fetch_restarts = 0;
  uint64_t restart_pairs = 0;
  uint64_t aged_overrides = 0;
  uint64_t urgent_picks = 0;
  // Checked picks with an urgent thread in either slot, and the longest wait among them
  uint64_t urgent_fetch_picks = 0;
  unsigned urgent_wait_max = 0;
  // Checked picks of an urgent thread while a restart candidate of another thread was passed over
  uint64_t urgent_over_restarts = 0;
  // Back-end bus restarts granted in a cycle that lost an urgent pick, and urgent picks of an insistent thread granted
  uint64_t backend_over_urgent = 0;
  uint64_t insistent_picks = 0;
  uint64_t lost_urgent_picks = 0;
  // Urgent threads that yielded in a checked pick to a back-end restart whose bus claim lost
  uint64_t urgent_yields = 0;
  uint64_t fill_picks = 0;
  uint64_t bus_grants = 0;
  uint64_t fill_sure = 0;
  uint64_t dropped_picks = 0;
  uint64_t lost_picks = 0;
  uint64_t register_writes = 0;
  uint64_t bracketed_writes = 0;
  uint64_t skipped_cycles = 0;
};

struct Spread {
  uint64_t count = 0;
  uint64_t sum = 0;
  unsigned min = 0;
  unsigned max = 0;
  uint64_t over_limit = 0;
  void add(unsigned value, unsigned limit);
  double mean() const { return count ? double(sum) / double(count) : 0.0; }
};

// One measured redirect latency or predecode redirect cost (cause END_JUMP or END_CALL for the latter)
struct LatencyRecord {
  uint64_t cycle = 0;
  unsigned thread = 0;
  unsigned cause = 0;
  unsigned latency = 0;
  bool in_window = false;
  bool predecode = false;
  // Cycle in which the target instruction transferred
  uint64_t done = 0;
};

// How often each check met a case it can judge
struct Coverage {
  uint64_t slots = 0;
  uint64_t retirements = 0;
  uint64_t call_pushes = 0;
  uint64_t return_pops = 0;
  uint64_t results = 0;
  uint64_t restores = 0;
  uint64_t return_checks = 0;
  uint64_t checkpoints_before_rewrite = 0;
  uint64_t restores_before_rewrite = 0;
  uint64_t moved_call_returns = 0;
  uint64_t moved_starts = 0;
  uint64_t late_return_addresses = 0;
  uint64_t full_queue_restarts = 0;
  uint64_t squash_after_retire = 0;
  uint64_t passed_over_restarts = 0;
  uint64_t killed_picked_restarts = 0;
  uint64_t empty_slots_after_kill = 0;
  uint64_t restart_ties = 0;
};

struct Figures {
  Spread redirect_latency;
  Spread start_latency;
  Spread predecode_cost;
  Spread window_redirect_latency;
  Spread window_predecode_cost;
  std::vector<LatencyRecord> latencies;

  bool window_opened = false;
  bool window_closed = false;
  uint64_t window_start = 0;
  uint64_t window_end = 0;
  uint64_t window_cycles = 0;
  uint64_t window_slots = 0;
  double throughput = 0.0;

  uint64_t predict_cycles = 0;
  uint64_t eligible3_cycles = 0;
  uint64_t predict_eligible3_cycles = 0;
  double predictor_use = 0.0;
  double predictor_use_literal = 0.0;

  std::array<unsigned, kThreads> fetch_wait_max{};
  std::array<uint64_t, kThreads> delivered{};
  Coverage coverage;
  PolicyCoverage policy;
};

class RefModel {
 public:
  explicit RefModel(const Options& options = Options());

  void step(const CycleObs& obs);
  // Close the throughput window at the end of the run if no thread stopped
  void finish();

  uint64_t error_count() const { return error_count_; }
  const std::vector<std::string>& errors() const { return errors_; }
  // Messages stored since the previous call
  std::vector<std::string> take_new_errors();
  uint64_t checks() const { return checks_; }
  uint64_t skipped_return_checks() const { return skipped_return_checks_; }
  Figures figures() const;
  std::string summary() const;
  // Wait count of a thread and the aging limit in effect in the cycle that the next step observes
  unsigned wait_count(unsigned thread) const { return wait_[thread]; }
  unsigned aging_limit() const { return regs_.aging; }

 private:
  enum class EntryState { Open, Predicted, Closed };

  struct Entry {
    unsigned index = 0;
    EntryState state = EntryState::Open;
    uint64_t start = 0;
    unsigned history = 0;
    RasPointer top;
    unsigned length = 0;
    uint64_t target = 0;
    unsigned end_type = END_FALL;
    bool after_fall = false;
    bool first_seen = false;
    uint64_t first_pc = 0;
    // A parcel moved into this entry from the next, or out of this entry into the one before
    bool grown = false;
    bool moved = false;
  };

  struct Node {
    bool valid = false;
    bool known = false;
    uint64_t addr = 0;
    unsigned length = 0;
    RasPointer link;
  };

  struct Stage {
    bool valid = false;
    unsigned thread = 0;
    unsigned index = 0;
    bool restart = false;
    uint64_t start = 0;
    unsigned history = 0;
    uint64_t cycle = 0;
  };

  struct Restart {
    bool pending = false;
    uint64_t since = 0;
    bool backend = false;
    unsigned index = 0;
    uint64_t start = 0;
    unsigned history = 0;
    uint64_t room_since = 0;
    bool room_at_squash = false;
  };

  struct Rewrite {
    uint64_t when = 0;
    unsigned thread = 0;
    unsigned node = 0;
    unsigned slot = 0;
  };

  // One predecode redirect to a direct jump or call, timed from its jump's slot to its target's
  struct CostWatch {
    unsigned end = END_JUMP;
    unsigned index = 0;
    uint64_t target = 0;
    bool jump_seen = false;
    uint64_t jump_when = 0;
  };

  struct Thread {
    bool running = false;
    bool lost = false;
    std::deque<Entry> entries;
    bool deferred = false;
    Entry deferred_entry;
    uint64_t deferred_opened = ~0ull;
    Restart restart;
    unsigned history = 0;
    RasPointer top;
    unsigned next_index = 0;
    uint64_t next_start = 0;
    bool next_after_fall = false;
    std::array<Node, kFtqDepth> nodes{};
    std::array<uint64_t, kRasDepth> ras_value{};
    std::array<bool, kRasDepth> ras_valid{};
    unsigned ras_top = 0;

    bool retired_valid = false;
    uint64_t retired_when = 0;
    Entry retired;
    bool retired_pushed = false;
    unsigned retired_slot = 0;

    bool have_last = false;
    unsigned last_index = 0;
    uint64_t last_slot_when = 0;
    bool expect_first = false;
    bool expect_strict = false;
    unsigned expect_index = 0;
    uint64_t expect_pc = 0;

    bool latency_pending = false;
    bool latency_armed = false;
    uint64_t latency_when = 0;
    uint64_t latency_cycle = 0;
    unsigned latency_cause = 0;
    uint64_t latency_target = 0;
    unsigned latency_index = 0;

    // Predecode redirects timed until their target transfers. A thread can hold several, because
    // the target's own entry can redirect before the target reaches the port.
    std::vector<CostWatch> costs;

    uint64_t delivered = 0;
    unsigned wait_run = 0;
    unsigned wait_max = 0;
  };

  enum class Window { Waiting, Open, Closed };

  void error(int thread, const char* format, ...) __attribute__((format(printf, 3, 4)));
  bool check(bool ok, int thread, const char* format, ...) __attribute__((format(printf, 4, 5)));

  void clear_thread(Thread& thread);
  unsigned counted(const Thread& thread) const;
  Entry* find(Thread& thread, unsigned index);
  uint32_t live_mask(const Thread& thread) const;
  bool inflight(unsigned thread) const;

  RasPointer link(const Thread& thread, RasPointer pointer) const;
  bool value(const Thread& thread, RasPointer pointer, uint64_t& addr) const;
  void rewrite(unsigned thread, unsigned node, unsigned slot);
  bool pointer_matches(unsigned thread, RasPointer design, RasPointer model, uint64_t back);
  bool older(unsigned first, unsigned second) const;
  static bool older(const Restart& a, unsigned first, const Restart& b, unsigned second);
  static std::string text(RasPointer pointer);

  void take_slots(const CycleObs& obs);
  void take_slot(const SlotObs& slot);
  void take_retirement(const RetireObs& retire);
  void take_squashes(const CycleObs& obs);
  void apply_squash(unsigned id, const SquashObs& squash, bool backend, unsigned cause, unsigned end_type,
                    const RestoreObs& restore);
  void check_eligibility(const CycleObs& obs, const std::array<unsigned, kThreads>& before,
                         const std::array<unsigned, kThreads>& after);
  void take_result(const CycleObs& obs);
  void take_request(const CycleObs& obs, const std::array<unsigned, kThreads>& before,
                    const std::array<bool, kThreads>& candidate, const std::array<Restart, kThreads>& waiting);
  void check_fetch(const CycleObs& obs, const std::array<uint32_t, kThreads>& live_before,
                   const std::array<bool, kThreads>& running_before);
  void measure(const CycleObs& obs, unsigned transferred);
  bool in_window(uint64_t cycle) const;

  // Selection policies (ref_policy.cpp)
  enum class PickKind { None, Restart, Thread, Train };

  struct PredPick {
    PickKind kind = PickKind::None;
    bool forced = false;
    unsigned thread = 0;
    unsigned passed = 0;
    unsigned eligible = 0;
    unsigned ready = 0;
    unsigned policy = 0;
    unsigned pointer = 0;
    std::array<unsigned, kThreads> counts{};
    std::array<std::string, kThreads> entries{};
    bool train_valid = false;
  };

  struct FetchRestart {
    bool pending = false;
    uint64_t since = 0;
    bool backend = false;
    uint64_t target = 0;
  };

  // One fetch candidate as FP ranks it: a thread, or the fill write (thread kFill)
  struct FetchCandidate {
    unsigned thread = 0;
    unsigned rank = 0;
    unsigned bank = 0;
    bool rejoined = false;
    bool usable_second = false;
  };

  struct FetchWindow {
    bool valid = false;
    unsigned thread = 0;
    unsigned index = 0;
    uint64_t window = 0;
    bool speculative = false;
  };

  // Claim ranks of F0, highest first
  enum ClaimRank : unsigned { CLAIM_FIRST, CLAIM_BACKEND, CLAIM_URGENT, CLAIM_PREDECODE, CLAIM_OTHER };

  // The windows in the pick register, and what the issue cycle needs to know of the pick cycle
  struct FetchPick {
    std::array<FetchWindow, kFetchPorts> window{};
    std::array<unsigned, kFetchPorts> rank{CLAIM_OTHER, CLAIM_OTHER};
    std::array<bool, kFetchPorts> second{};
    // First window of an urgent thread, and the insistent flag that it carries
    std::array<bool, kFetchPorts> urgent_pick{};
    std::array<bool, kFetchPorts> insistent{};
    unsigned squashed = 0;
    unsigned mismatch = 0;
    unsigned killed = 0;
    std::string text;
    // Counts for the policy coverage, taken once the issue matches
    unsigned policy = 0;
    bool contest = false;
    bool decided = false;
    bool restart = false;
    bool urgent = false;
    unsigned urgent_wait = 0;
    bool urgent_over_restart = false;
    unsigned yielding = 0;
    bool fill_slot = false;
    unsigned fill_bank = 0;
    bool fill_sure = false;
    bool aged = false;
    bool pair = false;
  };

  // Claims granted in F0, in the real outcome or the assumed one
  struct FetchIssue {
    std::array<FetchWindow, kFetchPorts> port{};
    bool fill_grant = false;
    unsigned dropped = 0;
    unsigned bus = 0;
    unsigned bus_issued = 0;
    unsigned bus_banks = 0;
    std::array<unsigned, kThreads> bus_windows{};
    std::string claims;
  };

  struct FetchInputs {
    unsigned policy = 0;
    unsigned enable = 0;
    unsigned aging = 0;
    unsigned pointer = 0;
    unsigned squashed = 0;
    unsigned fill_age = 0;
    unsigned assumed = 0;
    std::array<bool, kThreads> running{};
    std::array<bool, kThreads> open{};
    std::array<OfferObs, kThreads> first{};
    std::array<OfferObs, kThreads> second{};
    std::array<unsigned, kThreads> room{};
    std::array<unsigned, kThreads> wait{};
    std::array<bool, kThreads> insistent{};
    std::array<unsigned, kThreads> icount{};
    std::array<FetchRestart, kThreads> restart{};
  };

  void policy_reset();
  void policy_begin(const CycleObs& obs);
  void policy_end(const CycleObs& obs);
  unsigned parcels(unsigned id) const;
  void note_moves(const CycleObs& obs);
  bool accepted_redirect(const CycleObs& obs, unsigned thread) const;
  bool has_free_entry(const CycleObs& obs, unsigned thread) const;
  void check_pred_slot(const CycleObs& obs);
  void pick_pred_slot(const CycleObs& obs);
  FetchInputs fetch_inputs(const CycleObs& obs, const FetchIssue& assumed) const;
  FetchIssue fetch_issue(const CycleObs& obs, bool real) const;
  void check_fetch_slots(const CycleObs& obs, bool judge);
  unsigned pick_fetch_slots(const CycleObs& obs, const FetchIssue& real, bool judge);
  std::string pick_text(const PredPick& pick) const;
  void note_bracket(bool pred, bool fetch);

  struct PolicyRegs {
    unsigned ctrl = 0;
    unsigned enable = kThreadEnableMask;
    unsigned aging = kAgingLimitReset;
  };

  struct WriteBracket {
    uint64_t when = 0;
    bool before = false;
    bool pred_after = false;
    bool fetch_after = false;
  };

  PolicyRegs regs_;
  unsigned pred_pointer_ = kThreads - 1;
  unsigned fetch_pointer_ = kThreads - 1;
  PredPick pick_;
  PredRequestObs last_request_;
  std::array<unsigned, kThreads> live_start_{};
  std::array<unsigned, kThreads> parcels_start_{};
  std::array<unsigned, kThreads> parcels_before_{};
  struct PendingMove {
    bool valid = false;
    unsigned index = 0;
    uint64_t start = 0;
  };
  std::array<PendingMove, kThreads> pending_move_{};
  std::array<std::string, kThreads> entries_start_{};
  std::array<std::string, kThreads> entries_before_{};
  std::array<unsigned, kThreads> wait_{};
  std::array<bool, kThreads> insistent_{};
  std::array<FetchRestart, kThreads> fetch_restart_{};
  std::array<unsigned, kThreads> flight_last_{};
  std::array<unsigned, kThreads> flight_before_{};
  unsigned squashed_last_ = 0;
  FetchPick fetch_pick_;
  unsigned fill_age_ = 0;
  uint64_t last_pred_contest_ = 0;
  uint64_t last_fetch_contest_ = 0;
  bool pred_contest_seen_ = false;
  bool fetch_contest_seen_ = false;
  std::vector<WriteBracket> brackets_;
  PolicyCoverage policy_coverage_;

  Options options_;
  std::array<Thread, kThreads> threads_;
  Stage p2_;
  Stage p3_;
  RedirectObs last_redirect_;
  std::vector<Rewrite> rewrites_;
  uint64_t now_ = 0;
  uint64_t cycle_ = 0;

  Window window_ = Window::Waiting;
  bool stop_seen_ = false;
  unsigned transferred_now_ = 0;
  Figures figures_;

  uint64_t checks_ = 0;
  uint64_t error_count_ = 0;
  uint64_t skipped_return_checks_ = 0;
  std::vector<std::string> errors_;
  size_t errors_taken_ = 0;
};

}  // namespace mnu_ref

#endif
