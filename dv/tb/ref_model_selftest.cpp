// Reference model self-test

#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ref_model.h"

using namespace mnu_ref;

namespace {

using Edit = std::function<void(CycleObs&)>;

// Independent copy of the history fold
unsigned fold(unsigned history, uint64_t start) { return ((history << 2) ^ unsigned(start >> 1)) & 0xFFFFFu; }

RasPointer slot_ptr(unsigned index) { return RasPointer{false, index}; }
RasPointer node_ptr(unsigned index) { return RasPointer{true, index}; }

struct Script {
  std::map<uint64_t, std::vector<Edit>> edits;
  Script& at(uint64_t cycle, Edit edit) {
    edits[cycle].push_back(std::move(edit));
    return *this;
  }
};

Options quiet() {
  Options options;
  options.max_messages = 50;
  return options;
}

RefModel run(const Script& script, uint64_t cycles, const Options& options = quiet()) {
  RefModel model(options);
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    CycleObs obs;
    obs.cycle = cycle;
    auto found = script.edits.find(cycle);
    if (found != script.edits.end()) {
      for (const Edit& edit : found->second) {
        edit(obs);
      }
    }
    model.step(obs);
  }
  model.finish();
  return model;
}

// ---------------------------------------------------------------------------
// Edits of one cycle

Edit redirect(unsigned thread, unsigned cause, unsigned index, uint64_t target, unsigned end = END_FALL,
              unsigned length = 0) {
  return [=](CycleObs& obs) { obs.redirect = RedirectObs{true, thread, index, target, cause, end, length}; };
}

Edit squash(unsigned thread, bool backend, unsigned index, unsigned length, unsigned end, uint64_t target,
            bool flush = false, bool stop = false) {
  return [=](CycleObs& obs) {
    obs.squash[thread] = SquashObs{true, backend, flush, stop, index, length, end, target};
  };
}

Edit restore(unsigned thread, unsigned history, RasPointer top) {
  return [=](CycleObs& obs) { obs.restore[thread] = RestoreObs{history, top}; };
}

Edit request(unsigned thread, unsigned index, uint64_t start, unsigned history, bool restart = false) {
  return [=](CycleObs& obs) {
    obs.pred_req = PredRequestObs{SLOT_PREDICT, restart, thread, index, start, history};
    if (!restart) {
      obs.pred_eligible |= 1u << thread;
    }
  };
}

Edit result(unsigned thread, unsigned index, uint64_t start, unsigned history, unsigned length, uint64_t target,
            unsigned end, RasPointer top, bool restart = false, int provider = kProviderUnknown) {
  return [=](CycleObs& obs) {
    obs.pred_result = PredResultObs{true, restart, thread, index, start, history, length, target, end, provider};
    obs.live_top[thread] = top;
  };
}

Edit slot(unsigned thread, unsigned index, uint64_t pc) {
  return [=](CycleObs& obs) {
    for (SlotObs& lane : obs.slot) {
      if (!lane.valid) {
        lane = SlotObs{true, pc, thread, index, false, false, 0};
        break;
      }
    }
    obs.be_ready |= 1u << thread;
  };
}

Edit retire(unsigned thread, unsigned index, unsigned length, uint64_t target, unsigned end) {
  return [=](CycleObs& obs) { obs.retire = RetireObs{true, thread, index, length, target, end}; };
}

Edit eligible(unsigned mask) {
  return [=](CycleObs& obs) { obs.pred_eligible = mask; };
}

Edit enable(int mask) {
  return [=](CycleObs& obs) { obs.thread_enable = mask; };
}

Edit train(bool forced) {
  return [=](CycleObs& obs) {
    obs.pred_req = PredRequestObs();
    obs.pred_req.kind = SLOT_TRAIN_READ;
    obs.pred_req.train_forced = forced;
  };
}

Edit no_result() {
  return [](CycleObs& obs) { obs.pred_result = PredResultObs(); };
}

Edit no_request() {
  return [](CycleObs& obs) { obs.pred_req = PredRequestObs(); };
}

Edit reset() {
  return [](CycleObs& obs) { obs.in_reset = true; };
}

Edit fetchable(unsigned mask) {
  return [=](CycleObs& obs) { obs.fetchable = mask; };
}

Edit fetch(unsigned port, unsigned thread, unsigned index, uint64_t window) {
  return [=](CycleObs& obs) { obs.fetch_req[port] = FetchRequestObs{true, thread, index, window, false, false}; };
}

// Thread start: redirect in cycle c, squash and restart P1 in c+1
void start(Script& script, uint64_t cycle, unsigned thread, uint64_t target, unsigned base = 0) {
  script.at(cycle, redirect(thread, CAUSE_THREAD_START, 0, target));
  script.at(cycle + 1, squash(thread, true, 0, 0, END_FALL, target, true, false));
  script.at(cycle + 1, restore(thread, 0, slot_ptr(base)));
  script.at(cycle + 1, request(thread, 0, target, 0, true));
}

// Thread 0: a jump, a call, the callee's return and a fall-through
Script basic() {
  Script script;
  const unsigned h1 = fold(0, 0x1000);
  const unsigned h2 = fold(h1, 0x2000);
  const unsigned h3 = fold(h2, 0x3000);
  start(script, 1, 0, 0x1000);
  script.at(4, result(0, 0, 0x1000, 0, 8, 0x2000, END_JUMP, slot_ptr(0), true));
  script.at(5, request(0, 1, 0x2000, h1));
  script.at(6, slot(0, 0, 0x1000));
  script.at(7, result(0, 1, 0x2000, h1, 4, 0x3000, END_CALL, slot_ptr(0)));
  script.at(8, request(0, 2, 0x3000, h2));
  script.at(9, slot(0, 0, 0x1004));
  script.at(9, slot(0, 1, 0x2000));
  script.at(10, result(0, 2, 0x3000, h2, 6, 0x2008, END_RET, node_ptr(1)));
  script.at(11, request(0, 3, 0x2008, h3));
  script.at(12, slot(0, 2, 0x3000));
  script.at(13, result(0, 3, 0x2008, h3, 16, 0x2028, END_FALL, slot_ptr(0)));
  return script;
}

// Basic, then a back-end mispredict of the return in entry 2
Script mispredict() {
  Script script = basic();
  const unsigned h3 = fold(fold(fold(0, 0x1000), 0x2000), 0x3000);
  script.at(14, redirect(0, CAUSE_MISPREDICT, 2, 0x2010, END_RET, 6));
  script.at(15, squash(0, true, 2, 6, END_RET, 0x2010));
  script.at(15, restore(0, h3, slot_ptr(0)));
  script.at(15, request(0, 3, 0x2010, h3, true));
  script.at(17, result(0, 3, 0x2010, h3, 4, 0x2018, END_FALL, slot_ptr(0), true));
  script.at(19, slot(0, 3, 0x2010));
  return script;
}

// Call in entry 0 that retires while its callee is still predicted
Script retire_call(uint64_t retire_cycle) {
  Script script;
  const unsigned h1 = fold(0, 0x1000);
  const unsigned h2 = fold(h1, 0x4000);
  start(script, 1, 0, 0x1000);
  script.at(4, result(0, 0, 0x1000, 0, 4, 0x4000, END_CALL, slot_ptr(0), true));
  script.at(5, request(0, 1, 0x4000, h1));
  script.at(6, slot(0, 0, 0x1000));
  script.at(7, result(0, 1, 0x4000, h1, 32, 0x4040, END_FALL, node_ptr(0)));
  script.at(8, request(0, 2, 0x4040, h2));
  script.at(9, slot(0, 1, 0x4000));
  script.at(retire_cycle, retire(0, 0, 4, 0x4000, END_CALL));
  return script;
}

// Moved start after a fall-through end inside an instruction, then an unpredicted call
Script moved_call(uint64_t return_target) {
  Script script;
  const unsigned h1 = fold(0, 0x1000);
  const unsigned h2 = fold(h1, 0x103e);
  start(script, 1, 0, 0x1000);
  script.at(4, result(0, 0, 0x1000, 0, 31, 0x103e, END_FALL, slot_ptr(0), true));
  script.at(5, request(0, 1, 0x103e, h1));
  script.at(6, slot(0, 0, 0x1000));
  script.at(7, result(0, 1, 0x103e, h1, 33, 0x1080, END_FALL, slot_ptr(0)));
  script.at(8, slot(0, 1, 0x1040));
  script.at(9, slot(0, 1, 0x1050));
  script.at(9, squash(0, false, 1, 10, END_CALL, 0x5000));
  script.at(9, restore(0, h2, node_ptr(1)));
  script.at(9, request(0, 2, 0x5000, h2, true));
  script.at(11, result(0, 2, 0x5000, h2, 2, return_target, END_RET, node_ptr(1), true));
  script.at(12, slot(0, 2, 0x5000));
  return script;
}

// Back-end redirect and retirement of one call entry in one cycle
Script same_cycle_call(RasPointer restored) {
  Script script;
  const unsigned h1 = fold(0, 0x1000);
  start(script, 1, 0, 0x1000);
  script.at(4, result(0, 0, 0x1000, 0, 4, 0x7000, END_JUMP, slot_ptr(0), true));
  script.at(5, request(0, 1, 0x7000, h1));
  script.at(6, slot(0, 0, 0x1000));
  script.at(7, result(0, 1, 0x7000, h1, 8, 0x7010, END_FALL, slot_ptr(0)));
  script.at(8, redirect(0, CAUSE_MISPREDICT, 0, 0x6000, END_CALL, 4));
  script.at(8, retire(0, 0, 4, 0x6000, END_CALL));
  script.at(9, squash(0, true, 0, 4, END_CALL, 0x6000));
  script.at(9, restore(0, h1, restored));
  script.at(9, request(0, 1, 0x6000, h1, true));
  script.at(11, result(0, 1, 0x6000, h1, 2, 0x1008, END_RET, slot_ptr(1), true));
  script.at(13, slot(0, 1, 0x6000));
  return script;
}

// Sixteen live entries, then a redirect on the youngest, whose restart waits for entry 0
Script full_queue_squash(unsigned& restored) {
  Script script;
  start(script, 1, 0, 0x1000);
  unsigned history = 0;
  for (unsigned index = 0; index < 16; ++index) {
    const uint64_t begin = 0x1000 + 0x100ull * index;
    const uint64_t p1 = 2 + 3ull * index;
    if (index > 0) {
      script.at(p1, request(0, index, begin, history));
    }
    script.at(p1 + 2, result(0, index, begin, history, 2, begin + 0x100, END_JUMP, slot_ptr(0), index == 0));
    history = fold(history, begin);
  }
  const uint64_t youngest = 0x1000 + 0x100ull * 15;
  unsigned h15 = 0;
  for (unsigned index = 0; index < 15; ++index) {
    h15 = fold(h15, 0x1000 + 0x100ull * index);
  }
  restored = fold(h15, youngest);
  script.at(50, redirect(0, CAUSE_MISPREDICT, 15, 0x9000, END_JUMP, 2));
  script.at(51, squash(0, true, 15, 2, END_JUMP, 0x9000));
  script.at(51, restore(0, restored, slot_ptr(0)));
  return script;
}

// The retirement of entry 0 frees it for the waiting restart
Script full_queue(uint64_t restart_cycle) {
  unsigned restored = 0;
  Script script = full_queue_squash(restored);
  script.at(53, retire(0, 0, 2, 0x1100, END_JUMP));
  script.at(restart_cycle, request(0, 0, 0x9000, restored, true));
  script.at(restart_cycle + 2, result(0, 0, 0x9000, restored, 4, 0x9008, END_FALL, slot_ptr(0), true));
  return script;
}

// A back-end redirect of entry 0 while the restart waits, and the retirement of entry 0 in the
// squash cycle, which also opens entry 0 for the waiting restart. The squash names the retired
// entry, so the thread goes on from entry 1.
Script full_queue_oldest_redirect(bool restore_retired) {
  unsigned waiting = 0;
  Script script = full_queue_squash(waiting);
  const unsigned retired = fold(0, 0x1000);
  const unsigned restored = restore_retired ? retired : fold(waiting, 0x9000);
  script.at(52, redirect(0, CAUSE_MISPREDICT, 0, 0x7000, END_JUMP, 2));
  script.at(53, retire(0, 0, 2, 0x7000, END_JUMP));
  script.at(53, squash(0, true, 0, 2, END_JUMP, 0x7000));
  script.at(53, restore(0, restored, slot_ptr(0)));
  script.at(53, request(0, 1, 0x7000, restored, true));
  script.at(55, result(0, 1, 0x7000, restored, 4, 0x7008, END_FALL, slot_ptr(0), true));
  return script;
}

enum class Kill { Predecode, Restart, Stop };

// Threads 1 to 3 run one entry each. In cycle 11 predecode squashes of threads 1 and 2 meet a
// back-end redirect of thread 1 on the port, which cancels thread 1's predecode restart.
Script cancelled_restart() {
  Script script;
  const unsigned h1 = fold(0, 0x8000);
  const unsigned h2 = fold(0, 0xa000);
  start(script, 1, 1, 0x8000);
  start(script, 2, 3, 0xc000);
  start(script, 3, 2, 0xa000);
  script.at(4, result(1, 0, 0x8000, 0, 4, 0x8008, END_FALL, slot_ptr(0), true));
  script.at(5, result(3, 0, 0xc000, 0, 4, 0xc008, END_FALL, slot_ptr(0), true));
  script.at(6, result(2, 0, 0xa000, 0, 4, 0xa008, END_FALL, slot_ptr(0), true));
  script.at(7, slot(1, 0, 0x8000));
  script.at(8, slot(3, 0, 0xc000));
  script.at(9, slot(2, 0, 0xa000));

  script.at(11, squash(1, false, 0, 2, END_JUMP, 0x9000));
  script.at(11, restore(1, h1, slot_ptr(0)));
  script.at(11, squash(2, false, 0, 2, END_JUMP, 0xb000));
  script.at(11, restore(2, h2, slot_ptr(0)));
  script.at(11, redirect(1, CAUSE_MISPREDICT, 0, 0x9800, END_JUMP, 2));
  script.at(11, request(2, 1, 0xb000, h2, true));
  script.at(12, squash(1, true, 0, 2, END_JUMP, 0x9800));
  script.at(12, restore(1, h1, slot_ptr(0)));
  script.at(12, request(1, 1, 0x9800, h1, true));
  script.at(13, result(2, 1, 0xb000, h2, 4, 0xb008, END_FALL, slot_ptr(0), true));
  script.at(14, result(1, 1, 0x9800, h1, 4, 0x9808, END_FALL, slot_ptr(0), true));
  return script;
}

// Threads 1 to 3 run one entry each. Thread 0 starts in cycle 10. In cycle 11 a back-end restart of
// thread 2 takes P1 ahead of a predecode restart of thread 1. Thread 0 starts again in cycle 12 with
// one of thread 3 behind it (queued), and its restart is squashed in cycle 13. A back-end redirect
// is seen by the pick, a predecode squash is not.
Script passed_over(bool queued, Kill kill) {
  Script script;
  const unsigned h1 = fold(0, 0x8000);
  const unsigned h2 = fold(0, 0xa000);
  const unsigned h3 = fold(0, 0xc000);
  const unsigned h0 = fold(0, 0x2000);
  start(script, 1, 1, 0x8000);
  start(script, 2, 3, 0xc000);
  start(script, 3, 2, 0xa000);
  script.at(4, result(1, 0, 0x8000, 0, 4, 0x8008, END_FALL, slot_ptr(0), true));
  script.at(5, result(3, 0, 0xc000, 0, 4, 0xc008, END_FALL, slot_ptr(0), true));
  script.at(6, result(2, 0, 0xa000, 0, 4, 0xa008, END_FALL, slot_ptr(0), true));
  script.at(7, slot(1, 0, 0x8000));
  script.at(8, slot(3, 0, 0xc000));
  script.at(9, slot(2, 0, 0xa000));

  script.at(9, redirect(0, CAUSE_THREAD_START, 0, 0x1000));
  script.at(10, squash(0, true, 0, 0, END_FALL, 0x1000, true, false));
  script.at(10, restore(0, 0, slot_ptr(0)));
  script.at(10, request(0, 0, 0x1000, 0, true));

  // Make thread 1's restart lose P1 to a back-end restart of thread 2, so PS picks it next
  script.at(10, redirect(2, CAUSE_MISPREDICT, 0, 0xb000, END_JUMP, 2));
  script.at(11, squash(2, true, 0, 2, END_JUMP, 0xb000));
  script.at(11, restore(2, h2, slot_ptr(0)));
  script.at(11, squash(1, false, 0, 2, END_JUMP, 0x9000));
  script.at(11, restore(1, h1, slot_ptr(0)));
  script.at(11, request(2, 1, 0xb000, h2, true));
  script.at(13, result(2, 1, 0xb000, h2, 4, 0xb008, END_FALL, slot_ptr(0), true));

  script.at(11, redirect(0, CAUSE_THREAD_START, 0, 0x2000));
  script.at(12, squash(0, true, 0, 0, END_FALL, 0x2000, true, false));
  script.at(12, restore(0, 0, slot_ptr(0)));
  if (queued) {
    script.at(12, squash(3, false, 0, 2, END_JUMP, 0xd000));
    script.at(12, restore(3, h3, slot_ptr(0)));
  }
  script.at(12, request(1, 1, 0x9000, h1, true));
  script.at(14, result(1, 1, 0x9000, h1, 4, 0x9008, END_FALL, slot_ptr(0), true));

  script.at(13, eligible(queued ? 0x0 : 0x8));
  const Edit thread3 = request(3, 1, 0xd000, h3, true);
  switch (kill) {
    case Kill::Predecode:
      script.at(13, squash(0, false, 0, 2, END_JUMP, 0x3000));
      script.at(13, restore(0, h0, slot_ptr(0)));
      if (queued) {
        script.at(14, thread3);
        script.at(15, request(0, 1, 0x3000, h0, true));
        script.at(16, result(3, 1, 0xd000, h3, 4, 0xd008, END_FALL, slot_ptr(0), true));
        script.at(17, result(0, 1, 0x3000, h0, 4, 0x3008, END_FALL, slot_ptr(0), true));
      } else {
        script.at(13, request(0, 1, 0x3000, h0, true));
        script.at(15, result(0, 1, 0x3000, h0, 4, 0x3008, END_FALL, slot_ptr(0), true));
      }
      break;
    case Kill::Restart:
      script.at(12, redirect(0, CAUSE_THREAD_START, 0, 0x3000));
      script.at(13, squash(0, true, 0, 0, END_FALL, 0x3000, true, false));
      script.at(13, restore(0, 0, slot_ptr(0)));
      if (queued) {
        script.at(13, thread3);
        script.at(14, request(0, 0, 0x3000, 0, true));
        script.at(15, result(3, 1, 0xd000, h3, 4, 0xd008, END_FALL, slot_ptr(0), true));
        script.at(16, result(0, 0, 0x3000, 0, 4, 0x3008, END_FALL, slot_ptr(0), true));
      } else {
        script.at(13, request(0, 0, 0x3000, 0, true));
        script.at(15, result(0, 0, 0x3000, 0, 4, 0x3008, END_FALL, slot_ptr(0), true));
      }
      break;
    case Kill::Stop:
      script.at(12, redirect(0, CAUSE_THREAD_STOP, 0, 0));
      script.at(13, squash(0, true, 0, 0, END_FALL, 0, true, true));
      if (queued) {
        script.at(13, thread3);
        script.at(15, result(3, 1, 0xd000, h3, 4, 0xd008, END_FALL, slot_ptr(0), true));
      } else {
        script.at(13, request(3, 1, 0xc008, h3));
        script.at(15, result(3, 1, 0xc008, h3, 4, 0xc010, END_FALL, slot_ptr(0)));
      }
      break;
  }
  return script;
}

// ---------------------------------------------------------------------------
// Test runner

int passed = 0;
int failed = 0;
bool verbose = false;

void report(bool ok, const char* name, const RefModel& model, const char* detail) {
  if (ok) {
    ++passed;
    std::printf("PASS %s\n", name);
    if (verbose) {
      for (const std::string& line : model.errors()) {
        std::printf("    %s\n", line.c_str());
      }
    }
    return;
  }
  ++failed;
  std::printf("FAIL %s: %s\n", name, detail);
  for (const std::string& line : model.errors()) {
    std::printf("    %s\n", line.c_str());
  }
}

void expect_clean(const char* name, const RefModel& model) {
  report(model.error_count() == 0 && model.checks() > 0, name, model, "expected no error");
}

void expect_error(const char* name, const RefModel& model, const char* text) {
  bool found = false;
  for (const std::string& line : model.errors()) {
    found |= line.find(text) != std::string::npos;
  }
  char detail[160];
  std::snprintf(detail, sizeof(detail), "expected an error containing \"%s\"", text);
  report(found, name, model, detail);
}

void expect_value(const char* name, const RefModel& model, double value, double expected) {
  char detail[160];
  std::snprintf(detail, sizeof(detail), "measured %.4f, expected %.4f", value, expected);
  const double delta = value - expected;
  report(delta < 1e-9 && delta > -1e-9, name, model, detail);
}

// ---------------------------------------------------------------------------
// Selection policies

Edit reg_write(unsigned addr, uint32_t data) {
  return [=](CycleObs& obs) { obs.policy.reg_write = RegWriteObs{true, addr, data}; };
}

Edit icounts(unsigned t0, unsigned t1, unsigned t2, unsigned t3) {
  return [=](CycleObs& obs) { obs.policy.icount = {t0, t1, t2, t3}; };
}

Edit extend(unsigned port, unsigned thread, unsigned index) {
  return [=](CycleObs& obs) { obs.policy.extend[port] = ExtendObs{true, thread, index}; };
}

Edit train_offer(bool forced, bool write) {
  return [=](CycleObs& obs) {
    obs.policy.train_valid = true;
    obs.policy.train_forced = forced;
    obs.policy.train_write = write;
  };
}

Edit train_slot(unsigned kind, bool forced) {
  return [=](CycleObs& obs) {
    obs.pred_req = PredRequestObs();
    obs.pred_req.kind = kind;
    obs.pred_req.train_forced = forced;
  };
}

Options pred_checked() {
  Options options = quiet();
  options.check_pred_policy = true;
  return options;
}

Options fetch_checked() {
  Options options = quiet();
  options.check_fetch_policy = true;
  return options;
}

// Four threads started in cycles 1 to 4 with every enable cleared in cycle 0. Each restart entry is a
// fall-through of its own length, and every later prediction one of 16 parcels.
struct PolicyBench {
  static constexpr uint64_t kCycles = 40;
  Script script;
  std::array<unsigned, kThreads> index{};
  std::array<unsigned, kThreads> history{};
  std::array<uint64_t, kThreads> next{};
  std::array<int, kCycles> in_p1{};
  unsigned enabled_from = kCycles;
  unsigned enabled_until = kCycles;

  explicit PolicyBench(const std::array<unsigned, kThreads>& lengths = {16, 16, 16, 16}) {
    in_p1.fill(-1);
    script.at(0, reg_write(kRegThreadEnable, 0));
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      const uint64_t base = 0x10000 * (thread + 1);
      start(script, 1 + thread, thread, base);
      in_p1[2 + thread] = static_cast<int>(thread);
      script.at(4 + thread, result(thread, 0, base, 0, lengths[thread], base + 2 * lengths[thread], END_FALL,
                                   slot_ptr(0), true));
      index[thread] = 1;
      history[thread] = fold(0, base);
      next[thread] = base + 2 * lengths[thread];
    }
  }

  // Set every enable in this cycle, so PS sees four idle threads
  void enable_all(uint64_t cycle) {
    script.at(cycle, reg_write(kRegThreadEnable, 0xF));
    enabled_from = static_cast<unsigned>(cycle);
  }

  void predict(uint64_t cycle, unsigned thread) {
    script.at(cycle, request(thread, index[thread], next[thread], history[thread]));
    script.at(cycle + 2, result(thread, index[thread], next[thread], history[thread], 16, next[thread] + 32, END_FALL,
                                slot_ptr(0)));
    in_p1[cycle] = static_cast<int>(thread);
    history[thread] = fold(history[thread], next[thread]);
    next[thread] += 32;
    index[thread] = (index[thread] + 1) % kFtqDepth;
  }

  // Predecode squash of the thread's newest entry, whose restart takes P1 in `taken`
  void restart(uint64_t cycle, uint64_t taken, unsigned thread, uint64_t target) {
    const unsigned entry = (index[thread] + kFtqDepth - 1) % kFtqDepth;
    script.at(cycle, squash(thread, false, entry, 16, END_FALL, target));
    script.at(cycle, restore(thread, history[thread], slot_ptr(0)));
    script.at(taken, request(thread, index[thread], target, history[thread], true));
    script.at(taken + 2, result(thread, index[thread], target, history[thread], 16, target + 32, END_FALL, slot_ptr(0),
                                true));
    in_p1[taken] = static_cast<int>(thread);
    history[thread] = fold(history[thread], target);
    next[thread] = target + 32;
    index[thread] = (index[thread] + 1) % kFtqDepth;
  }

  // Predecode squash of the thread's newest entry, whose restart never takes P1
  void squash_only(uint64_t cycle, unsigned thread, uint64_t target) {
    const unsigned entry = (index[thread] + kFtqDepth - 1) % kFtqDepth;
    script.at(cycle, squash(thread, false, entry, 16, END_FALL, target));
    script.at(cycle, restore(thread, history[thread], slot_ptr(0)));
  }

  // P1 from this cycle on, one thread a cycle, then every enable cleared again
  void sequence(uint64_t from, const std::vector<unsigned>& threads) {
    for (size_t step = 0; step < threads.size(); ++step) {
      predict(from + step, threads[step]);
    }
    const uint64_t last = from + threads.size() - 1;
    script.at(last, reg_write(kRegThreadEnable, 0));
    enabled_until = static_cast<unsigned>(last);
  }

  // obs_pred_eligible: the threads free of P1 and P2 in the cycle before, while no restart is pending
  RefModel run_all(const Options& options = pred_checked()) {
    for (uint64_t cycle = enabled_from + 1; cycle <= enabled_until; ++cycle) {
      unsigned mask = 0xF;
      for (uint64_t back : {cycle - 1, cycle - 2}) {
        if (in_p1[back] >= 0) {
          mask &= ~(1u << in_p1[back]);
        }
      }
      script.at(cycle, eligible(mask));
    }
    return run(script, kCycles, options);
  }
};

// One cycle of fetch nets. Every thread offers two windows, the first in bank t (thread 3 in bank 1) unless
// `window` moves it, and the ports carry the issue of the pick of the cycle before.
struct FetchCycle {
  unsigned offers = 0xF;
  std::array<int64_t, kThreads> window{-1, -1, -1, -1};
  std::array<unsigned, kThreads> free{4, 4, 4, 4};
  std::array<unsigned, kThreads> icount{5, 2, 9, 2};
  unsigned ready = 0xF;
  unsigned fetchable = 0xF;
  int port0 = -1;
  int port1 = -1;
  bool port1_second = false;
  bool port1_speculative = false;
  bool fill = false;
  unsigned fill_bank = 0;
  bool fill_grant = false;
  int stall = -1;
  int short_count = -1;
};

uint64_t first_window(unsigned thread) {
  const unsigned bank = thread == 3 ? 1 : thread;
  return ((0x10000ull * (thread + 1)) >> 5) + bank;
}

void fetch_cycle(Script& script, uint64_t cycle, const FetchCycle& step) {
  script.at(cycle, [=](CycleObs& obs) {
    PolicyObs& policy = obs.policy;
    std::array<uint64_t, kThreads> first{};
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      const bool offered = (step.offers >> thread) & 1u;
      first[thread] = step.window[thread] >= 0 ? static_cast<uint64_t>(step.window[thread]) : first_window(thread);
      policy.first[thread] = OfferObs{offered, 0, first[thread]};
      policy.second[thread] = OfferObs{offered, 0, first[thread] + 1};
      policy.align_free[thread] = step.free[thread];
      policy.icount[thread] = step.icount[thread];
    }
    obs.be_ready = step.ready;
    obs.fetchable = step.fetchable;
    policy.fill_valid = step.fill;
    policy.fill_bank = step.fill_bank;
    policy.fill_grant = step.fill_grant;
    if (step.stall >= 0) {
      policy.stall_valid[0] = true;
      policy.stall_thread[0] = static_cast<unsigned>(step.stall);
    }
    unsigned issued = 0;
    if (step.port0 >= 0) {
      const unsigned thread = static_cast<unsigned>(step.port0);
      obs.fetch_req[0] = FetchRequestObs{true, thread, 0, first[thread], false, false};
      issued |= 1u << thread;
    }
    if (step.port1 >= 0) {
      const unsigned thread = static_cast<unsigned>(step.port1);
      const uint64_t window = first[thread] + (step.port1_second ? 1 : 0);
      obs.fetch_req[1] = FetchRequestObs{true, thread, 0, window, false, step.port1_speculative};
      issued |= 1u << thread;
    }
    policy.issued = issued;
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      const bool on_port0 = step.port0 == static_cast<int>(thread);
      const bool on_port1 = step.port1 == static_cast<int>(thread);
      const bool short_by_one = step.short_count == static_cast<int>(thread);
      policy.issue_count[thread] = (on_port0 ? 1 : 0) + (on_port1 ? 1 : 0) - (short_by_one ? 1 : 0);
    }
  });
}

// Threads started in cycles 1 to 4, enabled from cycle 2, and these fetch cycles from cycle 8 on
Script fetch_script(const std::vector<FetchCycle>& steps) {
  PolicyBench bench;
  bench.script.at(1, reg_write(kRegThreadEnable, 0xF));
  for (size_t step = 0; step < steps.size(); ++step) {
    fetch_cycle(bench.script, 8 + step, steps[step]);
  }
  return bench.script;
}

// Restarts oldest first and held until they issue, a bank conflict under round robin, aged threads with the
// limit clamped to 1, a fill write over the rest, and a lone thread's second window
std::vector<FetchCycle> fetch_steps() {
  std::vector<FetchCycle> steps(10);
  steps[1].port0 = 0;
  steps[1].port1 = 1;
  steps[2].port0 = 0;
  steps[2].port1 = 1;
  steps[3].offers = 0xB;
  steps[3].fetchable = 0xF;
  steps[3].port0 = 2;
  steps[3].port1 = 3;
  steps[4].port0 = 3;
  steps[4].port1 = 0;
  steps[5].port0 = 1;
  steps[5].port1 = 0;
  steps[6].fill = true;
  steps[6].fill_bank = 1;
  steps[6].port0 = 1;
  steps[6].port1 = 2;
  steps[7].offers = 0;
  steps[7].fetchable = 0x4;
  steps[7].fill = true;
  steps[7].fill_bank = 1;
  steps[7].fill_grant = true;
  steps[7].port0 = 2;
  steps[8].offers = 0x4;
  steps[8].fetchable = 0x4;
  steps[9].offers = 0;
  steps[9].fetchable = 0x4;
  steps[9].port0 = 2;
  steps[9].port1 = 2;
  steps[9].port1_second = true;
  return steps;
}

void fetch_cases() {
  // Write the fetch policy and the aging limit in mid-sequence
  auto writes = [](Script& script) {
    script.at(10, reg_write(kRegCtrl, FETCH_POLICY_ROUND_ROBIN << kCtrlFetchPolicyShift));
    script.at(11, reg_write(kRegAgingLimit, 0));
    script.at(13, reg_write(kRegAgingLimit, 15));
  };
  {
    Script script = fetch_script(fetch_steps());
    writes(script);
    expect_clean("fetch policy: restarts, bank, round robin, aged, fill, second window",
                 run(script, 20, fetch_checked()));
  }
  struct Fault {
    const char* name;
    size_t step;
    int port0;
    int port1;
    const char* text;
  };
  const Fault faults[] = {
      {"fetch policy: pick issued in its own cycle", 0, 0, 1, "expected none | none"},
      {"fetch policy: younger restart first", 1, 1, 0, "under ICOUNT"},
      {"fetch policy: second slot in the first slot's bank", 4, 3, 1, "under round robin"},
      {"fetch policy: aged tie before the pointer", 5, 0, 1, "AGING_LIMIT 1, pointer 0"},
      {"fetch policy: aged thread passed over", 6, 1, 0, "t2 aged wait 1"},
      {"fetch policy: round robin from the old pointer", 7, 0, -1, "pointer 0"},
      {"fetch policy: lone thread's second window left out", 9, 2, -1, "pick1 t2 0x30060 second"},
  };
  for (const Fault& fault : faults) {
    std::vector<FetchCycle> steps = fetch_steps();
    steps[fault.step].port0 = fault.port0;
    steps[fault.step].port1 = fault.port1;
    Script script = fetch_script(steps);
    writes(script);
    expect_error(fault.name, run(script, 20, fetch_checked()), fault.text);
  }
  {
    std::vector<FetchCycle> steps = fetch_steps();
    steps[9].short_count = 2;
    Script script = fetch_script(steps);
    writes(script);
    expect_error("fetch policy: fetch_issue short of the windows on the ports", run(script, 20, fetch_checked()),
                 "fetch_issue 1, fetch_req carries 2 windows");
  }
  {
    std::vector<FetchCycle> steps = fetch_steps();
    steps[7].fill_grant = false;
    Script script = fetch_script(steps);
    writes(script);
    expect_error("fetch policy: fill write left out", run(script, 20, fetch_checked()), "fill grant 0; expected");
  }

  // Room counts the picks of the cycle before, so thread 0 with two free buffers is no candidate in cycle 10 and
  // thread 1 takes both slots. Thread 0 is still fetchable there, because its pick in the register is served.
  for (bool counted : {true, false}) {
    std::vector<FetchCycle> steps = fetch_steps();
    steps.resize(4);
    steps[2].free[0] = 2;
    steps[2].offers = 0x3;
    steps[2].fetchable = 0x3;
    steps[3].offers = 0x3;
    steps[3].fetchable = 0x3;
    steps[3].port0 = 1;
    steps[3].port1 = counted ? 1 : 0;
    steps[3].port1_second = counted;
    Script script = fetch_script(steps);
    writes(script);
    const RefModel model = run(script, 12, fetch_checked());
    if (counted) {
      expect_clean("fetch policy: room less the picks and windows in flight", model);
    } else {
      expect_error("fetch policy: pick of the cycle before not counted", model,
                   "ports hold t1 entry 0 0x20020 | t0 entry 0 0x10000, fill grant 0; expected t1 entry 0 0x20020 | t1 "
                   "entry 0 0x20040");
    }
  }

  // A thread served by the pick register is fetchable only while it is enabled for the next cycle, so a write that
  // clears thread 0's enable in cycle 10 clears its bit at once
  for (bool cleared : {true, false}) {
    std::vector<FetchCycle> steps = fetch_steps();
    steps.resize(3);
    steps[2].fetchable = cleared ? 0xE : 0xF;
    Script script = fetch_script(steps);
    script.at(10, reg_write(kRegThreadEnable, 0xE));
    const RefModel model = run(script, 11, fetch_checked());
    if (cleared) {
      expect_clean("fetch policy: served thread disabled by a write in the cycle is not fetchable", model);
    } else {
      expect_error("fetch policy: served thread disabled by a write in the cycle shown fetchable", model,
                   "obs_fetchable 1111, expected 1110");
    }
  }

  // A stall kills the stalled thread's pick of the same cycle
  for (bool killed : {true, false}) {
    std::vector<FetchCycle> steps = fetch_steps();
    steps.resize(3);
    steps[1].stall = 0;
    steps[2].port0 = killed ? 1 : 0;
    steps[2].port1 = killed ? -1 : 1;
    const RefModel model = run(fetch_script(steps), 11, fetch_checked());
    if (killed) {
      expect_clean("fetch policy: stall drops the next issue of its thread", model);
    } else {
      expect_error("fetch policy: pick of a stalled thread issued", model, "dropped 0001");
    }
  }

  // Thread 3 waits 12 cycles without room, then takes slot A ahead of three older restarts. Thread 0's restart in
  // slot B is overdue, so it issues first.
  for (bool urgent : {true, false}) {
    std::vector<FetchCycle> steps(14);
    for (size_t step = 0; step < 12; ++step) {
      steps[step].offers = 0x8;
      steps[step].free[3] = 0;
      steps[step].fetchable = 0;
    }
    steps[13].port0 = 0;
    steps[13].port1 = urgent ? 3 : 1;
    const RefModel model = run(fetch_script(steps), 22, fetch_checked());
    if (urgent) {
      expect_clean("fetch policy: urgent thread over older restarts", model);
    } else {
      expect_error("fetch policy: urgent thread left behind the restarts", model, "t3 urgent wait 12");
    }
  }

  // In the cycle its urgent pick issues, thread 3 is served and ranks as the youngest restart, behind thread 1
  for (bool served : {true, false}) {
    std::vector<FetchCycle> steps(15);
    for (size_t step = 0; step < 12; ++step) {
      steps[step].offers = 0x8;
      steps[step].free[3] = 0;
      steps[step].fetchable = 0;
    }
    steps[13].port0 = 0;
    steps[13].port1 = 3;
    steps[14].port0 = served ? 0 : 3;
    steps[14].port1 = served ? 1 : 0;
    const RefModel model = run(fetch_script(steps), 23, fetch_checked());
    if (served) {
      expect_clean("fetch policy: served urgent thread leaves the urgent class", model);
    } else {
      expect_error("fetch policy: served urgent thread kept urgent", model, "t3 restart wait 13");
    }
  }

  // Thread 3 takes an urgent pick in cycle 20 with the urgent wait. In cycle 21 it is served with a wait count of one
  // more, below AGING_LIMIT 11, so it ranks as Others, behind thread 1 by ICOUNT in the same bank.
  for (bool served : {true, false}) {
    std::vector<FetchCycle> steps(15);
    for (FetchCycle& step : steps) {
      step.icount[3] = 20;
      step.offers = 0x8;
      step.free[3] = 0;
      step.fetchable = 0;
    }
    for (size_t step = 0; step < 3; ++step) {
      steps[step].offers = 0xA;
      steps[step].free[3] = 4;
      steps[step].fetchable = 0xA;
    }
    const int ports[4][2] = {{-1, -1}, {1, 1}, {1, 1}, {3, 3}};
    for (size_t step = 1; step < 4; ++step) {
      steps[step].port0 = ports[step][0];
      steps[step].port1 = ports[step][1];
      steps[step].port1_second = true;
    }
    steps[3].fetchable = 0x8;
    const size_t urgent = 3 + kUrgentWait + 1;
    steps[urgent].free[3] = 4;
    steps[urgent].fetchable = 0x8;
    steps[urgent + 1].offers = 0xA;
    steps[urgent + 1].free[3] = 4;
    steps[urgent + 1].fetchable = 0xA;
    steps[urgent + 1].port0 = 3;
    steps[urgent + 1].port1 = 3;
    steps[urgent + 1].port1_second = true;
    steps.resize(urgent + 3);
    steps[urgent + 2].offers = 0xA;
    steps[urgent + 2].free[3] = 4;
    steps[urgent + 2].fetchable = 0xA;
    steps[urgent + 2].port0 = served ? 1 : 3;
    steps[urgent + 2].port1 = served ? 1 : 3;
    steps[urgent + 2].port1_second = true;
    Script script = fetch_script(steps);
    script.at(6, reg_write(kRegAgingLimit, kAgingLimitMax));
    const RefModel model = run(script, 8 + urgent + 3, fetch_checked());
    const std::string text = "t3 rest wait " + std::to_string(kUrgentWait + 1) + " icount 20";
    if (served) {
      expect_clean("fetch policy: served urgent thread below the aging limit ranks with the others", model);
    } else {
      expect_error("fetch policy: served urgent thread below the aging limit picked ahead of the others", model,
                   text.c_str());
    }
  }

  // A fill write in bank 3 takes slot A in cycle 13. In cycle 14 it is sure of its bank, so the pick leaves it out
  // and both slots go to threads.
  for (bool sure : {true, false}) {
    std::vector<FetchCycle> steps(8);
    const int ports[8][2] = {{-1, -1}, {0, 1}, {0, 1}, {2, 3}, {2, 3}, {1, 0}, {1, -1}, {3, 0}};
    for (size_t step = 0; step < steps.size(); ++step) {
      steps[step].port0 = ports[step][0];
      steps[step].port1 = ports[step][1];
      steps[step].fill = step >= 5;
      steps[step].fill_bank = 3;
      steps[step].fill_grant = step >= 5;
    }
    if (!sure) {
      steps[7].port1 = -1;
    }
    const RefModel model = run(fetch_script(steps), 16, fetch_checked());
    if (sure) {
      expect_clean("fetch policy: fill write sure of its bank left out of the pick", model);
    } else {
      expect_error("fetch policy: fill write sure of its bank picked again", model, "(fill write sure of its bank)");
    }
  }

  // Thread 3 waits without room until cycle 23 and is picked as aged there, one cycle short of the urgent wait, with
  // AGING_LIMIT one below it. In cycle 24 its wait count is the urgent wait, but its pick in the register serves it,
  // so the restart of thread 1 goes first.
  for (bool served : {true, false}) {
    std::vector<FetchCycle> steps(18);
    const int ports[8][2] = {{-1, -1}, {0, 1}, {0, 1}, {2, 3}, {2, 3}, {1, 0}, {1, 0}, {1, 0}};
    for (size_t step = 0; step < steps.size(); ++step) {
      if (step < 8) {
        steps[step].port0 = ports[step][0];
        steps[step].port1 = ports[step][1];
      }
      if (step < 7) {
        continue;
      }
      steps[step].offers = step < 16 ? 0x8 : 0xA;
      steps[step].free[3] = step < 15 ? 0 : 4;
      steps[step].fetchable = step < 15 ? 0 : step < 16 ? 0x8 : 0xA;
    }
    steps[7].fetchable = 0x3;
    steps[15 - kUrgentWait].ready = 0x7;
    steps[16].port0 = 3;
    steps[16].port1 = 3;
    steps[16].port1_second = true;
    steps[17].port0 = served ? 1 : 3;
    steps[17].port1 = served ? 1 : 3;
    steps[17].port1_second = true;
    Script script = fetch_script(steps);
    script.at(6, reg_write(kRegAgingLimit, kUrgentWait - 1));
    script.at(22, squash(1, false, 0, 16, END_FALL, 0x20020));
    script.at(22, restore(1, fold(0, 0x20000), slot_ptr(0)));
    script.at(22, request(1, 1, 0x20020, fold(0, 0x20000), true));
    script.at(24, result(1, 1, 0x20020, fold(0, 0x20000), 16, 0x20040, END_FALL, slot_ptr(0), true));
    const RefModel model = run(script, 26, fetch_checked());
    if (served) {
      expect_clean("fetch policy: thread served by an aged pick leaves the urgent class", model);
    } else {
      const std::string text = "t3 aged wait " + std::to_string(kUrgentWait);
      expect_error("fetch policy: thread served by an aged pick kept urgent", model, text.c_str());
    }
  }

  // A fill write held for four cycles by restarts in its bank still waits for the next restart
  for (bool restart_first : {true, false}) {
    std::vector<FetchCycle> steps(7);
    const unsigned fetchable[6] = {0xF, 0xF, 0xF, 0xE, 0xF, 0xD};
    const int ports[7] = {-1, 0, 0, 1, 1, 2, -1};
    for (size_t step = 0; step < steps.size(); ++step) {
      for (unsigned thread = 0; thread < kThreads; ++thread) {
        steps[step].window[thread] = static_cast<int64_t>((0x10000ull * (thread + 1)) >> 5);
      }
      steps[step].fetchable = step < 6 ? fetchable[step] : restart_first ? 0x4 : 0;
      steps[step].offers = step < 6 ? 0xF : 0;
      steps[step].fill = step >= 1;
      steps[step].port0 = ports[step];
      steps[step].port1 = ports[step];
      steps[step].port1_second = true;
    }
    steps[6].fill_grant = !restart_first;
    if (restart_first) {
      steps[6].port0 = 2;
      steps[6].port1 = 2;
    }
    const RefModel model = run(fetch_script(steps), 15, fetch_checked());
    if (restart_first) {
      expect_clean("fetch policy: restart over an aged fill write", model);
    } else {
      expect_error("fetch policy: aged fill write over a restart", model, "t2 restart wait 5 icount 9 bank 0");
    }
  }

  // A bus restart of thread 2 beats a policy pick in its bank; that pick is lost and the next one dropped
  for (int fault : {0, 1, 2}) {
    std::vector<FetchCycle> steps(5);
    const int64_t target_window = 0x30020 >> 5;
    for (size_t step = 0; step < steps.size(); ++step) {
      steps[step].offers = step == 3 ? 0x7 : step == 4 ? 0x7 : 0x3;
      steps[step].fetchable = steps[step].offers;
    }
    steps[3].window[2] = target_window;
    steps[4].window[2] = target_window + 1;
    steps[2].fetchable = 0x3;
    steps[3].fetchable = 0x3;
    steps[1].port0 = 0;
    steps[1].port1 = 1;
    steps[2].port0 = 0;
    steps[2].port1 = 1;
    steps[3].port0 = fault == 1 ? 1 : 2;
    steps[3].port1 = 0;
    steps[4].port0 = 2;
    steps[4].port1 = fault == 2 ? 1 : -1;
    Script script = fetch_script(steps);
    script.at(11, squash(2, false, 0, 16, END_FALL, 0x30020));
    script.at(11, restore(2, fold(0, 0x30000), slot_ptr(0)));
    script.at(11, request(2, 1, 0x30020, fold(0, 0x30000), true));
    const RefModel model = run(script, 13, fetch_checked());
    if (fault == 0) {
      expect_clean("fetch policy: bus restart over a policy pick, the loser's next pick dropped", model);
    } else if (fault == 1) {
      expect_error("fetch policy: policy pick over a bus restart", model, "claims bus t2 0x30020 (predecode) pick0 t1");
    } else {
      expect_error("fetch policy: pick after a lost pick issued", model, "dropped 0010");
    }
  }

  // A back-end redirect of thread 2 in its squash cycle cancels the bus restart, so the picks issue
  for (bool cancelled : {true, false}) {
    std::vector<FetchCycle> steps(4);
    for (size_t step = 0; step < steps.size(); ++step) {
      steps[step].offers = step == 3 ? 0x7 : 0x3;
      steps[step].fetchable = steps[step].offers;
    }
    steps[3].window[2] = 0x30020 >> 5;
    steps[3].fetchable = 0x3;
    steps[1].port0 = 0;
    steps[1].port1 = 1;
    steps[2].port0 = 0;
    steps[2].port1 = 1;
    steps[3].port0 = cancelled ? 1 : 2;
    steps[3].port1 = 0;
    Script script = fetch_script(steps);
    script.at(11, squash(2, false, 0, 16, END_FALL, 0x30020));
    script.at(11, restore(2, fold(0, 0x30000), slot_ptr(0)));
    script.at(11, redirect(2, CAUSE_THREAD_START, 0, 0x40000));
    const RefModel model = run(script, 12, fetch_checked());
    if (cancelled) {
      expect_clean("fetch policy: back-end redirect removes the bus restart's claim", model);
    } else {
      expect_error("fetch policy: bus restart issued beside a back-end redirect", model, "back-end redirects 0100");
    }
  }

  // A restart to the last parcel of a window: both ports on the bus, or a pair of picks a cycle later
  for (int variant : {0, 1, 2, 3}) {
    const bool bus = variant < 2;
    const bool fault = variant % 2 == 1;
    std::vector<FetchCycle> steps(7);
    for (size_t step = 0; step < steps.size(); ++step) {
      steps[step].offers = 0;
      steps[step].fetchable = 0;
      steps[step].window[0] = first_window(0) + 2;
      steps[step].window[2] = 0x3001E >> 5;
    }
    steps[0].offers = 0x1;
    steps[0].fetchable = 0x1;
    steps[1].fetchable = 0x1;
    steps[1].port0 = 0;
    steps[1].port1 = 0;
    steps[1].port1_second = true;
    if (bus) {
      steps[4].offers = 0x4;
      steps[4].port0 = 2;
      steps[4].port1 = fault ? -1 : 2;
      steps[4].port1_second = true;
      steps[4].port1_speculative = true;
    } else {
      steps[5].offers = 0x5;
      steps[5].fetchable = 0x5;
      steps[6].fetchable = fault ? 0x5 : 0x4;
      steps[6].port0 = 2;
      steps[6].port1 = fault ? 0 : 2;
      steps[6].port1_second = !fault;
    }
    Script script = fetch_script(steps);
    script.at(12, squash(2, false, 0, 16, END_FALL, 0x3001E));
    script.at(12, restore(2, fold(0, 0x30000), slot_ptr(0)));
    script.at(12, request(2, 1, 0x3001E, fold(0, 0x30000), true));
    script.at(14, result(2, 1, 0x3001E, fold(0, 0x30000), 16, 0x3003E, END_FALL, slot_ptr(0), true));
    const RefModel model = run(script, 16, fetch_checked());
    const char* names[4] = {"fetch policy: bus restart on the last parcel takes both ports",
                            "fetch policy: bus restart's second window left out", "fetch policy: restart pair",
                            "fetch policy: restart pair split"};
    if (!fault) {
      expect_clean(names[variant], model);
    } else {
      expect_error(names[variant], model, bus ? "bus t2 0x30000 two" : "t2 restart wait 0 icount 9 bank 0 room 4 second pair");
    }
  }
}

// Thread start of a running thread: redirect in cycle c, squash in c+1, its restart in P1 in `taken`
void restart_thread(Script& script, uint64_t cycle, uint64_t taken, unsigned thread, uint64_t target) {
  script.at(cycle, redirect(thread, CAUSE_THREAD_START, 0, target));
  script.at(cycle + 1, squash(thread, true, 0, 0, END_FALL, target, true, false));
  script.at(cycle + 1, restore(thread, 0, slot_ptr(0)));
  script.at(taken, request(thread, 0, target, 0, true));
  script.at(taken + 2, result(thread, 0, target, 0, 16, target + 32, END_FALL, slot_ptr(0), true));
}

// Thread 3 issues its start restart in cycle 9 and then waits without room, so it is urgent from cycle 21.
// Thread 2 waits from cycle 8 and has room from cycle 23. Thread starts of threads 0 and 1 put back-end bus
// restarts in bank 1, thread 3's bank, in cycles 22, 24 and 37.
//  22: the bus restart of thread 0 goes ahead of thread 3's urgent pick, which is lost
//  24: thread 3, now insistent, goes first from pick 1, ahead of the bus restart of thread 1 and of
//      thread 2's urgent pick in pick 0
//  37: thread 3 was served in cycle 24, so its wait count and flag went back to 0, and its next urgent pick
//      loses to the bus restart of thread 0 again
constexpr uint64_t kInsistentT0 = 0x50020;
constexpr uint64_t kInsistentT1 = 0x60020;
constexpr uint64_t kInsistentT0Again = 0x58020;

std::vector<FetchCycle> insistent_steps() {
  std::vector<FetchCycle> steps(30);
  for (size_t step = 0; step < steps.size(); ++step) {
    FetchCycle& cycle = steps[step];
    cycle.offers = step < 17 ? 0xC : 0x8;
    cycle.free = {0, 0, 0, 0};
    cycle.fetchable = 0;
  }
  steps[0].free[3] = 4;
  steps[0].fetchable = 0x8;
  steps[1].fetchable = 0x8;
  steps[1].port0 = 3;
  steps[1].port1 = 3;
  steps[1].port1_second = true;
  steps[13].free[3] = 4;
  steps[13].fetchable = 0x8;

  // Lone back-end bus restart in the urgent pick's bank
  steps[14].offers = 0xD;
  steps[14].window[0] = static_cast<int64_t>(kInsistentT0 >> 5);
  steps[14].free[3] = 4;
  steps[14].fetchable = 0x8;
  steps[14].port0 = 0;

  // Thread 0's pick from cycle 22, and the urgent picks of threads 2 and 3
  steps[15].offers = 0xD;
  steps[15].window[0] = static_cast<int64_t>(kInsistentT0 >> 5) + 1;
  steps[15].free[2] = 4;
  steps[15].free[3] = 4;
  steps[15].fetchable = 0xD;
  steps[15].port0 = 0;

  // Insistent pick ahead of the second back-end bus restart
  steps[16].offers = 0xE;
  steps[16].window[1] = static_cast<int64_t>(kInsistentT1 >> 5);
  steps[16].free[2] = 4;
  steps[16].free[3] = 4;
  steps[16].fetchable = 0xC;
  steps[16].port0 = 3;
  steps[16].port1 = 2;

  // Restarts of threads 2 and 1, then thread 3 waits again
  steps[17].offers = 0xE;
  steps[17].window[1] = static_cast<int64_t>(kInsistentT1 >> 5);
  steps[17].fetchable = 0x6;
  steps[17].port0 = 2;
  steps[17].port1 = 1;

  // Flag cleared, so the third bus restart wins again
  steps[28].free[3] = 4;
  steps[28].fetchable = 0x8;
  steps[29].offers = 0x9;
  steps[29].window[0] = static_cast<int64_t>(kInsistentT0Again >> 5);
  steps[29].free[3] = 4;
  steps[29].fetchable = 0x8;
  steps[29].port0 = 0;
  return steps;
}

Script insistent_script(const std::vector<FetchCycle>& steps) {
  Script script = fetch_script(steps);
  restart_thread(script, 21, 22, 0, kInsistentT0);
  restart_thread(script, 23, 24, 1, kInsistentT1);
  restart_thread(script, 36, 37, 0, kInsistentT0Again);
  return script;
}

// Thread 3 loses its urgent pick in cycle 22 with be_ready low, so its wait count returns to 0 there and it is not
// insistent after it. It waits again from cycle 23 and its next urgent pick, in cycle 34, loses to the bus restart
// of thread 0 in cycle 35.
std::vector<FetchCycle> wait_end_steps() {
  std::vector<FetchCycle> steps = insistent_steps();
  steps.resize(28);
  steps[14].ready = 0x7;
  steps[14].fetchable = 0;
  steps[15].offers = 0x9;
  steps[15].free = {0, 0, 0, 0};
  steps[15].fetchable = 0x1;
  for (size_t step = 16; step < steps.size(); ++step) {
    steps[step] = FetchCycle();
    steps[step].offers = 0x8;
    steps[step].free = {0, 0, 0, 0};
    steps[step].fetchable = 0;
  }
  steps[26].free[3] = 4;
  steps[26].fetchable = 0x8;
  steps[27].offers = 0x9;
  steps[27].window[0] = static_cast<int64_t>(kInsistentT0Again >> 5);
  steps[27].free[3] = 4;
  steps[27].fetchable = 0x8;
  steps[27].port0 = 0;
  return steps;
}

Script wait_end_script(const std::vector<FetchCycle>& steps) {
  Script script = fetch_script(steps);
  restart_thread(script, 21, 22, 0, kInsistentT0);
  restart_thread(script, 34, 35, 0, kInsistentT0Again);
  return script;
}

// Thread 3 issues its start restart in cycle 9 and then waits without room, so it is urgent in slot A in cycle 21,
// with a restart of thread 2 in slot B. In cycle 22 a back-end bus restart in thread 2's bank meets them, and the
// restart pick issues first, then the urgent pick. The restart is a predecode restart of thread 2 squashed in cycle 21,
// whose bus claim lost to thread 1's in the same bank, or thread 2's start restart, pending since cycle 4.
constexpr uint64_t kRankT0 = 0x50040;
constexpr uint64_t kRankT1 = 0x20040;
constexpr uint64_t kRankT2 = 0x30040;
constexpr uint64_t kRankT1Again = 0x68040;

std::vector<FetchCycle> restart_rank_steps(bool predecode) {
  std::vector<FetchCycle> steps(15);
  for (FetchCycle& cycle : steps) {
    cycle.offers = 0x8;
    cycle.free[3] = 0;
    cycle.fetchable = 0;
  }
  steps[0].free[3] = 4;
  steps[0].fetchable = 0x8;
  steps[1].fetchable = 0x8;
  steps[1].port0 = 3;
  steps[1].port1 = 3;
  steps[1].port1_second = true;

  // Thread 3 urgent beside thread 2's restart
  steps[13].free[3] = 4;
  steps[13].fetchable = 0x8;
  if (predecode) {
    steps[13].offers = 0xE;
    steps[13].window[1] = static_cast<int64_t>(kRankT1 >> 5);
    steps[13].port0 = 1;
  } else {
    steps[13].offers = 0xC;
    steps[13].fetchable = 0xC;
  }

  // Restart pick ahead of the back-end bus restart, then the urgent pick
  steps[14].offers = predecode ? 0xD : 0xE;
  steps[14].window[0] = static_cast<int64_t>(kRankT0 >> 5);
  steps[14].window[1] = static_cast<int64_t>(kRankT1Again >> 5);
  steps[14].free[3] = 4;
  steps[14].fetchable = 0xC;
  steps[14].port0 = 2;
  steps[14].port1 = 3;
  return steps;
}

Script restart_rank_script(const std::vector<FetchCycle>& steps, bool predecode) {
  Script script = fetch_script(steps);
  if (!predecode) {
    script.at(21, redirect(1, CAUSE_THREAD_START, 0, kRankT1Again));
    script.at(22, squash(1, true, 0, 0, END_FALL, kRankT1Again, true, false));
    script.at(22, restore(1, 0, slot_ptr(0)));
    script.at(22, request(1, 0, kRankT1Again, 0, true));
    return script;
  }
  const unsigned history1 = fold(0, 0x20000);
  const unsigned history2 = fold(0, 0x30000);
  script.at(21, squash(1, false, 0, 16, END_FALL, kRankT1));
  script.at(21, restore(1, history1, slot_ptr(0)));
  script.at(21, squash(2, false, 0, 16, END_FALL, kRankT2));
  script.at(21, restore(2, history2, slot_ptr(0)));
  script.at(21, request(1, 1, kRankT1, history1, true));
  script.at(22, request(2, 1, kRankT2, history2, true));
  script.at(21, redirect(0, CAUSE_THREAD_START, 0, kRankT0));
  script.at(22, squash(0, true, 0, 0, END_FALL, kRankT0, true, false));
  script.at(22, restore(0, 0, slot_ptr(0)));
  return script;
}

// The predecode restarts of threads 1 and 2 squashed in cycle 21 as above, but thread 3 has no room in cycle 21, so
// thread 2 takes slot A alone and thread 1's next window slot B. In cycle 22 thread 2's restart pick keeps bank 2
// from the back-end bus restart of thread 0's start, and thread 3, urgent with its first window in bank 2, yields to
// that restart in the pick. Thread 0 then issues both its windows in cycle 23, where the urgent pick would otherwise
// have taken bank 2.
constexpr uint64_t kYieldT3 = 0x40040;

std::vector<FetchCycle> yield_steps() {
  std::vector<FetchCycle> steps = restart_rank_steps(true);
  steps.resize(16);
  steps[13].free[3] = 0;
  steps[13].fetchable = 0;
  steps[14].window[1] = static_cast<int64_t>(kRankT1 >> 5) + 1;
  steps[14].window[3] = static_cast<int64_t>(kYieldT3 >> 5);
  steps[14].fetchable = 0xE;
  steps[14].port1 = 1;
  steps[15].offers = 0xD;
  steps[15].window[0] = static_cast<int64_t>(kRankT0 >> 5);
  steps[15].window[3] = static_cast<int64_t>(kYieldT3 >> 5);
  steps[15].free[3] = 4;
  steps[15].fetchable = 0xD;
  steps[15].port0 = 0;
  steps[15].port1 = 0;
  steps[15].port1_second = true;
  return steps;
}

// The scripts of restart_rank_script, and the predictor's slots of cycle 23
Script yield_script(const std::vector<FetchCycle>& steps) {
  Script script = restart_rank_script(steps, true);
  const unsigned history1 = fold(0, 0x20000);
  script.at(23, result(1, 1, kRankT1, history1, 16, kRankT1 + 32, END_FALL, slot_ptr(0), true));
  script.at(23, request(0, 0, kRankT0, 0, true));
  return script;
}

void issue_cases() {
  // Insistent thread: each case runs up to its deciding cycle, and a fault there puts the ports of the
  // ranking that protects every urgent pick, or of one that never lets an urgent pick go first
  struct Case {
    const char* name;
    uint64_t cycles;
    size_t step;
    int port0;
    int port1;
    bool second;
    const char* text;
  };
  const Case insistent[] = {
      {"fetch issue: back-end bus restart over an urgent pick in its bank", 23, 14, 3, 3, true,
       "claims bus t0 0x50020 (back-end) pick0 t3 0x40020 (urgent) pick1 t3 0x40040 second (other)"},
      {"fetch issue: insistent pick ahead of a second back-end bus restart", 25, 16, 2, 3, false,
       "claims pick1 t3 0x40020 (first, insistent) bus t1 0x60020 (back-end) pick0 t2 0x30040 (urgent)"},
      {"fetch issue: insistent pick behind a back-end bus restart", 25, 16, 1, 2, false,
       "claims pick1 t3 0x40020 (first, insistent)"},
      {"fetch issue: flag cleared with the wait count, urgent pick loses again", 38, 29, 3, 3, true,
       "claims bus t0 0x58020 (back-end) pick0 t3 0x40020 (urgent)"},
  };
  for (const Case& item : insistent) {
    expect_clean(item.name, run(insistent_script(insistent_steps()), item.cycles, fetch_checked()));
    std::vector<FetchCycle> steps = insistent_steps();
    steps[item.step].port0 = item.port0;
    steps[item.step].port1 = item.port1;
    steps[item.step].port1_second = item.second;
    std::string name = std::string(item.name) + ", fault";
    expect_error(name.c_str(), run(insistent_script(steps), item.cycles, fetch_checked()), item.text);
  }

  // A thread whose first window went with its lost pick keeps waiting while that pick is held, so it is urgent and
  // insistent in cycle 23 as before
  {
    std::vector<FetchCycle> steps = insistent_steps();
    steps[14].offers = 0x5;
    expect_clean("fetch issue: thread without a first window keeps its wait count while its pick is held",
                 run(insistent_script(steps), 25, fetch_checked()));
  }

  // Loss and the end of the wait in one cycle leave the flag clear
  for (bool fault : {false, true}) {
    std::vector<FetchCycle> steps = wait_end_steps();
    if (fault) {
      steps[27].port0 = 3;
      steps[27].port1 = 3;
      steps[27].port1_second = true;
    }
    const RefModel model = run(wait_end_script(steps), 36, fetch_checked());
    if (!fault) {
      expect_clean("fetch issue: urgent pick lost in the cycle its wait ends, no insistent thread after it", model);
    } else {
      expect_error("fetch issue: urgent pick lost in the cycle its wait ends, thread kept insistent", model,
                   "claims bus t0 0x58020 (back-end) pick0 t3 0x40020 (urgent)");
    }
  }

  // Count the bus restarts over an urgent pick and the insistent picks granted
  {
    const RefModel model = run(insistent_script(insistent_steps()), 38, fetch_checked());
    const PolicyCoverage counts = model.figures().policy;
    expect_value("fetch issue: back-end bus restarts granted over an urgent pick", model,
                 static_cast<double>(counts.backend_over_urgent), 2);
    expect_value("fetch issue: insistent picks granted", model, static_cast<double>(counts.insistent_picks), 1);
    expect_value("fetch issue: urgent picks lost", model, static_cast<double>(counts.lost_urgent_picks), 2);
  }

  // Restart picks ahead of the back-end bus restart. The faults put the urgent pick first, as the ranking before
  // the review did, or the bus restart first, as a ranking by deadline does for a predecode restart.
  for (bool predecode : {true, false}) {
    const std::string name = predecode ? "fetch issue: predecode restart picked in its squash cycle ahead of the next "
                                         "cycle's back-end bus restart and an urgent pick"
                                       : "fetch issue: overdue restart pick ahead of a back-end bus restart and an "
                                         "urgent pick";
    const std::string claims = predecode ? "claims pick1 t2 0x30040 (first) bus t0 0x50040 (back-end) pick0 t3 "
                                           "0x40020 (urgent)"
                                         : "claims pick1 t2 0x30040 (first) bus t1 0x68040 (back-end) pick0 t3 "
                                           "0x40020 (urgent)";
    expect_clean(name.c_str(), run(restart_rank_script(restart_rank_steps(predecode), predecode), 23, fetch_checked()));
    for (bool urgent_first : {true, false}) {
      std::vector<FetchCycle> steps = restart_rank_steps(predecode);
      steps[14].port0 = urgent_first ? 3 : predecode ? 0 : 1;
      steps[14].port1 = urgent_first ? 2 : 3;
      const std::string fault = name + (urgent_first ? ", fault: urgent pick first" : ", fault: bus restart first");
      expect_error(fault.c_str(), run(restart_rank_script(steps, predecode), 23, fetch_checked()), claims.c_str());
    }
  }
  // An urgent thread yields to a back-end restart whose bus claim lost in its bank. The fault puts the urgent pick
  // and its second window on the ports instead.
  {
    const RefModel model = run(yield_script(yield_steps()), 24, fetch_checked());
    expect_clean("fetch pick: urgent thread yields to a back-end restart whose bus claim lost", model);
    expect_value("fetch pick: urgent threads that yielded", model,
                 static_cast<double>(model.figures().policy.urgent_yields), 1);
    std::vector<FetchCycle> steps = yield_steps();
    steps[15].port0 = 3;
    steps[15].port1 = 3;
    expect_error("fetch pick: urgent thread yields to a back-end restart whose bus claim lost, fault: urgent pick",
                 run(yield_script(steps), 24, fetch_checked()), "yielding 1000");
  }
}

void policy_cases() {
  // Round robin rotates from thread 3 after reset
  {
    PolicyBench bench;
    bench.enable_all(10);
    bench.sequence(11, {0, 1, 2, 3, 0, 1, 2, 3});
    expect_clean("policy: round robin rotates", bench.run_all());
  }
  {
    PolicyBench bench;
    bench.enable_all(10);
    bench.sequence(11, {0, 1, 2, 0, 3, 1, 2, 3});
    expect_error("policy: round robin skips a thread", bench.run_all(), "predictor slot under round robin");
  }

  // ICOUNT: lowest count, a tie to the first thread after the pointer, the count of the PS cycle
  {
    PolicyBench bench;
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_ICOUNT));
    for (uint64_t cycle = 0; cycle < PolicyBench::kCycles; ++cycle) {
      bench.script.at(cycle, icounts(9, 3, 3, 5));
    }
    bench.enable_all(10);
    bench.sequence(11, {1, 2, 3, 1, 2, 3, 1, 2});
    expect_clean("policy: ICOUNT lowest first, tie after the pointer", bench.run_all());
  }
  {
    PolicyBench bench;
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_ICOUNT));
    for (uint64_t cycle = 0; cycle < PolicyBench::kCycles; ++cycle) {
      bench.script.at(cycle, icounts(9, 3, 3, 5));
    }
    bench.enable_all(10);
    bench.sequence(11, {2, 1, 3, 1, 2, 3});
    expect_error("policy: ICOUNT tie taken before the pointer", bench.run_all(), "predictor slot under ICOUNT");
  }
  for (bool current : {true, false}) {
    PolicyBench bench;
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_ICOUNT));
    for (uint64_t cycle = 0; cycle < PolicyBench::kCycles; ++cycle) {
      bench.script.at(cycle, icounts(9, 3, 3, 5));
    }
    bench.script.at(12, icounts(0, 3, 3, 5));
    bench.enable_all(10);
    if (current) {
      bench.sequence(11, {1, 2, 0, 1, 2, 3});
      expect_clean("policy: ICOUNT of the PS cycle", bench.run_all());
    } else {
      bench.sequence(11, {1, 2, 3, 1, 2, 0});
      expect_error("policy: ICOUNT of the cycle before", bench.run_all(), "predictor slot under ICOUNT");
    }
  }

  // Fewest FTQ entries, counted after the updates of the cycle before
  for (bool after_update : {true, false}) {
    PolicyBench bench;
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_FTQ_ENTRIES));
    bench.script.at(8, retire(1, 0, 16, 0x20020, END_FALL));
    bench.script.at(9, retire(2, 0, 16, 0x30020, END_FALL));
    bench.enable_all(10);
    if (after_update) {
      bench.sequence(11, {1, 2, 3, 1, 2, 3, 0});
      expect_clean("policy: fewest FTQ entries", bench.run_all());
    } else {
      bench.sequence(11, {1, 2, 3, 0, 1, 2, 3});
      expect_error("policy: FTQ entries with the write of the PS cycle", bench.run_all(),
                   "predictor slot under fewest FTQ entries");
    }
  }

  // Fewest queued parcels, as the entries stood in the cycle before the PS cycle
  for (bool cycle_before : {true, false}) {
    PolicyBench bench({20, 4, 8, 40});
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_FTQ_PARCELS));
    bench.script.at(13, retire(3, 0, 40, 0x40050, END_FALL));
    bench.enable_all(10);
    if (cycle_before) {
      bench.sequence(11, {1, 2, 0, 1, 2, 3, 0});
      expect_clean("policy: fewest queued parcels", bench.run_all());
    } else {
      bench.sequence(11, {1, 2, 0, 1, 3, 2, 0});
      expect_error("policy: queued parcels of the PS cycle", bench.run_all(),
                   "predictor slot under fewest queued parcels");
    }
  }

  // A parcel moved into a retired entry leaves the next entry one parcel short
  for (bool moved : {true, false}) {
    PolicyBench bench({20, 16, 20, 20});
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_FTQ_PARCELS));
    bench.script.at(8, reg_write(kRegThreadEnable, 0x1));
    bench.predict(9, 0);
    bench.script.at(9, reg_write(kRegThreadEnable, 0));
    bench.script.at(10, slot(0, 0, 0x10000));
    bench.script.at(11, slot(0, 0, 0x10026));
    bench.script.at(12, retire(0, 0, 21, 0x1002A, END_FALL));
    bench.enable_all(14);
    bench.sequence(15, moved ? std::vector<unsigned>{0, 1} : std::vector<unsigned>{1, 0});
    const RefModel model = bench.run_all();
    if (moved) {
      expect_clean("policy: queued parcels after a moved parcel", model);
    } else {
      expect_error("policy: moved parcel counted twice", model, "predictor slot under fewest queued parcels");
    }
  }

  // A parcel moved into an entry stays there when predecode closes the next entry
  for (bool grown : {true, false}) {
    PolicyBench bench({20, 39, 40, 40});
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_FTQ_PARCELS));
    bench.script.at(7, reg_write(kRegThreadEnable, 0x1));
    bench.predict(8, 0);
    bench.script.at(8, reg_write(kRegThreadEnable, 0));
    bench.script.at(10, slot(0, 0, 0x10000));
    bench.script.at(11, slot(0, 0, 0x10026));
    bench.script.at(12, slot(0, 1, 0x1002A));
    bench.script.at(12, squash(0, false, 1, 2, END_FALL, 0x1002E));
    bench.script.at(12, restore(0, fold(fold(0, 0x10000), 0x10028), slot_ptr(0)));
    bench.script.at(12, request(0, 2, 0x1002E, fold(fold(0, 0x10000), 0x10028), true));
    bench.script.at(14, result(0, 2, 0x1002E, fold(fold(0, 0x10000), 0x10028), 16, 0x1004E, END_FALL, slot_ptr(0),
                               true));
    bench.enable_all(16);
    bench.index[0] = 3;
    bench.next[0] = 0x1004E;
    bench.history[0] = fold(fold(fold(0, 0x10000), 0x10028), 0x1002E);
    bench.sequence(17, grown ? std::vector<unsigned>{1, 0} : std::vector<unsigned>{0, 1});
    const RefModel model = bench.run_all();
    if (grown) {
      expect_clean("policy: queued parcels of a grown entry", model);
    } else {
      expect_error("policy: grown entry counted at its predicted length", model,
                   "predictor slot under fewest queued parcels");
    }
  }

  // The FTQ's extension grows the entry before its straddling instruction transfers, so the parcel
  // counts there once predecode has closed the next entry
  for (bool extended : {true, false}) {
    PolicyBench bench({20, 39, 40, 40});
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_FTQ_PARCELS));
    bench.script.at(7, reg_write(kRegThreadEnable, 0x1));
    bench.predict(8, 0);
    bench.script.at(8, reg_write(kRegThreadEnable, 0));
    bench.script.at(10, slot(0, 0, 0x10000));
    if (extended) {
      bench.script.at(11, extend(1, 0, 0));
    }
    bench.script.at(12, squash(0, false, 1, 2, END_FALL, 0x1002E));
    bench.script.at(12, restore(0, fold(fold(0, 0x10000), 0x10028), slot_ptr(0)));
    bench.script.at(12, request(0, 2, 0x1002E, fold(fold(0, 0x10000), 0x10028), true));
    bench.script.at(14, result(0, 2, 0x1002E, fold(fold(0, 0x10000), 0x10028), 16, 0x1004E, END_FALL, slot_ptr(0),
                               true));
    bench.enable_all(16);
    bench.index[0] = 3;
    bench.next[0] = 0x1004E;
    bench.history[0] = fold(fold(fold(0, 0x10000), 0x10028), 0x1002E);
    bench.sequence(17, {1, 0});
    bench.script.at(22, slot(0, 0, 0x10026));
    bench.script.at(23, slot(0, 1, 0x1002A));
    const RefModel model = bench.run_all();
    if (extended) {
      expect_clean("policy: queued parcels of an entry extended before its straddle transfers", model);
    } else {
      expect_error("policy: extension left out of the queued parcels", model,
                   "predictor slot under fewest queued parcels");
    }
  }

  // An extension must name a predicted fall-through end before a predicted entry
  {
    PolicyBench bench;
    bench.script.at(5, reg_write(kRegCtrl, PRED_POLICY_FTQ_PARCELS));
    bench.script.at(8, extend(0, 2, 1));
    expect_error("policy: extension of an entry that is not live", bench.run_all(), "FTQ extends entry 1");
  }

  // A CTRL write in cycle n first rules the PS pick of cycle n + 1
  for (bool on_time : {true, false}) {
    PolicyBench bench;
    for (uint64_t cycle = 0; cycle < PolicyBench::kCycles; ++cycle) {
      bench.script.at(cycle, icounts(1, 3, 3, 5));
    }
    bench.script.at(12, reg_write(kRegCtrl, PRED_POLICY_ICOUNT | 0xFFFFFFF8u));
    bench.enable_all(10);
    if (on_time) {
      bench.sequence(11, {0, 1, 2, 0, 1});
      expect_clean("policy: CTRL write rules the next PS pick", bench.run_all());
    } else {
      bench.sequence(11, {0, 1, 2, 3, 1});
      expect_error("policy: CTRL write a cycle late", bench.run_all(), "predictor slot under ICOUNT");
    }
  }

  // Two predecode restarts of one cycle: the lower thread takes P1 over the pick, the other is picked next
  for (unsigned variant = 0; variant < 3; ++variant) {
    PolicyBench bench;
    bench.enable_all(10);
    bench.predict(11, 0);
    bench.restart(12, variant == 1 ? 13 : 12, 2, 0x30400);
    bench.restart(12, variant == 1 ? 12 : 13, 3, 0x40400);
    if (variant == 2) {
      bench.script.at(13, no_request());
      bench.script.at(15, no_result());
    }
    bench.predict(14, 0);
    bench.predict(15, 1);
    bench.script.at(15, reg_write(kRegThreadEnable, 0));
    const unsigned masks[] = {0xF, 0x2, 0x2, 0x3, 0x6};
    for (unsigned step = 0; step < 5; ++step) {
      bench.script.at(11 + step, eligible(masks[step]));
    }
    const RefModel model = run(bench.script, PolicyBench::kCycles, pred_checked());
    if (variant == 0) {
      expect_clean("policy: bus restarts by thread, then the picked restart", model);
    } else if (variant == 1) {
      expect_error("policy: bus restart of the higher thread first", model, "P1 holds predict restart t3");
    } else {
      expect_error("policy: picked restart not started", model,
                   "expected predict restart t3 (forced 0, override case 1)");
    }
  }

  // A picked restart squashed again leaves P1 empty for the restart it passed over
  for (bool held : {true, false}) {
    PolicyBench bench;
    bench.enable_all(10);
    bench.predict(11, 0);
    bench.restart(12, 12, 1, 0x20400);
    bench.restart(12, 14, 3, 0x40400);
    bench.squash_only(12, 2, 0x30400);
    bench.restart(13, 15, 2, 0x30800);
    bench.script.at(15, reg_write(kRegThreadEnable, 0));
    const unsigned masks[] = {0xF, 0x0, 0x0, 0x1, 0x3};
    for (unsigned step = 0; step < 5; ++step) {
      bench.script.at(11 + step, eligible(masks[step]));
    }
    if (!held) {
      bench.script.at(13, request(3, 1, 0x40400, fold(0, 0x40000), true));
    }
    const RefModel model = run(bench.script, PolicyBench::kCycles, pred_checked());
    if (held) {
      expect_clean("policy: P1 held empty for a passed-over restart", model);
    } else {
      expect_error("policy: passed-over restart on the bus cycle", model,
                   "expected idle t0 (forced 0, override case 2)");
    }
  }

  // Forced training with no eligible thread, then an ordinary one while P1 trains
  for (bool right : {true, false}) {
    PolicyBench bench;
    bench.script.at(8, train_offer(true, false));
    bench.script.at(9, train_offer(true, false));
    bench.script.at(10, train_offer(true, true));
    bench.script.at(9, train_slot(SLOT_TRAIN_READ, true));
    bench.script.at(10, train_slot(SLOT_TRAIN_WRITE, !right));
    const RefModel model = run(bench.script, 14, pred_checked());
    if (right) {
      expect_clean("policy: forced training, then an unforced one", model);
    } else {
      expect_error("policy: forced flag on a slot not forced", model, "forced 1), expected train-write");
    }
  }

  fetch_cases();
  issue_cases();
}

}  // namespace

int main() {
  verbose = std::getenv("REF_MODEL_VERBOSE") != nullptr;
  std::printf("reference model self-test\n");

  // Check streams, history and return stack on the correct path
  {
    const RefModel model = run(basic(), 16);
    expect_clean("basic stream sequence", model);
    const Figures figures = model.figures();
    expect_value("thread start latency", model, figures.start_latency.max, 5);
  }
  {
    Script script = basic();
    script.at(10, [](CycleObs& obs) { obs.pred_result.history ^= 1; });
    expect_error("wrong history at P3", run(script, 16), "P3 write of entry 2 has history");
  }
  {
    Script script = basic();
    script.at(8, [](CycleObs& obs) { obs.pred_req.history ^= 4; });
    script.at(10, [](CycleObs& obs) { obs.pred_result.history ^= 4; });
    expect_error("wrong history at P1", run(script, 16), "prediction entry 2");
  }
  {
    Script script = basic();
    script.at(10, [](CycleObs& obs) { obs.pred_result.target = 0x200c; });
    expect_error("wrong return target", run(script, 16), "return predicted for entry 2");
  }
  {
    Script script = basic();
    script.at(10, [](CycleObs& obs) { obs.live_top[0] = slot_ptr(0); });
    expect_error("wrong checkpoint top", run(script, 16), "checkpoints top");
  }
  {
    Script script = basic();
    script.at(8, [](CycleObs& obs) { obs.pred_req.start = 0x3002; });
    script.at(10, [](CycleObs& obs) { obs.pred_result.start = 0x3002; });
    expect_error("wrong next start", run(script, 16), "prediction entry 2 start 0x3002");
  }

  // Restore after a back-end redirect
  {
    const RefModel model = run(mispredict(), 22);
    expect_clean("mispredict restore", model);
    const Figures figures = model.figures();
    expect_value("redirect latency", model, figures.redirect_latency.max, 5);
  }
  {
    Script script = mispredict();
    script.at(15, [](CycleObs& obs) { obs.restore[0].history ^= 0x10; });
    expect_error("wrong restored history", run(script, 22), "restores history");
  }
  {
    Script script = mispredict();
    script.at(15, restore(0, fold(fold(fold(0, 0x1000), 0x2000), 0x3000), node_ptr(1)));
    expect_error("wrong restored top", run(script, 22), "restores top node(1)");
  }
  {
    Script script = mispredict();
    script.at(19, [](CycleObs& obs) { obs.slot[0].pc = 0x2008; });
    expect_error("first slot after redirect", run(script, 22), "first slot of entry 3 after a redirect");
  }
  {
    Script script = mispredict();
    script.at(18, slot(0, 2, 0x3004));
    expect_error("stale slot after back-end squash", run(script, 22), "after a back-end redirect");
  }
  {
    Script script = mispredict();
    script.at(15, [](CycleObs& obs) { obs.squash[0].index = 1; });
    expect_error("squash entry differs from redirect", run(script, 22), "squash names entry 1");
  }
  {
    Script script = mispredict();
    script.at(15, [](CycleObs& obs) { obs.squash[0] = SquashObs(); });
    expect_error("redirect without squash", run(script, 22), "raised no squash");
  }
  {
    Script script = basic();
    script.at(14, squash(0, true, 2, 6, END_RET, 0x2010));
    expect_error("back-end squash without redirect", run(script, 16), "no back-end redirect");
  }
  {
    Script script = mispredict();
    const unsigned h4 = fold(fold(fold(fold(0, 0x1000), 0x2000), 0x3000), 0x2008);
    script.at(14, request(0, 4, 0x2028, h4));
    script.at(16, result(0, 4, 0x2028, h4, 4, 0x2030, END_FALL, slot_ptr(0)));
    expect_error("write in the squash cycle", run(script, 22), "without a live P1");
  }

  // Rewrite of a retired call's node
  {
    Script script = retire_call(10);
    script.at(10, result(0, 2, 0x4040, fold(fold(0, 0x1000), 0x4000), 2, 0x1008, END_RET, slot_ptr(1)));
    expect_clean("retired call rewrite, slot", run(script, 13));
  }
  {
    Script script = retire_call(10);
    script.at(10, result(0, 2, 0x4040, fold(fold(0, 0x1000), 0x4000), 2, 0x1008, END_RET, node_ptr(0)));
    expect_clean("retired call rewrite, node in its cycle", run(script, 13));
  }
  {
    Script script = retire_call(9);
    script.at(10, result(0, 2, 0x4040, fold(fold(0, 0x1000), 0x4000), 2, 0x1008, END_RET, node_ptr(0)));
    expect_error("retired call rewrite missed", run(script, 13), "checkpoints top node(0)");
  }
  {
    Script script = retire_call(9);
    script.at(10, result(0, 2, 0x4040, fold(fold(0, 0x1000), 0x4000), 2, 0x1010, END_RET, slot_ptr(1)));
    expect_error("committed return value", run(script, 13), "holds 0x1008");
  }

  // Resolved call in an entry whose start moved by one parcel
  {
    const RefModel model = run(moved_call(0x1054), 14);
    expect_clean("predecode call after moved start", model);
    expect_value("predecode redirect cost", model, model.figures().predecode_cost.max, 2);
  }
  {
    expect_error("return address from the original start", run(moved_call(0x1052), 14),
                 "return predicted for entry 2 targets 0x1052");
  }
  {
    Script script = moved_call(0x1054);
    script.at(8, [](CycleObs& obs) { obs.slot[0].pc = 0x1042; });
    expect_error("first slot off the entry start", run(script, 14), "first slot of entry 1 has pc 0x1042");
  }

  // Redirect and retirement of one entry in one cycle
  {
    expect_clean("same-cycle retire and redirect, slot", run(same_cycle_call(slot_ptr(1)), 15));
    expect_clean("same-cycle retire and redirect, node", run(same_cycle_call(node_ptr(0)), 15));
    expect_error("same-cycle retire and redirect, wrong top", run(same_cycle_call(slot_ptr(0)), 15),
                 "restores top slot(0)");
  }

  // Slot order and liveness
  {
    Script script = basic();
    script.at(12, [](CycleObs& obs) { obs.slot[0].ftq_index = 5; });
    expect_error("slot of a dead entry", run(script, 16), "not a live entry");
  }
  {
    Script script = basic();
    script.at(9, [](CycleObs& obs) { obs.slot[1] = SlotObs(); });
    script.at(9, [](CycleObs& obs) { obs.slot[0] = SlotObs(); });
    expect_error("slot skips an entry", run(script, 16), "after a slot of entry 0");
  }
  {
    Script script = basic();
    script.at(12, slot(1, 0, 0x8000));
    expect_error("slot of a stopped thread", run(script, 16), "while the thread is stopped");
  }
  {
    Script script = basic();
    script.at(12, [](CycleObs& obs) { obs.be_ready = 0; });
    script.at(13, slot(0, 2, 0x3000));
    expect_clean("slot held by back-end ready", run(script, 16));
  }

  // Retirement order
  {
    Script script = basic();
    script.at(14, retire(0, 1, 4, 0x3000, END_CALL));
    expect_error("retirement out of order", run(script, 16), "oldest live entry is 0");
  }
  {
    Script script = basic();
    script.at(14, retire(0, 0, 8, 0x2000, END_JUMP));
    script.at(15, retire(0, 1, 4, 0x3000, END_CALL));
    expect_clean("retirements in order", run(script, 17));
  }

  // Prediction pipeline
  {
    Script script = basic();
    script.at(6, request(0, 2, 0x3000, 0));
    expect_error("two predictions of one thread", run(script, 16), "second prediction");
  }
  {
    Script script = basic();
    script.at(5, eligible(0));
    expect_error("prediction of an ineligible thread", run(script, 16), "not in obs_pred_eligible");
  }
  {
    Script script = basic();
    script.at(7, no_result());
    expect_error("prediction not written", run(script, 16), "was not written");
  }
  {
    Script script = basic();
    script.at(15, result(0, 4, 0x2028, 0, 4, 0x2030, END_FALL, slot_ptr(0)));
    expect_error("write without request", run(script, 16), "without a live P1");
  }
  {
    Script script = basic();
    script.at(6, eligible(1));
    expect_error("eligible while in flight", run(script, 16), "eligible with a prediction in P2 or P3");
  }
  {
    Script script = basic();
    script.at(2, eligible(2));
    expect_error("eligible before start", run(script, 16), "eligible while stopped");
  }

  // Eligibility with the enables known
  {
    Script script = basic();
    for (uint64_t cycle = 0; cycle < 18; ++cycle) {
      script.at(cycle, enable(0xF));
    }
    for (uint64_t cycle = 14; cycle < 18; ++cycle) {
      script.at(cycle, eligible(1));
      script.at(cycle, train(true));
    }
    expect_clean("eligibility rule", run(script, 18));
    Script unforced = script;
    unforced.at(15, train(false));
    expect_error("unforced training ahead of an eligible thread", run(unforced, 18), "P1 slot kind 2 (forced 0)");
    Script idle = script;
    idle.at(15, no_request());
    expect_error("idle P1 with an eligible thread", run(idle, 18), "P1 slot kind 0");
    script.at(16, eligible(0));
    expect_error("eligible thread not flagged", run(script, 18), "but not eligible");
  }
  {
    Script script = basic();
    for (uint64_t cycle = 14; cycle < 16; ++cycle) {
      script.at(cycle, eligible(0x7));
      script.at(cycle, train(true));
    }
    script.at(14, [](CycleObs& obs) { obs.thread_enable = -1; });
    expect_error("forced training with three eligible", run(script, 16), "with threads 7 eligible");
  }
  {
    Script script = basic();
    for (uint64_t cycle = 14; cycle < 18; ++cycle) {
      script.at(cycle, enable(0xE));
      script.at(cycle, eligible(1));
    }
    expect_error("eligible while disabled", run(script, 18), "eligible while disabled");
  }

  // Full queue
  {
    expect_clean("full queue restart after retirement", run(full_queue(54), 58));
    expect_error("restart without a free entry", run(full_queue(52), 58), "with no free entry");
    expect_error("restart not granted", run(full_queue(55), 58), "not given to the pending restart");
    expect_error("restart in the cycle its entry came free", run(full_queue(53), 58),
                 "without being picked or on the squash bus");
    Script script = full_queue(54);
    script.at(50, [](CycleObs& obs) { obs.redirect = RedirectObs(); });
    script.at(51, [](CycleObs& obs) { obs.squash[0] = SquashObs(); });
    script.at(51, request(0, 0, 0x2000, 0));
    expect_error("prediction with sixteen live entries", run(script, 58), "with 16 live entries");
    expect_clean("full queue, oldest entry redirected and retired in its squash cycle",
                 run(full_queue_oldest_redirect(true), 58));
    expect_error("full queue, squash restores the waiting restart's entry",
                 run(full_queue_oldest_redirect(false), 58), "restores history");
  }

  // Restart order
  {
    Script script;
    start(script, 1, 0, 0x1000);
    start(script, 2, 1, 0x8000);
    script.at(4, result(0, 0, 0x1000, 0, 4, 0x1008, END_FALL, slot_ptr(0), true));
    script.at(5, result(1, 0, 0x8000, 0, 4, 0x8008, END_FALL, slot_ptr(0), true));
    expect_clean("restarts by age", run(script, 7));
    script.at(2, no_request());
    script.at(4, no_result());
    expect_error("younger restart first", run(script, 7), "ahead of the older restart of thread 0");
  }

  // Squash of the restart that PS picked
  {
    const unsigned h0 = fold(0, 0x2000);
    const unsigned h3 = fold(0, 0xc000);
    const RefModel model = run(passed_over(true, Kill::Predecode), 19);
    expect_clean("picked restart squashed, passed-over restart next", model);
    expect_value("empty slot ahead of the passed-over restart", model,
                 model.figures().coverage.passed_over_restarts, 1);
    Script early = passed_over(true, Kill::Predecode);
    early.at(13, request(3, 1, 0xd000, h3, true));
    expect_error("passed-over restart in the squash cycle", run(early, 19), "expected an empty slot");
    Script bus = passed_over(true, Kill::Predecode);
    bus.at(13, request(0, 1, 0x3000, h0, true));
    expect_error("bus restart ahead of a passed-over restart", run(bus, 19), "expected an empty slot");
    Script late = passed_over(true, Kill::Predecode);
    late.at(14, no_request());
    expect_error("passed-over restart not granted next", run(late, 19),
                 "thread 3: P1 slot kind 0 not given to the pending restart of entry 1");
    Script order = passed_over(true, Kill::Predecode);
    order.at(14, request(0, 1, 0x3000, h0, true));
    order.at(15, request(3, 1, 0xd000, h3, true));
    expect_error("bus restart ahead of the passed-over one next cycle", run(order, 19),
                 "restart granted ahead of the older restart of thread 3");
  }
  {
    expect_clean("picked restart squashed, bus restart takes P1", run(passed_over(false, Kill::Predecode), 17));
    Script idle = passed_over(false, Kill::Predecode);
    idle.at(13, no_request());
    expect_error("slot left empty with no passed-over restart", run(idle, 17),
                 "thread 0: P1 slot kind 0 not given to the pending restart of entry 1");
  }
  {
    expect_clean("back-end redirect, pick skips the thread's restart", run(passed_over(true, Kill::Restart), 18));
    Script idle = passed_over(true, Kill::Restart);
    idle.at(13, no_request());
    expect_error("back-end redirect, slot left empty", run(idle, 18),
                 "thread 3: P1 slot kind 0 not given to the pending restart of entry 1");
    Script bus = passed_over(true, Kill::Restart);
    bus.at(13, request(0, 0, 0x3000, 0, true));
    expect_error("back-end redirect, its restart ahead of the picked one", run(bus, 18),
                 "restart granted ahead of the older restart of thread 3");
    expect_clean("back-end redirect, its restart takes P1", run(passed_over(false, Kill::Restart), 17));
    expect_clean("thread stop, pick skips the thread's restart", run(passed_over(true, Kill::Stop), 17));
  }
  {
    expect_clean("thread stop, eligible thread takes P1", run(passed_over(false, Kill::Stop), 17));
    Script idle = passed_over(false, Kill::Stop);
    idle.at(13, no_request());
    idle.at(15, no_result());
    expect_error("empty slot with a thread eligible and no pick killed", run(idle, 17),
                 "P1 slot kind 0 (forced 0) with threads 8 eligible");
  }
  {
    Script script = passed_over(false, Kill::Restart);
    const unsigned h3 = fold(0, 0xc000);
    script.at(20, request(3, 1, 0xc008, h3));
    script.at(22, result(3, 1, 0xc008, h3, 4, 0xc010, END_FALL, slot_ptr(0)));
    script.at(23, slot(3, 1, 0xc008));
    script.at(26, squash(3, false, 1, 2, END_JUMP, 0xe000));
    script.at(26, restore(3, fold(h3, 0xc008), slot_ptr(0)));
    script.at(26, eligible(0x2));
    script.at(26, request(3, 2, 0xe000, fold(h3, 0xc008), true));
    expect_clean("predecode squash of the picked thread, its restart takes P1", run(script, 28));
    Script idle = script;
    idle.at(26, no_request());
    expect_error("predecode squash of the picked thread, slot left empty", run(idle, 28),
                 "not given to the pending restart of entry 2");
  }

  // Restarts cancelled by a back-end redirect on the port
  {
    expect_clean("back-end redirect beside its thread's predecode restart, other restart takes P1",
                 run(cancelled_restart(), 16));
    Script doomed = cancelled_restart();
    doomed.at(11, request(1, 1, 0x9000, fold(0, 0x8000), true));
    expect_error("back-end redirect beside its thread's predecode restart, doomed restart takes P1",
                 run(doomed, 16), "restart granted ahead of the older restart of thread 2");
    Script idle = cancelled_restart();
    idle.at(11, no_request());
    expect_error("back-end redirect beside its thread's predecode restart, slot left empty", run(idle, 16),
                 "thread 2: P1 slot kind 0 not given to the pending restart of entry 1");
  }

  // Predictor miss rule
  {
    Script script = basic();
    script.at(13, result(0, 3, 0x2008, fold(fold(fold(0, 0x1000), 0x2000), 0x3000), 28, 0x2040, END_FALL,
                         slot_ptr(0), false, kProviderNone));
    expect_clean("fall-through on a miss", run(script, 16));
    script.at(13, [](CycleObs& obs) { obs.pred_result.length = 12; });
    expect_error("wrong fall-through length", run(script, 16), "expected a fall-through of 28");
  }

  // Thread stop and reset
  {
    Script script = basic();
    script.at(14, redirect(0, CAUSE_THREAD_STOP, 0, 0));
    script.at(15, squash(0, true, 0, 0, END_FALL, 0, true, true));
    expect_clean("thread stop", run(script, 18));
    script.at(17, slot(0, 0, 0x1000));
    expect_error("slot after stop", run(script, 18), "while the thread is stopped");
  }
  {
    Script script = basic();
    script.at(9, reset());
    script.at(10, reset());
    script.at(12, [](CycleObs& obs) { obs.slot[0] = SlotObs(); });
    expect_error("reset in mid-traffic", run(script, 16), "prediction in P1 while the thread is stopped");
  }
  {
    Script script;
    Script first = basic();
    for (auto& cycle : first.edits) {
      if (cycle.first < 7) {
        for (Edit& edit : cycle.second) {
          script.at(cycle.first, edit);
        }
      }
    }
    script.at(7, reset());
    Script second = basic();
    for (auto& cycle : second.edits) {
      for (Edit& edit : cycle.second) {
        script.at(cycle.first + 10, edit);
      }
    }
    expect_clean("restart after reset", run(script, 27));
  }

  // Fetch checks and the wait bound
  {
    Script script = basic();
    script.at(12, fetch(0, 0, 9, 0x100));
    expect_error("fetch of a dead entry", run(script, 16), "fetch request for entry 9");
  }
  {
    Script script = basic();
    for (uint64_t cycle = 3; cycle <= 20; ++cycle) {
      script.at(cycle, fetchable(1));
    }
    script.at(10, fetch(1, 0, 2, 0x180));
    const RefModel model = run(script, 24);
    expect_value("fetch wait bound", model, model.figures().fetch_wait_max[0], 10);
  }
  {
    Script script = basic();
    script.at(2, fetchable(1));
    expect_error("fetchable while squashed", run(script, 16), "fetchable in a cycle of its own redirect");
  }
  {
    Script script = basic();
    script.at(1, fetchable(1));
    expect_error("fetchable beside its redirect", run(script, 16), "fetchable in a cycle of its own redirect");
  }

  // Throughput window and predictor use
  {
    Options options = quiet();
    options.warmup_slots = 3;
    options.window_threads = 1;
    options.check_eligibility = false;
    Script script = basic();
    script.at(12, eligible(0xD));
    script.at(13, eligible(0xD));
    script.at(14, redirect(0, CAUSE_THREAD_STOP, 0, 0));
    script.at(15, squash(0, true, 0, 0, END_FALL, 0, true, true));
    const RefModel model = run(script, 18, options);
    const Figures figures = model.figures();
    expect_value("window start", model, figures.window_start, 10);
    expect_value("window end", model, figures.window_end, 14);
    expect_value("throughput", model, figures.throughput, 0.25);
    expect_value("predictor use", model, figures.predictor_use, 0.0);
    expect_value("predictor use, literal", model, figures.predictor_use_literal, 0.5);
  }

  policy_cases();

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
