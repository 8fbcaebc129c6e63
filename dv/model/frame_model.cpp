#include "frame_model.h"

#include <algorithm>

namespace ctg::model {

ChirpResult FrameModel::chirp(const Config& config, const ChirpEvent& event, const PinSource& pins, bool overrun) {
  ChirpResult result;
  result.event = event;
  ChirpStatus& status = result.status;
  status.frame = event.frame;
  status.loop = event.loop;
  status.slot = event.slot;
  status.profile = event.profile;
  status.timestamp = event.timestamp;
  status.generation = event.generation;
  status.first_of_frame = event.first_of_frame;
  status.last_of_frame = event.last_of_frame;
  status.frame_overrun = event.frame_overrun;

  // ADC front end and interference mitigation
  result.decimated = adc_.chirp(config, event.window, pins);
  result.blanked = result.decimated;
  result.interference_before = ifm_;
  status.ifm_hit = ifm_.chirp(config, result.blanked);

  // A chirp that found no free buffer half is carried as zeros
  status.chirp_overrun = overrun;
  LaneBlock input = result.blanked;
  if (overrun) input = LaneBlock(input.points);

  // Range FFT, cube samples and compression
  result.range = RangeFft::chirp(config, input);
  result.records = BfpCodec::encode_chirp(result.range.bins);
  if (build_ == Build::kHead) {
    result.packets = Packetizer::chirp(config, status, result.records);
  } else {
    result.writes = CubeWriter::chirp(config, status, result.records);
  }
  return result;
}

namespace {

// Samples from the first lost beat on are zero
LaneBlock cut_samples(const LaneBlock& whole, unsigned kept) {
  const size_t values = size_t(std::min(kept, whole.points)) * kLanes;
  LaneBlock samples(whole.points);
  std::copy(whole.i.begin(), whole.i.begin() + values, samples.i.begin());
  std::copy(whole.q.begin(), whole.q.begin() + values, samples.q.begin());
  return samples;
}

}  // namespace

LaneBlock FrameModel::cut_input(const Config& config, const ChirpResult& whole, unsigned kept, bool* ifm_hit) {
  LaneBlock input = cut_samples(whole.decimated, kept);
  InterferenceMitigator interference = whole.interference_before;
  const bool hit = interference.chirp(config, input);
  if (ifm_hit) *ifm_hit = hit;
  return input;
}

ChirpResult FrameModel::cut_chirp(const Config& config, const ChirpResult& whole, unsigned kept) const {
  ChirpResult result;
  result.event = whole.event;
  result.status = whole.status;
  result.interference_before = whole.interference_before;
  result.decimated = cut_samples(whole.decimated, kept);
  result.blanked = cut_input(config, whole, kept, &result.status.ifm_hit);
  result.status.chirp_overrun = true;

  result.range = RangeFft::chirp(config, result.blanked);
  result.records = BfpCodec::encode_chirp(result.range.bins);
  if (build_ == Build::kHead) {
    result.packets = Packetizer::chirp(config, result.status, result.records);
  } else {
    result.writes = CubeWriter::chirp(config, result.status, result.records);
  }
  return result;
}

LaneBlock FrameModel::flushed_chirp(const Config& config, const ChirpEvent& event, const PinSource& pins,
                                    unsigned window_cycles) {
  return adc_.window(config, event.window, std::min(window_cycles, event.window_len), pins);
}

FrameResult FrameModel::frame(const Config& config, const FrameSchedule& schedule, const PinSource& pins,
                              const ChirpSink& sink, const std::vector<uint32_t>& overrun_chirps) {
  FrameResult totals;
  totals.frame = schedule.frame;
  totals.generation = schedule.generation;
  totals.buffer = CubeWriter::buffer(schedule.frame);
  totals.timestamp = schedule.timestamp;
  totals.frame_overrun = schedule.overrun;
  ifm_.start_frame();
  for (const ChirpEvent& event : schedule.chirps) {
    const bool overrun =
        std::find(overrun_chirps.begin(), overrun_chirps.end(), event.chirp) != overrun_chirps.end();
    const ChirpResult result = chirp(config, event, pins, overrun);
    totals.chirp_overrun = totals.chirp_overrun || result.status.chirp_overrun;
    totals.ifm_hit = totals.ifm_hit || result.status.ifm_hit;
    if (sink) sink(result);
  }
  for (int lane = 0; lane < kLanes; ++lane) totals.ifm_hits[lane] = ifm_.hits(lane);
  return totals;
}

}  // namespace ctg::model
