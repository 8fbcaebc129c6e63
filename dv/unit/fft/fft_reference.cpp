#include "fft_reference.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace ctg::unit_fft {

namespace {

int64_t floor_div_pow2(int64_t value, int shift) {
  const int64_t divisor = int64_t(1) << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) --quotient;
  return quotient;
}

Value scale(const Value& value, int shift) {
  return {value.re * (int64_t(1) << shift), value.im * (int64_t(1) << shift)};
}

Value round_value(const Value& value, int shift) { return {rnd(value.re, shift), rnd(value.im, shift)}; }

Value saturate_word(const Value& value, uint64_t& count) {
  const Value result{sat(value.re, kWord), sat(value.im, kWord)};
  if (result != value) ++count;
  return result;
}

}  // namespace

int64_t rnd(int64_t value, int shift) {
  if (shift == 0) return value;
  return floor_div_pow2(value + (int64_t(1) << (shift - 1)), shift);
}

int64_t sat(int64_t value, int width) {
  const int64_t top = (int64_t(1) << (width - 1)) - 1;
  return std::clamp(value, -top - 1, top);
}

int64_t magnitude(int64_t value) { return value >= 0 ? value : -value - 1; }

int64_t magnitude(const Value& value) { return magnitude(value.re) | magnitude(value.im); }

int length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

unsigned reverse(unsigned value, unsigned bits) {
  unsigned result = 0;
  for (unsigned i = 0; i < bits; ++i) result |= ((value >> i) & 1u) << (bits - 1 - i);
  return result;
}

const std::array<int64_t, 257>& twiddle_table() {
  static const std::array<int64_t, 257> table = [] {
    std::array<int64_t, 257> entries{};
    for (int i = 0; i <= 256; ++i) entries[i] = int64_t(std::floor(65536.0 * std::cos(2.0 * M_PI * i / 1024.0) + 0.5));
    return entries;
  }();
  return table;
}

Value twiddle(unsigned e, unsigned period) {
  const auto& table = twiddle_table();
  const unsigned a = e * 1024 / period;
  if (a * period != e * 1024 || a >= 768) throw std::logic_error("twiddle index outside the table");
  const unsigned quadrant = a / 256;
  const unsigned r = a % 256;
  switch (quadrant) {
    case 0:
      return {table[r], -table[256 - r]};
    case 1:
      return {-table[256 - r], -table[r]};
    default:
      return {-table[r], table[256 - r]};
  }
}

Transform transform(const std::vector<Value>& x, unsigned log2_size, uint32_t hint) {
  const unsigned size = 1u << log2_size;
  if (x.size() != size) throw std::invalid_argument("block length differs from the size");
  const bool odd = (log2_size % 2) == 1;
  Transform result;

  // INPUT
  std::vector<Value> c(size);
  std::vector<int> exponent(1);
  const int guard0 = odd ? 2 : 1;
  const int input_shift = (kWord - 1 - guard0) - length(hint);
  for (unsigned n = 0; n < size; ++n) {
    if (length(magnitude(x[n])) > length(hint)) throw std::invalid_argument("hint below a sample magnitude");
    c[n] = scale(x[n], input_shift);
  }
  exponent[0] = -input_shift;

  // STAGES
  for (unsigned s = 0; s < log2_size; ++s) {
    const unsigned span = size >> s;
    const unsigned half = span / 2;
    const bool lone = odd && s == 0;
    const bool second = !lone && ((log2_size - s) % 2) == 1;
    const bool twiddled = lone || (second && span > 2);
    const int guard = twiddled ? 2 : 1;
    const bool normalized = s >= 1 && span <= 64;
    const bool scaled = s >= 1 && span > 64;
    std::vector<int> next_exponent(2 * exponent.size());

    for (unsigned b = 0; b < exponent.size(); ++b) {
      Value* block = &c[b * span];
      int block_exponent = exponent[b];

      // normalize
      if (normalized) {
        int64_t bits = 0;
        for (unsigned k = 0; k < span; ++k) bits |= magnitude(block[k]);
        const int shift = std::min((kWord - 1 - guard) - length(bits), block_exponent - kMinExponent);
        for (unsigned k = 0; k < span; ++k) block[k] = shift >= 0 ? scale(block[k], shift) : round_value(block[k], -shift);
        block_exponent -= shift;
      }

      // butterfly
      for (unsigned k = 0; k < half; ++k) {
        const Value p = block[k];
        Value q = block[k + half];
        if (second && (b % 2) == 1) q = {q.im, -q.re};
        Value u{p.re + q.re, p.im + q.im};
        Value v{p.re - q.re, p.im - q.im};
        if (scaled) {
          u = round_value(u, 1);
          v = round_value(v, 1);
        }
        block[k] = saturate_word(u, result.saturations.butterfly);
        block[k + half] = saturate_word(v, result.saturations.butterfly);
      }
      const int out_exponent = scaled ? block_exponent + 1 : block_exponent;
      next_exponent[2 * b] = out_exponent;
      next_exponent[2 * b + 1] = out_exponent;

      // twiddle
      if (twiddled) {
        for (unsigned parity = 0; parity < 2; ++parity) {
          const unsigned period = lone ? size : 2 * span;
          const unsigned factor = lone ? parity : (b % 2) + 2 * parity;
          Value* sub = block + parity * half;
          for (unsigned k = 0; k < half; ++k) {
            const Value w = twiddle(factor * k, period);
            const Value y{sub[k].re * w.re - sub[k].im * w.im, sub[k].re * w.im + sub[k].im * w.re};
            sub[k] = saturate_word(round_value(y, 16), result.saturations.twiddle);
          }
        }
      }
    }
    exponent.swap(next_exponent);
  }

  // OUTPUT AND ALIGNMENT
  result.raw = c;
  result.raw_exponent = exponent;
  int block_exponent = kMinExponent;
  for (unsigned r = 0; r < size; ++r)
    block_exponent = std::max(block_exponent, exponent[r] + length(magnitude(c[r])) - (kWord - 1));
  result.exponent = block_exponent;
  result.aligned.resize(size);
  for (unsigned r = 0; r < size; ++r)
    result.aligned[reverse(r, log2_size)] = align(c[r], exponent[r], block_exponent, &result.saturations.alignment);
  return result;
}

Value align(const Value& value, int exponent, int block_exponent, uint64_t* saturations) {
  if (exponent >= block_exponent) return scale(value, exponent - block_exponent);
  uint64_t count = 0;
  const Value result = saturate_word(round_value(value, block_exponent - exponent), count);
  if (saturations != nullptr) *saturations += count;
  return result;
}

std::vector<int64_t> hann_window(unsigned size) {
  std::vector<int64_t> window(size);
  for (unsigned n = 0; n < size; ++n)
    window[n] = int64_t(std::floor(32768.0 * (0.5 - std::cos(2.0 * M_PI * n / size) / 2.0) + 0.5));
  return window;
}

std::vector<Value> apply_window(const std::vector<Value>& a, const std::vector<int64_t>& window) {
  std::vector<Value> x(a.size());
  for (size_t n = 0; n < a.size(); ++n) {
    const int64_t w = std::min<int64_t>(window[n], 32768);
    x[n] = {rnd(a[n].re * w, 15), rnd(a[n].im * w, 15)};
  }
  return x;
}

uint32_t hint_of(const std::vector<Value>& a) {
  int64_t bits = 0;
  for (const Value& value : a) bits |= magnitude(value);
  return uint32_t(bits);
}

std::vector<std::complex<double>> exact_dft(const std::vector<Value>& x) {
  const size_t size = x.size();
  std::vector<std::complex<double>> factor(size);
  for (size_t i = 0; i < size; ++i) factor[i] = std::polar(1.0, -2.0 * M_PI * double(i) / double(size));
  std::vector<std::complex<double>> result(size);
  for (size_t k = 0; k < size; ++k) {
    std::complex<double> sum = 0.0;
    for (size_t n = 0; n < size; ++n) sum += std::complex<double>(double(x[n].re), double(x[n].im)) * factor[(n * k) % size];
    result[k] = sum;
  }
  return result;
}

double sqnr_db(const std::vector<Value>& x, const std::vector<Value>& bins, const std::vector<int>& exponents) {
  const auto reference = exact_dft(x);
  double signal = 0.0;
  double error = 0.0;
  for (size_t k = 0; k < x.size(); ++k) {
    const double step = std::ldexp(1.0, exponents[k]);
    const std::complex<double> value(double(bins[k].re) * step, double(bins[k].im) * step);
    signal += std::norm(reference[k]);
    error += std::norm(value - reference[k]);
  }
  if (error == 0.0) return INFINITY;
  return 10.0 * std::log10(signal / error);
}

}  // namespace ctg::unit_fft
