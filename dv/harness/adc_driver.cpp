#include "adc_driver.h"

namespace ctg::harness {

// TONE

namespace {

scene::Scene tone_scene(uint64_t seed, double frequency_hz, double level_dbfs, bool random_phase) {
  scene::Scene scene;
  scene.seed = seed;
  scene.tone_mode = true;
  scene.tone.frequency_hz = frequency_hz;
  scene.tone.level_dbfs = level_dbfs;
  scene.tone.random_phase = random_phase;
  return scene;
}

}  // namespace

ToneSource::ToneSource(uint64_t seed, double frequency_hz, double level_dbfs, bool random_phase)
    : generator_(tone_scene(seed, frequency_hz, level_dbfs, random_phase)) {}

model::PinSample ToneSource::at(int64_t cycle) {
  model::PinSample sample;
  if (cycle < 0) return sample;
  const int64_t start = cycle - cycle % kBlock;
  if (start != block_start_) {
    block_ = generator_.span(start, uint32_t(kBlock));
    block_start_ = start;
  }
  const uint32_t n = uint32_t(cycle - start);
  for (int lane = 0; lane < model::kLanes; ++lane) {
    sample.i[lane] = block_.i(n, lane);
    sample.q[lane] = block_.q(n, lane);
  }
  return sample;
}

// SCENE

SceneSource::SceneSource(const scene::Scene& scene, const model::Config& config)
    : generator_(scene), config_(config) {}

void SceneSource::observe(int64_t cycle, const model::MmicOutputs& mmic) {
  if (!mmic.ramp_start) return;
  const unsigned slots = config_.num_slots ? config_.num_slots : 1;
  const unsigned t = chirp_in_frame_ % slots;
  const model::Profile& profile = config_.profile_of_slot(t);
  scene::Chirp chirp;
  chirp.index = chirp_count_;
  chirp.frame = frame_;
  chirp.loop = chirp_in_frame_ / slots;
  chirp.slot = t;
  chirp.profile = config_.slot[t].profile;
  chirp.ramp_cycle = cycle;
  chirp.ramp_len = profile.ramp_len;
  chirp.window_cycle = cycle + profile.adc_start;
  chirp.window_len = config_.fft_size() * config_.decimation();
  chirp.tx_enable = mmic.tx_enable;
  for (int m = 0; m < model::kTransmitters; ++m) chirp.phase[m] = mmic.tx_phase[m];
  segments_[cycle] = generator_.chirp(chirp);

  ++chirp_count_;
  if (++chirp_in_frame_ >= config_.chirps_per_frame()) {
    chirp_in_frame_ = 0;
    ++frame_;
  }
}

model::PinSample SceneSource::at(int64_t cycle) {
  model::PinSample sample;
  auto after = segments_.upper_bound(cycle);
  if (after == segments_.begin()) return sample;
  const scene::Segment& segment = std::prev(after)->second;
  if (cycle >= segment.start_cycle + int64_t(segment.length)) return sample;
  const uint32_t n = uint32_t(cycle - segment.start_cycle);
  for (int lane = 0; lane < model::kLanes; ++lane) {
    sample.i[lane] = segment.i(n, lane);
    sample.q[lane] = segment.q(n, lane);
  }
  return sample;
}

// DRIVER

AdcDriver::AdcDriver(Sim& sim, Top* top, MmicMonitor& mmic)
    : sim_(sim), top_(top), source_(std::make_shared<SilentSource>()) {
  sim_.on_adc_rise([this, &mmic] {
    const int64_t cycle = sim_.adc_cycle();
    source_->observe(cycle, mmic.current());
    drive(cycle);
  });
  drive(-1);
}

void AdcDriver::drive(int64_t cycle) {
  const model::PinSample sample = source_->at(cycle);
  for (int lane = 0; lane < model::kLanes; ++lane) {
    set_field(top_->adc_lane_i, 14 * lane, 14, uint64_t(int64_t(sample.i[lane])) & 0x3fff);
    set_field(top_->adc_lane_q, 14 * lane, 14, uint64_t(int64_t(sample.q[lane])) & 0x3fff);
  }
  top_->time_ns = time_at(cycle);
  top_->sync_in = sync_ ? sync_(cycle) : false;
  sim_.touch();
}

}  // namespace ctg::harness
