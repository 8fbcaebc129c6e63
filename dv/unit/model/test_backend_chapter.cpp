#include <algorithm>
#include <cmath>
#include <cstdio>

#include "../../model/backend.h"
#include "../../model/export.h"
#include "../../model/frame_model.h"
#include "check.h"

using namespace ctg::model;

// The three-target example of "Automotive Radar" (chapter 20), section
// 20.3, run through the scene generator, the front end and the back end.
//
// From the chapter: the 77 GHz carrier, the ramp rate of 500 MHz in 0.5 ms
// (1,000 GHz/s, section 20.3), the range of 30 m, the closing speeds of
// 36.1 and 22.2 m/s and the opening speed of 5.56 m/s (Doppler shifts of
// 18.5, 11.4 and -2.8 kHz), and 256 chirps per frame (section 20.9).
//
// Ours: one slot with transmitter 0 alone (S = 1, Nc = 256), the 50 MHz ADC
// decimated by 2 to 25 Msps, N = 512 (a 20.48 us window), a ramp of 1,100
// ADC cycles and an idle time of 150, so chirps start every 25 us and the
// Doppler axis spans +-20 kHz. Levels, noise, windows and CFAR settings
// are ours too. The scene's IF turns at 2 f0 v / c with v positive for an
// opening target, so closing targets take negative velocities.

namespace {

constexpr double kLight = 299792458.0;
constexpr double kCarrier = 77.0e9;
constexpr double kSlope = 500.0e6 / 0.5e-3;
constexpr double kRange = 30.0;
constexpr double kSpeeds[3] = {-36.1, -22.2, 5.56};
constexpr double kAdcRate = 50.0e6;
constexpr unsigned kDecimation = 2;
constexpr unsigned kLog2Points = 9;
constexpr unsigned kIdle = 150;
constexpr unsigned kRampLength = 1100;
constexpr unsigned kLog2Loops = 8;

uint16_t hann(unsigned n, unsigned points) {
  return uint16_t(std::floor(32768.0 * (0.5 - 0.5 * std::cos(2.0 * M_PI * n / points)) + 0.5));
}

Config chapter_config() {
  Config config;
  config.num_slots = 1;
  config.log2_chirps = kLog2Loops;
  config.log2_fft = kLog2Points;
  config.decim = 1;
  config.frame_period = 400000;
  config.profile[0] = {kIdle, kRampLength, 20, 10};
  config.slot[0].tx_enable = 1;
  config.slot[0].profile = 0;
  config.window_en = true;
  for (unsigned n = 0; n < (1u << kLog2Points); ++n) config.range_window[n] = hann(n, 1u << kLog2Points);
  config.range_shift = 8;
  config.first_bin = 0;
  config.bin_count = 32;

  config.backend_enable = true;
  config.doppler_window_en = true;
  for (unsigned k = 0; k < (1u << kLog2Loops); ++k) config.doppler_window[k] = hann(k, 1u << kLog2Loops);
  config.doppler_shift = 8;
  config.nci_shift = 2;
  config.range_mode = kCfarCa;
  config.range_guard = 2;
  config.range_train = 4;
  for (int j = 0; j < 4; ++j) config.cfar_weight[j] = config.cfar_weight[16 + j] = 8192;
  config.range_scale = 4 * 256;
  config.doppler_mode = kCfarCa;
  config.doppler_guard = 2;
  config.doppler_train = 8;
  config.doppler_scale = 80;  // 5 times the mean of the 16 cells
  config.list_depth = 16;
  return config;
}

ctg::scene::Scene chapter_scene() {
  ctg::scene::Scene scene;
  scene.seed = 2020;
  scene.carrier_hz = kCarrier;
  scene.slope_hz_per_s = kSlope;
  scene.adc_rate_hz = kAdcRate;
  scene.noise_on = true;
  scene.noise_dbfs = -30.0;
  for (double speed : kSpeeds) {
    ctg::scene::Target target;
    target.range_m = kRange;
    target.velocity_mps = speed;
    target.amplitude_dbfs = -20.0;
    scene.targets.push_back(target);
  }
  return scene;
}

}  // namespace

TEST(chapter_three_targets_at_30_m) {
  const Config config = chapter_config();
  CHECK(config.check(Build::kFull).empty());

  // Expected bins from the physics
  const double sample_rate = kAdcRate / kDecimation;
  const double chirp_period = (kIdle + kRampLength) / kAdcRate;
  const unsigned loops = 1u << kLog2Loops;
  const double beat = 2.0 * kSlope * kRange / kLight;
  const unsigned range_bin = unsigned(std::lround(beat / (sample_rate / (1u << kLog2Points))));
  unsigned doppler_bins[3];
  for (int n = 0; n < 3; ++n) {
    const double shift = 2.0 * kCarrier * kSpeeds[n] / kLight;
    const double cycles = shift * chirp_period * loops;
    doppler_bins[n] = unsigned(std::lround(cycles + loops)) % loops;
    std::printf("  target %d: %.0f Hz, %.2f bins, expected bin %u\n", n, shift, cycles, doppler_bins[n]);
  }
  std::printf("  beat %.0f Hz, expected range bin %u\n", beat, range_bin);

  // Scene, front end and back end
  const auto frames = TimingEngine::master_run(config, 0, 0, 1, 1, linear_time_bus(0));
  const auto segments = ctg::scene::Generator(chapter_scene()).run(scene_chirps(frames));
  FrameModel model(Build::kFull);
  std::vector<std::vector<Record>> chirps;
  model.frame(config, frames[0], pins_from_segments(segments),
              [&](const ChirpResult& result) { chirps.push_back(result.records); });
  const BackendConfig backend = BackendConfig::from(config);
  const BackendResult result = Backend::frame(backend, cube_from_chirps(backend, chirps));

  std::vector<uint32_t> sorted = result.map;
  std::sort(sorted.begin(), sorted.end());
  std::printf("  map median %u, largest %u, %zu detections\n", sorted[sorted.size() / 2], sorted.back(),
              result.found.size());
  for (const Detection& detection : result.found)
    std::printf("  detection: range bin %u, Doppler bin %u, power %u, estimate %u\n", detection.range_bin,
                detection.doppler_bin, detection.power, detection.estimate);

  CHECK_EQ(result.found.size(), size_t(3));
  CHECK_EQ(result.overwritten, 0u);
  for (int n = 0; n < 3; ++n) {
    bool seen = false;
    for (const Detection& detection : result.found)
      seen = seen || (detection.range_bin == range_bin && detection.doppler_bin == doppler_bins[n]);
    CHECK(seen);
  }
}
