// Random traffic and single-side resets through ctg_fifo_async.
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <limits>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vctg_fifo_async_tb.h"

namespace {

constexpr uint64_t kCorePeriodPs = 2604;
constexpr uint64_t kAdcPeriodPs = 20000;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

enum Side { kWrite = 0, kRead = 1 };

// One reset of the write side, the read side or both.
struct ResetEvent {
  bool side_used[2];
  bool held;  // long enough for both ports to close before it ends
  uint64_t assert_ps[2];
  uint64_t release_ps[2];
  uint64_t start_ps;
  uint64_t end_ps;
  uint64_t boundary_ps;
};

struct Action {
  uint64_t time_ps;
  int side;
  int level;
};

struct Word {
  uint64_t accept_ps;
  uint64_t receive_ps;
  bool received;
};

std::string plus_arg(VerilatedContext& context, const char* name, const char* fallback) {
  const std::string key = std::string(name) + "=";
  const std::string match = context.commandArgsPlusMatch(key.c_str());
  if (match.empty()) return fallback;
  return match.substr(key.size() + 1);
}

class FifoAsyncBench {
 public:
  FifoAsyncBench(VerilatedContext& context, bool write_is_adc, uint32_t seed, int event_count)
      : context_(context),
        top_(new Vctg_fifo_async_tb{&context}),
        rng_(seed),
        event_count_(event_count) {
    period_ps_[kWrite] = write_is_adc ? kAdcPeriodPs : kCorePeriodPs;
    period_ps_[kRead] = write_is_adc ? kCorePeriodPs : kAdcPeriodPs;
    slow_period_ps_ = kAdcPeriodPs;
  }

  int run();

 private:
  uint64_t uniform(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng_);
  }
  bool chance(double probability) { return std::bernoulli_distribution(probability)(rng_); }

  void schedule();
  void eval_and_check(int clock_side);
  void on_write_edge(uint64_t now);
  void on_read_edge(uint64_t now);
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool producer_quiet(uint64_t now) const;
  void final_checks();

  VerilatedContext& context_;
  std::unique_ptr<Vctg_fifo_async_tb> top_;
  std::mt19937_64 rng_;
  int event_count_;
  uint64_t period_ps_[2];
  uint64_t slow_period_ps_;

  std::vector<ResetEvent> events_;
  std::vector<Action> actions_;
  uint64_t end_ps_ = 0;
  uint64_t drain_ps_ = 0;

  std::vector<Word> words_;
  std::vector<uint32_t> received_order_;
  double valid_rate_ = 0.5;
  double ready_rate_ = 0.5;
  uint64_t next_rate_change_ps_ = 0;
  bool wr_was_in_reset_ = true;
  bool rd_was_in_reset_ = true;
  int errors_ = 0;
  uint64_t checked_closures_ = 0;
  uint64_t overflow_pulses_ = 0;
};

void FifoAsyncBench::fail(const char* format, ...) {
  if (errors_ < 10) {
    std::printf("ERROR at %" PRIu64 " ps: ", context_.time());
    va_list args;
    va_start(args, format);
    std::vprintf(format, args);
    va_end(args);
    std::printf("\n");
  }
  ++errors_;
}

void FifoAsyncBench::schedule() {
  // Power-on reset of both sides.
  ResetEvent power_on{};
  power_on.side_used[kWrite] = power_on.side_used[kRead] = true;
  power_on.held = false;
  power_on.assert_ps[kWrite] = power_on.assert_ps[kRead] = 0;
  power_on.release_ps[kWrite] = uniform(2 * slow_period_ps_, 6 * slow_period_ps_);
  power_on.release_ps[kRead] = uniform(2 * slow_period_ps_, 6 * slow_period_ps_);
  power_on.start_ps = 0;
  power_on.end_ps = std::max(power_on.release_ps[kWrite], power_on.release_ps[kRead]);
  power_on.boundary_ps = power_on.end_ps + 30 * slow_period_ps_;
  events_.push_back(power_on);

  uint64_t time_ps = power_on.boundary_ps;
  for (int index = 0; index < event_count_; ++index) {
    time_ps += uniform(5'000'000, 40'000'000);
    ResetEvent event{};
    const int kind = static_cast<int>(uniform(0, 5));
    // Kinds: 0, 1 held reset of one side; 2, 3 short pulse of one side; 4, 5 both sides.
    if (kind <= 3) {
      const int side = kind & 1;
      event.side_used[side] = true;
      event.held = kind <= 1;
      event.assert_ps[side] = time_ps + uniform(0, period_ps_[side] - 1);
      const uint64_t length = event.held ? uniform(5 * slow_period_ps_, 40 * slow_period_ps_)
                                         : uniform(200, 3 * period_ps_[side]);
      event.release_ps[side] = event.assert_ps[side] + length;
      event.start_ps = event.assert_ps[side];
      event.end_ps = event.release_ps[side];
    } else {
      event.held = true;
      event.start_ps = kNever;
      event.end_ps = 0;
      for (int side = 0; side < 2; ++side) {
        event.side_used[side] = true;
        event.assert_ps[side] = time_ps + uniform(0, 10 * slow_period_ps_);
        event.release_ps[side] = event.assert_ps[side] + uniform(5 * slow_period_ps_, 30 * slow_period_ps_);
        event.start_ps = std::min(event.start_ps, event.assert_ps[side]);
        event.end_ps = std::max(event.end_ps, event.release_ps[side]);
      }
    }
    event.boundary_ps = event.held ? event.end_ps : event.end_ps + 30 * slow_period_ps_;
    events_.push_back(event);
    time_ps = event.boundary_ps;
  }
  drain_ps_ = time_ps + uniform(5'000'000, 20'000'000);
  end_ps_ = drain_ps_ + 200 * slow_period_ps_;

  for (const ResetEvent& event : events_) {
    for (int side = 0; side < 2; ++side) {
      if (!event.side_used[side]) continue;
      actions_.push_back({event.assert_ps[side], side, 0});
      actions_.push_back({event.release_ps[side], side, 1});
    }
  }
  std::sort(actions_.begin(), actions_.end(),
            [](const Action& a, const Action& b) { return a.time_ps < b.time_ps; });
}

bool FifoAsyncBench::producer_quiet(uint64_t now) const {
  // Short pulses are checked with the producer idle until the handshake has settled.
  for (const ResetEvent& event : events_) {
    if (!event.held && now >= event.start_ps && now <= event.boundary_ps) return true;
  }
  return now >= drain_ps_;
}

// A port may change only at an edge of its own clock, or while its own side is in reset.
void FifoAsyncBench::eval_and_check(int clock_side) {
  const bool wr_ready_before = top_->wr_ready;
  const bool rd_valid_before = top_->rd_valid;
  top_->eval();
  if (top_->wr_ready != wr_ready_before && clock_side != kWrite && top_->wr_rst_n) {
    fail("wr_ready changed from %d outside a write clock edge", wr_ready_before);
  }
  if (top_->rd_valid != rd_valid_before && clock_side != kRead && top_->rd_rst_n) {
    fail("rd_valid changed from %d outside a read clock edge", rd_valid_before);
  }

  // Held resets close both ports within four slow cycles of the assertion.
  const uint64_t now = context_.time();
  for (const ResetEvent& event : events_) {
    if (event.held && now >= event.start_ps + 4 * slow_period_ps_ && now <= event.end_ps) {
      ++checked_closures_;
      if (top_->wr_ready || top_->rd_valid) {
        fail("port open during a held reset (wr_ready %d, rd_valid %d)", top_->wr_ready,
             top_->rd_valid);
      }
    }
  }
}

void FifoAsyncBench::on_write_edge(uint64_t now) {
  const bool accepted = top_->wr_valid && top_->wr_ready;
  if (top_->wr_overflow) ++overflow_pulses_;
  top_->wr_clk = 1;
  eval_and_check(kWrite);
  if (accepted) words_.push_back({now, 0, false});

  // Producer, held in reset with its side
  if (!top_->wr_rst_n) {
    top_->wr_valid = 0;
    wr_was_in_reset_ = true;
  } else if (producer_quiet(now)) {
    top_->wr_valid = 0;
  } else if (wr_was_in_reset_) {
    // Offer a word in the first cycle after the reset ends.
    top_->wr_valid = 1;
    wr_was_in_reset_ = false;
  } else if (top_->wr_valid && !accepted) {
    top_->wr_valid = 1;
  } else {
    top_->wr_valid = chance(valid_rate_);
  }
  // A FIFO wider than 32 bits carries the complement of the word in its upper half.
  const uint32_t word = static_cast<uint32_t>(words_.size());
  top_->wr_data = (static_cast<uint64_t>(~word) << 32) | word;
  eval_and_check(kWrite);
}

void FifoAsyncBench::on_read_edge(uint64_t now) {
  const bool popped = top_->rd_valid && top_->rd_ready;
  const uint64_t raw = top_->rd_data;
  const uint32_t data = static_cast<uint32_t>(raw);
  const bool wide = sizeof(top_->rd_data) > sizeof(uint32_t);
  top_->rd_clk = 1;
  eval_and_check(kRead);
  if (popped) {
    if (wide && static_cast<uint32_t>(raw >> 32) != static_cast<uint32_t>(~data)) {
      fail("upper half of word %" PRIu32 " corrupted", data);
    } else if (data >= words_.size()) {
      fail("received word %" PRIu32 " never written (%zu written)", data, words_.size());
    } else if (words_[data].received) {
      fail("word %" PRIu32 " received twice", data);
    } else {
      words_[data].received = true;
      words_[data].receive_ps = now;
      received_order_.push_back(data);
    }
  }

  // Consumer, held in reset with its side
  if (!top_->rd_rst_n) {
    top_->rd_ready = 0;
    rd_was_in_reset_ = true;
  } else if (rd_was_in_reset_) {
    top_->rd_ready = 1;
    rd_was_in_reset_ = false;
  } else {
    top_->rd_ready = now >= drain_ps_ || chance(ready_rate_);
  }
  eval_and_check(kRead);
}

void FifoAsyncBench::final_checks() {
  // Order and duplicates
  for (size_t index = 1; index < received_order_.size(); ++index) {
    if (received_order_[index] <= received_order_[index - 1]) {
      fail("word %" PRIu32 " received after word %" PRIu32, received_order_[index],
           received_order_[index - 1]);
    }
  }

  // A reset boundary splits the traffic into intervals. A word never crosses a boundary,
  // and within an interval only the newest words may be lost to the flush.
  std::vector<uint64_t> boundaries;
  for (const ResetEvent& event : events_) boundaries.push_back(event.boundary_ps);
  std::sort(boundaries.begin(), boundaries.end());
  auto interval = [&](uint64_t time_ps) {
    return static_cast<uint64_t>(std::upper_bound(boundaries.begin(), boundaries.end(), time_ps) -
                                 boundaries.begin());
  };

  uint64_t lost = 0;
  for (size_t seq = 0; seq < words_.size(); ++seq) {
    const Word& word = words_[seq];
    const uint64_t accept_interval = interval(word.accept_ps);
    if (word.received && interval(word.receive_ps) != accept_interval) {
      fail("stale word %zu delivered after a reset boundary (interval %" PRIu64 ")", seq,
           accept_interval);
    }
    if (!word.received) {
      ++lost;
      if (accept_interval == boundaries.size()) {
        fail("word %zu lost with no reset after it", seq);
      }
      for (size_t later = seq + 1; later < words_.size(); ++later) {
        if (interval(words_[later].accept_ps) != accept_interval) break;
        if (words_[later].received) {
          fail("word %zu lost but later word %zu delivered", seq, later);
          break;
        }
      }
    }
  }
  if (checked_closures_ == 0) fail("no held reset was checked");
  std::printf("  %zu words written, %zu received, %" PRIu64 " flushed, %zu resets, "
              "%" PRIu64 " refused offers\n",
              words_.size(), received_order_.size(), lost, events_.size(), overflow_pulses_);
}

int FifoAsyncBench::run() {
  schedule();
  // Start with both resets released so that their assertion is an edge the flops see.
  top_->wr_clk = 0;
  top_->rd_clk = 0;
  top_->wr_rst_raw_n = 1;
  top_->rd_rst_raw_n = 1;
  top_->wr_valid = 0;
  top_->rd_ready = 0;
  top_->wr_data = 0;
  context_.time(0);
  top_->eval();
  top_->wr_rst_raw_n = 0;
  top_->rd_rst_raw_n = 0;
  top_->eval();

  uint64_t next_rise[2] = {period_ps_[kWrite], period_ps_[kRead] + 1237};
  uint64_t next_fall[2] = {next_rise[kWrite] + period_ps_[kWrite] / 2,
                           next_rise[kRead] + period_ps_[kRead] / 2};
  size_t next_action = 0;

  while (errors_ == 0 && !context_.gotFinish()) {
    uint64_t now = std::min({next_rise[kWrite], next_rise[kRead], next_fall[kWrite], next_fall[kRead]});
    if (next_action < actions_.size()) now = std::min(now, actions_[next_action].time_ps);
    if (now > end_ps_) break;
    context_.time(now);

    if (now >= next_rate_change_ps_) {
      static const double kRates[] = {0.05, 0.3, 0.7, 1.0};
      valid_rate_ = kRates[uniform(0, 3)];
      ready_rate_ = kRates[uniform(0, 3)];
      next_rate_change_ps_ = now + uniform(500'000, 5'000'000);
    }

    if (next_action < actions_.size() && actions_[next_action].time_ps == now) {
      const Action& action = actions_[next_action++];
      if (action.side == kWrite) {
        top_->wr_rst_raw_n = action.level;
      } else {
        top_->rd_rst_raw_n = action.level;
      }
      eval_and_check(-1);
      continue;
    }
    if (next_rise[kWrite] == now) {
      on_write_edge(now);
      next_rise[kWrite] += period_ps_[kWrite];
    } else if (next_rise[kRead] == now) {
      on_read_edge(now);
      next_rise[kRead] += period_ps_[kRead];
    } else if (next_fall[kWrite] == now) {
      top_->wr_clk = 0;
      eval_and_check(kWrite);
      next_fall[kWrite] += period_ps_[kWrite];
    } else {
      top_->rd_clk = 0;
      eval_and_check(kRead);
      next_fall[kRead] += period_ps_[kRead];
    }
  }
  if (context_.gotFinish()) fail("simulation stopped early");
  if (errors_ == 0) final_checks();
  top_->final();
  return errors_;
}

}  // namespace

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  context->timeunit(-12);
  context->timeprecision(-12);
  const std::string mode = plus_arg(*context, "mode", "adc_to_core");
  const uint32_t seed = static_cast<uint32_t>(std::stoul(plus_arg(*context, "seed", "1")));
  const int events = std::stoi(plus_arg(*context, "events", "40"));
  if (mode != "adc_to_core" && mode != "core_to_adc") {
    std::printf("FAIL fifo_async: unknown mode %s\n", mode.c_str());
    return 1;
  }

  FifoAsyncBench bench(*context, mode == "adc_to_core", seed, events);
  const int errors = bench.run();
  std::printf("fifo_async %s seed %u: %s\n", mode.c_str(), seed, errors == 0 ? "pass" : "fail");
  return errors == 0 ? 0 : 1;
}
