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
  std::vector<Packet> packets;     // head build
  std::vector<CubeWrite> writes;   // full build
  InterferenceMitigator interference_before;  // running state the chirp started from
};

// Totals of one frame as FRAME_STATUS and IFM_HITS report them
struct FrameResult {
  uint32_t frame = 0;
  uint8_t generation = 0;
  unsigned buffer = 0;
  uint64_t timestamp = 0;
  bool chirp_overrun = false;
  bool frame_overrun = false;
  bool ifm_hit = false;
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

  // Runs every chirp of a frame scheduled under config, which can differ
  // from frame to frame. Chirps flagged in overrun_chirps are carried as
  // all-zero chirps with CHIRP_OVERRUN set.
  FrameResult frame(const Config& config, const FrameSchedule& schedule, const PinSource& pins,
                    const ChirpSink& sink, const std::vector<uint32_t>& overrun_chirps = {});

  ChirpResult chirp(const Config& config, const ChirpEvent& event, const PinSource& pins, bool overrun = false);

  // A chirp whose beats from beat kept on were lost at the ADC crossing,
  // flagged CHIRP_OVERRUN: decimated samples kept to N - 1 are zero. Its
  // interference mitigation starts from the state the whole chirp started
  // from, and the model's own running state is left as it is.
  ChirpResult cut_chirp(const Config& config, const ChirpResult& whole, unsigned kept) const;
  // Its range-FFT input alone, and its ifm_hit flag
  static LaneBlock cut_input(const Config& config, const ChirpResult& whole, unsigned kept, bool* ifm_hit = nullptr);

  // A chirp the core discards on a flush, its window cut to window_cycles
  // when an abort or reset ended it early. The DC estimate takes the cycles
  // of the window, and the interference averages and counts are left as they
  // were. Returns the ceil(L / D) beats ctg_adc sends.
  LaneBlock flushed_chirp(const Config& config, const ChirpEvent& event, const PinSource& pins,
                          unsigned window_cycles);

  Build build() const { return build_; }
  const InterferenceMitigator& ifm() const { return ifm_; }

 private:
  Build build_;
  AdcFrontEnd adc_;
  InterferenceMitigator ifm_;
};

}  // namespace ctg::model
