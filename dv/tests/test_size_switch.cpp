#include <algorithm>
#include <cstdlib>
#include <limits>
#include <map>
#include <memory>
#include <set>

#include "common.h"

#if !defined(CTG_BUILD_FULL)

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

using harness::PacketHeader;
using harness::StreamPacket;

unsigned draw(std::mt19937_64& random, unsigned low, unsigned high) {
  return low + unsigned(random() % (high - low + 1));
}

// SOURCE

// Scene samples over a fixed span from every ramp start
class RampSource : public harness::AdcSource {
 public:
  RampSource(const scene::Scene& scene, uint32_t span) : generator_(scene), span_(span) {}
  void observe(int64_t cycle, const model::MmicOutputs& mmic) override;
  model::PinSample at(int64_t cycle) override;

 private:
  scene::Generator generator_;
  uint32_t span_;
  uint32_t count_ = 0;
  std::map<int64_t, scene::Segment> segments_;
};

void RampSource::observe(int64_t cycle, const model::MmicOutputs& mmic) {
  if (!mmic.ramp_start) return;
  scene::Chirp chirp;
  chirp.index = count_++;
  chirp.ramp_cycle = cycle;
  chirp.ramp_len = span_;
  chirp.window_cycle = cycle;
  chirp.window_len = 0;
  chirp.tx_enable = mmic.tx_enable;
  for (int m = 0; m < model::kTransmitters; ++m) chirp.phase[m] = mmic.tx_phase[m];
  segments_[cycle] = generator_.chirp(chirp);
}

model::PinSample RampSource::at(int64_t cycle) {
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

uint32_t ramp_span(const std::vector<model::Config>& configs) {
  uint32_t span = 0;
  for (const model::Config& config : configs)
    for (const model::Profile& profile : config.profile)
      span = std::max<uint32_t>(span, std::max<uint32_t>(profile.ramp_len, profile.adc_start + config.fft_size()));
  return span + 8;
}

// CONFIGURATIONS

void common_fields(std::mt19937_64& random, model::Config& config) {
  for (unsigned t = 0; t < unsigned(model::kSlots); ++t) {
    model::Slot& slot = config.slot[t];
    slot.tx_enable = uint16_t(1u << draw(random, 0, 11));
    for (int m = 0; m < model::kTransmitters; ++m) slot.phase[m] = uint8_t(draw(random, 0, 63));
  }
  config.log2_chirps = 4;
  config.decim = 0;
  config.dither_en = false;
  config.dither_seed = uint16_t(draw(random, 1, 0xffff));
  config.sync_out_en = true;
  config.slave = false;
  config.range_shift = config.log2_fft;
  const unsigned points = config.fft_size();
  config.bin_count = 2 * draw(random, points / 8, points / 2);
  config.first_bin = draw(random, 0, points - config.bin_count);
  config.packet_pairs = draw(random, 1, 64);
  config.mac_dst = uint64_t(random()) & 0xfeffffffffffull;
  config.mac_src = uint64_t(random()) & 0xfeffffffffffull;
}

// N = 1,024 with every window closing in its chirp's last cycle, so the
// frame ends on its period. IDLE + ADC_START of at least 56 cycles keeps
// the chirps longer than a transform, and the first window opens while a
// small transform before it is still running.
model::Config large_config(std::mt19937_64& random, unsigned slots) {
  model::Config config;
  config.num_slots = slots;
  config.log2_fft = 10;
  for (unsigned p = 0; p < unsigned(model::kProfiles); ++p) {
    model::Profile& profile = config.profile[p];
    profile.idle = uint16_t(16 + 4 * p + draw(random, 0, 7));
    profile.adc_start = uint16_t(40 + draw(random, 0, 7));
    profile.ramp_len = uint16_t(profile.adc_start + 1024);
    profile.tx_lead = uint16_t(draw(random, 0, 16));
  }
  for (unsigned t = 0; t < unsigned(model::kSlots); ++t) config.slot[t].profile = uint8_t(t % model::kProfiles);
  common_fields(random, config);
  config.frame_period = uint32_t(frame_length(config, 0));
  return config;
}

// Slots 0 and 2 use profile 0 (short idle, window at the ramp end) and
// slot 1 uses profile 1, whose idle and ramp tail are set by tune_small
model::Config small_config(std::mt19937_64& random, unsigned log2_fft) {
  model::Config config;
  config.num_slots = 3;
  config.log2_fft = log2_fft;
  const unsigned points = config.fft_size();
  for (unsigned p = 0; p < unsigned(model::kProfiles); ++p) {
    model::Profile& profile = config.profile[p];
    profile.idle = uint16_t(16 + points / 16 + draw(random, 0, 7));
    profile.adc_start = uint16_t(draw(random, 0, 3));
    profile.ramp_len = uint16_t(profile.adc_start + points);
    profile.tx_lead = uint16_t(draw(random, 0, 16));
  }
  config.profile[1].idle = 16;
  config.slot[0].profile = 0;
  config.slot[1].profile = 1;
  config.slot[2].profile = 0;
  common_fields(random, config);
  config.frame_period = uint32_t(frame_length(config, 0));
  return config;
}

// RANGE FFT TIMELINE

// Beat times are ticks from the first window of the chain, so the fixed
// latency from the window to ctg_rfft drops out (D = 1 throughout)
struct ChirpTiming {
  size_t frame = 0;  // index in the chain
  uint32_t chirp = 0;
  unsigned points = 0;
  int64_t first = 0;
  int64_t last = 0;
  int64_t setup = 0;
  int64_t release = 0;  // of its buffer half, or set-up for an overrun chirp
  bool overrun = false;
};

struct Timeline {
  std::vector<ChirpTiming> chirps;
  int64_t margin = std::numeric_limits<int64_t>::max();  // nearest deciding release to a first beat
  std::string closest;
  std::set<std::pair<size_t, uint32_t>> overruns() const {
    std::set<std::pair<size_t, uint32_t>> found;
    for (const ChirpTiming& chirp : chirps)
      if (chirp.overrun) found.insert({chirp.frame, chirp.chirp});
    return found;
  }
  const ChirpTiming& at(size_t frame, uint32_t chirp) const {
    for (const ChirpTiming& entry : chirps)
      if (entry.frame == frame && entry.chirp == chirp) return entry;
    throw Failure(format("timeline: no chirp %u in frame %zu", chirp, frame));
  }
};

// The buffer rule and engine steps of ctg_rfft with a free transpose half
// at every set-up. A smaller N waits for the bit-reverse buffer, whose drain
// is not given in cycles. With drain set, it is taken to end 2 N cycles
// after the larger transform's release, well past the 654 + R / 2 + 20
// cycles after which that chirp's status leaves, and with drain clear it
// ends at once. A prediction holds when both agree.
Timeline range_timeline(const std::vector<model::Config>& configs, const std::vector<model::FrameSchedule>& frames,
                        bool drain) {
  const int64_t cycle = Sim::kCorePeriod;
  const int64_t origin = frames.front().chirps.front().window;
  Timeline timeline;
  std::vector<int64_t> held;
  int64_t idle = std::numeric_limits<int64_t>::min();
  unsigned last_points = 0;
  int64_t last_release = std::numeric_limits<int64_t>::min();
  for (size_t f = 0; f < frames.size(); ++f) {
    const model::Config& config = configs[f];
    const int64_t points = config.fft_size();
    const int64_t sample = int64_t(config.decimation()) * Sim::kAdcPeriod;
    const int64_t transform = (8 * points + (config.window_en ? 3 : 0)) * cycle;
    for (const model::ChirpEvent& event : frames[f].chirps) {
      ChirpTiming chirp;
      chirp.frame = f;
      chirp.chirp = event.chirp;
      chirp.points = unsigned(points);
      chirp.first = (event.window - origin) * Sim::kAdcPeriod;
      chirp.last = chirp.first + (points - 32) * sample + 31 * cycle;

      // Half at the first beat
      if (held.size() == 2) {
        const int64_t margin = std::abs(std::min(held[0], held[1]) - chirp.first);
        if (margin < timeline.margin) {
          timeline.margin = margin;
          timeline.closest = format("frame %zu chirp %u", f, event.chirp);
        }
      }
      held.erase(std::remove_if(held.begin(), held.end(), [&](int64_t release) { return release <= chirp.first; }),
                 held.end());
      chirp.overrun = held.size() == 2;

      // Engine steps
      const int64_t take = std::max(chirp.last + cycle, idle);
      chirp.setup = take + cycle;
      if (drain && chirp.points < last_points)
        chirp.setup = std::max(chirp.setup, last_release + 2 * int64_t(last_points) * cycle);
      if (chirp.overrun) {
        chirp.release = chirp.setup;
        idle = chirp.setup + cycle;
      } else {
        chirp.release = chirp.setup + transform;
        held.push_back(chirp.release);
        idle = chirp.release + cycle;
        last_points = chirp.points;
        last_release = chirp.release;
      }
      timeline.chirps.push_back(chirp);
    }
  }
  return timeline;
}

std::vector<model::FrameSchedule> plan(const std::vector<model::Config>& configs) {
  model::MasterRun run(0, 0, model::linear_time_bus(0, 20));
  std::vector<model::FrameSchedule> frames;
  for (size_t g = 0; g < configs.size(); ++g) frames.push_back(run.next(configs[g], uint8_t(g + 1)));
  return frames;
}

int64_t adc_cycles_above(int64_t ticks) {
  return ticks <= 0 ? 0 : (ticks + Sim::kAdcPeriod - 1) / Sim::kAdcPeriod;
}

// Places the chirps of small frame k after the large frame k - 1. Chirp 0
// waits in the chirp buffer while the last large chirp is transformed,
// chirp 1 arrives 24 ADC cycles after that chirp's half is released, while
// the bit-reverse buffer still reorders its last lane, and chirp 2 comes
// once 8 N of the large size has passed, so nothing left of the large
// chirp can hold a half for it.
void tune_small(std::vector<model::Config>& configs, size_t k) {
  const std::vector<model::FrameSchedule> frames = plan(configs);
  const Timeline timeline = range_timeline(configs, frames, false);
  const int64_t release = timeline.at(k - 1, uint32_t(frames[k - 1].chirps.size() - 1)).release;
  const int64_t large = int64_t(configs[k - 1].fft_size()) * 8 * Sim::kCorePeriod;

  model::Config& config = configs[k];
  model::Profile& middle = config.profile[1];
  const int64_t shift = adc_cycles_above(release + 24 * Sim::kAdcPeriod - timeline.at(k, 1).first);
  middle.idle = uint16_t(middle.idle + shift);
  const int64_t second = timeline.at(k, 2).first + shift * Sim::kAdcPeriod;
  middle.ramp_len = uint16_t(middle.ramp_len + adc_cycles_above(release + large + 40 * Sim::kAdcPeriod - second));
  config.frame_period = uint32_t(frame_length(config, 0));
}

// RUN

struct Chain {
  std::vector<model::Config> configs;
  std::vector<uint8_t> generations;
  std::vector<model::FrameSchedule> frames;
  size_t first_packet = 0;
};

// One frame per configuration, each a generation of its own, with the next
// APPLY queued behind the commit in progress
Chain run_chain(Device& device, std::vector<model::Config> configs) {
  Chain chain;
  for (size_t g = 0; g < configs.size(); ++g) configs[g].frame_limit = g + 1 == configs.size() ? 1 : 0;
  chain.configs = configs;
  chain.first_packet = device.stream.packets().size();
  const uint8_t first_generation = uint8_t((device.host.read(reg::kGeneration) & 0xff) + 1);
  const size_t before = frame_starts(device).size();

  program(device, configs[0]);
  apply(device);
  wait_frame_starts(device, before + 1, 1000);
  for (size_t g = 1; g < configs.size(); ++g) {
    const uint8_t previous = uint8_t(first_generation + g - 1);
    device.host.poll(reg::kGeneration, 0xff, previous, 4000000, format("generation %u to be taken", previous));
    program(device, configs[g]);
    apply(device);
  }

  model::MasterRun run(frame_starts(device)[before], 0, time_bus(device));
  for (size_t g = 0; g < configs.size(); ++g) {
    chain.generations.push_back(uint8_t(first_generation + g));
    chain.frames.push_back(run.next(configs[g], chain.generations.back()));
  }

  // Report of the last frame
  Sim& sim = device.sim();
  wait_adc_cycle(sim, chain.frames.back().last_end + 8);
  const int64_t limit = sim.core_cycle() + 4000000;
  for (;;) {
    const uint32_t status = device.host.read(reg::kFrameStatus);
    const uint32_t number = device.host.read(reg::kFrameNumber);
    if ((status & reg::kFrameValid) && number == chain.frames.back().frame &&
        (status & reg::kFrameGenMask) == chain.generations.back())
      break;
    if (sim.core_cycle() >= limit)
      throw Failure(format("the last frame was not reported (FRAME_NUMBER %u, FRAME_STATUS 0x%04x)", number, status));
    sim.run_core_cycles(256);
  }
  sim.run_core_cycles(400);
  return chain;
}

// CHECKS

// Packet index, first bin, bin count and BIN_COUNT of every packet against
// the configuration of its generation
void check_chirp_bins(TestContext& ctx, Device& device, const Chain& chain, size_t chirps) {
  std::map<uint8_t, const model::Config*> configs;
  for (size_t k = 0; k < chain.configs.size(); ++k) configs[chain.generations[k]] = &chain.configs[k];
  const std::vector<StreamPacket>& packets = device.stream.packets();
  size_t complete = 0;
  int problems = 0;
  auto fault = [&](const std::string& text) {
    if (problems++ < 8) ctx.note(text);
  };
  unsigned bins = 0;
  unsigned count = 0;
  for (size_t k = chain.first_packet; k < packets.size(); ++k) {
    const PacketHeader header = packets[k].header();
    auto found = configs.find(header.generation);
    if (packets[k].truncated || found == configs.end()) {
      fault(format("packet %zu truncated or of an unknown generation: %s", k, header.describe().c_str()));
      continue;
    }
    const model::Config& config = *found->second;
    if (header.flags & PacketHeader::kFirstPacket) {
      bins = 0;
      count = 0;
    }
    const unsigned left = config.bin_count / 2 - std::min(bins / 2, config.bin_count / 2);
    const unsigned want = 2 * std::min(config.packet_pairs, left);
    if (header.index != (count & 0xff) || header.first_bin != config.first_bin + bins || header.bins != want ||
        header.bin_count != config.bin_count)
      fault(format("packet %u of its chirp: first bin %u, %u bins, BIN_COUNT %u; expected first bin %u, %u bins, "
                   "BIN_COUNT %u (%s)",
                   count, header.first_bin, header.bins, header.bin_count, config.first_bin + bins, want,
                   config.bin_count, header.describe().c_str()));
    bins += header.bins;
    ++count;
    if (header.flags & PacketHeader::kLastPacket) {
      if (bins == config.bin_count)
        ++complete;
      else
        fault(format("chirp with %u bins, BIN_COUNT %u (%s)", bins, config.bin_count, header.describe().c_str()));
    }
  }
  ctx.note(format("%zu chirps carry their BIN_COUNT bins, %zu expected", complete, chirps));
  ctx.check(problems == 0 && complete == chirps, "chirps without exactly BIN_COUNT bins on the stream");
}

// START_NUMBER, START_GEN and FRAME_STATUS of every frame, and the
// generation its packets carry
void check_reports(TestContext& ctx, Device& device, const Chain& chain, const FrameTracker& tracker,
                   const Expected& want) {
  const std::map<uint32_t, uint8_t> streamed = stream_generations(ctx, device);
  ctx.check(tracker.starts().size() == chain.frames.size(),
            format("%zu frame starts seen, %zu planned", tracker.starts().size(), chain.frames.size()));
  for (size_t k = 0; k < chain.frames.size(); ++k) {
    const uint32_t frame = chain.frames[k].frame;
    const uint8_t generation = chain.generations[k];
    auto stream = streamed.find(frame);
    ctx.check(stream != streamed.end() && stream->second == generation,
              format("frame %u: stream generation %d, generation %u planned", frame,
                     stream == streamed.end() ? -1 : int(stream->second), generation));

    if (k < tracker.starts().size() && tracker.starts()[k].read()) {
      const FrameTracker::Start& start = tracker.starts()[k];
      ctx.check(start.number->data == frame && (start.generation->data & 0xff) == generation,
                format("frame %u: START_NUMBER %u, START_GEN %u, generation %u planned", frame, start.number->data,
                       start.generation->data & 0xff, generation));
    } else {
      ctx.check(false, format("frame %u: START_GEN not read", frame));
    }

    const FrameTracker::Report* report = tracker.report(frame);
    if (!report) {
      ctx.check(false, format("frame %u: no report read on FRAME_DONE", frame));
      continue;
    }
    const uint32_t status = report->status->data;
    const model::FrameResult& result = want.frames[k];
    const bool ok = (status & reg::kFrameValid) && (status & reg::kFrameGenMask) == generation &&
                    bool(status & reg::kFrameChirpOverrun) == result.chirp_overrun &&
                    bool(status & reg::kFrameFrameOverrun) == chain.frames[k].overrun &&
                    !(status & (reg::kFrameAborted | reg::kFrameDropped | reg::kFrameBad));
    ctx.check(ok, format("frame %u: FRAME_STATUS 0x%04x, generation %u and CHIRP_OVERRUN %d expected", frame, status,
                         generation, result.chirp_overrun));
  }
}

// CASE BODY

void size_switch(TestContext& ctx, const std::vector<unsigned>& sizes) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.stream.set_ready_percent(90);

  // Generations, each small one placed against the large one before
  std::vector<model::Config> configs;
  for (size_t g = 0; g < sizes.size(); ++g)
    configs.push_back(sizes[g] == 10 ? large_config(random, g == 0 ? 1 : 2) : small_config(random, sizes[g]));
  for (size_t g = 1; g < sizes.size(); ++g)
    if (sizes[g] < sizes[g - 1]) tune_small(configs, g);
  for (const model::Config& config : configs)
    ctx.note(format("N %u, %u slots, bins %u+%u, PACKET_PAIRS %u, IDLE %u %u, RAMP_LEN %u %u, FRAME_PERIOD %u",
                    config.fft_size(), config.num_slots, config.first_bin, config.bin_count, config.packet_pairs,
                    config.profile[0].idle, config.profile[1].idle, config.profile[0].ramp_len,
                    config.profile[1].ramp_len, config.frame_period));

  // Overrun chirps by the buffer rule, the same for either drain
  const std::vector<model::FrameSchedule> planned = plan(configs);
  const Timeline fast = range_timeline(configs, planned, false);
  const Timeline slow = range_timeline(configs, planned, true);
  const int64_t margin = std::min(fast.margin, slow.margin);
  ctx.note(format("nearest deciding release %.2f cycles from a first beat (%s)", double(margin) / Sim::kCorePeriod,
                  (fast.margin < slow.margin ? fast : slow).closest.c_str()));
  ctx.check(margin >= 2 * Sim::kCorePeriod, "a release falls too close to a first beat to predict");
  ctx.check(fast.overruns() == slow.overruns(), "the buffer rule depends on the bit-reverse drain");

  // Where each smaller size meets the larger one
  for (size_t g = 1; g < sizes.size(); ++g) {
    const ChirpTiming& last = fast.at(g - 1, uint32_t(planned[g - 1].chirps.size() - 1));
    const ChirpTiming& first = fast.at(g, 0);
    const int64_t cycle = Sim::kCorePeriod;
    ctx.note(format("N %u to N %u: last chirp released at %lld, next chirp's first beat %lld cycles before it",
                    last.points, first.points, (long long)(last.release / cycle),
                    (long long)((last.release - first.first) / cycle)));
    ctx.check(first.first < last.release, format("generation %zu: first chirp reaches the FFT after it is free", g + 1));
    if (sizes[g] < sizes[g - 1]) {
      const int64_t after = fast.at(g, 1).first - last.release;
      ctx.check(after > 0 && after < 654 * cycle,
                format("generation %zu: chirp 1 arrives %lld cycles after the release, not inside the reorder", g + 1,
                       (long long)(after / cycle)));
    }
  }

  scene::Scene scene = random_scene(random, configs[0], false);
  dut.adc.set_source(std::make_shared<RampSource>(scene, ramp_span(configs)));
  int64_t delay = 0;
  for (const model::Config& config : configs) delay = std::max<int64_t>(delay, config.profile_of_slot(0).idle);
  FrameTracker tracker(dut, delay + 60);
  dut.host.write(reg::kIrqEnable, reg::kIrqFrameDone);

  const Chain chain = run_chain(dut, configs);
  check_schedule(ctx, dut, chain.frames, chain.frames.front().start - 1, chain.frames.back().last_end + 8,
                 "MMIC event schedule");

  // Stream against the model, with the chirps the rule gives as overrun
  std::map<uint32_t, std::vector<uint32_t>> overruns;
  for (const auto& [frame, chirp] : fast.overruns()) overruns[chain.frames[frame].frame].push_back(chirp);
  const model::PinSource pins = dut.adc.source().pins();
  model::FrameModel frame_model(model::Build::kHead);
  Expected want;
  for (size_t k = 0; k < chain.frames.size(); ++k) {
    auto listed = overruns.find(chain.frames[k].frame);
    want.frames.push_back(frame_model.frame(
        chain.configs[k], chain.frames[k], pins,
        [&](const model::ChirpResult& result) {
          want.chirps.push_back(result);
          model::ChirpResult& kept = want.chirps.back();
          kept.decimated = model::LaneBlock();
          kept.blanked = model::LaneBlock();
          kept.range = model::RangeOutput();
        },
        listed == overruns.end() ? std::vector<uint32_t>() : listed->second));
  }
  compare_stream(ctx, dut, want, chain.first_packet);
  check_chirp_bins(ctx, dut, chain, want.chirps.size());
  check_reports(ctx, dut, chain, tracker, want);

  // Error counts
  size_t flagged = 0;
  for (size_t k = chain.first_packet; k < dut.stream.packets().size(); ++k) {
    const PacketHeader header = dut.stream.packets()[k].header();
    if ((header.flags & PacketHeader::kChirpOverrun) && (header.flags & PacketHeader::kFirstPacket)) ++flagged;
  }
  const size_t predicted = fast.overruns().size();
  const uint32_t overrun = read_err_count(dut, reg::err::kChirpOverrun);
  ctx.note(format("%zu chirps flagged CHIRP_OVERRUN, %zu by the rule, ERR_COUNT %u", flagged, predicted, overrun));
  ctx.check(flagged == predicted && overrun == predicted, "CHIRP_OVERRUN differs from the buffer rule");
  ctx.check(read_err_count(dut, reg::err::kFifoOverflow) == 0 && read_err_count(dut, reg::err::kFrameAborted) == 0 &&
                read_err_count(dut, reg::err::kFrameOverrun) == 0,
            "FIFO_OVERFLOW, FRAME_ABORTED or FRAME_OVERRUN raised");
}

}  // namespace

// N = 1,024 to 128 while the last large chirp is in the range FFT, then
// back to 1,024 while the last small chirp is
CTG_TEST(size_switch_large_small_large) { size_switch(ctx, {10, 7, 10}); }

// N = 128 to 1,024, down to 256 behind a busy transform and up to 1,024
// again
CTG_TEST(size_switch_small_large_twice) { size_switch(ctx, {7, 10, 8, 10}); }

}  // namespace ctg::tests

#endif
