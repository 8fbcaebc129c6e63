#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>

#include "adc_front.h"
#include "config.h"
#include "dut.h"
#include "mmic_monitor.h"
#include "scene.h"
#include "sim.h"

namespace ctg::harness {

// ADC pin samples as a function of the ADC cycle. A source may look at the
// MMIC outputs of a cycle before it is asked for that cycle's sample, and
// answers again for any cycle it has driven, so the model can replay them.
class AdcSource {
 public:
  virtual ~AdcSource() = default;
  virtual void observe(int64_t cycle, const model::MmicOutputs& mmic) {
    (void)cycle;
    (void)mmic;
  }
  virtual model::PinSample at(int64_t cycle) = 0;
  model::PinSource pins() {
    return [this](int64_t cycle) { return at(cycle); };
  }
};

class SilentSource : public AdcSource {
 public:
  model::PinSample at(int64_t) override { return {}; }
};

// One complex tone per lane from the scene generator's tone mode, the same
// in every cycle whether a chirp is running or not
class ToneSource : public AdcSource {
 public:
  ToneSource(uint64_t seed, double frequency_hz, double level_dbfs, bool random_phase = true);
  model::PinSample at(int64_t cycle) override;

 private:
  static constexpr int64_t kBlock = 4096;
  scene::Generator generator_;
  int64_t block_start_ = -1;
  scene::Segment block_;
};

// Point targets, noise and interferers per chirp. Each ramp start seen on
// the MMIC outputs makes one segment from the configuration in force.
class SceneSource : public AdcSource {
 public:
  SceneSource(const scene::Scene& scene, const model::Config& config);
  void set_config(const model::Config& config) { config_ = config; }
  void observe(int64_t cycle, const model::MmicOutputs& mmic) override;
  model::PinSample at(int64_t cycle) override;
  uint32_t chirps() const { return chirp_count_; }

 private:
  scene::Generator generator_;
  model::Config config_;
  uint32_t chirp_count_ = 0;
  uint32_t chirp_in_frame_ = 0;
  uint32_t frame_ = 0;
  std::map<int64_t, scene::Segment> segments_;
};

// Drives adc_lane_i, adc_lane_q, time_ns and sync_in after every ADC edge
class AdcDriver {
 public:
  AdcDriver(Sim& sim, Top* top, MmicMonitor& mmic);
  AdcDriver(const AdcDriver&) = delete;

  void set_source(std::shared_ptr<AdcSource> source) { source_ = std::move(source); }
  AdcSource& source() { return *source_; }

  // Time bus: time_ns = start + 20 ns per ADC cycle from cycle 0
  void set_time_start(uint64_t start_ns) { time_start_ = start_ns; }
  uint64_t time_at(int64_t cycle) const { return time_start_ + uint64_t(cycle) * 20; }
  uint64_t time_start() const { return time_start_; }

  // sync_in in each cycle, low unless set
  void set_sync_source(std::function<bool(int64_t cycle)> sync) { sync_ = std::move(sync); }

 private:
  void drive(int64_t cycle);

  Sim& sim_;
  Top* top_;
  std::shared_ptr<AdcSource> source_;
  uint64_t time_start_ = 0;
  std::function<bool(int64_t)> sync_;
};

}  // namespace ctg::harness
