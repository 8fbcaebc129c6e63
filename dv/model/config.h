#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

namespace ctg::model {

// SIZES
constexpr int kLanes = 16;
constexpr int kTransmitters = 12;
constexpr int kSlots = 12;
constexpr int kProfiles = 4;
constexpr int kFftMax = 1024;
constexpr int kRangeWindowEntries = 1024;
constexpr int kTaperEntries = 16;
constexpr int kRecordBytes = 64;
constexpr int kDopplerTableEntries = 256;
constexpr int kWeightTableEntries = 32;
constexpr int kCalibrationEntries = 192;
constexpr int kSteeringTableEntries = 49152;   // tables 5 and 6 each
constexpr int kStepTableEntries = 12;

enum class Build { kHead, kFull };

struct Profile {
  uint16_t idle = 200;
  uint16_t ramp_len = 1025;
  uint16_t adc_start = 1;
  uint16_t tx_lead = 10;
};

struct Slot {
  uint16_t tx_enable = 0;
  uint8_t phase[kTransmitters] = {};
  uint8_t profile = 0;
};

// One shadow set as software writes it, reset values by default
struct Config {
  Config();

  // Timing
  unsigned num_slots = 12;
  unsigned log2_chirps = 6;
  unsigned log2_fft = 9;
  unsigned decim = 1;  // register code, D = 1 << decim
  uint32_t frame_period = 2500000;
  uint32_t frame_limit = 0;
  bool dither_en = false;
  bool slave = false;
  bool sync_out_en = true;
  uint16_t dither_seed = 0xACE1;
  uint32_t sync_timeout = 5000000;
  Profile profile[kProfiles];
  Slot slot[kSlots];

  // ADC front end
  unsigned dc_mode = 0;
  unsigned dc_shift = 10;
  int16_t dc_offset_i[kLanes] = {};
  int16_t dc_offset_q[kLanes] = {};

  // Interference mitigation
  bool ifm_enable = false;
  unsigned ifm_avg_shift = 6;
  unsigned ifm_factor = 0x40;
  unsigned ifm_guard = 2;
  unsigned ifm_taper_len = 8;
  uint16_t ifm_min = 256;

  // Range FFT
  bool window_en = false;
  unsigned range_shift = 9;
  unsigned first_bin = 0;
  unsigned bin_count = 512;

  // Stream packets
  uint64_t mac_dst = 0;
  uint64_t mac_src = 0;
  uint16_t ethertype = 0x88B5;
  unsigned packet_pairs = 16;

  // Cube buffers
  uint64_t cube_mant[2] = {0x0000000000ull, 0x0010000000ull};
  uint64_t cube_exp[2] = {0x0008000000ull, 0x0018000000ull};

  // Back end (full build)
  bool backend_enable = false;
  bool doppler_window_en = false;
  unsigned doppler_shift = 5;
  unsigned nci_shift = 10;
  unsigned range_mode = 1;
  unsigned doppler_mode = 1;
  unsigned os_rank = 1;
  unsigned range_guard = 2;
  unsigned range_train = 8;
  unsigned doppler_guard = 2;
  unsigned doppler_train = 4;
  uint16_t range_scale = 0x800;
  uint16_t doppler_scale = 0x800;
  unsigned list_depth = 1024;
  uint64_t list_base[2] = {0x0020000000ull, 0x0020100000ull};
  bool aoa_enable = false;
  unsigned beam_shift = 23;
  unsigned az_count = 32;
  unsigned el_count = 8;

  // Tables, not shadowed. The taper reads 0 after a core reset. Tables 0,
  // 2 and 3 are not reset, and the values here are only the model's start.
  uint16_t range_window[kRangeWindowEntries];
  uint16_t taper[kTaperEntries];
  uint16_t doppler_window[kDopplerTableEntries];
  uint16_t cfar_weight[kWeightTableEntries];
  // Tables 4 to 7 are not reset either, and start at zero here. Tables 5
  // and 6 are one array, vector a for channel v at a * 192 + v.
  uint32_t calibration[kCalibrationEntries];
  std::vector<uint32_t> steering;
  uint16_t tdm_step[kStepTableEntries];

  unsigned fft_size() const { return 1u << log2_fft; }
  unsigned chirps_per_slot() const { return 1u << log2_chirps; }
  unsigned decimation() const { return 1u << decim; }
  unsigned chirps_per_frame() const { return num_slots * chirps_per_slot(); }
  const Profile& profile_of_slot(unsigned t) const { return profile[slot[t].profile]; }

  // Register port view
  void write_register(uint32_t address, uint32_t value);
  uint32_t read_register(uint32_t address) const;
  std::vector<std::pair<uint32_t, uint32_t>> register_writes() const;
  // BACKEND to LIST_B_BASE, AOA_CTRL and AOA_GRID, kept apart because only
  // the full build has them
  std::vector<std::pair<uint32_t, uint32_t>> backend_register_writes() const;

  // Empty when APPLY would take the set, else the first rule broken
  std::string check(Build build) const;
};

// Text form: "reg ADDRESS VALUE" and "table TABLE INDEX VALUE" lines,
// with # comments. Numbers take C prefixes (0x for hexadecimal).
Config read_config(const std::string& path);
void write_config(const std::string& path, const Config& config);

}  // namespace ctg::model
