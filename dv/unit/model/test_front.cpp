#include <cmath>
#include <complex>

#include "../../model/adc_front.h"
#include "../../model/interference.h"
#include "check.h"

using namespace ctg::model;

namespace {

PinSource constant_pins(int16_t i, int16_t q) {
  return [=](int64_t) {
    PinSample pin;
    for (int lane = 0; lane < kLanes; ++lane) {
      pin.i[lane] = i;
      pin.q[lane] = q;
    }
    return pin;
  };
}

double tone_gain_db(double cycles_per_sample) {
  const unsigned length = 4096;
  std::vector<int32_t> re(length), im(length);
  for (unsigned n = 0; n < length; ++n) {
    re[n] = int32_t(std::lround(16000.0 * std::cos(2.0 * M_PI * cycles_per_sample * n)));
    im[n] = int32_t(std::lround(16000.0 * std::sin(2.0 * M_PI * cycles_per_sample * n)));
  }
  const auto out_re = AdcFrontEnd::halfband(re);
  const auto out_im = AdcFrontEnd::halfband(im);
  double power = 0.0;
  for (size_t m = 64; m < out_re.size(); ++m) power += double(out_re[m]) * out_re[m] + double(out_im[m]) * out_im[m];
  power /= double(out_re.size() - 64);
  return 10.0 * std::log10(power / (16000.0 * 16000.0));
}

}  // namespace

// ADC FRONT END

TEST(halfband_coefficients_are_symmetric_halfband) {
  int64_t sum = 0;
  for (int k = 0; k < 31; ++k) {
    CHECK_EQ(kHalfband[k], kHalfband[30 - k]);
    if (k % 2 == 1 && k != 15) CHECK_EQ(kHalfband[k], 0);
    sum += kHalfband[k];
  }
  CHECK_EQ(kHalfband[15], 65536);
  CHECK_EQ(sum, int64_t(130896));
}

TEST(halfband_impulse_response) {
  // Impulse at j = 1 reaches output m through h(2m)
  std::vector<int32_t> input(64, 0);
  input[1] = 1 << 14;
  const auto output = AdcFrontEnd::halfband(input);
  CHECK_EQ(output.size(), size_t(32));
  for (int m = 0; m < 16; ++m) {
    const int64_t expected = ((int64_t(kHalfband[2 * m]) << 14) + 65536) >> 17;
    CHECK_EQ(int64_t(output[m]), expected);
  }
  // Impulse at j = 0 reaches output 7 alone, through h15
  std::fill(input.begin(), input.end(), 0);
  input[0] = 1000;
  const auto centre = AdcFrontEnd::halfband(input);
  for (int m = 0; m < 32; ++m) CHECK_EQ(centre[m], m == 7 ? 500 : 0);
}

TEST(halfband_passband_and_stopband) {
  CHECK(std::fabs(tone_gain_db(0.05)) < 0.1);
  CHECK(std::fabs(tone_gain_db(0.18)) < 0.1);
  CHECK(tone_gain_db(0.32) < -50.0);
  CHECK(tone_gain_db(-0.4) < -50.0);
}

TEST(halfband_saturates) {
  std::vector<int32_t> input(64, 32767);
  for (size_t j = 0; j < input.size(); j += 2) input[j] = -32768;  // fs/2 square wave
  const auto output = AdcFrontEnd::halfband(input);
  for (int32_t v : output) CHECK(v >= -32768 && v <= 32767);
}

TEST(adc_scaling_and_programmed_offset) {
  Config config;
  config.log2_fft = 7;
  config.decim = 0;
  config.dc_mode = 1;
  config.dc_offset_i[3] = 100;
  config.dc_offset_q[3] = -32768;
  AdcFrontEnd adc;
  const LaneBlock block = adc.chirp(config, 0, constant_pins(-8192, 8191));
  CHECK_EQ(block.points, 128u);
  CHECK_EQ(block.re(5, 0), -32768);
  CHECK_EQ(block.im(5, 0), 32764);
  CHECK_EQ(block.re(5, 3), -32768);  // saturated
  CHECK_EQ(block.im(5, 3), 32767);   // 32764 + 32768 saturated
}

TEST(adc_dc_estimate_recurrence) {
  Config config;
  config.log2_fft = 7;
  config.decim = 0;
  config.dc_mode = 2;
  config.dc_shift = 3;
  AdcFrontEnd adc;
  const LaneBlock first = adc.chirp(config, 0, constant_pins(250, -1));
  // Independent recurrence on x = 1000
  int64_t a = 0;
  for (unsigned n = 0; n < 128; ++n) {
    const int64_t y = 1000 - (a >> 16);
    CHECK_EQ(int64_t(first.re(n, 0)), y);
    a += ((1000LL << 16) - a) >> 3;
  }
  CHECK_EQ(adc.accumulator_i(0), a);
  // The estimate carries into the next chirp
  const LaneBlock second = adc.chirp(config, 5000, constant_pins(250, -1));
  CHECK_EQ(int64_t(second.re(0, 0)), 1000 - (a >> 16));
  CHECK(std::abs(second.re(127, 0)) <= 1);
  CHECK(std::abs(second.im(127, 0)) <= 1);
}

TEST(adc_decimation_lengths) {
  Config config;
  config.log2_fft = 7;
  AdcFrontEnd adc;
  int64_t last_cycle = -1;
  PinSource counting = [&](int64_t cycle) {
    last_cycle = cycle;
    return PinSample();
  };
  for (unsigned decim = 0; decim <= 2; ++decim) {
    config.decim = decim;
    const LaneBlock block = adc.chirp(config, 100, counting);
    CHECK_EQ(block.points, 128u);
    CHECK_EQ(last_cycle, int64_t(100 + 128 * (1 << decim) - 1));
  }
}

TEST(adc_decimate_by_four_is_two_stages) {
  Config config;
  config.log2_fft = 7;
  config.decim = 2;
  AdcFrontEnd adc;
  PinSource ramp = [](int64_t cycle) {
    PinSample pin;
    for (int lane = 0; lane < kLanes; ++lane) {
      pin.i[lane] = int16_t((cycle * 37 + lane * 11) % 8000 - 4000);
      pin.q[lane] = int16_t((cycle * 53) % 6000 - 3000);
    }
    return pin;
  };
  const LaneBlock block = adc.chirp(config, 7, ramp);
  std::vector<int32_t> lane_i(512);
  for (int n = 0; n < 512; ++n) lane_i[n] = 4 * ramp(7 + n).i[2];
  const auto twice = AdcFrontEnd::halfband(AdcFrontEnd::halfband(lane_i));
  for (int n = 0; n < 128; ++n) CHECK_EQ(block.re(n, 2), twice[n]);
}

TEST(adc_dc_mode_three_acts_as_off_and_estimate_holds) {
  Config config;
  config.log2_fft = 7;
  config.decim = 0;
  config.dc_mode = 2;
  config.dc_shift = 2;
  config.dc_offset_i[0] = 40;
  AdcFrontEnd adc;
  adc.chirp(config, 0, constant_pins(250, 10));
  const int64_t held_i = adc.accumulator_i(0);
  const int64_t held_q = adc.accumulator_q(0);
  CHECK(held_i != 0);

  // Modes 3, 0 and 1 leave the estimate where mode 2 left it
  for (unsigned mode : {3u, 0u, 1u}) {
    config.dc_mode = mode;
    const LaneBlock block = adc.chirp(config, 1000, constant_pins(-300, 77));
    CHECK_EQ(block.re(9, 0), mode == 1 ? -1240 : -1200);
    CHECK_EQ(block.im(9, 0), 308);
    CHECK_EQ(adc.accumulator_i(0), held_i);
    CHECK_EQ(adc.accumulator_q(0), held_q);
  }

  // Mode 2 again starts from the held estimate
  config.dc_mode = 2;
  const LaneBlock again = adc.chirp(config, 2000, constant_pins(250, 10));
  CHECK_EQ(int64_t(again.re(0, 0)), 1000 - (held_i >> 16));
}

TEST(halfband_odd_input_is_completed_by_one_zero) {
  std::vector<int32_t> odd(41);
  for (size_t j = 0; j < odd.size(); ++j) odd[j] = int32_t((j * 7919) % 20001) - 10000;
  std::vector<int32_t> padded = odd;
  padded.push_back(0);
  const auto output = AdcFrontEnd::halfband(odd);
  CHECK_EQ(output.size(), size_t(21));
  CHECK(output == AdcFrontEnd::halfband(padded));
}

TEST(adc_window_cut_short_gives_ceil_beats) {
  Config config;
  config.log2_fft = 9;
  config.dc_mode = 2;
  config.dc_shift = 5;
  PinSource ramp = [](int64_t cycle) {
    PinSample pin;
    for (int lane = 0; lane < kLanes; ++lane) {
      pin.i[lane] = int16_t((cycle * 41 + lane * 13) % 7000 - 3500);
      pin.q[lane] = int16_t((cycle * 29) % 5000 - 2500);
    }
    return pin;
  };
  const unsigned lengths[] = {1, 2, 5, 7, 203, 256, 511};
  for (unsigned decim = 0; decim <= 2; ++decim) {
    config.decim = decim;
    const unsigned d = 1u << decim;
    for (unsigned length : lengths) {
      AdcFrontEnd full_adc, cut_adc;
      const LaneBlock full = full_adc.chirp(config, 30, ramp);
      const LaneBlock cut = cut_adc.window(config, 30, length, ramp);
      CHECK_EQ(cut.points, (length + d - 1) / d);

      // Beats whose filter taps lie inside the cut agree with the full window
      for (unsigned m = 0; m < cut.points && (m + 1) * d <= length; ++m) {
        CHECK_EQ(cut.re(m, 4), full.re(m, 4));
        CHECK_EQ(cut.im(m, 4), full.im(m, 4));
      }

      // The last beat against stages run on explicitly zero-padded inputs
      Config undecimated = config;
      undecimated.decim = 0;
      AdcFrontEnd reference;
      const LaneBlock plain = reference.window(undecimated, 30, length, ramp);
      std::vector<int32_t> lane_i;
      for (unsigned n = 0; n < length; ++n) lane_i.push_back(plain.re(n, 4));
      for (unsigned stage = 1; stage < d; stage *= 2) {
        if (lane_i.size() % 2 != 0) lane_i.push_back(0);
        lane_i = AdcFrontEnd::halfband(lane_i);
      }
      CHECK_EQ(lane_i.size(), size_t(cut.points));
      CHECK_EQ(cut.re(cut.points - 1, 4), lane_i.back());

      // The DC estimate took exactly the cycles of the cut window
      CHECK_EQ(cut_adc.accumulator_i(4), reference.accumulator_i(4));
    }
  }
}

// INTERFERENCE MITIGATION

TEST(ifm_disabled_passes_through) {
  Config config;
  InterferenceMitigator ifm;
  LaneBlock block(64);
  block.re(10, 3) = 30000;
  const LaneBlock copy = block;
  CHECK(!ifm.chirp(config, block));
  CHECK(block.i == copy.i);
  CHECK_EQ(ifm.average(3), 0);
  CHECK_EQ(ifm.hits(3), 0);
}

TEST(ifm_blanking_weights_around_a_hit) {
  Config config;
  config.ifm_enable = true;
  config.ifm_guard = 2;
  config.ifm_taper_len = 3;
  config.ifm_min = 256;
  config.taper[0] = 8192;
  config.taper[1] = 16384;
  config.taper[2] = 24576;
  InterferenceMitigator ifm;
  LaneBlock block(64);
  for (unsigned n = 0; n < 64; ++n) {
    block.re(n, 5) = 200;
    block.im(n, 5) = -40;
  }
  block.re(30, 5) = 5000;
  CHECK(ifm.chirp(config, block));
  CHECK_EQ(ifm.hits(5), 1);
  CHECK_EQ(ifm.hits(4), 0);
  for (unsigned n = 0; n < 64; ++n) {
    const unsigned delta = n > 30 ? n - 30 : 30 - n;
    int32_t expected = 200;
    if (delta <= 2) expected = 0;
    else if (delta == 3) expected = 50;
    else if (delta == 4) expected = 100;
    else if (delta == 5) expected = 150;
    CHECK_EQ(block.re(n, 5), expected);
  }
  CHECK_EQ(block.im(27, 5), -10);
}

TEST(ifm_running_average_and_threshold) {
  Config config;
  config.ifm_enable = true;
  config.ifm_avg_shift = 2;
  config.ifm_factor = 0x30;  // 3.0
  config.ifm_min = 100;
  InterferenceMitigator ifm;
  LaneBlock block(16);
  const int32_t envelope[16] = {80, 80, 80, 80, 90, 300, 95, 100, 100, 100, 100, 100, 100, 100, 400, 100};
  for (unsigned n = 0; n < 16; ++n) block.re(n, 0) = envelope[n];
  // Independent walk of the rule
  int64_t a = 0;
  unsigned hits = 0;
  for (unsigned n = 0; n < 16; ++n) {
    const int64_t threshold = std::max<int64_t>(100, (a * 0x30) >> 4);
    const bool hit = envelope[n] > threshold;
    if (hit) ++hits;
    const int64_t difference = envelope[n] - a;
    const unsigned shift = hit ? 6 : 2;
    a += difference >= 0 ? difference >> shift : -((-difference + (int64_t(1) << shift) - 1) >> shift);
  }
  ifm.chirp(config, block);
  CHECK_EQ(ifm.hits(0), hits);
  CHECK_EQ(int64_t(ifm.average(0)), a);
  CHECK(hits >= 2);
}

TEST(ifm_counts_saturate_and_frame_restart) {
  // With IFM_MIN at 0 the threshold and the average both stay at 0, so every
  // non-zero sample is a hit
  Config config;
  config.ifm_enable = true;
  config.ifm_min = 0;
  InterferenceMitigator ifm;
  LaneBlock block(1024);
  for (unsigned n = 0; n < 1024; ++n) block.re(n, 1) = 1;
  for (int chirp = 0; chirp < 70; ++chirp) {
    LaneBlock copy = block;
    ifm.chirp(config, copy);
  }
  CHECK_EQ(ifm.hits(1), 65535);
  ifm.start_frame();
  CHECK_EQ(ifm.hits(1), 0);
}

TEST(ifm_hit_moves_the_average_sixteen_times_slower) {
  Config config;
  config.ifm_enable = true;
  config.ifm_avg_shift = 3;
  config.ifm_factor = 0x20;  // 2.0
  config.ifm_min = 100;
  InterferenceMitigator ifm;
  LaneBlock block(3);
  block.re(0, 2) = 800;    // hit against 100, a = 0 + (800 - 0) >> 7 = 6
  block.re(1, 2) = -9000;  // hit against max(100, 12), a = 6 + (9000 - 6) >> 7 = 76
  block.im(2, 2) = 50;     // no hit against max(100, 152), a = 76 + floor((50 - 76) / 8) = 72
  ifm.chirp(config, block);
  CHECK_EQ(ifm.hits(2), 2);
  CHECK_EQ(ifm.average(2), 72);
}

TEST(ifm_strong_steady_lane_is_passed_once_its_average_rises) {
  // The lane sits far above IFM_MIN from the start. Its first samples are
  // hits, the average climbs slowly on them, and once 4 a passes the
  // envelope the lane goes through unchanged in every later chirp.
  Config config;
  config.ifm_enable = true;
  config.ifm_guard = 2;
  config.ifm_taper_len = 4;
  InterferenceMitigator ifm;
  auto tone = [](unsigned n, bool quadrature) {
    return int32_t(std::lround(3000.0 * (quadrature ? std::sin(0.3 * n) : std::cos(0.3 * n))));
  };
  auto floor_shift = [](int64_t value, unsigned shift) {
    return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
  };

  // Independent walk of the rule, chirp by chirp
  int64_t a = 0;
  unsigned hits = 0;
  int clean_from = -1;
  for (int chirp = 0; chirp < 6; ++chirp) {
    bool chirp_hit = false;
    for (unsigned n = 0; n < 256; ++n) {
      const int64_t envelope = std::abs(tone(n, false)) + std::abs(tone(n, true));
      const int64_t threshold = std::max<int64_t>(256, (a * 0x40) >> 4);
      const bool hit = envelope > threshold;
      if (hit) {
        ++hits;
        chirp_hit = true;
      }
      a += floor_shift(envelope - a, hit ? 10 : 6);
    }

    LaneBlock block(256);
    for (unsigned n = 0; n < 256; ++n) {
      block.re(n, 0) = tone(n, false);
      block.im(n, 0) = tone(n, true);
    }
    CHECK_EQ(ifm.chirp(config, block), chirp_hit);
    CHECK_EQ(ifm.average(0), a);
    if (!chirp_hit) {
      if (clean_from < 0) clean_from = chirp;
      for (unsigned n = 0; n < 256; ++n) {
        CHECK_EQ(block.re(n, 0), tone(n, false));
        CHECK_EQ(block.im(n, 0), tone(n, true));
      }
    }
  }
  CHECK(clean_from >= 1 && clean_from <= 3);
  CHECK_EQ(ifm.hits(0), hits);
}

TEST(ifm_taper_reads_zero_after_reset) {
  const Config config;
  for (int k = 0; k < kTaperEntries; ++k) CHECK_EQ(config.taper[k], 0);
}
