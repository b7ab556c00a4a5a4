// Selection policy model

#include <algorithm>
#include <cstdio>

#include "ref_model.h"

namespace mnu_ref {

namespace {

constexpr unsigned kFill = kThreads;
constexpr unsigned kSquashRoom = 4;
constexpr unsigned kFillAged = 4;
constexpr uint64_t kWindowMask = kVaMask >> 5;
constexpr uint64_t kBracketCycles = 32;

// Fetch classes in rank order
enum FetchClass : unsigned { CLASS_URGENT, CLASS_RESTART, CLASS_AGED_FILL, CLASS_AGED, CLASS_FILL, CLASS_REST };

const char* const kPredPolicyNames[4] = {"round robin", "ICOUNT", "fewest FTQ entries", "fewest queued parcels"};
const char* const kFetchPolicyNames[2] = {"ICOUNT", "round robin"};
const char* const kClassNames[6] = {"urgent", "restart", "aged fill", "aged", "fill", "rest"};
const char* const kKindNames[4] = {"idle", "predict", "train-read", "train-write"};

unsigned bank_of(uint64_t window) { return static_cast<unsigned>(window & 3); }

unsigned bit(unsigned mask, unsigned index) { return (mask >> index) & 1u; }

unsigned count_bits(unsigned mask) { return static_cast<unsigned>(__builtin_popcount(mask)); }

// Position of a thread after the round-robin pointer, 0 for the first
unsigned after_pointer(unsigned thread, unsigned pointer) { return (thread + kThreads - pointer - 1) % kThreads; }

std::string mask_text(unsigned mask) {
  std::string text;
  for (unsigned thread = kThreads; thread-- > 0;) {
    text += bit(mask, thread) ? '1' : '0';
  }
  return text;
}

// Restart deadline: the squash cycle of a back-end restart, the cycle after it for a predecode restart. Earlier
// deadline first, then the back-end restart, then the lower thread.
bool restart_older(uint64_t since_a, bool backend_a, unsigned thread_a, uint64_t since_b, bool backend_b,
                   unsigned thread_b) {
  const uint64_t due_a = since_a + (backend_a ? 0 : 1);
  const uint64_t due_b = since_b + (backend_b ? 0 : 1);
  if (due_a != due_b) {
    return due_a < due_b;
  }
  if (backend_a != backend_b) {
    return backend_a;
  }
  return thread_a < thread_b;
}

}  // namespace

void RefModel::policy_reset() {
  regs_ = PolicyRegs();
  pred_pointer_ = kThreads - 1;
  fetch_pointer_ = kThreads - 1;
  pick_ = PredPick();
  last_request_ = PredRequestObs();
  live_start_ = {};
  parcels_start_ = {};
  parcels_before_ = {};
  wait_ = {};
  insistent_ = {};
  fetch_restart_ = {};
  flight_last_ = {};
  flight_before_ = {};
  squashed_last_ = 0;
  fetch_pick_ = FetchPick();
  fill_age_ = 0;
  pending_move_ = {};
  brackets_.clear();
}

// A fall-through end inside a 32-bit instruction moves a parcel from the next entry to this one. Each of the
// two entries counts the change while it keeps its predicted length, so the sum changes once either leaves or
// is closed with its resolved length.
unsigned RefModel::parcels(unsigned id) const {
  unsigned sum = 0;
  for (const Entry& entry : threads_[id].entries) {
    if (entry.state == EntryState::Open) {
      continue;
    }
    sum += entry.length;
    if (entry.state == EntryState::Predicted) {
      sum += entry.grown;
      sum -= entry.moved && entry.length > 0;
    }
  }
  return sum;
}

// Mark the entries that grew or moved, from the straddling instruction, the moved first slot or the retirement
void RefModel::note_moves(const CycleObs& obs) {
  auto grow = [&](unsigned id, Entry& entry) {
    entry.grown = true;
    pending_move_[id] = PendingMove{true, (entry.index + 1) % kFtqDepth, (entry.start + 2ull * entry.length) & kVaMask};
  };
  for (const SlotObs& slot : obs.slot) {
    if (!slot.valid || slot.thread >= kThreads || !((obs.be_ready >> slot.thread) & 1u) || slot.compressed) {
      continue;
    }
    for (Entry& entry : threads_[slot.thread].entries) {
      const uint64_t end = (entry.start + 2ull * entry.length) & kVaMask;
      if (entry.index == slot.ftq_index && entry.state == EntryState::Predicted && entry.end_type == END_FALL &&
          ((slot.pc + 2) & kVaMask) == end) {
        grow(slot.thread, entry);
      }
    }
  }
  const RetireObs& retire = obs.retire;
  if (retire.valid && retire.thread < kThreads) {
    Thread& thread = threads_[retire.thread];
    Entry& retired = thread.retired;
    const bool grew = thread.retired_valid && thread.retired_when == now_ && retired.state == EntryState::Predicted &&
                      retired.end_type == END_FALL && retire.end_type == END_FALL &&
                      retire.length == retired.length + 1;
    if (grew) {
      grow(retire.thread, retired);
    }
  }

  // Take the extensions of the FTQ, which can come before the straddling instruction transfers
  for (const ExtendObs& extension : obs.policy.extend) {
    if (!extension.valid || extension.thread >= kThreads || threads_[extension.thread].lost) {
      continue;
    }
    Thread& thread = threads_[extension.thread];
    auto grown = std::find_if(thread.entries.begin(), thread.entries.end(),
                              [&](const Entry& entry) { return entry.index == extension.index; });
    const bool fall = grown != thread.entries.end() && grown->state == EntryState::Predicted &&
                      grown->end_type == END_FALL;
    const bool next = fall && grown + 1 != thread.entries.end() && (grown + 1)->state == EntryState::Predicted;
    if (!check(next, static_cast<int>(extension.thread),
               "FTQ extends entry %u, which is not a predicted fall-through end before a predicted entry",
               extension.index)) {
      continue;
    }
    grown->grown = true;
    (grown + 1)->moved = true;
  }

  for (unsigned id = 0; id < kThreads; ++id) {
    Thread& thread = threads_[id];
    PendingMove& pending = pending_move_[id];
    for (size_t position = 0; position < thread.entries.size(); ++position) {
      Entry& entry = thread.entries[position];
      if (entry.first_seen && entry.after_fall && entry.first_pc == ((entry.start + 2) & kVaMask) && position > 0) {
        entry.moved = true;
        thread.entries[position - 1].grown = true;
      }
      if (pending.valid && entry.index == pending.index && entry.start == pending.start && entry.after_fall) {
        entry.moved = true;
        pending.valid = false;
      }
    }

    // Drop a pending move once the grown entry is gone or closed
    if (pending.valid) {
      const unsigned before = (pending.index + kFtqDepth - 1) % kFtqDepth;
      const bool kept = std::any_of(thread.entries.begin(), thread.entries.end(), [&](const Entry& entry) {
        return entry.index == before && entry.grown && entry.state == EntryState::Predicted;
      });
      pending.valid = kept || (thread.retired_valid && thread.retired_when == now_ && thread.retired.grown &&
                               thread.retired.index == before);
    }
  }
}

void RefModel::policy_begin(const CycleObs& obs) {
  parcels_before_ = parcels_start_;
  const bool parcel_policy = ((regs_.ctrl >> kCtrlPredPolicyShift) & kCtrlPredPolicyMask) == PRED_POLICY_FTQ_PARCELS;
  for (unsigned id = 0; id < kThreads; ++id) {
    live_start_[id] = static_cast<unsigned>(threads_[id].entries.size());
    parcels_start_[id] = parcels(id);
  }

  // Keep the entry lengths behind the parcel counts for a failure message
  if (!parcel_policy && !(obs.policy.reg_write.valid && obs.policy.reg_write.addr == kRegCtrl)) {
    entries_before_ = {};
    entries_start_ = {};
    return;
  }
  entries_before_ = entries_start_;
  for (unsigned id = 0; id < kThreads; ++id) {
    std::string& text = entries_start_[id];
    text.clear();
    for (const Entry& entry : threads_[id].entries) {
      const bool predicted = entry.state == EntryState::Predicted;
      const bool grown = predicted && entry.grown;
      const bool moved = predicted && entry.moved;
      char item[32];
      std::snprintf(item, sizeof(item), " %u:%u%s%s%s", entry.index, entry.length,
                    entry.state == EntryState::Open ? "o" : entry.state == EntryState::Closed ? "c" : "",
                    grown ? "+1" : "", moved ? "-1" : "");
      text += item;
    }
  }
}

bool RefModel::accepted_redirect(const CycleObs& obs, unsigned thread) const {
  const RedirectObs& redirect = obs.redirect;
  if (!redirect.valid || redirect.thread != thread) {
    return false;
  }
  return threads_[thread].running || redirect.cause == CAUSE_THREAD_START || redirect.cause == CAUSE_THREAD_STOP;
}

// Free entry in the next cycle, after every update of this one
bool RefModel::has_free_entry(const CycleObs& obs, unsigned thread) const {
  if (obs.retire.valid && obs.retire.thread == thread) {
    return true;
  }
  const Thread& state = threads_[thread];
  if (state.entries.size() < kFtqDepth) {
    return true;
  }
  return std::any_of(state.entries.begin(), state.entries.end(),
                     [](const Entry& entry) { return entry.state == EntryState::Open; });
}

std::string RefModel::pick_text(const PredPick& pick) const {
  char buffer[256];
  const char* what = "nothing";
  switch (pick.kind) {
    case PickKind::Restart:
      what = "restart";
      break;
    case PickKind::Thread:
      what = "policy thread";
      break;
    case PickKind::Train:
      what = pick.forced ? "forced training" : "training";
      break;
    default:
      break;
  }
  const bool threaded = pick.kind == PickKind::Restart || pick.kind == PickKind::Thread;
  const std::string thread = threaded ? " t" + std::to_string(pick.thread) : "";
  std::snprintf(buffer, sizeof(buffer),
                "PS pick %s%s, eligible %s, ready restarts %s, counts %u %u %u %u, pointer %u, training offer %u", what,
                thread.c_str(), mask_text(pick.eligible).c_str(), mask_text(pick.ready).c_str(), pick.counts[0],
                pick.counts[1], pick.counts[2], pick.counts[3], pick.pointer, pick.train_valid);
  return buffer;
}

// ---------------------------------------------------------------------------
// Predictor slot

// P1 of this cycle from the pick of the cycle before and the override
void RefModel::check_pred_slot(const CycleObs& obs) {
  const PredPick& pick = pick_;
  const PredRequestObs& request = obs.pred_req;
  unsigned squashed = 0;
  unsigned redirected = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    squashed |= (obs.squash[id].valid ? 1u : 0u) << id;
    redirected |= (accepted_redirect(obs, id) ? 1u : 0u) << id;
  }

  // Show the eligibility of the cycle before, less the threads squashed now
  const unsigned eligible_now = pick.eligible & ~squashed;
  check((obs.pred_eligible & kThreadEnableMask) == eligible_now, -1,
        "obs_pred_eligible %s, expected %s from the cycle before (%s, squashed %s)",
        mask_text(obs.pred_eligible & kThreadEnableMask).c_str(), mask_text(eligible_now).c_str(),
        pick_text(pick).c_str(), mask_text(squashed).c_str());

  // Find the oldest bus restart. A retirement in the squash cycle frees its entry only for the next cycle, so
  // a restart that needed it opens a cycle late and is no bus restart.
  int bus = -1;
  for (unsigned id = 0; id < kThreads; ++id) {
    const SquashObs& squash = obs.squash[id];
    const Thread& thread = threads_[id];
    const bool retired = obs.retire.valid && obs.retire.thread == id;
    const bool late = thread.deferred || (retired && thread.entries.size() >= kFtqDepth);
    if (!squash.valid || squash.stop || late || !thread.restart.pending || bit(redirected, id)) {
      continue;
    }
    if (bus < 0 || restart_older(thread.restart.since, thread.restart.backend, id,
                                 threads_[bus].restart.since, threads_[bus].restart.backend,
                                 static_cast<unsigned>(bus))) {
      bus = static_cast<int>(id);
    }
  }

  // Apply the override cases in order
  unsigned kind = SLOT_IDLE;
  bool restart = false;
  unsigned chosen = 0;
  unsigned override_case = 6;
  const bool pick_live = !bit(squashed, pick.thread) && !bit(redirected, pick.thread);
  bool passed_waits = false;
  for (unsigned id = 0; id < kThreads; ++id) {
    passed_waits |= bit(pick.passed, id) && threads_[id].restart.pending && !bit(squashed, id) && !bit(redirected, id);
  }
  if (pick.kind == PickKind::Restart && pick_live) {
    override_case = 1;
    kind = SLOT_PREDICT;
    restart = true;
    chosen = pick.thread;
  } else if (pick.kind == PickKind::Restart && passed_waits) {
    override_case = 2;
  } else if (bus >= 0) {
    override_case = 3;
    kind = SLOT_PREDICT;
    restart = true;
    chosen = static_cast<unsigned>(bus);
  } else if (pick.kind == PickKind::Thread && !bit(squashed, pick.thread)) {
    override_case = 4;
    kind = SLOT_PREDICT;
    chosen = pick.thread;
  } else if (pick.kind == PickKind::Train && obs.policy.train_valid) {
    override_case = 5;
    kind = obs.policy.train_write ? SLOT_TRAIN_WRITE : SLOT_TRAIN_READ;
  }

  const bool same = request.kind == kind && request.train_forced == pick.forced &&
                    (kind != SLOT_PREDICT || (request.thread == chosen && request.restart == restart));
  std::string entries;
  if (!same && pick.policy == PRED_POLICY_FTQ_PARCELS) {
    for (unsigned id = 0; id < kThreads; ++id) {
      entries += "; entries counted for t" + std::to_string(id) + ":" + pick.entries[id];
    }
  }
  if (!check(same, kind == SLOT_PREDICT ? static_cast<int>(chosen) : -1,
             "predictor slot under %s: P1 holds %s%s t%u (forced %u), expected %s%s t%u (forced %u, override case "
             "%u); %s; squashed %s, back-end redirects %s, bus restart %d%s",
             kPredPolicyNames[pick.policy], kKindNames[request.kind & 3], request.restart ? " restart" : "",
             request.thread, request.train_forced, kKindNames[kind], restart ? " restart" : "", chosen, pick.forced,
             override_case, pick_text(pick).c_str(), mask_text(squashed).c_str(), mask_text(redirected).c_str(),
             bus, entries.c_str())) {
    return;
  }

  // Count the picks that the check judged
  PolicyCoverage& seen = policy_coverage_;
  seen.pred_restarts += override_case == 1 || override_case == 3;
  seen.pred_overrides += override_case == 3 && pick.kind != PickKind::None;
  seen.pred_held_empty += override_case == 2;
  seen.forced_trainings += override_case == 5 && pick.forced;
  if (override_case == 4 && count_bits(pick.eligible) >= 2) {
    ++seen.pred_picks[pick.policy];
    bool differ = pick.policy == PRED_POLICY_ROUND_ROBIN;
    for (unsigned id = 0; id < kThreads; ++id) {
      for (unsigned other = 0; other < kThreads; ++other) {
        differ |= bit(pick.eligible, id) && bit(pick.eligible, other) && pick.counts[id] != pick.counts[other];
      }
    }
    seen.pred_decided[pick.policy] += differ;
    note_bracket(true, false);
  }
}

// PS pick of this cycle, for P1 in the next
void RefModel::pick_pred_slot(const CycleObs& obs) {
  const PredRequestObs& request = obs.pred_req;
  PredPick pick;
  pick.policy = (regs_.ctrl >> kCtrlPredPolicyShift) & kCtrlPredPolicyMask;
  pick.pointer = pred_pointer_;
  pick.train_valid = obs.policy.train_valid;

  // THREAD_ENABLE counts with a write of this cycle
  unsigned enable = regs_.enable;
  if (obs.policy.reg_write.valid && obs.policy.reg_write.addr == kRegThreadEnable) {
    enable = obs.policy.reg_write.data & kThreadEnableMask;
  }

  // Find the eligible threads and the ready restarts
  for (unsigned id = 0; id < kThreads; ++id) {
    const Thread& thread = threads_[id];
    const bool in_p1 = request.kind == SLOT_PREDICT && request.thread == id;
    const bool in_p2 = last_request_.kind == SLOT_PREDICT && last_request_.thread == id && !obs.squash[id].valid;
    const bool clear = !in_p1 && !in_p2 && has_free_entry(obs, id) && !accepted_redirect(obs, id);
    if (thread.running && bit(enable, id) && !thread.restart.pending && clear) {
      pick.eligible |= 1u << id;
    }
    if (thread.restart.pending && clear) {
      pick.ready |= 1u << id;
    }
    switch (pick.policy) {
      case PRED_POLICY_ICOUNT:
        pick.counts[id] = obs.policy.icount[id];
        break;
      case PRED_POLICY_FTQ_ENTRIES:
        pick.counts[id] = live_start_[id];
        break;
      case PRED_POLICY_FTQ_PARCELS:
        pick.counts[id] = parcels_before_[id];
        pick.entries[id] = entries_before_[id];
        break;
      default:
        pick.counts[id] = 0;
        break;
    }
  }

  // Take the first user that exists
  const bool p1_training = request.kind == SLOT_TRAIN_READ || request.kind == SLOT_TRAIN_WRITE;
  int oldest = -1;
  for (unsigned id = 0; id < kThreads; ++id) {
    if (bit(pick.ready, id) &&
        (oldest < 0 || restart_older(threads_[id].restart.since, threads_[id].restart.backend, id,
                                     threads_[oldest].restart.since, threads_[oldest].restart.backend,
                                     static_cast<unsigned>(oldest)))) {
      oldest = static_cast<int>(id);
    }
  }
  if (oldest >= 0) {
    pick.kind = PickKind::Restart;
    pick.thread = static_cast<unsigned>(oldest);
    pick.passed = pick.ready & ~(1u << oldest);
  } else if (obs.policy.train_valid && obs.policy.train_forced && !p1_training && count_bits(pick.eligible) <= 2) {
    pick.kind = PickKind::Train;
    pick.forced = true;
  } else if (pick.eligible) {
    int best = -1;
    for (unsigned step = 1; step <= kThreads; ++step) {
      const unsigned id = (pred_pointer_ + step) % kThreads;
      if (bit(pick.eligible, id) && (best < 0 || pick.counts[id] < pick.counts[best])) {
        best = static_cast<int>(id);
      }
    }
    pick.kind = PickKind::Thread;
    pick.thread = static_cast<unsigned>(best);
    pred_pointer_ = pick.thread;
  } else if (obs.policy.train_valid) {
    pick.kind = PickKind::Train;
  }
  pick_ = pick;
}

// ---------------------------------------------------------------------------
// Fetch slots

// Claims of the issue cycle from the pick register of the cycle before. The assumed outcome (real false)
// leaves out the back-end redirect on the port, which FP cannot see.
RefModel::FetchIssue RefModel::fetch_issue(const CycleObs& obs, bool real) const {
  const PolicyObs& policy = obs.policy;
  const FetchPick& pick = fetch_pick_;
  FetchIssue issue;
  const unsigned fill_bank = policy.fill_bank & 3;

  // Drop the picks of squashed, redirected, stalled and mistaken threads
  for (unsigned id = 0; id < kThreads; ++id) {
    const bool redirected = real && accepted_redirect(obs, id);
    if (obs.squash[id].valid || redirected || bit(pick.killed, id) || bit(pick.mismatch, id)) {
      issue.dropped |= 1u << id;
    }
  }

  // Find the bus restarts
  std::array<FetchWindow, kThreads> bus_first{};
  std::array<bool, kThreads> bus_two{};
  for (unsigned id = 0; id < kThreads; ++id) {
    const SquashObs& squash = obs.squash[id];
    if (!squash.valid || squash.stop || !policy.first[id].valid || !threads_[id].running ||
        !bit(regs_.enable, id) || (real && accepted_redirect(obs, id))) {
      continue;
    }
    const uint64_t window = (squash.target & kVaMask) >> 5;
    const bool two = ((squash.target >> 1) & 0xF) == 0xF;
    issue.bus |= 1u << id;
    issue.bus_banks |= 1u << bank_of(window);
    issue.bus_banks |= (two ? 1u : 0u) << bank_of(window + 1);
    bus_first[id] = FetchWindow{true, id, policy.first[id].index, window, false};
    bus_two[id] = two;
  }

  // Rank the claims: restart picks and insistent urgent picks, the back-end bus restart, the other urgent picks,
  // the predecode bus restarts by thread, other picks. A stable sort keeps pick 0 ahead of pick 1.
  struct Claim {
    FetchWindow window;
    bool two = false;
    bool second = false;
    int pick = -1;
    unsigned rank = CLAIM_OTHER;
  };
  std::vector<Claim> claims;
  for (unsigned slot = 0; slot < kFetchPorts; ++slot) {
    const FetchWindow& window = pick.window[slot];
    if (window.valid && !bit(issue.dropped, window.thread)) {
      claims.push_back(Claim{window, false, pick.second[slot], static_cast<int>(slot), pick.rank[slot]});
    }
  }
  for (unsigned id = 0; id < kThreads; ++id) {
    if (bit(issue.bus, id)) {
      const unsigned rank = obs.squash[id].backend ? CLAIM_BACKEND : CLAIM_PREDECODE;
      claims.push_back(Claim{bus_first[id], bus_two[id], false, -1, rank});
    }
  }
  std::stable_sort(claims.begin(), claims.end(),
                   [](const Claim& a, const Claim& b) { return a.rank < b.rank; });

  // Grant the first claim, then the highest one that fits beside it
  int first = -1;
  int second = -1;
  for (size_t position = 0; position < claims.size() && first < 0; ++position) {
    if (!(claims[position].pick == 1 && claims[position].second)) {
      first = static_cast<int>(position);
    }
  }
  for (size_t position = 0; first >= 0 && position < claims.size() && second < 0; ++position) {
    const Claim& head = claims[first];
    const Claim& other = claims[position];
    const bool fits = static_cast<int>(position) != first && !head.two && !other.two &&
                      bank_of(head.window.window) != bank_of(other.window.window) &&
                      (!(other.pick == 1 && other.second) || head.pick == 0);
    if (fits) {
      second = static_cast<int>(position);
    }
  }

  // Put the granted claims on the ports
  if (first >= 0) {
    const Claim& head = claims[first];
    issue.port[0] = head.window;
    if (head.two) {
      issue.port[1] = FetchWindow{true, head.window.thread, head.window.index, (head.window.window + 1) & kWindowMask,
                                  true};
    }
  }
  if (second >= 0) {
    issue.port[1] = claims[second].window;
  }
  bool fill_bank_used = false;
  for (const FetchWindow& window : issue.port) {
    fill_bank_used |= window.valid && bank_of(window.window) == fill_bank;
    if (window.valid && first >= 0 && claims[first].pick < 0 && window.thread == claims[first].window.thread) {
      issue.bus_issued |= 1u << window.thread;
      ++issue.bus_windows[window.thread];
    }
  }
  if (second >= 0 && claims[second].pick < 0) {
    issue.bus_issued |= 1u << claims[second].window.thread;
    ++issue.bus_windows[claims[second].window.thread];
  }
  issue.fill_grant = policy.fill_valid && !fill_bank_used;

  // Name the claims for a failure message
  static const char* const kRankNames[5] = {"first", "back-end", "urgent", "predecode", "other"};
  for (const Claim& claim : claims) {
    char item[128];
    std::snprintf(item, sizeof(item), " %s t%u 0x%llx%s%s (%s%s)",
                  claim.pick < 0 ? "bus" : claim.pick ? "pick1" : "pick0", claim.window.thread,
                  static_cast<unsigned long long>(claim.window.window << 5), claim.two ? " two" : "",
                  claim.second ? " second" : "", kRankNames[claim.rank],
                  claim.pick >= 0 && pick.insistent[claim.pick] ? ", insistent" : "");
    issue.claims += item;
  }
  return issue;
}

// Fetch pick timing. Every input of the pick of this cycle is gathered here. Wait counts run to the end of
// the cycle before, the registers are those written up to the cycle before (THREAD_ENABLE with this cycle's
// write), the windows in flight are those of the two cycles before, and a thread whose bus restart issues
// in the assumed outcome offers the windows after it.
RefModel::FetchInputs RefModel::fetch_inputs(const CycleObs& obs, const FetchIssue& assumed) const {
  const PolicyObs& policy = obs.policy;
  FetchInputs inputs;
  inputs.policy = (regs_.ctrl >> kCtrlFetchPolicyShift) & kCtrlFetchPolicyMask;
  inputs.enable = regs_.enable;
  if (policy.reg_write.valid && policy.reg_write.addr == kRegThreadEnable) {
    inputs.enable = policy.reg_write.data & kThreadEnableMask;
  }
  inputs.aging = regs_.aging;
  inputs.pointer = fetch_pointer_;
  inputs.fill_age = fill_age_;
  inputs.assumed = assumed.bus_issued;
  for (unsigned id = 0; id < kThreads; ++id) {
    const bool squashed = obs.squash[id].valid;
    inputs.squashed |= (squashed ? 1u : 0u) << id;
    inputs.running[id] = threads_[id].running;
    const unsigned stalled = bit(policy.fault_stop, id) | bit(policy.fill_wait, id) | bit(policy.walk_wait, id);
    inputs.open[id] = squashed || !stalled;
    inputs.first[id] = policy.first[id];
    inputs.second[id] = policy.second[id];
    if (bit(assumed.bus_issued, id)) {
      inputs.first[id] = assumed.bus_windows[id] >= 2 ? OfferObs() : policy.second[id];
      inputs.second[id] = OfferObs();
    }
    unsigned picked = 0;
    for (const FetchWindow& window : fetch_pick_.window) {
      picked += window.valid && window.thread == id;
    }
    const unsigned flight = picked + flight_last_[id] + (bit(squashed_last_, id) ? 0 : flight_before_[id]);
    if (squashed) {
      inputs.room[id] = kSquashRoom - assumed.bus_windows[id];
    } else {
      inputs.room[id] = policy.align_free[id] > flight ? policy.align_free[id] - flight : 0;
    }
    inputs.wait[id] = wait_[id];
    inputs.insistent[id] = insistent_[id];
    inputs.icount[id] = policy.icount[id];
    inputs.restart[id] = fetch_restart_[id];
  }
  return inputs;
}

// F0 of this cycle against the pick of the cycle before
void RefModel::check_fetch_slots(const CycleObs& obs, bool judge) {
  const PolicyObs& policy = obs.policy;

  // Give every squash but a stop a restart pending for fetch
  for (unsigned id = 0; id < kThreads; ++id) {
    const SquashObs& squash = obs.squash[id];
    if (!squash.valid) {
      continue;
    }
    if (squash.stop) {
      fetch_restart_[id] = FetchRestart();
    } else {
      fetch_restart_[id] = FetchRestart{true, now_, squash.backend, squash.target & kVaMask};
    }
  }

  // Compare the ports and the fill grant with the real outcome
  const FetchIssue real = fetch_issue(obs, true);
  std::array<FetchWindow, kFetchPorts> seen{};
  unsigned on_ports = 0;
  for (unsigned port = 0; port < kFetchPorts; ++port) {
    const FetchRequestObs& request = obs.fetch_req[port];
    if (request.valid) {
      seen[port] = FetchWindow{true, request.thread, request.index, request.window & kWindowMask, request.speculative};
      on_ports |= 1u << (request.thread & 3);
    }
  }
  bool same = real.fill_grant == policy.fill_grant;
  for (unsigned port = 0; port < kFetchPorts; ++port) {
    const FetchWindow& expected = real.port[port];
    const bool bus_second = expected.valid && expected.speculative;
    same &= seen[port].valid == expected.valid &&
            (!expected.valid || (seen[port].thread == expected.thread && seen[port].index == expected.index &&
                                 seen[port].window == expected.window && (!bus_second || seen[port].speculative)));
  }
  checks_ += judge;
  if (judge && !same) {
    auto text = [](const FetchWindow& window) {
      if (!window.valid) {
        return std::string("none");
      }
      char buffer[64];
      std::snprintf(buffer, sizeof(buffer), "t%u entry %u 0x%llx%s", window.thread, window.index,
                    static_cast<unsigned long long>(window.window << 5), window.speculative ? " spec" : "");
      return std::string(buffer);
    };
    unsigned redirected = 0;
    for (unsigned id = 0; id < kThreads; ++id) {
      redirected |= (accepted_redirect(obs, id) ? 1u : 0u) << id;
    }
    error(-1,
          "fetch issue: ports hold %s | %s, fill grant %u; expected %s | %s, fill grant %u; claims%s; dropped %s, "
          "back-end redirects %s, fill age %u; %s",
          text(seen[0]).c_str(), text(seen[1]).c_str(), policy.fill_grant, text(real.port[0]).c_str(),
          text(real.port[1]).c_str(), real.fill_grant, real.claims.empty() ? " none" : real.claims.c_str(),
          mask_text(real.dropped).c_str(), mask_text(redirected).c_str(), fill_age_, fetch_pick_.text.c_str());
  }
  check(!judge || (policy.issued & kThreadEnableMask) == on_ports, -1,
        "fetch_issue shows threads %s, fetch_req carries threads %s", mask_text(policy.issued & kThreadEnableMask).c_str(),
        mask_text(on_ports).c_str());
  for (unsigned id = 0; id < kThreads; ++id) {
    unsigned windows = 0;
    for (const FetchWindow& window : seen) {
      windows += window.valid && window.thread == id;
    }
    const int count = policy.issue_count[id];
    check(!judge || count < 0 || static_cast<unsigned>(count) == windows, static_cast<int>(id),
          "fetch_issue %d, fetch_req carries %u windows of the thread", count, windows);
  }

  // Count the picks that the check judged
  PolicyCoverage& covered = policy_coverage_;
  const FetchPick& pick = fetch_pick_;
  if (judge && same && pick.urgent_wait > 0) {
    ++covered.urgent_fetch_picks;
    covered.urgent_wait_max = std::max(covered.urgent_wait_max, pick.urgent_wait);
  }
  covered.urgent_over_restarts += judge && same && pick.urgent_over_restart;
  covered.urgent_yields += judge && same ? count_bits(pick.yielding) : 0;
  if (judge && same && pick.contest) {
    ++covered.fetch_picks[pick.policy];
    covered.fetch_decided[pick.policy] += pick.decided;
    covered.fetch_restarts += pick.restart;
    covered.urgent_picks += pick.urgent;
    covered.aged_overrides += pick.aged;
    note_bracket(false, true);
  }
  covered.restart_pairs += judge && same && pick.pair;
  covered.fill_picks += judge && same && real.fill_grant;
  if (judge && same) {
    covered.bus_grants += count_bits(real.bus_issued);
    covered.fill_sure += pick.fill_sure;
    for (const FetchWindow& window : pick.window) {
      covered.dropped_picks += window.valid && bit(real.dropped, window.thread);
    }

    // Count the urgent picks lost, those lost beside a granted back-end bus restart, and the insistent ones granted
    bool backend_issued = false;
    for (unsigned id = 0; id < kThreads; ++id) {
      backend_issued |= bit(real.bus_issued, id) && obs.squash[id].backend;
    }
    bool urgent_lost = false;
    for (unsigned slot = 0; slot < kFetchPorts; ++slot) {
      const FetchWindow& window = pick.window[slot];
      if (!window.valid || !pick.urgent_pick[slot] || bit(real.dropped, window.thread)) {
        continue;
      }
      bool granted = false;
      for (const FetchWindow& port : real.port) {
        granted |= port.valid && port.thread == window.thread && port.window == window.window;
      }
      covered.insistent_picks += granted && pick.insistent[slot];
      covered.lost_urgent_picks += !granted;
      urgent_lost |= !granted;
    }
    covered.backend_over_urgent += backend_issued && urgent_lost;
  }

  // Find the threads whose pick in the register is not dropped, which wait without a first window
  unsigned held = 0;
  for (const FetchWindow& window : pick.window) {
    held |= (window.valid && !bit(real.dropped, window.thread) ? 1u : 0u) << window.thread;
  }

  const unsigned insisting = pick_fetch_slots(obs, real, judge);

  // Advance the wait counts, the restarts and the windows in flight by what the ports carried
  std::array<unsigned, kThreads> flight{};
  for (const FetchWindow& window : seen) {
    if (window.valid) {
      ++flight[window.thread & 3];
    }
  }
  const unsigned enable = regs_.enable;
  for (unsigned id = 0; id < kThreads; ++id) {
    const bool open = obs.squash[id].valid ||
                      !(bit(policy.fault_stop, id) | bit(policy.fill_wait, id) | bit(policy.walk_wait, id));
    const bool cut = obs.squash[id].valid || accepted_redirect(obs, id);
    const bool offered = policy.first[id].valid || bit(held, id);
    const bool waiting = threads_[id].running && bit(enable, id) && offered && open && bit(obs.be_ready, id) &&
                         !bit(on_ports, id) && !cut;
    wait_[id] = waiting ? std::min(wait_[id] + 1, kWaitMax) : 0;

    // Turn a thread insistent on a lost urgent pick or a yield, until its wait count is 0 again
    insistent_[id] = (insistent_[id] || bit(insisting, id)) && wait_[id] > 0;
    if (bit(on_ports, id)) {
      fetch_restart_[id].pending = false;
    }
  }
  flight_before_ = flight_last_;
  flight_last_ = flight;
  squashed_last_ = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    squashed_last_ |= (obs.squash[id].valid ? 1u : 0u) << id;
  }
  fill_age_ = !policy.fill_valid || policy.fill_grant ? 0 : std::min(fill_age_ + 1, kFillAged);
}

// FP of this cycle, for F0 in the next. Returns the threads that turn insistent in this cycle: those whose
// urgent pick lost, and those that yield in this pick.
unsigned RefModel::pick_fetch_slots(const CycleObs& obs, const FetchIssue& real, bool judge) {
  const PolicyObs& policy = obs.policy;
  const FetchIssue assumed = fetch_issue(obs, false);
  const FetchInputs inputs = fetch_inputs(obs, assumed);

  // Find the stalled threads and the picks that lost, from the ports as they are
  unsigned stalled = 0;
  for (unsigned port = 0; port < kFetchPorts; ++port) {
    stalled |= (policy.stall_valid[port] ? 1u : 0u) << (policy.stall_thread[port] & 3);
  }
  unsigned lost = 0;
  unsigned urgent_lost = 0;
  for (unsigned slot = 0; slot < kFetchPorts; ++slot) {
    const FetchWindow& window = fetch_pick_.window[slot];
    if (!window.valid || bit(real.dropped, window.thread)) {
      continue;
    }
    bool granted = false;
    for (const FetchRequestObs& request : obs.fetch_req) {
      granted |= request.valid && request.thread == window.thread && (request.window & kWindowMask) == window.window;
    }
    lost |= (granted ? 0u : 1u) << window.thread;
    urgent_lost |= (!granted && fetch_pick_.urgent_pick[slot] ? 1u : 0u) << window.thread;
    policy_coverage_.lost_picks += judge && !granted;
  }
  unsigned bus_seen = 0;
  for (const FetchRequestObs& request : obs.fetch_req) {
    bus_seen |= (request.valid && obs.squash[request.thread & 3].valid ? 1u : 0u) << (request.thread & 3);
  }

  // Find the threads served by a pick in the register that the assumed outcome keeps
  unsigned served = 0;
  for (unsigned slot = 0; slot < kFetchPorts; ++slot) {
    const FetchWindow& window = fetch_pick_.window[slot];
    if (window.valid && !bit(assumed.dropped, window.thread)) {
      served |= 1u << window.thread;
    }
  }

  // Find the candidates
  std::array<unsigned, kThreads> klass{};
  std::array<bool, kThreads> candidate{};
  std::array<bool, kThreads> pair{};
  std::vector<FetchCandidate> ranked;
  for (unsigned id = 0; id < kThreads; ++id) {
    candidate[id] = inputs.running[id] && bit(inputs.enable, id) && inputs.first[id].valid && inputs.open[id] &&
                    inputs.room[id] >= 1;
  }

  // Find the urgent threads that yield to a back-end restart whose bus claim loses in their bank
  unsigned yielding = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    const bool urgent = inputs.wait[id] >= kUrgentWait && !bit(inputs.squashed, id) && !bit(served, id);
    if (!candidate[id] || !urgent || inputs.insistent[id] || inputs.restart[id].pending) {
      continue;
    }
    for (unsigned other = 0; other < kThreads; ++other) {
      const bool lost_claim = bit(assumed.bus, other) && !bit(assumed.bus_issued, other);
      if (other != id && obs.squash[other].backend && inputs.restart[other].pending &&
          lost_claim && bank_of(inputs.first[other].window) == bank_of(inputs.first[id].window)) {
        yielding |= 1u << id;
      }
    }
  }

  // Classify the candidates
  for (unsigned id = 0; id < kThreads; ++id) {
    const FetchRestart& restart = inputs.restart[id];
    const bool issued = bit(inputs.assumed, id);
    pair[id] = restart.pending && !issued && ((restart.target >> 1) & 0xF) == 0xF;
    if (inputs.wait[id] >= kUrgentWait && !bit(inputs.squashed, id) && !bit(served, id) && !bit(yielding, id)) {
      klass[id] = CLASS_URGENT;
    } else if (restart.pending && !issued) {
      klass[id] = CLASS_RESTART;
    } else if (inputs.wait[id] >= inputs.aging) {
      klass[id] = CLASS_AGED;
    } else {
      klass[id] = CLASS_REST;
    }
    if (candidate[id]) {
      FetchCandidate entry;
      entry.thread = id;
      entry.rank = klass[id];
      entry.bank = bank_of(inputs.first[id].window);
      entry.rejoined = restart.pending && issued;
      entry.usable_second = inputs.second[id].valid && bank_of(inputs.second[id].window) != entry.bank &&
                            inputs.room[id] >= 2;
      ranked.push_back(entry);
    }
  }
  // Leave out a fill write that is sure of its bank from the pick of the cycle before
  const unsigned fill_bank = policy.fill_bank & 3;
  const bool fill_sure = policy.fill_valid && fetch_pick_.fill_slot && fetch_pick_.fill_bank == fill_bank &&
                         !bit(assumed.bus_banks, fill_bank);
  if (policy.fill_valid && !fill_sure) {
    FetchCandidate fill;
    fill.thread = kFill;
    fill.rank = inputs.fill_age >= kFillAged ? CLASS_AGED_FILL : CLASS_FILL;
    fill.bank = fill_bank;
    ranked.push_back(fill);
  }

  // Check obs_fetchable against the candidates and the running, enabled threads served by the pick register
  unsigned fetchable = 0;
  unsigned redirected = 0;
  for (unsigned id = 0; id < kThreads; ++id) {
    redirected |= (accepted_redirect(obs, id) ? 1u : 0u) << id;
    const bool cut = bit(inputs.squashed, id) || bit(redirected, id);
    const bool held = bit(served, id) && inputs.running[id] && bit(inputs.enable, id);
    fetchable |= ((candidate[id] || held) && bit(obs.be_ready, id) && !cut ? 1u : 0u) << id;
  }
  check(!judge || (obs.fetchable & kThreadEnableMask) == fetchable, -1,
        "obs_fetchable %s, expected %s (running, enabled, first window, open and room, or served, with be_ready %s, "
        "squashed %s, back-end redirects %s)",
        mask_text(obs.fetchable & kThreadEnableMask).c_str(), mask_text(fetchable).c_str(),
        mask_text(obs.be_ready).c_str(), mask_text(inputs.squashed).c_str(), mask_text(redirected).c_str());

  // Rank by class, then inside the class, then by the pointer
  auto before = [&](const FetchCandidate& a, const FetchCandidate& b) {
    if (a.rank != b.rank) {
      return a.rank < b.rank;
    }
    if (a.thread == kFill || b.thread == kFill) {
      return a.thread < b.thread;
    }
    const FetchRestart& restart_a = inputs.restart[a.thread];
    const FetchRestart& restart_b = inputs.restart[b.thread];
    const bool by_age = a.rank == CLASS_RESTART || (a.rejoined && b.rejoined);
    if (by_age) {
      return restart_older(restart_a.since, restart_a.backend, a.thread, restart_b.since, restart_b.backend,
                           b.thread);
    }
    if ((a.rank == CLASS_AGED || a.rank == CLASS_REST) && a.rejoined != b.rejoined) {
      return a.rejoined;
    }
    const unsigned wait_a = inputs.wait[a.thread];
    const unsigned wait_b = inputs.wait[b.thread];
    if ((a.rank == CLASS_URGENT || a.rank == CLASS_AGED) && wait_a != wait_b) {
      return wait_a > wait_b;
    }
    if (a.rank == CLASS_REST && inputs.policy == FETCH_POLICY_ICOUNT &&
        inputs.icount[a.thread] != inputs.icount[b.thread]) {
      return inputs.icount[a.thread] < inputs.icount[b.thread];
    }
    return after_pointer(a.thread, inputs.pointer) < after_pointer(b.thread, inputs.pointer);
  };
  std::stable_sort(ranked.begin(), ranked.end(), before);

  // Fill slot A, then slot B by the first rule that applies
  const bool have_a = !ranked.empty();
  FetchCandidate slot_a;
  bool have_b = false;
  FetchCandidate slot_b;
  bool second = false;
  bool is_pair = false;
  if (have_a) {
    slot_a = ranked.front();
    const bool a_thread = slot_a.thread != kFill;
    is_pair = a_thread && pair[slot_a.thread] && slot_a.usable_second;
    for (size_t position = 1; position < ranked.size() && !have_b; ++position) {
      const FetchCandidate& other = ranked[position];
      const bool urgent = other.thread != kFill && other.rank == CLASS_URGENT;
      if (other.bank != slot_a.bank && (urgent || !is_pair)) {
        have_b = true;
        slot_b = other;
      }
    }
    second = !have_b && a_thread && slot_a.usable_second;
  }

  // Register the windows of the slots with their claim ranks
  FetchPick pick;
  auto first_of = [&](unsigned id) {
    return FetchWindow{true, id, inputs.first[id].index, inputs.first[id].window & kWindowMask, false};
  };
  auto rank_of = [&](unsigned id) {
    if (klass[id] == CLASS_URGENT) {
      return inputs.insistent[id] ? CLAIM_FIRST : CLAIM_URGENT;
    }
    return klass[id] == CLASS_RESTART ? CLAIM_FIRST : CLAIM_OTHER;
  };
  auto place = [&](unsigned slot, unsigned id) {
    pick.window[slot] = first_of(id);
    pick.rank[slot] = rank_of(id);
    pick.urgent_pick[slot] = klass[id] == CLASS_URGENT;
    pick.insistent[slot] = pick.urgent_pick[slot] && inputs.insistent[id];
  };
  if (have_a && slot_a.thread == kFill) {
    if (have_b) {
      place(0, slot_b.thread);
    }
  } else if (have_a) {
    place(0, slot_a.thread);
    if (have_b && slot_b.thread != kFill) {
      place(1, slot_b.thread);
    } else if (second) {
      const OfferObs& offer = inputs.second[slot_a.thread];
      pick.window[1] = FetchWindow{true, slot_a.thread, offer.index, offer.window & kWindowMask, false};
      pick.rank[1] = is_pair ? pick.rank[0] : CLAIM_OTHER;
      pick.second[1] = true;
    }
  }
  pick.fill_slot = (have_a && slot_a.thread == kFill) || (have_b && slot_b.thread == kFill);
  pick.fill_bank = fill_bank;
  pick.fill_sure = fill_sure;
  pick.squashed = inputs.squashed;
  pick.mismatch = inputs.squashed & (bus_seen ^ assumed.bus_issued);
  pick.killed = ~inputs.squashed & (stalled | lost) & kThreadEnableMask;

  // Move the pointer to slot B's thread of class Others, else to slot A's
  if (have_b && slot_b.thread != kFill && slot_b.rank == CLASS_REST) {
    fetch_pointer_ = slot_b.thread;
  } else if (have_a && slot_a.thread != kFill && slot_a.rank == CLASS_REST) {
    fetch_pointer_ = slot_a.thread;
  }

  // Keep the ranking for a failure message and the coverage counts
  char head[160];
  std::snprintf(head, sizeof(head), "picked in the cycle before under %s, AGING_LIMIT %u, pointer %u, fill age %u:",
                kFetchPolicyNames[inputs.policy], inputs.aging, inputs.pointer, inputs.fill_age);
  pick.text = head;
  unsigned rest = 0;
  bool differ = false;
  for (const FetchCandidate& entry : ranked) {
    char line[160];
    if (entry.thread == kFill) {
      std::snprintf(line, sizeof(line), " fill bank %u %s;", entry.bank, kClassNames[entry.rank]);
    } else {
      const unsigned id = entry.thread;
      std::snprintf(line, sizeof(line), " t%u %s wait %u icount %u bank %u room %u%s%s%s;", id,
                    kClassNames[entry.rank], inputs.wait[id], inputs.icount[id], entry.bank, inputs.room[id],
                    entry.usable_second ? " second" : "", pair[id] ? " pair" : "", entry.rejoined ? " rejoined" : "");
      if (entry.rank == CLASS_REST) {
        ++rest;
        for (const FetchCandidate& other : ranked) {
          differ |= other.thread != kFill && other.rank == CLASS_REST &&
                    inputs.icount[other.thread] != inputs.icount[id];
        }
      }
    }
    pick.text += line;
  }
  pick.text += ranked.empty() ? " nothing" : "";
  pick.text += fill_sure ? " (fill write sure of its bank)" : "";
  pick.text += served ? " served " + mask_text(served) : "";
  pick.text += yielding ? " yielding " + mask_text(yielding) : "";
  pick.policy = inputs.policy;
  pick.contest = ranked.size() >= 2;
  pick.decided = rest >= 2 && (inputs.policy == FETCH_POLICY_ROUND_ROBIN || differ);
  pick.restart = have_a && slot_a.rank == CLASS_RESTART;
  pick.urgent = have_a && slot_a.rank == CLASS_URGENT;
  for (const FetchWindow& window : pick.window) {
    if (window.valid && klass[window.thread] == CLASS_URGENT) {
      pick.urgent_wait = std::max(pick.urgent_wait, inputs.wait[window.thread]);
    }
  }
  unsigned chosen = 0;
  for (const FetchWindow& window : pick.window) {
    chosen |= window.valid ? 1u << window.thread : 0;
  }
  bool urgent_chosen = false;
  bool restart_passed = false;
  for (unsigned id = 0; id < kThreads; ++id) {
    urgent_chosen |= bit(chosen, id) && klass[id] == CLASS_URGENT;
    restart_passed |= candidate[id] && !bit(chosen, id) && klass[id] == CLASS_RESTART;
  }
  pick.urgent_over_restart = urgent_chosen && restart_passed;
  pick.yielding = yielding;
  pick.aged = have_a && (slot_a.rank == CLASS_AGED || slot_a.rank == CLASS_URGENT) && rest >= 1;
  pick.pair = is_pair;
  fetch_pick_ = pick;
  return urgent_lost | yielding;
}

// ---------------------------------------------------------------------------
// Register writes and the picks on both sides of them

void RefModel::note_bracket(bool pred, bool fetch) {
  const uint64_t now = now_;
  if (pred) {
    last_pred_contest_ = now;
    pred_contest_seen_ = true;
  }
  if (fetch) {
    last_fetch_contest_ = now;
    fetch_contest_seen_ = true;
  }
  for (WriteBracket& bracket : brackets_) {
    // The new prediction policy first fills P1 two cycles after the write, the new fetch policy one
    bracket.pred_after |= pred && now >= bracket.when + 2;
    bracket.fetch_after |= fetch && now >= bracket.when + 1;
  }
}

void RefModel::policy_end(const CycleObs& obs) {
  const RegWriteObs& write = obs.policy.reg_write;
  last_request_ = obs.pred_req;
  note_moves(obs);

  // Close the brackets whose window has passed
  PolicyCoverage& seen = policy_coverage_;
  std::vector<WriteBracket> open;
  for (const WriteBracket& bracket : brackets_) {
    if (bracket.before && bracket.pred_after && bracket.fetch_after) {
      ++seen.bracketed_writes;
    } else if (now_ <= bracket.when + kBracketCycles) {
      open.push_back(bracket);
    }
  }
  brackets_ = open;

  // Apply a register write from the next cycle on
  if (!write.valid) {
    return;
  }
  switch (write.addr) {
    case kRegCtrl:
      regs_.ctrl = write.data & kCtrlBits;
      break;
    case kRegThreadEnable:
      regs_.enable = write.data & kThreadEnableMask;
      break;
    case kRegAgingLimit:
      regs_.aging = std::clamp(write.data & kAgingLimitMask, kAgingLimitMin, kAgingLimitMax);
      break;
    default:
      return;
  }
  if (write.addr == kRegCtrl || write.addr == kRegAgingLimit) {
    ++seen.register_writes;
    WriteBracket bracket;
    bracket.when = now_;
    bracket.before = pred_contest_seen_ && fetch_contest_seen_ && last_pred_contest_ + kBracketCycles >= now_ &&
                     last_fetch_contest_ + kBracketCycles >= now_;
    brackets_.push_back(bracket);
  }
}

}  // namespace mnu_ref
