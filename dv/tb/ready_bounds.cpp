// Delivery bounds under a ready pattern

#include "ready_bounds.h"

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

constexpr unsigned kFrequentGap = 8;
constexpr uint64_t kFrequentWindow = 32;
constexpr unsigned kSlowMin = 9;
constexpr unsigned kSlowMax = 16777216;
constexpr uint64_t kSlowSetExtra = 64;
constexpr unsigned kLevelMax = 21;

// A hold lasts at least 8 offers and its pause seven times as many cycles, so an off-port run this long holds the
// end of a pause. Shorter runs are not taken as one, which leaves their stretches unjudged.
constexpr uint64_t kShortestPause = 56;

unsigned ceil_log2(uint64_t value) {
  unsigned bits = 0;
  while ((uint64_t(1) << bits) < value) {
    ++bits;
  }
  return bits;
}

unsigned count(unsigned mask) { return static_cast<unsigned>(__builtin_popcount(mask)); }

double percent(uint64_t part, uint64_t whole) { return whole ? 100.0 * double(part) / double(whole) : 0.0; }

}  // namespace

ReadyBounds::ReadyBounds(Checker& checker, const BoundsSetup& setup) : checker_(checker), setup_(setup) {
  // Sort the threads by the rows of the bounds table their ready falls in
  unsigned slow = 0;
  unsigned frequent = 0;
  unsigned held = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    const unsigned period = setup_.period[id];
    if (!((setup_.programs >> id) & 1)) {
      continue;
    }
    if ((setup_.held_low >> id) & 1) {
      held |= 1u << id;
    } else if (period != 0 && setup_.width == 1 && period >= kSlowMin && period <= kSlowMax) {
      slow |= 1u << id;
    } else if ((period != 0 && period - std::min(period, setup_.width) < kFrequentGap) ||
               (period == 0 && ((setup_.always_ready >> id) & 1))) {
      frequent |= 1u << id;
    }
  }
  uint64_t sum = 0;
  unsigned longest = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    if ((slow >> id) & 1) {
      sum += setup_.period[id];
      longest = std::max(longest, setup_.period[id]);
    }
  }

  // A lone slow thread needs every other thread always ready or idle, and slow threads judged by their windows need
  // the others ready at least once in every 8 cycles
  const unsigned others = setup_.programs & ~slow;
  const bool lone = count(slow) == 1 && (others & ~setup_.always_ready) == 0;
  const bool windows = slow != 0 && (others & ~frequent) == 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    const unsigned bit = 1u << id;
    Judge judge;
    judge.thread = id;
    judge.stretch_from = setup_.from;
    judge.hold_from = setup_.from;
    if (held & bit) {
      judge.row = Row::HeldLow;
      judges_.push_back(judge);
    }
    if ((slow & bit) && lone) {
      judge.row = Row::OneSlow;
      judge.window = setup_.period[id];
      judge.judge_from = setup_.from + 2 * ceil_log2(judge.window) * judge.window;
      judges_.push_back(judge);
    }
    if ((slow & bit) && windows) {
      judge.row = Row::SlowSet;
      judge.window = sum + kSlowSetExtra;
      judge.judge_from = setup_.from + 2 * ceil_log2(longest) * judge.window;
      judges_.push_back(judge);
    }
    if (frequent & bit) {
      judge.row = Row::Frequent;
      judge.window = kFrequentWindow;
      judge.judge_from = setup_.from;
      judges_.push_back(judge);
    }
  }
  for (const Judge& judge : judges_) {
    judged_threads_ |= 1u << judge.thread;
  }
}

std::string ReadyBounds::row_text(const Judge& judge) const {
  char text[200];
  switch (judge.row) {
    case Row::Frequent:
      std::snprintf(text, sizeof(text), "ready at least once in every 8 cycles: a transfer in every %llu cycles",
                    static_cast<unsigned long long>(judge.window));
      break;
    case Row::OneSlow:
      std::snprintf(text, sizeof(text), "one slow back end, ready once in %llu: a transfer in every ready cycle "
                    "from cycle %llu",
                    static_cast<unsigned long long>(judge.window), static_cast<unsigned long long>(judge.judge_from));
      break;
    case Row::SlowSet:
      std::snprintf(text, sizeof(text), "slow back ends, ready once in %u: a transfer in every %llu cycles from "
                    "cycle %llu",
                    setup_.period[judge.thread], static_cast<unsigned long long>(judge.window),
                    static_cast<unsigned long long>(judge.judge_from));
      break;
    case Row::HeldLow:
      std::snprintf(text, sizeof(text), "held low: on the port in at most one cycle in eight up to each pause end");
      break;
    case Row::None:
      std::snprintf(text, sizeof(text), "no bound of the table");
      break;
  }
  return text;
}

void ReadyBounds::announce() const {
  for (const Judge& judge : judges_) {
    std::printf("bounds: t%u %s\n", judge.thread, row_text(judge).c_str());
  }
  for (unsigned id = 0; id < kThreads; ++id) {
    if (((setup_.programs & ~judged_threads_) >> id) & 1) {
      std::printf("bounds: t%u no bound of the table applies to its ready\n", id);
    }
  }
  if (!setup_.observed) {
    std::printf("bounds: squashes and wait counts are not observed, so every cycle is judged\n");
  }
}

void ReadyBounds::observe(uint64_t cycle, const Slot* slots, unsigned ready, const Squash* squashes,
                          const std::array<unsigned, kThreads>& waits, unsigned aging_limit) {
  unsigned on_port = 0;
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    if (slots[lane].valid && slots[lane].thread < kThreads) {
      on_port |= 1u << slots[lane].thread;
    }
  }
  const unsigned transfers = on_port & ready;
  for (unsigned id = 0; id < kThreads; ++id) {
    if ((transfers >> id) & 1) {
      last_transfer_[id] = cycle;
      transferred_[id] = true;
    }
  }

  // Restarting threads. Slots on the port in the cycle of their thread's squash were chosen before it, so the
  // port is matched against the restarts pending before this cycle's squashes.
  unsigned restarting = 0;
  unsigned backend_squashed = 0;
  unsigned aged = 0;
  if (setup_.observed) {
    unsigned placed = 0;
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      const Slot& slot = slots[lane];
      const Restart& restart = restarts_[slot.thread & (kThreads - 1)];
      if (slot.valid && slot.thread < kThreads && restart.pending && slot.pc == restart.target &&
          slot.ftq_index == restart.index) {
        placed |= 1u << slot.thread;
      }
    }

    // A blocked restart ranks out of turn only when its thread comes back to the port with its older slots
    for (unsigned id = 0; id < kThreads; ++id) {
      Restart& restart = restarts_[id];
      const unsigned bit = 1u << id;
      if (!restart.pending) {
        continue;
      }
      if (placed & bit) {
        restarting |= bit;
        restart.pending = false;
        restart.longest = std::max(restart.longest, cycle - restart.since);
        continue;
      }
      if ((on_port & bit) && !restart.backend && cycle > restart.squashed) {
        restart.blocked = true;
      }
      if (!restart.blocked || ((on_port & bit) && !(on_port_before_ & bit))) {
        restarting |= bit;
      }
      if (transfers & bit) {
        restart.blocked = false;
      }
    }

    for (unsigned id = 0; id < kThreads; ++id) {
      const Squash& squash = squashes[id];
      Restart& restart = restarts_[id];
      if (!squash.valid) {
        continue;
      }
      backend_squashed |= squash.backend ? 1u << id : 0;
      if (squash.stop) {
        restart.pending = false;
        continue;
      }
      if (!restart.pending) {
        restart.since = cycle;
        ++restart.count;
      }
      restart.pending = true;
      restart.squashed = cycle;
      restart.backend = squash.backend;
      restart.blocked = false;
      restart.target = squash.target & kVaMask;
      restart.index = squash.flush ? 0 : (squash.index + 1) % kFtqDepth;
      restarting |= 1u << id;
    }
    for (unsigned id = 0; id < kThreads; ++id) {
      aged |= waits[id] >= aging_limit ? 1u << id : 0;
    }
  }

  if (cycle >= setup_.from && cycle < setup_.to) {
    for (Judge& judge : judges_) {
      const unsigned bit = 1u << judge.thread;
      if (judge.row == Row::HeldLow) {
        judge_held_low(judge, cycle, on_port & bit, backend_squashed & bit);
        continue;
      }
      if (cycle < judge.judge_from) {
        continue;
      }

      // The port of this cycle was chosen in the one before, so a thread aged in either counts
      const unsigned others = ~bit & ((1u << kThreads) - 1);
      const unsigned aged_others = std::max(count(aged & others), count(aged_before_ & others));
      const bool own = restarting & bit;
      const bool other = restarting & others;
      const bool too_aged = aged_others > (judge.row == Row::Frequent ? 0u : 1u);
      const bool excluded = own || other || too_aged;
      if (judge.row == Row::OneSlow) {
        judge_ready(judge, cycle, ready & bit, transfers & bit, excluded);
      } else {
        judge_window(judge, cycle, transfers & bit, excluded);
      }

      // Count the cycles left out by their first reason; a lone slow thread is judged on its ready cycles only
      if (judge.row != Row::OneSlow || (ready & bit)) {
        ++judge.spanned;
        judge.judged += !excluded;
        judge.own_restart += own;
        judge.other_restart += !own && other;
        judge.aged += !own && !other && too_aged;
      }
    }
  }
  aged_before_ = aged;
  on_port_before_ = on_port;
}

void ReadyBounds::judge_window(Judge& judge, uint64_t cycle, bool transfer, bool excluded) {
  if (transfer) {
    ++judge.transfers;
    judge.run = 0;
    judge.gap = 0;
    return;
  }
  ++judge.gap;
  if (judge.gap > judge.longest_gap) {
    judge.longest_gap = judge.gap;
    judge.longest_gap_from = cycle + 1 - judge.gap;
  }

  // A window is judged only when the row applies in each of its cycles
  if (excluded) {
    judge.run = 0;
    return;
  }
  ++judge.run;
  if (judge.run > judge.longest_run) {
    judge.longest_run = judge.run;
    judge.longest_run_from = cycle + 1 - judge.run;
  }
  if (judge.run % judge.window != 0) {
    return;
  }
  ++judge.misses;
  if (judge.misses == 1) {
    judge.first_miss = cycle + 1 - judge.window;
    checker_.fail("thread %u: no transfer in the %llu judged cycles from cycle %llu (bound: %s)", judge.thread,
                  static_cast<unsigned long long>(judge.window), static_cast<unsigned long long>(judge.first_miss),
                  row_text(judge).c_str());
  }
}

void ReadyBounds::judge_ready(Judge& judge, uint64_t cycle, bool ready, bool transfer, bool excluded) {
  if (transfer) {
    ++judge.transfers;
    judge.gap = 0;
  } else if (++judge.gap > judge.longest_gap) {
    judge.longest_gap = judge.gap;
    judge.longest_gap_from = cycle + 1 - judge.gap;
  }
  if (!ready || excluded) {
    return;
  }
  ++judge.readies;
  if (transfer) {
    return;
  }
  ++judge.ready_misses;
  ++judge.misses;
  if (judge.misses == 1) {
    judge.first_miss = cycle;
    char last[40] = "none since reset";
    if (transferred_[judge.thread]) {
      const uint64_t last_cycle = last_transfer_[judge.thread];
      std::snprintf(last, sizeof(last), "in cycle %llu", static_cast<unsigned long long>(last_cycle));
    }
    checker_.fail("thread %u: ready in cycle %llu with no transfer, last transfer %s (bound: %s)", judge.thread,
                  static_cast<unsigned long long>(cycle), last, row_text(judge).c_str());
  }
}

void ReadyBounds::judge_held_low(Judge& judge, uint64_t cycle, bool on_port, bool squashed) {
  // A back-end squash ends a pause, so the stretch starts again after it. The squash may also cut the pause of a
  // hold that raised the level, which is counted as a pause end for the level.
  if (squashed) {
    ++judge.redirects;
    judge.stretch_from = cycle + 1;
    judge.hold_from = cycle + 1;
    judge.on_port = 0;
    judge.on_port_before_hold = 0;
    judge.off_run = 0;
    return;
  }
  ++judge.spanned;
  if (!on_port) {
    ++judge.off_run;
    return;
  }

  // Back on the port after a pause: judge the stretch up to the cycle before
  if (judge.off_run >= kShortestPause) {
    ++judge.pause_ends;
    const uint64_t cycles = cycle - judge.stretch_from;
    if (judge.worst_cycles == 0 || judge.on_port * judge.worst_cycles > judge.worst_on_port * cycles) {
      judge.worst_on_port = judge.on_port;
      judge.worst_cycles = cycles;
    }
    if (judge.on_port * 8 > cycles && ++judge.misses == 1) {
      judge.first_miss = cycle;
      checker_.fail("thread %u: on the port in %llu of the %llu cycles from cycle %llu to its pause end before "
                    "cycle %llu, more than one in eight",
                    judge.thread, static_cast<unsigned long long>(judge.on_port),
                    static_cast<unsigned long long>(cycles),
                    static_cast<unsigned long long>(judge.stretch_from), static_cast<unsigned long long>(cycle));
    }
    judge.hold_from = cycle;
    judge.on_port_before_hold = judge.on_port;
  }
  ++judge.on_port;
  judge.off_run = 0;
}

void ReadyBounds::report(uint64_t end_cycle) {
  const uint64_t to = std::min(end_cycle, setup_.to);
  uint64_t held_on_port = 0;
  uint64_t held_cycles = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    if (((setup_.programs & ~judged_threads_) >> id) & 1) {
      std::printf("  bound t%u: no bound of the table applies to its ready\n", id);
    }
  }
  for (const Judge& judge : judges_) {
    const unsigned id = judge.thread;
    switch (judge.row) {
      case Row::None:
        break;

      case Row::Frequent:
      case Row::SlowSet: {
        const uint64_t left_out = judge.spanned - judge.judged;
        std::printf("  bound t%u: %s: %llu cycles to %llu, %llu judged, %llu left out (own restart %llu, another "
                    "thread restarting %llu, other threads aged %llu); %llu transfers, longest judged run without "
                    "one %llu from cycle %llu, longest run without one %llu from cycle %llu; %llu windows missed\n",
                    id, row_text(judge).c_str(), static_cast<unsigned long long>(judge.spanned),
                    static_cast<unsigned long long>(to - 1), static_cast<unsigned long long>(judge.judged),
                    static_cast<unsigned long long>(left_out), static_cast<unsigned long long>(judge.own_restart),
                    static_cast<unsigned long long>(judge.other_restart), static_cast<unsigned long long>(judge.aged),
                    static_cast<unsigned long long>(judge.transfers),
                    static_cast<unsigned long long>(judge.longest_run),
                    static_cast<unsigned long long>(judge.longest_run_from),
                    static_cast<unsigned long long>(judge.longest_gap),
                    static_cast<unsigned long long>(judge.longest_gap_from),
                    static_cast<unsigned long long>(judge.misses));
        checker_.check(judge.judged >= judge.window, "thread %u: %llu judged cycles, fewer than one window of %llu",
                       id, static_cast<unsigned long long>(judge.judged),
                       static_cast<unsigned long long>(judge.window));
        checker_.check(judge.misses == 0, "thread %u: %llu windows of %llu judged cycles without a transfer, the "
                       "first from cycle %llu",
                       id, static_cast<unsigned long long>(judge.misses), static_cast<unsigned long long>(judge.window),
                       static_cast<unsigned long long>(judge.first_miss));
        break;
      }

      case Row::OneSlow:
        std::printf("  bound t%u: %s: %llu ready cycles to %llu, %llu judged, %llu left out (own restart %llu, "
                    "another thread restarting %llu, other threads aged %llu); %llu judged without a transfer; "
                    "longest run without a transfer %llu from cycle %llu\n",
                    id, row_text(judge).c_str(), static_cast<unsigned long long>(judge.spanned),
                    static_cast<unsigned long long>(to - 1), static_cast<unsigned long long>(judge.readies),
                    static_cast<unsigned long long>(judge.spanned - judge.judged),
                    static_cast<unsigned long long>(judge.own_restart),
                    static_cast<unsigned long long>(judge.other_restart), static_cast<unsigned long long>(judge.aged),
                    static_cast<unsigned long long>(judge.ready_misses),
                    static_cast<unsigned long long>(judge.longest_gap),
                    static_cast<unsigned long long>(judge.longest_gap_from));
        checker_.check(judge.readies > 0, "thread %u: no ready cycle judged", id);
        checker_.check(judge.ready_misses == 0, "thread %u: %llu of %llu judged ready cycles without a transfer, the "
                       "first in cycle %llu",
                       id, static_cast<unsigned long long>(judge.ready_misses),
                       static_cast<unsigned long long>(judge.readies),
                       static_cast<unsigned long long>(judge.first_miss));
        break;

      case Row::HeldLow: {
        // The stretch after the last pause end found is one hold in progress, of at most 8 x 2^L offers. The level
        // starts at 1 and, with the ready held low, rises only at a hold's end, which a pause or a back-end squash
        // follows.
        const uint64_t cycles = to - judge.stretch_from;
        const uint64_t in_hold = judge.on_port - judge.on_port_before_hold;
        const unsigned level =
            static_cast<unsigned>(std::min<uint64_t>(1 + judge.pause_ends + judge.redirects, kLevelMax));
        const uint64_t longest_hold = uint64_t(8) << level;
        std::printf("  bound t%u: %s: on the port in %llu of the %llu cycles from cycle %llu (%.1f%%), %llu of them "
                    "in the hold from cycle %llu after the last pause end (at most %llu at level %u or below); %llu "
                    "pause ends judged, the highest share %llu of %llu cycles (%.1f%%); %llu back-end squashes\n",
                    id, row_text(judge).c_str(), static_cast<unsigned long long>(judge.on_port),
                    static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(judge.stretch_from),
                    percent(judge.on_port, cycles), static_cast<unsigned long long>(in_hold),
                    static_cast<unsigned long long>(judge.hold_from), static_cast<unsigned long long>(longest_hold),
                    level, static_cast<unsigned long long>(judge.pause_ends),
                    static_cast<unsigned long long>(judge.worst_on_port),
                    static_cast<unsigned long long>(judge.worst_cycles),
                    percent(judge.worst_on_port, judge.worst_cycles), static_cast<unsigned long long>(judge.redirects));
        checker_.check(judge.pause_ends > 0, "thread %u: held low with no pause end found", id);
        checker_.check(judge.misses == 0, "thread %u: %llu pause ends with more than one cycle in eight on the port, "
                       "the first before cycle %llu",
                       id, static_cast<unsigned long long>(judge.misses),
                       static_cast<unsigned long long>(judge.first_miss));
        checker_.check(in_hold <= longest_hold, "thread %u: %llu cycles on the port after its last pause end, over "
                       "the longest hold of %llu offers",
                       id, static_cast<unsigned long long>(in_hold), static_cast<unsigned long long>(longest_hold));
        checker_.check(judge.on_port * 8 <= cycles + 8 * in_hold, "thread %u: on the port in %llu of %llu cycles, "
                       "over one eighth and the %llu cycles of its last hold",
                       id, static_cast<unsigned long long>(judge.on_port), static_cast<unsigned long long>(cycles),
                       static_cast<unsigned long long>(in_hold));
        held_on_port += judge.on_port;
        held_cycles += cycles;
        break;
      }
    }
  }
  if (setup_.observed) {
    std::printf("  bound: restarts from squash to first slot on the port:");
    for (unsigned id = 0; id < kThreads; ++id) {
      std::printf(" t%u %llu (longest %llu cycles)", id, static_cast<unsigned long long>(restarts_[id].count),
                  static_cast<unsigned long long>(restarts_[id].longest));
    }
    std::printf("\n");
  }
  if (held_cycles > 0) {
    std::printf("  bound: threads held low on the port in %llu of their %llu thread cycles (%.1f%%)\n",
                static_cast<unsigned long long>(held_on_port), static_cast<unsigned long long>(held_cycles),
                percent(held_on_port, held_cycles));
  }
}

}  // namespace tb
