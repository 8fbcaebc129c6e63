#pragma once

#include <cstdint>
#include <type_traits>

#if defined(CTG_BUILD_FULL)
#include "Vctg_rsp_full.h"
#else
#include "Vctg_rsp_head.h"
#endif

namespace ctg::harness {

#if defined(CTG_BUILD_FULL)
using Top = Vctg_rsp_full;
constexpr bool kFullBuild = true;
constexpr const char* kBuildName = "full";
#else
using Top = Vctg_rsp_head;
constexpr bool kFullBuild = false;
constexpr const char* kBuildName = "head";
#endif

// FIELD ACCESS ON VERILATED PORTS
// Narrow ports are plain integers, wide ones arrays of 32-bit words.

template <typename Port>
uint64_t get_field(const Port& port, unsigned low, unsigned width) {
  const uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  if constexpr (std::is_integral_v<Port>) {
    return (uint64_t(port) >> low) & mask;
  } else {
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width;) {
      const unsigned position = low + bit;
      const unsigned word = position / 32;
      const unsigned offset = position % 32;
      const unsigned take = (32 - offset) < (width - bit) ? (32 - offset) : (width - bit);
      const uint64_t chunk = (uint64_t(port[word]) >> offset) & ((uint64_t(1) << take) - 1);
      value |= chunk << bit;
      bit += take;
    }
    return value & mask;
  }
}

template <typename Port>
void set_field(Port& port, unsigned low, unsigned width, uint64_t value) {
  if constexpr (std::is_integral_v<Port>) {
    const uint64_t mask = (width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1)) << low;
    port = Port((uint64_t(port) & ~mask) | ((value << low) & mask));
  } else {
    for (unsigned bit = 0; bit < width;) {
      const unsigned position = low + bit;
      const unsigned word = position / 32;
      const unsigned offset = position % 32;
      const unsigned take = (32 - offset) < (width - bit) ? (32 - offset) : (width - bit);
      const uint32_t mask = uint32_t(((uint64_t(1) << take) - 1) << offset);
      const uint32_t chunk = uint32_t(((value >> bit) << offset) & mask);
      port[word] = (port[word] & ~mask) | chunk;
      bit += take;
    }
  }
}

}  // namespace ctg::harness
