#include <algorithm>

#include "common.h"

namespace ctg::tests {

#if defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

void stall_each_chirp(Device& device) {
  Device* target = &device;
  device.mmic.on_cycle([target](int64_t, const model::MmicOutputs& value) {
    if (value.ramp_start) target->memory.stall_writes(kChirpStall);
  });
}

}  // namespace

// Random scene over two frames: the cube in memory equals the model's
// bytes and every byte is written once
CTG_TEST(full_cube_writes) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.memory.set_bandwidth(8.0e9);
  dut.memory.set_read_latency(58);  // 150 ns
  dut.memory.set_ready_percent(80);

  model::Config config = reduced_config(random);
  config.num_slots = 3;
  config.ifm_enable = true;
  config.range_shift = config.log2_fft;
  config.bin_count = 2 * (1 + unsigned(random() % (config.fft_size() / 2)));
  config.first_bin = 2 * unsigned(random() % ((config.fft_size() - config.bin_count) / 2 + 1));
  config.cube_mant[0] = 0x0000400000ull;
  config.cube_exp[0] = 0x0008000000ull;
  config.cube_mant[1] = 0x0010001000ull;
  config.cube_exp[1] = 0x00FF000000ull;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  const FullRun run = full_frames(bench, config, random_scene(random, config, true), 2, 0);
  const FrameReport report = wait_frame_report(dut, 1, 2000000);
  ctx.check(report.has(reg::kFrameBufferB) && !report.has(reg::kFrameBad) && report.generation() == 1,
            format("FRAME_STATUS 0x%04x for frame 1", report.status));
  compare_cube(ctx, dut, run.expected, true);
  check_bursts(ctx, dut);
}

namespace {

void full_stall(TestContext& ctx, unsigned slots, unsigned log2_chirps) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  stall_each_chirp(dut);

  model::Config config = default_frame_config(random);
  config.num_slots = slots;
  config.log2_chirps = log2_chirps;
  config.range_shift = 9;
  const FullRun run = full_frames(bench, config, random_scene(random, config, false), 1, 0);
  const FrameReport report = wait_frame_report(dut, 0, 20000000);
  ctx.check(!report.has(reg::kFrameBad | reg::kFrameChirpOverrun | reg::kFrameDropped),
            format("FRAME_STATUS 0x%04x", report.status));
  ctx.check(dut.host.read(reg::kErrStatus) == 0, "errors raised under write stalls");
  compare_cube(ctx, dut, run.expected, true);
  ctx.note(format("%lld write stalls of %lld core cycles", (long long)dut.memory.stalls(), (long long)kChirpStall));
}

}  // namespace

// 20 us stall of the write channels once per chirp, 16 chirps of default size
CTG_TEST(full_write_stall) { full_stall(ctx, 1, 4); }

// The same over the default frame
CTG_TEST(full_write_stall_default) { full_stall(ctx, 12, 6); }

// SLVERR and DECERR responses raise AXI_ERROR, name the client and response
// in AXI_ERR_INFO and mark their frame BAD; the frame still completes
CTG_TEST(full_axi_error) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  model::Config config = reduced_config(random);
  config.num_slots = 2;
  config.range_shift = config.log2_fft;
  config.frame_period = uint32_t(longest_frame(config) + 40);

  // One record of frame 0 (buffer A) gets SLVERR, one exponent of frame 1
  // (buffer B) DECERR
  const uint64_t record = model::CubeWriter::record_address(config, 0, 3, 1, 5);
  const uint64_t exponent = model::CubeWriter::exponent_address(config, 1, 7, 0, 2);
  dut.memory.inject_error(record, record + 63, reg::kSlverr);
  dut.memory.inject_error(exponent, exponent, reg::kDecerr);

  const FullRun run = full_frames(bench, config, random_scene(random, config, false), 1, 0);
  const FrameReport first = wait_frame_report(dut, 0, 2000000);
  ctx.check(first.has(reg::kFrameBad), format("frame 0 with SLVERR: FRAME_STATUS 0x%04x", first.status));
  ctx.check(err_status(dut, reg::err::kAxiError), "AXI_ERROR not raised by SLVERR");
  const uint32_t info = dut.host.read(reg::kAxiErrInfo);
  ctx.check(info == ((reg::kSlverr << 2) | 0), format("AXI_ERR_INFO 0x%x after SLVERR", info));
  ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqFrameDone) != 0, "FRAME_DONE not raised for the BAD frame");
  compare_cube(ctx, dut, run.expected, false);

  // Clear, then the second frame with DECERR
  dut.host.write(reg::kErrStatus, 1u << reg::err::kAxiError);
  const FullRun second = full_frames(bench, config, random_scene(random, config, false), 1, 1);
  const FrameReport report = wait_frame_report(dut, 1, 2000000);
  ctx.check(report.has(reg::kFrameBad) && report.has(reg::kFrameBufferB),
            format("frame 1 with DECERR: FRAME_STATUS 0x%04x", report.status));
  const uint32_t info_second = dut.host.read(reg::kAxiErrInfo);
  ctx.check(info_second == ((reg::kDecerr << 2) | 0), format("AXI_ERR_INFO 0x%x after DECERR", info_second));
  ctx.check(read_err_count(dut, reg::err::kAxiError) == 2, "ERR_COUNT[AXI_ERROR] not 2");
  ctx.check(dut.memory.error_responses() == 2, "the memory did not give both error responses");
  compare_cube(ctx, dut, second.expected, false);
}

// With CUBE_HOLD set, a frame that meets a held buffer is dropped and
// writes nothing; CUBE_RELEASE frees the buffers
CTG_TEST(full_held_buffer_drop) {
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
  auto source = std::make_shared<harness::SceneSource>(scene, config);
  dut.adc.set_source(source);
  model::Config run = config;
  run.frame_limit = 5;
  program(dut, run);
  dut.host.write(reg::kCtrl, reg::kRun | reg::kApply | reg::kCubeHold);

  // Frames 0 (A) and 1 (B) are written and held
  wait_frame_report(dut, 1, 8 * 4 * config.frame_period);
  const uint32_t held = dut.host.read(reg::kCubeStatus);
  ctx.check((held & 3) == 3, format("CUBE_STATUS 0x%x after frames 0 and 1 with CUBE_HOLD", held));
  dut.memory.storage().clear_counts();

  // Frame 2 meets A held. The release waits for FRAME_DROPPED, because
  // the frame is only numbered at its first ramp start.
  wait_frame_starts(dut, 3, 2 * config.frame_period);
  dut.host.poll(reg::kErrStatus, 1u << reg::err::kFrameDropped, 1u << reg::err::kFrameDropped,
                8 * config.frame_period, "FRAME_DROPPED");
  ctx.check((dut.host.read(reg::kCubeStatus) & 3) == 3, "buffers not held while frame 2 is dropped");
  dut.host.write(reg::kCubeRelease, 3);
  const FrameReport dropped = wait_frame_report(dut, 2, 8 * 2 * config.frame_period);
  ctx.check(dropped.has(reg::kFrameDropped) && !dropped.has(reg::kFrameBufferB),
            format("FRAME_STATUS 0x%04x for frame 2", dropped.status));

  // Frames 3 (B) and 4 (A) are written again
  wait_frame_report(dut, 4, 8 * 3 * config.frame_period);
  const int64_t first = frame_starts(dut)[0];
  auto all = master_frames(run, first, 0, 5, 1, time_bus(dut));
  model::FrameModel frame_model(model::Build::kFull);
  Expected expected = model_frames(frame_model, run, all, dut);
  Expected kept;
  for (const model::ChirpResult& chirp : expected.chirps)
    if (chirp.status.frame >= 3) kept.chirps.push_back(chirp);
  compare_cube(ctx, dut, kept, true);
  ctx.check(read_err_count(dut, reg::err::kFrameDropped) == 1, "ERR_COUNT[FRAME_DROPPED] not 1");
}

// ADC reset in the middle of a frame: the frame is aborted, its buffer is
// released, and a fresh APPLY writes whole frames numbered from 0 again
CTG_TEST(full_adc_reset_mid_frame) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);

  model::Config config = reduced_config(random);
  config.num_slots = 2;
  config.range_shift = config.log2_fft;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  const scene::Scene scene = random_scene(random, config, false);
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  apply(dut);
  wait_frame_starts(dut, 2, 3 * config.frame_period);
  wait_adc_cycle(sim, mid_frame(config, 1, frame_starts(dut)[1]));

  sim.run_ticks(1 + int64_t(random() % (Sim::kAdcPeriod - 1)));
  dut.set_adc_reset(true);
  ctx.check(harness::inactive(dut.mmic.read_now()), "MMIC outputs not inactive at the ADC reset assertion");
  sim.run_ticks(6 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
  dut.set_adc_reset(false);
  const FrameReport aborted = wait_frame_report(dut, 1, 400000);
  ctx.check(aborted.has(reg::kFrameAborted) && aborted.has(reg::kFrameBufferB),
            format("FRAME_STATUS 0x%04x for the aborted frame 1", aborted.status));
  ctx.check(read_err_count(dut, reg::err::kFrameAborted) == 1, "ERR_COUNT[FRAME_ABORTED] not 1");
  sim.run_core_cycles(20000);
  const uint32_t buffers = dut.host.read(reg::kCubeStatus);
  ctx.check((buffers & 0xf) == 0, format("CUBE_STATUS 0x%x after the ADC reset, every buffer free expected", buffers));

  // A fresh run writes whole frames once
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  const FullRun run = full_frames(bench, config, scene, 2, 0);
  wait_frame_report(dut, 1, 4000000);
  compare_cube(ctx, dut, run.expected, true);
  check_bursts(ctx, dut);
}

// Core reset in the middle of a frame while write bursts are held by a
// stall: ports drop everything, the first access is taken by the second
// cycle, and a fresh APPLY writes whole frames again
CTG_TEST(full_core_reset_bursts) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);

  model::Config config = reduced_config(random);
  config.num_slots = 2;
  config.range_shift = config.log2_fft;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  const scene::Scene scene = random_scene(random, config, false);
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  apply(dut);
  wait_frame_starts(dut, 2, 3 * config.frame_period);
  wait_adc_cycle(sim, mid_frame(config, 1, frame_starts(dut)[1]));

  // Hold the write responses back, then reset with bursts in flight
  dut.memory.set_response_latency(8 * kMicrosecond);
  sim.run_until([&] { return dut.memory.outstanding_writes() >= 8; }, 8 * config.frame_period,
                "write bursts in flight");
  const int64_t in_flight = dut.memory.outstanding_writes();
  ctx.note(format("%lld write bursts in flight at the reset", (long long)in_flight));
  ctx.check(in_flight > 0, "no write burst in flight at the reset");
  sim.run_ticks(1 + int64_t(random() % Sim::kCorePeriod));
  dut.set_core_reset(true);
  const int64_t assert_cycle = sim.adc_cycle();
  sim.run_ticks(8 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
  dut.set_core_reset(false);
  const int64_t release_core = sim.core_cycle_at(sim.now());
  harness::AxilHandle first = dut.host.post_read(reg::kId, release_core + 1, true);
  dut.host.wait(first);
  ctx.check(first->address_cycle == release_core + 3,
            format("first read after the core reset accepted in cycle %lld after the pin rose, 3 expected",
                   (long long)(first->address_cycle - release_core)));
  ctx.check(!dut.mmic.active_between(assert_cycle + 4, sim.adc_cycle()), "MMIC outputs active after the core reset");

  // A fresh run writes whole frames once
  dut.memory.set_response_latency(16);
  sim.run_core_cycles(20000);
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  const uint32_t next_frame = numbered_frames(dut);
  const FullRun run = full_frames(bench, config, scene, 2, next_frame);
  wait_frame_report(dut, next_frame + 1, 4000000);
  compare_cube(ctx, dut, run.expected, true);
  check_bursts(ctx, dut);
}

#endif

}  // namespace ctg::tests
