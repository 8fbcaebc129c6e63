#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "adc_front.h"
#include "bfp.h"
#include "config.h"
#include "interference.h"
#include "output.h"
#include "range_fft.h"
#include "samples.h"
#include "timing.h"

namespace ctg::model {

// Everything the model predicts for one chirp
struct ChirpResult {
  ChirpEvent event;
  ChirpStatus status;
  LaneBlock decimated;  // after DC removal and decimation
  LaneBlock blanked;    // after interference mitigation, the range FFT input
  RangeOutput range;    // FFT mantissas, exponents and cube samples
  std::vector<Record> records;
  std::vector<Packet> packets;                // head build
  std::vector<CubeWrite> writes;              // full build
  InterferenceMitigator interference_before;  // running state the chirp started from
  InterferenceMitigator interference_after;   // and the one it leaves
};

// Totals of one frame as FRAME_STATUS, FRAME_CHIRPS and IFM_HITS report them
struct FrameResult {
  uint32_t frame = 0;
  uint8_t generation = 0;
  unsigned buffer = 0;
  uint64_t timestamp = 0;
  bool dropped = false;
  bool chirp_overrun = false;
  bool frame_overrun = false;
  bool ifm_hit = false;
  uint16_t no_buffer_chirps = 0;
  uint16_t samples_lost_chirps = 0;
  uint16_t ifm_hits[kLanes] = {};
};

// The front end of either build, chirp by chirp in issue order. State that
// outlives a chirp (DC estimate, running averages) follows the resets of
// its own domain.
class FrameModel {
 public:
  explicit FrameModel(Build build) : build_(build) {}

  void adc_reset() { adc_.reset(); }
  void core_reset() { ifm_.reset(); }

  using ChirpSink = std::function<void(const ChirpResult&)>;

  // FRAME BY FRAME

  // Runs every chirp of a frame scheduled under config, which can differ
  // from frame to frame. Chirps listed in no_buffer_chirps found no free
  // range-FFT buffer half and are carried as all-zero chirps.
  FrameResult frame(const Config& config, const FrameSchedule& schedule, const PinSource& pins, const ChirpSink& sink,
                    const std::vector<uint32_t>& no_buffer_chirps = {});

  // CHIRP BY CHIRP

  // For a harness that learns from the device how each chirp crossed:
  // start_frame, one call per chirp of the schedule in order, end_frame.
  void start_frame() { ifm_.start_frame(); }

  // A chirp that crossed whole. With no_buffer set it found no free buffer
  // half and its range input is zero, while the running state still takes
  // every sample.
  ChirpResult chirp(const Config& config, const ChirpEvent& event, const PinSource& pins, bool no_buffer = false);

  // The chirp as it reached the range FFT after losing its beats from beat
  // kept on at the crossing, made from its whole result: decimated samples
  // kept to N - 1 are zero, and kept + 1 samples passed interference
  // mitigation (none when kept is 0, which is the one-beat marker). The
  // model's running state is left as it is.
  ChirpResult cut_chirp(const Config& config, const ChirpResult& whole, unsigned kept, bool no_buffer = false) const;
  // Its range-FFT input alone, its ifm_hit flag and the running state it
  // leaves
  static LaneBlock cut_input(const Config& config, const ChirpResult& whole, unsigned kept, bool* ifm_hit = nullptr,
                             InterferenceMitigator* after = nullptr);

  // The same chirp with no free buffer half, made from its whole result
  ChirpResult without_buffer(const Config& config, const ChirpResult& whole) const;

  // Takes the running state a chirp result leaves, for instance after a
  // chirp that lost beats: cut_chirp, then take
  void take(const ChirpResult& result) { ifm_ = result.interference_after; }

  // A chirp skipped at the descriptor crossing. Only the DC estimate takes
  // its window.
  void skip(const Config& config, const ChirpEvent& event, const PinSource& pins);

  // The chirp of one zero sample that closes a frame whose descriptor was
  // refused at the chirp of event. It is delivered under that chirp's loop
  // and slot as the last of the frame, and leaves the running state as it
  // is.
  ChirpResult closing_chirp(const Config& config, const ChirpEvent& refused) const;

  // Report of a frame from the statuses of the chirps it delivered, and the
  // report of a frame dropped at its start
  FrameResult end_frame(const FrameSchedule& schedule, const std::vector<ChirpStatus>& delivered) const;
  static FrameResult dropped_frame(const FrameSchedule& schedule);

  // A chirp the core discards on a flush, its window cut to window_cycles
  // when an abort or reset ended it early. The DC estimate takes the cycles
  // of the window. Set passed when interference mitigation took its last
  // beat before the flush, so that the averages and counts keep its update.
  // Otherwise they are left as they were. Returns the ceil(L / D) beats
  // the decimation filters give the window. After ABORT none of them that
  // is still in the filters when the engine stops reaches the FIFO.
  LaneBlock flushed_chirp(const Config& config, const ChirpEvent& event, const PinSource& pins,
                          unsigned window_cycles, bool passed = false);

  Build build() const { return build_; }
  const InterferenceMitigator& ifm() const { return ifm_; }

 private:
  void finish(const Config& config, ChirpResult& result) const;

  Build build_;
  AdcFrontEnd adc_;
  InterferenceMitigator ifm_;
};

}  // namespace ctg::model
