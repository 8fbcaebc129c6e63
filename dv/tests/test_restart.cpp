#include "common.h"

namespace ctg::tests {

#if defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

// FRAME_NUMBER reads the old run's last frame until the new run ends one,
// so a larger number is no failure here
FrameReport wait_restarted_frame(Device& device, uint32_t frame, int64_t max_core_cycles) {
  Sim& sim = device.sim();
  const int64_t limit = sim.core_cycle() + max_core_cycles;
  for (;;) {
    const FrameReport report = read_frame_report(device);
    if ((report.status & reg::kFrameValid) && report.number == frame) return report;
    if (sim.core_cycle() >= limit)
      throw Failure(format("frame %u of the new run not reported within %lld core cycles (FRAME_NUMBER %u)", frame,
                           (long long)max_core_cycles, report.number));
    sim.run_core_cycles(256);
  }
}

}  // namespace

// Frame 2 is dropped on a held buffer and the ADC domain is reset in its
// middle, so the drop is still pending when frame numbers restart. The new
// run's frames 0 to 3 must all be written, frame 2 included.
CTG_TEST(full_drop_pending_frame_restart) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);

  model::Config config = reduced_config(random);
  config.num_slots = 2;
  config.range_shift = config.log2_fft;
  config.frame_period = uint32_t(longest_frame(config) + 2000);
  const scene::Scene scene = random_scene(random, config, false);
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  dut.host.write(reg::kCtrl, reg::kRun | reg::kApply | reg::kCubeHold);

  // Frames 0 and 1 fill both buffers, frame 2 is dropped
  wait_frame_report(dut, 1, 8 * 4 * int64_t(config.frame_period));
  wait_frame_starts(dut, 3, 2 * config.frame_period);
  dut.host.poll(reg::kErrStatus, 1u << reg::err::kFrameDropped, 1u << reg::err::kFrameDropped,
                8 * config.frame_period, "FRAME_DROPPED of frame 2");
  const FrameReport dropped = read_frame_report(dut);
  ctx.check(dropped.number == 2 && dropped.has(reg::kFrameDropped),
            format("FRAME_NUMBER %u, FRAME_STATUS 0x%04x, dropped frame 2 expected", dropped.number, dropped.status));

  // ADC reset in the middle of the dropped frame
  wait_adc_cycle(sim, mid_frame(config, 2, frame_starts(dut)[2]));
  sim.run_ticks(1 + int64_t(random() % (Sim::kAdcPeriod - 1)));
  dut.set_adc_reset(true);
  sim.run_ticks(6 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
  dut.set_adc_reset(false);
  sim.run_core_cycles(20000);
  ctx.note(format("after the ADC reset: CUBE_STATUS 0x%x, ERR_COUNT[FRAME_ABORTED] %u",
                  dut.host.read(reg::kCubeStatus), read_err_count(dut, reg::err::kFrameAborted)));

  // Clearing CUBE_HOLD releases both buffers
  dut.host.write(reg::kCtrl, reg::kRun);
  sim.run_core_cycles(64);
  const uint32_t buffers = dut.host.read(reg::kCubeStatus);
  ctx.check((buffers & 0xf) == 0, format("CUBE_STATUS 0x%x after CUBE_HOLD cleared", buffers));

  // A new run numbered from 0 again writes every frame, 2 included. Frames
  // 2 and 3 reuse the buffers of 0 and 1, so each pair is compared with the
  // counts cleared in between, in the slack before frame 2 starts.
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  model::Config run = config;
  run.frame_limit = 4;
  dut.host.write(reg::kFrameLimit, run.frame_limit);
  const size_t before = frame_starts(dut).size();
  apply(dut);
  wait_frame_starts(dut, before + 1, 1000);
  const uint8_t generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  const auto frames = master_frames(run, frame_starts(dut)[before], 0, 4, generation, time_bus(dut));
  model::FrameModel frame_model(model::Build::kFull);

  wait_restarted_frame(dut, 1, 8 * 2 * int64_t(config.frame_period));
  const Expected first = model_frames(frame_model, run, {frames[0], frames[1]}, dut);
  compare_cube(ctx, dut, first, true);
  check_bursts(ctx, dut);
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();

  const FrameReport last = wait_restarted_frame(dut, 3, 8 * 3 * int64_t(config.frame_period));
  ctx.check(!last.has(reg::kFrameDropped | reg::kFrameBad | reg::kFrameAborted),
            format("FRAME_STATUS 0x%04x for frame 3 of the new run", last.status));
  ctx.check(read_err_count(dut, reg::err::kFrameDropped) == 1,
            format("ERR_COUNT[FRAME_DROPPED] %u, only frame 2 of the first run dropped",
                   read_err_count(dut, reg::err::kFrameDropped)));
  const Expected second = model_frames(frame_model, run, {frames[2], frames[3]}, dut);
  compare_cube(ctx, dut, second, true);
  check_bursts(ctx, dut);
}

#endif

}  // namespace ctg::tests
