#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace ctg::model {

struct Complex64 {
  int64_t re = 0;
  int64_t im = 0;
};

// The streaming FFT core's arithmetic: radix-2^2 decimation in frequency
// with 18-bit words, one-bit scaling in stages of more than 64 points and
// convergent block floating point below
class StreamingFft {
 public:
  static constexpr int kWord = 18;
  static constexpr int kMinExponent = -16;

  struct Result {
    // Indexed by sub-block r (bin rev(r))
    std::vector<Complex64> raw;
    std::vector<int> raw_exponent;
    // X_k and e_k in natural bin order, the output the consumers round from
    std::vector<Complex64> bins;
    std::vector<int> bin_exponent;
    // Block exponent E, and the bins aligned to it as the earlier output
    // format did. The range datapath uses neither.
    int exponent = 0;
    std::vector<Complex64> aligned;
  };

  // x holds N = 2^log2_size 16-bit samples, hint meets the magnitude rule
  static Result transform(const std::vector<Complex64>& x, unsigned log2_size, uint32_t hint);

  // Quarter-wave table T(0) to T(256) and the factor of W_F^e
  static const std::array<int64_t, 257>& table();
  static Complex64 twiddle(unsigned e, unsigned period);

  static int64_t magnitude(int64_t value) { return value >= 0 ? value : -value - 1; }
  static unsigned length(uint64_t value);
  static int64_t rnd(int64_t value, unsigned shift);
  static int64_t sat(int64_t value, unsigned width);
  static unsigned reverse(unsigned value, unsigned bits);
};

}  // namespace ctg::model
