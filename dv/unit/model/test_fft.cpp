#include <algorithm>
#include <cmath>

#include "../../model/config.h"
#include "../../model/fft.h"
#include "../../model/range_fft.h"
#include "check.h"
#include "float_fft.h"

using namespace ctg::model;
using namespace ctg::unit;

// TWIDDLES

TEST(twiddle_table_values) {
  const auto& t = StreamingFft::table();
  CHECK_EQ(t[0], 65536);
  CHECK_EQ(t[256], 0);
  CHECK_EQ(t[128], 46341);  // 65536 cos(pi/4) = 46340.95
  CHECK_EQ(t[1], 65535);    // 65536 cos(2 pi / 1024) = 65534.77
  for (int i = 0; i < 256; ++i) CHECK(t[i] >= t[i + 1]);
}

TEST(twiddle_quadrants) {
  for (unsigned period : {16u, 128u, 1024u}) {
    for (unsigned e = 0; e < 3 * period / 4; ++e) {
      const Complex64 w = StreamingFft::twiddle(e, period);
      const double angle = -2.0 * M_PI * e / period;
      CHECK(std::fabs(double(w.re) - 65536.0 * std::cos(angle)) <= 0.5);
      CHECK(std::fabs(double(w.im) - 65536.0 * std::sin(angle)) <= 0.5);
    }
  }
}

// TRANSFORM AGAINST FLOAT64

TEST(fft_tone_error_is_set_by_the_output_format) {
  // The internal arithmetic must stay well below the 18-bit output format.
  // Whatever error the model adds to rounding the exact DFT to that format
  // must stay 79 dB below the signal.
  ctg::scene::SplitMix64 random(72);
  double worst = 1e9, worst_internal = 1e9, worst_excess = -1e9;
  for (int trial = 0; trial < 300; ++trial) {
    const double bins = 1024.0 * random.uniform();
    const auto x = tone(1024, bins, -6.0, random);
    const auto result = StreamingFft::transform(x, 10, hint_of(x));
    const double figure = sqnr_db(x, result.aligned, result.exponent);
    worst = std::min(worst, figure);
    worst_internal = std::min(worst_internal, internal_sqnr_db(x, result, 10));
    const double excess = std::pow(10.0, -figure / 10.0) - std::pow(10.0, -format_floor_db(x) / 10.0);
    worst_excess = std::max(worst_excess, 10.0 * std::log10(std::max(excess, 1e-30)));
  }
  std::printf("  300 tones at -6 dBFS: minimum %.2f dB, internal minimum %.2f dB, error beyond the format %.2f dB\n",
              worst, worst_internal, worst_excess);
  CHECK(worst_internal >= 80.0);
  CHECK(worst_excess <= -79.0);
}

TEST(fft_every_size_against_float) {
  ctg::scene::SplitMix64 random(5);
  for (unsigned log2_size = 4; log2_size <= 10; ++log2_size) {
    const unsigned points = 1u << log2_size;
    for (int trial = 0; trial < 20; ++trial) {
      const auto x = tone(points, points * random.uniform(), -3.0 - 30.0 * random.uniform(), random);
      const auto result = StreamingFft::transform(x, log2_size, hint_of(x));
      const double figure = sqnr_db(x, result.aligned, result.exponent);
      if (figure < 70.0) std::printf("  N = %u: %.2f dB\n", points, figure);
      CHECK(figure >= 70.0);
    }
  }
}

TEST(fft_noise_input) {
  ctg::scene::SplitMix64 random(17);
  for (double rms : {300.0, 2000.0, 7300.0}) {
    std::vector<Complex64> x(1024);
    for (auto& z : x) {
      z.re = std::clamp<int64_t>(std::llround(rms / std::sqrt(2.0) * random.gaussian()), -32768, 32767);
      z.im = std::clamp<int64_t>(std::llround(rms / std::sqrt(2.0) * random.gaussian()), -32768, 32767);
    }
    const auto result = StreamingFft::transform(x, 10, hint_of(x));
    CHECK(sqnr_db(x, result.aligned, result.exponent) >= 75.0);
  }
}

TEST(fft_zero_and_full_scale_blocks) {
  std::vector<Complex64> zero(256);
  auto result = StreamingFft::transform(zero, 8, 0);
  CHECK_EQ(result.exponent, StreamingFft::kMinExponent);
  for (const auto& y : result.aligned) CHECK(y.re == 0 && y.im == 0);

  // Constant -32768: X0 = -2^25 exactly, every other bin zero
  std::vector<Complex64> dc(1024, Complex64{-32768, -32768});
  result = StreamingFft::transform(dc, 10, 32767);
  CHECK(result.exponent >= -16 && result.exponent <= 9);
  CHECK_NEAR(std::ldexp(double(result.aligned[0].re), result.exponent), -33554432.0, 33554432.0 * 1e-4);
  for (unsigned k = 1; k < 1024; ++k) CHECK(std::abs(result.aligned[k].re) <= 2 && std::abs(result.aligned[k].im) <= 2);
}

TEST(fft_output_fits_18_bits_and_exponent_range) {
  ctg::scene::SplitMix64 random(99);
  for (int trial = 0; trial < 100; ++trial) {
    const unsigned log2_size = 4 + unsigned(random.next() % 7);
    const unsigned points = 1u << log2_size;
    std::vector<Complex64> x(points);
    const int bits = 1 + int(random.next() % 16);
    for (auto& z : x) {
      z.re = int64_t(random.next() % (uint64_t(1) << bits)) - (int64_t(1) << (bits - 1));
      z.im = int64_t(random.next() % (uint64_t(1) << bits)) - (int64_t(1) << (bits - 1));
    }
    const auto result = StreamingFft::transform(x, log2_size, hint_of(x));
    CHECK(result.exponent >= -16 && result.exponent <= 9);
    bool top_used = false;
    for (const auto& y : result.aligned) {
      CHECK(y.re >= -131072 && y.re <= 131071 && y.im >= -131072 && y.im <= 131071);
      const uint64_t m = uint64_t(StreamingFft::magnitude(y.re)) | uint64_t(StreamingFft::magnitude(y.im));
      top_used = top_used || StreamingFft::length(m) == 17;
    }
    // The largest bin fills the word unless the exponent sits at its floor
    CHECK(top_used || result.exponent == StreamingFft::kMinExponent);
  }
}

TEST(fft_hann_window_sqnr) {
  ctg::scene::SplitMix64 random(31);
  const auto table = hann_table(1024);
  double worst = 1e9;
  for (int trial = 0; trial < 100; ++trial) {
    const auto x = apply_window(tone(1024, 1024.0 * random.uniform(), -6.0, random), table);
    const auto result = StreamingFft::transform(x, 10, hint_of(x));
    worst = std::min(worst, sqnr_db(x, result.aligned, result.exponent));
  }
  std::printf("  minimum Hann SQNR over 100 tones at -6 dBFS: %.2f dB\n", worst);
  CHECK(worst >= 72.0);
}

TEST(fft_rejects_a_low_hint) {
  std::vector<Complex64> x(16);
  x[3] = {1000, 0};
  bool thrown = false;
  try {
    StreamingFft::transform(x, 4, 255);
  } catch (const std::exception&) {
    thrown = true;
  }
  CHECK(thrown);
}

// RANGE DATAPATH

TEST(range_selection_and_cube_scale) {
  Config config;
  config.log2_fft = 7;
  config.first_bin = 20;
  config.bin_count = 10;
  config.range_shift = 4;
  ctg::scene::SplitMix64 random(8);
  LaneBlock input(128);
  for (unsigned n = 0; n < 128; ++n)
    for (int lane = 0; lane < kLanes; ++lane) {
      const double angle = 2.0 * M_PI * 23.3 * n / 128.0 + lane;
      input.re(n, lane) = int32_t(std::lround(3000.0 * (lane + 1) * std::cos(angle) / 16.0));
      input.im(n, lane) = int32_t(std::lround(3000.0 * (lane + 1) * std::sin(angle) / 16.0));
    }
  const RangeOutput output = RangeFft::chirp(config, input);
  CHECK_EQ(output.bins.points, 10u);
  for (int lane = 0; lane < kLanes; ++lane) {
    const int e = output.exponent[lane];
    for (unsigned i = 0; i < 10; ++i) {
      // Cube sample is the aligned value times 2^(E - 4), rounded half up
      const double exact = std::ldexp(double(output.mantissa.re(20 + i, lane)), e - 4);
      const double expected = std::min(32767.0, std::max(-32768.0, std::floor(exact + 0.5)));
      CHECK_EQ(double(output.bins.re(i, lane)), expected);
    }
  }
}

TEST(range_window_entries_clamp_at_unity) {
  Config config;
  config.log2_fft = 7;
  config.bin_count = 128;
  config.window_en = true;
  for (auto& entry : config.range_window) entry = 65535;
  LaneBlock input(128);
  for (unsigned n = 0; n < 128; ++n) input.re(n, 2) = int32_t(n * 250) - 16000;
  const RangeOutput windowed = RangeFft::chirp(config, input);
  config.window_en = false;
  const RangeOutput plain = RangeFft::chirp(config, input);
  CHECK(windowed.mantissa.i == plain.mantissa.i);
  CHECK_EQ(windowed.exponent[2], plain.exponent[2]);
}

TEST(range_cube_saturates) {
  Config config;
  config.log2_fft = 7;
  config.bin_count = 2;
  config.range_shift = 0;
  LaneBlock input(128);
  for (unsigned n = 0; n < 128; ++n) input.re(n, 0) = 20000;
  const RangeOutput output = RangeFft::chirp(config, input);
  CHECK_EQ(output.bins.re(0, 0), 32767);
  CHECK_EQ(output.bins.re(1, 0), 0);
  config.range_shift = 15;  // 2,560,000 / 32768 = 78.1
  CHECK_EQ(RangeFft::chirp(config, input).bins.re(0, 0), 78);
}
