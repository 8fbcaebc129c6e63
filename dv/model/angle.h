#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "fft.h"

namespace ctg::model {

struct BackendConfig;
struct Cube;
struct Detection;

// SIZES
constexpr unsigned kVirtualChannels = 192;      // 16 S at S = 12
constexpr unsigned kSteeringVectors = 512;
constexpr unsigned kSteeringBankVectors = 256;  // table 5 holds 0 to 255, table 6 the rest
constexpr unsigned kSteeringEntries = kSteeringVectors * kVirtualChannels;
constexpr unsigned kPhaseTurn = 1024;
constexpr unsigned kMacLanes = 32;

// Neighbour order of the record, bytes 20 to 31
enum Neighbour : unsigned { kAzimuthBelow = 0, kAzimuthAbove = 1, kElevationBelow = 2, kElevationAbove = 3 };

// Signed I and Q halves of a table 4 to 6 word, [15:0] I and [31:16] Q
inline Complex64 table_complex(uint32_t word) { return {int16_t(word & 0xffff), int16_t(word >> 16)}; }
inline uint32_t complex_word(int i, int q) { return uint32_t(uint16_t(int16_t(i))) | (uint32_t(uint16_t(int16_t(q))) << 16); }

// Every step of one detection, for debugging a unit against the model
struct AngleTrace {
  unsigned row = 0;
  unsigned bin = 0;
  int signed_bin = 0;                // ds
  std::vector<unsigned> phase;       // q_t per slot
  std::vector<Complex64> samples;    // x_v, decoded
  std::vector<Complex64> calibrated; // c_v
  std::vector<Complex64> corrected;  // z_v
  std::vector<Complex64> sums;       // y_a, exact
  std::vector<Complex64> beams;      // u_a
  std::vector<uint32_t> powers;      // B_a
  unsigned peak = 0;                 // a of the peak
  unsigned azimuth = 0;
  unsigned elevation = 0;
  uint32_t peak_power = 0;
  std::array<uint32_t, 4> neighbours{};  // B >> 8, 0 outside the grid
};

class Angle {
 public:
  // exp(-2 pi j q / 1024) from the quarter-wave table, all four quadrants
  static Complex64 twiddle(unsigned q);
  // ds of a Doppler bin, and q_t = ((ds STEP_t) mod 2^16) >> 6
  static int signed_bin(unsigned bin, unsigned chirps);
  static unsigned phase(int signed_bin, uint16_t step);

  // One channel through calibration and the TDM correction
  static Complex64 calibrate(const Complex64& sample, uint32_t calibration);
  static Complex64 correct(const Complex64& calibrated, unsigned phase);

  // x_v of the detection at map row and Doppler bin, v = 16 t + r
  static std::vector<Complex64> samples(const BackendConfig& config, const Cube& doppler, unsigned row, unsigned bin);

  // Beamformer, peak and neighbours of one detection
  static AngleTrace estimate(const BackendConfig& config, const Cube& doppler, unsigned row, unsigned bin);
  // Fills the angle fields of every detection, or clears them with ENABLE clear
  static void apply(const BackendConfig& config, const Cube& doppler, std::vector<Detection>& list);

  // Steering word of vector a for channel v in table 5 or 6, and its entry
  static unsigned steering_table(unsigned vector) { return vector < kSteeringBankVectors ? 5 : 6; }
  static unsigned steering_index(unsigned vector, unsigned channel) {
    return (vector % kSteeringBankVectors) * kVirtualChannels + channel;
  }

  // Cycle figures of the throughput rules
  static uint64_t mac_cycles(uint64_t detections, unsigned vectors, unsigned slots) {
    return detections * vectors * ((16 * slots + kMacLanes - 1) / kMacLanes);
  }
  static uint64_t doppler_cycles(unsigned bins, unsigned slots, unsigned chirps) {
    return uint64_t(bins) * slots * 16 * chirps / 2;
  }
};

}  // namespace ctg::model
