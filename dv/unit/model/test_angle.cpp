#include <unistd.h>

#include <cmath>
#include <complex>
#include <cstdio>

#include "../../model/backend.h"
#include "check.h"

using namespace ctg::model;

namespace {

// One slot, Nc = 16, two rows, unity calibration and no phase step
BackendConfig angle_config(unsigned slots = 1) {
  BackendConfig config;
  config.num_slots = slots;
  config.log2_chirps = 4;
  config.bin_count = 2;
  config.range_mode = kCfarOff;
  config.doppler_mode = kCfarOff;
  config.aoa_enable = true;
  config.beam_shift = 0;
  config.az_count = 4;
  config.el_count = 2;
  config.calibration.fill(complex_word(16384, 0));
  return config;
}

// Doppler cube whose record (0, t, bin) holds mantissas m_v = (v + 1, -v)
// for row 0 with exponent 0, everything else zero
Cube ramp_cube(const BackendConfig& config, unsigned bin) {
  Cube cube(config);
  for (unsigned t = 0; t < config.num_slots; ++t) {
    Record& record = cube.at(0, t, bin);
    for (unsigned r = 0; r < 16; ++r) {
      const unsigned v = 16 * t + r;
      record.bytes[2 * r] = uint8_t(int8_t(v % 100 + 1));
      record.bytes[2 * r + 1] = uint8_t(int8_t(-int(v % 100)));
    }
  }
  return cube;
}

void set_vector(BackendConfig& config, unsigned vector, unsigned channel, int i, int q) {
  config.steering[size_t(vector) * kVirtualChannels + channel] = complex_word(i, q);
}

}  // namespace

TEST(angle_register_fields_and_rules) {
  Config config;
  CHECK_EQ(config.read_register(0x340), 0x00001700u);
  CHECK_EQ(config.read_register(0x344), 0x00080020u);
  config.write_register(0x340, 0xffffffffu);
  CHECK(config.aoa_enable);
  CHECK_EQ(config.beam_shift, 31u);
  config.write_register(0x344, 0xffffffffu);
  CHECK_EQ(config.az_count, 1023u);
  CHECK_EQ(config.el_count, 1023u);
  CHECK_EQ(config.read_register(0x344), 0x03ff03ffu);

  BackendConfig backend = angle_config();
  CHECK(backend.check().empty());
  backend.az_count = 512;
  backend.el_count = 1;
  CHECK(backend.check().empty());
  backend.el_count = 2;
  CHECK(!backend.check().empty());
  backend.az_count = 0;
  CHECK(!backend.check().empty());
  backend.aoa_enable = false;
  CHECK(backend.check().empty());
}

TEST(angle_twiddle_four_quadrants) {
  const auto& t = StreamingFft::table();
  for (unsigned q = 0; q < 768; ++q) {
    const Complex64 a = Angle::twiddle(q);
    const Complex64 b = StreamingFft::twiddle(q, 1024);
    CHECK_EQ(a.re, b.re);
    CHECK_EQ(a.im, b.im);
  }
  CHECK_EQ(Angle::twiddle(768).re, 0);
  CHECK_EQ(Angle::twiddle(768).im, 65536);
  CHECK_EQ(Angle::twiddle(1023).re, t[1]);
  CHECK_EQ(Angle::twiddle(1023).im, t[255]);
  double worst = 0.0;
  for (unsigned q = 0; q < 1024; ++q) {
    const Complex64 w = Angle::twiddle(q);
    const std::complex<double> exact = std::polar(65536.0, -2.0 * M_PI * q / 1024.0);
    worst = std::max({worst, std::fabs(double(w.re) - exact.real()), std::fabs(double(w.im) - exact.imag())});
  }
  CHECK(worst <= 0.5);
}

TEST(angle_signed_bin_and_phase_wrap) {
  CHECK_EQ(Angle::signed_bin(0, 16), 0);
  CHECK_EQ(Angle::signed_bin(7, 16), 7);
  CHECK_EQ(Angle::signed_bin(8, 16), -8);
  CHECK_EQ(Angle::signed_bin(15, 16), -1);
  CHECK_EQ(Angle::signed_bin(255, 256), -1);

  // STEP_t = round(65536 t / (Nc S)) at Nc = 16, S = 4, t = 1
  CHECK_EQ(Angle::phase(1, 1024), 16u);
  CHECK_EQ(Angle::phase(-1, 1024), 1008u);
  CHECK_EQ(Angle::phase(-8, 1024), 896u);
  CHECK_EQ(Angle::phase(7, 65535), 1023u);   // -7 mod 2^16 = 65529, >> 6
  CHECK_EQ(Angle::phase(-128, 65535), 2u);   // 128 mod 2^16, >> 6
  CHECK_EQ(Angle::phase(3, 63), 2u);         // 189 >> 6, truncation
}

TEST(angle_calibration_rounding_and_saturation) {
  const uint32_t unity = complex_word(16384, 0);
  const uint32_t quarter_turn = complex_word(0, 16384);
  Complex64 c = Angle::calibrate({100, -50}, unity);
  CHECK_EQ(c.re, 100);
  CHECK_EQ(c.im, -50);
  c = Angle::calibrate({100, -50}, quarter_turn);
  CHECK_EQ(c.re, 50);
  CHECK_EQ(c.im, 100);

  // Half an LSB rounds up, towards plus infinity
  c = Angle::calibrate({1, -1}, complex_word(8192, 0));
  CHECK_EQ(c.re, 1);
  CHECK_EQ(c.im, 0);
  c = Angle::calibrate({3, 0}, complex_word(-8192, 0));
  CHECK_EQ(c.re, -1);

  // Largest decoded sample times the largest gain saturates
  c = Angle::calibrate({32512, 32512}, complex_word(32767, 0));
  CHECK_EQ(c.re, 32767);
  CHECK_EQ(c.im, 32767);
  c = Angle::calibrate({-32768, -32768}, complex_word(32767, 32767));
  CHECK_EQ(c.re, 0);
  CHECK_EQ(c.im, -32768);
}

TEST(angle_phase_correction_products) {
  Complex64 z = Angle::correct({1000, 0}, 0);
  CHECK_EQ(z.re, 1000);
  CHECK_EQ(z.im, 0);
  z = Angle::correct({1000, 0}, 256);   // times -j
  CHECK_EQ(z.re, 0);
  CHECK_EQ(z.im, -1000);
  z = Angle::correct({1000, 0}, 768);   // times +j
  CHECK_EQ(z.re, 0);
  CHECK_EQ(z.im, 1000);
  z = Angle::correct({-32768, -32768}, 128);
  CHECK_EQ(z.re, -32768);               // -32768 sqrt 2 saturates
  CHECK_EQ(z.im, 0);
  z = Angle::correct({-32768, -32768}, 384);
  CHECK_EQ(z.re, 0);
  CHECK_EQ(z.im, 32767);
}

TEST(angle_samples_decode_exponents) {
  BackendConfig config = angle_config(2);
  config.bin_count = 4;
  Cube cube(config);
  Record& record = cube.at(1, 1, 5);
  record.exponents = 0xa3;
  record.bytes[2 * 4] = uint8_t(int8_t(-3));     // row 2, lane 4
  record.bytes[32 + 2 * 7 + 1] = uint8_t(int8_t(5));  // row 3, lane 7
  const std::vector<Complex64> even = Angle::samples(config, cube, 2, 5);
  const std::vector<Complex64> odd = Angle::samples(config, cube, 3, 5);
  CHECK_EQ(even.size(), size_t(32));
  CHECK_EQ(even[16 + 4].re, -24);
  CHECK_EQ(odd[16 + 7].im, 5 * 256);  // exponent 10 taken as 8
  CHECK_EQ(odd[7].im, 0);
}

TEST(angle_beam_sum_shift_and_power) {
  BackendConfig config = angle_config(2);
  config.beam_shift = 3;
  const Cube cube = ramp_cube(config, 2);
  // Vector 1 picks channel 20 with weight 1 and channel 3 with weight -j
  set_vector(config, 1, 20, 32767, 0);
  set_vector(config, 1, 3, 0, -32768);
  const AngleTrace trace = Angle::estimate(config, cube, 0, 2);
  const int64_t x20re = 21, x20im = -20, x3re = 4, x3im = -3;
  const int64_t re = 32767 * x20re + 32768 * x3im;
  const int64_t im = 32767 * x20im - 32768 * x3re;
  CHECK_EQ(trace.sums[1].re, re);
  CHECK_EQ(trace.sums[1].im, im);
  CHECK_EQ(trace.beams[1].re, StreamingFft::sat(StreamingFft::rnd(re, 3), 16));
  CHECK_EQ(trace.beams[1].im, StreamingFft::sat(StreamingFft::rnd(im, 3), 16));
  CHECK_EQ(trace.powers[1], uint32_t(trace.beams[1].re * trace.beams[1].re + trace.beams[1].im * trace.beams[1].im));
  CHECK_EQ(trace.powers[0], 0u);
  CHECK_EQ(trace.peak, 1u);
  CHECK_EQ(trace.azimuth, 1u);
  CHECK_EQ(trace.elevation, 0u);

  // Channels of slots past S are never summed
  set_vector(config, 2, 40, 32767, 0);
  CHECK_EQ(Angle::estimate(config, cube, 0, 2).powers[2], 0u);
}

TEST(angle_beam_saturates_at_full_power) {
  BackendConfig config = angle_config(1);
  Cube cube(config);
  for (unsigned r = 0; r < 16; ++r) {
    cube.at(0, 0, 0).bytes[2 * r] = uint8_t(int8_t(-128));
    cube.at(0, 0, 0).bytes[2 * r + 1] = uint8_t(int8_t(-128));
  }
  cube.at(0, 0, 0).exponents = 0x08;
  for (unsigned v = 0; v < 16; ++v) set_vector(config, 5, v, 32767, 0);
  const AngleTrace trace = Angle::estimate(config, cube, 0, 0);
  CHECK_EQ(trace.beams[5].re, -32768);
  CHECK_EQ(trace.beams[5].im, -32768);
  CHECK_EQ(trace.peak_power, 1u << 31);
  CHECK_EQ(trace.neighbours[kAzimuthBelow], 0u);
  CHECK_EQ(trace.neighbours[kElevationAbove], 0u);
  CHECK_EQ(trace.azimuth, 1u);
  CHECK_EQ(trace.elevation, 1u);
}

TEST(angle_peak_ties_and_neighbours_at_edges) {
  BackendConfig config = angle_config(1);
  config.az_count = 3;
  config.el_count = 3;
  const Cube cube = ramp_cube(config, 0);

  // Powers grow with a, then vectors 4 and 7 tie at the top
  for (unsigned a = 0; a < 9; ++a) set_vector(config, a, 0, int(1000 * (a + 1)), 0);
  set_vector(config, 4, 0, 20000, 0);
  set_vector(config, 7, 0, 20000, 0);
  AngleTrace trace = Angle::estimate(config, cube, 0, 0);
  CHECK_EQ(trace.peak, 4u);
  CHECK_EQ(trace.azimuth, 1u);
  CHECK_EQ(trace.elevation, 1u);
  CHECK_EQ(trace.neighbours[kAzimuthBelow], trace.powers[3] >> 8);
  CHECK_EQ(trace.neighbours[kAzimuthAbove], trace.powers[5] >> 8);
  CHECK_EQ(trace.neighbours[kElevationBelow], trace.powers[1] >> 8);
  CHECK_EQ(trace.neighbours[kElevationAbove], trace.powers[7] >> 8);

  // Corner peaks: the neighbours outside the grid read 0
  set_vector(config, 0, 0, 30000, 0);
  trace = Angle::estimate(config, cube, 0, 0);
  CHECK_EQ(trace.peak, 0u);
  CHECK_EQ(trace.neighbours[kAzimuthBelow], 0u);
  CHECK_EQ(trace.neighbours[kElevationBelow], 0u);
  CHECK_EQ(trace.neighbours[kAzimuthAbove], trace.powers[1] >> 8);
  CHECK_EQ(trace.neighbours[kElevationAbove], trace.powers[3] >> 8);
  set_vector(config, 0, 0, 0, 0);
  set_vector(config, 8, 0, 30000, 0);
  trace = Angle::estimate(config, cube, 0, 0);
  CHECK_EQ(trace.peak, 8u);
  CHECK_EQ(trace.neighbours[kAzimuthAbove], 0u);
  CHECK_EQ(trace.neighbours[kElevationAbove], 0u);
  CHECK_EQ(trace.neighbours[kAzimuthBelow], trace.powers[7] >> 8);
  CHECK_EQ(trace.neighbours[kElevationBelow], trace.powers[5] >> 8);

  // One row of azimuths: both elevation neighbours are off the grid
  config.az_count = 9;
  config.el_count = 1;
  trace = Angle::estimate(config, cube, 0, 0);
  CHECK_EQ(trace.azimuth, 8u);
  CHECK_EQ(trace.neighbours[kElevationBelow], 0u);
  CHECK_EQ(trace.neighbours[kElevationAbove], 0u);
  CHECK_EQ(trace.neighbours[kAzimuthBelow], trace.powers[7] >> 8);

  // All zero: vector 0 wins the tie
  for (auto& word : config.steering) word = 0;
  trace = Angle::estimate(config, cube, 0, 0);
  CHECK_EQ(trace.peak, 0u);
  CHECK_EQ(trace.peak_power, 0u);
}

TEST(angle_tdm_correction_removes_slot_phase) {
  // A tone at Doppler bin ds gains ds t / (Nc S) turns at slot t. With the
  // programmed steps the corrected channels all share the phase of slot 0.
  BackendConfig config = angle_config(4);
  config.log2_chirps = 5;
  const unsigned nc = config.chirps();
  for (unsigned t = 0; t < config.num_slots; ++t)
    config.tdm_step[t] = uint16_t(std::lround(65536.0 * t / (nc * config.num_slots)));
  for (unsigned bin : {3u, 29u}) {
    const int ds = Angle::signed_bin(bin, nc);
    Cube cube(config);
    for (unsigned t = 0; t < config.num_slots; ++t) {
      const double turns = double(ds) * t / (nc * config.num_slots);
      for (unsigned r = 0; r < 16; ++r) {
        cube.at(0, t, bin).bytes[2 * r] = uint8_t(int8_t(std::lround(100 * std::cos(2 * M_PI * turns))));
        cube.at(0, t, bin).bytes[2 * r + 1] = uint8_t(int8_t(std::lround(100 * std::sin(2 * M_PI * turns))));
      }
    }
    const AngleTrace trace = Angle::estimate(config, cube, 0, bin);
    for (unsigned v = 0; v < 16 * config.num_slots; ++v) {
      CHECK_NEAR(double(trace.corrected[v].re), 100.0, 1.5);
      CHECK_NEAR(double(trace.corrected[v].im), 0.0, 1.5);
    }
  }
}

TEST(angle_fields_in_the_record_and_off_when_disabled) {
  Detection detection;
  detection.range_bin = 0x123;
  detection.azimuth = 0x1ff;
  detection.elevation = 0x203;
  detection.beam_power = 0x80000000u;
  detection.neighbours = {0x7fffff, 0x010203, 0x000001, 0x800000};
  const auto bytes = detection.bytes();
  const uint8_t expected[20] = {0xff, 0x01, 0x03, 0x02, 0x00, 0x00, 0x00, 0x80, 0xff, 0xff,
                                0x7f, 0x03, 0x02, 0x01, 0x01, 0x00, 0x00, 0x00, 0x00, 0x80};
  for (unsigned n = 0; n < 20; ++n) CHECK_EQ(bytes[12 + n], expected[n]);

  BackendConfig config = angle_config(1);
  set_vector(config, 3, 0, 32767, 0);
  const Cube cube = ramp_cube(config, 0);
  std::vector<Detection> list(2);
  list[1].row = 0;
  Angle::apply(config, cube, list);
  CHECK_EQ(list[1].azimuth, 3u);
  CHECK(list[1].beam_power != 0u);
  config.aoa_enable = false;
  Angle::apply(config, cube, list);
  for (const Detection& entry : list) {
    const auto zero = entry.bytes();
    for (unsigned n = 12; n < 32; ++n) CHECK_EQ(zero[n], 0);
  }
}

TEST(angle_config_text_round_trip) {
  Config config;
  config.aoa_enable = true;
  config.beam_shift = 9;
  config.az_count = 24;
  config.el_count = 3;
  config.calibration[191] = complex_word(-1, 16384);
  config.steering[0] = 0xdeadbeefu;
  config.steering[49152 + 49151] = 0x00010002u;
  config.tdm_step[11] = 0xfffe;
  const std::string path = "/tmp/ctg_angle_config_" + std::to_string(::getpid()) + ".cfg";
  write_config(path, config);
  const Config back = read_config(path);
  std::remove(path.c_str());
  CHECK_EQ(back.read_register(0x340), config.read_register(0x340));
  CHECK_EQ(back.read_register(0x344), config.read_register(0x344));
  CHECK_EQ(back.calibration[191], config.calibration[191]);
  CHECK(back.steering == config.steering);
  CHECK_EQ(back.tdm_step[11], 0xfffe);
  const BackendConfig backend = BackendConfig::from(back);
  CHECK_EQ(backend.steering_word(511, 191), 0x00010002u);
  CHECK_EQ(Angle::steering_table(255), 5u);
  CHECK_EQ(Angle::steering_table(256), 6u);
  CHECK_EQ(Angle::steering_index(300, 7), 44u * 192 + 7);
}

TEST(angle_cycle_figures) {
  // DR5 sizes: R = 1,024, S = 1, Nc = 16, 16 vectors, 1,024 detections
  CHECK_EQ(Angle::doppler_cycles(1024, 1, 16), 131072u);
  CHECK_EQ(Angle::mac_cycles(1024, 16, 1), 16384u);
  CHECK_EQ(Angle::mac_cycles(1, 256, 3), 512u);
  CHECK_EQ(Angle::mac_cycles(10, 256, 12), 15360u);
}
