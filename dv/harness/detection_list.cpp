#include "detection_list.h"

namespace ctg::harness {

namespace {

uint64_t get_le(const uint8_t* bytes, unsigned offset, unsigned width) {
  uint64_t value = 0;
  for (unsigned b = 0; b < width; ++b) value |= uint64_t(bytes[offset + b]) << (8 * b);
  return value;
}

}  // namespace

ListHeader ListHeader::parse(const uint8_t* bytes) {
  ListHeader header;
  header.frame = uint32_t(get_le(bytes, 0, 4));
  header.timestamp = get_le(bytes, 4, 8);
  header.count = uint16_t(get_le(bytes, 12, 2));
  header.generation = bytes[14];
  header.status = bytes[15];
  header.overwritten = uint32_t(get_le(bytes, 16, 4));
  header.first_bin = uint16_t(get_le(bytes, 20, 2));
  header.bin_count = uint16_t(get_le(bytes, 22, 2));
  header.num_slots = bytes[24];
  header.log2_chirps = bytes[25];
  for (unsigned b = 26; b < kBytes; ++b) header.padding_zero &= bytes[b] == 0;
  return header;
}

std::string ListHeader::describe() const {
  return format("frame %u ts %llu count %u gen %u status 0x%02x overwritten %u bins %u+%u S %u log2 Nc %u%s", frame,
                (unsigned long long)timestamp, count, generation, status, overwritten, first_bin, bin_count, num_slots,
                log2_chirps, padding_zero ? "" : ", padding not zero");
}

ListRecord ListRecord::parse(const uint8_t* bytes) {
  ListRecord record;
  record.range_bin = uint16_t(get_le(bytes, 0, 2));
  record.doppler_bin = uint16_t(get_le(bytes, 2, 2));
  record.power = uint32_t(get_le(bytes, 4, 3));
  record.flags = bytes[7];
  record.estimate = uint32_t(get_le(bytes, 8, 4));
  for (unsigned b = 12; b < kBytes; ++b) record.angles_zero &= bytes[b] == 0;
  return record;
}

std::string ListRecord::describe() const {
  return format("range %u doppler %u power %u flags 0x%02x estimate %u%s", range_bin, doppler_bin, power, flags,
                estimate, angles_zero ? "" : ", angle fields not zero");
}

DetectionList read_list(const SparseMemory& memory, uint64_t base, unsigned count) {
  DetectionList list;
  list.header_bytes.resize(ListHeader::kBytes);
  for (unsigned b = 0; b < ListHeader::kBytes; ++b) list.header_bytes[b] = memory.byte(base + b);
  list.header = ListHeader::parse(list.header_bytes.data());
  for (unsigned n = 0; n < count; ++n) {
    std::vector<uint8_t> bytes(ListRecord::kBytes);
    const uint64_t address = base + ListHeader::kBytes + uint64_t(ListRecord::kBytes) * n;
    for (unsigned b = 0; b < ListRecord::kBytes; ++b) bytes[b] = memory.byte(address + b);
    list.records.push_back(ListRecord::parse(bytes.data()));
    list.record_bytes.push_back(std::move(bytes));
  }
  return list;
}

}  // namespace ctg::harness
