#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace ctg::scene {

// ARRAY AND SIGNAL CONSTANTS
constexpr int kLanes = 16;
constexpr int kTransmitters = 12;
constexpr int kPhaseCodes = 64;        // 6-bit TX phase code, one step is 2*pi/64
constexpr double kCarrierHz = 77.0e9;
constexpr double kLightSpeed = 299792458.0;
constexpr double kFullScale = 8192.0;  // magnitude of a 0 dBFS complex tone
constexpr int kAdcMin = -8192;
constexpr int kAdcMax = 8191;

// Antenna geometry, in wavelengths at the carrier.
//
// The array lies in the x-z plane (x horizontal, z vertical) and looks
// along +y. Receiver lane l sits at x = 0.5 * (l % 4), z = 0.5 * (l / 4),
// a 4x4 grid at half-wavelength pitch. Transmitter m sits at
// x = 2 * (m % 6), z = 2 * (m / 6), so each transmitter shifts the 4x4
// receive block by its own width. The 192 virtual positions (transmitter
// plus receiver) fill a 24 x 8 grid at half-wavelength pitch without
// overlap. Virtual channel v = 16 * m + l for transmitter m alone in its
// slot. A target at azimuth az and elevation el has direction
// u = (cos(el) sin(az), sin(el)). The element at position p receives it
// p . u wavelengths early, so its IF phase is lower by 2 * pi * p . u.
struct Position {
  double x;
  double z;
};
Position receiver_position(int lane);
Position transmitter_position(int transmitter);

// SCENE DESCRIPTION
struct Target {
  double range_m = 0.0;
  double velocity_mps = 0.0;  // positive when the range grows
  double azimuth_deg = 0.0;
  double elevation_deg = 0.0;
  double amplitude_dbfs = -20.0;
  double phase_deg = 0.0;     // drawn from the seed unless given
  bool phase_given = false;
};

// Another radar's sweep seen in our IF band. Its IF frequency is
// relative_slope * (t - crossing), with t the time since our ramp start,
// so it crosses 0 Hz at the crossing cycle. It passes only while it lies
// inside the IF filter, whose edge is a raised cosine from
// cutoff - transition to cutoff.
struct Interferer {
  double amplitude_dbfs = -10.0;
  double relative_slope_hz_per_s = 1.0e13;
  double crossing_cycle = 0.0;
  double cutoff_hz = 20.0e6;
  double transition_hz = 2.0e6;
  std::vector<uint32_t> chirps;  // chirp numbers it hits
  uint32_t lane_mask = 0xffff;
};

// Direct mode: one complex tone per lane
struct Tone {
  double frequency_hz = 1.0e6;
  double level_dbfs = -6.0;
  bool random_phase = true;  // per-lane phase from the seed, else zero
};

struct Scene {
  uint64_t seed = 1;
  double carrier_hz = kCarrierHz;
  double slope_hz_per_s = 0.0;
  double adc_rate_hz = 50.0e6;
  bool noise_on = false;
  double noise_dbfs = -200.0;  // total complex noise power against a 0 dBFS tone
  bool migration = false;      // let the beat frequency follow the moving range
  bool tone_mode = false;
  Tone tone;
  double dc_i[kLanes] = {};   // constant offset per lane, in pin LSBs
  double dc_q[kLanes] = {};
  std::vector<Target> targets;
  std::vector<Interferer> interferers;
};

// One chirp as the timing engine placed it. Cycles count adc_clk from the
// start of the run, the same origin as the model's event schedule.
struct Chirp {
  uint32_t index = 0;  // running chirp number over the run
  uint32_t frame = 0;
  uint32_t loop = 0;
  uint32_t slot = 0;
  uint32_t profile = 0;
  int64_t ramp_cycle = 0;
  uint32_t ramp_len = 0;
  int64_t window_cycle = 0;
  uint32_t window_len = 0;
  uint32_t tx_enable = 0;
  uint8_t phase[kTransmitters] = {};
};

// A run of consecutive ADC cycles, 16 lanes of I and Q each
struct Segment {
  int64_t start_cycle = 0;
  uint32_t length = 0;
  std::vector<int16_t> iq;  // [length][kLanes][2]

  int16_t i(uint32_t n, int lane) const { return iq[(size_t(n) * kLanes + lane) * 2]; }
  int16_t q(uint32_t n, int lane) const { return iq[(size_t(n) * kLanes + lane) * 2 + 1]; }
};

// GENERATOR
class Generator {
 public:
  explicit Generator(const Scene& scene);

  // Samples from ramp start to the later of ramp end and window end,
  // cut at end_limit (the next chirp's ramp start) when that is earlier
  Segment chirp(const Chirp& chirp, int64_t end_limit = INT64_MAX) const;
  std::vector<Segment> run(const std::vector<Chirp>& chirps) const;

  // Tone or scene over a plain cycle range, for tests without a schedule
  Segment span(int64_t start_cycle, uint32_t length) const;

  // Float value of one lane before quantization and noise, for checks
  void clean_sample(const Chirp& chirp, int64_t cycle, int lane, double& re, double& im) const;

  const Scene& scene() const { return scene_; }

 private:
  void lane_samples(const Chirp* chirp, int64_t start, uint32_t length, int lane,
                    std::vector<double>& re, std::vector<double>& im) const;
  void add_noise(uint64_t key, uint32_t length, std::vector<double>& re,
                 std::vector<double>& im) const;

  Scene scene_;
  std::vector<double> target_phase_;
  std::vector<double> tone_phase_;
};

int16_t quantize(double value);

// RANDOM NUMBERS
class SplitMix64 {
 public:
  explicit SplitMix64(uint64_t seed) : state_(seed) {}
  uint64_t next();
  double uniform();  // [0, 1) with 53 bits
  double gaussian(); // unit variance, Box-Muller

 private:
  uint64_t state_;
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

uint64_t mix_key(uint64_t a, uint64_t b);

// FILES
Scene read_scene(const std::string& path);
std::vector<Chirp> read_schedule(const std::string& path);
void write_schedule(const std::string& path, const std::vector<Chirp>& chirps);
void write_segments(const std::string& path, const std::vector<Segment>& segments);
std::vector<Segment> read_segments(const std::string& path);

// Beat frequency of a target at rest, for checks
double beat_frequency_hz(const Scene& scene, double range_m);
double doppler_frequency_hz(const Scene& scene, double velocity_mps);

}  // namespace ctg::scene
