// Fetch unit reference model

#include "ref_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace mnu_ref {

namespace {

constexpr unsigned kHistMask = (1u << kHistBits) - 1;

unsigned wrap(unsigned index) { return index % kFtqDepth; }

unsigned slot_below(unsigned slot) { return (slot + kRasDepth - 1) % kRasDepth; }

unsigned slot_above(unsigned slot) { return (slot + 1) % kRasDepth; }

bool is_call(unsigned end_type) { return end_type == END_CALL || end_type == END_ICALL; }

// Resolved end type of a back-end redirect as the squash bus carries it
unsigned effective_end(unsigned cause, unsigned end_type) {
  switch (cause) {
    case CAUSE_MISPREDICT:
      return end_type;
    case CAUSE_TRAP:
    case CAUSE_TRAP_RETURN:
      return END_TRAP;
    default:
      return END_FALL;
  }
}

unsigned popcount(unsigned value) {
  unsigned count = 0;
  for (; value; value &= value - 1) {
    ++count;
  }
  return count;
}

std::string hex(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof(buffer), "0x%llx", static_cast<unsigned long long>(value));
  return buffer;
}

}  // namespace

unsigned hist_next(unsigned history, uint64_t start) {
  return ((history << 2) ^ static_cast<unsigned>(start >> 1)) & kHistMask;
}

void Spread::add(unsigned value, unsigned limit) {
  min = count ? std::min(min, value) : value;
  max = count ? std::max(max, value) : value;
  ++count;
  sum += value;
  if (value > limit) {
    ++over_limit;
  }
}

RefModel::RefModel(const Options& options) : options_(options) {
  for (Thread& thread : threads_) {
    clear_thread(thread);
  }
}

// ---------------------------------------------------------------------------
// Messages

void RefModel::error(int thread, const char* format, ...) {
  ++error_count_;
  if (errors_.size() >= options_.max_messages) {
    return;
  }
  char body[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(body, sizeof(body), format, args);
  va_end(args);
  char line[2200];
  if (thread >= 0) {
    std::snprintf(line, sizeof(line), "cycle %llu: thread %d: %s", static_cast<unsigned long long>(cycle_),
                  thread, body);
  } else {
    std::snprintf(line, sizeof(line), "cycle %llu: %s", static_cast<unsigned long long>(cycle_), body);
  }
  errors_.emplace_back(line);
}

bool RefModel::check(bool ok, int thread, const char* format, ...) {
  ++checks_;
  if (ok) {
    return true;
  }
  char body[2048];
  va_list args;
  va_start(args, format);
  std::vsnprintf(body, sizeof(body), format, args);
  va_end(args);
  error(thread, "%s", body);
  return false;
}

std::vector<std::string> RefModel::take_new_errors() {
  std::vector<std::string> fresh(errors_.begin() + static_cast<std::ptrdiff_t>(errors_taken_), errors_.end());
  errors_taken_ = errors_.size();
  return fresh;
}

std::string RefModel::text(RasPointer pointer) {
  char buffer[32];
  std::snprintf(buffer, sizeof(buffer), "%s(%u)", pointer.node ? "node" : "slot", pointer.index);
  return buffer;
}

// ---------------------------------------------------------------------------
// Thread state helpers

void RefModel::clear_thread(Thread& thread) {
  const uint64_t delivered = thread.delivered;
  const unsigned wait_max = thread.wait_max;
  thread = Thread();
  thread.delivered = delivered;
  thread.wait_max = wait_max;
}

// Entries that hold an FTQ slot for the free rule (a restart entry before its P3 does not)
unsigned RefModel::counted(const Thread& thread) const {
  unsigned count = 0;
  for (const Entry& entry : thread.entries) {
    if (entry.state != EntryState::Open) {
      ++count;
    }
  }
  return count;
}

RefModel::Entry* RefModel::find(Thread& thread, unsigned index) {
  for (Entry& entry : thread.entries) {
    if (entry.index == index) {
      return &entry;
    }
  }
  return nullptr;
}

uint32_t RefModel::live_mask(const Thread& thread) const {
  uint32_t mask = 0;
  for (const Entry& entry : thread.entries) {
    mask |= 1u << entry.index;
  }
  return mask;
}

bool RefModel::inflight(unsigned thread) const {
  return (p2_.valid && p2_.thread == thread) || (p3_.valid && p3_.thread == thread);
}

// ---------------------------------------------------------------------------
// Return stack

RasPointer RefModel::link(const Thread& thread, RasPointer pointer) const {
  if (pointer.node) {
    return thread.nodes[pointer.index % kFtqDepth].link;
  }
  return RasPointer{false, slot_below(pointer.index)};
}

bool RefModel::value(const Thread& thread, RasPointer pointer, uint64_t& addr) const {
  if (pointer.node) {
    const Node& node = thread.nodes[pointer.index % kFtqDepth];
    addr = node.addr;
    return node.valid && node.known;
  }
  addr = thread.ras_value[pointer.index % kRasDepth];
  return thread.ras_valid[pointer.index % kRasDepth];
}

// Point every reference to a retired call's node at its committed slot
void RefModel::rewrite(unsigned id, unsigned node, unsigned slot) {
  Thread& thread = threads_[id];
  const RasPointer from{true, node};
  const RasPointer to{false, slot};
  auto swap = [&](RasPointer& pointer) {
    if (pointer == from) {
      pointer = to;
    }
  };
  swap(thread.top);
  swap(thread.deferred_entry.top);
  swap(thread.retired.top);
  for (Entry& entry : thread.entries) {
    swap(entry.top);
  }
  for (Node& other : thread.nodes) {
    swap(other.link);
  }
  thread.nodes[node].valid = false;
  rewrites_.push_back(Rewrite{now_, id, node, slot});
}

// Restart deadline order: a back-end restart is due in its squash cycle and a predecode restart one cycle later.
// Earlier deadline first, then back end before predecode, then lower thread.
bool RefModel::older(const Restart& a, unsigned first, const Restart& b, unsigned second) {
  const uint64_t due_a = a.since + (a.backend ? 0 : 1);
  const uint64_t due_b = b.since + (b.backend ? 0 : 1);
  if (due_a != due_b) {
    return due_a < due_b;
  }
  if (a.backend != b.backend) {
    return a.backend;
  }
  return first < second;
}

bool RefModel::older(unsigned first, unsigned second) const {
  return older(threads_[first].restart, first, threads_[second].restart, second);
}

// A design pointer may still name a node whose rewrite the model applied up to `back` cycles ago
bool RefModel::pointer_matches(unsigned thread, RasPointer design, RasPointer model, uint64_t back) {
  if (design == model) {
    return true;
  }
  if (!design.node || model.node) {
    return false;
  }
  for (const Rewrite& entry : rewrites_) {
    if (entry.thread == thread && entry.node == design.index && entry.slot == model.index &&
        now_ - entry.when <= back) {
      if (back == 0) {
        ++figures_.coverage.checkpoints_before_rewrite;
      } else {
        ++figures_.coverage.restores_before_rewrite;
      }
      return true;
    }
  }
  return false;
}

// ---------------------------------------------------------------------------
// Cycle

void RefModel::step(const CycleObs& obs) {
  ++now_;
  cycle_ = obs.cycle;
  rewrites_.erase(std::remove_if(rewrites_.begin(), rewrites_.end(),
                                 [&](const Rewrite& entry) { return now_ - entry.when > 1; }),
                  rewrites_.end());

  // Reset every thread while rst_ni is low
  if (obs.in_reset) {
    for (Thread& thread : threads_) {
      clear_thread(thread);
    }
    p2_ = Stage();
    p3_ = Stage();
    last_redirect_ = RedirectObs();
    policy_reset();
    if (window_ == Window::Open) {
      window_ = Window::Closed;
      figures_.window_closed = true;
      figures_.window_end = obs.cycle;
    }
    return;
  }

  // Follow the selection policies when asked, while every thread is tracked
  const bool follow = options_.check_pred_policy || options_.check_fetch_policy;
  bool tracked = true;
  for (const Thread& thread : threads_) {
    tracked &= !thread.lost;
  }
  policy_coverage_.skipped_cycles += follow && !tracked;
  if (follow) {
    policy_begin(obs);
  }

  // Record the state the cycle starts from
  std::array<unsigned, kThreads> count_before{};
  std::array<uint32_t, kThreads> live_before{};
  std::array<bool, kThreads> running_before{};
  for (unsigned id = 0; id < kThreads; ++id) {
    count_before[id] = counted(threads_[id]);
    live_before[id] = live_mask(threads_[id]);
    running_before[id] = threads_[id].running;
  }

  take_slots(obs);
  take_retirement(obs.retire);

  std::array<unsigned, kThreads> count_after{};
  for (unsigned id = 0; id < kThreads; ++id) {
    count_after[id] = counted(threads_[id]);
  }

  // Note the restarts that PS could pick for this cycle, before this cycle's squashes
  std::array<bool, kThreads> candidate{};
  std::array<Restart, kThreads> waiting{};
  for (unsigned id = 0; id < kThreads; ++id) {
    const Thread& thread = threads_[id];
    const bool redirected = last_redirect_.valid && last_redirect_.thread == id;
    candidate[id] = !thread.lost && thread.restart.pending && !thread.deferred &&
                    thread.restart.room_since < now_ && !redirected;
    waiting[id] = thread.restart;
  }

  take_squashes(obs);
  check_eligibility(obs, count_before, count_after);
  take_result(obs);
  if (options_.check_pred_policy && tracked) {
    check_pred_slot(obs);
  }
  if (options_.check_fetch_policy) {
    check_fetch_slots(obs, tracked);
  }
  take_request(obs, count_before, candidate, waiting);
  if (follow) {
    pick_pred_slot(obs);
    policy_end(obs);
  }
  check_fetch(obs, live_before, running_before);
  measure(obs, transferred_now_);

  // Start a latency count on every back-end redirect that has a target
  last_redirect_ = obs.redirect;
  if (obs.redirect.valid && obs.redirect.thread < kThreads && obs.redirect.cause != CAUSE_THREAD_STOP) {
    Thread& thread = threads_[obs.redirect.thread];
    thread.latency_pending = true;
    thread.latency_armed = false;
    thread.latency_when = now_;
    thread.latency_cycle = obs.cycle;
    thread.latency_cause = obs.redirect.cause;
    thread.latency_target = obs.redirect.target & kVaMask;
    thread.latency_index =
        obs.redirect.cause == CAUSE_THREAD_START ? 0 : wrap(obs.redirect.ftq_index + 1);
  }
}

void RefModel::finish() {
  if (window_ == Window::Open) {
    window_ = Window::Closed;
    figures_.window_closed = true;
    figures_.window_end = cycle_ + 1;
  }
}

// ---------------------------------------------------------------------------
// Slots

void RefModel::take_slots(const CycleObs& obs) {
  transferred_now_ = 0;
  for (const SlotObs& slot : obs.slot) {
    if (!slot.valid || slot.thread >= kThreads || !((obs.be_ready >> slot.thread) & 1u)) {
      continue;
    }
    ++transferred_now_;
    take_slot(slot);
  }
}

void RefModel::take_slot(const SlotObs& slot) {
  const unsigned id = slot.thread;
  Thread& thread = threads_[id];
  const uint64_t pc = slot.pc & kVaMask;
  ++thread.delivered;
  ++figures_.coverage.slots;

  if (!check(thread.running, id, "slot pc %s transfers while the thread is stopped", hex(pc).c_str())) {
    return;
  }
  if (thread.lost) {
    return;
  }

  // Name a live entry
  Entry* entry = find(thread, slot.ftq_index);
  check(entry != nullptr, id, "slot pc %s names ftq_index %u, which is not a live entry", hex(pc).c_str(),
        slot.ftq_index);

  // Keep FTQ order, and start at the target after a redirect
  if (thread.expect_first && slot.ftq_index == thread.expect_index) {
    check(pc == thread.expect_pc, id, "first slot of entry %u after a redirect has pc %s, expected %s",
          slot.ftq_index, hex(pc).c_str(), hex(thread.expect_pc).c_str());
    thread.expect_first = false;
  } else if (thread.expect_first && thread.expect_strict) {
    error(id, "slot pc %s ftq_index %u transfers after a back-end redirect, expected entry %u at %s",
          hex(pc).c_str(), slot.ftq_index, thread.expect_index, hex(thread.expect_pc).c_str());
    thread.expect_first = false;
  } else if (thread.have_last) {
    const bool ordered = slot.ftq_index == thread.last_index || slot.ftq_index == wrap(thread.last_index + 1);
    check(ordered, id, "slot pc %s has ftq_index %u after a slot of entry %u", hex(pc).c_str(), slot.ftq_index,
          thread.last_index);
  }
  thread.have_last = true;
  thread.last_index = slot.ftq_index;
  thread.last_slot_when = now_;

  // Record where the entry really starts
  if (entry && !entry->first_seen) {
    entry->first_seen = true;
    entry->first_pc = pc;
    const bool at_start = pc == entry->start;
    const bool moved = entry->after_fall && pc == ((entry->start + 2) & kVaMask);
    check(at_start || moved, id, "first slot of entry %u has pc %s, entry start is %s", entry->index,
          hex(pc).c_str(), hex(entry->start).c_str());
    figures_.coverage.moved_starts += moved;
    Node& node = thread.nodes[entry->index];
    if (node.valid && !node.known) {
      ++figures_.coverage.late_return_addresses;
      node.addr = (pc + 2ull * node.length) & kVaMask;
      node.known = true;
    }
  }

  // Count the redirect latency
  if (thread.latency_armed && pc == thread.latency_target && slot.ftq_index == thread.latency_index) {
    const unsigned latency = static_cast<unsigned>(now_ - thread.latency_when);
    if (thread.latency_cause == CAUSE_THREAD_START) {
      figures_.start_latency.add(latency, options_.latency_limit);
    } else {
      figures_.redirect_latency.add(latency, options_.latency_limit);
      if (in_window(thread.latency_cycle)) {
        figures_.window_redirect_latency.add(latency, options_.latency_limit);
      }
    }
    figures_.latencies.push_back(
        LatencyRecord{thread.latency_cycle, id, thread.latency_cause, latency, in_window(thread.latency_cycle), false,
                      cycle_});
    thread.latency_armed = false;
    thread.latency_pending = false;
  }

  // Count the predecode redirect cost
  for (auto watch = thread.costs.begin(); watch != thread.costs.end();) {
    if (slot.ftq_index == watch->index) {
      watch->jump_seen = true;
      watch->jump_when = now_;
    } else if (slot.ftq_index == wrap(watch->index + 1) && pc == watch->target) {
      if (watch->jump_seen) {
        const uint64_t gap = now_ - watch->jump_when;
        const unsigned cost = gap > 0 ? static_cast<unsigned>(gap - 1) : 0;
        const bool window = in_window(cycle_ - gap);
        figures_.predecode_cost.add(cost, options_.predecode_cost_limit);
        if (window) {
          figures_.window_predecode_cost.add(cost, options_.predecode_cost_limit);
        }
        figures_.latencies.push_back(LatencyRecord{cycle_ - gap, id, watch->end, cost, window, true, cycle_});
      }
      watch = thread.costs.erase(watch);
      continue;
    }
    ++watch;
  }
}

// ---------------------------------------------------------------------------
// Retirement

void RefModel::take_retirement(const RetireObs& retire) {
  if (!retire.valid || retire.thread >= kThreads) {
    return;
  }
  const unsigned id = retire.thread;
  Thread& thread = threads_[id];
  if (!check(thread.running, id, "retirement of entry %u while the thread is stopped", retire.ftq_index) ||
      thread.lost) {
    return;
  }
  if (thread.entries.empty()) {
    error(id, "retirement of entry %u with no live entry", retire.ftq_index);
    thread.lost = true;
    return;
  }
  const Entry oldest = thread.entries.front();
  if (!check(oldest.index == retire.ftq_index, id, "retirement names entry %u, the oldest live entry is %u",
             retire.ftq_index, oldest.index)) {
    thread.lost = true;
    return;
  }
  thread.entries.pop_front();
  ++figures_.coverage.retirements;
  thread.retired_valid = true;
  thread.retired_when = now_;
  thread.retired = oldest;
  thread.retired_pushed = false;

  // Push or pop the committed stack
  if (is_call(retire.end_type)) {
    const uint64_t start = oldest.first_seen ? oldest.first_pc : oldest.start;
    figures_.coverage.moved_call_returns += start != oldest.start;
    const unsigned slot = slot_above(thread.ras_top);
    thread.ras_value[slot] = (start + 2ull * retire.length) & kVaMask;
    thread.ras_valid[slot] = true;
    thread.ras_top = slot;
    thread.retired_pushed = true;
    thread.retired_slot = slot;
    ++figures_.coverage.call_pushes;
    rewrite(id, oldest.index, slot);
  } else if (retire.end_type == END_RET) {
    ++figures_.coverage.return_pops;
    thread.ras_valid[thread.ras_top] = false;
    thread.ras_top = slot_below(thread.ras_top);
  }

  // Open a restart entry that waited for a free entry
  if (thread.deferred) {
    thread.entries.push_back(thread.deferred_entry);
    thread.deferred = false;
    thread.deferred_opened = now_;
    thread.restart.room_since = now_;
    thread.restart.room_at_squash = false;
  }
}

// ---------------------------------------------------------------------------
// Squashes

void RefModel::take_squashes(const CycleObs& obs) {
  for (unsigned id = 0; id < kThreads; ++id) {
    const SquashObs& squash = obs.squash[id];
    const bool expected = last_redirect_.valid && last_redirect_.thread == id;

    if (expected && !squash.valid) {
      error(static_cast<int>(id), "redirect of the previous cycle (cause %u, entry %u) raised no squash",
            last_redirect_.cause, last_redirect_.ftq_index);
      threads_[id].lost = true;
      continue;
    }
    if (!squash.valid) {
      continue;
    }

    if (expected) {
      const RedirectObs& redirect = last_redirect_;
      const bool flush = redirect.cause == CAUSE_THREAD_START || redirect.cause == CAUSE_THREAD_STOP;
      const bool stop = redirect.cause == CAUSE_THREAD_STOP;
      const unsigned end = effective_end(redirect.cause, redirect.end_type);
      check(squash.backend, id, "squash of a back-end redirect has backend low");
      check(squash.flush == flush && squash.stop == stop, id,
            "squash flush/stop %u/%u for a redirect of cause %u", squash.flush, squash.stop, redirect.cause);
      if (!flush) {
        check(squash.index == redirect.ftq_index && squash.length == redirect.length, id,
              "squash names entry %u length %u, the redirect entry %u length %u", squash.index, squash.length,
              redirect.ftq_index, redirect.length);
        check(squash.end_type == end, id, "squash end type %u, expected %u for cause %u", squash.end_type, end,
              redirect.cause);
      }
      if (!stop) {
        check((squash.target & kVaMask) == (redirect.target & kVaMask), id, "squash target %s, redirect target %s",
              hex(squash.target).c_str(), hex(redirect.target).c_str());
      }
      SquashObs truth;
      truth.valid = true;
      truth.backend = true;
      truth.flush = flush;
      truth.stop = stop;
      truth.index = redirect.ftq_index % kFtqDepth;
      truth.length = redirect.length;
      truth.end_type = end;
      truth.target = redirect.target & kVaMask;
      apply_squash(id, truth, true, redirect.cause, end, obs.restore[id]);
    } else {
      check(!squash.backend && !squash.flush && !squash.stop, id,
            "squash with backend/flush/stop %u/%u/%u and no back-end redirect in the previous cycle",
            squash.backend, squash.flush, squash.stop);
      SquashObs truth = squash;
      truth.target &= kVaMask;
      truth.index %= kFtqDepth;
      apply_squash(id, truth, false, CAUSE_MISPREDICT, squash.end_type, obs.restore[id]);
    }
  }
}

void RefModel::apply_squash(unsigned id, const SquashObs& squash, bool backend, unsigned cause, unsigned end_type,
                            const RestoreObs& restore) {
  Thread& thread = threads_[id];

  // Kill the thread's prediction in P2 and P3
  if (p2_.valid && p2_.thread == id) {
    p2_.valid = false;
  }
  if (p3_.valid && p3_.thread == id) {
    p3_.valid = false;
  }
  if (backend) {
    thread.costs.clear();
    if (thread.latency_pending) {
      thread.latency_armed = cause != CAUSE_THREAD_STOP;
    }
  }

  // Stop the thread
  if (cause == CAUSE_THREAD_STOP && squash.stop) {
    clear_thread(thread);
    return;
  }

  // Start the thread at entry 0 with empty history and stacks
  if (cause == CAUSE_THREAD_START && squash.flush) {
    const Thread saved = thread;
    clear_thread(thread);
    thread.latency_pending = saved.latency_pending;
    thread.latency_armed = saved.latency_armed;
    thread.latency_when = saved.latency_when;
    thread.latency_cycle = saved.latency_cycle;
    thread.latency_cause = saved.latency_cause;
    thread.latency_target = saved.latency_target;
    thread.latency_index = saved.latency_index;

    check(restore.history == 0, id, "thread start restores history %05x, expected 0", restore.history);
    check(!restore.top.node, id, "thread start restores top %s, expected a committed slot",
          text(restore.top).c_str());
    const unsigned base = restore.top.index % kRasDepth;
    thread.running = true;
    thread.ras_top = base;
    thread.top = RasPointer{false, base};
    thread.history = 0;

    Entry entry;
    entry.index = 0;
    entry.state = EntryState::Open;
    entry.start = squash.target;
    entry.history = 0;
    entry.top = thread.top;
    thread.entries.push_back(entry);
    thread.restart = Restart{true, now_, true, 0, squash.target, 0, now_, true};
    thread.expect_first = true;
    thread.expect_strict = true;
    thread.expect_index = 0;
    thread.expect_pc = squash.target;
    return;
  }

  if (!thread.running) {
    error(static_cast<int>(id), "squash of entry %u while the thread is stopped", squash.index);
    return;
  }
  if (thread.lost) {
    return;
  }

  // Find the redirected entry, live or retired in this cycle or the one before
  // A restart that waited for a full queue opens the index of the entry whose retirement frees it.
  // A squash of that index within a cycle of the retirement names the retired entry, because the
  // restart entry has no instruction yet.
  Entry entry;
  bool live = false;
  auto position = std::find_if(thread.entries.begin(), thread.entries.end(),
                               [&](const Entry& other) { return other.index == squash.index; });
  const bool recent = thread.retired_valid && thread.retired.index == squash.index && now_ - thread.retired_when <= 1;
  if (recent && thread.deferred_opened == thread.retired_when) {
    position = thread.entries.end();
  }
  if (position != thread.entries.end()) {
    entry = *position;
    live = true;
  } else if (recent) {
    entry = thread.retired;
    ++figures_.coverage.squash_after_retire;
  } else {
    error(static_cast<int>(id), "squash names entry %u, which is not live", squash.index);
    thread.lost = true;
    return;
  }

  // Restore the history and top of stack after entry i with its resolved end
  const unsigned history = hist_next(entry.history, entry.start);
  RasPointer top = entry.top;
  if (is_call(end_type)) {
    if (!live && thread.retired_pushed) {
      top = RasPointer{false, thread.retired_slot};
    } else {
      Node& node = thread.nodes[squash.index];
      node.valid = true;
      node.link = entry.top;
      node.length = squash.length;
      node.known = entry.first_seen;
      node.addr = (entry.first_pc + 2ull * squash.length) & kVaMask;
      figures_.coverage.moved_call_returns += entry.first_seen && entry.first_pc != entry.start;
      top = RasPointer{true, squash.index};
    }
  } else if (end_type == END_RET) {
    top = link(thread, entry.top);
  }
  ++figures_.coverage.restores;
  check(restore.history == history, id, "squash of entry %u restores history %05x, expected %05x", squash.index,
        restore.history, history);
  check(pointer_matches(id, restore.top, top, 1), id, "squash of entry %u restores top %s, expected %s",
        squash.index, text(restore.top).c_str(), text(top).c_str());

  // Free the younger entries and close entry i
  if (live) {
    thread.entries.erase(position + 1, thread.entries.end());
    Entry& closed = thread.entries.back();
    closed.state = EntryState::Closed;
    closed.length = squash.length;
    closed.end_type = end_type;
    closed.target = squash.target;
  } else {
    thread.entries.clear();
  }
  thread.deferred = false;
  thread.history = history;
  thread.top = top;

  // Open entry i+1 at the target, or wait for a retirement when the queue is full
  Entry next;
  next.index = wrap(squash.index + 1);
  next.state = EntryState::Open;
  next.start = squash.target;
  next.history = history;
  next.top = top;
  const bool room = thread.entries.size() < kFtqDepth;
  if (room) {
    thread.entries.push_back(next);
  } else {
    thread.deferred = true;
    thread.deferred_entry = next;
    ++figures_.coverage.full_queue_restarts;
  }
  thread.restart = Restart{true, now_, backend, next.index, squash.target, history, now_, room};
  thread.next_after_fall = false;

  thread.expect_first = true;
  thread.expect_strict = backend;
  thread.expect_index = next.index;
  thread.expect_pc = squash.target;
  if (backend) {
    thread.have_last = true;
    thread.last_index = squash.index;
  }

  // Drop the timed redirects whose target this predecode squash removes: those of its own entry and
  // of younger ones. A redirect of the entry before keeps its target, which lies ahead of this one.
  if (!backend) {
    thread.costs.erase(std::remove_if(thread.costs.begin(), thread.costs.end(),
                                      [&](const CostWatch& watch) {
                                        const unsigned offset = wrap(squash.index + kFtqDepth - watch.index);
                                        return offset == 0 || offset >= kFtqDepth / 2;
                                      }),
                       thread.costs.end());
  }

  // Time a predecode redirect to a direct jump or call
  if (!backend && (end_type == END_JUMP || end_type == END_CALL)) {
    CostWatch watch;
    watch.end = end_type;
    watch.index = squash.index;
    watch.target = squash.target;
    watch.jump_seen = thread.have_last && thread.last_index == squash.index;
    watch.jump_when = thread.last_slot_when;
    thread.costs.push_back(watch);
  }
}

// ---------------------------------------------------------------------------
// Prediction

void RefModel::check_eligibility(const CycleObs& obs, const std::array<unsigned, kThreads>& before,
                                 const std::array<unsigned, kThreads>& after) {
  if (!options_.check_eligibility) {
    return;
  }
  for (unsigned id = 0; id < kThreads; ++id) {
    const Thread& thread = threads_[id];
    if (thread.lost) {
      continue;
    }
    const bool eligible = (obs.pred_eligible >> id) & 1u;
    const bool known = obs.thread_enable >= 0;
    const bool enabled = !known || ((obs.thread_enable >> id) & 1);
    const bool busy = inflight(id);
    const bool pending = thread.restart.pending;

    // Require every condition of an eligible thread
    if (eligible) {
      check(thread.running, id, "eligible while stopped");
      check(enabled, id, "eligible while disabled");
      check(!busy, id, "eligible with a prediction in P2 or P3");
      check(!pending, id, "eligible with a pending restart");
      check(after[id] < kFtqDepth, id, "eligible with %u live entries", after[id]);
    }

    // Require eligibility once every condition holds, free counted before this cycle's retirement
    if (known && !eligible) {
      const bool all = thread.running && enabled && !busy && !pending && before[id] < kFtqDepth;
      check(!all, id, "running, enabled, idle, %u live entries and no restart, but not eligible", before[id]);
    }
  }
}

void RefModel::take_result(const CycleObs& obs) {
  const PredResultObs& result = obs.pred_result;
  const Stage stage = p3_;

  if (!result.valid) {
    if (stage.valid) {
      error(static_cast<int>(stage.thread), "prediction for entry %u from P1 in cycle %llu was not written",
            stage.index, static_cast<unsigned long long>(stage.cycle));
    }
    return;
  }
  if (!stage.valid) {
    error(static_cast<int>(result.thread % kThreads),
          "prediction written for entry %u without a live P1 two cycles earlier (killed or never requested)",
          result.index);
    return;
  }

  // Match the P1 request
  const unsigned id = stage.thread;
  const uint64_t start = result.start & kVaMask;
  const bool same = result.thread == stage.thread && result.index == stage.index && start == stage.start &&
                    result.restart == stage.restart;
  if (!check(same, id,
             "result thread %u entry %u start %s restart %u differs from its P1 request (entry %u start %s "
             "restart %u)",
             result.thread, result.index, hex(start).c_str(), result.restart, stage.index, hex(stage.start).c_str(),
             stage.restart)) {
    threads_[id].lost = true;
    return;
  }
  Thread& thread = threads_[id];
  if (thread.lost || !thread.running) {
    return;
  }

  // Check the checkpoint: history and top of stack before the entry
  ++figures_.coverage.results;
  check(result.history == thread.history, id, "P3 write of entry %u has history %05x, expected %05x", result.index,
        result.history, thread.history);
  check(pointer_matches(id, obs.live_top[id], thread.top, 0), id, "P3 write of entry %u checkpoints top %s, expected %s",
        result.index, text(obs.live_top[id]).c_str(), text(thread.top).c_str());

  // Check the stream
  check(result.length >= 1 && result.length <= kMaxStreamParcels, id, "P3 write of entry %u has length %u",
        result.index, result.length);
  const uint64_t target = result.target & kVaMask;
  if (result.provider == kProviderNone) {
    const uint64_t end = ((start & ~uint64_t(31)) + 64) & kVaMask;
    const unsigned length = static_cast<unsigned>(((end - start) & kVaMask) / 2);
    check(result.end_type == END_FALL && result.length == length && target == end, id,
          "missed prediction of entry %u at %s is end %u length %u target %s, expected a fall-through of %u "
          "parcels to %s",
          result.index, hex(start).c_str(), result.end_type, result.length, hex(target).c_str(), length,
          hex(end).c_str());
  }
  if (result.end_type == END_RET) {
    uint64_t addr = 0;
    if (value(thread, thread.top, addr)) {
      ++figures_.coverage.return_checks;
      check(target == addr, id, "return predicted for entry %u targets %s, the return stack top %s holds %s",
            result.index, hex(target).c_str(), text(thread.top).c_str(), hex(addr).c_str());
    } else if (thread.top.node) {
      ++skipped_return_checks_;
    }
  }

  // Write the entry with the start the model expects
  uint64_t own_start = thread.next_start;
  if (result.restart) {
    Entry* entry = find(thread, result.index);
    if (!check(entry && entry->state == EntryState::Open, id, "restart result for entry %u, which is not open",
               result.index)) {
      thread.lost = true;
      return;
    }
    own_start = entry->start;
    entry->state = EntryState::Predicted;
    entry->length = result.length;
    entry->target = target;
    entry->end_type = result.end_type;
  } else {
    if (!check(result.index == thread.next_index && counted(thread) < kFtqDepth, id,
               "P3 write of entry %u, expected entry %u with a free entry (%u live)", result.index,
               thread.next_index, counted(thread))) {
      thread.lost = true;
      return;
    }
    Entry entry;
    entry.index = result.index;
    entry.state = EntryState::Predicted;
    entry.start = own_start;
    entry.history = thread.history;
    entry.top = thread.top;
    entry.length = result.length;
    entry.target = target;
    entry.end_type = result.end_type;
    entry.after_fall = thread.next_after_fall;
    thread.entries.push_back(entry);
  }

  // Advance the live history and top of stack
  if (is_call(result.end_type)) {
    Node& node = thread.nodes[result.index];
    node.valid = true;
    node.known = true;
    node.addr = (own_start + 2ull * result.length) & kVaMask;
    node.length = result.length;
    node.link = thread.top;
    thread.top = RasPointer{true, result.index};
  } else if (result.end_type == END_RET) {
    thread.top = link(thread, thread.top);
  }
  thread.history = hist_next(thread.history, own_start);
  thread.next_index = wrap(result.index + 1);
  thread.next_start = target;
  thread.next_after_fall = result.end_type == END_FALL;
}

void RefModel::take_request(const CycleObs& obs, const std::array<unsigned, kThreads>& before,
                            const std::array<bool, kThreads>& candidate, const std::array<Restart, kThreads>& waiting) {
  const PredRequestObs& request = obs.pred_req;
  const bool predict = request.kind == SLOT_PREDICT;
  const bool restart_request = predict && request.restart && request.thread < kThreads;
  bool any_lost = false;
  for (const Thread& thread : threads_) {
    any_lost |= thread.lost;
  }

  // Note the threads that a back-end redirect on the port cancels restarts of in this cycle
  std::array<bool, kThreads> cancelled{};
  for (unsigned id = 0; id < kThreads; ++id) {
    cancelled[id] = obs.redirect.valid && obs.redirect.thread == id;
  }

  // Find the restart PS picked and the ones it passed over
  int picked = -1;
  for (unsigned id = 0; id < kThreads; ++id) {
    if (candidate[id] && (picked < 0 || older(waiting[id], id, waiting[picked], static_cast<unsigned>(picked)))) {
      picked = static_cast<int>(id);
    }
  }
  bool passed_over = false;
  for (unsigned id = 0; id < kThreads; ++id) {
    passed_over |= candidate[id] && static_cast<int>(id) != picked && !obs.squash[id].valid && !cancelled[id];
  }
  const bool picked_cancelled = picked >= 0 && cancelled[picked];
  const bool picked_killed = picked >= 0 && (obs.squash[picked].valid || picked_cancelled);

  // Find the oldest restart on the squash bus that has a free entry
  int bus = -1;
  unsigned bus_unsure = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    const Thread& thread = threads_[id];
    const Restart& restart = thread.restart;
    if (thread.lost || !restart.pending || thread.deferred || restart.since != now_ || cancelled[id]) {
      continue;
    }
    // Accept either outcome for a restart whose entry only this cycle's retirement frees
    if (!restart.room_at_squash || before[id] >= kFtqDepth) {
      bus_unsure |= 1u << id;
      continue;
    }
    if (bus >= 0 && restart.since == threads_[bus].restart.since && restart.backend == threads_[bus].restart.backend) {
      ++figures_.coverage.restart_ties;
    }
    if (bus < 0 || older(id, static_cast<unsigned>(bus))) {
      bus = static_cast<int>(id);
    }
  }
  if (picked >= 0 && !picked_killed) {
    for (unsigned id = 0; id < kThreads; ++id) {
      if (candidate[id] && static_cast<int>(id) != picked && waiting[id].since == waiting[picked].since &&
          waiting[id].backend == waiting[picked].backend) {
        ++figures_.coverage.restart_ties;
      }
    }
  }

  // Give P1 to the picked restart, else leave it empty for a passed-over one, else to the bus
  int claim = -1;
  bool empty = false;
  if (picked >= 0 && !picked_killed) {
    claim = picked;
  } else if (picked_killed && passed_over) {
    empty = true;
  } else {
    claim = bus;
  }
  figures_.coverage.killed_picked_restarts += picked_killed;
  figures_.coverage.passed_over_restarts += empty;

  if (options_.check_restart_order && !any_lost) {
    if (empty) {
      check(request.kind == SLOT_IDLE, picked,
            "P1 slot kind %u (restart %u of thread %u) in the squash cycle of the picked restart, expected an empty "
            "slot ahead of the passed-over restart",
            request.kind, request.restart, request.thread);
    } else if (claim >= 0) {
      const unsigned chosen = request.thread;
      const bool early = claim == bus && ((bus_unsure >> chosen) & 1u) && older(chosen, static_cast<unsigned>(bus));
      if (restart_request && static_cast<int>(chosen) != claim && !early) {
        error(static_cast<int>(chosen), "restart granted ahead of the older restart of thread %d", claim);
      } else if (!restart_request) {
        error(claim, "P1 slot kind %u not given to the pending restart of entry %u", request.kind,
              threads_[claim].restart.index);
      }
    } else if (restart_request) {
      check((bus_unsure >> request.thread) & 1u, static_cast<int>(request.thread),
            "restart of entry %u takes P1 without being picked or on the squash bus with a free entry",
            request.index);
    }
  }

  // Predict whenever a thread is eligible, unless a forced training goes first or the pick died
  const unsigned eligible = obs.pred_eligible & ((1u << kThreads) - 1);
  if (options_.check_eligibility && eligible && !predict) {
    const bool training = request.kind == SLOT_TRAIN_READ || request.kind == SLOT_TRAIN_WRITE;
    bool killed = false;
    for (unsigned id = 0; id < kThreads; ++id) {
      killed |= obs.squash[id].valid && !obs.squash[id].backend;
    }
    const bool forced = training && request.train_forced && popcount(eligible) <= 2;
    const bool dead = request.kind == SLOT_IDLE && (killed || picked_cancelled);
    figures_.coverage.empty_slots_after_kill += dead;
    check(forced || dead, -1, "P1 slot kind %u (forced %u) with threads %x eligible", request.kind,
          request.train_forced, eligible);
  }

  Stage next;
  if (predict && request.thread < kThreads) {
    const unsigned id = request.thread;
    Thread& thread = threads_[id];
    const uint64_t start = request.start & kVaMask;
    check(!inflight(id), id, "second prediction in P1 while one is in P2 or P3");

    if (!thread.lost) {
      if (request.restart) {
        const Restart& restart = thread.restart;
        if (check(restart.pending, id, "restart prediction without a pending restart") &&
            check(!thread.deferred, id, "restart prediction of entry %u with no free entry", restart.index)) {
          check(request.index == restart.index && start == restart.start && request.history == restart.history, id,
                "restart prediction entry %u start %s history %05x, expected entry %u start %s history %05x",
                request.index, hex(start).c_str(), request.history, restart.index, hex(restart.start).c_str(),
                restart.history);
        }
        thread.restart.pending = false;
      } else {
        check((obs.pred_eligible >> id) & 1u, id, "prediction in P1 for a thread not in obs_pred_eligible");
        check(thread.running, id, "prediction in P1 while the thread is stopped");
        check(!thread.restart.pending, id, "prediction in P1 with a restart pending");
        check(counted(thread) < kFtqDepth, id, "prediction in P1 with %u live entries", counted(thread));
        if (thread.running && !thread.restart.pending) {
          check(request.index == thread.next_index && start == thread.next_start &&
                    request.history == thread.history,
                id, "prediction entry %u start %s history %05x, expected entry %u start %s history %05x",
                request.index, hex(start).c_str(), request.history, thread.next_index,
                hex(thread.next_start).c_str(), thread.history);
        }
      }
    }
    next = Stage{true, id, request.index % kFtqDepth, request.restart, start, request.history, cycle_};
  }
  p3_ = p2_;
  p2_ = next;
}

// ---------------------------------------------------------------------------
// Fetch and measured figures

void RefModel::check_fetch(const CycleObs& obs, const std::array<uint32_t, kThreads>& live_before,
                           const std::array<bool, kThreads>& running_before) {
  for (const FetchRequestObs& request : obs.fetch_req) {
    if (!request.valid || request.thread >= kThreads) {
      continue;
    }
    const unsigned id = request.thread;
    const Thread& thread = threads_[id];
    if (thread.lost) {
      continue;
    }
    const bool running = thread.running || running_before[id];
    const uint32_t live = live_mask(thread) | live_before[id];
    check(running && ((live >> (request.index % kFtqDepth)) & 1u), id,
          "fetch request for entry %u, which is not live", request.index);
  }
}

void RefModel::measure(const CycleObs& obs, unsigned transferred) {
  // Track the longest fetch wait
  for (unsigned id = 0; id < kThreads; ++id) {
    Thread& thread = threads_[id];
    bool issued = false;
    for (const FetchRequestObs& request : obs.fetch_req) {
      issued |= request.valid && request.thread == id;
    }
    // A cycle of the thread's own back-end redirect or squash is no waiting cycle
    const bool fetchable = (obs.fetchable >> id) & 1u;
    const bool squashed = (obs.redirect.valid && obs.redirect.thread == id) || obs.squash[id].valid;
    check(!(fetchable && squashed), id, "fetchable in a cycle of its own redirect or squash");
    if (fetchable && !squashed && !issued) {
      ++thread.wait_run;
      thread.wait_max = std::max(thread.wait_max, thread.wait_run);
    } else {
      thread.wait_run = 0;
    }
  }

  // End the window at the first thread stop
  if (obs.redirect.valid && obs.redirect.cause == CAUSE_THREAD_STOP) {
    if (window_ == Window::Open) {
      window_ = Window::Closed;
      figures_.window_closed = true;
      figures_.window_end = obs.cycle;
    }
    stop_seen_ = true;
  }

  // Count the cycles of the throughput window
  if (window_ == Window::Open) {
    ++figures_.window_cycles;
    figures_.window_slots += transferred;
    const bool predict = obs.pred_req.kind == SLOT_PREDICT;
    const bool three = popcount(obs.pred_eligible & 0xF) >= 3;
    figures_.predict_cycles += predict;
    figures_.eligible3_cycles += three;
    figures_.predict_eligible3_cycles += predict && three;
  }

  // Open the window once every thread has delivered its warm-up slots
  if (window_ == Window::Waiting && !stop_seen_) {
    bool ready = true;
    for (unsigned id = 0; id < kThreads; ++id) {
      if ((options_.window_threads >> id) & 1u) {
        ready &= threads_[id].delivered >= options_.warmup_slots;
      }
    }
    if (ready) {
      window_ = Window::Open;
      figures_.window_opened = true;
      figures_.window_start = obs.cycle + 1;
    }
  }
}

bool RefModel::in_window(uint64_t cycle) const {
  return window_ == Window::Open && cycle >= figures_.window_start;
}

Figures RefModel::figures() const {
  Figures result = figures_;
  for (unsigned id = 0; id < kThreads; ++id) {
    result.fetch_wait_max[id] = threads_[id].wait_max;
    result.delivered[id] = threads_[id].delivered;
  }
  result.policy = policy_coverage_;
  if (result.window_cycles) {
    result.throughput = double(result.window_slots) / double(result.window_cycles);
  }
  if (result.eligible3_cycles) {
    result.predictor_use = double(result.predict_eligible3_cycles) / double(result.eligible3_cycles);
    result.predictor_use_literal = double(result.predict_cycles) / double(result.eligible3_cycles);
  }
  return result;
}

std::string RefModel::summary() const {
  const Figures result = figures();
  std::string out;
  char line[768];
  auto spread = [&](const char* name, const Spread& value, unsigned limit) {
    if (!value.count) {
      std::snprintf(line, sizeof(line), "%s: none measured\n", name);
    } else {
      std::snprintf(line, sizeof(line), "%s: %llu measured, min %u, mean %.2f, max %u, %llu over %u\n", name,
                    static_cast<unsigned long long>(value.count), value.min, value.mean(), value.max,
                    static_cast<unsigned long long>(value.over_limit), limit);
    }
    out += line;
  };
  spread("redirect latency (cycles)", result.redirect_latency, options_.latency_limit);
  spread("thread start latency (cycles)", result.start_latency, options_.latency_limit);
  spread("predecode redirect cost (cycles)", result.predecode_cost, options_.predecode_cost_limit);
  spread("redirect latency in the window", result.window_redirect_latency, options_.latency_limit);
  spread("predecode redirect cost in the window", result.window_predecode_cost, options_.predecode_cost_limit);
  if (result.window_cycles) {
    std::snprintf(line, sizeof(line),
                  "throughput: %.3f slots per cycle over cycles %llu to %llu (required %.1f)\n"
                  "predictor use: %.1f%% of %llu cycles with three eligible threads (required %.0f%%), "
                  "all predictions over those cycles %.1f%%\n",
                  result.throughput, static_cast<unsigned long long>(result.window_start),
                  static_cast<unsigned long long>(result.window_end), options_.throughput_target,
                  100.0 * result.predictor_use, static_cast<unsigned long long>(result.eligible3_cycles),
                  100.0 * options_.predictor_use_target, 100.0 * result.predictor_use_literal);
  } else {
    std::snprintf(line, sizeof(line), "throughput window: not reached\n");
  }
  out += line;
  std::snprintf(line, sizeof(line), "fetch wait bound: %u %u %u %u cycles (required at most %u)\n",
                result.fetch_wait_max[0], result.fetch_wait_max[1], result.fetch_wait_max[2],
                result.fetch_wait_max[3], options_.fetch_wait_limit);
  out += line;
  std::snprintf(line, sizeof(line), "model: %llu checks, %llu errors, %llu return checks skipped\n",
                static_cast<unsigned long long>(checks_), static_cast<unsigned long long>(error_count_),
                static_cast<unsigned long long>(skipped_return_checks_));
  out += line;
  const Coverage& seen = result.coverage;
  std::snprintf(line, sizeof(line),
                "model coverage: %llu slots, %llu results, %llu restores, %llu retirements (%llu calls, %llu "
                "returns), %llu return targets checked, %llu checkpoints and %llu restores naming a node rewritten "
                "in that cycle or the one before, %llu moved starts, %llu resolved calls in a moved entry, %llu late "
                "return addresses, %llu full-queue restarts, %llu squashes of a retired entry\n",
                static_cast<unsigned long long>(seen.slots), static_cast<unsigned long long>(seen.results),
                static_cast<unsigned long long>(seen.restores), static_cast<unsigned long long>(seen.retirements),
                static_cast<unsigned long long>(seen.call_pushes), static_cast<unsigned long long>(seen.return_pops),
                static_cast<unsigned long long>(seen.return_checks),
                static_cast<unsigned long long>(seen.checkpoints_before_rewrite),
                static_cast<unsigned long long>(seen.restores_before_rewrite),
                static_cast<unsigned long long>(seen.moved_starts),
                static_cast<unsigned long long>(seen.moved_call_returns),
                static_cast<unsigned long long>(seen.late_return_addresses),
                static_cast<unsigned long long>(seen.full_queue_restarts),
                static_cast<unsigned long long>(seen.squash_after_retire));
  out += line;
  std::snprintf(line, sizeof(line),
                "model P1 coverage: %llu picked restarts squashed, %llu empty slots ahead of a passed-over restart, "
                "%llu empty slots with threads eligible after a squash, %llu restart claims of one age and source\n",
                static_cast<unsigned long long>(seen.killed_picked_restarts),
                static_cast<unsigned long long>(seen.passed_over_restarts),
                static_cast<unsigned long long>(seen.empty_slots_after_kill),
                static_cast<unsigned long long>(seen.restart_ties));
  out += line;
  if (options_.check_pred_policy || options_.check_fetch_policy) {
    const PolicyCoverage& picks = result.policy;
    std::snprintf(line, sizeof(line),
                  "model policy picks checked with two or more contenders (decided by the count): predictor round "
                  "robin %llu (%llu), ICOUNT %llu (%llu), FTQ entries %llu (%llu), queued parcels %llu (%llu); fetch "
                  "ICOUNT %llu (%llu), round robin %llu (%llu)\n",
                  static_cast<unsigned long long>(picks.pred_picks[0]),
                  static_cast<unsigned long long>(picks.pred_decided[0]),
                  static_cast<unsigned long long>(picks.pred_picks[1]),
                  static_cast<unsigned long long>(picks.pred_decided[1]),
                  static_cast<unsigned long long>(picks.pred_picks[2]),
                  static_cast<unsigned long long>(picks.pred_decided[2]),
                  static_cast<unsigned long long>(picks.pred_picks[3]),
                  static_cast<unsigned long long>(picks.pred_decided[3]),
                  static_cast<unsigned long long>(picks.fetch_picks[0]),
                  static_cast<unsigned long long>(picks.fetch_decided[0]),
                  static_cast<unsigned long long>(picks.fetch_picks[1]),
                  static_cast<unsigned long long>(picks.fetch_decided[1]));
    out += line;
    std::snprintf(line, sizeof(line),
                  "model policy coverage: %llu restarts in P1 (%llu over a pick, %llu slots held empty), %llu forced "
                  "trainings, fetch slot A to %llu restarts, %llu urgent and %llu aged or urgent over the rest, %llu "
                  "restart pairs, %llu fill grants; %llu CTRL and AGING_LIMIT writes, %llu with checked picks on "
                  "both sides; %llu cycles not checked\n",
                  static_cast<unsigned long long>(picks.pred_restarts),
                  static_cast<unsigned long long>(picks.pred_overrides),
                  static_cast<unsigned long long>(picks.pred_held_empty),
                  static_cast<unsigned long long>(picks.forced_trainings),
                  static_cast<unsigned long long>(picks.fetch_restarts),
                  static_cast<unsigned long long>(picks.urgent_picks),
                  static_cast<unsigned long long>(picks.aged_overrides),
                  static_cast<unsigned long long>(picks.restart_pairs),
                  static_cast<unsigned long long>(picks.fill_picks),
                  static_cast<unsigned long long>(picks.register_writes),
                  static_cast<unsigned long long>(picks.bracketed_writes),
                  static_cast<unsigned long long>(picks.skipped_cycles));
    out += line;
    std::snprintf(line, sizeof(line),
                  "model urgent fetch picks: %llu checked, longest wait %u (urgent wait %u), %llu with a restart "
                  "candidate of another thread passed over; %llu urgent picks lost, %llu of them beside a granted "
                  "back-end bus restart; %llu insistent picks granted; %llu yields to a back-end restart\n",
                  static_cast<unsigned long long>(picks.urgent_fetch_picks), picks.urgent_wait_max, kUrgentWait,
                  static_cast<unsigned long long>(picks.urgent_over_restarts),
                  static_cast<unsigned long long>(picks.lost_urgent_picks),
                  static_cast<unsigned long long>(picks.backend_over_urgent),
                  static_cast<unsigned long long>(picks.insistent_picks),
                  static_cast<unsigned long long>(picks.urgent_yields));
    out += line;
    std::snprintf(line, sizeof(line),
                  "model fetch issue coverage: %llu bus restarts granted, %llu fill writes sure of their bank left "
                  "out of the pick, %llu picks dropped, %llu picks lost\n",
                  static_cast<unsigned long long>(picks.bus_grants), static_cast<unsigned long long>(picks.fill_sure),
                  static_cast<unsigned long long>(picks.dropped_picks),
                  static_cast<unsigned long long>(picks.lost_picks));
    out += line;
  }
  return out;
}

}  // namespace mnu_ref
