#include "bfp.h"

#include <stdexcept>

namespace ctg::model {

namespace {

constexpr unsigned kMaxExponent = 8;

int64_t bfp_round(int64_t value, unsigned exponent) {
  if (exponent == 0) return value;
  return shift_floor(value + (int64_t(1) << (exponent - 1)), exponent);
}

bool group_fits(const Group& group, unsigned exponent) {
  for (int lane = 0; lane < kLanes; ++lane)
    if (!BfpCodec::fits(group.i[lane], exponent) || !BfpCodec::fits(group.q[lane], exponent)) return false;
  return true;
}

}  // namespace

bool BfpCodec::fits(int32_t value, unsigned exponent) {
  const int64_t r = bfp_round(value, exponent);
  return r >= -128 && r <= 127;
}

unsigned BfpCodec::exponent(const Group& group) {
  for (unsigned e = 0; e <= kMaxExponent; ++e)
    if (group_fits(group, e)) return e;
  return kMaxExponent;
}

int32_t BfpCodec::mantissa(int32_t value, unsigned exponent) {
  return saturate(bfp_round(value, exponent), 8);
}

Record BfpCodec::encode(const Group& even, const Group& odd) {
  Record record;
  const unsigned even_exponent = exponent(even);
  const unsigned odd_exponent = exponent(odd);
  for (int lane = 0; lane < kLanes; ++lane) {
    record.bytes[2 * lane] = uint8_t(mantissa(even.i[lane], even_exponent));
    record.bytes[2 * lane + 1] = uint8_t(mantissa(even.q[lane], even_exponent));
    record.bytes[32 + 2 * lane] = uint8_t(mantissa(odd.i[lane], odd_exponent));
    record.bytes[33 + 2 * lane] = uint8_t(mantissa(odd.q[lane], odd_exponent));
  }
  record.exponents = uint8_t(even_exponent | (odd_exponent << 4));
  return record;
}

void BfpCodec::decode(const Record& record, Group& even, Group& odd) {
  const unsigned even_exponent = record.exponents & 0xf;
  const unsigned odd_exponent = record.exponents >> 4;
  if (even_exponent > kMaxExponent || odd_exponent > kMaxExponent)
    throw std::runtime_error("bfp: exponent above 8 in a record");
  for (int lane = 0; lane < kLanes; ++lane) {
    even.i[lane] = int32_t(int8_t(record.bytes[2 * lane])) * (1 << even_exponent);
    even.q[lane] = int32_t(int8_t(record.bytes[2 * lane + 1])) * (1 << even_exponent);
    odd.i[lane] = int32_t(int8_t(record.bytes[32 + 2 * lane])) * (1 << odd_exponent);
    odd.q[lane] = int32_t(int8_t(record.bytes[33 + 2 * lane])) * (1 << odd_exponent);
  }
}

std::vector<Record> BfpCodec::encode_chirp(const LaneBlock& bins) {
  if (bins.points % 2 != 0) throw std::runtime_error("bfp: odd bin count");
  std::vector<Record> records;
  for (unsigned p = 0; p < bins.points / 2; ++p) {
    Group even, odd;
    for (int lane = 0; lane < kLanes; ++lane) {
      even.i[lane] = bins.re(2 * p, lane);
      even.q[lane] = bins.im(2 * p, lane);
      odd.i[lane] = bins.re(2 * p + 1, lane);
      odd.q[lane] = bins.im(2 * p + 1, lane);
    }
    records.push_back(encode(even, odd));
  }
  return records;
}

}  // namespace ctg::model
