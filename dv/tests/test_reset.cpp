#include <algorithm>

#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

// Valid outputs of the core domain in one cycle
struct CoreValids {
  bool bvalid = false;
  bool rvalid = false;
  bool stream = false;
  bool awready = false;
  bool arready = false;
  bool wready = false;
};

CoreValids read_valids(Device& device) {
  CoreValids valids;
  harness::Top& top = device.top();
  valids.bvalid = top.s_axil_bvalid;
  valids.rvalid = top.s_axil_rvalid;
  valids.awready = top.s_axil_awready;
  valids.arready = top.s_axil_arready;
  valids.wready = top.s_axil_wready;
#if defined(CTG_BUILD_FULL)
  valids.stream = top.m_axi_awvalid || top.m_axi_wvalid || top.m_axi_arvalid;
#else
  valids.stream = top.m_axis_tvalid;
#endif
  return valids;
}

// Index of the first packet of a frame at or after the given number
size_t first_packet_of(Device& device, uint32_t frame) {
#if defined(CTG_BUILD_FULL)
  (void)device;
  (void)frame;
  return 0;
#else
  const auto& packets = device.stream.packets();
  for (size_t k = 0; k < packets.size(); ++k)
    if (!packets[k].truncated && packets[k].header().frame >= frame) return k;
  return packets.size();
#endif
}

}  // namespace

// ADC reset alone in the middle of a frame, with a register access in the
// first core cycle after the release
CTG_TEST(reset_adc_alone_mid_frame) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 4.1e6, -9.0));

  model::Config config = small_config(random);
  const int64_t period = config.frame_period;
  program(dut, config);
  apply(dut);
  wait_frame_starts(dut, 2, 3 * period);
  wait_adc_cycle(sim, mid_frame(config, 1, frame_starts(dut)[1]));

  // Assert between edges
  sim.run_ticks(1 + int64_t(random() % (Sim::kAdcPeriod - 1)));
  dut.set_adc_reset(true);
  ctx.check(harness::inactive(dut.mmic.read_now()), "MMIC outputs not inactive at the ADC reset assertion");
  const int64_t assert_cycle = sim.adc_cycle();

  // The register port keeps working during the reset
  const uint32_t id = dut.host.read(reg::kId);
  ctx.check(id == reg::kIdValue, "ID read during the ADC reset");
  sim.run_ticks(5 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));

  // Release, and an access presented in the first core cycle after it
  dut.set_adc_reset(false);
  const int64_t release_core = sim.core_cycle_at(sim.now());
  harness::AxilHandle first = dut.host.post_read(reg::kStatus, release_core + 1, true);
  dut.host.wait(first);
  ctx.note(format("read presented in core cycle %lld after the release, accepted in %lld", (long long)release_core + 1,
                  (long long)first->address_cycle));
  ctx.check(first->response == reg::kOkay && first->address_cycle <= release_core + 3,
            format("read after the ADC reset: response %u, accepted in cycle %lld", first->response,
                   (long long)first->address_cycle));
  ctx.check((first->data & (reg::kConfigured | reg::kRunning)) == 0,
            format("STATUS 0x%02x just after the ADC reset", first->data));

  sim.run_adc_cycles(400);
  ctx.check(!dut.mmic.active_between(assert_cycle + 1, sim.adc_cycle()), "MMIC outputs active after the ADC reset");
  ctx.check(err_status(dut, reg::err::kFrameAborted), "FRAME_ABORTED not raised by the ADC reset");
  const FrameReport aborted = wait_frame_report(dut, 1, 100000);
  ctx.check(aborted.has(reg::kFrameAborted), format("FRAME_STATUS 0x%04x after the ADC reset", aborted.status));

  // APPLY restarts it from frame 0
  config.frame_limit = 2;
  dut.host.write(reg::kFrameLimit, config.frame_limit);
  const size_t before = frame_starts(dut).size();
  apply(dut);
  wait_frame_starts(dut, before + 2, 3 * period);
  const int64_t start = frame_starts(dut)[before];
  const auto expected = master_frames(config, start, 0, 2, 2, time_bus(dut));
  wait_adc_cycle(sim, expected.back().last_end + 8);
  check_schedule(ctx, dut, expected, start - 1, expected.back().last_end, "schedule after the ADC reset");

#if !defined(CTG_BUILD_FULL)
  // The frames after the reset on the stream equal the model
  sim.run_core_cycles(period * 8);
  const size_t first_packet = first_packet_of(dut, 0);
  size_t index = first_packet;
  const auto& packets = dut.stream.packets();
  while (index < packets.size() && packets[index].header().generation != 2) ++index;
  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_frames(frame_model, config, expected, dut);
  compare_stream(ctx, dut, want, index);
#endif
}

// Core reset alone in the middle of a frame: ports idle during it, first
// access in the second cycle after it, nothing runs until APPLY, and the
// frame count and dither go on
CTG_TEST(reset_core_alone_mid_frame) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 5.2e6, -9.0));

  model::Config config = reduced_config(random);
  config.num_slots = 1;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  const int64_t period = config.frame_period;
  program(dut, config);
  apply(dut);
  wait_frame_starts(dut, 2, 3 * period);
  wait_adc_cycle(sim, mid_frame(config, 1, frame_starts(dut)[1]));

  // Port outputs in the two cycles after the release of the pin
  bool watch = false;
  int64_t release_core = -1;
  CoreValids after_release[2];
  sim.on_core_rise([&] {
    if (!watch) return;
    const int64_t cycle = sim.core_cycle() - release_core;
    if (cycle == 1 || cycle == 2) after_release[cycle - 1] = read_valids(dut);
    if (cycle >= 2) watch = false;
  });

  sim.run_ticks(1 + int64_t(random() % (Sim::kAdcPeriod - 1)));
  dut.set_core_reset(true);
  const int64_t assert_cycle = sim.adc_cycle();
  sim.run_ticks(8 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
  ctx.check(!dut.mmic.active_between(assert_cycle + 4, sim.adc_cycle()),
            "MMIC outputs active more than three ADC cycles into the core reset");

  // Release, and a read presented from the first cycle after it
  dut.set_core_reset(false);
  release_core = sim.core_cycle_at(sim.now());
  watch = true;
  harness::AxilHandle first = dut.host.post_read(reg::kId, release_core + 1, true);
  dut.host.wait(first);
  ctx.note(format("core_rst_n rose after core edge %lld; read presented in cycle %lld, accepted in cycle %lld",
                  (long long)release_core, (long long)release_core + 1, (long long)first->address_cycle));
  ctx.check(first->response == reg::kOkay && first->data == reg::kIdValue, "first read after the core reset");
  // Synchronized release two edges after the pin, ready from the second
  // cycle after that
  ctx.check(first->address_cycle == release_core + 3,
            format("read accepted in cycle %lld after the pin rose, cycle 3 expected",
                   (long long)(first->address_cycle - release_core)));
  for (int k = 0; k < 2; ++k) {
    ctx.check(!after_release[k].bvalid && !after_release[k].rvalid && !after_release[k].stream,
              format("a VALID output high in cycle %d after the core reset", k + 1));
    ctx.check(!after_release[k].awready && !after_release[k].arready && !after_release[k].wready,
              format("a READY output high in cycle %d after the core reset", k + 1));
  }

  // Register file at reset values, engine stopped
  ctx.check(dut.host.read(reg::kCtrl) == 0, "CTRL not reset");
  ctx.check(dut.host.read(reg::kGeneration) == 0, "GENERATION not reset");
  ctx.check(dut.host.read(reg::kFrameSize) == 0x0109060C, "FRAME_SIZE not reset");
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check((status & (reg::kRunning | reg::kConfigured)) == 0, format("STATUS 0x%02x after the core reset", status));

  // RUN alone starts nothing
  dut.host.write(reg::kCtrl, reg::kRun);
  sim.run_adc_cycles(2 * period);
  ctx.check(!dut.mmic.active_between(assert_cycle + 4, sim.adc_cycle()), "the engine ran without an APPLY");

  // APPLY runs with frame numbers and dither going on
  const uint32_t next_frame = numbered_frames(dut);
  config.frame_limit = 2;
  program(dut, config);
  const size_t before = frame_starts(dut).size();
  apply(dut);
  const uint32_t generation = wait_commit(dut);
  ctx.check((generation & 0xff) == 1, format("first APPLY after the core reset made generation %u", generation & 0xff));
  wait_frame_starts(dut, before + 2, 3 * period);
  const int64_t start = frame_starts(dut)[before];
  const auto expected = master_frames(config, start, next_frame, 2, 1, time_bus(dut));
  wait_adc_cycle(sim, expected.back().last_end + 8);
  check_schedule(ctx, dut, expected, start - 1, expected.back().last_end, "schedule after the core reset");
  const FrameReport report = wait_frame_report(dut, next_frame + 1, 400000);
  ctx.check(report.time == expected[1].timestamp && report.generation() == 1,
            format("FRAME_STATUS 0x%04x FRAME_TIME %llu after the core reset", report.status,
                   (unsigned long long)report.time));
  sim.run_core_cycles(period * 8);

#if !defined(CTG_BUILD_FULL)
  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_frames(frame_model, config, expected, dut);
  compare_stream(ctx, dut, want, first_packet_of(dut, next_frame));
#endif
}

// DR3: core reset at each of the last ADC cycles before a frame boundary
// while a commit is crossing. The outputs go inactive, nothing runs until
// APPLY, and then the schedule is exact.
CTG_TEST(dr3_core_reset_before_boundary) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 1.1e6, -9.0));

  model::Config base = small_config(random);
  base.dither_en = true;
  base.frame_period = uint32_t(longest_frame(small_variant(base, 3)) + 24);
  for (unsigned v = 0; v < 3; ++v)
    base.frame_period = std::max<uint32_t>(base.frame_period, uint32_t(longest_frame(small_variant(base, v)) + 24));
  const int64_t period = base.frame_period;
  const model::Config first_config = small_variant(base, 0);
  const model::Config pending_config = small_variant(base, 1);
  model::Config final_config = small_variant(base, 2);
  final_config.frame_limit = 1;

  for (int before = 0; before <= 5; ++before) {
    program(dut, first_config);
    const uint32_t number = numbered_frames(dut);
    apply(dut);
    const size_t count = frame_starts(dut).size();
    wait_frame_starts(dut, count + 1, 3 * period);
    const int64_t start = frame_starts(dut).back();
    const int64_t boundary = start + period;

    // APPLY accepted two ADC cycles before the reset
    const int64_t reset_tick = sim.adc_edge(boundary - before) + int64_t(random() % Sim::kAdcPeriod);
    const int64_t apply_core = sim.core_cycle_at(reset_tick - 2 * Sim::kAdcPeriod);
    harness::AxilHandle shadow, commit;
    sim.at(sim.core_edge(apply_core - 40) + 1, [&] {
      shadow = dut.host.post_write(reg::slot(0, 0), pending_config.read_register(reg::slot(0, 0)), 0xf,
                                   apply_core - 6, true);
      commit = post_apply(dut, true, apply_core, true);
    });
    dut.pulse_core_reset(reset_tick, reset_tick + 8 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
    sim.run_ticks(reset_tick - sim.now() + 1);
    const int64_t assert_cycle = sim.adc_cycle();
    ctx.note(format("core reset %d ADC cycles before the boundary, APPLY accepted %s", before,
                    commit && commit->done ? format("%lld core cycles before it",
                                                    (long long)(sim.core_cycle() - commit->data_cycle))
                                                 .c_str()
                                           : "not at all"));
    sim.run_until([&] { return !dut.core_in_reset(); }, 100000, "core reset release");
    sim.run_core_cycles(4);

    // The frame before the reset ran as configured up to the reset
    const auto frame = master_frames(first_config, start, number, 1, 1, time_bus(dut));
    check_schedule(ctx, dut, frame, start - 1, assert_cycle, format("frame before the reset %d cycles early", before));

    // Inactive until APPLY, even with RUN set
    dut.host.write(reg::kCtrl, reg::kRun);
    sim.run_adc_cycles(period + period / 2);
    ctx.check(!dut.mmic.active_between(assert_cycle + 4, sim.adc_cycle()),
              format("MMIC outputs active after a core reset %d cycles before the boundary", before));

    // Then the schedule is exact again
    const uint32_t next_frame = numbered_frames(dut);
    const size_t starts = frame_starts(dut).size();
    program(dut, final_config);
    apply(dut);
    wait_frame_starts(dut, starts + 1, 2 * period);
    const int64_t restart = frame_starts(dut).back();
    const auto expected = master_frames(final_config, restart, next_frame, 1, 1, time_bus(dut));
    wait_adc_cycle(sim, expected.back().last_end + 64);
    check_schedule(ctx, dut, expected, assert_cycle + 4, expected.back().last_end + 64,
                   format("schedule after the core reset %d cycles early", before));
  }
}

}  // namespace ctg::tests
