#include "interference.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>
#include <vector>

namespace ctg::model {

void InterferenceMitigator::reset() {
  for (int lane = 0; lane < kLanes; ++lane) average_[lane] = 0;
  start_frame();
}

void InterferenceMitigator::start_frame() {
  for (int lane = 0; lane < kLanes; ++lane) hits_[lane] = 0;
}

uint32_t InterferenceMitigator::weight(const Config& config, unsigned delta) {
  if (delta <= config.ifm_guard) return 0;
  if (delta <= config.ifm_guard + config.ifm_taper_len) {
    const unsigned index = delta - config.ifm_guard - 1;
    if (index >= unsigned(kTaperEntries))
      throw std::runtime_error("ifm: TAPER_LEN above the 16 taper entries is not defined");
    return config.taper[index];
  }
  return 32768;
}

bool InterferenceMitigator::chirp(const Config& config, LaneBlock& block) {
  if (!config.ifm_enable) return false;
  const unsigned points = block.points;
  bool any_hit = false;
  std::vector<int64_t> hit_at;
  for (int lane = 0; lane < kLanes; ++lane) {
    // Detection in sample order
    hit_at.clear();
    for (unsigned n = 0; n < points; ++n) {
      const int64_t envelope = std::min<int64_t>(std::llabs(block.re(n, lane)) + std::llabs(block.im(n, lane)), 65535);
      const int64_t scaled = (int64_t(average_[lane]) * config.ifm_factor) >> 4;
      const int64_t threshold = std::max<int64_t>(config.ifm_min, scaled);
      const bool hit = envelope > threshold;
      if (hit) {
        hit_at.push_back(n);
        if (hits_[lane] < 65535) ++hits_[lane];
      }
      // A hit moves the average sixteen times slower
      const unsigned shift = config.ifm_avg_shift + (hit ? 4u : 0u);
      average_[lane] = uint16_t(average_[lane] + shift_floor(envelope - average_[lane], shift));
    }
    if (hit_at.empty()) continue;
    any_hit = true;

    // Blanking by distance to the nearest hit
    size_t next = 0;
    for (unsigned n = 0; n < points; ++n) {
      while (next < hit_at.size() && hit_at[next] < int64_t(n)) ++next;
      int64_t delta = INT64_MAX;
      if (next < hit_at.size()) delta = hit_at[next] - n;
      if (next > 0) delta = std::min<int64_t>(delta, int64_t(n) - hit_at[next - 1]);
      const uint32_t w = weight(config, unsigned(std::min<int64_t>(delta, 1 << 20)));
      if (w == 32768) continue;
      block.re(n, lane) = saturate(shift_floor(int64_t(block.re(n, lane)) * w + 16384, 15), 16);
      block.im(n, lane) = saturate(shift_floor(int64_t(block.im(n, lane)) * w + 16384, 15), 16);
    }
  }
  return any_hit;
}

}  // namespace ctg::model
