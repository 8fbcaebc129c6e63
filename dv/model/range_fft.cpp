#include "range_fft.h"

#include <algorithm>
#include <stdexcept>
#include <vector>

#include "fft.h"

namespace ctg::model {

int32_t cube_sample(int64_t value, int exponent, unsigned range_shift) {
  const int shift = exponent - int(range_shift);
  const int64_t scaled = shift >= 0 ? value * (int64_t(1) << shift) : StreamingFft::rnd(value, unsigned(-shift));
  return int32_t(StreamingFft::sat(scaled, 16));
}

RangeOutput RangeFft::chirp(const Config& config, const LaneBlock& input) {
  RangeOutput output = empty(config);
  for (int lane = 0; lane < kLanes; ++lane) RangeFft::lane(config, input, lane, output);
  return output;
}

RangeOutput RangeFft::empty(const Config& config) {
  const unsigned points = config.fft_size();
  if (config.first_bin + config.bin_count > points) throw std::runtime_error("rfft: range selection past N");
  RangeOutput output;
  output.mantissa = LaneBlock(points);
  output.exponent.assign(size_t(points) * kLanes, 0);
  output.bins = LaneBlock(config.bin_count);
  return output;
}

void RangeFft::lane(const Config& config, const LaneBlock& input, int lane, RangeOutput& output) {
  const unsigned points = config.fft_size();
  const unsigned log2_size = config.log2_fft;
  std::vector<Complex64> x(points);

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

  // Transform, each bin with its own exponent
  const StreamingFft::Result result = StreamingFft::transform(x, log2_size, uint32_t(hint));
  for (unsigned k = 0; k < points; ++k) {
    output.mantissa.re(k, lane) = int32_t(result.bins[k].re);
    output.mantissa.im(k, lane) = int32_t(result.bins[k].im);
    output.exponent_at(k, lane) = result.bin_exponent[k];
  }

  // Range selection and cube conversion
  for (unsigned i = 0; i < config.bin_count; ++i) {
    const unsigned k = config.first_bin + i;
    output.bins.re(i, lane) = cube_sample(result.bins[k].re, result.bin_exponent[k], config.range_shift);
    output.bins.im(i, lane) = cube_sample(result.bins[k].im, result.bin_exponent[k], config.range_shift);
  }
}

}  // namespace ctg::model
