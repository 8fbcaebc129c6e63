#pragma once

#include <cstdint>
#include <vector>

#include "config.h"

namespace ctg::model {

// Points by 16 lanes of I and Q, point-major
struct LaneBlock {
  unsigned points = 0;
  std::vector<int32_t> i;
  std::vector<int32_t> q;

  LaneBlock() = default;
  explicit LaneBlock(unsigned count) : points(count), i(size_t(count) * kLanes, 0), q(size_t(count) * kLanes, 0) {}
  int32_t& re(unsigned n, int lane) { return i[size_t(n) * kLanes + lane]; }
  int32_t& im(unsigned n, int lane) { return q[size_t(n) * kLanes + lane]; }
  int32_t re(unsigned n, int lane) const { return i[size_t(n) * kLanes + lane]; }
  int32_t im(unsigned n, int lane) const { return q[size_t(n) * kLanes + lane]; }
};

// Chirp status as it travels with the data
struct ChirpStatus {
  uint32_t frame = 0;
  uint32_t loop = 0;
  uint32_t slot = 0;
  uint32_t profile = 0;
  uint64_t timestamp = 0;
  uint8_t generation = 0;
  bool first_of_frame = false;
  bool last_of_frame = false;
  bool frame_overrun = false;
  bool ifm_hit = false;
  bool chirp_overrun = false;  // either of the two below
  bool samples_lost = false;   // fewer than N samples reached the range FFT
  bool no_buffer = false;      // no free range-FFT buffer half
};

inline int32_t saturate(int64_t value, unsigned width) {
  const int64_t high = (int64_t(1) << (width - 1)) - 1;
  const int64_t low = -(int64_t(1) << (width - 1));
  return int32_t(value > high ? high : (value < low ? low : value));
}

// floor(x / 2^shift) for signed x, as an arithmetic shift does
inline int64_t shift_floor(int64_t value, unsigned shift) {
  return value >= 0 ? (value >> shift) : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

// Rounding half up: floor(x / 2^shift + 1/2)
inline int64_t round_half_up(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  return shift_floor(value + (int64_t(1) << (shift - 1)), shift);
}

}  // namespace ctg::model
