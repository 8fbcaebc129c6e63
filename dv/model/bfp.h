#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "config.h"
#include "samples.h"

namespace ctg::model {

// 16 lanes of I and Q of one range bin
struct Group {
  int32_t i[kLanes] = {};
  int32_t q[kLanes] = {};
};

struct Record {
  std::array<uint8_t, kRecordBytes> bytes{};
  uint8_t exponents = 0;  // bin 2p in [3:0], bin 2p + 1 in [7:4]
};

class BfpCodec {
 public:
  static unsigned exponent(const Group& group);
  static int32_t mantissa(int32_t value, unsigned exponent);
  // Whether a value rounds into 8 bits at an exponent
  static bool fits(int32_t value, unsigned exponent);

  static Record encode(const Group& even, const Group& odd);
  static void decode(const Record& record, Group& even, Group& odd);

  // R bins (R even) of one chirp to R / 2 records
  static std::vector<Record> encode_chirp(const LaneBlock& bins);
};

}  // namespace ctg::model
