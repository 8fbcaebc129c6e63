#include "fft.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace ctg::model {

namespace {

enum class StageKind { kLone, kFirst, kSecond };

Complex64 add(const Complex64& a, const Complex64& b) { return {a.re + b.re, a.im + b.im}; }
Complex64 sub(const Complex64& a, const Complex64& b) { return {a.re - b.re, a.im - b.im}; }

uint64_t complex_magnitude(const Complex64& z) {
  return uint64_t(StreamingFft::magnitude(z.re)) | uint64_t(StreamingFft::magnitude(z.im));
}

}  // namespace

// HELPERS

unsigned StreamingFft::length(uint64_t value) {
  unsigned bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

int64_t StreamingFft::rnd(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  const int64_t biased = value + (int64_t(1) << (shift - 1));
  return biased >= 0 ? (biased >> shift) : -((-biased + (int64_t(1) << shift) - 1) >> shift);
}

int64_t StreamingFft::sat(int64_t value, unsigned width) {
  const int64_t high = (int64_t(1) << (width - 1)) - 1;
  const int64_t low = -(int64_t(1) << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

unsigned StreamingFft::reverse(unsigned value, unsigned bits) {
  unsigned result = 0;
  for (unsigned b = 0; b < bits; ++b) result |= ((value >> b) & 1u) << (bits - 1 - b);
  return result;
}

// TWIDDLES

const std::array<int64_t, 257>& StreamingFft::table() {
  static const std::array<int64_t, 257> entries = [] {
    std::array<int64_t, 257> t{};
    for (int i = 0; i <= 256; ++i) t[i] = int64_t(std::floor(65536.0 * std::cos(2.0 * M_PI * i / 1024.0) + 0.5));
    return t;
  }();
  return entries;
}

Complex64 StreamingFft::twiddle(unsigned e, unsigned period) {
  const unsigned a = e * 1024u / period;
  const unsigned quadrant = a / 256;
  const unsigned r = a % 256;
  const auto& t = table();
  switch (quadrant) {
    case 0: return {t[r], -t[256 - r]};
    case 1: return {-t[256 - r], -t[r]};
    case 2: return {-t[r], t[256 - r]};
    default: throw std::runtime_error("fft: twiddle angle at or above 3/4 turn");
  }
}

// TRANSFORM

StreamingFft::Result StreamingFft::transform(const std::vector<Complex64>& x, unsigned log2_size, uint32_t hint) {
  const unsigned points = 1u << log2_size;
  if (x.size() != points) throw std::runtime_error("fft: block size differs from 2^L");
  const unsigned top = kWord - 1;

  auto kind = [&](unsigned s) {
    if (s == 0 && log2_size % 2 == 1) return StageKind::kLone;
    return (log2_size - s) % 2 == 0 ? StageKind::kFirst : StageKind::kSecond;
  };
  auto twiddled = [&](unsigned s) {
    const StageKind k = kind(s);
    return k == StageKind::kLone || (k == StageKind::kSecond && (points >> s) > 2);
  };
  auto guard = [&](unsigned s) { return twiddled(s) ? 2u : 1u; };

  // Input normalization from the hint
  for (const Complex64& z : x) {
    if (length(uint64_t(magnitude(z.re)) | uint64_t(magnitude(z.im))) > length(hint))
      throw std::runtime_error("fft: hint below a sample magnitude");
  }
  const int input_shift = int(top - guard(0)) - int(length(hint));
  std::vector<Complex64> c(points);
  for (unsigned n = 0; n < points; ++n) c[n] = {x[n].re * (int64_t(1) << input_shift), x[n].im * (int64_t(1) << input_shift)};
  std::vector<int> exponents(1, -input_shift);

  for (unsigned s = 0; s < log2_size; ++s) {
    const unsigned size = points >> s;
    const unsigned half = size / 2;
    const StageKind stage = kind(s);
    const bool normalized = s >= 1 && size <= 64;
    const bool scales = s >= 1 && size > 64;
    std::vector<int> next(exponents.size() * 2);
    for (unsigned b = 0; b < exponents.size(); ++b) {
      const unsigned base = b * size;
      int e = exponents[b];

      // Normalize the sub-block on its own maximum
      if (normalized) {
        uint64_t m = 0;
        for (unsigned k = 0; k < size; ++k) m |= complex_magnitude(c[base + k]);
        const int shift = std::min(int(top - guard(s)) - int(length(m)), e - kMinExponent);
        for (unsigned k = 0; k < size; ++k) {
          Complex64& z = c[base + k];
          if (shift >= 0) {
            z.re *= int64_t(1) << shift;
            z.im *= int64_t(1) << shift;
          } else {
            z.re = rnd(z.re, unsigned(-shift));
            z.im = rnd(z.im, unsigned(-shift));
          }
        }
        e -= shift;
      }

      // Butterflies
      for (unsigned k = 0; k < half; ++k) {
        const Complex64 p = c[base + k];
        Complex64 q = c[base + k + half];
        if (stage == StageKind::kSecond && b % 2 == 1) q = {q.im, -q.re};
        Complex64 u = add(p, q);
        Complex64 v = sub(p, q);
        if (scales) {
          u = {rnd(u.re, 1), rnd(u.im, 1)};
          v = {rnd(v.re, 1), rnd(v.im, 1)};
        }
        c[base + k] = {sat(u.re, kWord), sat(u.im, kWord)};
        c[base + k + half] = {sat(v.re, kWord), sat(v.im, kWord)};
      }
      next[2 * b] = next[2 * b + 1] = scales ? e + 1 : e;

      // Twiddles on the two new sub-blocks
      if (twiddled(s)) {
        for (unsigned d = 2 * b; d <= 2 * b + 1; ++d) {
          unsigned period, factor;
          if (stage == StageKind::kLone) {
            period = points;
            factor = d % 2;
          } else {
            period = 2 * size;
            factor = (b % 2) + 2 * (d % 2);
          }
          for (unsigned k = 0; k < half; ++k) {
            Complex64& z = c[d * half + k];
            const Complex64 w = twiddle(factor * k, period);
            const int64_t re = z.re * w.re - z.im * w.im;
            const int64_t im = z.re * w.im + z.im * w.re;
            z = {sat(rnd(re, 16), kWord), sat(rnd(im, 16), kWord)};
          }
        }
      }
    }
    exponents.swap(next);
  }

  // Natural order, block exponent and alignment
  Result result;
  result.raw = c;
  result.raw_exponent = exponents;
  result.bins.resize(points);
  result.bin_exponent.resize(points);
  for (unsigned r = 0; r < points; ++r) {
    result.bins[reverse(r, log2_size)] = c[r];
    result.bin_exponent[reverse(r, log2_size)] = exponents[r];
  }
  int block = kMinExponent;
  for (unsigned r = 0; r < points; ++r)
    block = std::max(block, exponents[r] + int(length(complex_magnitude(c[r]))) - int(top));
  result.exponent = block;
  result.aligned.resize(points);
  for (unsigned r = 0; r < points; ++r) {
    const Complex64& z = c[r];
    Complex64 y;
    if (exponents[r] >= block) {
      const int64_t scale = int64_t(1) << (exponents[r] - block);
      y = {z.re * scale, z.im * scale};
    } else {
      const unsigned shift = unsigned(block - exponents[r]);
      y = {sat(rnd(z.re, shift), kWord), sat(rnd(z.im, shift), kWord)};
    }
    result.aligned[reverse(r, log2_size)] = y;
  }
  return result;
}

}  // namespace ctg::model
