#include "range_fft.h"

#include <algorithm>
#include <stdexcept>
#include <vector>

#include "fft.h"

namespace ctg::model {

RangeOutput RangeFft::chirp(const Config& config, const LaneBlock& input) {
  const unsigned points = config.fft_size();
  const unsigned log2_size = config.log2_fft;
  if (config.first_bin + config.bin_count > points) throw std::runtime_error("rfft: range selection past N");
  RangeOutput output;
  output.mantissa = LaneBlock(points);
  output.bins = LaneBlock(config.bin_count);
  std::vector<Complex64> x(points);

  for (int lane = 0; lane < kLanes; ++lane) {
    // Hint from the stored samples, before the window. Missing samples are
    // zero and samples past N are dropped.
    uint64_t hint = 0;
    for (unsigned n = 0; n < points; ++n) {
      const int64_t re = n < input.points ? input.re(n, lane) : 0;
      const int64_t im = n < input.points ? input.im(n, lane) : 0;
      hint |= uint64_t(StreamingFft::magnitude(re)) | uint64_t(StreamingFft::magnitude(im));
      x[n] = {re, im};
    }

    // Window
    if (config.window_en) {
      for (unsigned n = 0; n < points; ++n) {
        const int64_t w = std::min<int64_t>(config.range_window[n], 32768);
        x[n] = {StreamingFft::rnd(x[n].re * w, 15), StreamingFft::rnd(x[n].im * w, 15)};
      }
    }

    // Transform and alignment
    const StreamingFft::Result result = StreamingFft::transform(x, log2_size, uint32_t(hint));
    output.exponent[lane] = result.exponent;
    for (unsigned k = 0; k < points; ++k) {
      output.mantissa.re(k, lane) = int32_t(result.aligned[k].re);
      output.mantissa.im(k, lane) = int32_t(result.aligned[k].im);
    }

    // Range selection and cube scale
    const int shift = result.exponent - int(config.range_shift);
    for (unsigned i = 0; i < config.bin_count; ++i) {
      const Complex64& y = result.aligned[config.first_bin + i];
      int64_t re, im;
      if (shift >= 0) {
        re = y.re * (int64_t(1) << shift);
        im = y.im * (int64_t(1) << shift);
      } else {
        re = StreamingFft::rnd(y.re, unsigned(-shift));
        im = StreamingFft::rnd(y.im, unsigned(-shift));
      }
      output.bins.re(i, lane) = int32_t(StreamingFft::sat(re, 16));
      output.bins.im(i, lane) = int32_t(StreamingFft::sat(im, 16));
    }
  }
  return output;
}

}  // namespace ctg::model
