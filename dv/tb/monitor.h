// Monitor of the top's observation nets

#ifndef TB_MONITOR_H
#define TB_MONITOR_H

#include <array>
#include <cstdint>

#include "checker.h"
#include "tb_types.h"

namespace tb {

struct MonitorStats {
  uint64_t predictions = 0;
  uint64_t trainings = 0;
  uint64_t backend_squashes = 0;
  uint64_t predecode_squashes = 0;
  uint64_t fetches = 0;
  uint64_t stops = 0;
  // Stops sent while a window of their thread, issued in the cycle before, was in F1
  uint64_t fetching_stops = 0;
};

class Monitor {
 public:
  explicit Monitor(Checker& checker) : checker_(checker) {}

  void reset();
  // One cycle of observation; sent is the back-end redirect driven in this cycle
  void observe(uint64_t cycle, const Observation& observation, const Redirect& sent, unsigned enables,
               uint64_t enables_changed);
  const MonitorStats& stats() const { return stats_; }

 private:
  struct Prediction {
    bool valid = false;
    bool killed = false;
    PredRequest request;
  };

  void check_squashes(const Observation& observation);
  void check_predictor(const Observation& observation, unsigned disabled);
  void check_fetch(const Observation& observation, unsigned disabled);
  void check_stop(const Observation& observation, const Redirect& sent);

  Checker& checker_;
  Redirect expected_;
  std::array<Prediction, 3> pipeline_{};
  unsigned fetched_before_ = 0;
  MonitorStats stats_;
};

}  // namespace tb

#endif
