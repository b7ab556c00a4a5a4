// Top-level testbench harness

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "axi_l2.h"
#include "backend.h"
#include "checker.h"
#include "held_stalls.h"
#include "l2_tlb.h"
#include "memory.h"
#include "monitor.h"
#include "program.h"
#include "ready_bounds.h"
#include "ref_model.h"
#include "reg_driver.h"
#include "review_cases.h"
#include "test_list.h"
#include "verilated.h"
#include "vm_cover.h"

namespace tb {

namespace {

constexpr uint64_t kProgressInterval = 20000;
constexpr uint64_t kStallLimit = 20000;
constexpr uint64_t kDrainCycles = 300;
constexpr uint64_t kRunningSettle = 4;

// Quiet period a thread keeps between two redirects that the harness injects
constexpr uint64_t kInjectSpacing = 24;

// Added to the latency and cost bounds by the number of restarts pending at once
constexpr unsigned kCrowdExtra[kThreads + 1] = {0, 0, 0, 1, 2};

// Simulation time runs 10 units a cycle, so design messages show the cycle times ten
constexpr uint64_t kHalfCycle = 5;

// Field access into Verilator ports of any width
template <typename T>
uint64_t get_bits(const T& value, unsigned low, unsigned width) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
  return (static_cast<uint64_t>(value) >> low) & mask;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, unsigned low, unsigned width) {
  uint64_t result = 0;
  for (unsigned index = 0; index < width; ++index) {
    unsigned position = low + index;
    result |= static_cast<uint64_t>((value[position / 32] >> (position % 32)) & 1) << index;
  }
  return result;
}

template <typename T>
void set_bits(T& target, unsigned low, unsigned width, uint64_t field) {
  uint64_t mask = (width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1) << low;
  uint64_t value = static_cast<uint64_t>(target);
  target = static_cast<T>((value & ~mask) | ((field << low) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N>& target, unsigned low, unsigned width, uint64_t field) {
  for (unsigned index = 0; index < width; ++index) {
    unsigned position = low + index;
    uint32_t bit = 1u << (position % 32);
    if ((field >> index) & 1) {
      target[position / 32] |= bit;
    } else {
      target[position / 32] &= ~bit;
    }
  }
}

struct Options {
  std::string list = "dv/tb/tests.list";
  std::string test;
  std::string programs_dir = "build/tests";
  bool seed_given = false;
  uint64_t seed = 1;
  bool verbose = false;
  uint64_t trace_from = 0;
  uint64_t trace_cycles = 0;
  bool ports_only = false;
};

class Harness {
 public:
  Harness(const TestCase& test, const Options& options);
  bool load(std::string& error);
  int run();

 private:
  void apply_reset_inputs();
  void drive_inputs();
  void read_outputs();
  void read_fetch_room();
  void toggle_enables();
  void starve_thread();
  void observe_reset();
  void restart_models();
  void print_progress();
  void print_summary();
  int running_bit(unsigned thread) const;
  bool plan_stalls(BackendConfig& config, std::string& error);
  void check_stall_work();
  void inject_redirects();
  void record_cycle();
  void track_corners();
  void track_restarts();
  void track_slot_waits();
  int picked_restart() const;
  void cut_beside_urgent();
  void step_ref();
  void print_trace();
  bool qualified(uint64_t from, uint64_t to, unsigned thread, bool others) const;
  void report_targets();
  void report(const char* name, bool measured, bool met, const char* format, ...)
      __attribute__((format(printf, 5, 6)));

  TestCase test_;
  Options options_;
  uint64_t seed_;
  Checker checker_;
  Memory memory_;
  std::vector<std::unique_ptr<Program>> programs_;
  std::unique_ptr<Backend> backend_;
  std::unique_ptr<AxiL2> l2_;
  std::unique_ptr<L2Tlb> tlb_;
  std::unique_ptr<RegDriver> regs_;
  std::unique_ptr<Monitor> monitor_;
  std::unique_ptr<mnu_ref::RefModel> ref_;
  std::unique_ptr<VmCover> vm_cover_;
  std::unique_ptr<ReviewCases> review_;
  std::unique_ptr<ReadyBounds> bounds_;
  std::unique_ptr<HeldStalls> stalls_;
  uint64_t stalls_end_ = 0;
  bool stalls_starved_ = false;
  FetchRoom fetch_room_;
  Random enable_random_{0};
  int disabled_thread_ = -1;
  uint64_t next_disable_ = 0;
  bool aging_written_ = false;
  uint64_t reenable_at_ = 0;
  // Starvation of one thread by restarts in its bank, ended by a restart held off the squash bus
  enum class Starve { Idle, Attack, Disabled, Enable };
  Starve starve_ = Starve::Idle;
  unsigned attacker_ = 0;
  unsigned holder_ = 0;
  uint64_t attack_from_ = 0;
  uint64_t next_attack_ = 0;
  bool attack_now_ = false;
  bool attacked_ = false;
  uint64_t attacks_ = 0;
  uint64_t held_restarts_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  Random random_;
  Random cut_random_;
  Random restart_random_;

  uint64_t cycle_ = 0;
  uint64_t reset_end_ = 0;
  uint64_t reset_at_ = 0;
  bool in_reset_ = true;
  BackendDrive backend_drive_;
  bool l2_arready_ = false;
  RBeat l2_beat_;
  bool ptw_ready_ = false;
  PtwResponse ptw_response_;
  RegRequest reg_request_;
  Slot slots_[kLanes];
  ArRequest ar_;
  bool rready_ = false;
  PtwRequest ptw_request_;
  Observation observation_;
  std::array<uint64_t, kThreads> start_stop_cycle_{};

  uint64_t total_slots_ = 0;
  unsigned programs_mask_ = 0;

  // Per-cycle conditions that decide which measured redirects count
  std::vector<uint8_t> quiet_;
  std::vector<uint8_t> ready_;
  std::vector<uint8_t> running_;

  // Restarts pending at once, as the ports and the squash bus show them
  struct PendingRestart {
    bool backend = false;
    uint64_t target = 0;
    unsigned index = 0;
    unsigned crowd = 0;
    // Entries opened after the target's entry, so a later squash can tell whether it is younger
    unsigned span = 0;
  };
  std::array<std::vector<PendingRestart>, kThreads> restarts_{};
  std::array<unsigned, kThreads> fetch_wait_{};
  // Restarts pending at once for each restart whose target transferred, by thread, cycle and kind
  std::map<std::tuple<unsigned, uint64_t, bool>, unsigned> crowds_;

  // Injected redirects
  uint64_t next_cut_ = 0;
  uint64_t cuts_ = 0;
  std::array<uint64_t, kThreads> last_injected_{};
  uint64_t hazard_injections_ = 0;
  uint64_t next_restart_ = 0;
  std::array<uint64_t, 2> restarts_sent_{};

  // Corner cases met, by observation
  PredRequest request_before_[2];
  unsigned squashed_before_[2] = {0, 0};
  uint64_t hazard_squashes_ = 0;
  uint64_t hazard_same_cycle_ = 0;
  uint64_t fence_fills_ = 0;
  uint64_t longest_streams_ = 0;
  std::array<bool, kThreads> restart_open_{};
  std::array<unsigned, kThreads> restart_index_{};
  std::array<bool, kThreads> restart_second_missed_{};
  std::set<uint64_t> requested_lines_;
  uint64_t early_ends_ = 0;
  uint64_t early_ends_uncached_ = 0;
  uint64_t ref_errors_shown_ = 0;

  // Predicted start and length of each entry, and a predecode close in front of the 128th parcel that waits
  // for its instruction
  struct PredictedEntry {
    uint64_t start = 0;
    unsigned length = 0;
  };
  struct LimitClose {
    bool armed = false;
    unsigned index = 0;
    uint64_t target = 0;
  };
  std::array<std::array<PredictedEntry, kFtqDepth>, kThreads> predicted_{};
  std::array<LimitClose, kThreads> limit_close_{};
  uint64_t limit_closes_ = 0;

  // Restarts that wait for the predictor slot past their squash cycle, so that the slot chosen one cycle ahead can
  // pick them, and the threads with a back-end redirect on the port in the cycle before
  struct SlotWait {
    bool waiting = false;
    uint64_t since = 0;
    bool backend = false;
  };
  std::array<SlotWait, kThreads> slot_waits_{};
  unsigned redirected_before_ = 0;
  uint64_t picked_cuts_ = 0;
  uint64_t urgent_cuts_ = 0;
  uint64_t picked_squashed_ = 0;
  uint64_t picked_cancelled_ = 0;
  uint64_t predecode_on_waiting_ = 0;

  // Restart entries whose length P3 has not yet written, where their slots on the port end so far, and the end
  // that P3 wrote, judged one cycle later
  struct RestartEnd {
    bool open = false;
    unsigned index = 0;
    uint64_t start = 0;
    uint64_t delivered_end = 0;
    bool written = false;
    uint64_t fall_end = 0;
  };
  std::array<RestartEnd, kThreads> restart_ends_{};
  uint64_t fall_ends_delivered_ = 0;
};

Harness::Harness(const TestCase& test, const Options& options)
    : test_(test), options_(options), seed_(options.seed_given ? options.seed : test.seed),
      random_(seed_),
      cut_random_(seed_ * 7919 + 5), restart_random_(seed_ * 7919 + 6) {}

bool Harness::load(std::string& error) {
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (test_.programs[thread] == "-") {
      programs_.emplace_back(nullptr);
      continue;
    }
    auto program = std::make_unique<Program>();
    if (!program->load(options_.programs_dir, test_.programs[thread], error)) {
      return false;
    }
    std::printf("thread %u: %s, %zu instructions from %s\n", thread, program->name.c_str(),
                program->log.records().size(), hex(program->entry).c_str());
    programs_.push_back(std::move(program));
  }

  BackendConfig backend_config;
  backend_config.ready_percent = static_cast<unsigned>(test_.number("ready", 90));
  backend_config.ready_stall_percent = backend_config.ready_percent >= 100 ? 0 : 1;
  backend_config.resolve_max = static_cast<unsigned>(test_.number("resolve_max", 12));
  backend_config.retire_percent = static_cast<unsigned>(test_.number("retire", 80));
  backend_config.start_in_first_cycle = test_.flag("first_cycle", false);
  backend_config.icount_high = static_cast<unsigned>(test_.number("icount_high", 0)) & kThreadEnableMask;
  backend_config.ready_period = static_cast<unsigned>(test_.number("ready_period", 0));
  backend_config.ready_width = static_cast<unsigned>(test_.number("ready_width", 1));
  backend_config.ready_threads = static_cast<unsigned>(test_.number("ready_threads", 15)) & kThreadEnableMask;
  backend_config.ready_from = static_cast<uint64_t>(test_.number("ready_from", 1500));
  backend_config.ready_cycles = static_cast<uint64_t>(test_.number("ready_cycles", 2000));
  backend_config.max_transfer_wait = static_cast<uint64_t>(test_.number("max_transfer_wait", 300));
  backend_config.held_low = static_cast<unsigned>(test_.number("ready_held_low", 0)) & kThreadEnableMask;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const std::string suffix = std::to_string(thread);
    backend_config.thread_period[thread] = static_cast<unsigned>(test_.number("ready_period" + suffix, 0));
    backend_config.thread_phase[thread] = static_cast<unsigned>(test_.number("ready_phase" + suffix, 0));
  }

  // Draw a period and phase for each thread of ready_drawn from the seed
  const unsigned drawn = static_cast<unsigned>(test_.number("ready_drawn", 0)) & kThreadEnableMask;
  const unsigned period_min = static_cast<unsigned>(test_.number("ready_period_min", 9));
  const unsigned period_max = static_cast<unsigned>(test_.number("ready_period_max", 64));
  if (drawn != 0 && (period_min < 2 || period_min > period_max)) {
    error = "ready_period_min must lie between 2 and ready_period_max";
    return false;
  }
  Random draw(seed_ * 7919 + 8);
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if ((drawn >> thread) & 1) {
      const unsigned period = static_cast<unsigned>(draw.range(period_min, period_max));
      backend_config.thread_period[thread] = period;
      backend_config.thread_phase[thread] = static_cast<unsigned>(draw.range(0, period - 1));
      std::printf("thread %u: ready period %u and phase %u drawn\n", thread, period,
                  backend_config.thread_phase[thread]);
    }
  }

  // Every period in use must leave room for the ready width
  if (backend_config.ready_period != 0 &&
      (backend_config.ready_width == 0 || backend_config.ready_width >= backend_config.ready_period)) {
    error = "ready_width must lie between 1 and ready_period - 1";
    return false;
  }
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const unsigned period = backend_config.thread_period[thread];
    if (period != 0 && (backend_config.ready_width == 0 || backend_config.ready_width >= period ||
                        backend_config.thread_phase[thread] >= period || ((backend_config.held_low >> thread) & 1))) {
      error = "thread " + std::to_string(thread) +
              ": its ready period must exceed ready_width and its phase, and it cannot be held low";
      return false;
    }
  }
  if (!plan_stalls(backend_config, error)) {
    return false;
  }
  AxiL2Config l2_config;
  l2_config.error_percent = static_cast<unsigned>(test_.number("axi_error", 0));
  l2_config.latency_max = static_cast<unsigned>(test_.number("axi_latency_max", 40));
  l2_config.gap_percent = static_cast<unsigned>(test_.number("axi_gap", 25));
  l2_config.interleave = test_.flag("interleave", true);
  L2TlbConfig tlb_config;
  tlb_config.latency_max = static_cast<unsigned>(test_.number("walk_latency_max", 30));
  RegDriverConfig reg_config;
  reg_config.writes = test_.flag("regs", true);
  reg_config.access_percent = static_cast<unsigned>(test_.number("reg_percent", reg_config.access_percent));
  reg_config.policy_period = static_cast<unsigned>(test_.number("policy_writes", 0));
  reset_at_ = static_cast<uint64_t>(test_.number("reset_at", 0));

  // Each model draws from its own stream, so a change in one leaves the others alone
  backend_ = std::make_unique<Backend>(checker_, seed_ * 7919 + 1, memory_, backend_config);
  l2_ = std::make_unique<AxiL2>(checker_, seed_ * 7919 + 2, memory_, l2_config);
  tlb_ = std::make_unique<L2Tlb>(checker_, seed_ * 7919 + 3, memory_, tlb_config);
  regs_ = std::make_unique<RegDriver>(checker_, seed_ * 7919 + 4, reg_config);
  monitor_ = std::make_unique<Monitor>(checker_);
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    backend_->assign(thread, programs_[thread].get());
    if (programs_[thread]) {
      programs_mask_ |= 1u << thread;
    }
  }

  // The reference model measures its window over the threads that run a program
  mnu_ref::Options ref_options;
  ref_options.window_threads = programs_mask_;
  ref_options.fetch_wait_limit = static_cast<unsigned>(test_.number("max_fetch_wait", ref_options.fetch_wait_limit));
  ref_options.check_pred_policy = test_.flag("policy_check", true);
  ref_options.check_fetch_policy = ref_options.check_pred_policy;
  ref_ = std::make_unique<mnu_ref::RefModel>(ref_options);
  vm_cover_ = std::make_unique<VmCover>(test_, memory_, programs_);
  review_ = std::make_unique<ReviewCases>(checker_, test_);

  // Judge the delivery bounds under the ready pattern
  if (test_.flag("judge_bounds", false)) {
    if (!backend_->pattern_set() || reset_at_ != 0) {
      error = "judge_bounds needs a ready pattern and no reset in mid-traffic";
      return false;
    }
    BoundsSetup setup;
    setup.from = backend_config.ready_from;
    setup.to = backend_config.ready_from + backend_config.ready_cycles;
    setup.programs = programs_mask_;
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      setup.period[thread] = backend_->pattern_period(thread);
    }
    setup.width = backend_config.ready_width;
    setup.held_low = backend_config.held_low;
    setup.always_ready = backend_config.ready_percent >= 100 ? programs_mask_ & ~backend_->patterned() : 0;
    setup.observed = !options_.ports_only;
    bounds_ = std::make_unique<ReadyBounds>(checker_, setup);
    bounds_->announce();
  }
  // Judge each stall of a held back end
  if (!backend_config.stalls.empty()) {
    if (backend_->pattern_set() || reset_at_ != 0) {
      error = "stalls need no ready pattern and no reset in mid-traffic";
      return false;
    }
    StallLimits limits;
    limits.min_other_slots = test_.number("min_other_slots", 0.0);
    stalls_ = std::make_unique<HeldStalls>(checker_, backend_config.stalls, limits);
    stalls_->announce();
    stalls_end_ = backend_config.stalls.back().to;
  }
  enable_random_ = Random(seed_ * 7919 + 7);
  backend_->set_error_query([this](uint64_t address) { return l2_->errored(address); });
  regs_->set_running_query([this](unsigned thread) { return running_bit(thread); });

  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed_ & 0x7FFFFFFF));
  context_->fatalOnError(false);
  top_ = std::make_unique<Vtb_top>(context_.get(), "tb_top");
  return true;
}

// Stalls of one thread's back end after ready_from: stall_thread held low twice with the others high between,
// the second time beside the slow back end of stall_slow, or each thread held in turn for stall_turns rounds
bool Harness::plan_stalls(BackendConfig& config, std::string& error) {
  const bool again = test_.options.count("stall_thread") != 0;
  const bool turns = test_.options.count("stall_turns") != 0;
  if (!again && !turns) {
    return true;
  }
  if (again && turns) {
    error = "stall_thread and stall_turns cannot be given together";
    return false;
  }
  uint64_t cycle = static_cast<uint64_t>(test_.number("ready_from", 1500));
  if (again) {
    ReadyStall first;
    first.thread = static_cast<unsigned>(test_.number("stall_thread", 0));
    first.from = cycle;
    first.to = cycle + static_cast<uint64_t>(test_.number("stall_first", 3000));
    ReadyStall second = first;
    second.from = first.to + static_cast<uint64_t>(test_.number("stall_gap", 400));
    second.to = second.from + static_cast<uint64_t>(test_.number("stall_second", 2400));
    if (test_.options.count("stall_slow")) {
      second.slow = static_cast<int>(test_.number("stall_slow", 0));
      second.slow_period = static_cast<unsigned>(test_.number("stall_period", 0));
      second.slow_phase = static_cast<unsigned>(test_.number("stall_phase", 0));
      if (second.slow >= static_cast<int>(kThreads) || second.slow == static_cast<int>(first.thread) ||
          second.slow_period < 2 || second.slow_phase >= second.slow_period) {
        error = "stall_slow must name another thread, with stall_period from 2 and stall_phase below it";
        return false;
      }
    }
    if (first.thread >= kThreads || first.to == first.from || second.to == second.from) {
      error = "stall_thread must name a thread, and both stalls need cycles";
      return false;
    }
    config.stalls = {first, second};
  } else {
    const unsigned rounds = static_cast<unsigned>(test_.number("stall_turns", 1));
    const uint64_t shortest = static_cast<uint64_t>(test_.number("stall_min", 200));
    const uint64_t longest = static_cast<uint64_t>(test_.number("stall_max", 1000));
    const uint64_t gap = static_cast<uint64_t>(test_.number("stall_gap", 300));
    if (rounds == 0 || shortest == 0 || shortest > longest) {
      error = "stall_turns needs a round and stall_min from 1 to stall_max";
      return false;
    }

    // Draw the lengths from a stream of their own, so they stay as they are when other draws change
    Random draw(seed_ * 7919 + 9);
    for (unsigned round = 0; round < rounds; ++round) {
      for (unsigned thread = 0; thread < kThreads; ++thread) {
        ReadyStall stall;
        stall.thread = thread;
        stall.from = cycle;
        stall.to = cycle + draw.range(shortest, longest);
        config.stalls.push_back(stall);
        cycle = stall.to + gap;
      }
    }
  }
  for (const ReadyStall& stall : config.stalls) {
    if (!programs_[stall.thread] || (stall.slow >= 0 && !programs_[stall.slow])) {
      error = "thread " + std::to_string(stall.thread) + ": a stall needs its threads running";
      return false;
    }
  }
  return true;
}

// A thread that runs out of work inside the stalls leaves them unjudged
void Harness::check_stall_work() {
  if (stalls_starved_ || cycle_ >= stalls_end_) {
    return;
  }
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (programs_[thread] && backend_->started(thread) && backend_->position(thread) >= backend_->length(thread)) {
      stalls_starved_ = true;
      checker_.fail("thread %u: its whole log transferred in cycle %llu, before the stalls end in cycle %llu", thread,
                    static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(stalls_end_));
    }
  }
}

int Harness::running_bit(unsigned thread) const {
  if (cycle_ < start_stop_cycle_[thread] + kRunningSettle) {
    return -1;
  }
  return backend_->started(thread) && !backend_->stopped(thread) ? 1 : 0;
}

void Harness::restart_models() {
  memory_.clear();
  for (const auto& program : programs_) {
    if (program) {
      memory_.load(program->base, program->image);
      memory_.load(program->high_base, program->high_image);
    }
  }
  backend_->reset(cycle_);
  l2_->reset();
  tlb_->reset();
  regs_->reset();
  monitor_->reset();
  restarts_ = {};
  fetch_wait_ = {};
  predicted_ = {};
  limit_close_ = {};
  slot_waits_ = {};
  redirected_before_ = 0;
  restart_ends_ = {};
  review_->reset();
  disabled_thread_ = -1;
  next_disable_ = 0;
  starve_ = Starve::Idle;
  next_attack_ = 0;
  attack_now_ = false;
  aging_written_ = false;
}

void Harness::apply_reset_inputs() {
  backend_drive_ = BackendDrive();
  l2_arready_ = false;
  l2_beat_ = RBeat();
  ptw_ready_ = false;
  ptw_response_ = PtwResponse();
  reg_request_ = RegRequest();
}

void Harness::drive_inputs() {
  Vtb_top& top = *top_;
  const BackendDrive& drive = backend_drive_;
  top.be_ready_i = drive.ready;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    set_bits(top.be_icount_i, 8 * thread, 8, std::min(drive.icount[thread], 255u));
    set_bits(top.priv_i, 2 * thread, 2, drive.priv[thread]);
    set_bits(top.satp_i, 64 * thread, 32, drive.satp[thread] & 0xFFFFFFFF);
    set_bits(top.satp_i, 64 * thread + 32, 32, drive.satp[thread] >> 32);
  }
  const Redirect& redirect = drive.redirect;
  top.redirect_valid_i = redirect.valid;
  top.redirect_thread_i = redirect.thread;
  top.redirect_ftq_index_i = redirect.ftq_index;
  top.redirect_target_i = redirect.target;
  top.redirect_cause_i = redirect.cause;
  top.redirect_end_type_i = redirect.end_type;
  top.redirect_length_i = redirect.length;
  top.redirect_sfence_addr_valid_i = redirect.sfence_addr_valid;
  top.redirect_sfence_addr_i = redirect.sfence_addr;
  top.redirect_sfence_asid_valid_i = redirect.sfence_asid_valid;
  top.redirect_sfence_asid_i = redirect.sfence_asid;
  const Retire& retire = drive.retire;
  top.retire_valid_i = retire.valid;
  top.retire_thread_i = retire.thread;
  top.retire_ftq_index_i = retire.ftq_index;
  top.retire_length_i = retire.length;
  top.retire_target_i = retire.target;
  top.retire_end_type_i = retire.end_type;

  top.axi_arready_i = l2_arready_;
  top.axi_rvalid_i = l2_beat_.valid;
  top.axi_rid_i = l2_beat_.id;
  set_bits(top.axi_rdata_i, 0, 32, l2_beat_.data[0] & 0xFFFFFFFF);
  set_bits(top.axi_rdata_i, 32, 32, l2_beat_.data[0] >> 32);
  set_bits(top.axi_rdata_i, 64, 32, l2_beat_.data[1] & 0xFFFFFFFF);
  set_bits(top.axi_rdata_i, 96, 32, l2_beat_.data[1] >> 32);
  top.axi_rresp_i = l2_beat_.resp;
  top.axi_rlast_i = l2_beat_.last;

  top.ptw_req_ready_i = ptw_ready_;
  top.ptw_resp_valid_i = ptw_response_.valid;
  top.ptw_resp_id_i = ptw_response_.id;
  top.ptw_resp_fault_i = ptw_response_.fault;
  top.ptw_resp_ppn_i = ptw_response_.ppn;
  top.ptw_resp_level_i = ptw_response_.level;
  top.ptw_resp_flags_i = ptw_response_.flags;

  top.reg_valid_i = reg_request_.valid;
  top.reg_write_i = reg_request_.write;
  top.reg_addr_i = reg_request_.addr;
  top.reg_wdata_i = reg_request_.wdata;
}

void Harness::read_outputs() {
  const Vtb_top& top = *top_;
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    Slot& slot = slots_[lane];
    slot.valid = get_bits(top.slot_valid_o, lane, 1);
    slot.instr = static_cast<uint32_t>(get_bits(top.slot_instr_o, 32 * lane, 32));
    slot.compressed = get_bits(top.slot_compressed_o, lane, 1);
    slot.pc = get_bits(top.slot_pc_o, 48 * lane, 48);
    slot.thread = static_cast<unsigned>(get_bits(top.slot_thread_o, 2 * lane, 2));
    slot.ftq_index = static_cast<unsigned>(get_bits(top.slot_ftq_index_o, 4 * lane, 4));
    slot.pred_taken = get_bits(top.slot_pred_taken_o, lane, 1);
    slot.fault = static_cast<unsigned>(get_bits(top.slot_fault_o, 2 * lane, 2));
    slot.fault_upper = get_bits(top.slot_fault_upper_o, lane, 1);
  }
  ar_.valid = top.axi_arvalid_o;
  ar_.id = top.axi_arid_o;
  ar_.addr = top.axi_araddr_o;
  ar_.len = top.axi_arlen_o;
  ar_.size = top.axi_arsize_o;
  ar_.burst = top.axi_arburst_o;
  ar_.prot = top.axi_arprot_o;
  rready_ = top.axi_rready_o;
  ptw_request_.valid = top.ptw_req_valid_o;
  ptw_request_.id = top.ptw_req_id_o;
  ptw_request_.thread = top.ptw_req_thread_o;
  ptw_request_.vpn = top.ptw_req_vpn_o;
  ptw_request_.satp = top.ptw_req_satp_o;

  Observation& obs = observation_;
  obs.pred_eligible = top.obs_pred_eligible_o;
  obs.pred_req.kind = top.obs_pred_kind_o;
  obs.pred_req.restart = top.obs_pred_restart_o;
  obs.pred_req.thread = top.obs_pred_thread_o;
  obs.pred_req.index = top.obs_pred_index_o;
  obs.pred_req.start = top.obs_pred_start_o;
  obs.pred_req.history = top.obs_pred_history_o;
  obs.pred_req.train_forced = top.obs_pred_train_forced_o;
  obs.pred_req.train_start = top.obs_train_start_o;
  obs.pred_req.train_history = top.obs_train_history_o;
  obs.pred_req.train_l1_write = top.obs_train_l1_write_o;
  obs.pred_req.train_l2_write = top.obs_train_l2_write_o;
  obs.pred_result.valid = top.obs_result_valid_o;
  obs.pred_result.restart = top.obs_result_restart_o;
  obs.pred_result.thread = top.obs_result_thread_o;
  obs.pred_result.index = top.obs_result_index_o;
  obs.pred_result.start = top.obs_result_start_o;
  obs.pred_result.history = top.obs_result_history_o;
  obs.pred_result.length = top.obs_result_length_o;
  obs.pred_result.target = top.obs_result_target_o;
  obs.pred_result.end_type = top.obs_result_end_type_o;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    Squash& squash = obs.squash[thread];
    squash.valid = get_bits(top.obs_squash_valid_o, thread, 1);
    squash.backend = get_bits(top.obs_squash_backend_o, thread, 1);
    squash.flush = get_bits(top.obs_squash_flush_o, thread, 1);
    squash.stop = get_bits(top.obs_squash_stop_o, thread, 1);
    squash.index = static_cast<unsigned>(get_bits(top.obs_squash_index_o, 4 * thread, 4));
    squash.length = static_cast<unsigned>(get_bits(top.obs_squash_length_o, 8 * thread, 8));
    squash.end_type = static_cast<unsigned>(get_bits(top.obs_squash_end_type_o, 3 * thread, 3));
    squash.target = get_bits(top.obs_squash_target_o, 48 * thread, 48);
  }
  obs.fetchable = top.obs_fetchable_o;
  for (unsigned port = 0; port < kFetchPorts; ++port) {
    FetchRequest& request = obs.fetch_req[port];
    request.valid = get_bits(top.obs_fetch_valid_o, port, 1);
    request.thread = static_cast<unsigned>(get_bits(top.obs_fetch_thread_o, 2 * port, 2));
    request.index = static_cast<unsigned>(get_bits(top.obs_fetch_index_o, 4 * port, 4));
    request.window = get_bits(top.obs_fetch_window_o, 43 * port, 43);
    request.restart = get_bits(top.obs_fetch_restart_o, port, 1);
    request.speculative = get_bits(top.obs_fetch_speculative_o, port, 1);
  }

  // Inputs of the selection policies
  PolicyInputs& policy = obs.policy;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    policy.icount[thread] = static_cast<unsigned>(get_bits(top.obs_icount_o, 10 * thread, 10));
    policy.first[thread] = WindowOffer{get_bits(top.obs_offer_first_valid_o, thread, 1) != 0,
                                       static_cast<unsigned>(get_bits(top.obs_offer_first_index_o, 4 * thread, 4)),
                                       get_bits(top.obs_offer_first_window_o, 43 * thread, 43)};
    policy.second[thread] = WindowOffer{get_bits(top.obs_offer_second_valid_o, thread, 1) != 0,
                                        static_cast<unsigned>(get_bits(top.obs_offer_second_index_o, 4 * thread, 4)),
                                        get_bits(top.obs_offer_second_window_o, 43 * thread, 43)};
    policy.align_free[thread] = static_cast<unsigned>(get_bits(top.obs_align_free_o, 3 * thread, 3));
    policy.issue_count[thread] = static_cast<unsigned>(get_bits(top.obs_fetch_issue_count_o, 2 * thread, 2));
  }
  policy.train_valid = top.obs_train_valid_o;
  policy.train_write = top.obs_train_write_o;
  policy.train_forced = top.obs_train_offer_forced_o;
  policy.issued = top.obs_fetch_issued_o;
  policy.fault_stop = top.obs_fault_stop_o;
  policy.fill_wait = top.obs_fill_wait_o;
  policy.walk_wait = top.obs_walk_wait_o;
  policy.fill_valid = top.obs_fill_req_valid_o;
  policy.fill_bank = top.obs_fill_req_bank_o;
  policy.fill_grant = top.obs_fill_grant_o;
  for (unsigned port = 0; port < kFetchPorts; ++port) {
    policy.stall_valid[port] = get_bits(top.obs_stall_valid_o, port, 1) != 0;
    policy.stall_thread[port] = static_cast<unsigned>(get_bits(top.obs_stall_thread_o, 2 * port, 2));
    policy.extend[port] = Extension{get_bits(top.obs_extend_valid_o, port, 1) != 0,
                                    static_cast<unsigned>(get_bits(top.obs_extend_thread_o, 2 * port, 2)),
                                    static_cast<unsigned>(get_bits(top.obs_extend_index_o, 4 * port, 4))};
  }
}

// Fetch room and thread status, for the slot flag and fetch room checks
void Harness::read_fetch_room() {
  const Vtb_top& top = *top_;
  FetchRoom& room = fetch_room_;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    room.align_free[thread] = static_cast<unsigned>(get_bits(top.obs_align_free_o, 3 * thread, 3));
    room.first_valid[thread] = get_bits(top.obs_offer_first_valid_o, thread, 1);
    room.first_window[thread] = get_bits(top.obs_offer_first_window_o, 43 * thread, 43);
    room.second_valid[thread] = get_bits(top.obs_offer_second_valid_o, thread, 1);
    room.second_window[thread] = get_bits(top.obs_offer_second_window_o, 43 * thread, 43);
  }
  room.fault_stop = top.obs_fault_stop_o;
  room.fill_wait = top.obs_fill_wait_o;
  room.walk_wait = top.obs_walk_wait_o;
}

// Clear the enable of a thread of the mask in a cycle that fetches one of its windows, so that the window drains while
// the thread is disabled, and set it again after a while
void Harness::toggle_enables() {
  unsigned mask = static_cast<unsigned>(test_.number("disable_threads", 0)) & kThreadEnableMask;
  uint64_t period = static_cast<uint64_t>(test_.number("disable_period", 40));
  uint64_t hold = static_cast<uint64_t>(test_.number("disable_cycles", 20));
  if (disabled_thread_ >= 0) {
    if (cycle_ >= reenable_at_ && regs_->write(kRegThreadEnable, kThreadEnableMask)) {
      disabled_thread_ = -1;
      next_disable_ = cycle_ + enable_random_.range(period / 2, period + period / 2);
    }
    return;
  }
  if (cycle_ < next_disable_) {
    return;
  }
  for (const FetchRequest& fetch : observation_.fetch_req) {
    if (fetch.valid && ((mask >> fetch.thread) & 1) && running_bit(fetch.thread) == 1 &&
        regs_->write(kRegThreadEnable, kThreadEnableMask & ~(1u << fetch.thread))) {
      disabled_thread_ = static_cast<int>(fetch.thread);
      reenable_at_ = cycle_ + enable_random_.range(hold / 2, hold + hold / 2);
      return;
    }
  }
}

// Starve thread starve_thread of fetch slots. A thread of the starve_by mask whose next instruction lies in the bank
// of the starved thread's first window is started again there every other cycle, so each pick of the starved thread
// loses its bank to the restart on the squash bus and the pick after it is dropped. A second thread of the mask with
// its next instruction in that bank is held for the urgent pick: in the last attack cycle before the starved thread
// turns urgent its enable is cleared, it is started again in the next cycle, which keeps its restart off the squash
// bus, and its enable is set again in the cycle of the urgent pick. The two threads must differ, because a redirect
// on the port cancels its own thread's restart on the squash bus in that cycle.
void Harness::starve_thread() {
  const unsigned victim = static_cast<unsigned>(test_.number("starve_thread", 0)) % kThreads;
  const unsigned mask = static_cast<unsigned>(test_.number("starve_by", 0)) & kThreadEnableMask & ~(1u << victim);
  const uint64_t pause = static_cast<uint64_t>(test_.number("starve_pause", 100));
  const WindowOffer& first = observation_.policy.first[victim];
  auto bank = [](uint64_t pc) { return static_cast<unsigned>((pc >> 5) & 3); };

  switch (starve_) {
    case Starve::Idle:
      // Choose an attacker and a thread to hold, both with their next instruction in the bank of the victim's first
      // window
      if (cycle_ < next_attack_ || !first.valid || running_bit(victim) != 1) {
        return;
      }
      for (unsigned attacker = 0; attacker < kThreads; ++attacker) {
        for (unsigned holder = 0; holder < kThreads; ++holder) {
          const uint64_t attacker_pc = backend_->next_pc(attacker);
          const uint64_t holder_pc = backend_->next_pc(holder);
          if (attacker == holder || !((mask >> attacker) & 1) || !((mask >> holder) & 1) ||
              running_bit(attacker) != 1 || running_bit(holder) != 1 || attacker_pc == 0 || holder_pc == 0 ||
              bank(attacker_pc) != (first.window & 3) || bank(holder_pc) != (first.window & 3)) {
            continue;
          }
          starve_ = Starve::Attack;
          attacker_ = attacker;
          holder_ = holder;
          attack_from_ = cycle_ + 1;
          attack_now_ = true;
          ++attacks_;
          return;
        }
      }
      return;

    case Starve::Attack:
      // Give up when the victim does not turn urgent in time
      if (running_bit(attacker_) == 0 || running_bit(holder_) == 0 || cycle_ > attack_from_ + 6 * kUrgentWait) {
        starve_ = Starve::Idle;
        next_attack_ = cycle_ + pause;
        return;
      }
      // Clear the held thread's enable, since the victim turns urgent in the pick after next
      if (attacked_ && fetch_wait_[victim] + 1 >= kUrgentWait) {
        starve_ = regs_->write(kRegThreadEnable, kThreadEnableMask & ~(1u << holder_)) ? Starve::Disabled
                                                                                        : Starve::Idle;
        next_attack_ = cycle_ + pause;
        return;
      }
      attack_now_ = (cycle_ + 1 - attack_from_) % 2 == 0;
      return;

    case Starve::Enable:
      // Set the enable again for the urgent pick
      if (regs_->write(kRegThreadEnable, kThreadEnableMask)) {
        starve_ = Starve::Idle;
      }
      return;

    case Starve::Disabled:
      return;
  }
}

// No port may present a transfer while reset is asserted
void Harness::observe_reset() {
  bool any_slot = false;
  for (const Slot& slot : slots_) {
    any_slot = any_slot || slot.valid;
  }
  checker_.check(!any_slot, "slot valid during reset");
  checker_.check(!ar_.valid, "ARVALID during reset");
  checker_.check(!ptw_request_.valid, "walk request during reset");
  regs_->observe(cycle_, true, top_->reg_ready_o, top_->reg_rvalid_o, top_->reg_rdata_o);
}

void Harness::print_progress() {
  std::printf("cycle %llu:", static_cast<unsigned long long>(cycle_));
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (programs_[thread]) {
      std::printf(" t%u %zu/%zu", thread, backend_->position(thread), backend_->length(thread));
    }
  }
  std::printf(", %.2f slots/cycle, %llu passed, %llu failed\n",
              cycle_ ? static_cast<double>(total_slots_) / static_cast<double>(cycle_) : 0.0,
              static_cast<unsigned long long>(checker_.passed()), static_cast<unsigned long long>(checker_.failed()));
  std::fflush(stdout);
}

// Row indexes of the two predictor levels, as the specification gives them
unsigned l1_row(uint64_t start) { return static_cast<unsigned>((start >> 1) & 0x1FF); }

unsigned l2_row(uint64_t start, unsigned history) {
  return static_cast<unsigned>(((start >> 1) & 0x7FF) ^ (history & 0x7FF) ^ ((history >> 11) & 0x1FF));
}

// A training write that lands on a row a prediction has read
bool same_row(const PredRequest& write, const PredRequest& prediction) {
  if (write.kind != SLOT_TRAIN_WRITE || prediction.kind != SLOT_PREDICT) {
    return false;
  }
  return (write.train_l1_write && l1_row(write.train_start) == l1_row(prediction.start)) ||
         (write.train_l2_write &&
          l2_row(write.train_start, write.train_history) == l2_row(prediction.start, prediction.history));
}

// Redirects the test asks for: periodic cuts of one thread, and cuts that meet a training write
void Harness::inject_redirects() {
  const PredRequest& now = observation_.pred_req;
  const PredRequest& in_p2 = request_before_[0];
  unsigned squashed = squashed_before_[0];
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    squashed |= observation_.squash[thread].valid ? 1u << thread : 0;
  }

  // Cut the thread whose waiting restart holds this cycle's predictor slot, which cancels that restart
  if (test_.flag("cut_picked", false)) {
    int picked = picked_restart();
    if (picked >= 0 && backend_->cut(cycle_, static_cast<unsigned>(picked), backend_drive_)) {
      last_injected_[picked] = cycle_;
      ++picked_cuts_;
    }
  }

  if (test_.flag("cut_urgent", false)) {
    cut_beside_urgent();
  }

  // The prediction now in P2 reaches P3 in the cycle of the squash
  if (test_.flag("hazard_redirect", false) && same_row(now, in_p2) && !((squashed >> in_p2.thread) & 1)) {
    unsigned thread = in_p2.thread;
    if (cycle_ >= last_injected_[thread] + kInjectSpacing && backend_->cut(cycle_, thread, backend_drive_)) {
      last_injected_[thread] = cycle_;
      ++hazard_injections_;
    }
  }

  if (test_.options.count("cut_threads") && cycle_ >= next_cut_) {
    unsigned mask = static_cast<unsigned>(test_.number("cut_threads", 1)) & ((1u << kThreads) - 1);
    uint64_t period = static_cast<uint64_t>(test_.number("cut_period", 50));
    unsigned thread = static_cast<unsigned>(cut_random_.range(0, kThreads - 1));
    if (((mask >> thread) & 1) && backend_->cut(cycle_, thread, backend_drive_)) {
      last_injected_[thread] = cycle_;
      ++cuts_;
      next_cut_ = cycle_ + cut_random_.range(period / 2, period + period / 2);
    }
  }

  // Start the attacker again in the starved thread's bank, or the held thread behind its cleared enable
  attacked_ = false;
  if (starve_ == Starve::Attack && attack_now_) {
    attacked_ = backend_->restart(cycle_, attacker_, false, backend_drive_);
  } else if (starve_ == Starve::Disabled) {
    held_restarts_ += backend_->restart(cycle_, holder_, false, backend_drive_);
    starve_ = Starve::Enable;
  }

  if (test_.options.count("restart_threads") && cycle_ >= next_restart_) {
    unsigned mask = static_cast<unsigned>(test_.number("restart_threads", 1)) & ((1u << kThreads) - 1);
    uint64_t period = static_cast<uint64_t>(test_.number("restart_period", 400));
    unsigned thread = static_cast<unsigned>(restart_random_.range(0, kThreads - 1));
    bool stop = restart_random_.percent(static_cast<unsigned>(test_.number("restart_stop", 50)));
    if (((mask >> thread) & 1) && backend_->restart(cycle_, thread, stop, backend_drive_)) {
      ++restarts_sent_[stop];
      next_restart_ = cycle_ + restart_random_.range(period / 2, period + period / 2);
    }
  }
}

// Conditions of this cycle for the measured redirects
void Harness::record_cycle() {
  bool quiet = !in_reset_ && !ar_.valid && !ptw_request_.valid && l2_->idle() && tlb_->idle();
  unsigned running = 0;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (!in_reset_ && backend_->started(thread) && !backend_->stopped(thread)) {
      running |= 1u << thread;
    }
  }
  quiet_.push_back(quiet);
  ready_.push_back(static_cast<uint8_t>(in_reset_ ? 0 : backend_drive_.ready));
  running_.push_back(static_cast<uint8_t>(running));
}

// Count the corner cases of the requirements as they happen
void Harness::track_corners() {
  const PredRequest& now = observation_.pred_req;
  const PredRequest& in_p2 = request_before_[0];
  const PredRequest& in_p3 = request_before_[1];

  // A squash of a thread whose prediction is in P3 while a training write hits its row
  if (in_p3.kind == SLOT_PREDICT && !(((squashed_before_[0] | squashed_before_[1]) >> in_p3.thread) & 1) &&
      observation_.squash[in_p3.thread].valid) {
    bool same_cycle = same_row(now, in_p3);
    if (same_cycle || same_row(in_p2, in_p3)) {
      ++hazard_squashes_;
      hazard_same_cycle_ += same_cycle;
    }
  }

  // Predictions of the longest stream
  const PredResult& result = observation_.pred_result;
  longest_streams_ += result.valid && result.length == kMaxStreamParcels;

  // fence.i while a fill that a store overtook is still on the bus
  const Redirect& sent = backend_drive_.redirect;
  if (sent.valid && sent.cause == CAUSE_FENCE_I && l2_->stale_bursts() > 0) {
    ++fence_fills_;
  }

  // Lines requested since the last fence.i; addresses are taken as physical
  if (sent.valid && sent.cause == CAUSE_FENCE_I) {
    requested_lines_.clear();
  }
  if (ar_.valid && l2_arready_) {
    requested_lines_.insert(ar_.addr & ~uint64_t(63));
  }

  // A restart prediction whose stream ends inside its first window, while the speculative second window's
  // line was not requested since the last fence.i
  if (result.valid && result.restart && restart_open_[result.thread] && restart_index_[result.thread] == result.index) {
    restart_open_[result.thread] = false;
    uint64_t first_window_end = (result.start & ~uint64_t(31)) + 32;
    if (result.start + 2 * uint64_t(result.length) < first_window_end) {
      ++early_ends_;
      early_ends_uncached_ += restart_second_missed_[result.thread];
    }
  }
  if (now.kind == SLOT_PREDICT && now.restart) {
    restart_open_[now.thread] = true;
    restart_index_[now.thread] = now.index;
    restart_second_missed_[now.thread] = false;
  }
  for (const FetchRequest& fetch : observation_.fetch_req) {
    if (fetch.valid && fetch.restart && fetch.speculative && restart_open_[fetch.thread] &&
        fetch.index == restart_index_[fetch.thread]) {
      restart_second_missed_[fetch.thread] = !requested_lines_.count(fetch.window & ~uint64_t(63));
    }
  }

  // A 32-bit instruction on the 128th parcel of an entry predicted at the full length: the entry closes in front
  // of it by a predecode squash, and the instruction transfers first in the next entry
  for (const Slot& slot : slots_) {
    if (!slot.valid || slot.thread >= kThreads || !((backend_drive_.ready >> slot.thread) & 1)) {
      continue;
    }
    LimitClose& close = limit_close_[slot.thread];
    if (close.armed && slot.pc == close.target && slot.ftq_index == close.index) {
      limit_closes_ += !slot.compressed;
      close.armed = false;
    }
  }
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Squash& squash = observation_.squash[thread];
    if (!squash.valid) {
      continue;
    }
    const PredictedEntry& entry = predicted_[thread][squash.index];
    uint64_t last_parcel = entry.start + 2 * (kMaxStreamParcels - 1);
    bool limit = !squash.backend && !squash.flush && !squash.stop && squash.end_type == END_FALL &&
                 squash.length == kMaxStreamParcels - 1 && entry.length == kMaxStreamParcels &&
                 squash.target == (last_parcel & kVaMask);
    limit_close_[thread] = LimitClose{limit, (squash.index + 1) % kFtqDepth, squash.target};
  }
  if (result.valid && result.thread < kThreads) {
    predicted_[result.thread][result.index] = PredictedEntry{result.start, result.length};
  }

  unsigned squashed = 0;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    squashed |= observation_.squash[thread].valid ? 1u << thread : 0;
  }
  request_before_[1] = request_before_[0];
  request_before_[0] = now;
  squashed_before_[1] = squashed_before_[0];
  squashed_before_[0] = squashed;
}

// The waiting restart that this cycle's predictor slot holds: the earliest deadline (a predecode restart is due a
// cycle after its squash), a back-end restart ahead of a predecode restart of the same deadline, then the lowest
// thread. A thread whose back-end redirect was on the port in the cycle
// before is passed over, because the slot was chosen in that cycle.
int Harness::picked_restart() const {
  int picked = -1;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const SlotWait& wait = slot_waits_[thread];
    if (!wait.waiting || ((redirected_before_ >> thread) & 1)) {
      continue;
    }
    const SlotWait* best = picked < 0 ? nullptr : &slot_waits_[picked];
    const uint64_t due = wait.since + (wait.backend ? 0 : 1);
    const uint64_t best_due = best ? best->since + (best->backend ? 0 : 1) : 0;
    if (!best || due < best_due || (due == best_due && wait.backend && !best->backend)) {
      picked = static_cast<int>(thread);
    }
  }
  return picked;
}

// Cut a thread whose target lies in the bank of a thread that has waited the urgent wait, so that the bus restart
// of the cut meets the urgent pick of this cycle when it issues
void Harness::cut_beside_urgent() {
  const unsigned mask = static_cast<unsigned>(test_.number("cut_threads", kThreadEnableMask)) & kThreadEnableMask;
  const PolicyInputs& policy = observation_.policy;
  for (unsigned urgent = 0; urgent < kThreads; ++urgent) {
    if (fetch_wait_[urgent] < kUrgentWait || !((observation_.fetchable >> urgent) & 1) ||
        !policy.first[urgent].valid) {
      continue;
    }
    const unsigned bank = static_cast<unsigned>(policy.first[urgent].window & 3);
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      uint64_t target = 0;
      if (thread == urgent || !((mask >> thread) & 1) || !backend_->next_target(thread, target) ||
          ((target >> 5) & 3) != bank || cycle_ < last_injected_[thread] + kInjectSpacing) {
        continue;
      }
      if (backend_->cut(cycle_, thread, backend_drive_)) {
        last_injected_[thread] = cycle_;
        ++urgent_cuts_;
        return;
      }
    }
  }
}

// Follow the restarts that wait for the predictor slot, and the restart entries whose length is still unknown
void Harness::track_slot_waits() {
  const PredRequest& request = observation_.pred_req;
  const PredResult& result = observation_.pred_result;
  const Redirect& sent = backend_drive_.redirect;

  // Tell how the restart that holds this cycle's slot dies, by a squash or by its thread's redirect on the port
  int picked = picked_restart();
  if (picked >= 0) {
    bool squashed = observation_.squash[picked].valid;
    picked_squashed_ += squashed;
    picked_cancelled_ += !squashed && sent.valid && sent.thread == static_cast<unsigned>(picked);
  }

  // Extend each open restart entry by its slots that transfer
  for (const Slot& slot : slots_) {
    if (!slot.valid || slot.thread >= kThreads || slot.fault != 0 || !((backend_drive_.ready >> slot.thread) & 1)) {
      continue;
    }
    RestartEnd& entry = restart_ends_[slot.thread];
    if (entry.open && slot.ftq_index == entry.index) {
      entry.delivered_end = (slot.pc + (slot.compressed ? 2 : 4)) & kVaMask;
    }
  }

  // Judge a fall-through end one cycle after P3 wrote it. A slot reaches the port two cycles or more after the
  // aligner takes it, and the aligner sees the length from the cycle P3 writes it, so every slot on the port by
  // then was taken before the length showed.
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    RestartEnd& entry = restart_ends_[thread];
    if (entry.open && entry.written) {
      fall_ends_delivered_ += !observation_.squash[thread].valid && entry.delivered_end == entry.fall_end;
      entry.open = false;
    }
  }
  if (result.valid && result.restart && result.thread < kThreads && !observation_.squash[result.thread].valid) {
    RestartEnd& entry = restart_ends_[result.thread];
    if (entry.open && entry.index == result.index) {
      entry.written = result.end_type == END_FALL;
      entry.open = entry.written;
      entry.fall_end = (entry.start + 2 * uint64_t(result.length)) & kVaMask;
    }
  }

  // Open a restart on every squash, and end its wait when P1 holds its prediction
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Squash& squash = observation_.squash[thread];
    if (!squash.valid) {
      continue;
    }
    predecode_on_waiting_ += !squash.backend && slot_waits_[thread].waiting;
    unsigned index = squash.flush ? 0 : (squash.index + 1) % kFtqDepth;
    slot_waits_[thread] = SlotWait{!squash.stop, cycle_, squash.backend};
    restart_ends_[thread] = RestartEnd{!squash.stop, index, squash.target & kVaMask, 0, false, 0};
  }
  if (request.kind == SLOT_PREDICT && request.restart && request.thread < kThreads) {
    slot_waits_[request.thread].waiting = false;
  }
  redirected_before_ = sent.valid && sent.thread < kThreads ? 1u << sent.thread : 0;
}

// Keep the restarts that are pending at once. A restart is pending from its redirect on the port (back end) or its
// squash (predecode) until its target instruction transfers, and keeps the most restarts it saw pending with it.
// One thread can hold several: a predecode redirect of the restart entry itself, or of a younger entry, leaves the
// older target in place, because it squashes only the entries younger than its own.
void Harness::track_restarts() {
  for (const Slot& slot : slots_) {
    if (!slot.valid || !((backend_drive_.ready >> slot.thread) & 1)) {
      continue;
    }
    std::vector<PendingRestart>& pending = restarts_[slot.thread];
    for (size_t position = 0; position < pending.size(); ++position) {
      const PendingRestart& restart = pending[position];
      if (slot.pc == restart.target && slot.ftq_index == restart.index) {
        crowds_[std::make_tuple(slot.thread, cycle_, !restart.backend)] = restart.crowd;
        pending.erase(pending.begin(), pending.begin() + position + 1);
        break;
      }
    }
  }

  // Widen each restart by the entries its thread writes in order behind it
  const PredResult& written = observation_.pred_result;
  if (written.valid && written.thread < kThreads) {
    for (PendingRestart& restart : restarts_[written.thread]) {
      if (written.index == (restart.index + restart.span + 1) % kFtqDepth) {
        ++restart.span;
      }
    }
  }

  // Open the predecode restarts of this cycle and drop the pending ones whose entry they squash
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Squash& squash = observation_.squash[thread];
    if (!squash.valid || squash.backend) {
      continue;
    }
    std::vector<PendingRestart>& pending = restarts_[thread];
    std::vector<PendingRestart> kept;
    for (PendingRestart restart : pending) {
      unsigned offset = (squash.index + kFtqDepth - restart.index) % kFtqDepth;
      if (offset <= restart.span) {
        restart.span = offset + 1;
        kept.push_back(restart);
      }
    }
    kept.push_back(PendingRestart{false, squash.target, (squash.index + 1) % kFtqDepth, 0, 0});
    pending = kept;
  }

  // Replace the thread's restarts on a redirect from the port, which names an entry older than every pending target
  const Redirect& sent = backend_drive_.redirect;
  if (sent.valid && sent.thread < kThreads) {
    restarts_[sent.thread].clear();
    if (sent.cause != CAUSE_THREAD_STOP) {
      unsigned index = sent.cause == CAUSE_THREAD_START ? 0 : (sent.ftq_index + 1) % kFtqDepth;
      restarts_[sent.thread].push_back(PendingRestart{true, sent.target, index, 0, 0});
    }
  }

  // Count the threads that hold a restart, once each
  // A thread that only waits for a fetch slot is no restart, also at the urgent wait.
  unsigned restarts = 0;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    restarts += !restarts_[thread].empty();
  }
  for (std::vector<PendingRestart>& pending : restarts_) {
    for (PendingRestart& restart : pending) {
      restart.crowd = std::max(restart.crowd, restarts);
    }
  }

  // Count each thread's wait for a fetch slot. Room does not matter, so a thread without room still waits, but its
  // own squash or back-end redirect ends the wait. A thread without a first window still waits while a pick of it is
  // served, which obs_fetchable shows for such a thread.
  const PolicyInputs& policy = observation_.policy;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const bool cut = observation_.squash[thread].valid || (sent.valid && sent.thread == thread);
    bool issued = false;
    for (const FetchRequest& fetch : observation_.fetch_req) {
      issued = issued || (fetch.valid && fetch.thread == thread);
    }
    const unsigned held = (policy.fault_stop | policy.fill_wait | policy.walk_wait) >> thread;
    const bool open = observation_.squash[thread].valid || !(held & 1);
    const bool enabled = (regs_->enables() >> thread) & 1;
    const bool ready = (backend_drive_.ready >> thread) & 1;
    const bool offered = policy.first[thread].valid || ((observation_.fetchable >> thread) & 1);
    const bool waiting = running_bit(thread) != 0 && enabled && offered && open && ready && !issued && !cut;
    fetch_wait_[thread] = waiting ? std::min(fetch_wait_[thread] + 1, kWaitMax) : 0;
  }
}

// One line a cycle of what the ports and observation nets carry
void Harness::print_trace() {
  const Observation& seen = observation_;
  std::printf("trace %llu: ready %x eligible %x fetchable %x", static_cast<unsigned long long>(cycle_),
              backend_drive_.ready, seen.pred_eligible, seen.fetchable);
  const Redirect& redirect = backend_drive_.redirect;
  if (redirect.valid) {
    std::printf(" | redirect t%u %s entry %u length %u %s to %s", redirect.thread, cause_name(redirect.cause),
                redirect.ftq_index, redirect.length, end_type_name(redirect.end_type), hex(redirect.target).c_str());
  }
  const Retire& retire = backend_drive_.retire;
  if (retire.valid) {
    std::printf(" | retire t%u entry %u length %u", retire.thread, retire.ftq_index, retire.length);
  }
  if (reg_request_.valid && reg_request_.write && top_->reg_ready_o) {
    std::printf(" | write %02x %08x", reg_request_.addr, reg_request_.wdata);
  }
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Squash& squash = seen.squash[thread];
    if (squash.valid) {
      std::printf(" | squash t%u%s entry %u length %u %s to %s", thread, squash.backend ? "" : " predecode",
                  squash.index, squash.length, end_type_name(squash.end_type), hex(squash.target).c_str());
    }
  }
  static const char* const kinds[] = {"idle", "predict", "train-read", "train-write"};
  const PredRequest& request = seen.pred_req;
  std::printf(" | P1 %s", kinds[request.kind & 3]);
  if (request.kind == SLOT_PREDICT) {
    std::printf(" t%u entry %u%s at %s", request.thread, request.index, request.restart ? " restart" : "",
                hex(request.start).c_str());
  } else if (request.kind != SLOT_IDLE) {
    std::printf(" %s", hex(request.train_start).c_str());
  }
  const PredResult& result = seen.pred_result;
  if (result.valid) {
    std::printf(" | P3 t%u entry %u %s+%u %s to %s", result.thread, result.index, hex(result.start).c_str(),
                result.length, end_type_name(result.end_type), hex(result.target).c_str());
  }
  for (const FetchRequest& fetch : seen.fetch_req) {
    if (fetch.valid) {
      std::printf(" | fetch t%u entry %u %s%s%s", fetch.thread, fetch.index, hex(fetch.window << 5).c_str(),
                  fetch.restart ? " restart" : "", fetch.speculative ? " speculative" : "");
    }
  }
  if (ar_.valid) {
    std::printf(" | AR %u %s%s", ar_.id, hex(ar_.addr).c_str(), l2_arready_ ? "" : " waits");
  }
  if (l2_beat_.valid) {
    std::printf(" | R %u%s%s", l2_beat_.id, l2_beat_.resp ? " error" : "", l2_beat_.last ? " last" : "");
  }
  std::printf(" | slots");
  for (const Slot& slot : slots_) {
    if (slot.valid) {
      std::printf(" t%u:%s/%u%s%s", slot.thread, hex(slot.pc).c_str(), slot.ftq_index, slot.pred_taken ? "T" : "",
                  slot.fault ? "F" : "");
    }
  }
  std::printf("\n");
}

// One cycle of the reference model, sampled before the rising edge
void Harness::step_ref() {
  using namespace mnu_ref;
  const Vtb_top& top = *top_;
  CycleObs obs;
  obs.cycle = cycle_;
  obs.in_reset = in_reset_;
  if (!in_reset_) {
    const Redirect& redirect = backend_drive_.redirect;
    obs.redirect = RedirectObs{redirect.valid, redirect.thread, redirect.ftq_index, redirect.target,
                               redirect.cause, redirect.end_type, redirect.length};
    const Retire& retire = backend_drive_.retire;
    obs.retire = RetireObs{retire.valid, retire.thread, retire.ftq_index, retire.length, retire.target,
                           retire.end_type};
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      const Slot& slot = slots_[lane];
      obs.slot[lane] = SlotObs{slot.valid,      slot.pc,         slot.thread, slot.ftq_index,
                               slot.compressed, slot.pred_taken, slot.fault};
    }
    obs.be_ready = backend_drive_.ready;
    const Observation& seen = observation_;
    obs.pred_eligible = seen.pred_eligible;
    const PredRequest& request = seen.pred_req;
    obs.pred_req = PredRequestObs{request.kind,  request.restart, request.thread,      request.index,
                                  request.start, request.history, request.train_forced};
    const PredResult& result = seen.pred_result;
    obs.pred_result = PredResultObs{result.valid,  result.restart, result.thread, result.index,
                                    result.start,  result.history, result.length, result.target,
                                    result.end_type, kProviderUnknown};

    // Pointers are 6 bits a thread: node flag in bit 5, index in bits 4 to 0
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      uint64_t live = get_bits(top.obs_live_top_o, 6 * thread, 6);
      obs.live_top[thread] = RasPointer{((live >> 5) & 1) != 0, static_cast<unsigned>(live & 31)};
      uint64_t restored = get_bits(top.obs_restore_top_o, 6 * thread, 6);
      obs.restore[thread].top = RasPointer{((restored >> 5) & 1) != 0, static_cast<unsigned>(restored & 31)};
      obs.restore[thread].history = static_cast<unsigned>(get_bits(top.obs_restore_history_o, 20 * thread, 20));
      const Squash& squash = seen.squash[thread];
      obs.squash[thread] = SquashObs{squash.valid, squash.backend, squash.flush,    squash.stop,
                                     squash.index, squash.length,  squash.end_type, squash.target};
    }
    obs.fetchable = seen.fetchable;
    for (unsigned port = 0; port < kFetchPorts; ++port) {
      const FetchRequest& fetch = seen.fetch_req[port];
      obs.fetch_req[port] = FetchRequestObs{fetch.valid,  fetch.thread,  fetch.index,
                                            fetch.window, fetch.restart, fetch.speculative};
    }
    obs.thread_enable = cycle_ > regs_->enables_changed() ? static_cast<int>(regs_->enables()) : -1;

    // Policy inputs, and the register write that transfers in this cycle
    const PolicyInputs& policy = seen.policy;
    PolicyObs& model = obs.policy;
    model.reg_write = RegWriteObs{reg_request_.valid && reg_request_.write && top.reg_ready_o != 0,
                                  reg_request_.addr, reg_request_.wdata};
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      model.icount[thread] = policy.icount[thread];
      model.first[thread] = OfferObs{policy.first[thread].valid, policy.first[thread].index,
                                     policy.first[thread].window};
      model.second[thread] = OfferObs{policy.second[thread].valid, policy.second[thread].index,
                                      policy.second[thread].window};
      model.align_free[thread] = policy.align_free[thread];
      model.issue_count[thread] = policy.issue_count[thread];
    }
    model.train_valid = policy.train_valid;
    model.train_write = policy.train_write;
    model.train_forced = policy.train_forced;
    model.issued = policy.issued;
    model.fault_stop = policy.fault_stop;
    model.fill_wait = policy.fill_wait;
    model.walk_wait = policy.walk_wait;
    model.fill_valid = policy.fill_valid;
    model.fill_bank = policy.fill_bank;
    model.fill_grant = policy.fill_grant;
    for (unsigned port = 0; port < kFetchPorts; ++port) {
      model.stall_valid[port] = policy.stall_valid[port];
      model.stall_thread[port] = policy.stall_thread[port];
      const Extension& extension = policy.extend[port];
      model.extend[port] = ExtendObs{extension.valid, extension.thread, extension.index};
    }
  }
  ref_->step(obs);
  for (const std::string& message : ref_->take_new_errors()) {
    checker_.fail("reference model: %s", message.c_str());
    ++ref_errors_shown_;
  }
}

int Harness::run() {
  std::printf("test %s: seed %llu\n", test_.name.c_str(), static_cast<unsigned long long>(seed_));
  uint64_t max_cycles = static_cast<uint64_t>(test_.number("max_cycles", 400000));
  reset_end_ = random_.range(3, 20);
  restart_models();
  bool mid_reset_done = reset_at_ == 0;
  uint64_t finished_at = 0;

  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  while (!context_->gotFinish()) {
    checker_.set_cycle(cycle_);

    // Reset in mid-traffic once, when the test asks for it
    if (!mid_reset_done && cycle_ == reset_at_) {
      mid_reset_done = true;
      reset_end_ = cycle_ + random_.range(3, 20);
      std::printf("cycle %llu: reset in mid-traffic until cycle %llu\n", static_cast<unsigned long long>(cycle_),
                  static_cast<unsigned long long>(reset_end_));
    }
    bool was_in_reset = in_reset_;
    in_reset_ = cycle_ < reset_end_;
    if (was_in_reset && !in_reset_) {
      restart_models();
    }

    // Drive this cycle's inputs, settle, and observe
    if (in_reset_) {
      apply_reset_inputs();
    } else {
      backend_->drive(cycle_, backend_drive_);
      l2_->drive(cycle_, l2_arready_, l2_beat_);
      tlb_->drive(cycle_, ptw_ready_, ptw_response_);
      regs_->drive(cycle_, false, reg_request_);
    }
    drive_inputs();
    top_->rst_ni = in_reset_ ? 0 : 1;
    top_->clk_i = 0;
    top_->eval();
    read_outputs();

    // An injected redirect is decided on this cycle's observation, before the edge samples it
    if (!in_reset_ && !options_.ports_only) {
      bool before = backend_drive_.redirect.valid;
      inject_redirects();
      if (backend_drive_.redirect.valid != before) {
        drive_inputs();
        top_->eval();
        read_outputs();
      }
    }
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      const Redirect& sent = backend_drive_.redirect;
      if (!in_reset_ && sent.valid && sent.thread == thread &&
          (sent.cause == CAUSE_THREAD_START || sent.cause == CAUSE_THREAD_STOP)) {
        start_stop_cycle_[thread] = cycle_;
      }
    }
    record_cycle();

    if (in_reset_) {
      if (cycle_ > 0) {
        observe_reset();
      }
    } else if (!options_.ports_only) {
      track_corners();
      track_restarts();
      track_slot_waits();

      // Check slot flags and fetch room
      read_fetch_room();
      review_->observe_enables(cycle_, regs_->enables(), observation_);
      review_->observe(cycle_, slots_, backend_drive_.ready, backend_drive_.redirect, observation_, fetch_room_, ar_,
                       l2_arready_);
    }
    if (!in_reset_) {
      vm_cover_->observe(backend_drive_, ptw_request_, ptw_ready_, ptw_response_, slots_, *backend_);
      backend_->observe(cycle_, slots_, kLanes);
      l2_->observe(cycle_, ar_, rready_);
      tlb_->observe(cycle_, ptw_request_);
      regs_->observe(cycle_, false, top_->reg_ready_o, top_->reg_rvalid_o, top_->reg_rdata_o);

      // Directed enable writes, for the next cycle
      if (!options_.ports_only && test_.options.count("disable_threads")) {
        toggle_enables();
      }
      if (!options_.ports_only && test_.options.count("starve_by")) {
        starve_thread();
      }

      // Write the test's aging limit once after each reset
      if (test_.options.count("aging_limit") && !aging_written_) {
        const uint32_t limit = static_cast<uint32_t>(test_.number("aging_limit", kAgingLimitReset)) & kAgingLimitMask;
        aging_written_ = regs_->write(kRegAgingLimit, limit);
      }
      if (!options_.ports_only) {
        monitor_->observe(cycle_, observation_, backend_->sent(), regs_->enables(), regs_->enables_changed());
      }
      for (const Slot& slot : slots_) {
        total_slots_ += slot.valid && ((backend_drive_.ready >> slot.thread) & 1);
      }

      // The reference model still holds this cycle's wait counts until it steps
      if (bounds_ || stalls_) {
        std::array<unsigned, kThreads> waits{};
        unsigned aging_limit = kWaitMax + 1;
        if (!options_.ports_only) {
          for (unsigned thread = 0; thread < kThreads; ++thread) {
            waits[thread] = ref_->wait_count(thread);
          }
          aging_limit = ref_->aging_limit();
        }
        if (bounds_) {
          bounds_->observe(cycle_, slots_, backend_drive_.ready, observation_.squash, waits, aging_limit);
        }
        if (stalls_) {
          stalls_->observe(cycle_, slots_, backend_drive_.ready, observation_.squash, waits, aging_limit);
          check_stall_work();
        }
      }
    }
    if (!options_.ports_only) {
      step_ref();
    }
    if (cycle_ >= options_.trace_from && cycle_ < options_.trace_from + options_.trace_cycles) {
      print_trace();
    }

    context_->timeInc(kHalfCycle);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(kHalfCycle);
    ++cycle_;

    if (cycle_ % kProgressInterval == 0) {
      print_progress();
    }
    if (checker_.exhausted()) {
      std::printf("stopping after %llu failures\n", static_cast<unsigned long long>(checker_.failed()));
      break;
    }
    if (cycle_ >= max_cycles) {
      checker_.fail("cycle limit %llu reached", static_cast<unsigned long long>(max_cycles));
      break;
    }
    if (!in_reset_ && cycle_ > backend_->last_progress() + kStallLimit) {
      checker_.fail("no progress for %llu cycles", static_cast<unsigned long long>(kStallLimit));
      break;
    }
    if (mid_reset_done && !in_reset_ && backend_->finished()) {
      if (finished_at == 0) {
        finished_at = cycle_;
      }
      if (cycle_ >= finished_at + kDrainCycles) {
        break;
      }
    }
  }
  if (context_->gotFinish()) {
    checker_.fail("the design stopped the simulation (an assertion, $stop or $fatal)");
  }
  top_->final();
  ref_->finish();
  print_summary();
  std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(checker_.passed()),
              static_cast<unsigned long long>(checker_.failed()));
  return checker_.failed() == 0 ? 0 : 1;
}

// Every cycle from `from` to `to` had the target line and translation at hand: no fill or walk anywhere, the
// thread's back end ready and, when asked, every thread of the test running
bool Harness::qualified(uint64_t from, uint64_t to, unsigned thread, bool others) const {
  if (to >= quiet_.size() || from > to) {
    return false;
  }
  for (uint64_t cycle = from; cycle <= to; ++cycle) {
    if (!quiet_[cycle] || !((ready_[cycle] >> thread) & 1)) {
      return false;
    }
    if (others && (programs_mask_ != 0xF || running_[cycle] != programs_mask_)) {
      return false;
    }
  }
  return true;
}

// One measured figure against its requirement; a target the test names and misses fails it
void Harness::report(const char* name, bool measured, bool met, const char* format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  const char* verdict = !measured ? "not measured" : met ? "met" : "missed";
  std::printf("target: %s: %s, %s\n", name, text, verdict);
  checker_.check(measured && met, "target %s %s: %s", name, verdict, text);
}

void Harness::report_targets() {
  const mnu_ref::Figures figures = ref_->figures();

  // Redirect latency and predecode redirect cost over the redirects whose target was at hand, in classes by the
  // restarts pending at once: 1 or 2, 3, and 4
  struct Measure {
    uint64_t count = 0;
    unsigned worst = 0;
    uint64_t sum = 0;
    uint64_t over = 0;
    uint64_t worst_cycle = 0;
    unsigned worst_thread = 0;
    std::array<uint64_t, kThreads> threads{};
  };
  constexpr unsigned kClasses = 3;
  static const char* const class_names[kClasses] = {"1 or 2", "3", "4"};
  std::array<Measure, kClasses> latency;
  std::array<Measure, kClasses> cost;
  unsigned latency_base = static_cast<unsigned>(test_.number("max_latency", 6));
  unsigned cost_base = static_cast<unsigned>(test_.number("max_pd_cost", 4));
  uint64_t unclassified = 0;
  for (const mnu_ref::LatencyRecord& record : figures.latencies) {
    std::array<Measure, kClasses>* measures = nullptr;
    unsigned base = 0;
    if (record.predecode) {
      uint64_t from = record.cycle > 0 ? record.cycle - 1 : 0;
      if (qualified(from, record.cycle + record.latency + 1, record.thread, false)) {
        measures = &cost;
        base = cost_base;
      }
    } else if (record.cause != CAUSE_THREAD_START &&
               qualified(record.cycle, record.cycle + record.latency, record.thread, true)) {
      measures = &latency;
      base = latency_base;
    }
    if (!measures) {
      continue;
    }

    // Find the restart that delivered this target
    auto found = crowds_.find(std::make_tuple(record.thread, record.done, record.predecode));
    if (found == crowds_.end()) {
      ++unclassified;
      if (unclassified <= 5) {
        std::printf("  %s of thread %u from cycle %llu, target in cycle %llu, matches no restart seen at the ports",
                    record.predecode ? "predecode redirect" : "redirect", record.thread,
                    static_cast<unsigned long long>(record.cycle), static_cast<unsigned long long>(record.done));
        auto next = crowds_.lower_bound(std::make_tuple(record.thread, record.done, false));
        if (next != crowds_.end() && std::get<0>(next->first) == record.thread) {
          std::printf(" (next %s target of the thread in cycle %llu)", std::get<2>(next->first) ? "predecode" : "back-end",
                      static_cast<unsigned long long>(std::get<1>(next->first)));
        }
        std::printf("\n");
      }
      continue;
    }
    unsigned crowd = std::min(found->second, kThreads);
    unsigned limit = base + kCrowdExtra[crowd];
    Measure& measure = (*measures)[crowd <= 2 ? 0 : crowd - 2];
    ++measure.count;
    ++measure.threads[record.thread];
    measure.sum += record.latency;
    measure.over += record.latency > limit;
    if (record.latency > measure.worst || measure.count == 1) {
      measure.worst = record.latency;
      measure.worst_cycle = record.cycle;
      measure.worst_thread = record.thread;
    }
    if (record.latency > limit && measure.over <= 5) {
      std::printf("  %s of thread %u from cycle %llu took %u cycles with %u restarts pending\n",
                  record.predecode ? "predecode redirect" : "redirect", record.thread,
                  static_cast<unsigned long long>(record.cycle), record.latency, crowd);
    }
  }
  checker_.check(unclassified == 0, "%llu measured redirects match no restart seen at the ports",
                 static_cast<unsigned long long>(unclassified));

  // One line per class, and a target line for each class the test judges
  auto show = [&](const char* name, const char* unit, const std::array<Measure, kClasses>& measures, unsigned base,
                  bool judged) {
    for (unsigned index = 0; index < kClasses; ++index) {
      const Measure& measure = measures[index];
      unsigned limit = base + kCrowdExtra[index + 2];
      std::printf("  %s with %s restarts pending: %llu %s (threads %llu %llu %llu %llu), worst %u (thread %u, "
                  "cycle %llu), %llu over %u\n",
                  name, class_names[index], static_cast<unsigned long long>(measure.count), unit,
                  static_cast<unsigned long long>(measure.threads[0]),
                  static_cast<unsigned long long>(measure.threads[1]),
                  static_cast<unsigned long long>(measure.threads[2]),
                  static_cast<unsigned long long>(measure.threads[3]), measure.worst, measure.worst_thread,
                  static_cast<unsigned long long>(measure.worst_cycle), static_cast<unsigned long long>(measure.over),
                  limit);
      if (!judged) {
        continue;
      }
      char label[80];
      std::snprintf(label, sizeof(label), "%s, %s restarts pending", name, class_names[index]);
      if (index > 0 && measure.count == 0) {
        std::printf("target: %s: none measured in this class (required at most %u)\n", label, limit);
        continue;
      }
      report(label, measure.count > 0, measure.worst <= limit,
             "worst %u cycles, mean %.2f, over %llu %s with target hitting (required at most %u)", measure.worst,
             measure.count ? double(measure.sum) / double(measure.count) : 0.0,
             static_cast<unsigned long long>(measure.count), unit, limit);
    }
  };
  show("redirect latency", "redirects", latency, latency_base, test_.options.count("max_latency") > 0);
  show("predecode redirect cost", "jumps", cost, cost_base, test_.options.count("max_pd_cost") > 0);
  check_minimum(checker_, test_, "min_crowded_redirects", latency[1].count + latency[2].count,
                "redirects measured with three or four restarts pending");

  // Throughput and predictor use over the reference model's window
  if (test_.options.count("min_ipc")) {
    double limit = test_.number("min_ipc", 6.0);
    report("throughput", figures.window_cycles > 0, figures.throughput >= limit,
           "%.2f slots per cycle over cycles %llu to %llu (required at least %.1f)", figures.throughput,
           static_cast<unsigned long long>(figures.window_start), static_cast<unsigned long long>(figures.window_end),
           limit);
  }
  if (test_.options.count("min_pred_use")) {
    double limit = test_.number("min_pred_use", 95.0);
    double use = 100.0 * figures.predictor_use;
    report("predictor use", figures.eligible3_cycles > 0, use >= limit,
           "%.1f%% of %llu window cycles with three or more threads eligible (required at least %.0f%%)", use,
           static_cast<unsigned long long>(figures.eligible3_cycles), limit);
  }
  check_minimum(checker_, test_, "min_pred_cycles", figures.eligible3_cycles,
                "window cycles with three or more threads eligible");

  // The wait bound holds in every test; a test that names it reports it as its target
  unsigned wait_limit = static_cast<unsigned>(test_.number("max_fetch_wait", 16));
  unsigned wait = 0;
  unsigned waiter = 0;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (figures.fetch_wait_max[thread] > wait) {
      wait = figures.fetch_wait_max[thread];
      waiter = thread;
    }
  }
  if (test_.options.count("max_fetch_wait")) {
    report("fetch wait bound", true, wait <= wait_limit, "%u cycles (thread %u, required at most %u)", wait, waiter,
           wait_limit);
  } else {
    checker_.check(wait <= wait_limit, "fetch wait of %u cycles (thread %u) over the bound of %u", wait, waiter,
                   wait_limit);
  }
}

void Harness::print_summary() {
  std::printf("summary of %s after %llu cycles\n", test_.name.c_str(), static_cast<unsigned long long>(cycle_));
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (!programs_[thread]) {
      continue;
    }
    const BackendStats& stats = backend_->stats(thread);
    std::printf("  t%u %-18s %zu/%zu instructions, %llu off-path slots (%llu checked), %llu retired, "
                "%llu L2 error retries, redirects:",
                thread, programs_[thread]->name.c_str(), backend_->position(thread), backend_->length(thread),
                static_cast<unsigned long long>(stats.wrong_slots), static_cast<unsigned long long>(stats.wrong_checked),
                static_cast<unsigned long long>(stats.retirements),
                static_cast<unsigned long long>(stats.injected_faults));
    for (unsigned cause = 0; cause < stats.redirects.size(); ++cause) {
      if (stats.redirects[cause]) {
        std::printf(" %s %llu", cause_name(cause), static_cast<unsigned long long>(stats.redirects[cause]));
      }
    }
    std::printf("\n");
    checker_.check(backend_->done(thread), "thread %u did not finish its program", thread);
  }
  const MonitorStats& monitor = monitor_->stats();
  const AxiL2Stats& l2 = l2_->stats();
  const std::array<uint64_t, 3>& writes = regs_->writes();
  std::printf("  L2 %llu bursts (%llu error beats, %u outstanding at most), %llu walks (%llu faults)\n",
              static_cast<unsigned long long>(l2.bursts), static_cast<unsigned long long>(l2.errors),
              l2.max_outstanding, static_cast<unsigned long long>(tlb_->walks()),
              static_cast<unsigned long long>(tlb_->faults()));
  std::printf("  %llu register accesses, writes: CTRL %llu, THREAD_ENABLE %llu, AGING_LIMIT %llu\n",
              static_cast<unsigned long long>(regs_->accesses()), static_cast<unsigned long long>(writes[0]),
              static_cast<unsigned long long>(writes[1]), static_cast<unsigned long long>(writes[2]));
  std::printf("  %llu predictions, %llu training slots, %llu back-end and %llu predecode squashes\n",
              static_cast<unsigned long long>(monitor.predictions), static_cast<unsigned long long>(monitor.trainings),
              static_cast<unsigned long long>(monitor.backend_squashes),
              static_cast<unsigned long long>(monitor.predecode_squashes));
  std::printf("  %llu thread stops, %llu of them while a window of the thread was in F1\n",
              static_cast<unsigned long long>(monitor.stops), static_cast<unsigned long long>(monitor.fetching_stops));
  std::printf("  injected: %llu cuts, %llu at a training write; met: %llu squashes of a prediction in P3 with a "
              "training write to its row (%llu in the same cycle), %llu fence.i with a stale fill on the bus, "
              "%llu predictions of %u parcels, %llu restart predictions ending inside their first window "
              "(%llu with the speculative window's line not requested since fence.i)\n",
              static_cast<unsigned long long>(cuts_), static_cast<unsigned long long>(hazard_injections_),
              static_cast<unsigned long long>(hazard_squashes_), static_cast<unsigned long long>(hazard_same_cycle_),
              static_cast<unsigned long long>(fence_fills_), static_cast<unsigned long long>(longest_streams_),
              kMaxStreamParcels, static_cast<unsigned long long>(early_ends_),
              static_cast<unsigned long long>(early_ends_uncached_));
  std::printf("  met: %llu 32-bit instructions on the last parcel of an entry predicted at %u parcels, moved to the "
              "next entry\n",
              static_cast<unsigned long long>(limit_closes_), kMaxStreamParcels);
  std::printf("  injected: %llu cuts of a thread whose waiting restart held the predictor slot; met: %llu such "
              "restarts cancelled by their thread's redirect on the port and %llu squashed, %llu predecode squashes "
              "of a thread whose restart waited for the slot, %llu restart fall-through ends where the slots taken "
              "before the length ended\n",
              static_cast<unsigned long long>(picked_cuts_), static_cast<unsigned long long>(picked_cancelled_),
              static_cast<unsigned long long>(picked_squashed_), static_cast<unsigned long long>(predecode_on_waiting_),
              static_cast<unsigned long long>(fall_ends_delivered_));

  if (test_.flag("cut_urgent", false)) {
    std::printf("  injected: %llu cuts into the bank of a thread that has waited the urgent wait\n",
                static_cast<unsigned long long>(urgent_cuts_));
  }

  vm_cover_->report(checker_);
  if (backend_->pattern_set()) {
    backend_->report_pattern(cycle_);
  }
  if (bounds_) {
    bounds_->report(cycle_);
  }
  if (stalls_) {
    stalls_->report(cycle_);
  }

  // Corner cases the test is there to reach
  if (test_.options.count("restart_threads")) {
    std::printf("  injected: %llu starts of a running thread, %llu stops of a running thread with a start\n",
                static_cast<unsigned long long>(restarts_sent_[0]), static_cast<unsigned long long>(restarts_sent_[1]));
  }
  if (test_.options.count("starve_by")) {
    std::printf("  injected: %llu starvations of thread %u, %llu ended by a restart held off the squash bus\n",
                static_cast<unsigned long long>(attacks_), static_cast<unsigned>(test_.number("starve_thread", 0)),
                static_cast<unsigned long long>(held_restarts_));
  }
  if (test_.options.count("min_restarts")) {
    uint64_t need = static_cast<uint64_t>(test_.number("min_restarts", 1));
    checker_.check(restarts_sent_[0] >= need && restarts_sent_[1] >= need,
                   "%llu starts and %llu stops with a start of running threads, expected at least %llu of each",
                   static_cast<unsigned long long>(restarts_sent_[0]),
                   static_cast<unsigned long long>(restarts_sent_[1]), static_cast<unsigned long long>(need));
  }
  check_minimum(checker_, test_, "min_fetching_stops", monitor.fetching_stops,
                "thread stops while a window of the thread was in F1");
  check_minimum(checker_, test_, "min_hazard_redirects", hazard_squashes_,
                "squashes met a training write to the row of a prediction in P3");
  check_minimum(checker_, test_, "min_fence_fills", fence_fills_, "fence.i redirects met a stale fill");
  check_minimum(checker_, test_, "min_longest_streams", longest_streams_,
                "predictions of " + std::to_string(kMaxStreamParcels) + " parcels");
  check_minimum(checker_, test_, "min_early_ends", early_ends_uncached_,
                "restart predictions ended inside their first window with the speculative window's line not requested");

  check_minimum(checker_, test_, "min_limit_closes", limit_closes_,
                "32-bit instructions on the last parcel of a full-length entry");

  // Restarts that the slot chosen one cycle ahead picked and a squash or redirect killed, and the empty slots they
  // left with threads eligible
  check_minimum(checker_, test_, "min_picked_kills", ref_->figures().coverage.killed_picked_restarts,
                "picked restarts killed in their slot's cycle");
  check_minimum(checker_, test_, "min_empty_slots", ref_->figures().coverage.empty_slots_after_kill,
                "empty predictor slots with threads eligible");

  check_minimum(checker_, test_, "min_full_queue_restarts", ref_->figures().coverage.full_queue_restarts,
                "restarts held by a full queue");

  // Slot flags, fetch room and their corner cases
  if (!options_.ports_only) {
    review_->report();
  }

  // Only the ports can be seen in a gate netlist, so the reference model and
  // the targets it measures are left out
  if (options_.ports_only) {
    std::printf("ports only: reference model, internal monitor and targets not run\n");
    return;
  }
  std::printf("reference model\n%s", ref_->summary().c_str());
  checker_.check(ref_->error_count() == ref_errors_shown_, "reference model: %llu more errors not shown",
                 static_cast<unsigned long long>(ref_->error_count() - ref_errors_shown_));

  // Policy picks that the test is there to reach
  const mnu_ref::PolicyCoverage policy = ref_->figures().policy;
  if (test_.options.count("min_policy_picks")) {
    uint64_t need = static_cast<uint64_t>(test_.number("min_policy_picks", 1));
    for (unsigned index = 0; index < 4; ++index) {
      checker_.check(policy.pred_decided[index] >= need,
                     "%llu predictor picks decided by prediction policy %u, expected at least %llu",
                     static_cast<unsigned long long>(policy.pred_decided[index]), index,
                     static_cast<unsigned long long>(need));
    }
    for (unsigned index = 0; index < 2; ++index) {
      checker_.check(policy.fetch_decided[index] >= need,
                     "%llu fetch picks decided by fetch policy %u, expected at least %llu",
                     static_cast<unsigned long long>(policy.fetch_decided[index]), index,
                     static_cast<unsigned long long>(need));
    }
    checker_.check(policy.aged_overrides >= need, "%llu aged or urgent fetch picks over the rest, expected at least %llu",
                   static_cast<unsigned long long>(policy.aged_overrides), static_cast<unsigned long long>(need));
  }
  check_minimum(checker_, test_, "min_urgent_picks", policy.urgent_fetch_picks,
                "checked fetch picks of an urgent thread");
  check_minimum(checker_, test_, "min_urgent_over_restarts", policy.urgent_over_restarts,
                "checked urgent fetch picks with a restart candidate passed over");
  check_minimum(checker_, test_, "min_backend_over_urgent", policy.backend_over_urgent,
                "back-end bus restarts granted over an urgent pick");
  check_minimum(checker_, test_, "min_insistent_picks", policy.insistent_picks, "insistent fetch picks granted");
  check_minimum(checker_, test_, "min_policy_switches", policy.bracketed_writes,
                "CTRL and AGING_LIMIT writes with checked picks on both sides");
  report_targets();
}

bool parse_options(int argc, char** argv, Options& options) {
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    auto value = [&](const char* name) -> const char* {
      if (index + 1 >= argc) {
        std::fprintf(stderr, "%s needs a value\n", name);
        std::exit(2);
      }
      return argv[++index];
    };
    if (argument == "--list") {
      options.list = value("--list");
    } else if (argument == "--test") {
      options.test = value("--test");
    } else if (argument == "--programs") {
      options.programs_dir = value("--programs");
    } else if (argument == "--seed") {
      options.seed = std::strtoull(value("--seed"), nullptr, 0);
      options.seed_given = true;
    } else if (argument == "--ports-only") {
      options.ports_only = true;
    } else if (argument == "--verbose") {
      options.verbose = true;
    } else if (argument == "--trace") {
      std::string range = value("--trace");
      size_t colon = range.find(':');
      options.trace_from = std::strtoull(range.c_str(), nullptr, 0);
      options.trace_cycles = colon == std::string::npos ? 20 : std::strtoull(range.c_str() + colon + 1, nullptr, 0);
    } else if (argument.compare(0, 2, "+v") == 0 || argument.compare(0, 2, "+V") == 0) {
      // Verilator's own plusargs
    } else {
      std::fprintf(stderr, "unknown argument %s\n", argument.c_str());
      return false;
    }
  }
  return !options.test.empty();
}

}  // namespace

}  // namespace tb

int main(int argc, char** argv) {
  tb::Options options;
  if (!tb::parse_options(argc, argv, options)) {
    std::fprintf(stderr, "usage: %s --test NAME [--list FILE] [--programs DIR] [--seed N] [--trace CYCLE[:COUNT]] [--ports-only]\n",
                 argv[0]);
    return 2;
  }
  std::vector<tb::TestCase> tests;
  std::string error;
  if (!tb::read_test_list(options.list, tests, error)) {
    std::fprintf(stderr, "%s\n", error.c_str());
    return 2;
  }
  auto found = std::find_if(tests.begin(), tests.end(),
                            [&](const tb::TestCase& test) { return test.name == options.test; });
  if (found == tests.end()) {
    std::fprintf(stderr, "no test %s in %s\n", options.test.c_str(), options.list.c_str());
    return 2;
  }
  tb::Harness harness(*found, options);
  if (!harness.load(error)) {
    std::printf("ERROR: %s\n0 passed, 1 failed\n", error.c_str());
    return 1;
  }
  return harness.run();
}
