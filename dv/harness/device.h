#pragma once

#include <cstdint>
#include <memory>
#include <string>

#include "adc_driver.h"
#include "axi_memory.h"
#include "axil_master.h"
#include "dut.h"
#include "mmic_monitor.h"
#include "sim.h"
#include "stream_sink.h"

namespace ctg::harness {

// One Verilated top with its drivers and monitors, on the shared clocks
class Device {
 public:
  Device(Sim& sim, const std::string& name);
  ~Device();
  Device(const Device&) = delete;
  Device& operator=(const Device&) = delete;

  const std::string& name() const { return name_; }
  Sim& sim() { return sim_; }
  Top& top() { return *top_; }

  // Resets, applied at the current tick (asserted asynchronously)
  void set_adc_reset(bool asserted);
  void set_core_reset(bool asserted);
  bool adc_in_reset() const { return adc_in_reset_; }
  bool core_in_reset() const { return core_in_reset_; }
  int64_t adc_release_tick() const { return adc_release_tick_; }
  int64_t core_release_tick() const { return core_release_tick_; }
  int64_t core_assert_tick() const { return core_assert_tick_; }
  int64_t adc_assert_tick() const { return adc_assert_tick_; }

  // Reset pulses at absolute ticks
  void pulse_adc_reset(int64_t assert_tick, int64_t release_tick);
  void pulse_core_reset(int64_t assert_tick, int64_t release_tick);

 private:
  Sim& sim_;
  std::string name_;
  std::unique_ptr<Top> top_;
  bool adc_in_reset_ = false;
  bool core_in_reset_ = false;
  int64_t adc_release_tick_ = -1;
  int64_t core_release_tick_ = -1;
  int64_t adc_assert_tick_ = 0;
  int64_t core_assert_tick_ = 0;

 public:
  MmicMonitor mmic;
  AdcDriver adc;
  AxiLiteMaster host;
#if defined(CTG_BUILD_FULL)
  AxiMemory memory;
#else
  StreamSink stream;
#endif
};

// The simulation and its devices. Both resets are asserted at time zero.
class Bench {
 public:
  explicit Bench(uint64_t seed, int devices = 1);
  Sim sim;
  Device& dut(int index = 0) { return *devices_.at(size_t(index)); }
  int devices() const { return int(devices_.size()); }

  // Releases both resets of every device at independent random ticks after
  // at least eight ADC cycles, then waits for the register ports
  void power_on();

 private:
  std::vector<std::unique_ptr<Device>> devices_;
};

}  // namespace ctg::harness
