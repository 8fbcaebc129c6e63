#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "config.h"
#include "device.h"
#include "frame_model.h"
#include "regs.h"
#include "runner.h"
#include "scene.h"
#include "timing.h"

namespace ctg::tests {

using harness::Bench;
using harness::Device;
using harness::Failure;
using harness::format;
using harness::Sim;
using harness::TestContext;

constexpr int64_t kMicrosecond = Sim::kCoreCyclesPerMicrosecond;
constexpr int64_t kChirpStall = 20 * kMicrosecond;  // 20 us of core cycles

// CONFIGURATIONS

// Reduced frame for CI: 4 slots, 16 loops, N = 128, D = 1, four profiles
// named slot to slot, dither on
model::Config reduced_config(std::mt19937_64& random);

// Small frame for configuration tests: one slot of 16 chirps, N = 128,
// no dither. Variant v names profile v and transmitter v in slot 0, and
// FRAME_PERIOD fits every variant.
model::Config small_config(std::mt19937_64& random);
model::Config small_variant(const model::Config& config, unsigned variant);

// The default frame of the specification: 12 slots of 64 chirps, N = 512,
// D = 2, with four profiles switching slot to slot and dither on
model::Config default_frame_config(std::mt19937_64& random);

// Longest frame the configuration can make (dither 255), in ADC cycles
int64_t longest_frame(const model::Config& config);

// ADC cycle halfway through frame f of a run that started it in cycle start
int64_t mid_frame(const model::Config& config, uint32_t frame, int64_t start);
int64_t frame_length(const model::Config& config, unsigned dither);

// REGISTER PROCEDURES

// Every shadow register, and the tables that the configuration uses
void program(Device& device, const model::Config& config);
void write_tables(Device& device, const model::Config& config);

// CTRL write with RUN and APPLY; returns the write's response cycle
harness::AxilHandle post_apply(Device& device, bool run = true, int64_t not_before = -1, bool exact = false);
void apply(Device& device, bool run = true);
// Waits until CTRL.APPLY reads 0 and returns GENERATION
uint32_t wait_commit(Device& device, int64_t max_core_cycles = 400000);

uint32_t read_err_count(Device& device, unsigned error);
bool err_status(Device& device, unsigned error);

// FRAME_STATUS, FRAME_NUMBER and FRAME_TIME of the last finished frame
struct FrameReport {
  uint32_t status = 0;
  uint32_t number = 0;
  uint64_t time = 0;
  uint8_t generation() const { return uint8_t(status & 0xff); }
  bool has(uint32_t bit) const { return (status & bit) != 0; }
};
FrameReport read_frame_report(Device& device);
FrameReport wait_frame_report(Device& device, uint32_t frame, int64_t max_core_cycles);

// START_NUMBER and START_GEN, read a little after a frame start is seen
struct StartReport {
  uint32_t number = 0;
  uint8_t generation = 0;
};
StartReport read_start_report(Device& device);

// EXPECTED SCHEDULE

model::TimeBus time_bus(Device& device);

// Frame starts seen on sync_out (SYNC_OUT_EN set)
const std::vector<int64_t>& frame_starts(Device& device);
void wait_frame_starts(Device& device, size_t count, int64_t max_adc_cycles);
void wait_adc_cycle(Sim& sim, int64_t cycle);

// Runs until the first ramp start at or after a frame start, plus a margin,
// so FRAME_START of that frame has reached the registers
void wait_first_ramp(Device& device, int64_t frame_start, int64_t margin = 24);

// Frames that reached their first ramp start: they took a frame number
uint32_t numbered_frames(Device& device);

// Master run expected from an observed first frame start
std::vector<model::FrameSchedule> master_frames(const model::Config& config, int64_t first_start,
                                               uint32_t first_frame, unsigned frames, uint8_t generation,
                                               const model::TimeBus& bus);
model::MmicTimeline timeline(const std::vector<model::FrameSchedule>& frames);

// Compares the MMIC outputs with the frames over [first, last), prints the
// table and reports deviations as errors
int64_t check_schedule(TestContext& ctx, Device& device, const std::vector<model::FrameSchedule>& frames,
                       int64_t first, int64_t last, const std::string& title);

// Frame starts seen on sync_out, with START_NUMBER and START_GEN read a
// little after each start. With IRQ_ENABLE.FRAME_DONE set, every rise of
// irq reads the frame report and clears IRQ_STATUS.FRAME_DONE.
class FrameTracker {
 public:
  struct Start {
    int64_t start = 0;
    harness::AxilHandle number;
    harness::AxilHandle generation;
    bool read() const { return generation && generation->done; }
  };
  struct Report {
    harness::AxilHandle status;
    harness::AxilHandle number;
    harness::AxilHandle time_lo;
    harness::AxilHandle time_hi;
    bool read() const { return time_hi && time_hi->done; }
    uint64_t time() const { return time_lo->data | (uint64_t(time_hi->data) << 32); }
  };
  FrameTracker(Device& device, int64_t start_delay);
  const std::vector<Start>& starts() const { return starts_; }
  const std::vector<Report>& reports() const { return reports_; }
  // Report of a frame number, null when none was read
  const Report* report(uint32_t frame) const;

 private:
  std::vector<Start> starts_;
  std::vector<Report> reports_;
  bool irq_ = false;
};

// Which of the candidate configurations the frame seen from start matches
// exactly, -1 for none
int classify_frame(Device& device, const std::vector<model::Config>& candidates, uint32_t frame, int64_t start,
                   int64_t end, bool overrun = false);

// FRONT END RESULTS

// Frame numbers restart after an ADC-domain reset, so a key that must tell
// runs apart carries the chirp timestamp as well
struct ChirpKey {
  uint32_t frame;
  uint32_t loop;
  uint32_t slot;
  uint64_t timestamp = 0;
  bool operator<(const ChirpKey& other) const {
    if (frame != other.frame) return frame < other.frame;
    if (loop != other.loop) return loop < other.loop;
    if (slot != other.slot) return slot < other.slot;
    return timestamp < other.timestamp;
  }
};

// 64-bit FNV-1a over the bytes of a chirp's packets or writes
uint64_t checksum(const std::vector<uint8_t>& bytes, uint64_t start = 0xcbf29ce484222325ull);

// Expected results of the frames, chirp by chirp, from the model with the
// pins the device was driven with
struct Expected {
  std::vector<model::ChirpResult> chirps;
  std::vector<model::FrameResult> frames;
};
Expected model_frames(model::FrameModel& frame_model, const model::Config& config,
                      const std::vector<model::FrameSchedule>& frames, Device& device);

// Stream of the head build against the model: bytes, count and per-chirp
// checksums
void compare_stream(TestContext& ctx, Device& device, const Expected& expected, size_t first_packet = 0);

// Generation of each frame as the stream headers give it, checking that a
// frame carries one generation only
std::map<uint32_t, uint8_t> stream_generations(TestContext& ctx, Device& device);

// Runs frames of one configuration with a scene from frame 0 of a new run
// and compares the schedule, the stream and the last frame's report with
// the model (head build)
void stream_run(TestContext& ctx, Bench& bench, const model::Config& config, const scene::Scene& scene,
                unsigned frames);

// No CHIRP_OVERRUN, FIFO_OVERFLOW, FRAME_ABORTED or CONFIG_REFUSED, and no
// packet flagged CHIRP_OVERRUN (head build)
void check_clean(TestContext& ctx, Device& device);

// Periodic Hann over n points in the Q15 window format, unity elsewhere
void hann_window(model::Config& config, unsigned points);

// CUBE IN MEMORY (full build)

// Model bytes of the chirps against the memory: every byte equal and
// written exactly once since the counts were last cleared, per-chirp
// checksums, and optionally nothing written elsewhere
void compare_cube(TestContext& ctx, Device& device, const Expected& expected, bool nothing_else);

// Cube writes (IDs 0 and 1) as records of two 32-byte beats or single
// strobed exponent bytes, list writes (ID 2) as whole 32-byte beats
void check_bursts(TestContext& ctx, Device& device);

struct FullRun {
  std::vector<model::FrameSchedule> frames;
  Expected expected;
  uint8_t generation = 0;
};

// Programs and runs frames of a configuration with a scene until the last
// chirp has ended, and returns the model's front-end results. Anything else
// programmed after the front-end registers and before APPLY.
FullRun full_frames(Bench& bench, const model::Config& config, const scene::Scene& scene, unsigned frames,
                    uint32_t first_frame, uint32_t ctrl_extra = 0,
                    const std::function<void(Device&)>& before_apply = {});

// WRITE STALLS

// A stall of a fixed length at a random point of every chirp period, seen
// from the ramp starts on the MMIC outputs of a run that starts at frame 0.
// Every fourth chirp places its stall at the end of its period and the next
// chirp places its own a few cycles after that one ends, so the two nearly
// join into twice the length.
class ChirpStallPlan {
 public:
  ChirpStallPlan(Device& device, const model::Config& config, int64_t core_cycles,
                 std::function<void(int64_t core_cycles)> stall);
  int64_t planned() const { return planned_; }
  int64_t joined_pairs() const { return joined_; }
  int64_t longest_ticks() const;  // longest union of overlapping or touching stalls

 private:
  void ramp(int64_t cycle);

  Device& device_;
  model::Config config_;
  int64_t length_;
  std::function<void(int64_t)> stall_;
  uint64_t chirps_ = 0;
  int64_t planned_ = 0;
  int64_t joined_ = 0;
  int64_t join_after_tick_ = -1;  // the next chirp's stall starts after this tick
  std::vector<std::pair<int64_t, int64_t>> intervals_;
};

// SCENES

scene::Scene random_scene(std::mt19937_64& random, const model::Config& config, bool interferer);

}  // namespace ctg::tests
