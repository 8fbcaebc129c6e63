#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <queue>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

class VerilatedContext;

namespace ctg::harness {

// A test ends at the first Failure; checks that can go on use Report
class Failure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

// Errors found on the way, printed as they come up to a limit
class Report {
 public:
  void error(const std::string& text);
  void note(const std::string& text);
  int errors() const { return errors_; }

 private:
  int errors_ = 0;
  int print_limit_ = 40;
};

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

// Plus arguments handed to every Verilator context
void set_plus_arguments(const std::vector<std::string>& arguments);

// Time advances in ticks of 1 / 19.2 GHz, so both clocks have whole
// half-periods: core_clk 384 MHz is 50 ticks, adc_clk 50 MHz is 384 ticks.
class Sim {
 public:
  static constexpr int64_t kTickHz = 19'200'000'000;
  static constexpr int64_t kCorePeriod = 50;
  static constexpr int64_t kAdcPeriod = 384;
  static constexpr int64_t kCoreCyclesPerMicrosecond = 384;

  struct Model {
    std::function<void(bool core_clk, bool adc_clk)> set_clocks;
    std::function<void()> eval;
  };

  explicit Sim(uint64_t seed);
  ~Sim();

  VerilatedContext* context() { return context_.get(); }
  Report& report();
  std::mt19937_64& random() { return random_; }
  uint64_t seed() const { return seed_; }

  void add_model(Model model);

  // Hooks. Sample hooks run before a rising edge with settled values,
  // rise hooks after it and drive the inputs of the next cycle.
  void on_core_sample(std::function<void()> hook) { core_sample_.push_back(std::move(hook)); }
  void on_core_rise(std::function<void()> hook) { core_rise_.push_back(std::move(hook)); }
  void on_adc_rise(std::function<void()> hook) { adc_rise_.push_back(std::move(hook)); }

  // One-shot events at an absolute tick, run before any edge at that tick
  void at(int64_t tick, std::function<void()> action);
  void at_core_cycle(int64_t cycle, std::function<void()> action);

  // Checkers and port checks are on once the resets have acted
  bool checking() const;

  // Inputs changed outside a hook must be settled before the next edge
  void settle();
  void touch() { dirty_ = true; }

  void step();
  void run_ticks(int64_t ticks);
  void run_core_cycles(int64_t cycles);
  void run_adc_cycles(int64_t cycles);
  void run_until(const std::function<bool()>& done, int64_t max_core_cycles, const std::string& what);

  int64_t now() const { return now_; }
  int64_t core_cycle() const { return core_cycle_; }  // edge index of the last rising edge
  int64_t adc_cycle() const { return adc_cycle_; }
  int64_t core_edge(int64_t cycle) const { return core_phase_ + cycle * kCorePeriod; }
  int64_t adc_edge(int64_t cycle) const { return adc_phase_ + cycle * kAdcPeriod; }
  int64_t core_cycle_at(int64_t tick) const;  // last core edge at or before tick
  int64_t adc_cycle_at(int64_t tick) const;

  // Watchdog on core cycles, for the whole test
  void set_watchdog(int64_t core_cycles) { watchdog_ = core_cycles; }
  int64_t watchdog() const { return watchdog_; }

 private:
  struct Event {
    int64_t tick;
    uint64_t order;
    std::function<void()> action;
    bool operator>(const Event& other) const {
      return tick != other.tick ? tick > other.tick : order > other.order;
    }
  };

  void eval_all();
  void check_context();

  std::unique_ptr<VerilatedContext> context_;
  std::mt19937_64 random_;
  uint64_t seed_;
  std::vector<Model> models_;
  std::vector<std::function<void()>> core_sample_;
  std::vector<std::function<void()>> core_rise_;
  std::vector<std::function<void()>> adc_rise_;
  std::priority_queue<Event, std::vector<Event>, std::greater<Event>> events_;
  uint64_t event_order_ = 0;

  int64_t now_ = 0;
  int64_t core_phase_;
  int64_t adc_phase_;
  bool core_clk_ = false;
  bool adc_clk_ = false;
  int64_t core_next_;  // next change of core_clk
  int64_t adc_next_;
  int64_t core_cycle_ = -1;
  int64_t adc_cycle_ = -1;
  bool dirty_ = true;
  int64_t watchdog_ = 50'000'000;
};

}  // namespace ctg::harness
