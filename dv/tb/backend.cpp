// Back-end model

#include "backend.h"

#include <algorithm>
#include <cstdio>

#include "riscv.h"

namespace tb {

namespace {

// Slots of a redirected thread stay stale in the redirect cycle and the next,
// because the port register was loaded before the squash reached deliver
constexpr uint64_t kRedirectShadow = 1;

uint64_t va48(uint64_t address) { return address & kVaMask; }

unsigned fault_of(const Record& record) {
  return record.trap_name == "trap_instruction_page_fault" ? FAULT_PAGE : FAULT_ACCESS;
}

}  // namespace

Backend::Backend(Checker& checker, uint64_t seed, Memory& memory, const BackendConfig& config)
    : checker_(checker), random_(seed), memory_(memory), config_(config) {}

void Backend::assign(unsigned thread, const Program* program) { threads_[thread].program = program; }

size_t Backend::length(unsigned thread) const {
  const Thread& state = threads_[thread];
  return state.program ? records(state).size() : 0;
}

uint64_t Backend::next_pc(unsigned thread) const {
  const Thread& state = threads_[thread];
  return state.program && state.position < records(state).size() ? records(state)[state.position].pc : 0;
}

bool Backend::started(unsigned thread) const {
  return threads_[thread].program && threads_[thread].phase != Phase::Idle;
}

bool Backend::stopped(unsigned thread) const { return threads_[thread].phase == Phase::Stopped; }

bool Backend::done(unsigned thread) const { return stopped(thread) && !threads_[thread].pending.valid; }

bool Backend::finished() const {
  for (unsigned id = 0; id < kThreads; ++id) {
    if (threads_[id].program && !done(id)) {
      return false;
    }
  }
  return true;
}

void Backend::reset(uint64_t cycle) {
  cycle_ = cycle;
  last_progress_ = cycle;
  for (unsigned id = 0; id < kThreads; ++id) {
    pattern_[id].wait = 0;
    Thread& thread = threads_[id];
    const Program* program = thread.program;
    thread = Thread();
    thread.program = program;
    if (!program) {
      continue;
    }

    // Thread start at the entry point after a random delay
    Redirect start;
    start.valid = true;
    start.thread = id;
    start.cause = CAUSE_THREAD_START;
    start.target = va48(program->entry);
    uint64_t delay = (config_.start_in_first_cycle && id == 0) ? 0 : random_.range(0, config_.start_delay_max);
    thread.pending = Pending{true, start, cycle + delay, true, PRIV_M};
  }
}

void Backend::drive(uint64_t cycle, BackendDrive& drive) {
  cycle_ = cycle;
  checker_.set_cycle(cycle);
  drive = BackendDrive();
  sent_ = Redirect();

  // Announce the ready pattern
  if (pattern_set() && cycle == config_.ready_from) {
    std::printf("cycle %llu: ready pattern starts for %llu cycles:%s\n", static_cast<unsigned long long>(cycle),
                static_cast<unsigned long long>(config_.ready_cycles), pattern_text().c_str());
  } else if (pattern_set() && cycle == config_.ready_from + config_.ready_cycles) {
    std::printf("cycle %llu: ready pattern ends\n", static_cast<unsigned long long>(cycle));
  }

  for (unsigned id = 0; id < kThreads; ++id) {
    drive_thread(id, drive);
  }
  send_redirect(cycle, drive.redirect);
  send_retire(cycle, drive.retire);
  for (unsigned id = 0; id < kThreads; ++id) {
    drive.priv[id] = threads_[id].priv;
    drive.satp[id] = threads_[id].satp;
  }
  ready_ = drive.ready;
}

void Backend::drive_thread(unsigned id, BackendDrive& drive) {
  Thread& thread = threads_[id];

  // Ready with occasional long stalls
  if (thread.stall > 0) {
    --thread.stall;
    thread.ready = false;
  } else if (random_.percent(config_.ready_stall_percent)) {
    thread.stall = static_cast<unsigned>(random_.range(5, 40));
    thread.ready = false;
  } else {
    thread.ready = random_.percent(config_.ready_percent);
  }
  // Override the draw rather than skip it, so the back end's later draws stay as they are without the pattern
  if (in_pattern(cycle_) && ((patterned() >> id) & 1)) {
    thread.ready = pattern_ready(id, cycle_);
  }
  for (const ReadyStall& stall : config_.stalls) {
    if (cycle_ < stall.from || cycle_ >= stall.to) {
      continue;
    }
    if (id == stall.thread) {
      thread.ready = false;
    } else if (stall.slow == static_cast<int>(id)) {
      thread.ready = cycle_ % stall.slow_period == stall.slow_phase;
    }
  }
  if (thread.ready) {
    drive.ready |= 1u << id;
  }

  // Instruction count as a random walk
  int step = static_cast<int>(random_.range(0, 4)) - 2;
  int count = static_cast<int>(thread.icount) + step;
  const int ceiling = static_cast<int>(config_.icount_max);
  const int floor = ((config_.icount_high >> id) & 1) ? ceiling - ceiling / 10 : 0;
  thread.icount = static_cast<unsigned>(std::clamp(count, floor, ceiling));
  drive.icount[id] = thread.icount;

  // Stop once every closed entry has retired; the open one goes with the flush
  if (thread.phase == Phase::Finishing && !thread.pending.valid) {
    bool drained = thread.entries.empty() || (thread.entries.size() == 1 && !thread.entries.front().closed);
    if (drained) {
      Redirect stop;
      stop.valid = true;
      stop.thread = id;
      stop.cause = CAUSE_THREAD_STOP;
      thread.pending = Pending{true, stop, cycle_ + random_.range(0, config_.stop_delay_max), false, PRIV_M};
    }
  }
}

void Backend::send_redirect(uint64_t cycle, Redirect& out) {
  // Oldest resolved redirect first, ties at random
  int chosen = -1;
  unsigned offset = static_cast<unsigned>(random_.range(0, kThreads - 1));
  for (unsigned step = 0; step < kThreads; ++step) {
    unsigned id = (step + offset) % kThreads;
    const Pending& pending = threads_[id].pending;
    if (!pending.valid || pending.ready_cycle > cycle) {
      continue;
    }
    if (chosen < 0 || pending.ready_cycle < threads_[chosen].pending.ready_cycle) {
      chosen = static_cast<int>(id);
    }
  }
  if (chosen < 0) {
    return;
  }

  Pending pending = threads_[chosen].pending;
  threads_[chosen].pending = Pending();
  issue(cycle, static_cast<unsigned>(chosen), pending, out);
}

void Backend::issue(uint64_t cycle, unsigned id, const Pending& pending, Redirect& out) {
  Thread& thread = threads_[id];
  out = pending.redirect;
  sent_ = out;
  thread.last_redirect = out;
  ++thread.stats.redirects[out.cause];
  last_progress_ = cycle;

  thread.shadow = true;
  thread.shadow_until = cycle + kRedirectShadow;
  thread.have_last = false;
  thread.check_target = false;
  thread.satp_changed = false;
  if (thread.fence.pending) {
    thread.fence.pending = false;
    thread.fence.sent_cycle = cycle;
  }
  if (out.cause == CAUSE_SFENCE_VMA) {
    thread.table_stores.clear();
  }
  if (pending.change_priv) {
    thread.priv = pending.priv;
  }
  if (out.cause == CAUSE_THREAD_STOP) {
    thread.phase = Phase::Stopped;
    thread.entries.clear();
    return;
  }
  if (out.cause == CAUSE_THREAD_START) {
    thread.entries.clear();
    if (!pending.resume) {
      thread.satp = 0;
    }
  }
  thread.phase = Phase::Running;
  thread.expect_first = true;
  thread.first_pc = out.target;
  thread.first_index = out.cause == CAUSE_THREAD_START ? 0 : (out.ftq_index + 1) % kFtqDepth;
  for (Entry& entry : thread.entries) {
    if (entry.waiting_redirect) {
      entry.waiting_redirect = false;
      entry.retire_after = cycle + 1;
    }
  }
}

// A back end may redirect at any received instruction; the target is the path's own next PC
bool Backend::cut(uint64_t cycle, unsigned id, BackendDrive& drive) {
  Thread& thread = threads_[id];
  if (drive.redirect.valid || !thread.program || thread.phase != Phase::Running || thread.pending.valid ||
      thread.expect_first || (thread.shadow && cycle <= thread.shadow_until) || thread.entries.empty() ||
      thread.entries.back().closed || thread.position == 0 || thread.position >= records(thread).size()) {
    return false;
  }
  Entry& entry = thread.entries.back();
  Redirect redirect = path_redirect(id);
  cycle_ = cycle;
  close_entry(entry, entry.parcels, entry.last_end, redirect.target, true);
  issue(cycle, id, Pending{true, redirect, cycle, false, thread.priv}, drive.redirect);
  return true;
}

bool Backend::next_target(unsigned id, uint64_t& target) const {
  const Thread& thread = threads_[id];
  if (!thread.program || thread.position >= records(thread).size()) {
    return false;
  }
  target = va48(records(thread)[thread.position].pc);
  return true;
}

// The thread's log goes on from its next record, so a start there keeps privilege, satp and memory as they are
bool Backend::restart(uint64_t cycle, unsigned id, bool stop_first, BackendDrive& drive) {
  Thread& thread = threads_[id];
  if (drive.redirect.valid || !thread.program || thread.phase != Phase::Running || thread.pending.valid ||
      thread.position >= records(thread).size()) {
    return false;
  }
  Redirect start;
  start.valid = true;
  start.thread = id;
  start.cause = CAUSE_THREAD_START;
  start.target = va48(records(thread)[thread.position].pc);
  Pending resume{true, start, cycle, false, thread.priv, true};
  cycle_ = cycle;

  // Stop now and start again once the stop has settled
  if (stop_first) {
    Redirect stop;
    stop.valid = true;
    stop.thread = id;
    stop.cause = CAUSE_THREAD_STOP;
    issue(cycle, id, Pending{true, stop, cycle, false, thread.priv}, drive.redirect);
    resume.ready_cycle = cycle + random_.range(1, config_.start_delay_max);
    thread.pending = resume;
    return true;
  }
  issue(cycle, id, resume, drive.redirect);
  return true;
}

void Backend::send_retire(uint64_t cycle, Retire& out) {
  if (!random_.percent(config_.retire_percent)) {
    return;
  }
  unsigned offset = static_cast<unsigned>(random_.range(0, kThreads - 1));
  for (unsigned step = 0; step < kThreads; ++step) {
    unsigned id = (step + offset) % kThreads;
    Thread& thread = threads_[id];
    if (thread.entries.empty()) {
      continue;
    }
    const Entry& head = thread.entries.front();
    if (!head.closed || head.waiting_redirect || head.retire_after > cycle) {
      continue;
    }
    out.valid = true;
    out.thread = id;
    out.ftq_index = head.index;
    out.length = head.length;
    out.target = head.target;
    out.end_type = head.end_type;
    thread.entries.pop_front();
    ++thread.stats.retirements;
    return;
  }
}

void Backend::observe(uint64_t cycle, const Slot* slots, unsigned lanes) {
  cycle_ = cycle;
  checker_.set_cycle(cycle);
  unsigned threads_seen = 0;
  for (unsigned lane = 0; lane < lanes; ++lane) {
    const Slot& slot = slots[lane];
    if (!slot.valid) {
      continue;
    }
    if (!checker_.check(slot.thread < kThreads, "lane %u: thread %u out of range", lane, slot.thread)) {
      continue;
    }
    threads_seen |= 1u << slot.thread;
    if (ready_ & (1u << slot.thread)) {
      take_slot(slot.thread, slot);
    }
  }
  checker_.check(__builtin_popcount(threads_seen) <= 2, "slots of %d threads in one cycle",
                 __builtin_popcount(threads_seen));
  watch_transfers(cycle, slots, lanes);
}

void Backend::take_slot(unsigned id, const Slot& slot) {
  Thread& thread = threads_[id];
  if (!thread.program || thread.phase == Phase::Idle) {
    checker_.fail("thread %u: slot at %s before its thread start", id, hex(slot.pc).c_str());
    return;
  }
  if (thread.shadow && cycle_ <= thread.shadow_until) {
    ++thread.stats.ignored_slots;
    return;
  }
  if (thread.phase == Phase::Stopped) {
    checker_.fail("thread %u: slot at %s after thread stop", id, hex(slot.pc).c_str());
    return;
  }
  check_path(id, slot);
  if (thread.phase == Phase::Diverged || thread.phase == Phase::Finishing) {
    ++thread.stats.wrong_slots;
    check_memory(id, slot);
    return;
  }

  // A predicted-taken slot is only known right once its successor arrives
  if (thread.check_target) {
    thread.check_target = false;
    const std::vector<Record>& path = records(thread);
    if (va48(path[thread.position].pc) != slot.pc) {
      const Record& taken = path[thread.target_record];
      schedule(id, path_redirect(id), false, taken.priv, true);
      ++thread.stats.wrong_slots;
      return;
    }
  }
  match(id, slot);
}

// Per thread, the slots since the last redirect form one path
void Backend::check_path(unsigned id, const Slot& slot) {
  Thread& thread = threads_[id];
  if (thread.expect_first) {
    thread.expect_first = false;
    checker_.check(slot.pc == thread.first_pc, "thread %u: first slot after redirect at %s, expected %s", id,
                   hex(slot.pc).c_str(), hex(thread.first_pc).c_str());
    checker_.check(slot.ftq_index == thread.first_index,
                   "thread %u: first slot after redirect in entry %u, expected %u", id, slot.ftq_index,
                   thread.first_index);
  } else if (thread.have_last) {
    const Slot& last = thread.last;
    unsigned next_index = (last.ftq_index + 1) % kFtqDepth;
    checker_.check(last.fault == FAULT_NONE, "thread %u: slot at %s follows a fault slot without a redirect", id,
                   hex(slot.pc).c_str());
    if (last.pred_taken) {
      checker_.check(slot.ftq_index == next_index,
                     "thread %u: slot at %s after a predicted-taken end stays in entry %u", id,
                     hex(slot.pc).c_str(), slot.ftq_index);
    } else {
      uint64_t expected = va48(last.pc + (last.compressed ? 2 : 4));
      checker_.check(slot.pc == expected, "thread %u: slot at %s does not follow %s", id, hex(slot.pc).c_str(),
                     hex(last.pc).c_str());
      checker_.check(slot.ftq_index == last.ftq_index || slot.ftq_index == next_index,
                     "thread %u: slot at %s jumps from entry %u to %u", id, hex(slot.pc).c_str(), last.ftq_index,
                     slot.ftq_index);
    }
  }
  thread.last = slot;
  thread.have_last = true;
}

// Off the path the bytes must still match memory, where a store has not changed them
void Backend::check_memory(unsigned id, const Slot& slot) {
  Thread& thread = threads_[id];
  if (slot.fault != FAULT_NONE || thread.satp_changed) {
    return;
  }
  auto extend = [](uint64_t va) { return (va & (uint64_t(1) << 47)) ? va | ~kVaMask : va; };

  // Skip a slot whose walk reads an entry stored since the last fence, because it may still be fetched under
  // the entry's old value
  if (!thread.table_stores.empty() &&
      (walk_reads_store(thread, extend(slot.pc)) || walk_reads_store(thread, extend(slot.pc + 2)))) {
    return;
  }
  Translation lower = translate(memory_, thread.satp, thread.priv, extend(slot.pc), true);
  if (!lower.ok || !Memory::in_range(lower.pa, 2) || memory_.modified(lower.pa, 2)) {
    return;
  }
  uint32_t raw = static_cast<uint32_t>(memory_.read(lower.pa, 2));
  if (!is_compressed(raw)) {
    Translation upper = translate(memory_, thread.satp, thread.priv, extend(slot.pc + 2), true);
    if (!upper.ok || !Memory::in_range(upper.pa, 2) || memory_.modified(upper.pa, 2)) {
      return;
    }
    raw |= static_cast<uint32_t>(memory_.read(upper.pa, 2)) << 16;
  }
  Expansion expansion = expand(raw);
  ++thread.stats.wrong_checked;
  checker_.check(slot.compressed == is_compressed(raw), "thread %u: off-path slot at %s compressed flag %d", id,
                 hex(slot.pc).c_str(), slot.compressed);
  if (expansion.legal) {
    bool same = slot.instr == expansion.instr;
    checker_.check(same, "thread %u: off-path slot at %s holds %08x, memory has %08x%s", id, hex(slot.pc).c_str(),
                   slot.instr, expansion.instr, same ? "" : fence_note(thread).c_str());
  }
}

void Backend::match(unsigned id, const Slot& slot) {
  Thread& thread = threads_[id];
  const std::vector<Record>& path = records(thread);
  const Record& record = path[thread.position];
  if (!checker_.check(va48(record.pc) == slot.pc, "thread %u: slot at %s, program continues at %s (log line %u)",
                      id, hex(slot.pc).c_str(), hex(record.pc).c_str(), record.line)) {
    resync(id);
    return;
  }

  // Open an entry at its first slot; the previous one closes by its successor
  if (thread.entries.empty() || thread.entries.back().closed || thread.entries.back().index != slot.ftq_index) {
    if (!thread.entries.empty() && !thread.entries.back().closed) {
      Entry& previous = thread.entries.back();
      close_entry(previous, previous.parcels, previous.last_end, slot.pc, false);
    }
    checker_.check(thread.entries.size() < kFtqDepth, "thread %u: more than %u entries live", id, kFtqDepth);
    Entry entry;
    entry.index = slot.ftq_index;
    entry.start = slot.pc;
    thread.entries.push_back(entry);
  }
  Entry& entry = thread.entries.back();
  unsigned before = static_cast<unsigned>((slot.pc - entry.start) / 2);

  Redirect redirect;
  redirect.thread = id;
  redirect.ftq_index = entry.index;

  // Faults: an injected L2 error is retried by a trap to the same PC
  if (slot.fault != FAULT_NONE && !record.fetch_fault) {
    bool injected = slot.fault == FAULT_ACCESS && injected_fault(thread, slot.pc);
    if (injected) {
      ++thread.stats.injected_faults;
    } else {
      checker_.fail("thread %u: fetch fault %u at %s, the program runs on", id, slot.fault, hex(slot.pc).c_str());
    }
    redirect.cause = CAUSE_TRAP;
    redirect.length = before;
    redirect.end_type = static_cast<unsigned>(random_.range(0, 7));
    redirect.target = slot.pc;
    schedule(id, redirect, false, thread.priv, true);
    return;
  }
  if (record.fetch_fault) {
    checker_.check(slot.fault == fault_of(record), "thread %u: fault %u at %s, expected %u", id, slot.fault,
                   hex(slot.pc).c_str(), fault_of(record));
    bool upper = record.tval != record.pc;
    checker_.check(slot.fault_upper == upper, "thread %u: fault at %s with upper flag %d, expected %d", id,
                   hex(slot.pc).c_str(), slot.fault_upper, upper);
    ++thread.position;
    ++thread.stats.records;
    last_progress_ = cycle_;
    redirect.cause = CAUSE_TRAP;
    redirect.length = before;
    redirect.end_type = static_cast<unsigned>(random_.range(0, 7));
    redirect.target = va48(path[thread.position].pc);
    schedule(id, redirect, true, record.next_priv, true);
    return;
  }

  // The instruction itself
  Expansion expansion = expand(record.raw);
  if (expansion.legal) {
    bool same = slot.instr == expansion.instr;
    checker_.check(same, "thread %u: at %s instruction %08x, expected %08x%s", id, hex(slot.pc).c_str(), slot.instr,
                   expansion.instr, same ? "" : fence_note(thread).c_str());
  }
  checker_.check(slot.compressed == record.compressed, "thread %u: at %s compressed flag %d, expected %d", id,
                 hex(slot.pc).c_str(), slot.compressed, record.compressed);
  unsigned bytes = record.compressed ? 2 : 4;
  entry.parcels = before + bytes / 2;
  checker_.check(entry.parcels <= kMaxStreamParcels, "thread %u: entry %u holds %u parcels", id, entry.index,
                 entry.parcels);
  ++thread.stats.correct_slots;
  ++thread.stats.records;
  ++thread.position;
  last_progress_ = cycle_;
  apply_side_effects(thread, record);

  if (record.trap) {
    redirect.cause = CAUSE_TRAP;
    redirect.length = before;
    redirect.end_type = static_cast<unsigned>(random_.range(0, 7));
    redirect.target = va48(path[thread.position].pc);
    schedule(id, redirect, true, record.next_priv, true);
    return;
  }
  if (thread.position == path.size()) {
    thread.phase = Phase::Finishing;
    return;
  }

  uint64_t next = path[thread.position].pc;
  uint32_t instr = expansion.legal ? expansion.instr : 0;
  bool taken = is_jump(instr) || next != record.pc + bytes;
  entry.last_end = resolved_end_type(instr, taken);
  redirect.target = va48(next);
  redirect.length = entry.parcels;

  if (is_mret(instr) || is_sret(instr)) {
    redirect.cause = CAUSE_TRAP_RETURN;
    redirect.end_type = END_TRAP;
    schedule(id, redirect, true, record.next_priv, true);
  } else if (is_fence_i(instr)) {
    redirect.cause = CAUSE_FENCE_I;
    redirect.end_type = END_FALL;
    schedule(id, redirect, false, thread.priv, true);
  } else if (is_sfence_vma(instr)) {
    redirect.cause = CAUSE_SFENCE_VMA;
    redirect.end_type = END_FALL;
    redirect.sfence_addr_valid = rs1_of(instr) != 0;
    redirect.sfence_addr = va48(record.rs1_value);
    redirect.sfence_asid_valid = rs2_of(instr) != 0;
    redirect.sfence_asid = static_cast<unsigned>(record.rs2_value & 0xFFFF);
    note_fence(thread, record, redirect);
    schedule(id, redirect, false, thread.priv, true);
  } else if (taken != slot.pred_taken) {
    redirect.cause = CAUSE_MISPREDICT;
    redirect.end_type = entry.last_end;
    schedule(id, redirect, false, thread.priv, true);
  } else if (taken) {
    thread.check_target = true;
    thread.target_record = thread.position - 1;
  }
}

// After a reported error, get the thread back on its path
void Backend::resync(unsigned id) {
  Thread& thread = threads_[id];
  if (!thread.entries.empty() && !thread.entries.back().closed && thread.position > 0) {
    schedule(id, path_redirect(id), false, thread.priv, true);
  } else {
    Redirect redirect = thread.last_redirect;
    schedule(id, redirect, false, thread.priv, false);
  }
}

void Backend::apply_side_effects(Thread& thread, const Record& record) {
  for (const Store& store : record.stores) {
    Translation translation = translate(memory_, thread.satp, record.priv, store.address, false);
    if (!checker_.check(translation.ok, "store to %s does not translate", hex(store.address).c_str())) {
      continue;
    }

    // Check that the store stays in the program's own region
    // A store into another program's code changes that thread's bytes under it, while its
    // commit log still holds the bytes of the program run alone.
    uint64_t base = thread.program->base;
    checker_.check(translation.pa >= base && translation.pa + store.bytes <= base + kProgramRegionBytes,
                   "%s stores to %s, outside its region from %s", thread.program->name.c_str(),
                   hex(translation.pa).c_str(), hex(base).c_str());
    memory_.write(translation.pa, store.data, store.bytes);
    if ((thread.satp >> 60) != kSatpModeBare) {
      thread.table_stores.insert(translation.pa & ~uint64_t(7));
    }
  }
  if (record.satp_write) {
    thread.satp = record.satp;
    thread.satp_changed = true;
  }
}

// Keep the fence, and the size of the leaf its address lies in under the tables that its stores left
void Backend::note_fence(Thread& thread, const Record& record, const Redirect& redirect) {
  Fence& fence = thread.fence;
  fence = Fence();
  fence.seen = true;
  fence.pending = true;
  fence.pc = record.pc;
  fence.redirect = redirect;
  if (redirect.sfence_addr_valid && (thread.satp >> 60) != kSatpModeBare) {
    WalkResult leaf = walk(memory_, thread.satp, record.rs1_value);
    fence.leaf_found = leaf.fault == FAULT_NONE;
    fence.leaf_level = leaf.level;
  }
}

// True when the walk of VA under the thread's satp reads a doubleword stored since its last fence
bool Backend::walk_reads_store(const Thread& thread, uint64_t va) const {
  unsigned mode = static_cast<unsigned>(thread.satp >> 60);
  int levels = mode == kSatpModeSv39 ? 3 : mode == kSatpModeSv48 ? 4 : 0;
  uint64_t table = (thread.satp & ((uint64_t(1) << 44) - 1)) << 12;
  for (int level = levels - 1; level >= 0; --level) {
    uint64_t address = table + ((va >> (12 + 9 * level)) & 0x1FF) * 8;
    if (thread.table_stores.count(address)) {
      return true;
    }
    uint64_t pte = memory_.read(address, 8);
    if (!(pte & 1) || (pte & 0xA)) {
      return false;
    }
    table = ((pte >> 10) & ((uint64_t(1) << 44) - 1)) << 12;
  }
  return false;
}

// The thread's last fence, for a message about a slot that disagrees after it
std::string Backend::fence_note(const Thread& thread) const {
  static const char* const sizes[] = {"4 KB", "2 MB", "1 GB", "512 GB"};
  const Fence& fence = thread.fence;
  if (!fence.seen || fence.pending) {
    return "";
  }
  const Redirect& redirect = fence.redirect;
  std::string note = ", " + std::to_string(cycle_ - fence.sent_cycle) + " cycles after the sfence.vma at " +
                     hex(fence.pc);
  if (redirect.sfence_addr_valid) {
    note += " by address " + hex(redirect.sfence_addr);
    if (fence.leaf_found && fence.leaf_level < 4) {
      note += std::string(" on a ") + sizes[fence.leaf_level] + " leaf";
    }
  }
  if (redirect.sfence_asid_valid) {
    note += (redirect.sfence_addr_valid ? " and ASID " : " by ASID ") + std::to_string(redirect.sfence_asid);
  }
  if (!redirect.sfence_addr_valid && !redirect.sfence_asid_valid) {
    note += " of all entries";
  }
  return note;
}

bool Backend::injected_fault(const Thread& thread, uint64_t pc) {
  if (!error_query_) {
    return false;
  }
  for (uint64_t offset : {0, 2}) {
    Translation translation = translate(memory_, thread.satp, thread.priv, pc + offset, true);
    if (translation.ok && error_query_(translation.pa)) {
      return true;
    }
  }
  return false;
}

// Mispredict of the thread's open entry, to the next PC of its path
Redirect Backend::path_redirect(unsigned id) const {
  const Thread& thread = threads_[id];
  const Entry& entry = thread.entries.back();
  Redirect redirect;
  redirect.valid = true;
  redirect.thread = id;
  redirect.ftq_index = entry.index;
  redirect.cause = CAUSE_MISPREDICT;
  redirect.length = entry.parcels;
  redirect.end_type = entry.last_end;
  redirect.target = va48(records(thread)[thread.position].pc);
  return redirect;
}

void Backend::schedule(unsigned id, Redirect redirect, bool change_priv, unsigned priv, bool close) {
  Thread& thread = threads_[id];
  redirect.valid = true;
  redirect.thread = id;
  uint64_t delay = random_.range(config_.resolve_min, config_.resolve_max);
  thread.pending = Pending{true, redirect, cycle_ + delay, change_priv, priv};
  thread.phase = Phase::Diverged;
  thread.check_target = false;
  if (close && !thread.entries.empty()) {
    unsigned end_type = redirect.cause == CAUSE_TRAP ? END_TRAP : redirect.end_type;
    close_entry(thread.entries.back(), redirect.length, end_type, redirect.target, true);
  }
}

void Backend::close_entry(Entry& entry, unsigned length, unsigned end_type, uint64_t target, bool by_redirect) {
  entry.closed = true;
  entry.length = length;
  entry.end_type = end_type;
  entry.target = target;
  entry.waiting_redirect = by_redirect;
  entry.retire_after = cycle_ + 1;
}

bool Backend::pattern_set() const {
  unsigned own = 0;
  for (unsigned period : config_.thread_period) {
    own |= period;
  }
  return config_.ready_period != 0 || own != 0 || config_.held_low != 0;
}

unsigned Backend::patterned() const {
  unsigned threads = config_.held_low;
  for (unsigned id = 0; id < kThreads; ++id) {
    if (config_.thread_period[id] != 0 || (config_.ready_period != 0 && ((config_.ready_threads >> id) & 1))) {
      threads |= 1u << id;
    }
  }
  return threads;
}

unsigned Backend::pattern_period(unsigned id) const {
  if ((config_.held_low >> id) & 1) {
    return 0;
  }
  if (config_.thread_period[id] != 0) {
    return config_.thread_period[id];
  }
  return ((patterned() >> id) & 1) ? config_.ready_period : 0;
}

bool Backend::in_pattern(uint64_t cycle) const {
  return pattern_set() && cycle >= config_.ready_from && cycle < config_.ready_from + config_.ready_cycles;
}

bool Backend::pattern_ready(unsigned id, uint64_t cycle) const {
  if ((config_.held_low >> id) & 1) {
    return false;
  }
  const unsigned own = config_.thread_period[id];
  if (own != 0) {
    const unsigned offset = static_cast<unsigned>((cycle - config_.ready_from) % own);
    return (offset + own - config_.thread_phase[id] % own) % own < config_.ready_width;
  }
  const unsigned period = config_.ready_period;
  return (cycle + period - id % period) % period < config_.ready_width;
}

std::string Backend::pattern_text() const {
  std::string text;
  char part[80];
  for (unsigned id = 0; id < kThreads; ++id) {
    if (!threads_[id].program) {
      std::snprintf(part, sizeof(part), " t%u idle", id);
    } else if ((config_.held_low >> id) & 1) {
      std::snprintf(part, sizeof(part), " t%u held low", id);
    } else if (config_.thread_period[id] != 0) {
      std::snprintf(part, sizeof(part), " t%u ready %u in %u from offset %u", id, config_.ready_width,
                    config_.thread_period[id], config_.thread_phase[id]);
    } else if ((patterned() >> id) & 1) {
      std::snprintf(part, sizeof(part), " t%u ready %u in %u from cycles %u mod %u", id, config_.ready_width,
                    config_.ready_period, id % config_.ready_period, config_.ready_period);
    } else {
      std::snprintf(part, sizeof(part), " t%u ready %u%%", id, config_.ready_percent);
    }
    text += part;
  }
  return text;
}

// From its start until the last instruction of its log has transferred
bool Backend::holds_work(unsigned id) const {
  const Thread& thread = threads_[id];
  return thread.program && thread.phase != Phase::Idle && thread.phase != Phase::Stopped &&
         thread.position < records(thread).size();
}

void Backend::watch_transfers(uint64_t cycle, const Slot* slots, unsigned lanes) {
  if (!in_pattern(cycle)) {
    return;
  }

  // Count the slots that transfer, by thread
  std::array<uint64_t, kThreads> taken{};
  for (unsigned lane = 0; lane < lanes; ++lane) {
    const Slot& slot = slots[lane];
    if (slot.valid && slot.thread < kThreads && ((ready_ >> slot.thread) & 1)) {
      ++taken[slot.thread];
    }
  }

  // Time each wait for a transfer
  for (unsigned id = 0; id < kThreads; ++id) {
    PatternStats& stats = pattern_[id];
    if (!threads_[id].program) {
      continue;
    }
    stats.slots += taken[id];
    stats.ready_cycles += (ready_ >> id) & 1;
    if (taken[id] > 0) {
      stats.wait = 0;
      continue;
    }
    if (!holds_work(id)) {
      stats.wait = 0;
      if (stats.idle_from == 0) {
        stats.idle_from = cycle;
      }
      continue;
    }
    ++stats.wait;
    if (stats.wait > stats.longest_wait) {
      stats.longest_wait = stats.wait;
      stats.longest_wait_from = cycle + 1 - stats.wait;
    }

    // A thread held low can never transfer, so only its share of the port is judged
    const bool held_low = (config_.held_low >> id) & 1;
    if (stats.wait > config_.max_transfer_wait && !stats.over_bound && !held_low) {
      stats.over_bound = true;
      checker_.fail("thread %u: no slot transferred for %llu cycles from cycle %llu under the ready pattern, "
                    "while it holds undelivered work",
                    id, static_cast<unsigned long long>(config_.max_transfer_wait),
                    static_cast<unsigned long long>(stats.longest_wait_from));
    }
  }
}

// A wait over the bound failed the run when it passed it
void Backend::report_pattern(uint64_t end_cycle) {
  const uint64_t from = config_.ready_from;
  const uint64_t to = from + config_.ready_cycles;
  const uint64_t cycles = end_cycle > from ? std::min(end_cycle, to) - from : 0;
  std::printf("  ready pattern:%s, cycles %llu to %llu\n", pattern_text().c_str(),
              static_cast<unsigned long long>(from), static_cast<unsigned long long>(to - 1));
  checker_.check(end_cycle >= to, "the run ended in cycle %llu, before the ready pattern ended in cycle %llu",
                 static_cast<unsigned long long>(end_cycle), static_cast<unsigned long long>(to));

  // Report each thread's rate against the port's and its longest wait
  for (unsigned id = 0; id < kThreads; ++id) {
    const PatternStats& stats = pattern_[id];
    if (!threads_[id].program) {
      continue;
    }
    const double rate = cycles ? static_cast<double>(stats.slots) / static_cast<double>(cycles) : 0.0;
    std::printf("  ready pattern t%u: %llu slots in %llu cycles, ready in %llu, %.2f per cycle (%.1f%% of the "
                "port's %u), longest wait %llu cycles from cycle %llu\n",
                id, static_cast<unsigned long long>(stats.slots), static_cast<unsigned long long>(cycles),
                static_cast<unsigned long long>(stats.ready_cycles), rate, 100.0 * rate / kLanes, kLanes,
                static_cast<unsigned long long>(stats.longest_wait),
                static_cast<unsigned long long>(stats.longest_wait_from));
    checker_.check(stats.idle_from == 0,
                   "thread %u held no undelivered work from cycle %llu, inside the ready pattern, so its waits "
                   "were not timed to the end",
                   id, static_cast<unsigned long long>(stats.idle_from));
  }
}

}  // namespace tb
