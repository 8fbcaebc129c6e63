#include <cmath>
#include <complex>
#include <set>
#include <utility>

#include "../../scene/scene.h"
#include "check.h"

using namespace ctg::scene;

namespace {

Scene target_scene(uint64_t seed) {
  Scene scene;
  scene.seed = seed;
  scene.slope_hz_per_s = 25e12;
  scene.noise_on = true;
  scene.noise_dbfs = -50.0;
  Target target;
  target.range_m = 40.0;
  target.velocity_mps = 12.0;
  target.azimuth_deg = 15.0;
  target.amplitude_dbfs = -12.0;
  scene.targets.push_back(target);
  return scene;
}

std::vector<Chirp> two_chirps() {
  std::vector<Chirp> chirps(2);
  for (int c = 0; c < 2; ++c) {
    chirps[c].index = c;
    chirps[c].ramp_cycle = 1000 + 1300 * c;
    chirps[c].ramp_len = 1025;
    chirps[c].window_cycle = chirps[c].ramp_cycle + 1;
    chirps[c].window_len = 1024;
    chirps[c].tx_enable = 1u << c;
  }
  return chirps;
}

}  // namespace

TEST(splitmix64_reference_values) {
  // First outputs of SplitMix64 from seed 1234567, from its published reference code
  SplitMix64 random(1234567);
  CHECK_EQ(random.next(), 6457827717110365317ull);
  CHECK_EQ(random.next(), 3203168211198807973ull);
  CHECK_EQ(random.next(), 9817491932198370423ull);
}

TEST(virtual_array_fills_24_by_8_grid) {
  std::set<std::pair<int, int>> cells;
  for (int m = 0; m < kTransmitters; ++m) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const Position tx = transmitter_position(m);
      const Position rx = receiver_position(lane);
      cells.insert({int(std::lround(2.0 * (tx.x + rx.x))), int(std::lround(2.0 * (tx.z + rx.z)))});
    }
  }
  CHECK_EQ(cells.size(), size_t(192));
  CHECK(cells.begin()->first == 0 && cells.begin()->second == 0);
  CHECK(cells.rbegin()->first == 23 && cells.rbegin()->second == 7);
}

TEST(scene_is_deterministic_and_seeded) {
  const auto chirps = two_chirps();
  const auto a = Generator(target_scene(3)).run(chirps);
  const auto b = Generator(target_scene(3)).run(chirps);
  const auto c = Generator(target_scene(4)).run(chirps);
  CHECK(a[1].iq == b[1].iq);
  CHECK(a[1].iq != c[1].iq);
}

TEST(chirp_alone_matches_run) {
  const Generator generator(target_scene(9));
  const auto chirps = two_chirps();
  const auto run = generator.run(chirps);
  const Segment alone = generator.chirp(chirps[1]);
  CHECK(run[1].iq == alone.iq);
  CHECK_EQ(run[0].length, 1025u);
  CHECK_EQ(run[0].start_cycle, 1000);
}

TEST(segment_cut_at_next_ramp) {
  const Generator generator(target_scene(9));
  auto chirps = two_chirps();
  chirps[1].ramp_cycle = 1500;
  const auto run = generator.run(chirps);
  CHECK_EQ(run[0].length, 500u);
}

TEST(quantizer_rounds_and_saturates) {
  CHECK_EQ(quantize(0.5), 1);
  CHECK_EQ(quantize(-0.5), 0);
  CHECK_EQ(quantize(-0.51), -1);
  CHECK_EQ(quantize(9000.0), 8191);
  CHECK_EQ(quantize(-9000.0), -8192);
}

TEST(tone_mode_level_and_frequency) {
  Scene scene;
  scene.tone_mode = true;
  scene.tone.frequency_hz = 3.125e6;  // 1/16 of 50 MHz
  scene.tone.level_dbfs = -6.0;
  scene.tone.random_phase = false;
  const Segment segment = Generator(scene).span(0, 256);
  const double amplitude = 8192.0 * std::pow(10.0, -6.0 / 20.0);
  for (uint32_t n = 0; n < 256; ++n) {
    const double angle = 2.0 * M_PI * n / 16.0;
    CHECK(std::fabs(segment.i(n, 4) - amplitude * std::cos(angle)) <= 0.5);
    CHECK(std::fabs(segment.q(n, 4) - amplitude * std::sin(angle)) <= 0.5);
  }
}

TEST(noise_power_matches_level) {
  Scene scene;
  scene.noise_on = true;
  scene.noise_dbfs = -30.0;
  const Segment segment = Generator(scene).span(0, 8192);
  double power = 0.0;
  for (uint32_t n = 0; n < segment.length; ++n)
    for (int lane = 0; lane < kLanes; ++lane)
      power += double(segment.i(n, lane)) * segment.i(n, lane) + double(segment.q(n, lane)) * segment.q(n, lane);
  power /= double(segment.length) * kLanes;
  const double expected = 8192.0 * 8192.0 * 1e-3;
  CHECK_NEAR(10.0 * std::log10(power / expected), 0.0, 0.1);
}

TEST(doppler_follows_ramp_cycle) {
  // Same chirp moved by 777 cycles turns by 2 pi fd 777 / fs
  Scene scene = target_scene(1);
  scene.noise_on = false;
  const Generator generator(scene);
  Chirp first = two_chirps()[0];
  Chirp moved = first;
  moved.ramp_cycle += 777;
  moved.window_cycle += 777;
  double r0, i0, r1, i1;
  generator.clean_sample(first, first.ramp_cycle + 100, 0, r0, i0);
  generator.clean_sample(moved, moved.ramp_cycle + 100, 0, r1, i1);
  const double turn = std::arg(std::complex<double>(r1, i1) / std::complex<double>(r0, i0));
  const double expected = 2.0 * M_PI * doppler_frequency_hz(scene, 12.0) * 777.0 / 50e6;
  CHECK_NEAR(std::remainder(turn - expected, 2.0 * M_PI), 0.0, 1e-9);
}

TEST(dc_offset_per_lane) {
  Scene scene;
  scene.dc_i[2] = 100.4;
  scene.dc_q[2] = -37.6;
  const Segment segment = Generator(scene).span(0, 16);
  for (uint32_t n = 0; n < 16; ++n) {
    CHECK_EQ(segment.i(n, 2), 100);
    CHECK_EQ(segment.q(n, 2), -38);
    CHECK_EQ(segment.i(n, 3), 0);
  }
}
