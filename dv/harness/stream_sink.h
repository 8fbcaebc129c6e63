#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "dut.h"
#include "sim.h"

namespace ctg::harness {

// Header fields of a stream packet (network order on the wire)
struct PacketHeader {
  uint64_t mac_dst = 0;
  uint64_t mac_src = 0;
  uint16_t ethertype = 0;
  uint8_t version = 0;
  uint8_t flags = 0;
  uint32_t frame = 0;
  uint16_t loop = 0;
  uint8_t slot = 0;
  uint8_t profile = 0;
  uint64_t timestamp = 0;
  uint16_t first_bin = 0;
  uint16_t bins = 0;
  uint8_t generation = 0;
  uint8_t index = 0;
  uint16_t bin_count = 0;
  uint8_t chirp_flags = 0;  // byte 40

  enum Flag : uint8_t {
    kChirpOverrun = 1u << 0,
    kIfmHit = 1u << 1,
    kFirstPacket = 1u << 2,
    kLastPacket = 1u << 3,
    kFirstChirp = 1u << 4,
    kLastChirp = 1u << 5,
    kFrameOverrun = 1u << 6,
    kSamplesLost = 1u << 7,
  };
  enum ChirpFlag : uint8_t {
    kNoBuffer = 1u << 0,
  };
  static constexpr unsigned kBytes = 48;
  static PacketHeader parse(const std::vector<uint8_t>& bytes);
  std::string describe() const;
};

struct StreamPacket {
  std::vector<uint8_t> bytes;
  int64_t first_cycle = 0;  // core cycles of the first and last beat
  int64_t last_cycle = 0;
  bool truncated = false;   // cut by a core reset
  PacketHeader header() const { return PacketHeader::parse(bytes); }
};

// AXI4-Stream sink on m_axis with random and per-chirp tready stalls
class StreamSink {
 public:
  StreamSink(Sim& sim, Top* top);

  void set_ready_percent(unsigned percent) { ready_percent_ = percent; }
  // Hold tready low for this many cycles when the first packet of a chirp
  // is presented, once per chirp
  void set_chirp_stall(int64_t core_cycles) { chirp_stall_ = core_cycles; }
  // Hold tready low from the next cycle on; a stall that meets one in
  // progress extends it
  void stall(int64_t core_cycles);

  std::vector<StreamPacket>& packets() { return packets_; }
  const std::vector<StreamPacket>& packets() const { return packets_; }
  int64_t stalls() const { return stalls_done_; }

  void set_reset(bool asserted);

 private:
  void sample();
  void rise();
  void finish_packet();

  Sim& sim_;
  Top* top_;
  unsigned ready_percent_ = 100;
  int64_t chirp_stall_ = 0;
  int64_t stall_until_ = -1;
  int64_t stalls_done_ = 0;
  bool in_reset_ = true;
  bool ready_ = false;
  bool stalled_this_packet_ = false;

  bool fire_ = false;
  uint8_t beat_[16] = {};
  bool last_ = false;
  bool waiting_ = false;  // valid seen without ready
  uint8_t waiting_beat_[16] = {};
  bool waiting_last_ = false;

  StreamPacket current_;
  std::vector<StreamPacket> packets_;
};

}  // namespace ctg::harness
