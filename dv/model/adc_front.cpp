#include "adc_front.h"

namespace ctg::model {

const std::array<int32_t, 31> kHalfband = {
    -276, 0, 609, 0, -1235, 0, 2255, 0, -3903, 0, 6753, 0, -12900, 0, 41377, 65536,
    41377, 0, -12900, 0, 6753, 0, -3903, 0, 2255, 0, -1235, 0, 609, 0, -276};

void AdcFrontEnd::reset() {
  for (int lane = 0; lane < kLanes; ++lane) {
    accumulator_i_[lane] = 0;
    accumulator_q_[lane] = 0;
  }
}

int32_t AdcFrontEnd::remove_dc(const Config& config, int lane, bool quadrature, int32_t x) {
  switch (config.dc_mode) {
    case 1:
      return saturate(int64_t(x) - (quadrature ? config.dc_offset_q[lane] : config.dc_offset_i[lane]), 16);
    case 2: {
      int64_t& accumulator = quadrature ? accumulator_q_[lane] : accumulator_i_[lane];
      const int32_t y = saturate(int64_t(x) - shift_floor(accumulator, 16), 16);
      accumulator += shift_floor(int64_t(x) * 65536 - accumulator, config.dc_shift);
      return y;
    }
    default:
      return x;  // 0, and the reserved 3
  }
}

std::vector<int32_t> AdcFrontEnd::halfband(const std::vector<int32_t>& input) {
  // An odd input is completed by one zero sample, which the bounds check gives
  std::vector<int32_t> output((input.size() + 1) / 2);
  for (size_t m = 0; m < output.size(); ++m) {
    int64_t sum = 0;
    for (int k = 0; k < 31; ++k) {
      const int64_t j = int64_t(2 * m + 1) - k;
      if (j >= 0 && size_t(j) < input.size()) sum += int64_t(kHalfband[k]) * input[size_t(j)];
    }
    output[m] = saturate(shift_floor(sum + 65536, 17), 16);
  }
  return output;
}

LaneBlock AdcFrontEnd::chirp(const Config& config, int64_t window_start, const PinSource& pins) {
  return window(config, window_start, config.fft_size() * config.decimation(), pins);
}

LaneBlock AdcFrontEnd::window(const Config& config, int64_t window_start, unsigned length, const PinSource& pins) {
  const unsigned decimation = config.decimation();
  const unsigned points = (length + decimation - 1) / decimation;
  std::vector<int32_t> lane_i[kLanes];
  std::vector<int32_t> lane_q[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    lane_i[lane].resize(length);
    lane_q[lane].resize(length);
  }

  // DC removal in cycle order
  for (unsigned n = 0; n < length; ++n) {
    const PinSample pin = pins(window_start + n);
    for (int lane = 0; lane < kLanes; ++lane) {
      lane_i[lane][n] = remove_dc(config, lane, false, 4 * int32_t(pin.i[lane]));
      lane_q[lane][n] = remove_dc(config, lane, true, 4 * int32_t(pin.q[lane]));
    }
  }

  // Halfband stages
  LaneBlock block(points);
  for (int lane = 0; lane < kLanes; ++lane) {
    for (unsigned stage = 1; stage < decimation; stage *= 2) {
      lane_i[lane] = halfband(lane_i[lane]);
      lane_q[lane] = halfband(lane_q[lane]);
    }
    for (unsigned n = 0; n < points; ++n) {
      block.re(n, lane) = lane_i[lane][n];
      block.im(n, lane) = lane_q[lane][n];
    }
  }
  return block;
}

}  // namespace ctg::model
