#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <vector>

#include "../../model/fft.h"
#include "../../scene/scene.h"

namespace ctg::unit {

using Cplx = std::complex<double>;

// Recursive radix-2 float64 DFT, independent of the model's arithmetic
inline void float_fft(std::vector<Cplx>& data) {
  const size_t n = data.size();
  if (n <= 1) return;
  std::vector<Cplx> even(n / 2), odd(n / 2);
  for (size_t k = 0; k < n / 2; ++k) {
    even[k] = data[2 * k];
    odd[k] = data[2 * k + 1];
  }
  float_fft(even);
  float_fft(odd);
  for (size_t k = 0; k < n / 2; ++k) {
    const Cplx w = std::polar(1.0, -2.0 * M_PI * double(k) / double(n)) * odd[k];
    data[k] = even[k] + w;
    data[k + n / 2] = even[k] - w;
  }
}

inline std::vector<Cplx> float_reference(const std::vector<model::Complex64>& input) {
  std::vector<Cplx> reference(input.size());
  for (size_t n = 0; n < input.size(); ++n) reference[n] = Cplx(double(input[n].re), double(input[n].im));
  float_fft(reference);
  return reference;
}

inline double sqnr_of(const std::vector<Cplx>& reference, const std::vector<Cplx>& values) {
  double signal = 0.0, error = 0.0;
  for (size_t k = 0; k < reference.size(); ++k) {
    signal += std::norm(reference[k]);
    error += std::norm(values[k] - reference[k]);
  }
  return 10.0 * std::log10(signal / error);
}

// SQNR in dB of X_k 2^e_k, natural bin order, against the float transform
// of the same integer input, energy summed over all bins
inline double sqnr_db(const std::vector<model::Complex64>& input, const model::StreamingFft::Result& result) {
  std::vector<Cplx> values(input.size());
  for (size_t k = 0; k < input.size(); ++k)
    values[k] = Cplx(std::ldexp(double(result.bins[k].re), result.bin_exponent[k]),
                     std::ldexp(double(result.bins[k].im), result.bin_exponent[k]));
  return sqnr_of(float_reference(input), values);
}

// The same for the bins aligned to the block exponent E
inline double aligned_sqnr_db(const std::vector<model::Complex64>& input, const model::StreamingFft::Result& result) {
  std::vector<Cplx> values(input.size());
  for (size_t k = 0; k < input.size(); ++k)
    values[k] = Cplx(std::ldexp(double(result.aligned[k].re), result.exponent),
                     std::ldexp(double(result.aligned[k].im), result.exponent));
  return sqnr_of(float_reference(input), values);
}

// Tone of amplitude 32767 10^(level/20) at f cycles per N points with a
// random phase, rounded half up
inline std::vector<model::Complex64> tone(unsigned points, double bins, double level_db, scene::SplitMix64& random) {
  const double amplitude = 32767.0 * std::pow(10.0, level_db / 20.0);
  const double phase = 2.0 * M_PI * random.uniform();
  std::vector<model::Complex64> x(points);
  for (unsigned n = 0; n < points; ++n) {
    const double angle = 2.0 * M_PI * bins * double(n) / double(points) + phase;
    x[n] = {int64_t(std::floor(amplitude * std::cos(angle) + 0.5)), int64_t(std::floor(amplitude * std::sin(angle) + 0.5))};
  }
  return x;
}

inline uint32_t hint_of(const std::vector<model::Complex64>& x) {
  uint64_t hint = 0;
  for (const auto& z : x) hint |= uint64_t(model::StreamingFft::magnitude(z.re)) | uint64_t(model::StreamingFft::magnitude(z.im));
  return uint32_t(hint);
}

// Periodic Hann on the window table's scale
inline std::vector<int64_t> hann_table(unsigned points) {
  std::vector<int64_t> table(points);
  for (unsigned n = 0; n < points; ++n)
    table[n] = int64_t(std::floor(32768.0 * (0.5 - 0.5 * std::cos(2.0 * M_PI * n / points)) + 0.5));
  return table;
}

inline std::vector<model::Complex64> apply_window(const std::vector<model::Complex64>& x, const std::vector<int64_t>& table) {
  std::vector<model::Complex64> y(x.size());
  for (size_t n = 0; n < x.size(); ++n) {
    const int64_t w = std::min<int64_t>(table[n], 32768);
    y[n] = {int64_t(std::floor((double(x[n].re * w) + 16384.0) / 32768.0)),
            int64_t(std::floor((double(x[n].im * w) + 16384.0) / 32768.0))};
  }
  return y;
}

}  // namespace ctg::unit
