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
