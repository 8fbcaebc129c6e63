#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

namespace ctg::unit_fft {

struct Value {
  int64_t re = 0;
  int64_t im = 0;
};

inline bool operator==(const Value& a, const Value& b) { return a.re == b.re && a.im == b.im; }
inline bool operator!=(const Value& a, const Value& b) { return !(a == b); }

// How often each rounding step clamped, to show which corners a run reached
struct Saturations {
  uint64_t butterfly = 0;
  uint64_t twiddle = 0;
  uint64_t alignment = 0;
};

struct Transform {
  // By sub-block r, which holds bin rev(r)
  std::vector<Value> raw;
  std::vector<int> raw_exponent;
  // Natural bin order
  std::vector<Value> aligned;
  int exponent = 0;
  Saturations saturations;
};

constexpr int kWord = 18;
constexpr int kMinExponent = -16;

int64_t rnd(int64_t value, int shift);
int64_t sat(int64_t value, int width);
int64_t magnitude(int64_t value);
int64_t magnitude(const Value& value);
int length(uint64_t value);
unsigned reverse(unsigned value, unsigned bits);

const std::array<int64_t, 257>& twiddle_table();
Value twiddle(unsigned e, unsigned period);

Transform transform(const std::vector<Value>& x, unsigned log2_size, uint32_t hint);

// Alignment of unaligned results to a block exponent, also applied to the
// design's own outputs for the SQNR figures
Value align(const Value& value, int exponent, int block_exponent, uint64_t* saturations = nullptr);

// Periodic Hann entries and the window step of the range datapath
std::vector<int64_t> hann_window(unsigned size);
std::vector<Value> apply_window(const std::vector<Value>& a, const std::vector<int64_t>& window);
uint32_t hint_of(const std::vector<Value>& a);

// Direct float64 DFT, sum over n of x[n] exp(-2 pi j n k / N)
std::vector<std::complex<double>> exact_dft(const std::vector<Value>& x);

// Energy over all bins of bins[k] 2^exponents[k] against the exact DFT of x, in natural bin order
double sqnr_db(const std::vector<Value>& x, const std::vector<Value>& bins, const std::vector<int>& exponents);

}  // namespace ctg::unit_fft
