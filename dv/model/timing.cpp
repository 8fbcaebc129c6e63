#include "timing.h"

#include <algorithm>
#include <cstring>
#include <stdexcept>

namespace ctg::model {

TimeBus linear_time_bus(uint64_t time_at_zero_ns, uint64_t step_ns) {
  return [=](int64_t cycle) { return time_at_zero_ns + uint64_t(cycle) * step_ns; };
}

bool MmicOutputs::operator==(const MmicOutputs& other) const {
  return ramp_start == other.ramp_start && tx_enable == other.tx_enable &&
         std::memcmp(tx_phase, other.tx_phase, sizeof(tx_phase)) == 0 &&
         adc_window == other.adc_window && sync_out == other.sync_out;
}

// DITHER

uint8_t TimingEngine::dither(uint16_t seed, uint32_t frame) {
  uint16_t state = uint16_t(seed ^ uint16_t(frame & 0xffff));
  if (state == 0) state = 0xACE1;
  for (int step = 0; step < 16; ++step) {
    const uint16_t lsb = state & 1u;
    state = uint16_t(state >> 1);
    if (lsb) state ^= 0xB400;
  }
  return uint8_t(state & 0xff);
}

// FRAME SCHEDULE

FrameSchedule TimingEngine::frame(const Config& config, uint32_t frame_number, int64_t start,
                                  bool overrun, uint8_t generation, const TimeBus& time_bus) {
  FrameSchedule frame;
  frame.frame = frame_number;
  frame.start = start;
  frame.overrun = overrun;
  frame.generation = generation;
  frame.sync_out = config.sync_out_en;
  frame.dither = config.dither_en ? dither(config.dither_seed, frame_number) : 0;

  const unsigned slots = config.num_slots;
  const unsigned count = config.chirps_per_frame();
  const uint32_t window_len = config.fft_size() * config.decimation();
  int64_t chirp_start = start;
  for (unsigned c = 0; c < count; ++c) {
    const unsigned t = c % slots;
    const Slot& slot = config.slot[t];
    const Profile& profile = config.profile[slot.profile];
    ChirpEvent chirp;
    chirp.frame = frame_number;
    chirp.chirp = c;
    chirp.loop = c / slots;
    chirp.slot = t;
    chirp.profile = slot.profile;
    chirp.start = chirp_start;
    chirp.ramp = chirp_start + profile.idle + frame.dither;
    chirp.end = chirp.ramp + profile.ramp_len;
    chirp.tx_on = chirp.ramp - profile.tx_lead;
    chirp.window = chirp.ramp + profile.adc_start;
    chirp.window_len = window_len;
    chirp.tx_enable = slot.tx_enable & 0xfff;
    for (int m = 0; m < kTransmitters; ++m) chirp.phase[m] = slot.phase[m] & 63;
    chirp.timestamp = time_bus(chirp.ramp);
    chirp.generation = generation;
    chirp.first_of_frame = c == 0;
    chirp.last_of_frame = c + 1 == count;
    chirp.frame_overrun = overrun;
    frame.chirps.push_back(chirp);
    chirp_start = chirp.end;
  }
  frame.first_ramp = frame.chirps.front().ramp;
  frame.timestamp = frame.chirps.front().timestamp;
  frame.last_end = chirp_start;
  if (config.slave) {
    frame.overrun = false;
    for (ChirpEvent& chirp : frame.chirps) chirp.frame_overrun = false;
    frame.next_start = frame.last_end;
    return frame;
  }
  const int64_t programmed = start + int64_t(config.frame_period);
  frame.next_overrun = frame.last_end > programmed;
  frame.next_start = frame.next_overrun ? frame.last_end : programmed;
  return frame;
}

std::vector<FrameSchedule> TimingEngine::master_run(const Config& config, int64_t first_start,
                                                    uint32_t first_frame, unsigned frames,
                                                    uint8_t generation, const TimeBus& time_bus) {
  MasterRun run(first_start, first_frame, time_bus);
  for (unsigned f = 0; f < frames && run.can_continue(); ++f) run.next(config, generation);
  return run.frames();
}

unsigned TimingEngine::sync_timeouts(int64_t wait_start, int64_t until, uint32_t timeout) {
  if (timeout == 0 || until <= wait_start) return 0;
  return unsigned((until - 1 - wait_start) / int64_t(timeout));
}

std::vector<int64_t> TimingEngine::sync_timeout_cycles(int64_t wait_start, int64_t until, uint32_t timeout) {
  std::vector<int64_t> cycles;
  const unsigned count = sync_timeouts(wait_start, until, timeout);
  for (unsigned k = 1; k <= count; ++k) cycles.push_back(wait_start + int64_t(k) * timeout);
  return cycles;
}

// MASTER RUN

MasterRun::MasterRun(int64_t first_start, uint32_t first_frame, const TimeBus& time_bus)
    : next_start_(first_start), next_frame_(first_frame), time_bus_(time_bus) {}

bool MasterRun::can_continue() const { return run_limit_ == 0 || frames_of_run_ < run_limit_; }

FrameSchedule MasterRun::next(const Config& config, uint8_t generation) {
  if (!can_continue()) throw std::runtime_error("timing: the run stopped at FRAME_LIMIT");
  if (frames_.empty() || generation != frames_.back().generation) frames_of_run_ = 0;
  FrameSchedule frame = TimingEngine::frame(config, next_frame_, next_start_, next_overrun_, generation, time_bus_);
  next_start_ = frame.next_start;
  next_overrun_ = frame.next_overrun;
  ++next_frame_;
  ++frames_of_run_;
  run_limit_ = config.frame_limit;
  frames_.push_back(frame);
  return frame;
}

// SLAVE RUN

SlaveRun::SlaveRun(const Config& config, uint8_t generation, int64_t wait_start, uint32_t first_frame,
                   const TimeBus& time_bus)
    : config_(config),
      generation_(generation),
      ready_(wait_start),
      count_from_(wait_start),
      next_frame_(first_frame),
      time_bus_(time_bus) {}

// A slave made a master, or one past FRAME_LIMIT, waits for no sync
bool SlaveRun::waiting() const {
  return config_.slave && (config_.frame_limit == 0 || frames_of_run_ < config_.frame_limit);
}

void SlaveRun::adopt(const Config& config, uint8_t generation, int64_t cycle) {
  const int64_t adopted = std::max(cycle, ready_);
  if (waiting()) {
    const auto before = TimingEngine::sync_timeout_cycles(count_from_, adopted, config_.sync_timeout);
    timeouts_.insert(timeouts_.end(), before.begin(), before.end());
  }
  config_ = config;
  generation_ = generation;
  count_from_ = adopted;
  frames_of_run_ = 0;
}

bool SlaveRun::sync(int64_t sync_high, FrameSchedule& frame) {
  if (!waiting() || !TimingEngine::slave_accepts(ready_, sync_high)) return false;
  const int64_t start = TimingEngine::slave_start(sync_high);
  const auto before = TimingEngine::sync_timeout_cycles(count_from_, start, config_.sync_timeout);
  timeouts_.insert(timeouts_.end(), before.begin(), before.end());
  frame = TimingEngine::frame(config_, next_frame_, start, false, generation_, time_bus_);
  ++next_frame_;
  ++frames_of_run_;
  ready_ = frame.last_end;
  count_from_ = frame.last_end;
  frames_.push_back(frame);
  return true;
}

std::vector<int64_t> SlaveRun::timeouts(int64_t until) const {
  std::vector<int64_t> cycles = timeouts_;
  if (waiting()) {
    const auto open = TimingEngine::sync_timeout_cycles(count_from_, until, config_.sync_timeout);
    cycles.insert(cycles.end(), open.begin(), open.end());
  }
  return cycles;
}

// CYCLE VIEW

void MmicTimeline::add(const FrameSchedule& frame) {
  chirps_.insert(chirps_.end(), frame.chirps.begin(), frame.chirps.end());
  std::sort(chirps_.begin(), chirps_.end(),
            [](const ChirpEvent& a, const ChirpEvent& b) { return a.start < b.start; });
  if (frame.sync_out) {
    sync_cycles_.push_back(frame.start);
    std::sort(sync_cycles_.begin(), sync_cycles_.end());
  }
}

MmicOutputs MmicTimeline::at(int64_t cycle) const {
  MmicOutputs out;
  out.sync_out = std::binary_search(sync_cycles_.begin(), sync_cycles_.end(), cycle);

  // Last chirp whose start is at or before the cycle
  auto after = std::upper_bound(chirps_.begin(), chirps_.end(), cycle,
                                [](int64_t value, const ChirpEvent& c) { return value < c.start; });
  if (after == chirps_.begin()) return out;
  const ChirpEvent& chirp = *(after - 1);
  if (cycle >= chirp.end) return out;
  out.ramp_start = cycle == chirp.ramp;
  if (cycle >= chirp.tx_on) {
    out.tx_enable = chirp.tx_enable;
    std::memcpy(out.tx_phase, chirp.phase, sizeof(out.tx_phase));
  }
  out.adc_window = cycle >= chirp.window && cycle < chirp.window + int64_t(chirp.window_len);
  return out;
}

}  // namespace ctg::model
