// Monitor of the top's observation nets

#include "monitor.h"

namespace tb {

namespace {

// Enable changes reach the predictor and fetch selection within this many cycles
constexpr uint64_t kEnableLatency = 2;

unsigned window_bank(uint64_t window) { return static_cast<unsigned>(window & 3); }

}  // namespace

void Monitor::reset() {
  expected_ = Redirect();
  pipeline_ = {};
  fetched_before_ = 0;
}

void Monitor::observe(uint64_t cycle, const Observation& observation, const Redirect& sent, unsigned enables,
                      uint64_t enables_changed) {
  checker_.set_cycle(cycle);
  unsigned disabled = 0;
  if (cycle > enables_changed + kEnableLatency) {
    disabled = ~enables & ((1u << kThreads) - 1);
  }
  check_squashes(observation);
  check_predictor(observation, disabled);
  check_fetch(observation, disabled);
  check_stop(observation, sent);
  expected_ = sent;
}

// A back-end redirect in cycle 0 is on the squash bus in cycle 1, exactly
void Monitor::check_squashes(const Observation& observation) {
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Squash& squash = observation.squash[thread];
    bool expected = expected_.valid && expected_.thread == thread;
    if (!expected) {
      checker_.check(!(squash.valid && squash.backend), "thread %u: back-end squash without a redirect", thread);
      if (squash.valid && !squash.backend) {
        ++stats_.predecode_squashes;
      }
      continue;
    }
    ++stats_.backend_squashes;
    if (!checker_.check(squash.valid && squash.backend, "thread %u: no back-end squash after %s redirect", thread,
                        cause_name(expected_.cause))) {
      continue;
    }
    bool flush = expected_.cause == CAUSE_THREAD_START || expected_.cause == CAUSE_THREAD_STOP;
    checker_.check(squash.flush == flush, "thread %u: squash flush %d after %s", thread, squash.flush,
                   cause_name(expected_.cause));
    checker_.check(squash.stop == (expected_.cause == CAUSE_THREAD_STOP), "thread %u: squash stop %d after %s",
                   thread, squash.stop, cause_name(expected_.cause));
    if (expected_.cause == CAUSE_THREAD_STOP) {
      continue;
    }
    checker_.check(squash.target == expected_.target, "thread %u: squash target %s, expected %s", thread,
                   hex(squash.target).c_str(), hex(expected_.target).c_str());
    if (flush) {
      continue;
    }
    unsigned end_type = expected_.cause == CAUSE_TRAP ? END_TRAP : expected_.end_type;
    checker_.check(squash.index == expected_.ftq_index, "thread %u: squash index %u, expected %u", thread,
                   squash.index, expected_.ftq_index);
    checker_.check(squash.length == expected_.length, "thread %u: squash length %u, expected %u", thread,
                   squash.length, expected_.length);
    checker_.check(squash.end_type == end_type, "thread %u: squash end %s, expected %s", thread,
                   end_type_name(squash.end_type), end_type_name(end_type));
  }
}

// One prediction per thread in P1 to P3, each P1 reaching P3 unless squashed
void Monitor::check_predictor(const Observation& observation, unsigned disabled) {
  Prediction& in_p2 = pipeline_[1];
  Prediction& in_p3 = pipeline_[2];
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    if (!observation.squash[thread].valid) {
      continue;
    }
    for (Prediction* prediction : {&in_p2, &in_p3}) {
      if (prediction->valid && prediction->request.thread == thread) {
        prediction->killed = true;
      }
    }
  }

  const PredResult& result = observation.pred_result;
  bool live_p3 = in_p3.valid && !in_p3.killed;
  checker_.check(result.valid == live_p3, "P3 result valid %d, expected %d", result.valid, live_p3);
  if (result.valid && live_p3) {
    const PredRequest& request = in_p3.request;
    checker_.check(result.thread == request.thread && result.index == request.index &&
                       result.start == request.start && result.history == request.history &&
                       result.restart == request.restart,
                   "P3 result (thread %u entry %u start %s) differs from its P1 (thread %u entry %u start %s)",
                   result.thread, result.index, hex(result.start).c_str(), request.thread, request.index,
                   hex(request.start).c_str());
  }

  const PredRequest& request = observation.pred_req;
  unsigned eligible = observation.pred_eligible;
  unsigned eligible_count = static_cast<unsigned>(__builtin_popcount(eligible));
  checker_.check((eligible & disabled) == 0, "disabled threads %x eligible for prediction", eligible & disabled);
  // Allow an empty slot only when a predecode squash of this cycle may have killed the pick
  bool killed = false;
  for (const Squash& squash : observation.squash) {
    killed |= squash.valid && !squash.backend;
  }
  if (eligible_count >= 3) {
    checker_.check(request.kind == SLOT_PREDICT || (request.kind == SLOT_IDLE && killed),
                   "P1 slot kind %u with %u threads eligible", request.kind, eligible_count);
  }
  if (request.kind == SLOT_TRAIN_READ || request.kind == SLOT_TRAIN_WRITE) {
    ++stats_.trainings;
    checker_.check(!request.train_forced || eligible_count <= 2, "forced training with %u threads eligible",
                   eligible_count);
  }
  Prediction started;
  if (request.kind == SLOT_PREDICT) {
    ++stats_.predictions;
    unsigned thread = request.thread;
    for (const Prediction* older : {&in_p2, &in_p3}) {
      checker_.check(!(older->valid && !older->killed && older->request.thread == thread),
                     "thread %u starts a prediction with one in flight", thread);
    }
    if (!request.restart) {
      checker_.check((eligible >> thread) & 1, "thread %u predicts while not eligible", thread);
    }
    started.valid = true;
    started.request = request;
  }
  pipeline_[2] = pipeline_[1];
  pipeline_[1] = started;
}

// Two fetch requests use two banks, and a thread's pair are consecutive windows
void Monitor::check_fetch(const Observation& observation, unsigned disabled) {
  const FetchRequest& first = observation.fetch_req[0];
  const FetchRequest& second = observation.fetch_req[1];
  for (const FetchRequest* request : {&first, &second}) {
    if (request->valid) {
      ++stats_.fetches;
      checker_.check(request->restart || !((disabled >> request->thread) & 1),
                     "disabled thread %u issues a fetch", request->thread);
    }
  }
  if (first.valid && second.valid) {
    checker_.check(window_bank(first.window) != window_bank(second.window), "both fetch ports use bank %u",
                   window_bank(first.window));
    // One thread's pair is two consecutive windows of one entry, or an entry's last window and the next
    // entry's first window at any address; the ports may hold them in either order
    if (first.thread == second.thread) {
      auto follows = [](const FetchRequest& older, const FetchRequest& younger) {
        if (younger.index == older.index) {
          return younger.window == older.window + 1;
        }
        return younger.index == (older.index + 1) % kFtqDepth;
      };
      checker_.check(follows(first, second) || follows(second, first),
                     "thread %u fetches entry %u window %s and entry %u window %s in one cycle", first.thread,
                     first.index, hex(first.window << 5).c_str(), second.index, hex(second.window << 5).c_str());
    }
  }
}

// Count the stops that meet a window in F1. A stop on the port removes its thread's claims in its own cycle, so
// no window of the thread may issue then.
void Monitor::check_stop(const Observation& observation, const Redirect& sent) {
  unsigned fetched = 0;
  for (const FetchRequest& request : observation.fetch_req) {
    fetched |= request.valid ? 1u << request.thread : 0;
  }
  if (sent.valid && sent.cause == CAUSE_THREAD_STOP) {
    ++stats_.stops;
    checker_.check(!((fetched >> sent.thread) & 1), "thread %u: window on fetch_req in the cycle of its stop",
                   sent.thread);
    stats_.fetching_stops += (fetched_before_ >> sent.thread) & 1;
  }
  fetched_before_ = fetched;
}

}  // namespace tb
