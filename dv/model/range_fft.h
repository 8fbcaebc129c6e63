#pragma once

#include <cstdint>

#include "config.h"
#include "samples.h"

namespace ctg::model {

// Range FFT of one chirp: N-point mantissas per lane in natural bin order
// with one block exponent per lane, and the R selected bins on the cube
// scale
struct RangeOutput {
  LaneBlock mantissa;
  int32_t exponent[kLanes] = {};
  LaneBlock bins;
};

class RangeFft {
 public:
  static RangeOutput chirp(const Config& config, const LaneBlock& input);
};

}  // namespace ctg::model
