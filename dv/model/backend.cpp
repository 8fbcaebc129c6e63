#include "backend.h"

#include <algorithm>
#include <stdexcept>

namespace ctg::model {

namespace {

constexpr unsigned kMaxDecodeExponent = 8;

void put_le(uint8_t* bytes, uint64_t value, unsigned count) {
  for (unsigned n = 0; n < count; ++n) bytes[n] = uint8_t(value >> (8 * n));
}

// Decoded value of one mantissa byte, an exponent above 8 taken as 8
int64_t decoded(uint8_t mantissa, unsigned exponent) {
  return int64_t(int8_t(mantissa)) * (int64_t(1) << std::min(exponent, kMaxDecodeExponent));
}

uint64_t combine(unsigned mode, uint64_t lead, uint64_t lag) {
  switch (mode) {
    case kCfarCa: return lead + lag;
    case kCfarGo: return std::max(lead, lag);
    default: return std::min(lead, lag);
  }
}

}  // namespace

// CONFIGURATION

BackendConfig::BackendConfig() {
  doppler_window.fill(32768);
  cfar_weight.fill(0);
  calibration.fill(0);
  steering.assign(kSteeringEntries, 0);
  tdm_step.fill(0);
}

BackendConfig BackendConfig::from(const Config& config) {
  BackendConfig be;
  be.num_slots = config.num_slots;
  be.log2_chirps = config.log2_chirps;
  be.first_bin = config.first_bin;
  be.bin_count = config.bin_count;
  be.enable = config.backend_enable;
  be.window_en = config.doppler_window_en;
  be.doppler_shift = config.doppler_shift;
  be.nci_shift = config.nci_shift;
  be.range_mode = config.range_mode;
  be.doppler_mode = config.doppler_mode;
  be.os_rank = config.os_rank;
  be.range_guard = config.range_guard;
  be.range_train = config.range_train;
  be.doppler_guard = config.doppler_guard;
  be.doppler_train = config.doppler_train;
  be.range_scale = config.range_scale;
  be.doppler_scale = config.doppler_scale;
  be.list_depth = config.list_depth;
  for (int b = 0; b < 2; ++b) {
    be.cube_mant[b] = config.cube_mant[b];
    be.cube_exp[b] = config.cube_exp[b];
    be.list_base[b] = config.list_base[b];
  }
  std::copy(std::begin(config.doppler_window), std::end(config.doppler_window), be.doppler_window.begin());
  std::copy(std::begin(config.cfar_weight), std::end(config.cfar_weight), be.cfar_weight.begin());
  be.aoa_enable = config.aoa_enable;
  be.beam_shift = config.beam_shift;
  be.az_count = config.az_count;
  be.el_count = config.el_count;
  std::copy(std::begin(config.calibration), std::end(config.calibration), be.calibration.begin());
  be.steering = config.steering;
  std::copy(std::begin(config.tdm_step), std::end(config.tdm_step), be.tdm_step.begin());
  return be;
}

std::string BackendConfig::check() const {
  if (num_slots < 1 || num_slots > 12) return "NUM_SLOTS outside 1 to 12";
  if (log2_chirps < 4 || log2_chirps > 8) return "LOG2_CHIRPS outside 4 to 8";
  if (bin_count % 2 != 0 || bin_count < 2) return "BIN_COUNT odd or below 2";
  if (doppler_shift > log2_chirps + 1) return "DOPPLER_SHIFT above LOG2_CHIRPS + 1";
  if (list_depth < 1 || list_depth > 1024) return "M outside 1 to 1,024";
  if (range_mode != kCfarOff) {
    if (range_train < 1) return "Tr below 1";
    if (range_guard + range_train > 16) return "Gr + Tr above 16";
    if (bin_count < 2 * (range_guard + range_train) + 1) return "BIN_COUNT below 2 (Gr + Tr) + 1";
  }
  if (aoa_enable) {
    if (az_count < 1 || el_count < 1) return "AZ_COUNT or EL_COUNT zero";
    if (az_count * el_count > kSteeringVectors) return "AZ_COUNT x EL_COUNT above 512";
  }
  if (doppler_mode > kCfarOs) return "DOPPLER_MODE above 4";
  if (doppler_mode != kCfarOff) {
    if (doppler_train < 1) return "Td below 1";
    if (doppler_guard + doppler_train > 16) return "Gd + Td above 16";
    if (2 * (doppler_guard + doppler_train) + 1 > chirps()) return "2 (Gd + Td) + 1 above Nc";
    if (doppler_mode == kCfarOs && (os_rank < 1 || os_rank > 2 * doppler_train)) return "OS_RANK outside 1 to 2 Td";
  }
  return "";
}

// CUBES

Cube::Cube(const BackendConfig& config)
    : pairs(config.pairs()), slots(config.num_slots), loops(config.chirps()),
      records(size_t(pairs) * slots * loops) {}

Cube cube_from_memory(const BackendConfig& config, unsigned buffer, const MemoryRead& read) {
  Cube cube(config);
  for (unsigned p = 0; p < cube.pairs; ++p)
    for (unsigned t = 0; t < cube.slots; ++t)
      for (unsigned k = 0; k < cube.loops; ++k) {
        Record& record = cube.at(p, t, k);
        const uint64_t base = config.record_address(buffer, p, t, k);
        for (int n = 0; n < kRecordBytes; ++n) record.bytes[n] = read(base + n);
        record.exponents = read(config.exponent_address(buffer, p, t, k));
      }
  return cube;
}

Cube cube_from_image(const BackendConfig& config, unsigned buffer, const CubeImage& image) {
  return cube_from_memory(config, buffer, [&image](uint64_t address) {
    if (!image.has(address)) throw std::runtime_error("backend: cube byte never written");
    return image.byte(address);
  });
}

Cube cube_from_chirps(const BackendConfig& config, const std::vector<std::vector<Record>>& chirp_records) {
  Cube cube(config);
  if (chirp_records.size() != size_t(cube.slots) * cube.loops)
    throw std::runtime_error("backend: chirp count differs from S Nc");
  for (unsigned k = 0; k < cube.loops; ++k)
    for (unsigned t = 0; t < cube.slots; ++t) {
      const std::vector<Record>& records = chirp_records[size_t(k) * cube.slots + t];
      if (records.size() != cube.pairs) throw std::runtime_error("backend: record count differs from R / 2");
      for (unsigned p = 0; p < cube.pairs; ++p) cube.at(p, t, k) = records[p];
    }
  return cube;
}

// DOPPLER TRANSFORM

int32_t Backend::doppler_scale(int64_t value, int exponent, unsigned shift) {
  const int s = exponent - int(shift);
  const int64_t scaled = s >= 0 ? value * (int64_t(1) << s) : StreamingFft::rnd(value, unsigned(-s));
  return int32_t(StreamingFft::sat(scaled, 16));
}

std::vector<Complex64> Backend::channel_input(const BackendConfig& config, const Cube& range_cube, unsigned pair,
                                              unsigned slot, unsigned bin, unsigned lane) {
  std::vector<Complex64> u(config.chirps());
  for (unsigned k = 0; k < config.chirps(); ++k) {
    const Record& record = range_cube.at(pair, slot, k);
    const unsigned exponent = bin == 0 ? (record.exponents & 0xf) : (record.exponents >> 4);
    const unsigned offset = 32 * bin + 2 * lane;
    u[k] = {decoded(record.bytes[offset], exponent), decoded(record.bytes[offset + 1], exponent)};
  }
  return u;
}

DopplerChannel Backend::doppler(const BackendConfig& config, const std::vector<Complex64>& input) {
  const unsigned loops = config.chirps();
  if (input.size() != loops) throw std::runtime_error("backend: channel length differs from Nc");
  DopplerChannel channel;
  channel.input = input;

  // Hint before the window
  uint64_t hint = 0;
  for (const Complex64& z : input)
    hint |= uint64_t(StreamingFft::magnitude(z.re)) | uint64_t(StreamingFft::magnitude(z.im));
  channel.hint = uint32_t(hint);

  // Window
  channel.window = input;
  if (config.window_en) {
    for (unsigned k = 0; k < loops; ++k) {
      const int64_t w = std::min<int64_t>(config.doppler_window[k], 32768);
      channel.window[k] = {StreamingFft::rnd(input[k].re * w, 15), StreamingFft::rnd(input[k].im * w, 15)};
    }
  }

  // Transform and Doppler scale
  const StreamingFft::Result result = StreamingFft::transform(channel.window, config.log2_chirps, channel.hint);
  channel.bins = result.bins;
  channel.exponent = result.bin_exponent;
  channel.scaled.resize(loops);
  for (unsigned d = 0; d < loops; ++d) {
    channel.scaled[d] = {doppler_scale(result.bins[d].re, result.bin_exponent[d], config.doppler_shift),
                         doppler_scale(result.bins[d].im, result.bin_exponent[d], config.doppler_shift)};
  }
  return channel;
}

uint32_t Backend::map_word(uint64_t sum, unsigned nci_shift) {
  return uint32_t(std::min<uint64_t>(sum >> nci_shift, kMapWordMax));
}

// CFAR

std::vector<CfarCell> Backend::cfar(const BackendConfig& config, const std::vector<uint32_t>& map) {
  const unsigned rows = config.bin_count;
  const unsigned bins = config.chirps();
  if (map.size() != size_t(rows) * bins) throw std::runtime_error("backend: map size differs from R Nc");
  auto at = [&](unsigned row, unsigned bin) { return uint64_t(map[size_t(row) * bins + bin]); };
  std::vector<CfarCell> cells(map.size());

  for (unsigned i = 0; i < rows; ++i) {
    for (unsigned d = 0; d < bins; ++d) {
      CfarCell& cell = cells[size_t(i) * bins + d];
      cell.power = uint32_t(at(i, d));
      const uint64_t cut = uint64_t(cell.power) * 256;

      // Range arm
      if (config.range_mode != kCfarOff) {
        const unsigned reach = config.range_guard + config.range_train;
        cell.lead_dropped = i + reach > rows - 1;
        cell.lag_dropped = int(i) - int(reach) < 0;
        uint64_t lead = 0, lag = 0;
        for (unsigned j = 1; j <= config.range_train; ++j) {
          if (!cell.lead_dropped) lead += uint64_t(config.cfar_weight[16 + j - 1]) * at(i + config.range_guard + j, d);
          if (!cell.lag_dropped) lag += uint64_t(config.cfar_weight[j - 1]) * at(i - config.range_guard - j, d);
        }
        lead >>= 16;
        lag >>= 16;
        if (cell.lead_dropped) lead = lag;
        if (cell.lag_dropped) lag = lead;
        cell.range_lead = lead;
        cell.range_lag = lag;
        cell.range_estimate = combine(config.range_mode, lead, lag);
        cell.range_pass = cut > cell.range_estimate * config.range_scale;
        cell.flags = uint8_t((cell.lead_dropped ? 1 : 0) | (cell.lag_dropped ? 2 : 0));
      }

      // Doppler arm, wrapping
      if (config.doppler_mode != kCfarOff) {
        const unsigned train = config.doppler_train;
        std::vector<uint64_t> arm;
        uint64_t lead = 0, lag = 0;
        for (unsigned j = 1; j <= train; ++j) {
          const uint64_t ahead = at(i, (d + config.doppler_guard + j) % bins);
          const uint64_t behind = at(i, (d + bins * 2 - config.doppler_guard - j) % bins);
          lead += ahead;
          lag += behind;
          arm.push_back(ahead);
          arm.push_back(behind);
        }
        if (config.doppler_mode == kCfarOs) {
          std::sort(arm.begin(), arm.end());
          cell.doppler_estimate = arm[config.os_rank - 1];
        } else {
          cell.doppler_lead = lead;
          cell.doppler_lag = lag;
          cell.doppler_estimate = combine(config.doppler_mode, lead, lag);
        }
        cell.doppler_pass = cut > cell.doppler_estimate * config.doppler_scale;
      }

      cell.pass = cell.range_pass && cell.doppler_pass;
      cell.estimate = uint32_t(config.doppler_mode != kCfarOff ? cell.doppler_estimate
                               : config.range_mode != kCfarOff ? cell.range_estimate
                                                               : 0);
    }
  }
  return cells;
}

bool Backend::local_max(const std::vector<uint32_t>& map, unsigned rows, unsigned bins, unsigned row, unsigned bin) {
  const uint32_t centre = map[size_t(row) * bins + bin];
  for (int dr = -1; dr <= 1; ++dr) {
    const int r = int(row) + dr;
    if (r < 0 || r >= int(rows)) continue;
    for (int db = -1; db <= 1; ++db) {
      if (dr == 0 && db == 0) continue;
      const unsigned b = (bin + bins + unsigned(db + 1) - 1) % bins;
      const uint32_t neighbour = map[size_t(r) * bins + b];
      // Scan order: larger rows first, then smaller bin indices
      const bool earlier = r > int(row) || (r == int(row) && b < bin);
      if (earlier ? !(neighbour < centre) : !(neighbour <= centre)) return false;
    }
  }
  return true;
}

void Backend::detect(const BackendConfig& config, BackendResult& result) {
  const unsigned rows = config.bin_count;
  const unsigned bins = config.chirps();
  result.rows = rows;
  result.bins = bins;
  result.cells = cfar(config, result.map);
  result.found.clear();
  for (size_t n = 0; n < result.map.size(); ++n) {
    const unsigned i = scan_row(config, n);
    const unsigned d = scan_bin(config, n);
    CfarCell& cell = result.cells[size_t(i) * bins + d];
    cell.local_max = local_max(result.map, rows, bins, i, d);
    cell.detection = cell.pass && cell.local_max;
    if (!cell.detection) continue;
    Detection detection;
    detection.row = i;
    detection.range_bin = config.first_bin + i;
    detection.doppler_bin = d;
    detection.power = cell.power;
    detection.flags = cell.flags;
    detection.estimate = cell.estimate;
    result.found.push_back(detection);
  }

  // M-deep list, overwriting the oldest
  const size_t kept = std::min<size_t>(result.found.size(), config.list_depth);
  result.list.assign(result.found.end() - kept, result.found.end());
  result.overwritten = uint32_t(result.found.size() - kept);
}

// FRAME

BackendResult Backend::frame(const BackendConfig& config, const Cube& range_cube) {
  const std::string refused = config.check();
  if (!refused.empty()) throw std::runtime_error("backend: " + refused);
  if (range_cube.pairs != config.pairs() || range_cube.slots != config.num_slots || range_cube.loops != config.chirps())
    throw std::runtime_error("backend: cube shape differs from the configuration");
  const unsigned bins = config.chirps();
  BackendResult result;
  result.rows = config.bin_count;
  result.bins = bins;
  result.doppler = Cube(config);
  result.sums.assign(size_t(config.bin_count) * bins, 0);
  result.scaled.assign(size_t(config.pairs()) * config.num_slots * bins * 64, 0);

  for (unsigned p = 0; p < config.pairs(); ++p) {
    for (unsigned t = 0; t < config.num_slots; ++t) {
      // 32 channels of the segment, groups of bins 2p and 2p + 1
      std::vector<Group> even(bins), odd(bins);
      for (unsigned b = 0; b < 2; ++b) {
        for (unsigned r = 0; r < unsigned(kLanes); ++r) {
          const DopplerChannel channel = doppler(config, channel_input(config, range_cube, p, t, b, r));
          for (unsigned d = 0; d < bins; ++d) {
            const Complex64& z = channel.scaled[d];
            Group& group = b == 0 ? even[d] : odd[d];
            group.i[r] = int32_t(z.re);
            group.q[r] = int32_t(z.im);
            result.sums[size_t(2 * p + b) * bins + d] += uint64_t(z.re * z.re + z.im * z.im);
            const size_t at = 2 * ((config.record_index(p, t, d)) * 32 + 16 * b + r);
            result.scaled[at] = int16_t(z.re);
            result.scaled[at + 1] = int16_t(z.im);
          }
        }
      }

      // Write-back records
      for (unsigned d = 0; d < bins; ++d) result.doppler.at(p, t, d) = BfpCodec::encode(even[d], odd[d]);
    }
  }

  result.map.resize(result.sums.size());
  for (size_t n = 0; n < result.sums.size(); ++n) result.map[n] = map_word(result.sums[n], config.nci_shift);
  detect(config, result);
  Angle::apply(config, result.doppler, result.list);
  return result;
}

// RECORDS AND MEMORY

std::array<uint8_t, kDetectionBytes> Detection::bytes() const {
  std::array<uint8_t, kDetectionBytes> out{};
  put_le(&out[0], range_bin, 2);
  put_le(&out[2], doppler_bin, 2);
  put_le(&out[4], power, 3);
  out[7] = flags;
  put_le(&out[8], estimate, 4);
  put_le(&out[12], azimuth, 2);
  put_le(&out[14], elevation, 2);
  put_le(&out[16], beam_power, 4);
  for (unsigned n = 0; n < 4; ++n) put_le(&out[20 + 3 * n], neighbours[n], 3);
  return out;
}

std::array<uint8_t, kListHeaderBytes> BackendResult::header(const BackendConfig& config, const FrameFacts& facts) const {
  std::array<uint8_t, kListHeaderBytes> out{};
  put_le(&out[0], facts.frame, 4);
  put_le(&out[4], facts.timestamp, 8);
  put_le(&out[12], list.size(), 2);
  out[14] = facts.generation;
  out[15] = uint8_t((facts.bad ? 1 : 0) | (facts.chirp_overrun ? 2 : 0) | (facts.frame_overrun ? 4 : 0) |
                    (list_overflow() ? 8 : 0));
  put_le(&out[16], overwritten, 4);
  put_le(&out[20], config.first_bin, 2);
  put_le(&out[22], config.bin_count, 2);
  out[24] = uint8_t(config.num_slots);
  out[25] = uint8_t(config.log2_chirps);
  return out;
}

std::vector<CubeWrite> Backend::write_back(const BackendConfig& config, unsigned buffer, const Cube& doppler) {
  std::vector<CubeWrite> writes;
  for (unsigned p = 0; p < doppler.pairs; ++p)
    for (unsigned t = 0; t < doppler.slots; ++t)
      for (unsigned d = 0; d < doppler.loops; ++d) {
        const Record& record = doppler.at(p, t, d);
        CubeWrite data;
        data.address = config.record_address(buffer, p, t, d);
        data.data.assign(record.bytes.begin(), record.bytes.end());
        writes.push_back(std::move(data));
        CubeWrite exponent;
        exponent.address = config.exponent_address(buffer, p, t, d);
        exponent.exponent = true;
        exponent.data = {record.exponents};
        writes.push_back(std::move(exponent));
      }
  return writes;
}

void Backend::apply_write_back(const BackendConfig& config, unsigned buffer, const Cube& doppler, CubeImage& image) {
  for (const CubeWrite& write : write_back(config, buffer, doppler)) image.apply(write);
}

std::vector<CubeWrite> Backend::list_writes(const BackendConfig& config, unsigned buffer, const BackendResult& result,
                                            const FrameFacts& facts) {
  std::vector<CubeWrite> writes;
  const uint64_t base = config.list_base[buffer];
  for (size_t n = 0; n < result.list.size(); ++n) {
    CubeWrite write;
    write.address = base + 32 + 32 * n;
    const auto bytes = result.list[n].bytes();
    write.data.assign(bytes.begin(), bytes.end());
    writes.push_back(std::move(write));
  }
  CubeWrite header;
  header.address = base;
  const auto bytes = result.header(config, facts);
  header.data.assign(bytes.begin(), bytes.end());
  writes.push_back(std::move(header));
  return writes;
}

}  // namespace ctg::model
