#pragma once

#include <cstdint>
#include <unordered_map>
#include <vector>

#include "bfp.h"
#include "config.h"
#include "samples.h"

namespace ctg::model {

constexpr unsigned kStreamBeatBytes = 16;
constexpr unsigned kPacketHeaderBytes = 48;
constexpr uint8_t kHeaderVersion = 1;

struct Packet {
  std::vector<uint8_t> bytes;
  unsigned beats() const { return unsigned(bytes.size() / kStreamBeatBytes); }
};

// Stream packets of the head build
class Packetizer {
 public:
  static unsigned packets_per_chirp(const Config& config);
  static unsigned packet_bytes(unsigned pairs);
  static std::vector<Packet> chirp(const Config& config, const ChirpStatus& status,
                                   const std::vector<Record>& records);
};

// One AXI write of the full build: a record burst or an exponent byte
struct CubeWrite {
  uint64_t address = 0;
  bool exponent = false;
  std::vector<uint8_t> data;  // 64 bytes for a record, 1 for an exponent
};

class CubeWriter {
 public:
  static unsigned buffer(uint32_t frame) { return frame & 1u; }
  static uint64_t record_address(const Config& config, unsigned buffer, unsigned pair, unsigned slot,
                                 unsigned loop);
  static uint64_t exponent_address(const Config& config, unsigned buffer, unsigned pair, unsigned slot,
                                   unsigned loop);
  static std::vector<CubeWrite> chirp(const Config& config, const ChirpStatus& status,
                                      const std::vector<Record>& records);
};

// Expected memory contents built from cube writes, with a count of writes
// per address so a duplicate is seen
class CubeImage {
 public:
  void apply(const CubeWrite& write);
  bool has(uint64_t address) const { return bytes_.count(address) != 0; }
  uint8_t byte(uint64_t address) const { return bytes_.at(address); }
  unsigned writes(uint64_t address) const;
  size_t size() const { return bytes_.size(); }
  const std::unordered_map<uint64_t, uint8_t>& bytes() const { return bytes_; }

 private:
  std::unordered_map<uint64_t, uint8_t> bytes_;
  std::unordered_map<uint64_t, unsigned> counts_;
};

}  // namespace ctg::model
