#pragma once

#include <cstdint>
#include <vector>

#include "config.h"
#include "samples.h"

namespace ctg::model {

// Range FFT of one chirp: X_k and e_k of every lane in natural bin order,
// and the R selected bins on the cube scale
struct RangeOutput {
  LaneBlock mantissa;
  std::vector<int32_t> exponent;  // point-major like LaneBlock
  LaneBlock bins;

  int32_t& exponent_at(unsigned k, int lane) { return exponent[size_t(k) * kLanes + lane]; }
  int32_t exponent_at(unsigned k, int lane) const { return exponent[size_t(k) * kLanes + lane]; }
};

// Cube conversion of one FFT output value with exponent e
int32_t cube_sample(int64_t value, int exponent, unsigned range_shift);

class RangeFft {
 public:
  static RangeOutput chirp(const Config& config, const LaneBlock& input);

  // Output of the configuration's size with every value zero, and one lane
  // of a chirp written into it
  static RangeOutput empty(const Config& config);
  static void lane(const Config& config, const LaneBlock& input, int lane, RangeOutput& output);
};

}  // namespace ctg::model
