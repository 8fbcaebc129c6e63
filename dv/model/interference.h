#pragma once

#include <cstdint>

#include "config.h"
#include "samples.h"

namespace ctg::model {

// Envelope detection against a running threshold, tapered blanking and
// per-frame hit counts. The running averages live from one core reset to
// the next and follow chirp order. Do not pass a chirp that a flush
// discards, since it leaves the averages and counts as they were.
class InterferenceMitigator {
 public:
  InterferenceMitigator() { reset(); }
  void reset();

  // Blanks one chirp in place and returns its ifm_hit flag
  bool chirp(const Config& config, LaneBlock& block);

  // Hit counts of the frame in progress, cleared by start_frame
  void start_frame();
  uint16_t hits(int lane) const { return hits_[lane]; }
  uint16_t average(int lane) const { return average_[lane]; }

  // Blanking weight at distance delta from the nearest hit
  static uint32_t weight(const Config& config, unsigned delta);

 private:
  uint16_t average_[kLanes];
  uint16_t hits_[kLanes];
};

}  // namespace ctg::model
