#include "sim.h"

#include <cstdarg>
#include <cstdio>

#include "verilated.h"

namespace ctg::harness {

std::string format(const char* pattern, ...) {
  char text[1024];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof(text), pattern, args);
  va_end(args);
  return text;
}

void Report::error(const std::string& text) {
  ++errors_;
  if (errors_ <= print_limit_) std::printf("ERROR: %s\n", text.c_str());
  if (errors_ == print_limit_ + 1) std::printf("ERROR: further errors not printed\n");
  std::fflush(stdout);
}

void Report::note(const std::string& text) {
  std::printf("  %s\n", text.c_str());
  std::fflush(stdout);
}

namespace {

// Plus arguments of the command line, passed on to every context
std::vector<std::string>& plus_arguments() {
  static std::vector<std::string> arguments;
  return arguments;
}

}  // namespace

void set_plus_arguments(const std::vector<std::string>& arguments) { plus_arguments() = arguments; }

Sim::Sim(uint64_t seed) : context_(new VerilatedContext), random_(seed), seed_(seed) {
  // Random initial state, reproducible from the test seed
  context_->randReset(2);
  context_->randSeed(int((seed * 2654435761u) & 0x7fffffff) | 1);
  std::vector<const char*> argv = {"harness"};
  for (const std::string& argument : plus_arguments()) argv.push_back(argument.c_str());
  context_->commandArgs(int(argv.size()), argv.data());
  context_->fatalOnError(false);

  // Two-state start: flops hold random values until the first clock edge
  // under reset, so checkers wait for Bench::power_on to enable them
  context_->assertOn(false);

  // Independent clock phases
  core_phase_ = 1 + int64_t(random_() % kCorePeriod);
  adc_phase_ = 1 + int64_t(random_() % kAdcPeriod);
  core_next_ = core_phase_;
  adc_next_ = adc_phase_;
}

Sim::~Sim() = default;

Report& global_report();
Report& Sim::report() { return global_report(); }

bool Sim::checking() const { return context_->assertOn(); }

void Sim::add_model(Model model) {
  model.set_clocks(core_clk_, adc_clk_);
  model.eval();
  models_.push_back(std::move(model));
}

void Sim::at(int64_t tick, std::function<void()> action) {
  if (tick < now_) throw Failure(format("event scheduled in the past (tick %lld, now %lld)",
                                        (long long)tick, (long long)now_));
  events_.push(Event{tick, event_order_++, std::move(action)});
}

void Sim::at_core_cycle(int64_t cycle, std::function<void()> action) {
  // Just after the edge, so the action drives the inputs of that cycle
  at(core_edge(cycle) + 1, std::move(action));
}

int64_t Sim::core_cycle_at(int64_t tick) const {
  if (tick < core_phase_) return -1;
  return (tick - core_phase_) / kCorePeriod;
}

int64_t Sim::adc_cycle_at(int64_t tick) const {
  if (tick < adc_phase_) return -1;
  return (tick - adc_phase_) / kAdcPeriod;
}

void Sim::check_context() {
  if (context_->gotError()) throw Failure("simulation reported an error (assertion or $error)");
  if (context_->gotFinish()) throw Failure("simulation called $finish or $stop");
}

void Sim::eval_all() {
  context_->time(uint64_t(now_) * 625 / 12);
  for (Model& model : models_) model.eval();
  dirty_ = false;
  check_context();
}

void Sim::settle() {
  if (dirty_) eval_all();
}

void Sim::step() {
  int64_t next = core_next_ < adc_next_ ? core_next_ : adc_next_;
  if (!events_.empty() && events_.top().tick <= next) next = events_.top().tick;
  now_ = next;

  // Timed events
  while (!events_.empty() && events_.top().tick == now_) {
    std::function<void()> action = events_.top().action;
    events_.pop();
    action();
    dirty_ = true;
  }
  if (now_ != core_next_ && now_ != adc_next_) {
    settle();
    return;
  }

  const bool core_change = now_ == core_next_;
  const bool adc_change = now_ == adc_next_;
  const bool core_rise = core_change && !core_clk_;
  const bool adc_rise = adc_change && !adc_clk_;

  // Handshakes as the coming edge sees them
  if (core_rise) {
    settle();
    for (auto& hook : core_sample_) hook();
  }

  if (core_change) {
    core_clk_ = !core_clk_;
    core_next_ += kCorePeriod / 2;
  }
  if (adc_change) {
    adc_clk_ = !adc_clk_;
    adc_next_ += kAdcPeriod / 2;
  }
  for (Model& model : models_) model.set_clocks(core_clk_, adc_clk_);
  eval_all();

  if (core_rise) {
    ++core_cycle_;
    if (core_cycle_ > watchdog_)
      throw Failure(format("watchdog: no end after %lld core cycles", (long long)watchdog_));
    for (auto& hook : core_rise_) hook();
    dirty_ = true;
  }
  if (adc_rise) {
    ++adc_cycle_;
    for (auto& hook : adc_rise_) hook();
    dirty_ = true;
  }
}

void Sim::run_ticks(int64_t ticks) {
  const int64_t end = now_ + ticks;
  bool marker = false;
  at(end, [&marker] { marker = true; });
  while (!marker) step();
}

void Sim::run_core_cycles(int64_t cycles) {
  const int64_t end = core_cycle_ + cycles;
  while (core_cycle_ < end) step();
}

void Sim::run_adc_cycles(int64_t cycles) {
  const int64_t end = adc_cycle_ + cycles;
  while (adc_cycle_ < end) step();
}

void Sim::run_until(const std::function<bool()>& done, int64_t max_core_cycles, const std::string& what) {
  const int64_t limit = core_cycle_ + max_core_cycles;
  while (!done()) {
    if (core_cycle_ >= limit)
      throw Failure(format("time-out after %lld core cycles waiting for %s", (long long)max_core_cycles,
                           what.c_str()));
    step();
  }
}

}  // namespace ctg::harness
