#include <algorithm>
#include <cmath>
#include <complex>

#include "../../model/backend.h"
#include "check.h"

using namespace ctg::model;

namespace {

// Small settings for hand-made maps: R = 16 rows, Nc = 16 bins
BackendConfig small_config() {
  BackendConfig config;
  config.num_slots = 1;
  config.log2_chirps = 4;
  config.bin_count = 16;
  config.first_bin = 100;
  config.range_mode = kCfarOff;
  config.doppler_mode = kCfarOff;
  config.range_guard = 1;
  config.range_train = 2;
  config.doppler_guard = 1;
  config.doppler_train = 2;
  config.range_scale = 256;
  config.doppler_scale = 256;
  config.list_depth = 1024;
  for (int j = 0; j < kCfarWeightEntries; ++j) config.cfar_weight[j] = 0;
  return config;
}

// Doppler CA arm well away from the cell, so a zero background fails and
// isolated peaks pass
BackendConfig peak_config() {
  BackendConfig config = small_config();
  config.doppler_mode = kCfarCa;
  config.doppler_guard = 3;
  config.doppler_train = 1;
  return config;
}

BackendResult run_map(const BackendConfig& config, const std::vector<uint32_t>& map) {
  BackendResult result;
  result.map = map;
  Backend::detect(config, result);
  return result;
}

std::vector<uint32_t> flat_map(const BackendConfig& config, uint32_t level) {
  return std::vector<uint32_t>(size_t(config.bin_count) * config.chirps(), level);
}

uint32_t& cell(std::vector<uint32_t>& map, const BackendConfig& config, unsigned row, unsigned bin) {
  return map[size_t(row) * config.chirps() + bin];
}

// Range cube whose channel (b, r) of every segment is a tone over the
// loops at f cycles per loop with the given decoded amplitude
Cube tone_cube(const BackendConfig& config, double cycles, double amplitude) {
  Cube cube(config);
  for (unsigned p = 0; p < cube.pairs; ++p)
    for (unsigned t = 0; t < cube.slots; ++t)
      for (unsigned k = 0; k < cube.loops; ++k) {
        Group even, odd;
        for (int r = 0; r < kLanes; ++r) {
          const double angle = 2.0 * M_PI * cycles * k + 0.3 * r;
          even.i[r] = odd.i[r] = int32_t(std::lround(amplitude * std::cos(angle)));
          even.q[r] = odd.q[r] = int32_t(std::lround(amplitude * std::sin(angle)));
        }
        cube.at(p, t, k) = BfpCodec::encode(even, odd);
      }
  return cube;
}

}  // namespace

// CONFIGURATION

TEST(backend_register_fields) {
  Config config;
  CHECK_EQ(config.read_register(0x304), 0x000A0500u);
  CHECK_EQ(config.read_register(0x310), 0x00000111u);
  CHECK_EQ(config.read_register(0x314), 0x00000802u);
  CHECK_EQ(config.read_register(0x318), 0x00000402u);
  CHECK_EQ(config.read_register(0x31C), 0x08000800u);
  CHECK_EQ(config.read_register(0x320), 1024u);
  CHECK_EQ(config.read_register(0x328), 0x20000000u);
  CHECK_EQ(config.read_register(0x330), 0x20100000u);
  config.write_register(0x304, 0x00071301);
  config.write_register(0x310, 0x00000534);
  config.write_register(0x32C, 0x12);
  config.write_register(0x328, 0x3456789f);
  CHECK(config.doppler_window_en);
  CHECK_EQ(config.doppler_shift, 3u);
  CHECK_EQ(config.nci_shift, 7u);
  CHECK_EQ(config.range_mode, 0u);
  CHECK_EQ(config.doppler_mode, 3u);
  CHECK_EQ(config.os_rank, 5u);
  CHECK_EQ(config.list_base[0], 0x1234567880ull);  // bits [4:0] read 0
  Config copy;
  for (const auto& [address, value] : config.backend_register_writes()) copy.write_register(address, value);
  for (const auto& [address, value] : config.backend_register_writes()) CHECK_EQ(copy.read_register(address), value);
  CHECK_EQ(BackendConfig::from(config).list_base[0], 0x1234567880ull);
}

TEST(backend_settings_rules) {
  BackendConfig config = small_config();
  config.range_mode = kCfarCa;
  CHECK(config.check().empty());
  config.bin_count = 6;  // 2 (1 + 2) + 1 = 7 rows needed
  CHECK(!config.check().empty());
  config = small_config();
  config.doppler_mode = kCfarOs;
  config.doppler_train = 2;
  config.os_rank = 5;
  CHECK(!config.check().empty());
  config.os_rank = 4;
  CHECK(config.check().empty());
  config.doppler_guard = 6;  // 2 (6 + 2) + 1 = 17 > 16
  CHECK(!config.check().empty());
  config = small_config();
  config.doppler_shift = 6;
  CHECK(!config.check().empty());
  config.list_depth = 0;
  config.doppler_shift = 5;
  CHECK(!config.check().empty());
}

// DOPPLER TRANSFORM

TEST(doppler_single_tone) {
  BackendConfig config = small_config();
  config.bin_count = 2;
  config.log2_chirps = 6;
  config.doppler_shift = 6;  // unity gain in amplitude at the peak
  const Cube cube = tone_cube(config, 5.0 / 64.0, 96.0);
  const std::vector<Complex64> u = Backend::channel_input(config, cube, 0, 0, 1, 3);
  const DopplerChannel channel = Backend::doppler(config, u);
  // The tone sits exactly on bin 5 with amplitude 96 per loop, so X_5 2^e
  // is 64 times the loop value and z_5 is that divided by 2^6
  const double angle = 0.3 * 3;
  CHECK(std::abs(channel.scaled[5].re - std::lround(96.0 * std::cos(angle))) <= 1);
  CHECK(std::abs(channel.scaled[5].im - std::lround(96.0 * std::sin(angle))) <= 1);
  for (unsigned d = 0; d < 64; ++d)
    if (d != 5) CHECK(std::abs(channel.scaled[d].re) <= 1 && std::abs(channel.scaled[d].im) <= 1);

  // Negative frequency lands in the upper half
  const Cube negative = tone_cube(config, -3.0 / 64.0, 96.0);
  const DopplerChannel low = Backend::doppler(config, Backend::channel_input(config, negative, 0, 0, 0, 0));
  unsigned peak = 0;
  for (unsigned d = 1; d < 64; ++d)
    if (std::norm(std::complex<double>(low.scaled[d].re, low.scaled[d].im)) >
        std::norm(std::complex<double>(low.scaled[peak].re, low.scaled[peak].im)))
      peak = d;
  CHECK_EQ(peak, 61u);
}

TEST(doppler_decodes_exponents_above_8_as_8) {
  BackendConfig config = small_config();
  config.bin_count = 2;
  Cube cube(config);
  for (unsigned k = 0; k < cube.loops; ++k) {
    cube.at(0, 0, k).bytes[0] = 0x81;  // -127, lane 0 I of bin 0
    cube.at(0, 0, k).bytes[33] = 3;    // lane 0 Q of bin 1
    cube.at(0, 0, k).exponents = 0xF9;
  }
  const auto even = Backend::channel_input(config, cube, 0, 0, 0, 0);
  const auto odd = Backend::channel_input(config, cube, 0, 0, 1, 0);
  CHECK_EQ(even[4].re, -127 * 256);
  CHECK_EQ(odd[4].im, 3 * 256);
}

TEST(doppler_window_and_scale_rounding) {
  BackendConfig config = small_config();
  config.window_en = true;
  for (int k = 0; k < kDopplerWindowEntries; ++k) config.doppler_window[k] = uint16_t(k % 2 ? 16384 : 40000);
  std::vector<Complex64> u(16, Complex64{1001, -3});
  const DopplerChannel channel = Backend::doppler(config, u);
  CHECK_EQ(channel.window[0].re, 1001);  // 40000 acts as 32768
  CHECK_EQ(channel.window[1].re, 501);   // 500.5 rounds up
  CHECK_EQ(channel.window[1].im, -1);    // -1.5 rounds up to -1
  CHECK_EQ(channel.hint, 1001u | 2u);

  CHECK_EQ(Backend::doppler_scale(5, -1, 0), 3);    // 2.5 rounds half up
  CHECK_EQ(Backend::doppler_scale(-5, -1, 0), -2);  // -2.5 rounds half up
  CHECK_EQ(Backend::doppler_scale(7, 2, 1), 14);
}

TEST(doppler_scale_saturates) {
  // A full-scale constant channel at D = 0 saturates bin 0 to 16 bits
  BackendConfig config = small_config();
  config.doppler_shift = 0;
  std::vector<Complex64> u(16, Complex64{-32768, 32512});
  const DopplerChannel channel = Backend::doppler(config, u);
  CHECK_EQ(channel.scaled[0].re, -32768);
  CHECK_EQ(channel.scaled[0].im, 32767);
  CHECK_EQ(Backend::doppler_scale(131071, 10, 0), 32767);
  CHECK_EQ(Backend::doppler_scale(-131072, 0, 0), -32768);
  config.doppler_shift = 5;  // 16 x 32512 / 32 = 16256, in range
  CHECK_EQ(Backend::doppler(config, u).scaled[0].im, 16256);
}

TEST(rd_word_saturates_and_shifts) {
  CHECK_EQ(Backend::map_word(0, 0), 0u);
  CHECK_EQ(Backend::map_word((uint64_t(1) << 24) - 1, 0), kMapWordMax);
  CHECK_EQ(Backend::map_word(uint64_t(1) << 24, 0), kMapWordMax);
  CHECK_EQ(Backend::map_word(uint64_t(1) << 38, 14), kMapWordMax);
  CHECK_EQ(Backend::map_word(uint64_t(1) << 38, 15), uint32_t(1) << 23);
  CHECK_EQ(Backend::map_word(1023, 10), 0u);

  // 32 channels of the saturated pair at D = 0 and NCI_SHIFT = 0
  BackendConfig config = small_config();
  config.bin_count = 2;
  config.doppler_shift = 0;
  config.nci_shift = 0;
  Cube cube(config);
  for (unsigned k = 0; k < cube.loops; ++k) {
    for (int n = 0; n < kRecordBytes; ++n) cube.at(0, 0, k).bytes[n] = 0x7f;
    cube.at(0, 0, k).exponents = 0x88;
  }
  const BackendResult result = Backend::frame(config, cube);
  CHECK_EQ(result.sums[0], uint64_t(16) * 2 * 32767 * 32767);
  CHECK_EQ(result.power(0, 0), kMapWordMax);
  CHECK_EQ(result.power(1, 0), kMapWordMax);
  CHECK_EQ(result.power(1, 1), 0u);
}

TEST(doppler_write_back_and_map_sum) {
  BackendConfig config = small_config();
  config.bin_count = 4;
  config.num_slots = 2;
  config.doppler_shift = 4;
  config.nci_shift = 3;
  const Cube cube = tone_cube(config, 2.0 / 16.0, 40.0);
  const BackendResult result = Backend::frame(config, cube);
  // Every channel has the tone at bin 2 with amplitude 40, and the 16 lanes
  // of both slots add 32 channels of about 1,600 each
  for (unsigned row = 0; row < 4; ++row) {
    CHECK(std::abs(double(result.sums[row * 16 + 2]) - 32.0 * 1600.0) <= 32.0 * 200.0);
    CHECK_EQ(result.power(row, 2), uint32_t(result.sums[row * 16 + 2] >> 3));
  }
  // Records of the Doppler cube decode to the scaled values
  Group even, odd;
  BfpCodec::decode(result.doppler.at(1, 1, 2), even, odd);
  for (int r = 0; r < kLanes; ++r) {
    const double angle = 0.3 * r;
    CHECK(std::abs(even.i[r] - 40.0 * std::cos(angle)) <= 2.0);
    CHECK(std::abs(odd.q[r] - 40.0 * std::sin(angle)) <= 2.0);
  }

  // The write-back lands every byte of both planes once more
  CubeImage image;
  for (unsigned p = 0; p < 2; ++p)
    for (unsigned t = 0; t < 2; ++t)
      for (unsigned k = 0; k < 16; ++k) {
        CubeWrite data{config.record_address(0, p, t, k), false, {}};
        data.data.assign(cube.at(p, t, k).bytes.begin(), cube.at(p, t, k).bytes.end());
        image.apply(data);
        image.apply(CubeWrite{config.exponent_address(0, p, t, k), true, {cube.at(p, t, k).exponents}});
      }
  const Cube read_back = cube_from_image(config, 0, image);
  CHECK(read_back.at(1, 0, 7).bytes == cube.at(1, 0, 7).bytes);
  Backend::apply_write_back(config, 0, result.doppler, image);
  CHECK_EQ(image.size(), size_t(2 * 2 * 16 * 65));
  for (const auto& [address, value] : image.bytes()) CHECK_EQ(image.writes(address), 2u);
  const Cube doppler = cube_from_image(config, 0, image);
  CHECK(doppler.at(1, 1, 2).bytes == result.doppler.at(1, 1, 2).bytes);
  CHECK_EQ(doppler.at(1, 1, 2).exponents, result.doppler.at(1, 1, 2).exponents);
}

// CFAR

TEST(cfar_range_ca_and_edge_doubling) {
  BackendConfig config = small_config();
  config.range_mode = kCfarCa;
  config.range_scale = 3 * 256;  // pass above 3 times the estimate
  for (int j = 0; j < 2; ++j) {
    config.cfar_weight[j] = 16384;       // lagging, 1/4 each
    config.cfar_weight[16 + j] = 16384;  // leading
  }
  auto map = flat_map(config, 100);
  cell(map, config, 8, 5) = 301;
  cell(map, config, 11, 5) = 500;  // leading position 2 of row 8
  auto result = run_map(config, map);
  // lead = (100 + 500) / 4 = 150, lag = 50, CA 200: 301 * 256 > 200 * 768 fails
  CHECK_EQ(result.cell(8, 5).range_lead, 150u);
  CHECK_EQ(result.cell(8, 5).range_lag, 50u);
  CHECK_EQ(result.cell(8, 5).range_estimate, 200u);
  CHECK(!result.cell(8, 5).pass);

  // Row 0: lagging side dropped, lead 50 counts double
  map = flat_map(config, 100);
  cell(map, config, 0, 9) = 301;
  result = run_map(config, map);
  CHECK(result.cell(0, 9).lag_dropped && !result.cell(0, 9).lead_dropped);
  CHECK_EQ(result.cell(0, 9).range_estimate, 100u);
  CHECK(result.cell(0, 9).pass);
  CHECK_EQ(result.cell(0, 9).flags, 2);
  // Row 15: leading side dropped
  cell(map, config, 15, 3) = 299;
  result = run_map(config, map);
  CHECK(result.cell(15, 3).lead_dropped && !result.cell(15, 3).lag_dropped);
  CHECK_EQ(result.cell(15, 3).flags, 1);
  CHECK(!result.cell(15, 3).pass);  // 299 * 256 > 100 * 768 fails
  // Row 12 reaches row 15 exactly, so nothing drops
  CHECK(!result.cell(12, 3).lead_dropped);
  CHECK(result.cell(13, 3).lead_dropped);
  CHECK(!result.cell(3, 3).lag_dropped);
  CHECK(result.cell(2, 3).lag_dropped);

  // Detections carry the range arm's estimate and flags
  map = flat_map(config, 100);
  cell(map, config, 0, 9) = 301;
  result = run_map(config, map);
  CHECK_EQ(result.found.size(), size_t(1));
  CHECK_EQ(result.found[0].range_bin, 100u);
  CHECK_EQ(result.found[0].estimate, 100u);
  CHECK_EQ(result.found[0].flags, 2);
}

TEST(cfar_range_go_and_so) {
  BackendConfig config = small_config();
  config.range_scale = 256;
  for (int j = 0; j < 2; ++j) config.cfar_weight[j] = config.cfar_weight[16 + j] = 32768;
  config.cfar_weight[17] = 65535;  // leading position 2 at almost one
  auto map = flat_map(config, 10);
  cell(map, config, 7, 0) = 50;
  cell(map, config, 10, 0) = 80;  // leading position 2 of row 7
  cell(map, config, 4, 0) = 20;   // lagging position 2
  config.range_mode = kCfarGo;
  auto result = run_map(config, map);
  // lead = (10 * 32768 + 80 * 65535) >> 16 = 84, lag = (10 + 20) / 2 = 15
  CHECK_EQ(result.cell(7, 0).range_lead, 84u);
  CHECK_EQ(result.cell(7, 0).range_lag, 15u);
  CHECK_EQ(result.cell(7, 0).range_estimate, 84u);
  CHECK(!result.cell(7, 0).pass);
  config.range_mode = kCfarSo;
  result = run_map(config, map);
  CHECK_EQ(result.cell(7, 0).range_estimate, 15u);
  CHECK(result.cell(7, 0).pass);
}

TEST(cfar_doppler_modes_and_wrap) {
  BackendConfig config = small_config();
  config.doppler_scale = 2 * 256;
  auto map = flat_map(config, 10);
  cell(map, config, 5, 0) = 90;
  // Bins of the arm around bin 0 with Gd = 1, Td = 2: leading 2, 3 and
  // lagging 15, 14, across the wrap
  cell(map, config, 5, 14) = 40;
  cell(map, config, 5, 2) = 12;
  config.doppler_mode = kCfarCa;
  auto result = run_map(config, map);
  CHECK_EQ(result.cell(5, 0).doppler_lead, 22u);
  CHECK_EQ(result.cell(5, 0).doppler_lag, 50u);
  CHECK_EQ(result.cell(5, 0).doppler_estimate, 72u);
  CHECK(!result.cell(5, 0).pass);  // 90 > 144 fails
  config.doppler_mode = kCfarGo;
  CHECK_EQ(run_map(config, map).cell(5, 0).doppler_estimate, 50u);
  CHECK(!run_map(config, map).cell(5, 0).pass);
  config.doppler_mode = kCfarSo;
  CHECK_EQ(run_map(config, map).cell(5, 0).doppler_estimate, 22u);
  CHECK(run_map(config, map).cell(5, 0).pass);
  CHECK_EQ(run_map(config, map).found.size(), size_t(1));
  CHECK_EQ(run_map(config, map).found[0].estimate, 22u);
  CHECK_EQ(run_map(config, map).found[0].flags, 0);

  // The guard cells (bins 15 and 1) never count
  cell(map, config, 5, 15) = 1000;
  cell(map, config, 5, 1) = 1000;
  config.doppler_mode = kCfarCa;
  CHECK_EQ(run_map(config, map).cell(5, 0).doppler_estimate, 72u);
}

TEST(cfar_doppler_os_rank) {
  BackendConfig config = small_config();
  config.doppler_mode = kCfarOs;
  config.doppler_train = 3;  // six cells: leading 9, 10, 11 and lagging 5, 4, 3 of bin 7
  config.doppler_guard = 1;
  config.doppler_scale = 256;
  auto map = flat_map(config, 0);
  const uint32_t values[6] = {30, 7, 30, 12, 5, 60};
  const unsigned bins[6] = {9, 10, 11, 5, 4, 3};
  for (int n = 0; n < 6; ++n) cell(map, config, 2, bins[n]) = values[n];
  cell(map, config, 2, 7) = 31;
  const uint32_t sorted[6] = {5, 7, 12, 30, 30, 60};
  for (unsigned rank = 1; rank <= 6; ++rank) {
    config.os_rank = rank;
    const auto result = run_map(config, map);
    CHECK_EQ(result.cell(2, 7).doppler_estimate, uint64_t(sorted[rank - 1]));
    CHECK_EQ(result.cell(2, 7).pass, 31u > sorted[rank - 1]);
  }
}

TEST(cfar_both_arms_and_reported_estimate) {
  BackendConfig config = small_config();
  config.range_mode = kCfarCa;
  config.doppler_mode = kCfarCa;
  for (int j = 0; j < 2; ++j) config.cfar_weight[j] = config.cfar_weight[16 + j] = 16384;
  config.range_scale = 4 * 256;
  config.doppler_scale = 256;
  auto map = flat_map(config, 10);
  cell(map, config, 8, 8) = 45;
  // Doppler arm: 40 < 45 passes. Range arm: 10 * 4 = 40 < 45 passes
  auto result = run_map(config, map);
  CHECK(result.cell(8, 8).pass);
  CHECK_EQ(result.found.size(), size_t(1));
  CHECK_EQ(result.found[0].estimate, 40u);  // the Doppler arm's
  cell(map, config, 10, 8) = 30;  // range lead (30 + 10) / 4 = 10, lag 5: 15 * 4 = 60 > 45
  result = run_map(config, map);
  CHECK(result.cell(8, 8).doppler_pass && !result.cell(8, 8).range_pass && !result.cell(8, 8).pass);

  // Both arms off: every cell passes and only local maxima are kept. The
  // zero background is a plateau, so its first cell in scan order is one.
  config.range_mode = kCfarOff;
  config.doppler_mode = kCfarOff;
  map = flat_map(config, 0);
  cell(map, config, 3, 3) = 1;
  result = run_map(config, map);
  CHECK(result.cell(0, 0).pass);
  CHECK_EQ(result.found.size(), size_t(2));
  CHECK_EQ(result.found[0].row, 15u);
  CHECK_EQ(result.found[0].doppler_bin, 0u);
  CHECK_EQ(result.found[0].power, 0u);
  CHECK_EQ(result.found[1].row, 3u);
  CHECK_EQ(result.found[1].estimate, 0u);
}

// LOCAL MAXIMUM AND LIST

TEST(local_max_tie_across_the_doppler_wrap) {
  BackendConfig config = peak_config();
  auto map = flat_map(config, 0);
  cell(map, config, 6, 15) = kMapWordMax;
  cell(map, config, 6, 0) = kMapWordMax;
  const auto result = run_map(config, map);
  CHECK_EQ(result.found.size(), size_t(1));
  CHECK_EQ(result.found[0].doppler_bin, 0u);
  CHECK_EQ(result.found[0].row, 6u);
  CHECK(!result.cell(6, 15).local_max);
}

TEST(local_max_plateau_and_rows) {
  BackendConfig config = peak_config();
  auto map = flat_map(config, 0);
  for (unsigned row = 5; row <= 7; ++row)
    for (unsigned bin = 3; bin <= 5; ++bin) cell(map, config, row, bin) = 9;
  auto result = run_map(config, map);
  // The earliest cell in scan order is the largest row and smallest bin
  CHECK_EQ(result.found.size(), size_t(1));
  CHECK_EQ(result.found[0].row, 7u);
  CHECK_EQ(result.found[0].doppler_bin, 3u);

  // Equal cells in neighbouring rows: the larger row wins
  map = flat_map(config, 0);
  cell(map, config, 0, 8) = 4;
  cell(map, config, 1, 9) = 4;
  result = run_map(config, map);
  CHECK_EQ(result.found.size(), size_t(1));
  CHECK_EQ(result.found[0].row, 1u);
  // Row 15 and row 0 have no neighbour outside the map
  map = flat_map(config, 0);
  cell(map, config, 15, 0) = 2;
  cell(map, config, 0, 15) = 2;
  result = run_map(config, map);
  CHECK_EQ(result.found.size(), size_t(2));
  CHECK_EQ(result.found[0].row, 15u);
}

TEST(list_at_m_and_m_plus_one) {
  BackendConfig config = peak_config();
  config.list_depth = 5;
  auto map = flat_map(config, 0);
  // Isolated peaks in scan order: rows 14, 11, 8, 5, 2 at bin 4
  for (unsigned row : {14u, 11u, 8u, 5u, 2u}) cell(map, config, row, 4) = 100 + row;
  auto result = run_map(config, map);
  CHECK_EQ(result.found.size(), size_t(5));
  CHECK_EQ(result.list.size(), size_t(5));
  CHECK_EQ(result.overwritten, 0u);
  CHECK(!result.list_overflow());
  CHECK_EQ(result.list[0].row, 14u);

  cell(map, config, 0, 10) = 7;  // a sixth, last in scan order
  result = run_map(config, map);
  CHECK_EQ(result.found.size(), size_t(6));
  CHECK_EQ(result.list.size(), size_t(5));
  CHECK_EQ(result.overwritten, 1u);
  CHECK(result.list_overflow());
  CHECK_EQ(result.list[0].row, 11u);  // the farthest was overwritten
  CHECK_EQ(result.list[4].row, 0u);
  FrameFacts facts;
  const auto header = result.header(config, facts);
  CHECK_EQ(header[12], 5);
  CHECK_EQ(header[15], 8);
  CHECK_EQ(header[16], 1);

  config.list_depth = 1;
  result = run_map(config, map);
  CHECK_EQ(result.list.size(), size_t(1));
  CHECK_EQ(result.overwritten, 5u);
  CHECK_EQ(result.list[0].doppler_bin, 10u);
}

// FORMATS

TEST(detection_record_and_list_header_bytes) {
  Detection detection;
  detection.range_bin = 0x1234;
  detection.doppler_bin = 0xAB;
  detection.power = 0xFEDCBA;
  detection.flags = 3;
  detection.estimate = 0x89ABCDEF;
  const auto bytes = detection.bytes();
  const uint8_t expected[12] = {0x34, 0x12, 0xAB, 0x00, 0xBA, 0xDC, 0xFE, 0x03, 0xEF, 0xCD, 0xAB, 0x89};
  for (int n = 0; n < 12; ++n) CHECK_EQ(bytes[n], expected[n]);
  for (unsigned n = 12; n < kDetectionBytes; ++n) CHECK_EQ(bytes[n], 0);

  BackendConfig config = small_config();
  config.first_bin = 0x155;
  config.bin_count = 0x2A;
  config.num_slots = 12;
  config.log2_chirps = 8;
  BackendResult result;
  result.list.resize(3);
  FrameFacts facts;
  facts.frame = 0x01020304;
  facts.timestamp = 0x1122334455667788ull;
  facts.generation = 0x9C;
  facts.bad = true;
  facts.frame_overrun = true;
  const auto header = result.header(config, facts);
  const uint8_t head[26] = {0x04, 0x03, 0x02, 0x01, 0x88, 0x77, 0x66, 0x55, 0x44, 0x33, 0x22, 0x11, 3, 0,
                            0x9C, 0x05, 0, 0, 0, 0, 0x55, 0x01, 0x2A, 0x00, 12, 8};
  for (int n = 0; n < 26; ++n) CHECK_EQ(header[n], head[n]);
  for (unsigned n = 26; n < kListHeaderBytes; ++n) CHECK_EQ(header[n], 0);

  const auto writes = Backend::list_writes(config, 1, result, facts);
  CHECK_EQ(writes.size(), size_t(4));
  CHECK_EQ(writes[0].address, config.list_base[1] + 32);
  CHECK_EQ(writes[2].address, config.list_base[1] + 96);
  CHECK_EQ(writes[3].address, config.list_base[1]);
}
