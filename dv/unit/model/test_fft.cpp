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

TEST(fft_tone_sqnr_with_per_bin_exponents) {
  // X_k 2^e_k must meet the 72 dB target on every tone and keep the 80 dB
  // margin of the internal arithmetic. Alignment to one E would lose up to
  // 8 dB on the same tones, which is why the output keeps e_k.
  ctg::scene::SplitMix64 random(72);
  double worst = 1e9, worst_aligned = 1e9;
  for (int trial = 0; trial < 300; ++trial) {
    const double bins = 1024.0 * random.uniform();
    const auto x = tone(1024, bins, -6.0, random);
    const auto result = StreamingFft::transform(x, 10, hint_of(x));
    worst = std::min(worst, sqnr_db(x, result));
    worst_aligned = std::min(worst_aligned, aligned_sqnr_db(x, result));
  }
  std::printf("  300 tones at -6 dBFS: minimum %.2f dB, aligned to E %.2f dB\n", worst, worst_aligned);
  CHECK(worst >= 80.0);
}

TEST(fft_bins_follow_the_raw_order) {
  ctg::scene::SplitMix64 random(3);
  const auto x = tone(256, 37.4, -12.0, random);
  const auto result = StreamingFft::transform(x, 8, hint_of(x));
  for (unsigned r = 0; r < 256; ++r) {
    const unsigned k = StreamingFft::reverse(r, 8);
    CHECK_EQ(result.bins[k].re, result.raw[r].re);
    CHECK_EQ(result.bins[k].im, result.raw[r].im);
    CHECK_EQ(result.bin_exponent[k], result.raw_exponent[r]);
  }
  for (unsigned k = 0; k < 128; ++k) CHECK_EQ(result.bin_exponent[k], result.bin_exponent[k + 128]);
}

TEST(fft_every_size_against_float) {
  ctg::scene::SplitMix64 random(5);
  for (unsigned log2_size = 4; log2_size <= 10; ++log2_size) {
    const unsigned points = 1u << log2_size;
    for (int trial = 0; trial < 20; ++trial) {
      const auto x = tone(points, points * random.uniform(), -3.0 - 30.0 * random.uniform(), random);
      const auto result = StreamingFft::transform(x, log2_size, hint_of(x));
      const double figure = sqnr_db(x, result);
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
    CHECK(sqnr_db(x, result) >= 75.0);
  }
}

TEST(fft_zero_and_full_scale_blocks) {
  std::vector<Complex64> zero(256);
  auto result = StreamingFft::transform(zero, 8, 0);
  CHECK_EQ(result.exponent, StreamingFft::kMinExponent);
  for (const auto& y : result.bins) CHECK(y.re == 0 && y.im == 0);

  // Constant -32768: X0 = -2^25 exactly, every other bin zero
  std::vector<Complex64> dc(1024, Complex64{-32768, -32768});
  result = StreamingFft::transform(dc, 10, 32767);
  CHECK_NEAR(std::ldexp(double(result.bins[0].re), result.bin_exponent[0]), -33554432.0, 33554432.0 * 1e-4);
  for (unsigned k = 1; k < 1024; ++k) {
    const double scale = std::ldexp(1.0, result.bin_exponent[k]);
    CHECK(std::fabs(result.bins[k].re * scale) <= 1024.0 && std::fabs(result.bins[k].im * scale) <= 1024.0);
  }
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
    int largest = StreamingFft::kMinExponent;
    for (unsigned k = 0; k < points; ++k) {
      const auto& y = result.bins[k];
      const int e = result.bin_exponent[k];
      CHECK(y.re >= -131072 && y.re <= 131071 && y.im >= -131072 && y.im <= 131071);
      CHECK(e >= StreamingFft::kMinExponent && e <= 31);  // 6-bit signed out_exponent
      const unsigned length = StreamingFft::length(uint64_t(StreamingFft::magnitude(y.re)) |
                                                   uint64_t(StreamingFft::magnitude(y.im)));
      largest = std::max(largest, e + int(length) - 17);
    }
    // Block exponent as the core still reports it
    CHECK_EQ(result.exponent, largest);
  }
}

TEST(fft_hann_window_sqnr) {
  ctg::scene::SplitMix64 random(31);
  const auto table = hann_table(1024);
  double worst = 1e9;
  for (int trial = 0; trial < 100; ++trial) {
    const auto x = apply_window(tone(1024, 1024.0 * random.uniform(), -6.0, random), table);
    const auto result = StreamingFft::transform(x, 10, hint_of(x));
    worst = std::min(worst, sqnr_db(x, result));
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
    for (unsigned i = 0; i < 10; ++i) {
      // X_k 2^(e_k - 4), rounded half up once
      const int e = output.exponent_at(20 + i, lane);
      const double exact = std::ldexp(double(output.mantissa.re(20 + i, lane)), e - 4);
      const double expected = std::min(32767.0, std::max(-32768.0, std::floor(exact + 0.5)));
      CHECK_EQ(double(output.bins.re(i, lane)), expected);
    }
  }
}

TEST(cube_conversion_rounds_once) {
  CHECK_EQ(cube_sample(3, -2, 0), 1);          // 0.75 rounds up
  CHECK_EQ(cube_sample(-3, -2, 0), -1);        // -0.75
  CHECK_EQ(cube_sample(-2, -2, 0), 0);         // -0.5 rounds half up
  CHECK_EQ(cube_sample(6, -2, 0), 2);          // 1.5
  CHECK_EQ(cube_sample(5, 3, 1), 20);          // d = 2, exact
  CHECK_EQ(cube_sample(131071, -16, 15), 0);   // d = -31
  CHECK_EQ(cube_sample(131071, 2, 3), 32767);  // 65535.5 rounds to 65536, saturates
  CHECK_EQ(cube_sample(-131072, 15, 0), -32768);
  CHECK_EQ(cube_sample(0, 31, 0), 0);
  CHECK_EQ(cube_sample(1, 14, 0), 16384);
  CHECK_EQ(cube_sample(1, 15, 0), 32767);
  CHECK_EQ(cube_sample(-1, 15, 0), -32768);
  CHECK_EQ(cube_sample(-131072, -17, 0), -1);  // -1.0 exactly
  CHECK_EQ(cube_sample(-131071, -18, 0), 0);   // -0.499996 rounds to 0
  CHECK_EQ(cube_sample(131067, -3, 0), 16383);  // 16383.375

  // One rounding against two: 131071 at e = -18 is 0.499996, which rounds
  // to 0. Aligned first to E = -17 it would become 65536, exactly 0.5, and
  // then round to 1.
  CHECK_EQ(cube_sample(131071, -18, 0), 0);
  CHECK_EQ(cube_sample(StreamingFft::rnd(131071, 1), -17, 0), 1);
}

TEST(range_cube_uses_each_bins_exponent) {
  // A strong tone and a weak one: their bins end in sub-blocks of different
  // exponents, and every cube sample must follow its own bin's exponent
  Config config;
  config.log2_fft = 8;
  config.first_bin = 0;
  config.bin_count = 256;
  config.range_shift = 7;
  LaneBlock input(256);
  for (unsigned n = 0; n < 256; ++n) {
    const double strong = 2.0 * M_PI * 40.0 * n / 256.0, weak = 2.0 * M_PI * 170.3 * n / 256.0;
    input.re(n, 5) = int32_t(std::lround(12000.0 * std::cos(strong) + 30.0 * std::cos(weak)));
    input.im(n, 5) = int32_t(std::lround(12000.0 * std::sin(strong) + 30.0 * std::sin(weak)));
  }
  const RangeOutput output = RangeFft::chirp(config, input);
  int lowest = 99, highest = -99;
  for (unsigned k = 0; k < 256; ++k) {
    const int e = output.exponent_at(k, 5);
    lowest = std::min(lowest, e);
    highest = std::max(highest, e);
    const int64_t re = output.mantissa.re(k, 5), im = output.mantissa.im(k, 5);
    const int d = e - 7;
    const int64_t expected_re = d >= 0 ? re << d : StreamingFft::rnd(re, unsigned(-d));
    const int64_t expected_im = d >= 0 ? im << d : StreamingFft::rnd(im, unsigned(-d));
    CHECK_EQ(output.bins.re(k, 5), int32_t(StreamingFft::sat(expected_re, 16)));
    CHECK_EQ(output.bins.im(k, 5), int32_t(StreamingFft::sat(expected_im, 16)));
  }
  CHECK(highest > lowest);
  CHECK(std::abs(output.bins.re(40, 5) - 24000) <= 2 && std::abs(output.bins.im(40, 5)) <= 2);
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
  CHECK(windowed.exponent == plain.exponent);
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
