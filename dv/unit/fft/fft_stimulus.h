#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fft_reference.h"

namespace ctg::unit_fft {

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next();
  // Uniform integer in [low, high]
  int64_t range(int64_t low, int64_t high);
  double uniform();
  double gaussian();

 private:
  uint64_t state_;
};

struct Stimulus {
  std::string label;
  unsigned log2_size = 0;
  uint32_t hint = 0;
  std::vector<Value> x;
};

int64_t round_half_up(double value);

// A hint that meets the magnitude rule, exact or with a larger length
uint32_t random_hint(const std::vector<Value>& x, Random& random);

// Kinds 0 to 3 are uniform, Gaussian, full-scale signs and a noisy tone, and
// a negative kind draws one
Stimulus random_block(unsigned log2_size, Random& random, int kind = -1);
std::vector<Stimulus> directed_blocks(unsigned log2_size, Random& random);

// Complex tone of the given amplitude at frequency f in bins
std::vector<Value> tone(unsigned size, double amplitude, double frequency, double phase);

}  // namespace ctg::unit_fft
