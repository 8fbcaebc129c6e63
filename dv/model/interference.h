#pragma once

#include <cstdint>
#include <vector>

#include "config.h"
#include "samples.h"

namespace ctg::model {

// Envelope detection against a running threshold, tapered blanking and
// per-frame hit counts. The running averages live from one core reset to
// the next and follow chirp order. Do not pass a chirp that a flush
// discards inside the unit, since it leaves the averages and counts as they
// were. A chirp whose last beat the unit took before the flush is passed as
// usual, even when an abort or ADC reset discards it further on.
class InterferenceMitigator {
 public:
  InterferenceMitigator() { reset(); }
  void reset();

  // Blanks one chirp in place and returns its ifm_hit flag
  bool chirp(const Config& config, LaneBlock& block) { return chirp(config, block, block.points); }

  // The same for a chirp that reaches the unit with its first samples only.
  // Those samples move the averages and are blanked, and the rest of the
  // block is left as it is.
  bool chirp(const Config& config, LaneBlock& block, unsigned samples);

  // Hit counts of the frame in progress, cleared by start_frame
  void start_frame();
  uint16_t hits(int lane) const { return hits_[lane]; }
  uint16_t average(int lane) const { return average_[lane]; }

  // Averages and hit counts alike
  bool operator==(const InterferenceMitigator& other) const;
  bool operator!=(const InterferenceMitigator& other) const { return !(*this == other); }

  // Blanking weight at distance delta from the nearest hit
  static uint32_t weight(const Config& config, unsigned delta);

  // ONE LANE, for a harness that follows the lanes apart
  static int64_t envelope(int32_t re, int32_t im);
  // One sample against the running average: true for a hit, with the
  // average moved on
  static bool step(const Config& config, uint16_t& average, int64_t envelope);
  // Blanks the first samples of one lane from the hits among them, given in
  // increasing order
  static void blank(const Config& config, LaneBlock& block, int lane, unsigned samples,
                    const std::vector<int64_t>& hits);

 private:
  uint16_t average_[kLanes];
  uint16_t hits_[kLanes];
};

}  // namespace ctg::model
