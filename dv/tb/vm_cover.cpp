// Translation corner counts

#include "vm_cover.h"

#include <cstdio>

namespace tb {

namespace {

const char* const kFaultNames[FAULT_KINDS] = {"invalid entry", "access error", "no X", "U mismatch", "no A",
                                              "upper half"};
const char* const kSfenceNames[SFENCE_KINDS] = {"all", "by address", "by ASID", "by address and ASID"};

unsigned asid_of(uint64_t satp) { return static_cast<unsigned>((satp >> 44) & 0xFFFF); }

}  // namespace

VmCover::VmCover(const TestCase& test, const Memory& memory, const std::vector<std::unique_ptr<Program>>& programs)
    : test_(test), memory_(memory), programs_(programs) {}

void VmCover::observe(const BackendDrive& drive, const PtwRequest& request, bool request_ready,
                      const PtwResponse& response, const Slot* slots, const Backend& backend) {
  // Walks by the size of their leaf, and 4 KB leaves that threads of other ASIDs also walked to
  if (response.valid && response.id < kWalkIds) {
    ++walks_;
    if (response.fault == FAULT_NONE && response.level < page_sizes_.size()) {
      ++page_sizes_[response.level];
    }
    if (response.fault == FAULT_NONE && response.level == 0) {
      std::set<std::pair<unsigned, unsigned>>& users = leaf_users_[response.ppn];
      const std::pair<unsigned, unsigned>& owner = walk_owners_[response.id];
      for (const auto& user : users) {
        if (user.first != owner.first && user.second != owner.second) {
          ++shared_walks_;
          break;
        }
      }
      users.insert(owner);
    }
  }
  if (request.valid && request_ready && request.id < kWalkIds) {
    walk_owners_[request.id] = {request.thread, asid_of(request.satp)};
  }

  // Redirects of the back end
  const Redirect& redirect = drive.redirect;
  if (redirect.valid) {
    if (redirect.cause == CAUSE_FENCE_I) {
      ++fences_;
    } else if (redirect.cause == CAUSE_SFENCE_VMA) {
      unsigned kind = (redirect.sfence_addr_valid ? 1u : 0u) | (redirect.sfence_asid_valid ? 2u : 0u);
      ++sfences_[kind];
      count_leaf_fence(redirect, drive.satp[redirect.thread]);
    } else if (redirect.cause == CAUSE_TRAP) {
      ++traps_;
    } else if (redirect.cause == CAUSE_TRAP_RETURN) {
      ++trap_returns_;
    }
  }

  // Fault slots that stand for a fault of the thread's log; earlier slots of the thread in this cycle come first
  std::array<size_t, kThreads> taken{};
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    const Slot& slot = slots[lane];
    if (!slot.valid || slot.thread >= kThreads || !((drive.ready >> slot.thread) & 1) ||
        !programs_[slot.thread]) {
      continue;
    }
    ++privileged_slots_[drive.priv[slot.thread] & 3];
    size_t position = backend.position(slot.thread) + taken[slot.thread]++;
    if (slot.fault == FAULT_NONE) {
      continue;
    }
    const std::vector<Record>& records = programs_[slot.thread]->log.records();
    if (position >= records.size() || !records[position].fetch_fault ||
        (records[position].pc & kVaMask) != slot.pc) {
      continue;
    }
    if (faults_seen_.insert({slot.thread, position}).second) {
      count_fault(slot.thread, records[position], drive);
    }
  }
}

void VmCover::count_fault(unsigned thread, const Record& record, const BackendDrive& drive) {
  uint64_t satp = drive.satp[thread];
  unsigned priv = drive.priv[thread];
  if (record.tval != record.pc) {
    ++faults_[FAULT_KIND_UPPER];
  }

  // The first check that fails, walk before leaf
  WalkResult leaf = walk(memory_, satp, record.tval);
  if (leaf.fault == FAULT_ACCESS) {
    ++faults_[FAULT_KIND_ACCESS];
  } else if (leaf.fault != FAULT_NONE) {
    ++faults_[FAULT_KIND_INVALID];
  } else if (!(leaf.flags & 0x08)) {
    ++faults_[FAULT_KIND_EXECUTE];
  } else if (((leaf.flags & 0x10) != 0) != (priv == PRIV_U)) {
    ++faults_[FAULT_KIND_USER];
  } else if (!(leaf.flags & 0x40)) {
    ++faults_[FAULT_KIND_ACCESSED];
  }
}

// Fences by an address that lies in a 512 GB leaf of the thread's tables
void VmCover::count_leaf_fence(const Redirect& redirect, uint64_t satp) {
  if (!redirect.sfence_addr_valid || (satp >> 60) != kSatpModeSv48) {
    return;
  }
  uint64_t va = redirect.sfence_addr;
  if (va & (uint64_t(1) << 47)) {
    va |= ~kVaMask;
  }
  WalkResult leaf = walk(memory_, satp, va);
  if (leaf.fault == FAULT_NONE && leaf.level == 3) {
    ++leaf_512g_fences_;
  }
}

void VmCover::report(Checker& checker) const {
  std::printf("  translation: %llu walks, leaves of 4 KB %llu, 2 MB %llu, 1 GB %llu, %llu walks to a 4 KB page that "
              "another thread walked to under another ASID\n",
              static_cast<unsigned long long>(walks_), static_cast<unsigned long long>(page_sizes_[0]),
              static_cast<unsigned long long>(page_sizes_[1]), static_cast<unsigned long long>(page_sizes_[2]),
              static_cast<unsigned long long>(shared_walks_));
  std::printf("  translation: fault slots of the logs:");
  for (unsigned kind = 0; kind < FAULT_KINDS; ++kind) {
    std::printf(" %s %llu%s", kFaultNames[kind], static_cast<unsigned long long>(faults_[kind]),
                kind + 1 < FAULT_KINDS ? "," : "\n");
  }
  std::printf("  translation: %llu fence.i, sfence.vma", static_cast<unsigned long long>(fences_));
  for (unsigned kind = 0; kind < SFENCE_KINDS; ++kind) {
    std::printf(" %s %llu%s", kSfenceNames[kind], static_cast<unsigned long long>(sfences_[kind]),
                kind + 1 < SFENCE_KINDS ? "," : "");
  }
  std::printf(" (%llu by address on a 512 GB leaf)", static_cast<unsigned long long>(leaf_512g_fences_));
  std::printf(", %llu traps, %llu trap returns; slots in U %llu, S %llu, M %llu\n",
              static_cast<unsigned long long>(traps_), static_cast<unsigned long long>(trap_returns_),
              static_cast<unsigned long long>(privileged_slots_[PRIV_U]),
              static_cast<unsigned long long>(privileged_slots_[PRIV_S]),
              static_cast<unsigned long long>(privileged_slots_[PRIV_M]));

  // Each minimum the test names is a check of its own
  auto need = [&](const char* option) { return static_cast<uint64_t>(test_.number(option, 0)); };
  check_minimum(checker, test_, "min_walks", walks_, "walks");
  if (test_.options.count("min_page_sizes")) {
    static const char* const sizes[3] = {"4 KB", "2 MB", "1 GB"};
    for (unsigned level = 0; level < page_sizes_.size(); ++level) {
      checker.check(page_sizes_[level] >= need("min_page_sizes"), "%llu walks to a %s leaf, expected at least %llu",
                    static_cast<unsigned long long>(page_sizes_[level]), sizes[level],
                    static_cast<unsigned long long>(need("min_page_sizes")));
    }
  }
  check_minimum(checker, test_, "min_shared_walks", shared_walks_,
                "walks to a 4 KB page that another thread walked to under another ASID");
  if (test_.options.count("min_faults")) {
    for (unsigned kind = 0; kind < FAULT_KINDS; ++kind) {
      checker.check(faults_[kind] >= need("min_faults"), "%llu fault slots (%s), expected at least %llu",
                    static_cast<unsigned long long>(faults_[kind]), kFaultNames[kind],
                    static_cast<unsigned long long>(need("min_faults")));
    }
  }
  check_minimum(checker, test_, "min_fences", fences_, "fence.i redirects");
  check_minimum(checker, test_, "min_512g_fences", leaf_512g_fences_,
                "sfence.vma redirects by an address in a 512 GB leaf");
  if (test_.options.count("min_sfence_kinds")) {
    for (unsigned kind = 0; kind < SFENCE_KINDS; ++kind) {
      checker.check(sfences_[kind] >= need("min_sfence_kinds"), "%llu sfence.vma redirects (%s), expected at least "
                    "%llu", static_cast<unsigned long long>(sfences_[kind]), kSfenceNames[kind],
                    static_cast<unsigned long long>(need("min_sfence_kinds")));
    }
  }
  if (test_.options.count("min_traps")) {
    checker.check(traps_ >= need("min_traps") && trap_returns_ >= need("min_traps"),
                  "%llu trap and %llu trap-return redirects, expected at least %llu of each",
                  static_cast<unsigned long long>(traps_), static_cast<unsigned long long>(trap_returns_),
                  static_cast<unsigned long long>(need("min_traps")));
  }
  if (test_.options.count("min_privileged_slots")) {
    checker.check(privileged_slots_[PRIV_U] >= need("min_privileged_slots") &&
                      privileged_slots_[PRIV_S] >= need("min_privileged_slots"),
                  "%llu slots in U mode and %llu in S mode, expected at least %llu of each",
                  static_cast<unsigned long long>(privileged_slots_[PRIV_U]),
                  static_cast<unsigned long long>(privileged_slots_[PRIV_S]),
                  static_cast<unsigned long long>(need("min_privileged_slots")));
  }
}

}  // namespace tb
