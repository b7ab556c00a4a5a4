// Checks of the design review cases

#include "review_cases.h"

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

constexpr uint32_t kOpcodeJal = 0x6F;
constexpr uint32_t kOpcodeJalr = 0x67;
constexpr uint32_t kOpcodeBranch = 0x63;

// Slots of a redirected thread in the redirect cycle and the next are stale, as the back-end model takes them
constexpr uint64_t kRedirectShadow = 1;

// Cycles past the L2 model's longest latency by which a fill is surely written
constexpr uint64_t kFillMargin = 64;

int64_t sign_extend(uint64_t value, unsigned bits) {
  uint64_t sign = uint64_t(1) << (bits - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// A slot may carry the flag ahead of its own fall-through only when its target can be that fall-through: an indirect
// transfer, or a direct one whose offset is its length
bool target_can_fall_through(const Slot& slot) {
  uint32_t instr = slot.instr;
  uint32_t opcode = instr & 0x7F;
  int64_t offset = 0;
  if (opcode == kOpcodeJalr) {
    return true;
  }
  if (opcode == kOpcodeJal) {
    uint64_t imm = (((instr >> 31) & 1) << 20) | (((instr >> 12) & 0xFF) << 12) | (((instr >> 20) & 1) << 11) |
                   (((instr >> 21) & 0x3FF) << 1);
    offset = sign_extend(imm, 21);
  } else if (opcode == kOpcodeBranch) {
    uint64_t imm = (((instr >> 31) & 1) << 12) | (((instr >> 7) & 1) << 11) | (((instr >> 25) & 0x3F) << 5) |
                   (((instr >> 8) & 0xF) << 1);
    offset = sign_extend(imm, 13);
  } else {
    return false;
  }
  return offset == (slot.compressed ? 2 : 4);
}

uint64_t slot_end(const Slot& slot) { return (slot.pc + (slot.compressed ? 2 : 4)) & kVaMask; }

const char* const kKeptNames[] = {"direct jumps before the predicted end", "taken ends closed as fall-through"};
const char* const kKeptOptions[] = {"min_jumps_before_end", "min_taken_ends_closed"};

}  // namespace

ReviewCases::ReviewCases(Checker& checker, const TestCase& test)
    : checker_(checker), test_(test), flag_rule_(test.flag("pred_taken_rule", false)),
      room_rule_(test.flag("fetch_room_rule", false)),
      wait_rule_(test.options.count("max_fill_wait_cost") > 0),
      enable_rule_(test.options.count("disable_threads") > 0),
      fault_rule_(test.options.count("min_straddle_faults") > 0),
      wait_jump_limit_(static_cast<unsigned>(test.number("max_fill_wait_cost", 4))),
      fill_cycles_(static_cast<uint64_t>(test.number("axi_latency_max", 40)) + kFillMargin) {}

void ReviewCases::reset() {
  threads_ = {};
  windows_before_ = {};
  squashed_before_ = {};
  fill_wait_before_ = 0;
  walk_or_fault_before_ = 0;
  enables_ = kThreadEnableMask;
  line_requested_.clear();
  fence_cycle_ = 0;
}

void ReviewCases::observe(uint64_t cycle, const Slot* slots, unsigned ready, const Redirect& sent,
                          const Observation& seen, const FetchRoom& room, const ArRequest& ar, bool ar_ready) {
  cycle_ = cycle;

  // Note fill requests by line, back-end readiness and squashes
  if (ar.valid && ar_ready) {
    line_requested_[ar.addr & ~uint64_t(63)] = cycle;
  }
  if (sent.valid && sent.cause == CAUSE_FENCE_I) {
    fence_cycle_ = cycle;
  }
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    ThreadState& state = threads_[thread];
    if (!((ready >> thread) & 1)) {
      state.not_ready_cycle = cycle;
    }
    if (seen.squash[thread].valid) {
      state.squash_cycle = cycle;
      state.squashed = true;
    }
  }

  // Count back-end and predecode squashes of two threads in one cycle, and those whose targets share a bank
  for (unsigned backend = 0; backend < kThreads; ++backend) {
    const Squash& first = seen.squash[backend];
    if (!first.valid || !first.backend || first.flush || first.stop) {
      continue;
    }
    for (unsigned thread = 0; thread < kThreads; ++thread) {
      const Squash& second = seen.squash[thread];
      if (thread == backend || !second.valid || second.backend) {
        continue;
      }
      ++same_cycle_pairs_;
      same_bank_pairs_ += ((first.target >> 5) & 3) == ((second.target >> 5) & 3);
    }
  }

  // Arm the kept instruction of each predecode squash
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Squash& squash = seen.squash[thread];
    if (squash.valid && !squash.backend && !squash.flush && !squash.stop) {
      arm_kept(thread, squash);

      // A predecode squash of a younger entry keeps the target of an older jump, which lies before it
      bool waiting = ((fill_wait_before_ | room.fill_wait) >> thread) & 1;
      bool jump = squash.end_type == END_JUMP || squash.end_type == END_CALL;
      WaitJump& timed = threads_[thread].wait_jump;
      if (!timed.armed || timed.index == squash.index) {
        timed = WaitJump{waiting && jump, squash.index, squash.target & kVaMask, cycle};
        wait_jumps_armed_ += waiting && jump;
      }
      HeldJump& held = threads_[thread].disabled_jump;
      bool disabled = !((enables_ >> thread) & 1);
      if (!held.armed || held.index == squash.index) {
        held = HeldJump{disabled, squash.index, squash.target & kVaMask};
        disabled_predecodes_ += disabled;
      }
      bool stopped = ((walk_or_fault_before_ | room.fault_stop | room.walk_wait) >> thread) & 1;
      HeldJump& resumed = threads_[thread].fault_jump;
      if (!resumed.armed || resumed.index == squash.index) {
        resumed = HeldJump{stopped && jump, squash.index, squash.target & kVaMask};
        fault_jumps_armed_ += stopped && jump;
      }
    }
  }

  // Check the slots that transfer, in lane order
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    const Slot& slot = slots[lane];
    if (!slot.valid || slot.thread >= kThreads || !((ready >> slot.thread) & 1)) {
      continue;
    }
    ThreadState& state = threads_[slot.thread];
    if (state.redirected && cycle <= state.quiet_until) {
      continue;
    }
    note_entry(slot.thread, slot);
    check_kept(slot.thread, slot);
    time_wait_jump(slot.thread, slot);
    check_fault_slot(slot.thread, slot);
    check_flag(slot.thread, slot);
    state.last_cycle = cycle;
  }

  // Start each thread's path again at a redirect from the port
  if (sent.valid && sent.thread < kThreads) {
    ThreadState& state = threads_[sent.thread];
    state.have_last = false;
    state.redirected = true;
    state.quiet_until = cycle + kRedirectShadow;
    state.kept.armed = false;
    state.wait_jump.armed = false;
    state.fault_jump.armed = false;
    state.disabled_jump.armed = false;
    state.predecode_end.valid = false;
  }

  // Record the predictions written this cycle, and forget the first slots of entries opened again
  const PredResult& result = seen.pred_result;
  if (result.valid && result.thread < kThreads) {
    ThreadState& state = threads_[result.thread];
    state.predicted[result.index] = PredictedEntry{true, result.start & kVaMask, result.length, result.end_type};
    if (!result.restart) {
      state.first_known[result.index] = false;
    }
  }
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    const Squash& squash = seen.squash[thread];
    if (squash.valid) {
      threads_[thread].first_known[squash.flush ? 0 : (squash.index + 1) % kFtqDepth] = false;
    }
  }

  check_room(seen, room);
  fill_wait_before_ = room.fill_wait;
  walk_or_fault_before_ = room.fault_stop | room.walk_wait;
}

// A disabled thread fetches nothing and gets no prediction of the policy, while a restart may still take P1
void ReviewCases::observe_enables(uint64_t cycle, unsigned enables, const Observation& seen) {
  enables_ = enables;
  unsigned disabled = ~enables & kThreadEnableMask;
  disabled_cycles_ += disabled != 0;
  if (!disabled || !enable_rule_) {
    return;
  }
  for (const FetchRequest& fetch : seen.fetch_req) {
    checker_.check(!fetch.valid || !((disabled >> fetch.thread) & 1),
                   "cycle %llu: fetch request of thread %u while its enable is clear",
                   static_cast<unsigned long long>(cycle), fetch.thread);
  }
  const PredRequest& request = seen.pred_req;
  checker_.check(request.kind != SLOT_PREDICT || request.restart || !((disabled >> request.thread) & 1),
                 "cycle %llu: prediction of thread %u while its enable is clear",
                 static_cast<unsigned long long>(cycle), request.thread);
}

// No predecode redirect is raised at an instruction that faulted, and a jump raised while its thread waited for a walk
// or was stopped on a fault still delivers its target
void ReviewCases::check_fault_slot(unsigned thread, const Slot& slot) {
  ThreadState& state = threads_[thread];
  HeldJump& held = state.disabled_jump;
  if (held.armed && slot.ftq_index == (held.index + 1) % kFtqDepth && slot.pc == held.target) {
    held.armed = false;
    ++disabled_resumed_;
  }
  HeldJump& resumed = state.fault_jump;
  if (resumed.armed && slot.ftq_index == (resumed.index + 1) % kFtqDepth && slot.pc == resumed.target) {
    resumed.armed = false;
    ++fault_jumps_;
  }
  if (slot.fault == FAULT_NONE) {
    return;
  }
  straddle_faults_ += slot.fault_upper && (slot.pc & 31) == 30;
  const PredecodeEnd& end = state.predecode_end;
  Slot whole = slot;
  whole.compressed = false;
  bool redirected = end.valid && ends_entry_at(state, end.index, end.length, whole);
  faults_redirected_ += redirected;
  if (!fault_rule_) {
    return;
  }
  checker_.check(!redirected, "thread %u: predecode redirect of entry %u at the instruction of fault slot %s", thread,
                 slot.ftq_index, hex(slot.pc).c_str());
}

// Time the target of a jump found while its thread waited for a fill, against the jump's own slot. The requirement's
// cost assumes a target that hits, so only a target whose line was requested after the last fence.i and long enough
// before the jump for its fill to be over is judged, with the back end ready and at most one other thread squashed
// meanwhile. Programs under translation are left out, because the line is taken as the physical one
void ReviewCases::time_wait_jump(unsigned thread, const Slot& slot) {
  ThreadState& state = threads_[thread];
  WaitJump& jump = state.wait_jump;
  if (!wait_rule_ || !jump.armed || slot.ftq_index != (jump.index + 1) % kFtqDepth || slot.pc != jump.target) {
    return;
  }
  jump.armed = false;
  if (!state.have_last || state.last.ftq_index != jump.index) {
    return;
  }
  uint64_t jump_cycle = state.last_cycle;
  auto requested = line_requested_.find(jump.target & ~uint64_t(63));
  bool line_quiet = requested != line_requested_.end() && requested->second > fence_cycle_ &&
                    requested->second + fill_cycles_ < jump_cycle;
  unsigned others = 0;
  for (unsigned other = 0; other < kThreads; ++other) {
    others += other != thread && threads_[other].squashed && threads_[other].squash_cycle + 6 >= jump_cycle;
  }
  if (!line_quiet || state.not_ready_cycle >= jump_cycle || others > 1) {
    return;
  }
  unsigned cost = cycle_ > jump_cycle ? static_cast<unsigned>(cycle_ - jump_cycle - 1) : 0;
  ++wait_jumps_;
  if (cost > wait_jump_worst_) {
    wait_jump_worst_ = cost;
    wait_jump_worst_cycle_ = jump_cycle;
  }
  if (cost > wait_jump_limit_) {
    ++wait_jumps_over_;
    checker_.check(false,
                   "thread %u: jump at %s found while waiting for a fill (squash in cycle %llu), target %s on the "
                   "port %u cycles after the jump's slot, more than %u",
                   thread, hex(state.last.pc).c_str(), static_cast<unsigned long long>(jump.squash_cycle),
                   hex(jump.target).c_str(), cost, wait_jump_limit_);
  } else {
    checker_.pass();
  }
}

// An entry starts at its first slot, which may lie one parcel past its predicted start
void ReviewCases::note_entry(unsigned thread, const Slot& slot) {
  ThreadState& state = threads_[thread];
  if (!state.have_last || state.last.ftq_index != slot.ftq_index) {
    state.first_pc[slot.ftq_index] = slot.pc;
    state.first_known[slot.ftq_index] = true;
  }
}

bool ReviewCases::ends_entry_at(const ThreadState& state, unsigned index, unsigned length, const Slot& slot) const {
  return slot.ftq_index == index && state.first_known[index] &&
         slot_end(slot) == ((state.first_pc[index] + 2 * uint64_t(length)) & kVaMask);
}

// The flag is set exactly when the next slot of the thread is not the fall-through of this one, unless the target
// of this one is its own fall-through
void ReviewCases::check_flag(unsigned thread, const Slot& slot) {
  ThreadState& state = threads_[thread];
  if (state.have_last && flag_rule_) {
    const Slot& last = state.last;
    bool follows = slot.pc == slot_end(last);
    bool ok = true;
    if (!follows && !last.pred_taken) {
      ok = checker_.check(false, "thread %u: slot at %s follows %s, which does not carry pred_taken", thread,
                          hex(slot.pc).c_str(), hex(last.pc).c_str());
    } else if (follows && last.pred_taken && !target_can_fall_through(last)) {
      ok = checker_.check(false,
                          "thread %u: slot at %s carries pred_taken (entry %u, instruction %08x), but the next slot "
                          "is its fall-through %s in entry %u",
                          thread, hex(last.pc).c_str(), last.ftq_index, last.instr, hex(slot.pc).c_str(),
                          slot.ftq_index);
    } else {
      checker_.pass();
    }
    ++flag_checks_;
    flag_errors_ += !ok;
  }
  state.last = slot;
  state.have_last = slot.fault == FAULT_NONE;
}

// The instruction that a predecode redirect keeps carries the flag of the redirect's own end
void ReviewCases::check_kept(unsigned thread, const Slot& slot) {
  KeptSlot& kept = threads_[thread].kept;
  if (!kept.armed || !ends_entry_at(threads_[thread], kept.index, kept.length, slot) || slot.fault != FAULT_NONE) {
    return;
  }
  kept.armed = false;
  ++kept_seen_[kept.kind];
  if (!flag_rule_) {
    return;
  }
  bool expected = kept.kind == KEPT_JUMP_BEFORE_END;
  checker_.check(slot.pred_taken == expected,
                 "thread %u: kept instruction at %s of entry %u (%s) has pred_taken %d, expected %d", thread,
                 hex(slot.pc).c_str(), slot.ftq_index, kKeptNames[kept.kind], slot.pred_taken, expected);
}

void ReviewCases::arm_kept(unsigned thread, const Squash& squash) {
  ThreadState& state = threads_[thread];
  const PredictedEntry& entry = state.predicted[squash.index];
  state.predecode_end = PredecodeEnd{true, squash.index, squash.length};
  state.kept.armed = false;
  if (!entry.valid || squash.length == 0) {
    return;
  }
  bool jump = squash.end_type == END_JUMP || squash.end_type == END_CALL;
  KeptKind kind;
  if (jump && squash.length < entry.length) {
    kind = KEPT_JUMP_BEFORE_END;
  } else if (squash.end_type == END_FALL && entry.end_type != END_FALL && squash.length == entry.length) {
    kind = KEPT_TAKEN_END_CLOSED;
  } else {
    return;
  }
  ++kept_armed_[kind];
  state.kept = KeptSlot{true, squash.index, squash.length, kind};

  // Judge a kept instruction that transferred before its squash showed on the bus
  if (state.have_last) {
    check_kept(thread, state.last);
  }
}

// Two windows of one thread in one cycle need room for two, and one window room for one
void ReviewCases::check_room(const Observation& seen, const FetchRoom& room) {
  std::array<unsigned, kThreads> windows{};
  std::array<bool, kThreads> first_issued{};
  unsigned squashed = 0;
  for (unsigned thread = 0; thread < kThreads; ++thread) {
    squashed |= seen.squash[thread].valid ? 1u << thread : 0;
  }
  for (const FetchRequest& fetch : seen.fetch_req) {
    if (!fetch.valid || fetch.thread >= kThreads) {
      continue;
    }
    ++windows[fetch.thread];
    first_issued[fetch.thread] =
        first_issued[fetch.thread] || (room.first_valid[fetch.thread] && fetch.window == room.first_window[fetch.thread]);
  }

  for (unsigned thread = 0; thread < kThreads; ++thread) {
    bool squashed_now = (squashed >> thread) & 1;
    unsigned in_flight = windows_before_[0][thread] + (((squashed_before_[0] >> thread) & 1) ? 0 : windows_before_[1][thread]);
    unsigned free = room.align_free[thread];
    unsigned space = squashed_now ? 4 : (free > in_flight ? free - in_flight : 0);

    // The corner: room for one, and a second window in another bank that only the room keeps out
    bool split = room.first_valid[thread] && room.second_valid[thread] &&
                 (room.first_window[thread] & 3) != (room.second_window[thread] & 3);
    if (space == 1 && split && first_issued[thread]) {
      ++room_one_pairs_split_;
    }
    if (space == 1 && windows[thread] > 0) {
      ++room_one_pairs_;
    }
    pairs_ += windows[thread] == 2;

    if (windows[thread] > 0 && room_rule_) {
      ++room_checks_;
      bool ok = checker_.check(windows[thread] <= space,
                               "thread %u: %u windows on fetch_req with room for %u (align_free %u, %u windows in "
                               "flight%s)",
                               thread, windows[thread], space, free, in_flight, squashed_now ? ", squashed" : "");
      room_errors_ += !ok;
    }
  }
  windows_before_[1] = windows_before_[0];
  windows_before_[0] = windows;
  squashed_before_[1] = squashed_before_[0];
  squashed_before_[0] = squashed;
}

void ReviewCases::report() {
  if (!flag_rule_ && !room_rule_ && !test_.options.count("min_room_one_pairs") &&
      !test_.options.count("min_jumps_before_end") && !test_.options.count("min_taken_ends_closed") &&
      !test_.options.count("min_fill_wait_jumps") && !test_.options.count("min_straddle_faults") &&
      !test_.options.count("min_fault_stop_jumps") && !test_.options.count("min_disabled_predecodes") &&
      !test_.options.count("min_same_bank_pairs")) {
    return;
  }
  std::printf("  review cases: %llu slot flags checked (%llu wrong), kept by a predecode redirect: %llu %s (%llu seen "
              "on the port), %llu %s (%llu seen)\n",
              static_cast<unsigned long long>(flag_checks_), static_cast<unsigned long long>(flag_errors_),
              static_cast<unsigned long long>(kept_armed_[0]), kKeptNames[0],
              static_cast<unsigned long long>(kept_seen_[0]), static_cast<unsigned long long>(kept_armed_[1]),
              kKeptNames[1], static_cast<unsigned long long>(kept_seen_[1]));
  std::printf("  review cases: %llu fetch picks checked against the room (%llu over), %llu cycles with two windows of "
              "one thread, %llu windows picked with room for one (%llu with a second window in another bank "
              "offered)\n",
              static_cast<unsigned long long>(room_checks_), static_cast<unsigned long long>(room_errors_),
              static_cast<unsigned long long>(pairs_), static_cast<unsigned long long>(room_one_pairs_),
              static_cast<unsigned long long>(room_one_pairs_split_));

  std::printf("  review cases: %llu predecode redirects to a direct jump while the thread waited for a fill, %llu "
              "judged, worst cost %u (jump in cycle %llu), %llu over %u\n",
              static_cast<unsigned long long>(wait_jumps_armed_), static_cast<unsigned long long>(wait_jumps_),
              wait_jump_worst_, static_cast<unsigned long long>(wait_jump_worst_cycle_),
              static_cast<unsigned long long>(wait_jumps_over_), wait_jump_limit_);

  std::printf("  review cases: %llu fault slots on the upper half of a window's last parcel, %llu fault slots whose "
              "instruction raised a predecode redirect, %llu jumps raised while the thread waited for a walk or was "
              "stopped on a fault (%llu targets delivered)\n",
              static_cast<unsigned long long>(straddle_faults_), static_cast<unsigned long long>(faults_redirected_),
              static_cast<unsigned long long>(fault_jumps_armed_), static_cast<unsigned long long>(fault_jumps_));

  std::printf("  review cases: %llu cycles with a thread disabled, %llu predecode redirects of a disabled thread "
              "(%llu targets delivered)\n",
              static_cast<unsigned long long>(disabled_cycles_), static_cast<unsigned long long>(disabled_predecodes_),
              static_cast<unsigned long long>(disabled_resumed_));
  std::printf("  review cases: %llu back-end and predecode squashes of two threads in one cycle, %llu with targets in "
              "one bank\n",
              static_cast<unsigned long long>(same_cycle_pairs_), static_cast<unsigned long long>(same_bank_pairs_));

  // Fail a test whose corner was reached too rarely
  check_minimum(checker_, test_, "min_room_one_pairs", room_one_pairs_split_,
                "windows picked with room for one and a second window offered in another bank");
  check_minimum(checker_, test_, "min_fill_wait_jumps", wait_jumps_,
                "jumps found while waiting for a fill judged with their target at hand");
  check_minimum(checker_, test_, "min_same_bank_pairs", same_bank_pairs_,
                "back-end and predecode squashes in one cycle with targets in one bank");
  check_minimum(checker_, test_, "min_disabled_predecodes", disabled_resumed_,
                "predecode redirects of a disabled thread delivered their target");
  check_minimum(checker_, test_, "min_straddle_faults", straddle_faults_,
                "fault slots on the upper half of a window's last parcel");
  check_minimum(checker_, test_, "min_fault_stop_jumps", fault_jumps_,
                "targets of jumps raised in a walk wait or fault stop delivered");
  for (unsigned kind = 0; kind < KEPT_KINDS; ++kind) {
    if (!test_.options.count(kKeptOptions[kind])) {
      continue;
    }
    uint64_t need = static_cast<uint64_t>(test_.number(kKeptOptions[kind], 1));
    checker_.check(kept_seen_[kind] >= need, "%llu %s seen on the port, expected at least %llu",
                   static_cast<unsigned long long>(kept_seen_[kind]), kKeptNames[kind],
                   static_cast<unsigned long long>(need));
  }
}

}  // namespace tb
