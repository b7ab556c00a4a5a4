// Translation corner counts

#ifndef TB_VM_COVER_H
#define TB_VM_COVER_H

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <set>
#include <utility>
#include <vector>

#include "backend.h"
#include "checker.h"
#include "memory.h"
#include "program.h"
#include "test_list.h"
#include "tb_types.h"

namespace tb {

enum FaultKind : unsigned {
  FAULT_KIND_INVALID = 0,
  FAULT_KIND_ACCESS = 1,
  FAULT_KIND_EXECUTE = 2,
  FAULT_KIND_USER = 3,
  FAULT_KIND_ACCESSED = 4,
  FAULT_KIND_UPPER = 5,
  FAULT_KINDS = 6
};

enum SfenceKind : unsigned { SFENCE_ALL = 0, SFENCE_ADDRESS = 1, SFENCE_ASID = 2, SFENCE_BOTH = 3, SFENCE_KINDS = 4 };

// Walks, fault slots and fences seen at the ports, for the min_* options of the test list
class VmCover {
 public:
  VmCover(const TestCase& test, const Memory& memory, const std::vector<std::unique_ptr<Program>>& programs);

  // Call before the back end takes this cycle's slots, so that its positions still name them
  void observe(const BackendDrive& drive, const PtwRequest& request, bool request_ready, const PtwResponse& response,
               const Slot* slots, const Backend& backend);
  void report(Checker& checker) const;

 private:
  void count_fault(unsigned thread, const Record& record, const BackendDrive& drive);
  void count_leaf_fence(const Redirect& redirect, uint64_t satp);

  const TestCase& test_;
  const Memory& memory_;
  const std::vector<std::unique_ptr<Program>>& programs_;
  uint64_t walks_ = 0;
  std::array<uint64_t, 3> page_sizes_{};
  uint64_t shared_walks_ = 0;
  std::array<std::pair<unsigned, unsigned>, kWalkIds> walk_owners_{};
  std::map<uint64_t, std::set<std::pair<unsigned, unsigned>>> leaf_users_;
  std::array<uint64_t, FAULT_KINDS> faults_{};
  std::set<std::pair<unsigned, size_t>> faults_seen_;
  uint64_t fences_ = 0;
  std::array<uint64_t, SFENCE_KINDS> sfences_{};
  uint64_t leaf_512g_fences_ = 0;
  uint64_t traps_ = 0;
  uint64_t trap_returns_ = 0;
  std::array<uint64_t, 4> privileged_slots_{};
};

}  // namespace tb

#endif
