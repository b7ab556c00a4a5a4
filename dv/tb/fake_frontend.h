// Front-end stand-in for the back-end model self-test

#ifndef TB_FAKE_FRONTEND_H
#define TB_FAKE_FRONTEND_H

#include <array>
#include <cstdint>
#include <deque>

#include "backend.h"
#include "checker.h"
#include "memory.h"
#include "program.h"
#include "tb_types.h"

namespace tb {

// Defects the stand-in can commit on purpose
enum class Defect { None, DropSlot, CorruptInstr, WrongCompressed, WrongIndex, SlotAfterFault, CorruptOffPath };

class FakeFrontend {
 public:
  FakeFrontend(Checker& checker, uint64_t seed, const Memory& memory, Defect defect);

  void assign(unsigned thread, const Program* program);
  // Take this cycle's back-end inputs, then produce the slots for the cycle
  void step(uint64_t cycle, const BackendDrive& drive, Slot* slots);
  uint64_t defects_made() const { return defects_made_; }
  uint64_t mispredictions() const { return mispredictions_; }
  uint64_t retirements() const { return retirements_; }

 private:
  struct Entry {
    unsigned index = 0;
    uint64_t start = 0;
    bool correct = true;
    unsigned parcels = 0;
    unsigned end_type = END_FALL;
    uint64_t target = 0;
    bool closed = false;
    bool diverged = false;
    unsigned path_parcels = 0;
    unsigned path_end = END_FALL;
    uint64_t path_target = 0;
  };

  struct Thread {
    const Program* program = nullptr;
    bool running = false;
    size_t position = 0;
    bool on_path = true;
    size_t resume = 0;
    uint64_t pc = 0;
    bool halted = false;
    unsigned index = 0;
    unsigned parcels = 0;
    bool entry_open = false;
    std::deque<Entry> entries;
    uint64_t restart_cycle = 0;
    std::deque<Slot> skid;
    unsigned priv = PRIV_M;
    uint64_t satp = 0;
  };

  void redirect(uint64_t cycle, const Redirect& redirect);
  void retire(const Retire& retire);
  void produce(unsigned id, unsigned room, std::deque<Slot>& out);
  Slot next_slot(unsigned id);
  void close_entry(Thread& thread, unsigned end_type, uint64_t target);
  void diverge(Thread& thread, unsigned parcels, unsigned end_type, uint64_t target);

  Checker& checker_;
  Random random_;
  const Memory& memory_;
  Defect defect_;
  std::array<Thread, kThreads> threads_;
  uint64_t defects_made_ = 0;
  uint64_t mispredictions_ = 0;
  uint64_t retirements_ = 0;
  uint64_t cycle_ = 0;
};

}  // namespace tb

#endif
