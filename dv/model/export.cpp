#include "export.h"

#include <algorithm>
#include <fstream>
#include <stdexcept>

namespace ctg::model {

// SCENE GLUE

PinSource pins_from_segments(const std::vector<scene::Segment>& segments) {
  std::vector<const scene::Segment*> sorted;
  for (const auto& segment : segments) sorted.push_back(&segment);
  std::sort(sorted.begin(), sorted.end(),
            [](const scene::Segment* a, const scene::Segment* b) { return a->start_cycle < b->start_cycle; });
  return [sorted](int64_t cycle) {
    PinSample pin;
    auto after = std::upper_bound(sorted.begin(), sorted.end(), cycle,
                                  [](int64_t value, const scene::Segment* s) { return value < s->start_cycle; });
    if (after == sorted.begin()) return pin;
    const scene::Segment& segment = **(after - 1);
    if (cycle >= segment.start_cycle + int64_t(segment.length)) return pin;
    const uint32_t n = uint32_t(cycle - segment.start_cycle);
    for (int lane = 0; lane < kLanes; ++lane) {
      pin.i[lane] = segment.i(n, lane);
      pin.q[lane] = segment.q(n, lane);
    }
    return pin;
  };
}

std::vector<scene::Chirp> scene_chirps(const std::vector<FrameSchedule>& frames) {
  std::vector<scene::Chirp> chirps;
  uint32_t index = 0;
  for (const FrameSchedule& frame : frames) {
    for (const ChirpEvent& event : frame.chirps) {
      scene::Chirp chirp;
      chirp.index = index++;
      chirp.frame = event.frame;
      chirp.loop = event.loop;
      chirp.slot = event.slot;
      chirp.profile = event.profile;
      chirp.ramp_cycle = event.ramp;
      chirp.ramp_len = uint32_t(event.end - event.ramp);
      chirp.window_cycle = event.window;
      chirp.window_len = event.window_len;
      chirp.tx_enable = event.tx_enable;
      for (int m = 0; m < kTransmitters; ++m) chirp.phase[m] = event.phase[m];
      chirps.push_back(chirp);
    }
  }
  return chirps;
}

void write_schedule(const std::string& path, const std::vector<FrameSchedule>& frames) {
  std::ofstream file(path);
  if (!file) throw std::runtime_error("cannot write schedule " + path);
  uint32_t index = 0;
  for (const FrameSchedule& frame : frames) {
    file << "frame " << frame.frame << " start " << frame.start << " first_ramp " << frame.first_ramp
         << " dither " << int(frame.dither)
         << " overrun " << int(frame.overrun) << " sync_out " << int(frame.sync_out) << " timestamp "
         << frame.timestamp << " generation " << int(frame.generation) << " last_end " << frame.last_end
         << " next_start " << frame.next_start << "\n";
    for (const ChirpEvent& event : frame.chirps) {
      char mask[16];
      std::snprintf(mask, sizeof(mask), "0x%03x", event.tx_enable);
      file << "chirp " << index++ << " frame " << event.frame << " loop " << event.loop << " slot " << event.slot
           << " profile " << event.profile << " start " << event.start << " tx_on " << event.tx_on << " ramp "
           << event.ramp << " ramp_len " << (event.end - event.ramp) << " window " << event.window
           << " window_len " << event.window_len << " end " << event.end << " tx_en " << mask << " phase ";
      for (int m = 0; m < kTransmitters; ++m) file << (m ? "," : "") << int(event.phase[m]);
      file << " timestamp " << event.timestamp << " number " << event.chirp << "\n";
    }
  }
  if (!file) throw std::runtime_error("write failed on " + path);
}

// BINARY EXPORTS

namespace {

const char* magic(ExportFile::Kind kind) {
  switch (kind) {
    case ExportFile::Kind::kDecimated: return "CTGDEC01";
    case ExportFile::Kind::kBlanked: return "CTGFIN01";
    case ExportFile::Kind::kFft: return "CTGFFT02";
    case ExportFile::Kind::kPackets: return "CTGPKT01";
    default: return "CTGCUB01";
  }
}

bool per_chirp(ExportFile::Kind kind) {
  return kind == ExportFile::Kind::kDecimated || kind == ExportFile::Kind::kBlanked ||
         kind == ExportFile::Kind::kFft;
}

}  // namespace

ExportFile::ExportFile(const std::string& path, Kind kind) : path_(path), kind_(kind) {
  file_ = std::fopen(path.c_str(), "wb");
  if (file_ == nullptr) throw std::runtime_error("cannot write " + path);
  put(magic(kind), 8);
  if (per_chirp(kind)) {
    put_value<uint32_t>(kLanes);
    put_value<uint32_t>(0);
    put_value<uint32_t>(0);
  } else {
    put_value<uint32_t>(0);
  }
}

ExportFile::~ExportFile() {
  if (file_ != nullptr) std::fclose(file_);
}

void ExportFile::put(const void* data, size_t bytes) {
  if (std::fwrite(data, 1, bytes, file_) != bytes) throw std::runtime_error("write failed on " + path_);
}

void ExportFile::add(const ChirpResult& result) {
  if (per_chirp(kind_)) {
    const LaneBlock& block = kind_ == Kind::kDecimated ? result.decimated : result.blanked;
    const unsigned points = kind_ == Kind::kFft ? result.range.mantissa.points : block.points;
    if (count_ > 0 && points != points_) throw std::runtime_error(path_ + ": FFT size changes within a run");
    points_ = points;
    put_value<uint32_t>(result.event.frame);
    put_value<uint32_t>(result.event.chirp);
    put_value<uint32_t>(result.event.loop);
    put_value<uint32_t>(result.event.slot);
    put_value<int64_t>(result.event.ramp);
    if (kind_ == Kind::kFft) {
      for (int lane = 0; lane < kLanes; ++lane)
        for (unsigned k = 0; k < points; ++k) {
          put_value<int32_t>(result.range.mantissa.re(k, lane));
          put_value<int32_t>(result.range.mantissa.im(k, lane));
          put_value<int32_t>(result.range.exponent_at(k, lane));
        }
    } else {
      std::vector<int16_t> raw(size_t(points) * kLanes * 2);
      for (unsigned n = 0; n < points; ++n)
        for (int lane = 0; lane < kLanes; ++lane) {
          raw[(size_t(n) * kLanes + lane) * 2] = int16_t(block.re(n, lane));
          raw[(size_t(n) * kLanes + lane) * 2 + 1] = int16_t(block.im(n, lane));
        }
      put(raw.data(), raw.size() * sizeof(int16_t));
    }
    ++count_;
  } else if (kind_ == Kind::kPackets) {
    for (const Packet& packet : result.packets) {
      put_value<uint32_t>(uint32_t(packet.bytes.size()));
      put(packet.bytes.data(), packet.bytes.size());
      ++count_;
    }
  } else {
    for (const CubeWrite& write : result.writes) {
      put_value<uint64_t>(write.address);
      put_value<uint32_t>(uint32_t(write.data.size()));
      put(write.data.data(), write.data.size());
      ++count_;
    }
  }
}

void ExportFile::close() {
  if (file_ == nullptr) return;
  if (per_chirp(kind_)) {
    std::fseek(file_, 12, SEEK_SET);
    put_value<uint32_t>(count_);
    put_value<uint32_t>(points_);
  } else {
    std::fseek(file_, 8, SEEK_SET);
    put_value<uint32_t>(count_);
  }
  if (std::fclose(file_) != 0) throw std::runtime_error("close failed on " + path_);
  file_ = nullptr;
}

// BACK END

BackendExport::BackendExport(const std::string& path) : path_(path) {
  file_ = std::fopen(path.c_str(), "wb");
  if (file_ == nullptr) throw std::runtime_error("cannot write " + path);
  put("CTGBEF01", 8);
  put_value<uint32_t>(0);
}

BackendExport::~BackendExport() {
  if (file_ != nullptr) std::fclose(file_);
}

void BackendExport::put(const void* data, size_t bytes) {
  if (bytes != 0 && std::fwrite(data, 1, bytes, file_) != bytes) throw std::runtime_error("write failed on " + path_);
}

void BackendExport::add(const BackendConfig& config, unsigned buffer, const FrameFacts& facts,
                        const BackendResult& result) {
  for (uint32_t value : {facts.frame, uint32_t(buffer), uint32_t(config.bin_count), uint32_t(config.num_slots),
                         uint32_t(config.chirps()), uint32_t(result.found.size()), uint32_t(result.list.size()),
                         result.overwritten})
    put_value<uint32_t>(value);
  const auto header = result.header(config, facts);
  put(header.data(), header.size());
  put(result.scaled.data(), result.scaled.size() * sizeof(int16_t));
  for (const Record& record : result.doppler.records) put(record.bytes.data(), record.bytes.size());
  for (const Record& record : result.doppler.records) put_value<uint8_t>(record.exponents);
  put(result.sums.data(), result.sums.size() * sizeof(uint64_t));
  put(result.map.data(), result.map.size() * sizeof(uint32_t));
  for (const Detection& detection : result.list) {
    const auto bytes = detection.bytes();
    put(bytes.data(), bytes.size());
  }
  ++count_;
}

void BackendExport::close() {
  if (file_ == nullptr) return;
  std::fseek(file_, 8, SEEK_SET);
  put_value<uint32_t>(count_);
  if (std::fclose(file_) != 0) throw std::runtime_error("close failed on " + path_);
  file_ = nullptr;
}

}  // namespace ctg::model
