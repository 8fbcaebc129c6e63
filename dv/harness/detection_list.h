#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "axi_memory.h"

namespace ctg::harness {

// List header of the full build, little-endian in memory
struct ListHeader {
  static constexpr unsigned kBytes = 32;
  enum Status : uint8_t { kBad = 1u << 0, kChirpOverrun = 1u << 1, kFrameOverrun = 1u << 2, kListOverflow = 1u << 3 };

  uint32_t frame = 0;
  uint64_t timestamp = 0;
  uint16_t count = 0;
  uint8_t generation = 0;
  uint8_t status = 0;
  uint32_t overwritten = 0;
  uint16_t first_bin = 0;
  uint16_t bin_count = 0;
  uint8_t num_slots = 0;
  uint8_t log2_chirps = 0;
  bool padding_zero = true;  // bytes 26 to 31

  static ListHeader parse(const uint8_t* bytes);
  std::string describe() const;
};

// One detection record
struct ListRecord {
  static constexpr unsigned kBytes = 32;
  uint16_t range_bin = 0;
  uint16_t doppler_bin = 0;
  uint32_t power = 0;  // 24 bits
  uint8_t flags = 0;   // [0] leading side dropped, [1] lagging side dropped
  uint32_t estimate = 0;
  bool angles_zero = true;  // bytes 12 to 31

  static ListRecord parse(const uint8_t* bytes);
  std::string describe() const;
};

// Header at base and count records from base + 32, read back from memory
struct DetectionList {
  ListHeader header;
  std::vector<ListRecord> records;
  std::vector<uint8_t> header_bytes;
  std::vector<std::vector<uint8_t>> record_bytes;
};
DetectionList read_list(const SparseMemory& memory, uint64_t base, unsigned count);

}  // namespace ctg::harness
