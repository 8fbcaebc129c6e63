#pragma once

#include <cstdint>
#include <vector>

namespace ctg::harness {

// One cell of the range-Doppler map as ctg_cfar took it
struct RdCell {
  uint32_t row = 0;
  uint32_t dbin = 0;
  uint32_t power = 0;
  bool row_first = false;
  bool row_last = false;
  bool map_last = false;
};

// Cells handed over by the bound monitor of the full build, in the order
// they were transferred
class RdMonitor {
 public:
  static RdMonitor& instance();

  // False when the build carries no ctg_cfar to bind the monitor into
  static bool built();

  std::vector<RdCell>& cells() { return cells_; }
  void clear() { cells_.clear(); }
  void push(const RdCell& cell) { cells_.push_back(cell); }

 private:
  std::vector<RdCell> cells_;
};

}  // namespace ctg::harness
