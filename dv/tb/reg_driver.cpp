// Register port driver

#include "reg_driver.h"

#include <algorithm>

namespace tb {

namespace {

constexpr unsigned kAllThreads = kThreadEnableMask;

// Every pair of prediction and fetch policy, each write changing the prediction policy
constexpr unsigned kPolicySequence[] = {0x5, 0x2, 0x7, 0x1, 0x4, 0x3, 0x6, 0x0};

// AGING_LIMIT values, two of them outside the clamp
constexpr unsigned kAgingSequence[] = {2, 0, 15, 5, 11, 1, 8};

}  // namespace

RegDriver::RegDriver(Checker& checker, uint64_t seed, const RegDriverConfig& config)
    : checker_(checker), random_(seed), config_(config) {}

void RegDriver::reset() {
  request_ = RegRequest();
  read_pending_ = false;
  first_access_ = true;
  first_cycle_ = true;
  ctrl_ = 0;
  enable_ = kAllThreads;
  aging_ = kAgingLimitReset;
  disabled_ = false;
  drops_ = 0;
  next_policy_write_ = 0;
}

uint32_t RegDriver::expected(unsigned address) const {
  switch (address) {
    case kRegCtrl:
      return ctrl_;
    case kRegThreadEnable:
      return enable_;
    case kRegAgingLimit:
      return aging_;
    default:
      return 0;
  }
}

void RegDriver::choose(uint64_t cycle) {
  request_ = RegRequest();

  // Present a read of the control register in the first cycle after reset
  if (first_access_) {
    first_access_ = false;
    request_.valid = true;
    request_.addr = kRegCtrl;
    return;
  }

  // Write the next policy or aging limit of the schedule
  if (config_.policy_period && cycle >= next_policy_write_) {
    if (next_policy_write_ != 0) {
      const unsigned step = policy_step_++;
      constexpr unsigned kPolicies = sizeof(kPolicySequence) / sizeof(kPolicySequence[0]);
      constexpr unsigned kAging = sizeof(kAgingSequence) / sizeof(kAgingSequence[0]);
      request_.valid = true;
      request_.write = true;
      if (step % 3 == 2) {
        request_.addr = kRegAgingLimit;
        request_.wdata = kAgingSequence[(step / 3) % kAging];
      } else {
        request_.addr = kRegCtrl;
        const uint32_t unused = static_cast<uint32_t>(random_.next()) & ~kCtrlBits;
        request_.wdata = kPolicySequence[(step - step / 3) % kPolicies] | unused;
      }
    }
    const unsigned period = config_.policy_period;
    next_policy_write_ = cycle + random_.range(period / 2, period + period / 2);
    if (request_.valid) {
      return;
    }
  }

  // Bring a disabled thread back
  if (disabled_ && cycle >= reenable_cycle_) {
    request_.valid = true;
    request_.write = true;
    request_.addr = kRegThreadEnable;
    request_.wdata = kAllThreads;
    disabled_ = false;
    return;
  }
  if (!random_.percent(config_.access_percent)) {
    return;
  }
  request_.valid = true;
  unsigned choice = static_cast<unsigned>(random_.range(0, 9));
  if (!config_.writes || choice < 5) {
    static const unsigned readable[] = {kRegCtrl, kRegThreadEnable, kRegAgingLimit, kRegThreadStatus,
                                        kRegTrainDrops, 0x14, 0x40, 0xFC};
    request_.addr = readable[random_.range(0, 7)];
    return;
  }
  request_.write = true;
  request_.wdata = static_cast<uint32_t>(random_.next());
  switch (choice) {
    case 5:
    case 6:
      request_.addr = kRegCtrl;
      break;
    case 7:
      request_.addr = kRegAgingLimit;
      request_.wdata &= kAgingLimitMask;
      break;
    case 8:
      if (disabled_) {
        request_.addr = kRegCtrl;
        break;
      }
      // Disable one thread for a while
      request_.addr = kRegThreadEnable;
      request_.wdata = kAllThreads & ~(1u << random_.range(0, kThreads - 1));
      disabled_ = true;
      reenable_cycle_ = cycle + random_.range(config_.disable_min, config_.disable_max);
      break;
    default: {
      static const unsigned read_only[] = {kRegThreadStatus, kRegTrainDrops, 0x18, 0x80};
      request_.addr = read_only[random_.range(0, 3)];
      break;
    }
  }
}

void RegDriver::drive(uint64_t cycle, bool in_reset, RegRequest& request) {
  if (in_reset) {
    request = RegRequest();
    return;
  }
  if (!request_.valid) {
    choose(cycle);
  }
  request = request_;
}

void RegDriver::observe(uint64_t cycle, bool in_reset, bool ready, bool rvalid, uint32_t rdata) {
  checker_.set_cycle(cycle);
  if (in_reset) {
    checker_.check(!ready && !rvalid, "register port ready or read valid during reset");
    return;
  }

  // Ready rises at the first edge after reset, so a first-cycle access waits a cycle
  bool ready_expected = !first_cycle_;
  first_cycle_ = false;
  checker_.check(ready == ready_expected, "register port ready %d, expected %d", ready, ready_expected);

  // Read data comes exactly one cycle after the read transfer
  checker_.check(rvalid == read_pending_, "read valid %d, expected %d", rvalid, read_pending_);
  if (read_pending_ && rvalid) {
    if (read_address_ == kRegThreadStatus) {
      for (unsigned thread = 0; thread < kThreads; ++thread) {
        int running = running_query_ ? running_query_(thread) : -1;
        unsigned bit = (rdata >> MNU_STATUS_SHIFT(thread)) & kStatusRunning;
        if (running >= 0) {
          checker_.check(bit == static_cast<unsigned>(running), "thread %u running bit %u, expected %d", thread,
                         bit, running);
        }
      }
      checker_.check((rdata >> MNU_STATUS_SHIFT(kThreads)) == 0, "status bits above the threads set: %08x", rdata);
    } else if (read_address_ == kRegTrainDrops) {
      checker_.check(rdata <= kTrainDropsMask && rdata >= drops_, "training drops %u after %u", rdata, drops_);
      drops_ = rdata;
    } else {
      checker_.check(rdata == read_expected_, "register %02x reads %08x, expected %08x", read_address_, rdata,
                     read_expected_);
    }
  }
  read_pending_ = false;

  if (!request_.valid || !ready) {
    return;
  }
  ++accesses_;
  if (request_.write) {
    switch (request_.addr) {
      case kRegCtrl:
        ctrl_ = request_.wdata & kCtrlBits;
        ++writes_[0];
        break;
      case kRegThreadEnable:
        enable_ = request_.wdata & kAllThreads;
        enable_changed_ = cycle;
        ++writes_[1];
        break;
      case kRegAgingLimit:
        aging_ = std::clamp(request_.wdata & kAgingLimitMask, kAgingLimitMin, kAgingLimitMax);
        ++writes_[2];
        break;
      default:
        break;
    }
  } else {
    read_pending_ = true;
    read_address_ = request_.addr;
    read_expected_ = expected(request_.addr);
  }
  request_ = RegRequest();
}

}  // namespace tb
