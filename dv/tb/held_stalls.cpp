// Stalls of a held back end

#include "held_stalls.h"

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

constexpr uint64_t kGapMax = 16777215;
// No pause is shorter than the one after a cut hold, so an off-port run this long holds the end of a pause
constexpr uint64_t kShortestPause = 56;
// Cycles the round robin can take to place a thread among the rest, one port choice ahead
constexpr uint64_t kPlacement = 4;
constexpr unsigned kLevelMax = 21;
constexpr unsigned kGapsKept = 4;
// A restart that has not put its target on the port by then is no longer taken as ranking out of turn
constexpr uint64_t kRestartLimit = 64;
constexpr uint64_t kProgressCycles = 400;

using ull = unsigned long long;

uint64_t hold_of(unsigned level) { return uint64_t(8) << level; }

double share(uint64_t part, uint64_t whole) { return whole ? 100.0 * double(part) / double(whole) : 0.0; }

double rate(uint64_t slots, uint64_t cycles) { return cycles ? double(slots) / double(cycles) : 0.0; }

}  // namespace

HeldStalls::HeldStalls(Checker& checker, const std::vector<ReadyStall>& stalls, const StallLimits& limits)
    : checker_(checker), limits_(limits) {
  for (const ReadyStall& plan : stalls) {
    Stall stall;
    stall.plan = plan;
    stall.stretch_from = plan.from;
    stalls_.push_back(stall);
  }
}

// The first hold of a stall ends by its H-th offer for the level of the last ready, and the held thread keeps its
// place on the port except to threads that rank out of turn, whose cycles are added
uint64_t HeldStalls::first_pause_latest(const Stall& stall) const {
  return stall.plan.from + kPlacement + stall.hold + stall.lost;
}

// The held thread's hold can keep the long hold from the slow thread. A hold of level L is reached only after the
// holds and pauses of the levels below it, 8 x (H - H0) cycles, so the longest hold that can start in the
// stall is the largest H0 x 2^k not above length / 8 + H0, for the first hold H0. The slow thread then needs up to one period as
// holder to meet its ready, one more for the period in which the long hold changes hands, and one cut hold with
// its pause.
uint64_t HeldStalls::slow_bound(const Stall& stall) const {
  const uint64_t length = stall.plan.to - stall.plan.from;
  uint64_t hold = stall.hold;
  while (hold * 2 <= length / 8 + stall.hold) {
    hold *= 2;
  }
  return hold + 2 * uint64_t(stall.plan.slow_period) + 64;
}

void HeldStalls::announce() const {
  for (size_t index = 0; index < stalls_.size(); ++index) {
    const Stall& stall = stalls_[index];
    const ReadyStall& plan = stall.plan;
    std::printf("stalls: %zu: t%u held low in cycles %llu to %llu (%llu cycles), first pause by its H-th refused "
                "offer for the level of its last ready and on the port in at most one cycle in eight up to each "
                "pause end",
                index + 1, plan.thread, static_cast<ull>(plan.from), static_cast<ull>(plan.to - 1),
                static_cast<ull>(plan.to - plan.from));
    if (plan.slow >= 0) {
      std::printf("; t%d ready in the cycles %u mod %u, a transfer in every H + %u cycles for the longest hold H "
                  "of t%u in the stall",
                  plan.slow, plan.slow_phase, plan.slow_period, 2 * plan.slow_period + 64, plan.thread);
    }
    if (limits_.min_other_slots > 0.0) {
      std::printf("; the other threads take %.1f slots per cycle or more", limits_.min_other_slots);
    }
    std::printf("\n");
  }
}

void HeldStalls::observe(uint64_t cycle, const Slot* slots, unsigned ready, const Squash* squashes,
                         const std::array<unsigned, kThreads>& waits, unsigned aging_limit) {
  unsigned on_port = 0;
  std::array<uint64_t, kThreads> taken{};
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    const Slot& slot = slots[lane];
    if (!slot.valid || slot.thread >= kThreads) {
      continue;
    }
    on_port |= 1u << slot.thread;
    taken[slot.thread] += (ready >> slot.thread) & 1;
    Restart& restart = restarts_[slot.thread];
    if (restart.pending && slot.pc == restart.target) {
      restart.pending = false;
    }
  }

  // Threads that rank out of turn: restarting, or with a wait count at the aging limit in this cycle or the one
  // before, because the port of a cycle is chosen in the one before
  unsigned aged = 0;
  unsigned restarting = 0;
  unsigned backend_squashed = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    Restart& restart = restarts_[id];
    const Squash& squash = squashes[id];
    if (squash.valid) {
      backend_squashed |= squash.backend ? 1u << id : 0;
      restart.pending = !squash.stop;
      restart.target = squash.target & kVaMask;
      restart.since = cycle;
    }
    if (restart.pending && cycle - restart.since > kRestartLimit) {
      restart.pending = false;
    }
    restarting |= restart.pending ? 1u << id : 0;
    aged |= waits[id] >= aging_limit ? 1u << id : 0;
  }
  const unsigned out_of_turn = restarting | aged | aged_before_;
  aged_before_ = aged;

  // Gaps before the first cycle out of reset count as 1
  if (!observed_) {
    observed_ = true;
    for (Readies& readies : readies_) {
      readies.last = cycle - 1;
    }
  }

  for (size_t index = 0; index < stalls_.size(); ++index) {
    Stall& stall = stalls_[index];
    const ReadyStall& plan = stall.plan;
    if (stall.done || cycle < plan.from) {
      continue;
    }
    if (cycle >= plan.to) {
      close(stall, cycle);
      continue;
    }
    if (cycle == plan.from) {
      stall.level = readies_[plan.thread].level;
      stall.hold = hold_of(stall.level);
      std::printf("cycle %llu: stall %zu starts, t%u held low for %llu cycles from level %u, first pause by cycle "
                  "%llu",
                  static_cast<ull>(cycle), index + 1, plan.thread, static_cast<ull>(plan.to - plan.from), stall.level,
                  static_cast<ull>(first_pause_latest(stall)));
      if (plan.slow >= 0) {
        std::printf(", t%d to transfer in every %llu cycles", plan.slow, static_cast<ull>(slow_bound(stall)));
      }
      std::printf("\n");
    }
    const unsigned held = 1u << plan.thread;
    judge_held(stall, cycle, on_port & held, backend_squashed & held, out_of_turn & ~held);
    if (plan.slow >= 0) {
      const unsigned slow = 1u << plan.slow;
      judge_slow(stall, cycle, ready & slow, taken[plan.slow] > 0);
    }
    for (unsigned id = 0; id < kThreads; ++id) {
      stall.slots += taken[id];
      stall.other_slots += id == plan.thread ? 0 : taken[id];
    }

    // Report the slow thread and the port every few hundred cycles
    const uint64_t into = cycle + 1 - plan.from;
    if (plan.slow >= 0 && into % kProgressCycles == 0) {
      std::printf("cycle %llu: stall %zu, t%d: %llu transfers in %llu cycles, longest run without one %llu; the port "
                  "%.2f slots per cycle\n",
                  static_cast<ull>(cycle), index + 1, plan.slow, static_cast<ull>(stall.slow_transfers),
                  static_cast<ull>(into), static_cast<ull>(std::max(stall.slow_longest, stall.slow_run)),
                  rate(stall.slots, into));
    }
  }
  for (unsigned id = 0; id < kThreads; ++id) {
    if ((ready >> id) & 1) {
      note_ready(id, cycle);
    }
  }
}

// Set the level from the longest of the last four gaps, up or down
void HeldStalls::note_ready(unsigned id, uint64_t cycle) {
  Readies& readies = readies_[id];
  readies.gaps[readies.next] = std::min(cycle - readies.last, kGapMax);
  readies.next = (readies.next + 1) % kGapsKept;
  readies.last = cycle;
  const uint64_t longest = *std::max_element(readies.gaps.begin(), readies.gaps.end());
  readies.level = 1;
  while (readies.level < kLevelMax && hold_of(readies.level) < longest + 8) {
    ++readies.level;
  }
}

void HeldStalls::judge_held(Stall& stall, uint64_t cycle, bool on_port, bool squashed, bool out_of_turn) {
  const ReadyStall& plan = stall.plan;

  // A back-end squash ends a pause and the count, so the stretch starts again after it
  if (squashed) {
    ++stall.redirects;
    stall.stretch_from = cycle + 1;
    stall.on_port = 0;
    stall.on_port_at_pause_end = 0;
    stall.off_run = 0;
    std::printf("cycle %llu: t%u squashed by the back end while held low, its stretch starts again\n",
                static_cast<ull>(cycle), plan.thread);
    return;
  }

  // First pause: the first cycle off the port after an offer in which no other thread ranks out of turn, because
  // a thread refused with offers left keeps its place otherwise. A cut hold's pause counts even when the long hold
  // ends it early.
  if (!stall.first_pause && stall.redirects == 0) {
    if (!on_port && out_of_turn) {
      ++stall.lost;
    }
    if (on_port && cycle >= first_pause_latest(stall) && !stall.first_late) {
      stall.first_late = true;
      checker_.fail("thread %u: on the port in cycle %llu with no pause since its stall started in cycle %llu, "
                    "where a hold at level %u ends by cycle %llu",
                    plan.thread, static_cast<ull>(cycle), static_cast<ull>(plan.from), stall.level,
                    static_cast<ull>(first_pause_latest(stall) - 1));
    }
    if (!on_port && !out_of_turn && stall.on_port > 0) {
      stall.first_pause = true;
      stall.first_pause_from = cycle;
      stall.first_on_port = stall.on_port;
      std::printf("cycle %llu: t%u first pause, %llu cycles into its stall after %llu cycles on the port (latest "
                  "cycle %llu after %llu)\n",
                  static_cast<ull>(cycle), plan.thread, static_cast<ull>(cycle - plan.from),
                  static_cast<ull>(stall.first_on_port), static_cast<ull>(first_pause_latest(stall)),
                  static_cast<ull>(stall.hold));
      checker_.check(stall.first_on_port <= stall.hold, "thread %u: on the port in %llu cycles before its first "
                     "pause, over the %llu offers of a hold at level %u",
                     plan.thread, static_cast<ull>(stall.first_on_port), static_cast<ull>(stall.hold), stall.level);
    }
  }

  if (!on_port) {
    ++stall.off_run;
    return;
  }

  // Back on the port after a pause: judge the stretch up to the cycle before
  if (stall.off_run >= kShortestPause && stall.on_port > 0) {
    ++stall.pause_ends;
    const uint64_t cycles = cycle - stall.stretch_from;
    if (stall.worst_cycles == 0 || stall.on_port * stall.worst_cycles > stall.worst_on_port * cycles) {
      stall.worst_on_port = stall.on_port;
      stall.worst_cycles = cycles;
    }
    std::printf("cycle %llu: t%u pause end after %llu cycles off the port, on the port in %llu of the %llu cycles "
                "from cycle %llu (%.1f%%)\n",
                static_cast<ull>(cycle), plan.thread, static_cast<ull>(stall.off_run),
                static_cast<ull>(stall.on_port), static_cast<ull>(cycles), static_cast<ull>(stall.stretch_from),
                share(stall.on_port, cycles));
    if (stall.on_port * 8 > cycles && ++stall.share_misses == 1) {
      checker_.fail("thread %u: on the port in %llu of the %llu cycles from cycle %llu to its pause end before "
                    "cycle %llu, more than one in eight",
                    plan.thread, static_cast<ull>(stall.on_port), static_cast<ull>(cycles),
                    static_cast<ull>(stall.stretch_from), static_cast<ull>(cycle));
    }
    stall.on_port_at_pause_end = stall.on_port;
  }
  ++stall.on_port;
  stall.off_run = 0;
}

void HeldStalls::judge_slow(Stall& stall, uint64_t cycle, bool ready, bool transfer) {
  stall.slow_readies += ready;
  if (transfer) {
    ++stall.slow_transfers;
    stall.slow_run = 0;
    return;
  }
  ++stall.slow_run;
  if (stall.slow_run > stall.slow_longest) {
    stall.slow_longest = stall.slow_run;
    stall.slow_longest_from = cycle + 1 - stall.slow_run;
  }
  if (stall.slow_run > slow_bound(stall) && !stall.slow_over) {
    stall.slow_over = true;
    checker_.fail("thread %d: no transfer in the %llu cycles from cycle %llu while thread %u is held low, over the "
                  "bound of %llu",
                  stall.plan.slow, static_cast<ull>(stall.slow_run), static_cast<ull>(stall.slow_longest_from),
                  stall.plan.thread, static_cast<ull>(slow_bound(stall)));
  }
}

void HeldStalls::close(Stall& stall, uint64_t end_cycle) {
  const ReadyStall& plan = stall.plan;
  const uint64_t to = std::min(end_cycle, plan.to);
  const uint64_t length = to - plan.from;
  const uint64_t cycles = to - stall.stretch_from;
  stall.done = true;

  // The stretch after the last pause end is one hold in progress, at a level that rises at most once per pause
  const uint64_t in_hold = stall.on_port - stall.on_port_at_pause_end;
  const unsigned level = static_cast<unsigned>(std::min<uint64_t>(stall.level + stall.pause_ends, kLevelMax));
  const uint64_t longest_hold = hold_of(level);
  std::printf("cycle %llu: stall of t%u ends after %llu cycles: on the port in %llu of the %llu cycles from cycle "
              "%llu (%.1f%%), %llu of them after the last pause end (at most %llu at level %u or below); %llu pause "
              "ends, the highest share %llu of %llu cycles (%.1f%%); first pause ",
              static_cast<ull>(to), plan.thread, static_cast<ull>(length), static_cast<ull>(stall.on_port),
              static_cast<ull>(cycles), static_cast<ull>(stall.stretch_from), share(stall.on_port, cycles),
              static_cast<ull>(in_hold), static_cast<ull>(longest_hold), level, static_cast<ull>(stall.pause_ends),
              static_cast<ull>(stall.worst_on_port), static_cast<ull>(stall.worst_cycles),
              share(stall.worst_on_port, stall.worst_cycles));
  if (stall.first_pause) {
    std::printf("from cycle %llu (latest %llu)", static_cast<ull>(stall.first_pause_from),
                static_cast<ull>(first_pause_latest(stall)));
  } else {
    std::printf("none");
  }
  std::printf("; %llu back-end squashes; the port %.2f slots per cycle, the other threads %.2f\n",
              static_cast<ull>(stall.redirects), rate(stall.slots, length), rate(stall.other_slots, length));
  if (plan.slow >= 0) {
    std::printf("  t%d: %llu transfers in %llu ready cycles, longest run without one %llu cycles from cycle %llu "
                "(bound %llu)\n",
                plan.slow, static_cast<ull>(stall.slow_transfers), static_cast<ull>(stall.slow_readies),
                static_cast<ull>(stall.slow_longest), static_cast<ull>(stall.slow_longest_from),
                static_cast<ull>(slow_bound(stall)));
  }

  checker_.check(in_hold <= longest_hold, "thread %u: %llu cycles on the port after its last pause end in its stall "
                 "to cycle %llu, over the longest hold of %llu offers",
                 plan.thread, static_cast<ull>(in_hold), static_cast<ull>(to - 1), static_cast<ull>(longest_hold));
  checker_.check(stall.on_port * 8 <= cycles + 8 * in_hold, "thread %u: on the port in %llu of %llu cycles of its "
                 "stall to cycle %llu, over one eighth and the %llu cycles of its last hold",
                 plan.thread, static_cast<ull>(stall.on_port), static_cast<ull>(cycles), static_cast<ull>(to - 1),
                 static_cast<ull>(in_hold));

  // A stall long enough for the first pause to start and end must show its end
  if (stall.redirects == 0 && length >= first_pause_latest(stall) - plan.from + 7 * stall.hold + kPlacement) {
    checker_.check(stall.pause_ends > 0, "thread %u: no pause end in its stall of %llu cycles to cycle %llu",
                   plan.thread, static_cast<ull>(length), static_cast<ull>(to - 1));
  }
  if (plan.slow >= 0) {
    checker_.check(stall.slow_transfers > 0, "thread %d: no transfer in the stall of thread %u to cycle %llu",
                   plan.slow, plan.thread, static_cast<ull>(to - 1));
  }
  if (limits_.min_other_slots > 0.0) {
    checker_.check(rate(stall.other_slots, length) >= limits_.min_other_slots,
                   "threads other than %u: %.2f slots per cycle over its stall in cycles %llu to %llu, below %.1f",
                   plan.thread, rate(stall.other_slots, length), static_cast<ull>(plan.from),
                   static_cast<ull>(to - 1), limits_.min_other_slots);
  }
}

void HeldStalls::report(uint64_t end_cycle) {
  for (Stall& stall : stalls_) {
    if (!stall.done && end_cycle > stall.plan.from) {
      close(stall, end_cycle);
    }
    checker_.check(end_cycle >= stall.plan.to, "the run ended in cycle %llu, before the stall of thread %u ended in "
                   "cycle %llu",
                   static_cast<ull>(end_cycle), stall.plan.thread, static_cast<ull>(stall.plan.to));
  }
}

}  // namespace tb
