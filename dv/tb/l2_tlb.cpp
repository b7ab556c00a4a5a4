// L2 TLB model

#include "l2_tlb.h"

namespace tb {

L2Tlb::L2Tlb(Checker& checker, uint64_t seed, const Memory& memory, const L2TlbConfig& config)
    : checker_(checker), random_(seed), memory_(memory), config_(config) {}

void L2Tlb::reset() {
  walks_.clear();
  ready_ = false;
}

void L2Tlb::drive(uint64_t cycle, bool& ready, PtwResponse& response) {
  ready_ = walks_.size() < kWalkIds && random_.percent(config_.ready_percent);
  ready = ready_;
  response = PtwResponse();

  // Answer one finished walk, in any order
  std::vector<size_t> done;
  for (size_t index = 0; index < walks_.size(); ++index) {
    if (walks_[index].ready_cycle <= cycle) {
      done.push_back(index);
    }
  }
  if (done.empty()) {
    return;
  }
  size_t chosen = done[random_.range(0, done.size() - 1)];
  const PtwRequest& request = walks_[chosen].request;

  // The VPN carries VA[47:12]; the walk checks the sign extension for Sv39
  uint64_t va = request.vpn << 12;
  if (va & (uint64_t(1) << 47)) {
    va |= ~kVaMask;
  }
  WalkResult result = walk(memory_, request.satp, va);
  response.valid = true;
  response.id = request.id;
  response.fault = result.fault;
  response.ppn = result.ppn;
  response.level = result.level;
  response.flags = result.flags;
  if (result.fault != FAULT_NONE) {
    ++faults_;
  }
  walks_.erase(walks_.begin() + static_cast<long>(chosen));
}

void L2Tlb::observe(uint64_t cycle, const PtwRequest& request) {
  checker_.set_cycle(cycle);
  if (!request.valid || !ready_) {
    return;
  }
  checker_.check(request.id < kWalkIds, "walk id %u out of range", request.id);
  checker_.check(request.thread < kThreads, "walk for thread %u", request.thread);
  unsigned mode = static_cast<unsigned>(request.satp >> 60);
  checker_.check(mode == kSatpModeSv39 || mode == kSatpModeSv48, "walk requested with satp mode %u", mode);
  for (const Walk& walk : walks_) {
    checker_.check(walk.request.id != request.id, "walk id %u reused while outstanding", request.id);
  }
  walks_.push_back(Walk{request, cycle + random_.range(config_.latency_min, config_.latency_max)});
  ++total_;
}

}  // namespace tb
