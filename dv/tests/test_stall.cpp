#include <algorithm>

#include "backlog.h"
#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

model::Config stall_config(std::mt19937_64& random, unsigned slots, unsigned log2_chirps) {
  model::Config config = default_frame_config(random);
  config.num_slots = slots;
  config.log2_chirps = log2_chirps;
  config.range_shift = 9;
  return config;
}

void report_plan(TestContext& ctx, const ChirpStallPlan& plan, unsigned chirps) {
  const double longest_us = double(plan.longest_ticks()) / double(Sim::kTickHz) * 1.0e6;
  ctx.note(format("%lld stalls of 20 us for %u chirps, %lld pairs joined, longest joined stall %.1f us",
                  (long long)plan.planned(), chirps, (long long)plan.joined_pairs(), longest_us));
  ctx.check(plan.planned() == int64_t(chirps), "not one stall per chirp period");
  ctx.check(plan.joined_pairs() >= 1 && longest_us > 39.0, "no pair of stalls joined into about 40 us");
}

}  // namespace

#if !defined(CTG_BUILD_FULL)

namespace {

void stream_random_stall(TestContext& ctx, unsigned slots, unsigned log2_chirps) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  model::Config config = stall_config(random, slots, log2_chirps);
  config.ifm_enable = true;
  Device* target = &dut;
  ChirpStallPlan plan(dut, config, kChirpStall, [target](int64_t cycles) { target->stream.stall(cycles); });
  stream_run(ctx, bench, config, random_scene(random, config, true), 1);
  check_clean(ctx, dut);
  report_plan(ctx, plan, config.chirps_per_frame());
}

}  // namespace

// 20 us tready stall at a random point of every chirp period, 16 chirps of
// default size
CTG_TEST(stream_stall_random_reduced) { stream_random_stall(ctx, 1, 4); }

// Target 2 with the stalls at random points, over the default frame
CTG_TEST(target2_stream_stall_random) { stream_random_stall(ctx, 12, 6); }

// Default chirps, 16 loops of one slot, interference mitigation on with an
// interfering chirp, and one 300 us tready stall from frame 0's second
// ramp: chirps lose beats or find no buffer half, both frames must end, and
// every chirp must stream what the model gives for the way its flags say it
// crossed, with the running averages that the chirps before it left
CTG_TEST(stream_stall_lost_beats) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = stall_config(random, 1, 4);
  backlog_mitigation(config);
  config.frame_period = uint32_t(longest_frame(config) + 64);
  config.frame_limit = 2;
  Device* target = &dut;
  int ramps = 0;
  dut.mmic.on_cycle([target, &ramps](int64_t, const model::MmicOutputs& value) {
    if (value.ramp_start && ++ramps == 2) target->stream.stall(300 * kMicrosecond);
  });

  scene::Scene scene = random_scene(random, config, true);
  spread_interferer(scene, 3, 3, 32);
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  BacklogWatch watch(dut);
  watch.run_for(200);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto frames = master_frames(config, frame_starts(dut)[0], 0, 2, 1, time_bus(dut));
  const int64_t limit = 4 * int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod + 400000;
  watch.run([&] { return watch.ended(1, 1); }, limit);
  watch.run_for(20000);
  check_schedule(ctx, dut, frames, frames.front().start - 1, frames.back().last_end + 8, "MMIC event schedule");

  // What crossed, and how each frame ended
  std::vector<SeenFrame> seen = seen_frames(config, frames);
  attach_ends(ctx, watch, seen);
  for (const SeenFrame& frame : seen)
    ctx.check(frame.end_seen, format("frame %u was not seen to end", frame.schedule.frame));
  place_skips(ctx, dut, watch, seen);
  collect_packets(ctx, dut, seen);

  // Every chirp against the model, then the counts
  const BacklogResult result = check_backlog(ctx, dut, seen, model::Build::kHead);
  if (result.explained) {
    check_backlog_counts(ctx, dut, result);
    ctx.check(result.total().overrun_chirps > 0, "no chirp overran under a 300 us stall");
  }
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check(!(status & reg::kFrameActive), format("STATUS 0x%x after both frames", status));
}

namespace {

// Short chirps (N = 128, 16 loops of one slot, 3.4 us apart, frames 56 us
// apart), interference mitigation on with an interfering chirp, and one
// tready stall from a ramp start of frame 0, so the crossing FIFOs fill and
// chirps and frames are skipped. A frame still waiting for its last chirp
// when the frame two numbers later starts ends aborted there, and its
// remaining chirps are still sent.
void stream_descriptor_backlog(TestContext& ctx, int64_t stall_us, int stall_ramp, bool aborts) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::Config config = reduced_config(random);
  config.num_slots = 1;
  for (model::Profile& profile : config.profile) {
    profile.adc_start = 1;
    profile.ramp_len = uint16_t(config.fft_size() + 4);
    profile.idle = 40;
    profile.tx_lead = 8;
  }
  config.dither_en = false;
  config.range_shift = config.log2_fft;
  backlog_mitigation(config);
  config.frame_period = uint32_t(frame_length(config, 0) + 64);
  const unsigned frames = 10;
  config.frame_limit = frames;
  const int64_t stall = stall_us * kMicrosecond;
  const int64_t period = int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
  Device* target = &dut;
  int ramps = 0;
  int64_t stall_start = -1;
  dut.mmic.on_cycle([target, &ramps, &stall_start, stall, stall_ramp](int64_t, const model::MmicOutputs& value) {
    if (!value.ramp_start || ++ramps != stall_ramp) return;
    target->stream.stall(stall);
    stall_start = target->sim().core_cycle();
  });

  scene::Scene scene = random_scene(random, config, true);
  spread_interferer(scene, 2, 5, 400);
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  BacklogWatch watch(dut);
  watch.run_for(200);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto schedule = master_frames(config, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));
  watch.run([&] { return watch.ended(frames - 1, 1); }, int64_t(frames + 4) * period + stall);
  watch.run_for(20000);
  check_schedule(ctx, dut, schedule, schedule.front().start - 1, schedule.back().last_end + 8, "MMIC event schedule");

  std::vector<SeenFrame> seen = seen_frames(config, schedule);
  attach_ends(ctx, watch, seen);
  for (const SeenFrame& frame : seen)
    ctx.check(frame.end_seen, format("frame %u was not seen to end", frame.schedule.frame));
  place_skips(ctx, dut, watch, seen);
  collect_packets(ctx, dut, seen);

  // An aborted frame ends when the frame two numbers later starts
  const size_t aborted = size_t(
      std::count_if(seen.begin(), seen.end(), [](const SeenFrame& frame) { return frame.end == FrameEnd::kAborted; }));
  ctx.check(!aborts || aborted > 0, "no frame ended aborted while the frame two numbers later started");
  for (size_t f = 0; f + 2 < seen.size(); ++f) {
    if (seen[f].end != FrameEnd::kAborted) continue;
    const int64_t from = sim.core_cycle_at(sim.adc_edge(seen[f + 2].schedule.start));
    const int64_t to = sim.core_cycle_at(sim.adc_edge(seen[f + 2].schedule.first_ramp)) + BacklogWatch::kCountLatency;
    ctx.check(seen[f].report.cycle >= from && seen[f].report.since <= to,
              format("frame %u ended aborted between core cycles %lld and %lld, frame %u starts in %lld to %lld",
                     seen[f].schedule.frame, (long long)seen[f].report.since, (long long)seen[f].report.cycle,
                     seen[f + 2].schedule.frame, (long long)from, (long long)to));
  }

  const BacklogResult result = check_backlog(ctx, dut, seen, model::Build::kHead);
  if (!result.explained) return;
  check_backlog_counts(ctx, dut, result);
  ctx.check(result.total().skipped_chirps > 0, "no chirp skipped under the stall");
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check(!(status & reg::kFrameActive), format("STATUS 0x%x after the last frame", status));

  // Frames a period after the stall as without it
  for (size_t f = 0; f < seen.size(); ++f) {
    if (sim.core_cycle_at(sim.adc_edge(seen[f].schedule.start)) < stall_start + stall + period) continue;
    ctx.check(
        seen[f].end == FrameEnd::kDone && !result.frames[f].chirp_overrun && result.tallies[f].skipped_chirps == 0,
        format("frame %u after the stall: FRAME_STATUS 0x%04x", seen[f].schedule.frame, seen[f].report.status));
  }
}

}  // namespace

// 300 us from the second ramp: a frame refused and closed, frames skipped
// whole
CTG_TEST(stream_descriptor_fifo_full) { stream_descriptor_backlog(ctx, 300, 2, false); }

// 120 us from the twelfth ramp: a frame aborted at the start of the frame
// two numbers later, with its remaining chirps still sent
CTG_TEST(stream_descriptor_fifo_full_frame_aborted) { stream_descriptor_backlog(ctx, 120, 12, true); }

#else

namespace {

void cube_random_stall(TestContext& ctx, unsigned slots, unsigned log2_chirps) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  model::Config config = stall_config(random, slots, log2_chirps);
  Device* target = &dut;
  ChirpStallPlan plan(dut, config, kChirpStall, [target](int64_t cycles) { target->memory.stall_writes(cycles); });
  const FullRun run = full_frames(bench, config, random_scene(random, config, false), 1, 0);
  const FrameReport report = wait_frame_report(dut, 0, 20000000);
  ctx.check(!report.has(reg::kFrameBad | reg::kFrameChirpOverrun | reg::kFrameDropped),
            format("FRAME_STATUS 0x%04x", report.status));
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == 0, format("ERR_STATUS 0x%03x under write stalls", errors));
  compare_cube(ctx, dut, run.expected, true);
  check_bursts(ctx, dut);
  report_plan(ctx, plan, config.chirps_per_frame());
}

}  // namespace

// 20 us write-channel stall at a random point of every chirp period, 16
// chirps of default size
CTG_TEST(full_write_stall_random) { cube_random_stall(ctx, 1, 4); }

// The same over the default frame
CTG_TEST(full_write_stall_random_default) { cube_random_stall(ctx, 12, 6); }

#endif

}  // namespace ctg::tests
