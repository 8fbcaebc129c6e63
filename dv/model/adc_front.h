#pragma once

#include <array>
#include <cstdint>
#include <functional>

#include "config.h"
#include "samples.h"

namespace ctg::model {

// 14-bit pin samples of one ADC cycle
struct PinSample {
  int16_t i[kLanes] = {};
  int16_t q[kLanes] = {};
};
using PinSource = std::function<PinSample(int64_t cycle)>;

// Halfband coefficients h0 to h30, 17 fraction bits
extern const std::array<int32_t, 31> kHalfband;

// DC removal and halfband decimation. The DC estimate lives from one
// ADC-domain reset to the next.
class AdcFrontEnd {
 public:
  AdcFrontEnd() { reset(); }
  void reset();

  // The N D samples of one window to N decimated beats
  LaneBlock chirp(const Config& config, int64_t window_start, const PinSource& pins);

  // A window of any length L, as an abort or reset leaves it, to ceil(L / D)
  // beats
  LaneBlock window(const Config& config, int64_t window_start, unsigned length, const PinSource& pins);

  // One halfband stage over one chirp, as the datapath note defines it. An
  // input of odd length is completed with one zero sample.
  static std::vector<int32_t> halfband(const std::vector<int32_t>& input);

  int64_t accumulator_i(int lane) const { return accumulator_i_[lane]; }
  int64_t accumulator_q(int lane) const { return accumulator_q_[lane]; }

 private:
  int32_t remove_dc(const Config& config, int lane, bool quadrature, int32_t x);

  int64_t accumulator_i_[kLanes];
  int64_t accumulator_q_[kLanes];
};

}  // namespace ctg::model
