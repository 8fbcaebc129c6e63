#include "mmic_monitor.h"

#include <algorithm>
#include <cstdio>

namespace ctg::harness {

const char* const MmicComparison::kNames[kSignals] = {"mmic_ramp_start", "mmic_tx_enable", "mmic_tx_phase",
                                                      "mmic_adc_window", "sync_out"};

int64_t MmicComparison::total_deviations() const {
  int64_t total = 0;
  for (int s = 0; s < kSignals; ++s) total += deviations[s];
  return total;
}

void MmicComparison::print(const std::string& title) const {
  std::printf("%s\n", title.c_str());
  std::printf("  %-16s %10s %10s %10s\n", "signal", "expected", "seen", "deviations");
  for (int s = 0; s < kSignals; ++s)
    std::printf("  %-16s %10lld %10lld %10lld\n", kNames[s], (long long)expected_edges[s],
                (long long)seen_edges[s], (long long)deviations[s]);
  std::fflush(stdout);
}

std::string describe(const model::MmicOutputs& value) {
  std::string phases;
  for (int m = 0; m < model::kTransmitters; ++m) phases += format("%s%u", m ? "," : "", value.tx_phase[m]);
  return format("ramp %d tx 0x%03x phase %s window %d sync %d", value.ramp_start, value.tx_enable,
                phases.c_str(), value.adc_window, value.sync_out);
}

bool inactive(const model::MmicOutputs& value) { return value == model::MmicOutputs{}; }

MmicMonitor::MmicMonitor(Sim& sim, Top* top) : sim_(sim), top_(top) {
  sim_.on_adc_rise([this] { rise(); });
}

model::MmicOutputs MmicMonitor::read_now() const {
  model::MmicOutputs value;
  value.ramp_start = top_->mmic_ramp_start;
  value.tx_enable = uint16_t(top_->mmic_tx_enable & 0xfff);
  for (int m = 0; m < model::kTransmitters; ++m)
    value.tx_phase[m] = uint8_t(get_field(top_->mmic_tx_phase, 6 * m, 6));
  value.adc_window = top_->mmic_adc_window;
  value.sync_out = top_->sync_out;
  return value;
}

void MmicMonitor::rise() {
  const int64_t cycle = sim_.adc_cycle();
  const model::MmicOutputs value = read_now();
  if (edges_.empty() || value != current_) edges_.push_back(MmicEdge{cycle, value});
  current_ = value;
  if (value.sync_out) sync_cycles_.push_back(cycle);
  if (value.ramp_start) ramp_cycles_.push_back(cycle);
  for (auto& hook : hooks_) hook(cycle, value);
}

model::MmicOutputs MmicMonitor::at(int64_t cycle) const {
  auto after = std::upper_bound(edges_.begin(), edges_.end(), cycle,
                                [](int64_t value, const MmicEdge& edge) { return value < edge.cycle; });
  if (after == edges_.begin()) return model::MmicOutputs{};
  return (after - 1)->value;
}

bool MmicMonitor::active_between(int64_t first, int64_t last) const {
  if (!inactive(at(first))) return true;
  for (const MmicEdge& edge : edges_)
    if (edge.cycle > first && edge.cycle < last && !inactive(edge.value)) return true;
  return false;
}

namespace {

bool same(const model::MmicOutputs& a, const model::MmicOutputs& b, int signal) {
  switch (signal) {
    case 0: return a.ramp_start == b.ramp_start;
    case 1: return a.tx_enable == b.tx_enable;
    case 2: return std::equal(a.tx_phase, a.tx_phase + model::kTransmitters, b.tx_phase);
    case 3: return a.adc_window == b.adc_window;
    default: return a.sync_out == b.sync_out;
  }
}

}  // namespace

MmicComparison MmicMonitor::compare(const model::MmicTimeline& expected, int64_t first, int64_t last,
                                    Report& report, int print_limit) const {
  MmicComparison result;
  model::MmicOutputs expected_before = expected.at(first - 1);
  model::MmicOutputs seen_before = at(first - 1);
  auto edge = std::upper_bound(edges_.begin(), edges_.end(), first - 1,
                               [](int64_t value, const MmicEdge& e) { return value < e.cycle; });
  model::MmicOutputs seen = seen_before;
  int printed = 0;
  for (int s = 0; s < MmicComparison::kSignals; ++s) {
    if (same(expected_before, seen_before, s)) continue;
    ++result.deviations[s];
    if (printed++ < print_limit)
      report.note(format("deviation on %s before ADC cycle %lld: expected %s, seen %s", MmicComparison::kNames[s],
                         (long long)first, describe(expected_before).c_str(), describe(seen_before).c_str()));
  }
  for (int64_t cycle = first; cycle < last; ++cycle) {
    while (edge != edges_.end() && edge->cycle <= cycle) {
      seen = edge->value;
      ++edge;
    }
    const model::MmicOutputs want = expected.at(cycle);
    for (int s = 0; s < MmicComparison::kSignals; ++s) {
      const bool expected_change = !same(want, expected_before, s);
      const bool seen_change = !same(seen, seen_before, s);
      result.expected_edges[s] += expected_change;
      result.seen_edges[s] += seen_change;
      if ((expected_change || seen_change) && !same(want, seen, s)) {
        ++result.deviations[s];
        if (printed < print_limit) {
          ++printed;
          report.note(format("deviation on %s in ADC cycle %lld: expected %s, seen %s",
                             MmicComparison::kNames[s], (long long)cycle, describe(want).c_str(),
                             describe(seen).c_str()));
        }
      }
    }
    expected_before = want;
    seen_before = seen;
  }
  return result;
}

}  // namespace ctg::harness
