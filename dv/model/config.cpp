#include "config.h"

#include <cstdio>
#include <fstream>
#include <sstream>
#include <stdexcept>

#include "backend.h"

namespace ctg::model {

namespace {

// REGISTER ADDRESSES
constexpr uint32_t kFrameSize = 0x100;
constexpr uint32_t kFramePeriod = 0x104;
constexpr uint32_t kFrameLimit = 0x108;
constexpr uint32_t kTimingCtrl = 0x10C;
constexpr uint32_t kSyncTimeout = 0x110;
constexpr uint32_t kProfileBase = 0x120;
constexpr uint32_t kSlotBase = 0x160;
constexpr uint32_t kBlockStride = 16;
constexpr uint32_t kAdcCtrl = 0x220;
constexpr uint32_t kDcOffset = 0x240;
constexpr uint32_t kIfmCtrl = 0x280;
constexpr uint32_t kIfmMin = 0x284;
constexpr uint32_t kRangeCtrl = 0x290;
constexpr uint32_t kRangeSel = 0x294;
constexpr uint32_t kOutDstLo = 0x2A0;
constexpr uint32_t kOutDstHi = 0x2A4;
constexpr uint32_t kOutSrcLo = 0x2A8;
constexpr uint32_t kOutSrcHi = 0x2AC;
constexpr uint32_t kOutEthertype = 0x2B0;
constexpr uint32_t kOutPairs = 0x2B4;
constexpr uint32_t kCubeBase = 0x2C0;  // A_MANT, A_EXP, B_MANT, B_EXP, two words each
constexpr uint32_t kBackend = 0x300;
constexpr uint32_t kDopplerCtrl = 0x304;
constexpr uint32_t kCfarCtrl = 0x310;
constexpr uint32_t kCfarRange = 0x314;
constexpr uint32_t kCfarDoppler = 0x318;
constexpr uint32_t kCfarScale = 0x31C;
constexpr uint32_t kListDepth = 0x320;
constexpr uint32_t kListBase = 0x328;  // LIST_A_BASE, LIST_B_BASE, two words each
constexpr uint32_t kAoaCtrl = 0x340;
constexpr uint32_t kAoaGrid = 0x344;

uint32_t bits(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((high - low + 1 == 32) ? 0xffffffffu : ((1u << (high - low + 1)) - 1));
}

uint64_t& cube_base(Config& config, unsigned index) {
  switch (index) {
    case 0: return config.cube_mant[0];
    case 1: return config.cube_exp[0];
    case 2: return config.cube_mant[1];
    default: return config.cube_exp[1];
  }
}

}  // namespace

Config::Config() {
  for (int t = 0; t < kSlots; ++t) slot[t].tx_enable = uint16_t(1u << t);
  for (auto& entry : range_window) entry = 32768;
  for (auto& entry : taper) entry = 0;
  for (auto& entry : doppler_window) entry = 32768;
  for (auto& entry : cfar_weight) entry = 0;
  for (auto& entry : calibration) entry = 0;
  steering.assign(2 * kSteeringTableEntries, 0);
  for (auto& entry : tdm_step) entry = 0;
}

void Config::write_register(uint32_t address, uint32_t value) {
  if (address == kFrameSize) {
    num_slots = bits(value, 3, 0);
    log2_chirps = bits(value, 11, 8);
    log2_fft = bits(value, 19, 16);
    decim = bits(value, 25, 24);
  } else if (address == kFramePeriod) {
    frame_period = value;
  } else if (address == kFrameLimit) {
    frame_limit = value;
  } else if (address == kTimingCtrl) {
    dither_en = bits(value, 0, 0);
    slave = bits(value, 1, 1);
    sync_out_en = bits(value, 2, 2);
    dither_seed = uint16_t(bits(value, 31, 16));
  } else if (address == kSyncTimeout) {
    sync_timeout = value;
  } else if (address >= kProfileBase && address < kProfileBase + kProfiles * kBlockStride) {
    Profile& entry = profile[(address - kProfileBase) / kBlockStride];
    const uint16_t field = uint16_t(bits(value, 15, 0));
    switch ((address - kProfileBase) % kBlockStride) {
      case 0x0: entry.idle = field; break;
      case 0x4: entry.ramp_len = field; break;
      case 0x8: entry.adc_start = field; break;
      default: entry.tx_lead = field; break;
    }
  } else if (address >= kSlotBase && address < kSlotBase + kSlots * kBlockStride) {
    Slot& entry = slot[(address - kSlotBase) / kBlockStride];
    switch ((address - kSlotBase) % kBlockStride) {
      case 0x0:
        entry.tx_enable = uint16_t(bits(value, 11, 0));
        entry.profile = uint8_t(bits(value, 17, 16));
        break;
      case 0x4:
        for (int x = 0; x < 5; ++x) entry.phase[x] = uint8_t(bits(value, 6 * x + 5, 6 * x));
        break;
      case 0x8:
        for (int x = 5; x < 10; ++x) entry.phase[x] = uint8_t(bits(value, 6 * (x - 5) + 5, 6 * (x - 5)));
        break;
      default:
        for (int x = 10; x < 12; ++x) entry.phase[x] = uint8_t(bits(value, 6 * (x - 10) + 5, 6 * (x - 10)));
        break;
    }
  } else if (address == kAdcCtrl) {
    dc_mode = bits(value, 1, 0);
    dc_shift = bits(value, 12, 8);
  } else if (address >= kDcOffset && address < kDcOffset + 4 * kLanes) {
    const unsigned lane = (address - kDcOffset) / 4;
    dc_offset_i[lane] = int16_t(bits(value, 15, 0));
    dc_offset_q[lane] = int16_t(bits(value, 31, 16));
  } else if (address == kIfmCtrl) {
    ifm_enable = bits(value, 0, 0);
    ifm_avg_shift = bits(value, 7, 4);
    ifm_factor = bits(value, 15, 8);
    ifm_guard = bits(value, 19, 16);
    ifm_taper_len = bits(value, 28, 24);
  } else if (address == kIfmMin) {
    ifm_min = uint16_t(bits(value, 15, 0));
  } else if (address == kRangeCtrl) {
    window_en = bits(value, 0, 0);
    range_shift = bits(value, 7, 4);
  } else if (address == kRangeSel) {
    first_bin = bits(value, 9, 0);
    bin_count = bits(value, 26, 16);
  } else if (address == kOutDstLo) {
    mac_dst = (mac_dst & 0xffff00000000ull) | value;
  } else if (address == kOutDstHi) {
    mac_dst = (mac_dst & 0xffffffffull) | (uint64_t(bits(value, 15, 0)) << 32);
  } else if (address == kOutSrcLo) {
    mac_src = (mac_src & 0xffff00000000ull) | value;
  } else if (address == kOutSrcHi) {
    mac_src = (mac_src & 0xffffffffull) | (uint64_t(bits(value, 15, 0)) << 32);
  } else if (address == kOutEthertype) {
    ethertype = uint16_t(bits(value, 15, 0));
  } else if (address == kOutPairs) {
    packet_pairs = bits(value, 6, 0);
  } else if (address >= kCubeBase && address < kCubeBase + 32) {
    uint64_t& base = cube_base(*this, (address - kCubeBase) / 8);
    if ((address - kCubeBase) % 8 == 0) {
      base = (base & 0xff00000000ull) | (value & 0xfffff000u);
    } else {
      base = (base & 0xffffffffull) | (uint64_t(bits(value, 7, 0)) << 32);
    }
  } else if (address == kBackend) {
    backend_enable = bits(value, 0, 0);
  } else if (address == kDopplerCtrl) {
    doppler_window_en = bits(value, 0, 0);
    doppler_shift = bits(value, 11, 8);
    nci_shift = bits(value, 20, 16);
  } else if (address == kCfarCtrl) {
    range_mode = bits(value, 1, 0);
    doppler_mode = bits(value, 6, 4);
    os_rank = bits(value, 13, 8);
  } else if (address == kCfarRange) {
    range_guard = bits(value, 4, 0);
    range_train = bits(value, 12, 8);
  } else if (address == kCfarDoppler) {
    doppler_guard = bits(value, 4, 0);
    doppler_train = bits(value, 12, 8);
  } else if (address == kCfarScale) {
    range_scale = uint16_t(bits(value, 15, 0));
    doppler_scale = uint16_t(bits(value, 31, 16));
  } else if (address == kListDepth) {
    list_depth = bits(value, 10, 0);
  } else if (address >= kListBase && address < kListBase + 16) {
    uint64_t& base = list_base[(address - kListBase) / 8];
    if ((address - kListBase) % 8 == 0) {
      base = (base & 0xff00000000ull) | (value & 0xffffffe0u);
    } else {
      base = (base & 0xffffffffull) | (uint64_t(bits(value, 7, 0)) << 32);
    }
  } else if (address == kAoaCtrl) {
    aoa_enable = bits(value, 0, 0);
    beam_shift = bits(value, 12, 8);
  } else if (address == kAoaGrid) {
    az_count = bits(value, 9, 0);
    el_count = bits(value, 25, 16);
  } else {
    throw std::runtime_error("config: no shadow register at " + std::to_string(address));
  }
}

uint32_t Config::read_register(uint32_t address) const {
  if (address == kFrameSize) return num_slots | (log2_chirps << 8) | (log2_fft << 16) | (decim << 24);
  if (address == kFramePeriod) return frame_period;
  if (address == kFrameLimit) return frame_limit;
  if (address == kTimingCtrl)
    return uint32_t(dither_en) | (uint32_t(slave) << 1) | (uint32_t(sync_out_en) << 2) |
           (uint32_t(dither_seed) << 16);
  if (address == kSyncTimeout) return sync_timeout;
  if (address >= kProfileBase && address < kProfileBase + kProfiles * kBlockStride) {
    const Profile& entry = profile[(address - kProfileBase) / kBlockStride];
    switch ((address - kProfileBase) % kBlockStride) {
      case 0x0: return entry.idle;
      case 0x4: return entry.ramp_len;
      case 0x8: return entry.adc_start;
      default: return entry.tx_lead;
    }
  }
  if (address >= kSlotBase && address < kSlotBase + kSlots * kBlockStride) {
    const Slot& entry = slot[(address - kSlotBase) / kBlockStride];
    uint32_t value = 0;
    switch ((address - kSlotBase) % kBlockStride) {
      case 0x0: return entry.tx_enable | (uint32_t(entry.profile) << 16);
      case 0x4:
        for (int x = 0; x < 5; ++x) value |= uint32_t(entry.phase[x] & 63) << (6 * x);
        return value;
      case 0x8:
        for (int x = 5; x < 10; ++x) value |= uint32_t(entry.phase[x] & 63) << (6 * (x - 5));
        return value;
      default:
        for (int x = 10; x < 12; ++x) value |= uint32_t(entry.phase[x] & 63) << (6 * (x - 10));
        return value;
    }
  }
  if (address == kAdcCtrl) return dc_mode | (dc_shift << 8);
  if (address >= kDcOffset && address < kDcOffset + 4 * kLanes) {
    const unsigned lane = (address - kDcOffset) / 4;
    return uint16_t(dc_offset_i[lane]) | (uint32_t(uint16_t(dc_offset_q[lane])) << 16);
  }
  if (address == kIfmCtrl)
    return uint32_t(ifm_enable) | (ifm_avg_shift << 4) | (ifm_factor << 8) | (ifm_guard << 16) |
           (ifm_taper_len << 24);
  if (address == kIfmMin) return ifm_min;
  if (address == kRangeCtrl) return uint32_t(window_en) | (range_shift << 4);
  if (address == kRangeSel) return first_bin | (bin_count << 16);
  if (address == kOutDstLo) return uint32_t(mac_dst);
  if (address == kOutDstHi) return uint32_t(mac_dst >> 32) & 0xffff;
  if (address == kOutSrcLo) return uint32_t(mac_src);
  if (address == kOutSrcHi) return uint32_t(mac_src >> 32) & 0xffff;
  if (address == kOutEthertype) return ethertype;
  if (address == kOutPairs) return packet_pairs;
  if (address >= kCubeBase && address < kCubeBase + 32) {
    const uint64_t base = cube_base(const_cast<Config&>(*this), (address - kCubeBase) / 8);
    return (address - kCubeBase) % 8 == 0 ? uint32_t(base) & 0xfffff000u : uint32_t(base >> 32) & 0xff;
  }
  if (address == kBackend) return uint32_t(backend_enable);
  if (address == kDopplerCtrl) return uint32_t(doppler_window_en) | (doppler_shift << 8) | (nci_shift << 16);
  if (address == kCfarCtrl) return range_mode | (doppler_mode << 4) | (os_rank << 8);
  if (address == kCfarRange) return range_guard | (range_train << 8);
  if (address == kCfarDoppler) return doppler_guard | (doppler_train << 8);
  if (address == kCfarScale) return range_scale | (uint32_t(doppler_scale) << 16);
  if (address == kListDepth) return list_depth;
  if (address >= kListBase && address < kListBase + 16) {
    const uint64_t base = list_base[(address - kListBase) / 8];
    return (address - kListBase) % 8 == 0 ? uint32_t(base) & 0xffffffe0u : uint32_t(base >> 32) & 0xff;
  }
  if (address == kAoaCtrl) return uint32_t(aoa_enable) | (beam_shift << 8);
  if (address == kAoaGrid) return az_count | (el_count << 16);
  throw std::runtime_error("config: no shadow register at " + std::to_string(address));
}

std::vector<std::pair<uint32_t, uint32_t>> Config::backend_register_writes() const {
  std::vector<uint32_t> addresses = {kBackend, kDopplerCtrl, kCfarCtrl, kCfarRange, kCfarDoppler, kCfarScale,
                                     kListDepth};
  for (uint32_t a = kListBase; a < kListBase + 16; a += 4) addresses.push_back(a);
  addresses.push_back(kAoaCtrl);
  addresses.push_back(kAoaGrid);
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (uint32_t a : addresses) writes.emplace_back(a, read_register(a));
  return writes;
}

std::vector<std::pair<uint32_t, uint32_t>> Config::register_writes() const {
  std::vector<uint32_t> addresses = {kFrameSize, kFramePeriod, kFrameLimit, kTimingCtrl, kSyncTimeout};
  for (uint32_t a = kProfileBase; a < kProfileBase + kProfiles * kBlockStride; a += 4) addresses.push_back(a);
  for (uint32_t a = kSlotBase; a < kSlotBase + kSlots * kBlockStride; a += 4) addresses.push_back(a);
  addresses.push_back(kAdcCtrl);
  for (uint32_t a = kDcOffset; a < kDcOffset + 4 * kLanes; a += 4) addresses.push_back(a);
  for (uint32_t a : {kIfmCtrl, kIfmMin, kRangeCtrl, kRangeSel, kOutDstLo, kOutDstHi, kOutSrcLo, kOutSrcHi,
                     kOutEthertype, kOutPairs})
    addresses.push_back(a);
  for (uint32_t a = kCubeBase; a < kCubeBase + 32; a += 4) addresses.push_back(a);
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (uint32_t a : addresses) writes.emplace_back(a, read_register(a));
  return writes;
}

std::string Config::check(Build build) const {
  if (num_slots < 1 || num_slots > 12) return "NUM_SLOTS outside 1 to 12";
  if (log2_chirps < 4 || log2_chirps > 8) return "LOG2_CHIRPS outside 4 to 8";
  if (log2_fft < 7 || log2_fft > 10) return "LOG2_FFT outside 7 to 10";
  if (decim > 2) return "DECIM above 2";
  if (bin_count % 2 != 0 || bin_count < 2) return "BIN_COUNT odd or below 2";
  if (first_bin + bin_count > fft_size()) return "FIRST_BIN + BIN_COUNT above N";
  for (unsigned t = 0; t < num_slots; ++t) {
    const Profile& p = profile_of_slot(t);
    if (p.idle < 16) return "IDLE below 16";
    if (p.tx_lead > p.idle) return "TX_LEAD above IDLE";
    if (uint32_t(p.adc_start) + fft_size() * decimation() > p.ramp_len) return "ADC_START + N D above RAMP_LEN";
  }
  if (frame_period < 1) return "FRAME_PERIOD zero";
  if (sync_timeout == 1) return "SYNC_TIMEOUT of 1";
  if (ifm_taper_len > kTaperEntries) return "TAPER_LEN above 16";
  if (build == Build::kHead && (packet_pairs < 1 || packet_pairs > 64)) return "PACKET_PAIRS outside 1 to 64";
  if (build == Build::kFull && backend_enable) return BackendConfig::from(*this).check();
  return "";
}

// TEXT FORM

Config read_config(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open config " + path);
  Config config;
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    const size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream line(text);
    std::string keyword;
    if (!(line >> keyword)) continue;
    const std::string where = path + ":" + std::to_string(number);
    std::string a, b, c;
    if (keyword == "reg" && (line >> a >> b)) {
      config.write_register(uint32_t(std::stoul(a, nullptr, 0)), uint32_t(std::stoul(b, nullptr, 0)));
    } else if (keyword == "table" && (line >> a >> b >> c)) {
      const unsigned table = unsigned(std::stoul(a, nullptr, 0));
      const unsigned index = unsigned(std::stoul(b, nullptr, 0));
      const uint32_t word = uint32_t(std::stoul(c, nullptr, 0));
      const uint16_t value = uint16_t(word);
      if (table == 0 && index < kRangeWindowEntries) {
        config.range_window[index] = value;
      } else if (table == 1 && index < kTaperEntries) {
        config.taper[index] = value;
      } else if (table == 2 && index < kDopplerTableEntries) {
        config.doppler_window[index] = value;
      } else if (table == 3 && index < kWeightTableEntries) {
        config.cfar_weight[index] = value;
      } else if (table == 4 && index < kCalibrationEntries) {
        config.calibration[index] = word;
      } else if ((table == 5 || table == 6) && index < kSteeringTableEntries) {
        config.steering[(table - 5) * kSteeringTableEntries + index] = word;
      } else if (table == 7 && index < kStepTableEntries) {
        config.tdm_step[index] = value;
      } else {
        throw std::runtime_error(where + ": no such table entry");
      }
    } else {
      throw std::runtime_error(where + ": expected reg ADDRESS VALUE or table TABLE INDEX VALUE");
    }
  }
  return config;
}

void write_config(const std::string& path, const Config& config) {
  std::ofstream file(path);
  if (!file) throw std::runtime_error("cannot write config " + path);
  char line[64];
  for (const auto& [address, value] : config.register_writes()) {
    std::snprintf(line, sizeof(line), "reg 0x%03x 0x%08x\n", address, value);
    file << line;
  }
  for (int index = 0; index < kRangeWindowEntries; ++index)
    file << "table 0 " << index << " " << config.range_window[index] << "\n";
  for (int index = 0; index < kTaperEntries; ++index)
    file << "table 1 " << index << " " << config.taper[index] << "\n";
  for (const auto& [address, value] : config.backend_register_writes()) {
    std::snprintf(line, sizeof(line), "reg 0x%03x 0x%08x\n", address, value);
    file << line;
  }
  for (int index = 0; index < kDopplerTableEntries; ++index)
    file << "table 2 " << index << " " << config.doppler_window[index] << "\n";
  for (int index = 0; index < kWeightTableEntries; ++index)
    file << "table 3 " << index << " " << config.cfar_weight[index] << "\n";
  for (int index = 0; index < kCalibrationEntries; ++index)
    file << "table 4 " << index << " " << config.calibration[index] << "\n";

  // Zero steering words are left out because reading starts from zero, so
  // a file without angles stays short
  for (int index = 0; index < 2 * kSteeringTableEntries; ++index)
    if (config.steering[index] != 0)
      file << "table " << 5 + index / kSteeringTableEntries << " " << index % kSteeringTableEntries << " "
           << config.steering[index] << "\n";
  for (int index = 0; index < kStepTableEntries; ++index)
    file << "table 7 " << index << " " << config.tdm_step[index] << "\n";
}

}  // namespace ctg::model
