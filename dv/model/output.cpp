#include "output.h"

#include <algorithm>
#include <stdexcept>

namespace ctg::model {

namespace {

void put_be(std::vector<uint8_t>& bytes, size_t offset, uint64_t value, unsigned width) {
  for (unsigned b = 0; b < width; ++b) bytes[offset + b] = uint8_t(value >> (8 * (width - 1 - b)));
}

}  // namespace

// STREAM PACKETS

unsigned Packetizer::packets_per_chirp(const Config& config) {
  const unsigned pairs = config.bin_count / 2;
  return (pairs + config.packet_pairs - 1) / config.packet_pairs;
}

unsigned Packetizer::packet_bytes(unsigned pairs) {
  return kPacketHeaderBytes + 16 * ((pairs + 15) / 16) + kRecordBytes * pairs;
}

std::vector<Packet> Packetizer::chirp(const Config& config, const ChirpStatus& status,
                                      const std::vector<Record>& records) {
  if (config.packet_pairs < 1 || config.packet_pairs > 64) throw std::runtime_error("out: PACKET_PAIRS outside 1 to 64");
  if (records.size() != config.bin_count / 2) throw std::runtime_error("out: record count is not BIN_COUNT / 2");
  const unsigned count = packets_per_chirp(config);
  std::vector<Packet> packets;
  for (unsigned index = 0; index < count; ++index) {
    const unsigned first = index * config.packet_pairs;
    const unsigned pairs = std::min<unsigned>(config.packet_pairs, unsigned(records.size()) - first);
    Packet packet;
    std::vector<uint8_t>& bytes = packet.bytes;
    bytes.assign(packet_bytes(pairs), 0);

    // Ethernet header
    put_be(bytes, 0, config.mac_dst, 6);
    put_be(bytes, 6, config.mac_src, 6);
    put_be(bytes, 12, config.ethertype, 2);

    // Chirp header
    bytes[14] = kHeaderVersion;
    uint8_t flags = 0;
    flags |= status.chirp_overrun ? 0x01 : 0;
    flags |= status.ifm_hit ? 0x02 : 0;
    flags |= index == 0 ? 0x04 : 0;
    flags |= index + 1 == count ? 0x08 : 0;
    flags |= status.first_of_frame ? 0x10 : 0;
    flags |= status.last_of_frame ? 0x20 : 0;
    flags |= status.frame_overrun ? 0x40 : 0;
    flags |= status.samples_lost ? 0x80 : 0;
    bytes[15] = flags;
    put_be(bytes, 16, status.frame, 4);
    put_be(bytes, 20, status.loop, 2);
    bytes[22] = uint8_t(status.slot);
    bytes[23] = uint8_t(status.profile);
    put_be(bytes, 24, status.timestamp, 8);
    put_be(bytes, 32, config.first_bin + 2 * first, 2);
    put_be(bytes, 34, 2 * pairs, 2);
    bytes[36] = status.generation;
    bytes[37] = uint8_t(index);
    put_be(bytes, 38, config.bin_count, 2);
    bytes[40] = status.no_buffer ? 0x01 : 0;

    // Exponents, padding, records
    const size_t body = kPacketHeaderBytes + 16 * ((pairs + 15) / 16);
    for (unsigned r = 0; r < pairs; ++r) {
      bytes[kPacketHeaderBytes + r] = records[first + r].exponents;
      std::copy(records[first + r].bytes.begin(), records[first + r].bytes.end(),
                bytes.begin() + long(body + kRecordBytes * r));
    }
    packets.push_back(std::move(packet));
  }
  return packets;
}

// CUBE WRITES

uint64_t CubeWriter::record_address(const Config& config, unsigned buffer, unsigned pair, unsigned slot,
                                    unsigned loop) {
  const uint64_t index = (uint64_t(pair) * config.num_slots + slot) * config.chirps_per_slot() + loop;
  return config.cube_mant[buffer] + index * kRecordBytes;
}

uint64_t CubeWriter::exponent_address(const Config& config, unsigned buffer, unsigned pair, unsigned slot,
                                      unsigned loop) {
  const uint64_t index = (uint64_t(pair) * config.num_slots + slot) * config.chirps_per_slot() + loop;
  return config.cube_exp[buffer] + index;
}

std::vector<CubeWrite> CubeWriter::chirp(const Config& config, const ChirpStatus& status,
                                         const std::vector<Record>& records) {
  const unsigned target = buffer(status.frame);
  std::vector<CubeWrite> writes;
  for (unsigned p = 0; p < records.size(); ++p) {
    CubeWrite burst;
    burst.address = record_address(config, target, p, status.slot, status.loop);
    burst.data.assign(records[p].bytes.begin(), records[p].bytes.end());
    writes.push_back(std::move(burst));
    CubeWrite single;
    single.address = exponent_address(config, target, p, status.slot, status.loop);
    single.exponent = true;
    single.data.push_back(records[p].exponents);
    writes.push_back(std::move(single));
  }
  return writes;
}

// EXPECTED MEMORY

void CubeImage::apply(const CubeWrite& write) {
  for (size_t b = 0; b < write.data.size(); ++b) {
    bytes_[write.address + b] = write.data[b];
    ++counts_[write.address + b];
  }
}

unsigned CubeImage::writes(uint64_t address) const {
  auto it = counts_.find(address);
  return it == counts_.end() ? 0 : it->second;
}

}  // namespace ctg::model
