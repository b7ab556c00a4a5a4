// Top-level testbench harness

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "axi_l2.h"
#include "backend.h"
#include "checker.h"
#include "l2_tlb.h"
#include "memory.h"
#include "monitor.h"
#include "program.h"
#include "reg_driver.h"
#include "test_list.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr uint64_t kProgressInterval = 20000;
constexpr uint64_t kStallLimit = 20000;
constexpr uint64_t kDrainCycles = 300;
constexpr uint64_t kRunningSettle = 4;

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
  void observe_reset();
  void restart_models();
  void print_progress();
  void print_summary();
  int running_bit(unsigned thread) const;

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
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  Random random_;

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

  // Throughput window: every thread warmed up, none finished
  bool window_open_ = false;
  bool window_closed_ = false;
  uint64_t window_start_ = 0;
  uint64_t window_end_ = 0;
  uint64_t window_slots_ = 0;
  uint64_t window_correct_ = 0;
  uint64_t total_slots_ = 0;
};

Harness::Harness(const TestCase& test, const Options& options)
    : test_(test), options_(options), seed_(options.seed_given ? options.seed : test.seed), random_(seed_) {}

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
  AxiL2Config l2_config;
  l2_config.error_percent = static_cast<unsigned>(test_.number("axi_error", 0));
  l2_config.latency_max = static_cast<unsigned>(test_.number("axi_latency_max", 40));
  l2_config.gap_percent = static_cast<unsigned>(test_.number("axi_gap", 25));
  l2_config.interleave = test_.flag("interleave", true);
  L2TlbConfig tlb_config;
  tlb_config.latency_max = static_cast<unsigned>(test_.number("walk_latency_max", 30));
  RegDriverConfig reg_config;
  reg_config.writes = test_.flag("regs", true);
  reset_at_ = static_cast<uint64_t>(test_.number("reset_at", 0));

  // Each model draws from its own stream, so a change in one leaves the others alone
  backend_ = std::make_unique<Backend>(checker_, seed_ * 7919 + 1, memory_, backend_config);
  l2_ = std::make_unique<AxiL2>(checker_, seed_ * 7919 + 2, memory_, l2_config);
  tlb_ = std::make_unique<L2Tlb>(checker_, seed_ * 7919 + 3, memory_, tlb_config);
  regs_ = std::make_unique<RegDriver>(checker_, seed_ * 7919 + 4, reg_config);
  monitor_ = std::make_unique<Monitor>(checker_);
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    backend_->assign(thread, programs_[thread].get());
  }
  backend_->set_error_query([this](uint64_t address) { return l2_->errored(address); });
  regs_->set_running_query([this](unsigned thread) { return running_bit(thread); });

  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed_ & 0x7FFFFFFF));
  context_->fatalOnError(false);
  top_ = std::make_unique<Vtb_top>(context_.get(), "tb_top");
  return true;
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
    }
  }
  backend_->reset(cycle_);
  l2_->reset();
  tlb_->reset();
  regs_->reset();
  monitor_->reset();
  window_open_ = false;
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

int Harness::run() {
  std::printf("test %s: seed %llu\n", test_.name.c_str(), static_cast<unsigned long long>(seed_));
  uint64_t max_cycles = static_cast<uint64_t>(test_.number("max_cycles", 400000));
  reset_end_ = random_.range(3, 20);
  restart_models();
  bool mid_reset_done = reset_at_ == 0;
  uint64_t finished_at = 0;
  uint64_t warmup = 2000;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (programs_[thread]) {
      warmup = std::min<uint64_t>(warmup, backend_->length(thread) / 4);
    }
  }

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
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      const Redirect& sent = backend_drive_.redirect;
      if (sent.valid && sent.thread == thread &&
          (sent.cause == CAUSE_THREAD_START || sent.cause == CAUSE_THREAD_STOP)) {
        start_stop_cycle_[thread] = cycle_;
      }
    }
    drive_inputs();
    top_->rst_ni = in_reset_ ? 0 : 1;
    top_->clk_i = 0;
    top_->eval();
    read_outputs();

    if (in_reset_) {
      if (cycle_ > 0) {
        observe_reset();
      }
    } else {
      backend_->observe(cycle_, slots_, kLanes);
      l2_->observe(cycle_, ar_, rready_);
      tlb_->observe(cycle_, ptw_request_);
      regs_->observe(cycle_, false, top_->reg_ready_o, top_->reg_rvalid_o, top_->reg_rdata_o);
      monitor_->observe(cycle_, observation_, backend_->sent(), regs_->enables(), regs_->enables_changed());

      // Throughput over the steady state
      unsigned transferred = 0;
      for (const Slot& slot : slots_) {
        transferred += slot.valid && ((backend_drive_.ready >> slot.thread) & 1);
      }
      total_slots_ += transferred;
      bool all_warm = true;
      bool any_done = false;
      for (unsigned thread = 0; thread < kThreads; ++thread) {
        if (programs_[thread]) {
          all_warm = all_warm && backend_->position(thread) >= warmup;
          any_done = any_done || backend_->position(thread) >= backend_->length(thread);
        }
      }
      if (!window_open_ && !window_closed_ && all_warm && !any_done) {
        window_open_ = true;
        window_start_ = cycle_;
      }
      if (window_open_ && any_done) {
        window_open_ = false;
        window_closed_ = true;
        window_end_ = cycle_;
      }
      if (window_open_) {
        window_slots_ += transferred;
      }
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
  if (window_open_) {
    window_end_ = cycle_;
  }
  if (context_->gotFinish()) {
    checker_.fail("the design stopped the simulation (an assertion, $stop or $fatal)");
  }
  top_->final();
  print_summary();
  std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(checker_.passed()),
              static_cast<unsigned long long>(checker_.failed()));
  return checker_.failed() == 0 ? 0 : 1;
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
    checker_.check(backend_->stopped(thread), "thread %u did not finish its program", thread);
  }
  const MonitorStats& monitor = monitor_->stats();
  const AxiL2Stats& l2 = l2_->stats();
  std::printf("  L2 %llu bursts (%llu error beats, %u outstanding at most), %llu walks (%llu faults), "
              "%llu register accesses\n",
              static_cast<unsigned long long>(l2.bursts), static_cast<unsigned long long>(l2.errors),
              l2.max_outstanding, static_cast<unsigned long long>(tlb_->walks()),
              static_cast<unsigned long long>(tlb_->faults()), static_cast<unsigned long long>(regs_->accesses()));
  std::printf("  %llu predictions, %llu training slots, %llu back-end and %llu predecode squashes\n",
              static_cast<unsigned long long>(monitor.predictions), static_cast<unsigned long long>(monitor.trainings),
              static_cast<unsigned long long>(monitor.backend_squashes),
              static_cast<unsigned long long>(monitor.predecode_squashes));

  // Stated targets, checked when the test names them
  unsigned max_wait = 0;
  for (unsigned wait : monitor.max_fetch_wait) {
    max_wait = std::max(max_wait, wait);
  }
  double busy_rate = monitor.busy_cycles
                         ? 100.0 * static_cast<double>(monitor.busy_predictions) / static_cast<double>(monitor.busy_cycles)
                         : 100.0;
  std::printf("  predictor started in %.1f%% of %llu cycles with three or more threads eligible\n", busy_rate,
              static_cast<unsigned long long>(monitor.busy_cycles));
  std::printf("  longest fetch wait %u cycles\n", max_wait);
  if (test_.options.count("max_fetch_wait")) {
    unsigned limit = static_cast<unsigned>(test_.number("max_fetch_wait", 16));
    checker_.check(max_wait <= limit, "fetch wait of %u cycles over the limit of %u", max_wait, limit);
  }
  uint64_t window = window_end_ > window_start_ ? window_end_ - window_start_ : 0;
  double ipc = window ? static_cast<double>(window_slots_) / static_cast<double>(window) : 0.0;
  std::printf("  %.2f slots per cycle over %llu steady-state cycles\n", ipc, static_cast<unsigned long long>(window));
  if (test_.options.count("min_ipc")) {
    double limit = test_.number("min_ipc", 6.0);
    checker_.check(window > 0 && ipc >= limit, "throughput %.2f below %.2f slots per cycle", ipc, limit);
  }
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
    } else if (argument == "--verbose") {
      options.verbose = true;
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
    std::fprintf(stderr, "usage: %s --test NAME [--list FILE] [--programs DIR] [--seed N]\n", argv[0]);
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
