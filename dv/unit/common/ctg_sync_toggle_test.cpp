// Events through ctg_sync_toggle with resets of each side in between.
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vctg_sync_toggle_tb.h"

namespace {

constexpr uint64_t kCorePeriodPs = 2604;
constexpr uint64_t kAdcPeriodPs = 20000;

std::string plus_arg(VerilatedContext& context, const char* name, const char* fallback) {
  const std::string key = std::string(name) + "=";
  const std::string match = context.commandArgsPlusMatch(key.c_str());
  if (match.empty()) return fallback;
  return match.substr(key.size() + 1);
}

struct Window {
  uint64_t start_ps;
  uint64_t end_ps;
};

}  // namespace

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const std::string mode = plus_arg(*context, "mode", "adc_to_core");
  const uint32_t seed = static_cast<uint32_t>(std::stoul(plus_arg(*context, "seed", "1")));
  const bool source_is_adc = mode == "adc_to_core";
  const uint64_t src_period = source_is_adc ? kAdcPeriodPs : kCorePeriodPs;
  const uint64_t dst_period = source_is_adc ? kCorePeriodPs : kAdcPeriodPs;
  const uint64_t min_spacing = 3 * dst_period + src_period;
  const uint64_t latency = src_period + 4 * dst_period;

  Vctg_sync_toggle_tb top{context.get()};
  std::mt19937_64 rng(seed);
  auto uniform = [&](uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng);
  };

  // Reset windows of either side; events near them may be lost but never invented.
  std::vector<Window> resets[2];
  resets[0].push_back({0, 3 * kAdcPeriodPs + 777});
  resets[1].push_back({0, 4 * kAdcPeriodPs + 123});
  uint64_t time_ps = 10 * kAdcPeriodPs;
  const uint64_t end_ps = 4'000'000'000ull;
  while (time_ps < end_ps - 100'000'000ull) {
    time_ps += uniform(20'000'000, 80'000'000);
    const int side = static_cast<int>(uniform(0, 1));
    const uint64_t length = uniform(200, 20 * kAdcPeriodPs);
    resets[side].push_back({time_ps, time_ps + length});
    time_ps += length;
  }

  std::vector<uint64_t> sent;
  std::vector<uint64_t> seen;
  uint64_t next_src_rise = src_period;
  uint64_t next_dst_rise = dst_period + 1237;
  uint64_t last_pulse_ps = 0;
  uint64_t errors = 0;
  size_t reset_index[2] = {0, 0};

  // Start with both resets released so that their assertion is an edge the flops see.
  top.src_clk = 0;
  top.dst_clk = 0;
  top.src_rst_raw_n = 1;
  top.dst_rst_raw_n = 1;
  top.src_pulse = 0;
  top.eval();
  top.src_rst_raw_n = 0;
  top.dst_rst_raw_n = 0;
  top.eval();

  while (true) {
    const uint64_t now = std::min(next_src_rise, next_dst_rise);
    if (now > end_ps) break;
    context->time(now);

    // Raw reset levels at this time
    for (int side = 0; side < 2; ++side) {
      const std::vector<Window>& list = resets[side];
      while (reset_index[side] < list.size() && list[reset_index[side]].end_ps < now) {
        ++reset_index[side];
      }
      const bool in_reset = reset_index[side] < list.size() &&
                            list[reset_index[side]].start_ps <= now;
      if (side == 0) {
        top.src_rst_raw_n = !in_reset;
      } else {
        top.dst_rst_raw_n = !in_reset;
      }
    }
    top.eval();

    if (now == next_src_rise) {
      const bool pulsed = top.src_pulse;
      const bool src_running = top.src_rst_n;
      top.src_clk = 1;
      top.eval();
      top.src_clk = 0;
      top.eval();
      if (pulsed && src_running) sent.push_back(now);
      top.src_pulse = 0;
      if (top.src_rst_n && now >= last_pulse_ps + min_spacing + uniform(0, 3) * dst_period &&
          uniform(0, 3) == 0) {
        top.src_pulse = 1;
        last_pulse_ps = now + src_period;
      }
      top.eval();
      next_src_rise += src_period;
    } else {
      top.dst_clk = 1;
      top.eval();
      if (top.dst_pulse) {
        if (!top.dst_rst_n) {
          if (errors++ < 10) std::printf("ERROR at %" PRIu64 " ps: pulse in reset\n", now);
        }
        seen.push_back(now);
      }
      top.dst_clk = 0;
      top.eval();
      next_dst_rise += dst_period;
    }
  }
  top.final();

  // Match every destination pulse to the oldest unmatched source pulse within the latency.
  auto near_reset = [&](uint64_t sent_ps) {
    for (int side = 0; side < 2; ++side) {
      for (const Window& window : resets[side]) {
        if (window.start_ps <= sent_ps + latency + 3 * dst_period &&
            window.end_ps + 3 * std::max(src_period, dst_period) >= sent_ps) {
          return true;
        }
      }
    }
    return false;
  };
  size_t next_sent = 0;
  uint64_t lost = 0;
  for (const uint64_t seen_ps : seen) {
    while (next_sent < sent.size() && sent[next_sent] + latency < seen_ps) {
      if (!near_reset(sent[next_sent])) {
        if (errors++ < 10) std::printf("ERROR: event at %" PRIu64 " ps lost\n", sent[next_sent]);
      }
      ++lost;
      ++next_sent;
    }
    if (next_sent < sent.size() && sent[next_sent] < seen_ps) {
      ++next_sent;
    } else if (errors++ < 10) {
      std::printf("ERROR: pulse at %" PRIu64 " ps matches no event\n", seen_ps);
    }
  }
  for (; next_sent < sent.size(); ++next_sent) {
    if (sent[next_sent] + latency < end_ps && !near_reset(sent[next_sent])) {
      if (errors++ < 10) std::printf("ERROR: event at %" PRIu64 " ps lost\n", sent[next_sent]);
    }
  }

  std::printf("  %zu events, %zu pulses, %" PRIu64 " lost near a reset, %zu resets\n", sent.size(),
              seen.size(), lost, resets[0].size() + resets[1].size());
  if (sent.size() < 1000) {
    ++errors;
    std::printf("ERROR: too few events\n");
  }
  std::printf("sync_toggle %s seed %u: %s\n", mode.c_str(), seed, errors == 0 ? "pass" : "fail");
  return errors == 0 ? 0 : 1;
}
