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

// Sixteen live entries, then a redirect on the youngest
Script full_queue(uint64_t restart_cycle) {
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
  const unsigned restored = fold(h15, youngest);
  script.at(50, redirect(0, CAUSE_MISPREDICT, 15, 0x9000, END_JUMP, 2));
  script.at(51, squash(0, true, 15, 2, END_JUMP, 0x9000));
  script.at(51, restore(0, restored, slot_ptr(0)));
  script.at(53, retire(0, 0, 2, 0x1100, END_JUMP));
  script.at(restart_cycle, request(0, 0, 0x9000, restored, true));
  script.at(restart_cycle + 2, result(0, 0, 0x9000, restored, 4, 0x9008, END_FALL, slot_ptr(0), true));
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

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
