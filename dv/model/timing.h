#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "config.h"

namespace ctg::model {

// Value of time_ns in a given ADC cycle
using TimeBus = std::function<uint64_t(int64_t cycle)>;
TimeBus linear_time_bus(uint64_t time_at_zero_ns, uint64_t step_ns = 20);

struct ChirpEvent {
  uint32_t frame = 0;
  uint32_t chirp = 0;  // c = k S + t within the frame
  uint32_t loop = 0;
  uint32_t slot = 0;
  uint32_t profile = 0;
  int64_t start = 0;         // T_c
  int64_t ramp = 0;          // R_c, mmic_ramp_start high
  int64_t end = 0;           // E_c
  int64_t tx_on = 0;         // first cycle of the slot's enables and codes
  int64_t window = 0;        // first cycle of mmic_adc_window
  uint32_t window_len = 0;   // N D
  uint16_t tx_enable = 0;
  uint8_t phase[kTransmitters] = {};
  uint64_t timestamp = 0;    // time_ns in cycle R_c
  uint8_t generation = 0;
  bool first_of_frame = false;
  bool last_of_frame = false;
  bool frame_overrun = false;
};

struct FrameSchedule {
  uint32_t frame = 0;
  int64_t start = 0;       // F
  int64_t first_ramp = 0;  // R_0, where FRAME_START is raised and the number taken
  uint8_t dither = 0;
  bool overrun = false;    // this frame was delayed by its predecessor
  bool sync_out = false;
  uint64_t timestamp = 0;  // timestamp of chirp 0
  int64_t last_end = 0;    // E of the last chirp
  int64_t next_start = 0;  // next start of a master run, last_end for a slave
  bool next_overrun = false;
  uint8_t generation = 0;
  std::vector<ChirpEvent> chirps;
};

// MMIC outputs in one ADC cycle
struct MmicOutputs {
  bool ramp_start = false;
  uint16_t tx_enable = 0;
  uint8_t tx_phase[kTransmitters] = {};
  bool adc_window = false;
  bool sync_out = false;

  bool operator==(const MmicOutputs& other) const;
  bool operator!=(const MmicOutputs& other) const { return !(*this == other); }
};

class TimingEngine {
 public:
  // Per-frame dither from the 16-bit Galois LFSR
  static uint8_t dither(uint16_t seed, uint32_t frame);

  // One frame of a configuration that starts in cycle start. A slave frame
  // never carries FRAME_OVERRUN.
  static FrameSchedule frame(const Config& config, uint32_t frame_number, int64_t start,
                             bool overrun, uint8_t generation, const TimeBus& time_bus);

  // Slave frame start for a sync_in rising edge, high in cycle sync_high
  static int64_t slave_start(int64_t sync_high) { return sync_high + 2; }

  // A slave whose previous frame ends in cycle ready takes the edge
  static bool slave_accepts(int64_t ready, int64_t sync_high) { return slave_start(sync_high) >= ready; }

  // SYNC_TIMEOUT events of a slave that began to wait in cycle wait_start,
  // which fall in cycles wait_start + k * timeout, counted before until
  static unsigned sync_timeouts(int64_t wait_start, int64_t until, uint32_t timeout);
  static std::vector<int64_t> sync_timeout_cycles(int64_t wait_start, int64_t until, uint32_t timeout);

  // A master run from its first frame start, frames numbered from
  // first_frame. FRAME_LIMIT, when set, caps the count.
  static std::vector<FrameSchedule> master_run(const Config& config, int64_t first_start,
                                               uint32_t first_frame, unsigned frames,
                                               uint8_t generation, const TimeBus& time_bus);
};

// A master run frame by frame, each frame under its own configuration. A
// generation other than the previous frame's is adopted at that boundary:
// the frame starts where the old grid puts it, its own FRAME_PERIOD sets
// the next start, and FRAME_LIMIT counts again from it.
class MasterRun {
 public:
  MasterRun(int64_t first_start, uint32_t first_frame, const TimeBus& time_bus);

  // False once FRAME_LIMIT frames of the current generation have run. The
  // engine has then stopped, and a new run needs its own start cycle.
  bool can_continue() const;
  FrameSchedule next(const Config& config, uint8_t generation);

  uint32_t next_frame() const { return next_frame_; }
  const std::vector<FrameSchedule>& frames() const { return frames_; }

 private:
  int64_t next_start_;
  bool next_overrun_ = false;
  uint32_t next_frame_;
  unsigned frames_of_run_ = 0;
  uint32_t run_limit_ = 0;
  TimeBus time_bus_;
  std::vector<FrameSchedule> frames_;
};

// A slave run driven by sync_in rising edges. The slave waits from wait_start
// (the first cycle after the run start) and again from the end of each
// frame's last chirp, and counts SYNC_TIMEOUT events while it waits.
class SlaveRun {
 public:
  SlaveRun(const Config& config, uint8_t generation, int64_t wait_start, uint32_t first_frame,
           const TimeBus& time_bus);

  // A generation requested in cycle cycle is adopted then, or when the frame
  // in progress ends, and the timeout count restarts there
  void adopt(const Config& config, uint8_t generation, int64_t cycle);

  // A rising edge high in cycle sync_high. Fills frame and returns true when
  // the edge starts one, false when it is ignored. Edges come in cycle order.
  bool sync(int64_t sync_high, FrameSchedule& frame);

  // SYNC_TIMEOUT events so far, and those of the wait in progress before until
  std::vector<int64_t> timeouts(int64_t until) const;

  const std::vector<FrameSchedule>& frames() const { return frames_; }

 private:
  bool waiting() const;

  Config config_;
  uint8_t generation_;
  int64_t ready_;       // end of the previous frame, or the run start
  int64_t count_from_;  // where the timeout count started
  uint32_t next_frame_;
  unsigned frames_of_run_ = 0;
  TimeBus time_bus_;
  std::vector<int64_t> timeouts_;
  std::vector<FrameSchedule> frames_;
};

// Cycle by cycle view of a list of frames, for the MMIC monitor
class MmicTimeline {
 public:
  void add(const FrameSchedule& frame);
  MmicOutputs at(int64_t cycle) const;
  const std::vector<ChirpEvent>& chirps() const { return chirps_; }

 private:
  std::vector<ChirpEvent> chirps_;
  std::vector<int64_t> sync_cycles_;
};

}  // namespace ctg::model
