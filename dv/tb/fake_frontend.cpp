// Front-end stand-in for the back-end model self-test

#include "fake_frontend.h"

#include "riscv.h"

namespace tb {

namespace {

constexpr uint64_t kRestartLatency = 5;
constexpr unsigned kMispredictPercent = 6;
constexpr unsigned kFallEndPercent = 10;
constexpr unsigned kMaxGroup = 6;

}  // namespace

FakeFrontend::FakeFrontend(Checker& checker, uint64_t seed, const Memory& memory, Defect defect)
    : checker_(checker), random_(seed), memory_(memory), defect_(defect) {}

void FakeFrontend::assign(unsigned thread, const Program* program) { threads_[thread].program = program; }

void FakeFrontend::step(uint64_t cycle, const BackendDrive& drive, Slot* slots) {
  cycle_ = cycle;
  for (unsigned id = 0; id < kThreads; ++id) {
    threads_[id].priv = drive.priv[id];
    threads_[id].satp = drive.satp[id];
  }
  if (drive.retire.valid) {
    retire(drive.retire);
  }

  // Up to two threads share the lanes; unready threads keep their skid
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    slots[lane] = Slot();
  }
  unsigned lane = 0;
  unsigned served = 0;
  unsigned offset = static_cast<unsigned>(random_.range(0, kThreads - 1));
  for (unsigned step_index = 0; step_index < kThreads && served < 2; ++step_index) {
    unsigned id = (step_index + offset) % kThreads;
    Thread& thread = threads_[id];
    if (!thread.running || cycle < thread.restart_cycle) {
      continue;
    }
    produce(id, kMaxGroup, thread.skid);
    if (thread.skid.empty()) {
      continue;
    }
    ++served;
    unsigned count = std::min<unsigned>(static_cast<unsigned>(thread.skid.size()),
                                        static_cast<unsigned>(random_.range(1, kLanes / 2)));
    for (unsigned index = 0; index < count && lane < kLanes; ++index) {
      slots[lane++] = thread.skid[index];
    }
    if ((drive.ready >> id) & 1) {
      for (unsigned index = 0; index < count; ++index) {
        thread.skid.pop_front();
      }
    }
  }

  if (drive.redirect.valid) {
    redirect(cycle, drive.redirect);
  }
}

void FakeFrontend::retire(const Retire& retire) {
  Thread& thread = threads_[retire.thread];
  if (!checker_.check(!thread.entries.empty(), "retirement of thread %u with no entry", retire.thread)) {
    return;
  }
  Entry entry = thread.entries.front();
  thread.entries.pop_front();
  ++retirements_;
  checker_.check(entry.correct && entry.closed, "thread %u retires entry %u that is %s", retire.thread, entry.index,
                 entry.correct ? "open" : "off the path");
  checker_.check(retire.ftq_index == entry.index, "thread %u retires entry %u, oldest is %u", retire.thread,
                 retire.ftq_index, entry.index);
  checker_.check(retire.length == entry.parcels && retire.end_type == entry.end_type &&
                     retire.target == entry.target,
                 "thread %u entry %u retires as %u/%s/%s, expected %u/%s/%s", retire.thread, entry.index,
                 retire.length, end_type_name(retire.end_type), hex(retire.target).c_str(), entry.parcels,
                 end_type_name(entry.end_type), hex(entry.target).c_str());
}

void FakeFrontend::redirect(uint64_t cycle, const Redirect& redirect) {
  Thread& thread = threads_[redirect.thread];
  thread.skid.clear();
  thread.restart_cycle = cycle + kRestartLatency;
  thread.halted = false;
  if (redirect.cause == CAUSE_THREAD_STOP) {
    thread.running = false;
    thread.entries.clear();
    return;
  }
  if (redirect.cause == CAUSE_THREAD_START) {
    thread.running = true;
    thread.entries.clear();
    thread.position = 0;
    thread.index = 0;
  } else {
    // Entry index stays and closes with the resolved length; younger ones go
    while (!thread.entries.empty() && thread.entries.back().index != redirect.ftq_index) {
      thread.entries.pop_back();
    }
    if (checker_.check(!thread.entries.empty(), "redirect names entry %u that thread %u does not hold",
                       redirect.ftq_index, redirect.thread)) {
      Entry& entry = thread.entries.back();
      unsigned end_type = redirect.cause == CAUSE_TRAP ? END_TRAP : redirect.end_type;
      checker_.check(entry.correct && entry.diverged, "redirect closes entry %u that is %s", entry.index,
                     entry.correct ? "still on the path" : "off the path");
      checker_.check(redirect.length == entry.path_parcels && end_type == entry.path_end &&
                         redirect.target == entry.path_target,
                     "redirect of entry %u as %u/%s/%s, expected %u/%s/%s", entry.index, redirect.length,
                     end_type_name(end_type), hex(redirect.target).c_str(), entry.path_parcels,
                     end_type_name(entry.path_end), hex(entry.path_target).c_str());
      entry.parcels = redirect.length;
      entry.end_type = end_type;
      entry.target = redirect.target;
      entry.closed = true;
    }
    thread.index = (redirect.ftq_index + 1) % kFtqDepth;
    thread.position = thread.resume;
    checker_.check(thread.position < thread.program->log.records().size() &&
                       (thread.program->log.records()[thread.position].pc & kVaMask) == redirect.target,
                   "redirect to %s, the path resumes elsewhere", hex(redirect.target).c_str());
  }
  thread.on_path = true;
  thread.pc = redirect.target;
  thread.entry_open = false;
}

void FakeFrontend::close_entry(Thread& thread, unsigned end_type, uint64_t target) {
  Entry& entry = thread.entries.back();
  entry.closed = true;
  entry.end_type = end_type;
  entry.target = target;
  thread.entry_open = false;
  thread.index = (thread.index + 1) % kFtqDepth;
}

// The entry leaves the program's path after its instruction so far
void FakeFrontend::diverge(Thread& thread, unsigned parcels, unsigned end_type, uint64_t target) {
  Entry& entry = thread.entries.back();
  entry.diverged = true;
  entry.path_parcels = parcels;
  entry.path_end = end_type;
  entry.path_target = target;
  thread.on_path = false;
  thread.resume = thread.position;
}

void FakeFrontend::produce(unsigned id, unsigned room, std::deque<Slot>& out) {
  Thread& thread = threads_[id];
  while (out.size() < room && !thread.halted && thread.entries.size() + (thread.entry_open ? 0 : 1) <= kFtqDepth) {
    Slot slot = next_slot(id);
    if (!slot.valid) {
      break;
    }
    out.push_back(slot);
  }
}

// The next instruction on the thread's current path, right or wrong
Slot FakeFrontend::next_slot(unsigned id) {
  Thread& thread = threads_[id];
  const std::vector<Record>& records = thread.program->log.records();
  Slot slot;
  slot.valid = true;
  slot.thread = id;

  if (!thread.entry_open) {
    Entry entry;
    entry.index = thread.index;
    entry.start = thread.pc;
    entry.correct = thread.on_path;
    thread.entries.push_back(entry);
    thread.entry_open = true;
    thread.parcels = 0;
  }
  Entry& entry = thread.entries.back();
  slot.ftq_index = entry.index;
  slot.pc = thread.pc;

  bool on_path = thread.on_path && thread.position < records.size();
  uint32_t raw = 0;
  if (on_path) {
    const Record& record = records[thread.position];
    if (record.fetch_fault) {
      slot.fault = record.trap_name == "trap_instruction_page_fault" ? FAULT_PAGE : FAULT_ACCESS;
      slot.fault_upper = record.tval != record.pc;
      ++thread.position;
      diverge(thread, thread.parcels, END_TRAP, records[thread.position].pc & kVaMask);
      thread.halted = true;
      if (defect_ == Defect::SlotAfterFault) {
        thread.halted = false;
        ++defects_made_;
      }
      return slot;
    }
    raw = record.raw;
  } else {
    Translation translation = translate(memory_, thread.satp, thread.priv, thread.pc, true);
    if (!translation.ok) {
      slot.fault = FAULT_PAGE;
      thread.halted = true;
      return slot;
    }
    raw = static_cast<uint32_t>(memory_.read(translation.pa, 4));
    if (is_compressed(raw)) {
      raw &= 0xFFFF;
    }
  }

  Expansion expansion = expand(raw);
  slot.instr = expansion.instr;
  if (!on_path && defect_ == Defect::CorruptOffPath && expansion.legal && random_.percent(5)) {
    ++defects_made_;
    slot.instr ^= 0x00100000;
  }
  slot.compressed = is_compressed(raw);
  unsigned bytes = slot.compressed ? 2 : 4;
  thread.parcels += bytes / 2;
  entry.parcels = thread.parcels;
  uint64_t sequential = (thread.pc + bytes) & kVaMask;

  // Decide the predicted end: follow the path, or mispredict on purpose
  uint64_t next = sequential;
  bool taken = false;
  unsigned end_type = END_FALL;
  if (on_path) {
    const Record& record = records[thread.position];
    ++thread.position;
    bool last = thread.position >= records.size();
    uint64_t actual = last ? sequential : records[thread.position].pc & kVaMask;
    taken = is_jump(expansion.instr) || actual != sequential;
    end_type = resolved_end_type(expansion.instr, taken);
    if (last) {
      thread.on_path = false;
      taken = false;
    } else if (record.trap) {
      diverge(thread, thread.parcels - bytes / 2, END_TRAP, actual);
      taken = false;
    } else if (is_mret(expansion.instr) || is_sret(expansion.instr)) {
      diverge(thread, thread.parcels, END_TRAP, actual);
      taken = false;
    } else if (is_fence_i(expansion.instr) || is_sfence_vma(expansion.instr)) {
      diverge(thread, thread.parcels, END_FALL, actual);
      taken = false;
    } else if (random_.percent(kMispredictPercent)) {
      // Wrong direction, or the right direction to a wrong target
      ++mispredictions_;
      diverge(thread, thread.parcels, end_type, actual);
      bool wrong_target = taken && random_.percent(50);
      taken = wrong_target || !taken;
      next = taken ? ((thread.pc + 0x40) & kVaMask) : sequential;
      if (next == actual) {
        next = (thread.pc + 0x80) & kVaMask;
      }
    } else {
      next = actual;
    }
  } else if (is_jump(expansion.instr) || is_branch(expansion.instr)) {
    taken = random_.percent(30);
    next = taken ? ((thread.pc + 0x20) & kVaMask) : sequential;
  }
  slot.pred_taken = taken;

  // Deliberate defects on the path
  if (on_path && random_.percent(2)) {
    switch (defect_) {
      case Defect::DropSlot:
        ++defects_made_;
        defect_ = Defect::None;
        thread.pc = next;
        return next_slot(id);
      case Defect::CorruptInstr:
        ++defects_made_;
        slot.instr ^= 0x100;
        break;
      case Defect::WrongCompressed:
        ++defects_made_;
        slot.compressed = !slot.compressed;
        break;
      case Defect::WrongIndex:
        if (taken) {
          ++defects_made_;
          thread.parcels = 0;
          thread.pc = next;
          return slot;
        }
        break;
      default:
        break;
    }
  }

  thread.pc = next;
  if (taken) {
    close_entry(thread, thread.on_path ? end_type : END_JUMP, next);
  } else if (thread.parcels + 2 > kMaxStreamParcels || random_.percent(kFallEndPercent)) {
    close_entry(thread, END_FALL, next);
  }
  return slot;
}

}  // namespace tb
