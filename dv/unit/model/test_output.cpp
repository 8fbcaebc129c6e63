#include "../../model/output.h"
#include "check.h"

using namespace ctg::model;

namespace {

std::vector<Record> numbered_records(unsigned count) {
  std::vector<Record> records(count);
  for (unsigned p = 0; p < count; ++p) {
    for (unsigned b = 0; b < kRecordBytes; ++b) records[p].bytes[b] = uint8_t(p * 7 + b);
    records[p].exponents = uint8_t(p & 0x77);
  }
  return records;
}

uint64_t read_be(const std::vector<uint8_t>& bytes, size_t offset, unsigned width) {
  uint64_t value = 0;
  for (unsigned b = 0; b < width; ++b) value = (value << 8) | bytes[offset + b];
  return value;
}

}  // namespace

// STREAM PACKETS

TEST(packet_sizes_are_whole_beats) {
  for (unsigned pairs = 1; pairs <= 64; ++pairs) {
    const unsigned bytes = Packetizer::packet_bytes(pairs);
    CHECK_EQ(bytes % 16, 0u);
    CHECK_EQ(bytes, 48u + 16u * ((pairs + 15) / 16) + 64u * pairs);
  }
  CHECK_EQ(Packetizer::packet_bytes(16), 48u + 16u + 1024u);
}

TEST(packet_header_fields) {
  Config config;
  config.mac_dst = 0x112233445566ull;
  config.mac_src = 0xa1a2a3a4a5a6ull;
  config.ethertype = 0x88B5;
  config.first_bin = 10;
  config.bin_count = 100;  // 50 records
  config.packet_pairs = 16;
  ChirpStatus status;
  status.frame = 0x01020304;
  status.loop = 0x0506;
  status.slot = 11;
  status.profile = 3;
  status.timestamp = 0x1112131415161718ull;
  status.generation = 0x9a;
  status.last_of_frame = true;
  status.ifm_hit = true;
  const auto records = numbered_records(50);
  const auto packets = Packetizer::chirp(config, status, records);
  CHECK_EQ(packets.size(), size_t(4));
  for (unsigned index = 0; index < packets.size(); ++index) {
    const auto& bytes = packets[index].bytes;
    const unsigned pairs = index < 3 ? 16 : 2;
    CHECK_EQ(bytes.size(), size_t(Packetizer::packet_bytes(pairs)));
    CHECK_EQ(read_be(bytes, 0, 6), 0x112233445566ull);
    CHECK_EQ(read_be(bytes, 6, 6), 0xa1a2a3a4a5a6ull);
    CHECK_EQ(read_be(bytes, 12, 2), 0x88B5ull);
    CHECK_EQ(bytes[14], 1);
    const uint8_t flags = uint8_t(0x02 | 0x20 | (index == 0 ? 0x04 : 0) | (index == 3 ? 0x08 : 0));
    CHECK_EQ(bytes[15], flags);
    CHECK_EQ(read_be(bytes, 16, 4), 0x01020304ull);
    CHECK_EQ(read_be(bytes, 20, 2), 0x0506ull);
    CHECK_EQ(bytes[22], 11);
    CHECK_EQ(bytes[23], 3);
    CHECK_EQ(read_be(bytes, 24, 8), 0x1112131415161718ull);
    CHECK_EQ(read_be(bytes, 32, 2), uint64_t(10 + 32 * index));
    CHECK_EQ(read_be(bytes, 34, 2), uint64_t(2 * pairs));
    CHECK_EQ(bytes[36], 0x9a);
    CHECK_EQ(bytes[37], index);
    CHECK_EQ(read_be(bytes, 38, 2), 100ull);
    for (unsigned b = 40; b < 48; ++b) CHECK_EQ(bytes[b], 0);
    const unsigned body = 48 + 16 * ((pairs + 15) / 16);
    for (unsigned r = 0; r < pairs; ++r) {
      CHECK_EQ(bytes[48 + r], records[16 * index + r].exponents);
      for (unsigned b = 0; b < kRecordBytes; ++b)
        CHECK_EQ(bytes[body + 64 * r + b], records[16 * index + r].bytes[b]);
    }
    for (unsigned b = 48 + pairs; b < body; ++b) CHECK_EQ(bytes[b], 0);
  }
}

TEST(packet_flags_first_chirp_overrun) {
  Config config;
  config.bin_count = 2;
  config.packet_pairs = 64;
  ChirpStatus status;
  status.first_of_frame = true;
  status.chirp_overrun = true;
  status.frame_overrun = true;
  const auto packets = Packetizer::chirp(config, status, numbered_records(1));
  CHECK_EQ(packets.size(), size_t(1));
  CHECK_EQ(packets[0].bytes[15], uint8_t(0x01 | 0x04 | 0x08 | 0x10 | 0x40));
  CHECK_EQ(packets[0].bytes.size(), size_t(48 + 16 + 64));
}

TEST(default_chirp_packets) {
  const Config config;  // 256 records, 16 per packet
  CHECK_EQ(Packetizer::packets_per_chirp(config), 16u);
  const auto packets = Packetizer::chirp(config, ChirpStatus(), numbered_records(256));
  size_t total = 0;
  for (const auto& packet : packets) total += packet.bytes.size();
  CHECK_EQ(total, size_t(16 * (48 + 16 + 1024)));
}

// CUBE WRITES

TEST(cube_addresses) {
  Config config;
  config.num_slots = 3;
  config.log2_chirps = 4;
  config.bin_count = 8;
  ChirpStatus status;
  status.frame = 5;  // odd frame, buffer B
  status.slot = 2;
  status.loop = 9;
  const auto writes = CubeWriter::chirp(config, status, numbered_records(4));
  CHECK_EQ(writes.size(), size_t(8));
  for (unsigned p = 0; p < 4; ++p) {
    const CubeWrite& burst = writes[2 * p];
    const CubeWrite& single = writes[2 * p + 1];
    const uint64_t index = (p * 3 + 2) * 16 + 9;
    CHECK_EQ(burst.address, 0x0010000000ull + index * 64);
    CHECK(!burst.exponent);
    CHECK_EQ(burst.data.size(), size_t(64));
    CHECK_EQ(burst.data[5], uint8_t(p * 7 + 5));
    CHECK_EQ(single.address, 0x0018000000ull + index);
    CHECK(single.exponent);
    CHECK_EQ(single.data.size(), size_t(1));
    CHECK_EQ(burst.address % 64, 0ull);
  }
  status.frame = 6;
  CHECK_EQ(CubeWriter::chirp(config, status, numbered_records(4))[0].address, uint64_t((2 * 16 + 9) * 64));
}

TEST(cube_image_counts_writes) {
  const Config config;
  CubeImage image;
  ChirpStatus status;
  for (unsigned loop = 0; loop < 2; ++loop) {
    status.loop = loop;
    for (const CubeWrite& write : CubeWriter::chirp(config, status, numbered_records(256))) image.apply(write);
  }
  CHECK_EQ(image.size(), size_t(2 * 256 * 65));
  CHECK_EQ(image.writes(0), 1u);
  CHECK_EQ(image.writes(64 * 64), 0u);  // loop 64 of slot 0 not written
  CHECK_EQ(image.writes(64), 1u);       // loop 1 of slot 0
}
