// L2 model: AXI4 read slave

#include "axi_l2.h"

#include <algorithm>

namespace tb {

namespace {

constexpr unsigned kBurstBeats = 4;
constexpr unsigned kBeatBytes = 16;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kBurstWrap = 2;
constexpr unsigned kSizeSixteen = 4;
constexpr unsigned kInstructionProt = 4;
constexpr unsigned kRespSlave = 2;
constexpr unsigned kRespDecode = 3;

}  // namespace

AxiL2::AxiL2(Checker& checker, uint64_t seed, const Memory& memory, const AxiL2Config& config)
    : checker_(checker), random_(seed), memory_(memory), config_(config) {}

void AxiL2::reset() {
  bursts_.clear();
  arready_ = false;
  beat_ = RBeat();
  beat_burst_ = -1;
  holding_ = false;
}

uint64_t AxiL2::beat_address(const Burst& burst, unsigned beat) const {
  uint64_t line = burst.address & ~uint64_t(kLineBytes - 1);
  return line | ((burst.address + beat * kBeatBytes) & (kLineBytes - 1));
}

unsigned AxiL2::stale_bursts() const {
  unsigned count = 0;
  for (const Burst& burst : bursts_) {
    uint64_t line = burst.address & ~uint64_t(kLineBytes - 1);
    bool stale = false;
    for (unsigned word = 0; burst.in_range && word < burst.data.size(); ++word) {
      stale = stale || burst.data[word] != memory_.read(line + 8 * word, 8);
    }
    count += stale;
  }
  return count;
}

void AxiL2::drive(uint64_t cycle, bool& arready, RBeat& beat) {
  arready_ = random_.percent(config_.arready_percent);
  arready = arready_;

  // A beat on the bus stays until it is taken
  if (beat_.valid) {
    beat = beat_;
    return;
  }
  beat_burst_ = -1;
  if (random_.percent(config_.gap_percent)) {
    beat = beat_;
    return;
  }

  // Any burst past its latency may go next; a started one continues unless interleaving
  std::vector<int> candidates;
  for (size_t index = 0; index < bursts_.size(); ++index) {
    const Burst& burst = bursts_[index];
    if (burst.ready_cycle > cycle) {
      continue;
    }
    if (!config_.interleave && burst.beats_sent > 0) {
      candidates.assign(1, static_cast<int>(index));
      break;
    }
    candidates.push_back(static_cast<int>(index));
  }
  if (candidates.empty()) {
    beat = beat_;
    return;
  }
  beat_burst_ = candidates[random_.range(0, candidates.size() - 1)];
  const Burst& burst = bursts_[static_cast<size_t>(beat_burst_)];
  uint64_t address = beat_address(burst, burst.beats_sent);
  unsigned half = static_cast<unsigned>((address / 32) & 1);
  beat_.valid = true;
  beat_.id = burst.id;
  beat_.last = burst.beats_sent == kBurstBeats - 1;
  if (!burst.in_range) {
    beat_.resp = kRespDecode;
    beat_.data[0] = random_.next();
    beat_.data[1] = random_.next();
  } else if (burst.error_half[half]) {
    beat_.resp = burst.error_resp;
    beat_.data[0] = random_.next();
    beat_.data[1] = random_.next();
  } else {
    unsigned word = static_cast<unsigned>((address % kLineBytes) / 8);
    beat_.resp = 0;
    beat_.data[0] = burst.data[word];
    beat_.data[1] = burst.data[word + 1];
  }
  beat = beat_;
}

void AxiL2::observe(uint64_t cycle, const ArRequest& request, bool rready) {
  checker_.set_cycle(cycle);

  // Read data: RREADY is held high by the cache
  if (beat_.valid) {
    checker_.check(rready, "RREADY low while a beat is offered");
    if (rready) {
      Burst& burst = bursts_[static_cast<size_t>(beat_burst_)];
      uint64_t address = beat_address(burst, burst.beats_sent);
      if (beat_.resp != 0) {
        errored_halves_.insert(address / 32);
        ++stats_.errors;
      }
      ++burst.beats_sent;
      ++stats_.beats;
      if (burst.beats_sent == kBurstBeats) {
        bursts_.erase(bursts_.begin() + beat_burst_);
      }
      beat_ = RBeat();
      beat_burst_ = -1;
    }
  }

  // Address channel: the request holds until accepted
  if (holding_) {
    bool same = request.valid && request.id == held_.id && request.addr == held_.addr && request.len == held_.len &&
                request.size == held_.size && request.burst == held_.burst && request.prot == held_.prot;
    checker_.check(same, "AR request changed or dropped before ARREADY");
  }
  holding_ = request.valid && !arready_;
  held_ = request;
  if (!request.valid || !arready_) {
    return;
  }

  checker_.check(request.id < kAxiIds, "ARID %u out of range", request.id);
  checker_.check(request.len == kBurstBeats - 1, "ARLEN %u, expected 3", request.len);
  checker_.check(request.size == kSizeSixteen, "ARSIZE %u, expected 4", request.size);
  checker_.check(request.burst == kBurstWrap, "ARBURST %u, expected WRAP", request.burst);
  checker_.check(request.prot == kInstructionProt, "ARPROT %u, expected 4", request.prot);
  checker_.check(request.addr % kBeatBytes == 0, "ARADDR %s not beat aligned", hex(request.addr).c_str());
  for (const Burst& burst : bursts_) {
    checker_.check(burst.id != request.id, "ARID %u reused while its burst is outstanding", request.id);
    checker_.check(burst.address / kLineBytes != request.addr / kLineBytes,
                   "line %s requested while another burst holds it", hex(request.addr).c_str());
  }

  Burst burst;
  burst.id = request.id;
  burst.address = request.addr;
  burst.ready_cycle = cycle + random_.range(config_.latency_min, config_.latency_max);

  // Take the line as memory holds it now, so a fill that a later store overtakes returns stale bytes
  uint64_t line = request.addr & ~uint64_t(kLineBytes - 1);
  burst.in_range = Memory::in_range(line, kLineBytes);
  if (burst.in_range) {
    for (unsigned word = 0; word < burst.data.size(); ++word) {
      burst.data[word] = memory_.read(line + 8 * word, 8);
    }
  }
  if (random_.percent(config_.error_percent)) {
    unsigned half = static_cast<unsigned>(random_.range(0, 1));
    uint64_t half_index = (request.addr & ~uint64_t(kLineBytes - 1)) / 32 + half;
    if (!errored_halves_.count(half_index)) {
      burst.error_half[half] = true;
      burst.error_resp = random_.percent(50) ? kRespSlave : kRespDecode;
    }
  }
  bursts_.push_back(burst);
  ++stats_.bursts;
  stats_.max_outstanding = std::max(stats_.max_outstanding, static_cast<unsigned>(bursts_.size()));
}

}  // namespace tb

