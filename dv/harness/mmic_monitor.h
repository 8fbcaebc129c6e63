#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "dut.h"
#include "sim.h"
#include "timing.h"

namespace ctg::harness {

struct MmicEdge {
  int64_t cycle = 0;  // ADC cycle from which the value holds
  model::MmicOutputs value;
};

// Result of a cycle-by-cycle comparison with the model's timeline
struct MmicComparison {
  static constexpr int kSignals = 5;
  static const char* const kNames[kSignals];
  int64_t expected_edges[kSignals] = {};
  int64_t seen_edges[kSignals] = {};
  int64_t deviations[kSignals] = {};  // cycles where an edge of one side is missing on the other
  int64_t total_deviations() const;
  void print(const std::string& title) const;
};

// Records every change of the MMIC outputs and sync_out with its ADC cycle
class MmicMonitor {
 public:
  MmicMonitor(Sim& sim, Top* top);

  model::MmicOutputs read_now() const;
  const model::MmicOutputs& current() const { return current_; }
  const std::vector<MmicEdge>& edges() const { return edges_; }
  const std::vector<int64_t>& sync_cycles() const { return sync_cycles_; }
  const std::vector<int64_t>& ramp_cycles() const { return ramp_cycles_; }

  // Value in a past cycle, replayed from the edges
  model::MmicOutputs at(int64_t cycle) const;
  bool active_between(int64_t first, int64_t last) const;  // any output not inactive

  MmicComparison compare(const model::MmicTimeline& expected, int64_t first, int64_t last, Report& report,
                         int print_limit = 10) const;

  // Called after every ADC edge with the new cycle's values
  void on_cycle(std::function<void(int64_t cycle, const model::MmicOutputs& value)> hook) {
    hooks_.push_back(std::move(hook));
  }

 private:
  void rise();

  Sim& sim_;
  Top* top_;
  model::MmicOutputs current_;
  std::vector<MmicEdge> edges_;
  std::vector<int64_t> sync_cycles_;
  std::vector<int64_t> ramp_cycles_;
  std::vector<std::function<void(int64_t, const model::MmicOutputs&)>> hooks_;
};

std::string describe(const model::MmicOutputs& value);
bool inactive(const model::MmicOutputs& value);

}  // namespace ctg::harness
