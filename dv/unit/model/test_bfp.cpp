#include <cstdlib>

#include "../../model/bfp.h"
#include "../../scene/scene.h"
#include "check.h"

using namespace ctg::model;

namespace {

Group one_value(int32_t value) {
  Group group;
  group.q[7] = value;
  return group;
}

}  // namespace

TEST(bfp_exponent_is_smallest_that_fits) {
  CHECK_EQ(BfpCodec::exponent(Group()), 0u);
  CHECK_EQ(BfpCodec::exponent(one_value(127)), 0u);
  CHECK_EQ(BfpCodec::exponent(one_value(-128)), 0u);
  CHECK_EQ(BfpCodec::exponent(one_value(128)), 1u);    // (128 + 1) >> 1 = 64
  CHECK_EQ(BfpCodec::exponent(one_value(-129)), 1u);   // (-129 + 1) >> 1 = -64
  CHECK_EQ(BfpCodec::exponent(one_value(254)), 1u);    // (254 + 1) >> 1 = 127
  CHECK_EQ(BfpCodec::exponent(one_value(255)), 2u);    // rounds up to 128 at e = 1
  CHECK_EQ(BfpCodec::exponent(one_value(-257)), 1u);   // (-257 + 1) >> 1 = -128
  CHECK_EQ(BfpCodec::exponent(one_value(-258)), 2u);
  CHECK_EQ(BfpCodec::exponent(one_value(32639)), 8u);  // (32639 + 128) >> 8 = 127
  CHECK_EQ(BfpCodec::exponent(one_value(-32768)), 8u);
}

TEST(bfp_saturates_when_nothing_fits) {
  // (32767 + 128) >> 8 = 128 does not fit even at e = 8
  CHECK_EQ(BfpCodec::exponent(one_value(32767)), 8u);
  CHECK_EQ(BfpCodec::mantissa(32767, 8), 127);
  CHECK_EQ(BfpCodec::mantissa(32640, 8), 127);
  CHECK_EQ(BfpCodec::mantissa(-32768, 8), -128);
}

TEST(bfp_record_layout) {
  Group even, odd;
  for (int lane = 0; lane < kLanes; ++lane) {
    even.i[lane] = lane;
    even.q[lane] = -lane;
    odd.i[lane] = 4 * (lane + 100);
    odd.q[lane] = 0;
  }
  const Record record = BfpCodec::encode(even, odd);
  CHECK_EQ(record.exponents, uint8_t(0x20));
  for (int lane = 0; lane < kLanes; ++lane) {
    CHECK_EQ(int8_t(record.bytes[2 * lane]), lane);
    CHECK_EQ(int8_t(record.bytes[2 * lane + 1]), -lane);
    CHECK_EQ(int8_t(record.bytes[32 + 2 * lane]), lane + 100);
    CHECK_EQ(int8_t(record.bytes[33 + 2 * lane]), 0);
  }
}

TEST(bfp_odd_group_exponent_by_hand) {
  // Largest magnitude 460: e = 1 gives 230, e = 2 gives 115
  Group odd;
  for (int lane = 0; lane < kLanes; ++lane) odd.i[lane] = 4 * (lane + 100);
  CHECK_EQ(BfpCodec::exponent(odd), 2u);
}

TEST(bfp_round_trip_rules) {
  ctg::scene::SplitMix64 random(11);
  for (int trial = 0; trial < 4000; ++trial) {
    const unsigned scale = unsigned(random.next() % 17);
    Group even, odd;
    for (int lane = 0; lane < kLanes; ++lane) {
      even.i[lane] = int32_t(int64_t(random.next() % 65536) - 32768) >> (16 - std::min(scale, 16u));
      even.q[lane] = int32_t(int64_t(random.next() % 65536) - 32768) >> (16 - std::min(scale, 16u));
      odd.i[lane] = int32_t(random.next() % 3) - 1;
      odd.q[lane] = 0;
    }
    const Record record = BfpCodec::encode(even, odd);
    Group back_even, back_odd;
    BfpCodec::decode(record, back_even, back_odd);
    const unsigned e = record.exponents & 0xf;
    CHECK(e <= 8);
    CHECK_EQ(unsigned(record.exponents >> 4), 0u);
    for (int lane = 0; lane < kLanes; ++lane) {
      for (int part = 0; part < 2; ++part) {
        const int32_t v = part ? even.q[lane] : even.i[lane];
        const int32_t w = part ? back_even.q[lane] : back_even.i[lane];
        const int32_t error = std::abs(w - v);
        // Half an LSB, or the clip of 32767 to 32512
        const bool rounded = error <= (e == 0 ? 0 : (1 << (e - 1)));
        const bool clipped = e == 8 && v > 32512 && w == 32512;
        CHECK(rounded || clipped);
        CHECK(w >= -32768 && w <= 32767);
      }
      CHECK_EQ(back_odd.i[lane], odd.i[lane]);
    }
    // A smaller exponent would overflow for some value
    if (e > 0) {
      bool overflow = false;
      for (int lane = 0; lane < kLanes; ++lane)
        for (int32_t v : {even.i[lane], even.q[lane]}) {
          const int32_t r = (v + (e >= 2 ? (1 << (e - 2)) : 0)) >> (e - 1);
          overflow = overflow || r < -128 || r > 127;
        }
      CHECK(overflow);
    }
  }
}

TEST(bfp_all_zero_chirp) {
  LaneBlock bins(8);
  const auto records = BfpCodec::encode_chirp(bins);
  CHECK_EQ(records.size(), size_t(4));
  for (const Record& record : records) {
    CHECK_EQ(record.exponents, 0);
    for (uint8_t byte : record.bytes) CHECK_EQ(byte, 0);
  }
}

TEST(bfp_decode_scales_mantissa) {
  Record record;
  record.exponents = 0x58;
  record.bytes[0] = uint8_t(int8_t(-128));
  record.bytes[1] = 127;
  record.bytes[32] = uint8_t(int8_t(-3));
  Group even, odd;
  BfpCodec::decode(record, even, odd);
  CHECK_EQ(even.i[0], -32768);
  CHECK_EQ(even.q[0], 32512);
  CHECK_EQ(odd.i[0], -96);
}
