#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "common.h"

namespace ctg::tests {

// CROSSING BACKLOG

// Registers of a run whose core falls behind, read back to back: every
// frame end (FRAME_NUMBER, FRAME_STATUS, FRAME_CHIRPS) and SKIPPED_CHIRPS,
// so that each skipped chirp can be placed at its ramp start
class BacklogWatch {
 public:
  struct End {
    int64_t since = 0;  // the end came after this core cycle
    int64_t cycle = 0;  // and before this one, where it was read
    uint32_t number = 0;
    uint32_t status = 0;
    uint32_t chirps = 0;  // FRAME_CHIRPS
  };
  struct Poll {
    int64_t first_cycle = 0;  // address and response cycles of the read
    int64_t last_cycle = 0;
    uint32_t skipped = 0;
  };

  explicit BacklogWatch(Device& device) : device_(device) {}

  // Polls until done returns true or max_core_cycles pass
  void run(const std::function<bool()>& done, int64_t max_core_cycles);
  void run_for(int64_t core_cycles);

  const std::vector<End>& ends() const { return ends_; }
  const std::vector<Poll>& polls() const { return polls_; }

  // Whether the end of a frame of a generation has been read
  bool ended(uint32_t number, uint8_t generation) const;

  // Skipped chirps counted for a ramp start, from the reads on either side
  // of it, or -1 when no read falls between it and the next ramp start
  int skipped_at(int64_t ramp_cycle, int64_t next_ramp_cycle) const;

  // Core cycles allowed from a ramp start to its count in SKIPPED_CHIRPS
  static constexpr int64_t kCountLatency = 64;

 private:
  void poll_once();

  Device& device_;
  std::vector<End> ends_;
  std::vector<Poll> polls_;
  uint32_t last_number_ = 0;
  uint32_t last_status_ = 0;
  int64_t last_read_ = 0;
};

// One chirp of the schedule as the device delivered it
struct SeenChirp {
  bool skipped = false;          // counted in SKIPPED_CHIRPS at its ramp start
  bool delivered = false;        // every record, or every packet, seen
  bool partial = false;          // part of it seen, cut by a core reset
  int64_t delivered_cycle = -1;  // head build: core cycle of its last packet
  std::vector<model::Record> records;
  std::vector<std::vector<uint8_t>> packets;  // head build
};

// How a frame of the walk ended, as the device reported it
enum class FrameEnd { kDone, kDropped, kAborted, kLost };

// One frame of a run in chirp order, its deliveries and its end. A reset
// that follows the frame is applied to the model after it.
struct SeenFrame {
  model::Config config;
  model::FrameSchedule schedule;
  std::vector<SeenChirp> chirps;   // one per chirp of the schedule
  unsigned issued = 0;             // chirps the engine issued before a reset stopped it
  FrameEnd end = FrameEnd::kLost;  // kLost: forgotten by a core reset
  bool end_seen = false;
  BacklogWatch::End report;
  int64_t window_end = INT64_MAX;  // full build: writes from this core cycle on are not the frame's
  int64_t reports_from = 0;        // core cycles in which its end may be read
  int64_t reports_to = INT64_MAX;
  bool adc_reset_after = false;
  bool core_reset_after = false;
  int64_t last_window = -1;  // ADC cycles of its last issued chirp's window, when a stop cut it short
};

// Model of a run in which chirps may cross short, find no buffer half, be
// skipped at the descriptor crossing or be closed by a closing chirp. The
// beats a chirp kept cannot be told at the ports when compression hides the
// samples next to the cut or when the chirp also found no buffer half, and
// in the full build no chirp carries a flag. Nor do the ports show whether
// a chirp that an abort or ADC reset discarded passed interference
// mitigation before the flush. The walk therefore keeps, for each lane,
// every running state that explains what the device delivered, and drops a
// state at the first chirp or frame report it fails. Lanes are followed
// apart, so a set of states can pair lanes that came from different K of
// one chirp. A chirp that no state explains fails.
// Events of one frame that the error counts and SKIPPED_CHIRPS add up
struct BacklogTally {
  unsigned overrun_chirps = 0;    // CHIRP_OVERRUN events
  unsigned lost_beat_chirps = 0;  // chirps that lost beats, closing chirps not included
  unsigned closing_chirps = 0;
  unsigned skipped_chirps = 0;
  unsigned skipping_frames = 0;  // FIFO_OVERFLOW events of the descriptor crossing
  unsigned unseen_chirps = 0;    // crossed and not delivered, with a dropped or aborted frame
  unsigned dropped_frames = 0;
  unsigned aborted_frames = 0;
  void add(const BacklogTally& other);
};

struct BacklogResult {
  bool explained = false;
  size_t branches = 0;                     // sets of counts that explain the run
  size_t states = 0;                       // largest lane set of the first of them
  std::vector<model::FrameResult> frames;  // one per seen frame
  std::vector<BacklogTally> tallies;       // one per seen frame
  std::string choices;                     // frame.loop.slot:arrival of every chirp that crossed short
  int last_passed = -1;                    // last frame whose last chirp passed interference mitigation
  BacklogTally total(size_t first_frame = 0) const;
};

// With final_hits given, only states whose last frame through the unit
// gives those IFM_HITS explain the run
BacklogResult solve_backlog(TestContext& ctx, model::Build build, const std::vector<SeenFrame>& frames,
                            const model::PinSource& pins, const uint16_t* final_hits = nullptr);

// FRAME_STATUS as the rules give it for a frame of the walk, and the bits
// compared. An aborted frame's flags other than ABORTED are not compared.
uint32_t expected_frame_status(const SeenFrame& frame, const model::FrameResult& result, model::Build build);
uint32_t frame_status_mask(const SeenFrame& frame);
uint32_t frame_chirps_word(const model::FrameResult& result);

// DELIVERIES

// Head build: packets grouped by chirp, matched to the schedule by frame,
// loop, slot and timestamp. Packets from first_packet on are taken, and a
// packet that matches no chirp of the frames is reported.
void collect_packets(TestContext& ctx, Device& device, std::vector<SeenFrame>& frames, size_t first_packet = 0);

// Full build: front-end writes into each frame's buffer from its start to
// the start of the next frame that takes the same buffer, every byte of a
// delivered chirp written once, and no byte written outside the delivered
// chirps
void collect_writes(TestContext& ctx, Device& device, std::vector<SeenFrame>& frames, int64_t last_cycle);

// Skipped chirps placed at their ramp starts
void place_skips(TestContext& ctx, Device& device, const BacklogWatch& watch, std::vector<SeenFrame>& frames);

// Frame ends from the watch, matched by number and generation within each
// frame's report window
void attach_ends(TestContext& ctx, const BacklogWatch& watch, std::vector<SeenFrame>& frames);

// Cut window of the frame's last issued chirp, from mmic_adc_window
void mark_cut_window(Device& device, SeenFrame& frame);

// SeenFrame entries for frames of a schedule, every chirp issued
std::vector<SeenFrame> seen_frames(const model::Config& config, const std::vector<model::FrameSchedule>& frames);

// CHECKS

// Every delivered chirp equal to the model, each frame's FRAME_STATUS and
// FRAME_CHIRPS, IFM_HITS of the last frame through the unit (read now when
// hits is set), and the skip pattern of the descriptor crossing
BacklogResult check_backlog(TestContext& ctx, Device& device, const std::vector<SeenFrame>& frames, model::Build build,
                            bool hits = true);

// Error counts and SKIPPED_CHIRPS against the frames of the walk from
// first_frame on, which are those counted since the counts were last clear
void check_backlog_counts(TestContext& ctx, Device& device, const BacklogResult& result, size_t first_frame = 0);

// Mitigation settings that hit on an interfering chirp and leave the scene
// alone
void backlog_mitigation(model::Config& config);

// Short chirps (N = 128, 16 loops of one slot, 3.4 us apart, frames 56 us
// apart) with interference mitigation on, so a long output stall fills both
// crossing FIFOs within a few chirps
model::Config short_chirp_config(std::mt19937_64& random);

// Frames of a run that took a number before an ADC cycle, each with the
// chirps whose ramp came before it
std::vector<SeenFrame> numbered_before(const model::Config& config, const std::vector<model::FrameSchedule>& frames,
                                       int64_t adc_cycle);

// The scene's interfering chirp on every step-th chirp of the run from
// first on, so that chirps after a backlog hit with averages it left
void spread_interferer(scene::Scene& scene, uint32_t first, uint32_t step, uint32_t chirps);

}  // namespace ctg::tests
