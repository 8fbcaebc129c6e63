#include "frame_model.h"

#include <algorithm>

namespace ctg::model {

namespace {

ChirpStatus status_of(const ChirpEvent& event) {
  ChirpStatus status;
  status.frame = event.frame;
  status.loop = event.loop;
  status.slot = event.slot;
  status.profile = event.profile;
  status.timestamp = event.timestamp;
  status.generation = event.generation;
  status.first_of_frame = event.first_of_frame;
  status.last_of_frame = event.last_of_frame;
  status.frame_overrun = event.frame_overrun;
  return status;
}

// Samples from the first lost beat on are zero
LaneBlock cut_samples(const LaneBlock& whole, unsigned kept) {
  const size_t values = size_t(std::min(kept, whole.points)) * kLanes;
  LaneBlock samples(whole.points);
  std::copy(whole.i.begin(), whole.i.begin() + values, samples.i.begin());
  std::copy(whole.q.begin(), whole.q.begin() + values, samples.q.begin());
  return samples;
}

}  // namespace

// Range FFT, cube samples and compression of the blanked samples, or of
// zeros for a chirp without a buffer half
void FrameModel::finish(const Config& config, ChirpResult& result) const {
  ChirpStatus& status = result.status;
  status.chirp_overrun = status.samples_lost || status.no_buffer;
  if (status.no_buffer) {
    result.range = RangeFft::chirp(config, LaneBlock(result.blanked.points));
  } else {
    result.range = RangeFft::chirp(config, result.blanked);
  }
  result.records = BfpCodec::encode_chirp(result.range.bins);
  result.packets.clear();
  result.writes.clear();
  if (build_ == Build::kHead) {
    result.packets = Packetizer::chirp(config, status, result.records);
  } else {
    result.writes = CubeWriter::chirp(config, status, result.records);
  }
}

ChirpResult FrameModel::chirp(const Config& config, const ChirpEvent& event, const PinSource& pins, bool no_buffer) {
  ChirpResult result;
  result.event = event;
  result.status = status_of(event);

  // ADC front end and interference mitigation
  result.decimated = adc_.chirp(config, event.window, pins);
  result.blanked = result.decimated;
  result.interference_before = ifm_;
  result.status.ifm_hit = ifm_.chirp(config, result.blanked);
  result.interference_after = ifm_;

  result.status.no_buffer = no_buffer;
  finish(config, result);
  return result;
}

LaneBlock FrameModel::cut_input(const Config& config, const ChirpResult& whole, unsigned kept, bool* ifm_hit,
                                InterferenceMitigator* after) {
  LaneBlock input = cut_samples(whole.decimated, kept);
  InterferenceMitigator interference = whole.interference_before;

  // The K samples and the closing zero pass the unit, and a marker passes
  // nothing
  bool hit = false;
  if (kept > 0) hit = interference.chirp(config, input, kept + 1);
  if (ifm_hit) *ifm_hit = hit;
  if (after) *after = interference;
  return input;
}

ChirpResult FrameModel::cut_chirp(const Config& config, const ChirpResult& whole, unsigned kept, bool no_buffer) const {
  ChirpResult result;
  result.event = whole.event;
  result.status = status_of(whole.event);
  result.interference_before = whole.interference_before;
  result.decimated = cut_samples(whole.decimated, kept);
  result.blanked = cut_input(config, whole, kept, &result.status.ifm_hit, &result.interference_after);
  result.status.samples_lost = kept < whole.decimated.points;
  result.status.no_buffer = no_buffer;
  finish(config, result);
  return result;
}

ChirpResult FrameModel::without_buffer(const Config& config, const ChirpResult& whole) const {
  ChirpResult result = whole;
  result.status.no_buffer = true;
  finish(config, result);
  return result;
}

void FrameModel::skip(const Config& config, const ChirpEvent& event, const PinSource& pins) {
  adc_.chirp(config, event.window, pins);
}

ChirpResult FrameModel::closing_chirp(const Config& config, const ChirpEvent& refused) const {
  ChirpResult result;
  result.event = refused;
  result.event.last_of_frame = true;
  result.status = status_of(result.event);
  result.status.samples_lost = true;
  result.decimated = LaneBlock(config.fft_size());
  result.blanked = result.decimated;
  result.interference_before = ifm_;
  result.interference_after = ifm_;
  finish(config, result);
  return result;
}

FrameResult FrameModel::end_frame(const FrameSchedule& schedule, const std::vector<ChirpStatus>& delivered) const {
  FrameResult totals;
  totals.frame = schedule.frame;
  totals.generation = schedule.generation;
  totals.buffer = CubeWriter::buffer(schedule.frame);
  totals.timestamp = schedule.timestamp;
  totals.frame_overrun = schedule.overrun;
  for (const ChirpStatus& status : delivered) {
    totals.chirp_overrun = totals.chirp_overrun || status.chirp_overrun;
    totals.ifm_hit = totals.ifm_hit || status.ifm_hit;
    totals.no_buffer_chirps = uint16_t(totals.no_buffer_chirps + (status.no_buffer ? 1 : 0));
    totals.samples_lost_chirps = uint16_t(totals.samples_lost_chirps + (status.samples_lost ? 1 : 0));
  }
  for (int lane = 0; lane < kLanes; ++lane) totals.ifm_hits[lane] = ifm_.hits(lane);
  return totals;
}

FrameResult FrameModel::dropped_frame(const FrameSchedule& schedule) {
  FrameResult totals;
  totals.frame = schedule.frame;
  totals.generation = schedule.generation;
  totals.buffer = CubeWriter::buffer(schedule.frame);
  totals.timestamp = schedule.timestamp;
  totals.dropped = true;
  return totals;
}

LaneBlock FrameModel::flushed_chirp(const Config& config, const ChirpEvent& event, const PinSource& pins,
                                    unsigned window_cycles, bool passed) {
  const LaneBlock beats = adc_.window(config, event.window, std::min(window_cycles, event.window_len), pins);
  if (passed && config.ifm_enable) {
    LaneBlock blanked = beats;
    ifm_.chirp(config, blanked, blanked.points);
  }
  return beats;
}

FrameResult FrameModel::frame(const Config& config, const FrameSchedule& schedule, const PinSource& pins,
                              const ChirpSink& sink, const std::vector<uint32_t>& no_buffer_chirps) {
  start_frame();
  std::vector<ChirpStatus> delivered;
  for (const ChirpEvent& event : schedule.chirps) {
    const bool no_buffer =
        std::find(no_buffer_chirps.begin(), no_buffer_chirps.end(), event.chirp) != no_buffer_chirps.end();
    const ChirpResult result = chirp(config, event, pins, no_buffer);
    delivered.push_back(result.status);
    if (sink) sink(result);
  }
  return end_frame(schedule, delivered);
}

}  // namespace ctg::model
