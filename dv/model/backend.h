#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "angle.h"
#include "bfp.h"
#include "config.h"
#include "fft.h"
#include "output.h"

namespace ctg::model {

// SIZES
constexpr int kDopplerWindowEntries = 256;
constexpr int kCfarWeightEntries = 32;
constexpr unsigned kDetectionBytes = 32;
constexpr unsigned kListHeaderBytes = 32;
constexpr uint32_t kMapWordMax = (1u << 24) - 1;

enum CfarMode : unsigned { kCfarOff = 0, kCfarCa = 1, kCfarGo = 2, kCfarSo = 3, kCfarOs = 4 };

// Back-end part of a generation as it is latched with the cube buffer,
// register reset values by default. The tables are not reset in the
// design, so a test must load them before it relies on them.
struct BackendConfig {
  // Sizes
  unsigned num_slots = 12;   // S
  unsigned log2_chirps = 6;  // Nc = 2^log2_chirps
  unsigned first_bin = 0;
  unsigned bin_count = 512;  // R

  // BACKEND and DOPPLER_CTRL
  bool enable = false;
  bool window_en = false;
  unsigned doppler_shift = 5;
  unsigned nci_shift = 10;

  // CFAR_CTRL, CFAR_RANGE, CFAR_DOPPLER, CFAR_SCALE
  unsigned range_mode = kCfarCa;  // off, CA, GO, SO
  unsigned doppler_mode = kCfarCa;  // off, CA, GO, SO, OS
  unsigned os_rank = 1;
  unsigned range_guard = 2;
  unsigned range_train = 8;
  unsigned doppler_guard = 2;
  unsigned doppler_train = 4;
  uint16_t range_scale = 0x800;
  uint16_t doppler_scale = 0x800;

  // LIST_DEPTH and buffer bases, index 0 for buffer A and 1 for B
  unsigned list_depth = 1024;  // M
  uint64_t cube_mant[2] = {0x0000000000ull, 0x0010000000ull};
  uint64_t cube_exp[2] = {0x0008000000ull, 0x0018000000ull};
  uint64_t list_base[2] = {0x0020000000ull, 0x0020100000ull};

  // Tables 2 (Doppler window, 32768 for unity) and 3 (CFAR range weights,
  // 16 fraction bits, lagging position j at j - 1, leading at 16 + j - 1)
  std::array<uint16_t, kDopplerWindowEntries> doppler_window;
  std::array<uint16_t, kCfarWeightEntries> cfar_weight;

  // AOA_CTRL and AOA_GRID
  bool aoa_enable = false;
  unsigned beam_shift = 23;
  unsigned az_count = 32;
  unsigned el_count = 8;

  // Tables 4 (calibration, 14 fraction bits), 5 and 6 (steering vector a
  // for channel v at a * 192 + v, 15 fraction bits) and 7 (TDM phase step,
  // 16 fraction bits of a turn). Words hold [15:0] I and [31:16] Q.
  std::array<uint32_t, kVirtualChannels> calibration;
  std::vector<uint32_t> steering;
  std::array<uint16_t, kSlots> tdm_step;

  BackendConfig();
  static BackendConfig from(const Config& config);

  unsigned chirps() const { return 1u << log2_chirps; }
  unsigned pairs() const { return bin_count / 2; }
  unsigned vectors() const { return az_count * el_count; }
  uint32_t steering_word(unsigned vector, unsigned channel) const {
    return steering[size_t(vector) * kVirtualChannels + channel];
  }
  size_t segment_index(unsigned pair, unsigned slot) const { return size_t(pair) * num_slots + slot; }
  size_t record_index(unsigned pair, unsigned slot, unsigned loop) const {
    return segment_index(pair, slot) * chirps() + loop;
  }
  uint64_t record_address(unsigned buffer, unsigned pair, unsigned slot, unsigned loop) const {
    return cube_mant[buffer] + uint64_t(record_index(pair, slot, loop)) * kRecordBytes;
  }
  uint64_t exponent_address(unsigned buffer, unsigned pair, unsigned slot, unsigned loop) const {
    return cube_exp[buffer] + record_index(pair, slot, loop);
  }

  // Empty when the back-end settings rules hold, else the first one broken
  std::string check() const;
};

// One cube of R/2 x S x Nc records, record (p, t, k) at record_index, with
// its exponent byte in Record::exponents. The range cube has k as the loop,
// the Doppler cube has k as the Doppler bin.
struct Cube {
  unsigned pairs = 0;
  unsigned slots = 0;
  unsigned loops = 0;
  std::vector<Record> records;

  Cube() = default;
  explicit Cube(const BackendConfig& config);
  Record& at(unsigned pair, unsigned slot, unsigned k) { return records[(size_t(pair) * slots + slot) * loops + k]; }
  const Record& at(unsigned pair, unsigned slot, unsigned k) const {
    return records[(size_t(pair) * slots + slot) * loops + k];
  }
};

// Byte reader of memory, for a cube read in place
using MemoryRead = std::function<uint8_t(uint64_t address)>;

// Range cube of one buffer read from memory (both planes), or built from
// the records of the front-end model's chirps in issue order
Cube cube_from_memory(const BackendConfig& config, unsigned buffer, const MemoryRead& read);
Cube cube_from_image(const BackendConfig& config, unsigned buffer, const CubeImage& image);
Cube cube_from_chirps(const BackendConfig& config, const std::vector<std::vector<Record>>& chirp_records);

// One channel through the Doppler transform
struct DopplerChannel {
  std::vector<Complex64> input;   // u[k], decoded
  std::vector<Complex64> window;  // x[k]
  uint32_t hint = 0;
  std::vector<Complex64> bins;    // X_d, natural order
  std::vector<int> exponent;      // e_d
  std::vector<Complex64> scaled;  // z_d on 16 bits
};

// The CFAR facts of one map cell, for debugging a unit against the model
struct CfarCell {
  uint32_t power = 0;          // P[i][d]
  bool lead_dropped = false;   // range arm's leading side past the map
  bool lag_dropped = false;
  uint64_t range_lead = 0;     // after the >> 16 and the edge rule
  uint64_t range_lag = 0;
  uint64_t range_estimate = 0;
  uint64_t doppler_lead = 0;   // plain sums, 0 in OS mode
  uint64_t doppler_lag = 0;
  uint64_t doppler_estimate = 0;
  bool range_pass = true;      // true when that arm is off
  bool doppler_pass = true;
  bool pass = false;
  bool local_max = false;
  bool detection = false;
  uint32_t estimate = 0;       // the reported estimate
  uint8_t flags = 0;           // record byte 7
};

struct Detection {
  unsigned row = 0;            // map row i
  unsigned range_bin = 0;      // FIRST_BIN + i
  unsigned doppler_bin = 0;
  uint32_t power = 0;
  uint8_t flags = 0;
  uint32_t estimate = 0;
  // Angle fields, zero with AOA_CTRL.ENABLE clear
  unsigned azimuth = 0;
  unsigned elevation = 0;
  uint32_t beam_power = 0;
  std::array<uint32_t, 4> neighbours{};  // B >> 8 in Neighbour order
  std::array<uint8_t, kDetectionBytes> bytes() const;
};

// Frame facts that the list header carries besides the list itself
struct FrameFacts {
  uint32_t frame = 0;
  uint64_t timestamp = 0;
  uint8_t generation = 0;
  bool bad = false;
  bool chirp_overrun = false;
  bool frame_overrun = false;
};

struct BackendResult {
  unsigned rows = 0;   // R
  unsigned bins = 0;   // Nc
  Cube doppler;        // records (p, t, d) and their exponent bytes
  // z_d of every channel before compression, I and Q at
  // 2 (((p S + t) Nc + d) 32 + 16 b + r)
  std::vector<int16_t> scaled;
  std::vector<uint64_t> sums;   // A[i][d] at i * Nc + d, exact
  std::vector<uint32_t> map;    // P[i][d] at i * Nc + d
  std::vector<CfarCell> cells;  // at i * Nc + d
  std::vector<Detection> found; // every detection in scan order
  std::vector<Detection> list;  // the kept ones, oldest first, with angles
  uint32_t overwritten = 0;

  uint32_t power(unsigned row, unsigned bin) const { return map[size_t(row) * bins + bin]; }
  const CfarCell& cell(unsigned row, unsigned bin) const { return cells[size_t(row) * bins + bin]; }
  bool list_overflow() const { return overwritten != 0; }
  std::array<uint8_t, kListHeaderBytes> header(const BackendConfig& config, const FrameFacts& facts) const;
};

class Backend {
 public:
  // Doppler, write-back, NCI, CFAR, local maximum, list and angles of one
  // frame
  static BackendResult frame(const BackendConfig& config, const Cube& range_cube);

  // Steps usable alone. A channel's decoded input is u[0..Nc-1].
  static DopplerChannel doppler(const BackendConfig& config, const std::vector<Complex64>& input);
  static int32_t doppler_scale(int64_t value, int exponent, unsigned shift);
  static std::vector<Complex64> channel_input(const BackendConfig& config, const Cube& range_cube, unsigned pair,
                                              unsigned slot, unsigned bin, unsigned lane);
  static uint32_t map_word(uint64_t sum, unsigned nci_shift);
  // CFAR, local maximum and list over a map of R rows by Nc bins
  static void detect(const BackendConfig& config, BackendResult& result);
  static std::vector<CfarCell> cfar(const BackendConfig& config, const std::vector<uint32_t>& map);
  static bool local_max(const std::vector<uint32_t>& map, unsigned rows, unsigned bins, unsigned row, unsigned bin);

  // Row and bin of the n-th cell of the scan order
  static unsigned scan_row(const BackendConfig& config, size_t n) { return config.bin_count - 1 - unsigned(n / config.chirps()); }
  static unsigned scan_bin(const BackendConfig& config, size_t n) { return unsigned(n % config.chirps()); }

  // Memory traffic: the write-back (record bursts and exponent bytes), and
  // the list records then the header
  static std::vector<CubeWrite> write_back(const BackendConfig& config, unsigned buffer, const Cube& doppler);
  static void apply_write_back(const BackendConfig& config, unsigned buffer, const Cube& doppler, CubeImage& image);
  static std::vector<CubeWrite> list_writes(const BackendConfig& config, unsigned buffer, const BackendResult& result,
                                            const FrameFacts& facts);
};

}  // namespace ctg::model
