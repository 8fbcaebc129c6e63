#include "device.h"

#include "verilated.h"

namespace ctg::harness {

namespace {

Top* make_top(Sim& sim, const std::string& name) {
  Top* top = new Top(sim.context(), name.c_str());
  top->adc_rst_n = 1;
  top->core_rst_n = 1;
  top->core_clk = 0;
  top->adc_clk = 0;
  top->sync_in = 0;
  return top;
}

}  // namespace

Device::Device(Sim& sim, const std::string& name)
    : sim_(sim),
      name_(name),
      top_(make_top(sim, name)),
      mmic(sim, top_.get()),
      adc(sim, top_.get(), mmic),
      host(sim, top_.get(), name),
#if defined(CTG_BUILD_FULL)
      memory(sim, top_.get())
#else
      stream(sim, top_.get())
#endif
{
  Top* top = top_.get();
  sim_.add_model(Sim::Model{[top](bool core_clk, bool adc_clk) {
                              top->core_clk = core_clk;
                              top->adc_clk = adc_clk;
                            },
                            [top] { top->eval(); }});

  // Asserted as an edge so asynchronous resets act before the first clock
  set_adc_reset(true);
  set_core_reset(true);
}

Device::~Device() { top_->final(); }

void Device::set_adc_reset(bool asserted) {
  if (asserted == adc_in_reset_) return;
  adc_in_reset_ = asserted;
  (asserted ? adc_assert_tick_ : adc_release_tick_) = sim_.now();
  top_->adc_rst_n = !asserted;
  top_->eval();
}

void Device::set_core_reset(bool asserted) {
  if (asserted == core_in_reset_) return;
  core_in_reset_ = asserted;
  (asserted ? core_assert_tick_ : core_release_tick_) = sim_.now();
  top_->core_rst_n = !asserted;
  host.set_reset(asserted);
#if defined(CTG_BUILD_FULL)
  memory.set_reset(asserted);
#else
  stream.set_reset(asserted);
#endif
  top_->eval();
}

void Device::pulse_adc_reset(int64_t assert_tick, int64_t release_tick) {
  sim_.at(assert_tick, [this] { set_adc_reset(true); });
  sim_.at(release_tick, [this] { set_adc_reset(false); });
}

void Device::pulse_core_reset(int64_t assert_tick, int64_t release_tick) {
  sim_.at(assert_tick, [this] { set_core_reset(true); });
  sim_.at(release_tick, [this] { set_core_reset(false); });
}

Bench::Bench(uint64_t seed, int devices) : sim(seed) {
  for (int index = 0; index < devices; ++index)
    devices_.push_back(std::make_unique<Device>(sim, devices == 1 ? "dut" : format("dut%d", index)));
}

void Bench::power_on() {
  const int64_t earliest = sim.now() + 8 * Sim::kAdcPeriod;
  sim.at(sim.now() + 4 * Sim::kAdcPeriod, [this] { sim.context()->assertOn(true); });
  for (auto& device : devices_) {
    device->set_adc_reset(true);
    device->set_core_reset(true);
    Device* target = device.get();
    const int64_t adc_release = earliest + int64_t(sim.random()() % (4 * Sim::kAdcPeriod));
    const int64_t core_release = earliest + int64_t(sim.random()() % (4 * Sim::kAdcPeriod));
    sim.at(adc_release, [target] { target->set_adc_reset(false); });
    sim.at(core_release, [target] { target->set_core_reset(false); });
  }
  sim.run_ticks(12 * Sim::kAdcPeriod + 8 * Sim::kCorePeriod);
}

}  // namespace ctg::harness
