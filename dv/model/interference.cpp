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

bool InterferenceMitigator::operator==(const InterferenceMitigator& other) const {
  for (int lane = 0; lane < kLanes; ++lane)
    if (average_[lane] != other.average_[lane] || hits_[lane] != other.hits_[lane]) return false;
  return true;
}

int64_t InterferenceMitigator::envelope(int32_t re, int32_t im) {
  return std::min<int64_t>(std::llabs(re) + std::llabs(im), 65535);
}

bool InterferenceMitigator::step(const Config& config, uint16_t& average, int64_t envelope) {
  const int64_t scaled = (int64_t(average) * config.ifm_factor) >> 4;
  const int64_t threshold = std::max<int64_t>(config.ifm_min, scaled);
  const bool hit = envelope > threshold;

  // A hit moves the average sixteen times slower
  const unsigned shift = config.ifm_avg_shift + (hit ? 4u : 0u);
  average = uint16_t(average + shift_floor(envelope - average, shift));
  return hit;
}

void InterferenceMitigator::blank(const Config& config, LaneBlock& block, int lane, unsigned samples,
                                  const std::vector<int64_t>& hits) {
  if (hits.empty()) return;
  const unsigned points = std::min(samples, block.points);
  size_t next = 0;
  for (unsigned n = 0; n < points; ++n) {
    while (next < hits.size() && hits[next] < int64_t(n)) ++next;
    int64_t delta = INT64_MAX;
    if (next < hits.size()) delta = hits[next] - n;
    if (next > 0) delta = std::min<int64_t>(delta, int64_t(n) - hits[next - 1]);
    const uint32_t w = weight(config, unsigned(std::min<int64_t>(delta, 1 << 20)));
    if (w == 32768) continue;
    block.re(n, lane) = saturate(shift_floor(int64_t(block.re(n, lane)) * w + 16384, 15), 16);
    block.im(n, lane) = saturate(shift_floor(int64_t(block.im(n, lane)) * w + 16384, 15), 16);
  }
}

bool InterferenceMitigator::chirp(const Config& config, LaneBlock& block, unsigned samples) {
  if (!config.ifm_enable) return false;
  const unsigned points = std::min(samples, block.points);
  bool any_hit = false;
  std::vector<int64_t> hit_at;
  for (int lane = 0; lane < kLanes; ++lane) {
    // Detection in sample order, then blanking by distance to the nearest hit
    hit_at.clear();
    for (unsigned n = 0; n < points; ++n) {
      if (!step(config, average_[lane], envelope(block.re(n, lane), block.im(n, lane)))) continue;
      hit_at.push_back(n);
      if (hits_[lane] < 65535) ++hits_[lane];
    }
    any_hit = any_hit || !hit_at.empty();
    blank(config, block, lane, points, hit_at);
  }
  return any_hit;
}

}  // namespace ctg::model
