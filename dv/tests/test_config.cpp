#include <algorithm>

#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

// A commit accepted this many core cycles or more before a boundary must be
// adopted at that boundary. Closer to it, the next boundary is also right.
constexpr int64_t kSureCoreCycles = 12 * 8;

std::vector<model::Config> variants_of(const model::Config& base) {
  std::vector<model::Config> variants;
  for (unsigned v = 0; v < unsigned(model::kProfiles); ++v) variants.push_back(small_variant(base, v));
  return variants;
}

// Checks every frame seen against the generation it reports: its timing
// matches the variant of that generation, START_NUMBER counts it, the
// FRAME_STATUS of the frame names the same generation, and the stream
// carries that generation only
void check_generations(TestContext& ctx, Device& device, const FrameTracker& tracker,
                       const std::vector<model::Config>& variants, const std::map<unsigned, unsigned>& variant_of,
                       int64_t last_end, std::vector<int>* generation_of_frame) {
  const auto& starts = tracker.starts();
  const auto streamed = stream_generations(ctx, device);
  std::vector<int> generations(starts.size(), -1);
  for (size_t k = 0; k < starts.size(); ++k) {
    const FrameTracker::Start& entry = starts[k];
    const int64_t end = k + 1 < starts.size() ? starts[k + 1].start : last_end;
    const int match = classify_frame(device, variants, uint32_t(k), entry.start, end);
    if (!entry.read()) {
      ctx.check(false, format("frame %zu: START_GEN was not read", k));
      continue;
    }
    const unsigned number = entry.number->data;
    const unsigned generation = entry.generation->data & 0xff;
    generations[k] = int(generation);
    ctx.check(number == k, format("frame %zu: START_NUMBER %u", k, number));
    ctx.check(match >= 0, format("frame %zu (start %lld) matches no single configuration", k, (long long)entry.start));
    auto known = variant_of.find(generation);
    ctx.check(known != variant_of.end(), format("frame %zu: START_GEN %u was never applied", k, generation));
    if (match >= 0 && known != variant_of.end())
      ctx.check(int(known->second) == match, format("frame %zu: timing of variant %d, START_GEN %u names variant %u",
                                                    k, match, generation, known->second));
    auto stream = streamed.find(uint32_t(k));
    if (stream != streamed.end())
      ctx.check(stream->second == generation,
                format("frame %zu: stream generation %u, START_GEN %u", k, stream->second, generation));

    // The frame report names the same generation
    const FrameTracker::Report* report = tracker.report(uint32_t(k));
    if (!report) {
      ctx.check(false, format("frame %zu: no frame report read on FRAME_DONE", k));
    } else {
      const uint32_t status = report->status->data;
      ctx.check((status & reg::kFrameValid) && int(status & 0xff) == generations[k],
                format("frame %zu: FRAME_STATUS 0x%04x, START_GEN %d", k, status, generations[k]));
    }
  }
  if (generation_of_frame) *generation_of_frame = generations;
}

void apply_sweep(TestContext& ctx, int first_offset, int last_offset, int step) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 2.1e6, -14.0));

  const model::Config base = small_config(random);
  const std::vector<model::Config> variants = variants_of(base);
  const int64_t period = base.frame_period;
  FrameTracker tracker(dut, 120);
  dut.host.write(reg::kIrqEnable, reg::kIrqFrameDone);

  program(dut, variants[0]);
  apply(dut);
  std::map<unsigned, unsigned> variant_of = {{1, 0}};
  wait_frame_starts(dut, 1, 1000);

  struct Trial {
    int offset;
    int64_t boundary;        // ADC cycle
    int64_t boundary_core;   // last core edge at or before it
    int64_t shadow_cycle;
    int64_t apply_cycle;
    unsigned generation;
    size_t frame;            // first frame that may use the generation
  };
  std::vector<Trial> trials;
  unsigned generation = 1;
  unsigned current = 0;
  for (int offset = first_offset; offset <= last_offset; offset += step) {
    const size_t frame = frame_starts(dut).size();
    const int64_t boundary = frame_starts(dut).back() + period;
    const int64_t boundary_core = sim.core_cycle_at(sim.adc_edge(boundary));
    const unsigned next = (current + 1 + unsigned(trials.size() % 3)) % model::kProfiles;

    // The shadow write, then APPLY, back to back ending near the boundary
    harness::AxilHandle shadow, commit;
    const int64_t issue = boundary_core - offset - 4;
    sim.at(sim.core_edge(issue - 24) + 1, [&] {
      shadow = dut.host.post_write(reg::slot(0, 0), variants[next].read_register(reg::slot(0, 0)), 0xf, issue, true);
      commit = post_apply(dut, true, issue, true);
    });
    sim.run_until([&] { return commit && commit->done; }, 4 * period * 8, "the timed APPLY");
    const int64_t accepted = std::max(commit->address_cycle, commit->data_cycle);
    ++generation;
    variant_of[generation & 0xff] = next;
    trials.push_back(Trial{offset, boundary, boundary_core, std::max(shadow->address_cycle, shadow->data_cycle),
                           accepted, generation & 0xff, frame});

    // Two boundaries later the commit has completed
    wait_frame_starts(dut, frame + 2, 3 * period);
    dut.host.poll(reg::kCtrl, reg::kApply, 0, period * 4, "the commit to complete");
    current = next;
  }
  dut.host.write(reg::kCtrl, 0);
  const int64_t last_start = frame_starts(dut).back();
  wait_adc_cycle(sim, last_start + period + 8);
  sim.run_core_cycles(20000);

  std::vector<int> generations;
  check_generations(ctx, dut, tracker, variants, variant_of, last_start + period, &generations);

  // Where each commit was adopted
  ctx.note("offset = core cycles from the APPLY accept to the boundary edge");
  ctx.note(format("%8s %8s %8s %10s %8s", "asked", "shadow", "offset", "boundary", "adopted"));
  for (const Trial& trial : trials) {
    const int64_t seen = trial.boundary_core - trial.apply_cycle;
    const int at_boundary = trial.frame < generations.size() ? generations[trial.frame] : -1;
    const int after = trial.frame + 1 < generations.size() ? generations[trial.frame + 1] : -1;
    const char* where = at_boundary == int(trial.generation) ? "at" : (after == int(trial.generation) ? "next" : "never");
    ctx.note(format("%8d %8lld %8lld %10lld %8s", trial.offset, (long long)(trial.boundary_core - trial.shadow_cycle),
                    (long long)seen, (long long)trial.boundary, where));
    ctx.check(std::string(where) != "never",
              format("generation %u (APPLY %lld core cycles before the boundary) adopted at neither boundary",
                     trial.generation, (long long)seen));
    if (seen >= kSureCoreCycles)
      ctx.check(std::string(where) == "at", format("generation %u accepted %lld core cycles before the boundary was "
                                                   "adopted only at the next one",
                                                   trial.generation, (long long)seen));
  }
}

}  // namespace

// Shadow write and APPLY in each of the last core cycles before a frame
// boundary, every third offset
CTG_TEST(apply_at_boundary_sweep) { apply_sweep(ctx, -8, 112, 3); }

// The same at every offset
CTG_TEST(apply_at_boundary_sweep_full) { apply_sweep(ctx, -8, 140, 1); }

// ADC reset in the first frame of a new generation, then APPLY runs
CTG_TEST(dr2_adc_reset_then_apply) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 0.7e6, -10.0));

  const model::Config base = small_config(random);
  const std::vector<model::Config> variants = variants_of(base);
  const int64_t period = base.frame_period;
  program(dut, variants[0]);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);

  // Generation 2 during frame 0, adopted at frame 1
  dut.host.write(reg::slot(0, 0), variants[1].read_register(reg::slot(0, 0)));
  apply(dut);
  wait_frame_starts(dut, 2, 2 * period);
  wait_first_ramp(dut, frame_starts(dut)[1]);
  const StartReport start = read_start_report(dut);
  ctx.check(start.number == 1 && start.generation == 2,
            format("frame 1: START_NUMBER %u START_GEN %u, 1 and 2 expected", start.number, start.generation));

  // ADC reset in the middle of frame 1, at any point of the cycle
  const int64_t frame1 = frame_starts(dut)[1];
  wait_adc_cycle(sim, frame1 + period / 3);
  sim.run_ticks(int64_t(random() % Sim::kAdcPeriod));
  dut.set_adc_reset(true);
  const model::MmicOutputs at_assert = dut.mmic.read_now();
  ctx.check(harness::inactive(at_assert), "MMIC outputs not inactive at the ADC reset assertion: " +
                                              harness::describe(at_assert));
  const int64_t reset_cycle = sim.adc_cycle();
  const uint32_t during = dut.host.read(reg::kStatus);
  ctx.check((during & (reg::kConfigured | reg::kRunning)) == 0,
            format("STATUS 0x%02x during the ADC reset", during));
  sim.run_adc_cycles(6);
  dut.set_adc_reset(false);
  const int64_t release_cycle = sim.adc_cycle();

  // Idle without a configuration
  sim.run_adc_cycles(300);
  ctx.check(!dut.mmic.active_between(reset_cycle + 1, sim.adc_cycle()), "MMIC outputs active after the ADC reset");
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check((status & (reg::kConfigured | reg::kRunning | reg::kCommitPending | reg::kApplyQueued)) == 0,
            format("STATUS 0x%02x after the ADC reset", status));
  ctx.check((dut.host.read(reg::kCtrl) & (reg::kRun | reg::kApply)) == reg::kRun, "CTRL after the ADC reset");
  ctx.check(err_status(dut, reg::err::kFrameAborted), "FRAME_ABORTED not raised");
  ctx.check(read_err_count(dut, reg::err::kFrameAborted) == 1, "ERR_COUNT[FRAME_ABORTED] not 1");
  const FrameReport aborted = wait_frame_report(dut, 1, 200000);
  ctx.check(aborted.has(reg::kFrameAborted) && aborted.generation() == 2,
            format("FRAME_STATUS 0x%04x for the aborted frame 1", aborted.status));

  // APPLY is taken and the engine runs two frames counted from 0 again
  dut.host.write(reg::slot(0, 0), variants[2].read_register(reg::slot(0, 0)));
  dut.host.write(reg::kFrameLimit, 2);
  const size_t before = frame_starts(dut).size();
  harness::AxilHandle commit = post_apply(dut);
  dut.host.wait(commit);
  const uint32_t generation = wait_commit(dut);
  ctx.check((generation & 0xff) == 3 && ((generation >> 8) & 0xff) == 3,
            format("GENERATION 0x%06x after the APPLY that follows the reset", generation));
  wait_frame_starts(dut, before + 2, 4 * period);
  const int64_t first = frame_starts(dut)[before];
  ctx.note(format("ADC reset released in cycle %lld, new run starts in cycle %lld", (long long)release_cycle,
                  (long long)first));
  const auto expected = master_frames(variants[2], first, 0, 2, 3, time_bus(dut));
  wait_adc_cycle(sim, expected.back().last_end + 8);
  check_schedule(ctx, dut, expected, first - 1, expected.back().last_end, "schedule after the ADC reset");
  const FrameReport report = wait_frame_report(dut, 1, 200000);
  ctx.check(report.generation() == 3 && !report.has(reg::kFrameAborted),
            format("FRAME_STATUS 0x%04x for frame 1 of the new run", report.status));

#if !defined(CTG_BUILD_FULL)
  // Frame 1 was cut: a whole number of chirps reached the stream
  unsigned delivered = 0;
  for (const harness::StreamPacket& packet : dut.stream.packets()) {
    const harness::PacketHeader header = packet.header();
    ctx.check(!packet.truncated, "a packet was cut: " + header.describe());
    if (header.generation == 2) ++delivered;
  }
  ctx.note(format("%u chirps of the aborted frame reached the stream", delivered));
#endif
}

// A slave without sync reports SYNC_TIMEOUT; an APPLY that makes it a
// master is adopted at once and runs
CTG_TEST(dr2_slave_timeout_then_master) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);

  model::Config slave = small_config(random);
  slave.slave = true;
  slave.sync_timeout = 1000;
  program(dut, slave);
  harness::AxilHandle commit = post_apply(dut);
  dut.host.wait(commit);
  const int64_t wait_start = sim.adc_cycle_at(sim.core_edge(commit->data_cycle));
  wait_commit(dut);

  // Three time-outs in 3,500 cycles of waiting
  wait_adc_cycle(sim, wait_start + 3500);
  const uint32_t count = read_err_count(dut, reg::err::kSyncTimeout);
  ctx.note(format("ERR_COUNT[SYNC_TIMEOUT] %u after 3,500 ADC cycles of waiting", count));
  ctx.check(count == 3, format("SYNC_TIMEOUT count %u, 3 expected", count));
  ctx.check(err_status(dut, reg::err::kSyncTimeout), "ERR_STATUS.SYNC_TIMEOUT not set");
  const uint32_t waiting = dut.host.read(reg::kStatus);
  ctx.note(format("STATUS of the waiting slave 0x%02x", waiting));
  ctx.check(waiting & reg::kConfigured, "STATUS.CONFIGURED clear on a configured slave waiting for sync");
  ctx.check(!dut.mmic.active_between(0, sim.adc_cycle()), "MMIC outputs active on a slave without sync");

  // Turn it into a master
  model::Config master = slave;
  master.slave = false;
  dut.host.write(reg::kTimingCtrl, master.read_register(reg::kTimingCtrl));
  commit = post_apply(dut);
  dut.host.wait(commit);
  const int64_t apply_cycle = sim.adc_cycle_at(sim.core_edge(commit->data_cycle));
  const uint32_t generation = wait_commit(dut);
  ctx.check((generation & 0xffff) == 0x0202, format("GENERATION 0x%06x, generation 2 committed expected", generation));
  wait_frame_starts(dut, 2, 4 * master.frame_period);
  const int64_t first = frame_starts(dut)[0];
  ctx.note(format("master starts %lld ADC cycles after the APPLY", (long long)(first - apply_cycle)));
  ctx.check(first - apply_cycle <= 12, "the master started late");
  const auto expected = master_frames(master, first, 0, 2, 2, time_bus(dut));
  wait_adc_cycle(sim, expected.back().last_end + 8);
  check_schedule(ctx, dut, expected, first - 1, expected.back().last_end, "schedule as master");
  ctx.check(read_err_count(dut, reg::err::kSyncTimeout) == 3, "SYNC_TIMEOUT counted on as a master");
}

// ABORT just after a commit is taken cancels it; a later APPLY runs
CTG_TEST(dr2_abort_then_apply) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 3.3e6, -10.0));

  const model::Config base = small_config(random);
  const std::vector<model::Config> variants = variants_of(base);
  const int64_t period = base.frame_period;
  program(dut, variants[0]);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  wait_adc_cycle(sim, mid_frame(variants[0], 0, frame_starts(dut)[0]));

  // APPLY of generation 2, then ABORT in the next access
  dut.host.write(reg::slot(0, 0), variants[1].read_register(reg::slot(0, 0)));
  harness::AxilHandle commit = post_apply(dut, true, -1, true);
  harness::AxilHandle abort = dut.host.post_write(reg::kCtrl, reg::kAbort, 0xf, -1, true);
  dut.host.wait(abort);
  const int64_t abort_cycle = sim.adc_cycle_at(sim.core_edge(abort->data_cycle));
  ctx.note(format("APPLY accepted in core cycle %lld, ABORT in %lld", (long long)commit->data_cycle,
                  (long long)abort->data_cycle));
  dut.host.poll(reg::kCtrl, reg::kAbort, 0, 400000, "CTRL.ABORT to clear");
  ctx.check((dut.host.read(reg::kStatus) & reg::kAbortBusy) == 0, "STATUS.ABORT_BUSY after CTRL.ABORT cleared");
  const int64_t done_core = sim.core_cycle();

  // Engine stopped, commit cancelled, generation 1 kept
  sim.run_adc_cycles(200);
  ctx.check(!dut.mmic.active_between(abort_cycle + 8, sim.adc_cycle()), "MMIC outputs active after the abort");
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check((status & (reg::kRunning | reg::kCommitPending | reg::kApplyQueued | reg::kAbortBusy)) == 0,
            format("STATUS 0x%02x after the abort", status));
  ctx.check(dut.host.read(reg::kCtrl) == 0, "CTRL not zero after the abort");
  const uint32_t generation = dut.host.read(reg::kGeneration);
  ctx.note(format("GENERATION after the abort: LAST_TAKEN %u COMMITTED %u ENGINE %u", generation & 0xff,
                  (generation >> 8) & 0xff, (generation >> 16) & 0xff));
  ctx.check(generation == 0x010101,
            "GENERATION after ABORT: LAST_TAKEN and COMMITTED should take ENGINE, 1");
  ctx.check(read_err_count(dut, reg::err::kFrameAborted) == 1, "ERR_COUNT[FRAME_ABORTED] not 1");
  const FrameReport aborted = wait_frame_report(dut, 0, 200000);
  ctx.check(aborted.has(reg::kFrameAborted) && aborted.generation() == 1,
            format("FRAME_STATUS 0x%04x for the aborted frame", aborted.status));

#if !defined(CTG_BUILD_FULL)
  for (const harness::StreamPacket& packet : dut.stream.packets()) {
    ctx.check(!packet.truncated, "a packet was cut by the abort");
    ctx.check(packet.first_cycle <= done_core, format("a packet began after the abort completed (core cycle %lld)",
                                                      (long long)packet.first_cycle));
  }
  const size_t packets_before = dut.stream.packets().size();
#endif

  // A new APPLY is adopted at once by the stopped engine, and RUN then
  // runs it. RUN and APPLY go in separate writes because RUN may cross
  // first and start a frame of the generation the engine still holds.
  dut.host.write(reg::slot(0, 0), variants[3].read_register(reg::slot(0, 0)));
  dut.host.write(reg::kFrameLimit, 2);
  const size_t before = frame_starts(dut).size();
  apply(dut, false);
  const uint32_t after = wait_commit(dut);
  ctx.check(after == 0x020202, format("GENERATION 0x%06x after the new APPLY, generation 2 everywhere expected", after));
  ctx.check(frame_starts(dut).size() == before, "a frame started without RUN");
  dut.host.write(reg::kCtrl, reg::kRun);
  wait_frame_starts(dut, before + 2, 4 * period);
  const int64_t first = frame_starts(dut)[before];
  const auto expected = master_frames(variants[3], first, 1, 2, 2, time_bus(dut));
  wait_adc_cycle(sim, expected.back().last_end + 8);
  check_schedule(ctx, dut, expected, first - 1, expected.back().last_end, "schedule after the abort");
  const FrameReport report = wait_frame_report(dut, 2, 400000);
  ctx.check(report.generation() == 2 && !report.has(reg::kFrameAborted),
            format("FRAME_STATUS 0x%04x for frame 2", report.status));
#if !defined(CTG_BUILD_FULL)
  size_t new_packets = 0;
  for (size_t k = packets_before; k < dut.stream.packets().size(); ++k) {
    const harness::PacketHeader header = dut.stream.packets()[k].header();
    ctx.check(header.generation == 2 && header.frame >= 1, "packet after the abort: " + header.describe());
    ++new_packets;
  }
  ctx.check(new_packets >= 2 * base.chirps_per_frame(), format("%zu packets after the abort", new_packets));
#endif
}

// RUN and ABORT in one write, a second ABORT while the first is busy, and
// ABORT against an ADC-domain reset in both orders
CTG_TEST(abort_meets_run_abort_and_adc_reset) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 2.1e6, -10.0));

  const model::Config config = small_config(random);
  const int64_t period = config.frame_period;
  const int64_t abort_limit = 400000;
  program(dut, config);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  wait_adc_cycle(sim, mid_frame(config, 0, frame_starts(dut)[0]));

  // RUN with ABORT is not kept
  dut.host.write(reg::kCtrl, reg::kRun | reg::kAbort);
  const uint32_t ctrl = dut.host.read(reg::kCtrl);
  ctx.note(format("CTRL 0x%02x after RUN | ABORT", ctrl));
  ctx.check((ctrl & reg::kRun) == 0, "RUN kept from a write of RUN | ABORT");

  // A second ABORT while the first is busy joins it
  const bool busy = (dut.host.read(reg::kStatus) & reg::kAbortBusy) != 0;
  ctx.check(busy, "ABORT_BUSY clear right after ABORT, the second ABORT cannot meet it");
  dut.host.write(reg::kCtrl, reg::kAbort);
  dut.host.poll(reg::kStatus, reg::kAbortBusy, 0, abort_limit, "ABORT_BUSY to clear after two ABORT writes");
  ctx.check(dut.host.read(reg::kCtrl) == 0, "CTRL not zero after the joined abort");
  ctx.check(read_err_count(dut, reg::err::kFrameAborted) == 1, "ERR_COUNT[FRAME_ABORTED] not 1 after the first abort");
  const FrameReport first = wait_frame_report(dut, 0, 200000);
  ctx.check(first.has(reg::kFrameAborted), format("FRAME_STATUS 0x%04x for frame 0", first.status));
  size_t starts = frame_starts(dut).size();
  sim.run_adc_cycles(3 * period);
  ctx.check(frame_starts(dut).size() == starts, "a frame started after RUN | ABORT without a new RUN");

  // ADC-domain reset while ABORT_BUSY reads 1: the abort completes during the reset
  dut.host.write(reg::kCtrl, reg::kRun);
  wait_frame_starts(dut, starts + 1, 2 * period);
  wait_adc_cycle(sim, mid_frame(config, 1, frame_starts(dut)[starts]));
  dut.host.write(reg::kCtrl, reg::kAbort);
  ctx.check((dut.host.read(reg::kStatus) & reg::kAbortBusy) != 0, "ABORT_BUSY clear before the ADC reset");
  dut.set_adc_reset(true);
  const int64_t reset_core = sim.core_cycle();
  dut.host.poll(reg::kStatus, reg::kAbortBusy, 0, abort_limit, "ABORT_BUSY to clear during the ADC reset");
  ctx.note(format("abort completed %lld core cycles into the ADC reset", (long long)(sim.core_cycle() - reset_core)));
  ctx.check(read_err_count(dut, reg::err::kFrameAborted) == 2, "ERR_COUNT[FRAME_ABORTED] not 2 after the reset");
  const FrameReport second = wait_frame_report(dut, 1, 200000);
  ctx.check(second.has(reg::kFrameAborted), format("FRAME_STATUS 0x%04x for frame 1", second.status));
  sim.run_adc_cycles(8);
  dut.set_adc_reset(false);

  // ABORT written while the ADC domain is in reset
  sim.run_adc_cycles(50);
  dut.set_adc_reset(true);
  sim.run_adc_cycles(8);
  dut.host.write(reg::kCtrl, reg::kAbort);
  dut.host.poll(reg::kStatus, reg::kAbortBusy, 0, abort_limit, "ABORT_BUSY to clear with the ADC reset held");
  sim.run_adc_cycles(8);
  dut.set_adc_reset(false);
  ctx.check(dut.host.read(reg::kCtrl) == 0, "CTRL not zero after the abort in reset");
  ctx.check(read_err_count(dut, reg::err::kFrameAborted) == 2, "FRAME_ABORTED counted for no frame in progress");

  // The engine runs again after APPLY
  starts = frame_starts(dut).size();
  dut.host.write(reg::kFrameLimit, 1);
  apply(dut);
  wait_frame_starts(dut, starts + 1, 2 * period);
  // Frame numbers restart from 0 after the ADC-domain reset
  dut.host.poll(reg::kFrameNumber, 0xffffffffu, 0, 400000, "FRAME_NUMBER to read 0 after the new frame 0");
  const FrameReport last = read_frame_report(dut);
  ctx.check(!last.has(reg::kFrameAborted) && (last.status & reg::kFrameValid),
            format("FRAME_STATUS 0x%04x for frame 0 after the aborts", last.status));
}

#if !defined(CTG_BUILD_FULL)
// ABORT while the core follows two frames: frame 0 waits behind a stream
// stall for its last packets when frame 1 starts. Both end as aborted, one
// per core cycle, FRAME_ABORTED counts each once, and the frame record
// names one of the two.
CTG_TEST(stream_abort_ends_two_frames) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 1.3e6, -10.0));

  const model::Config config = small_config(random);
  const int64_t period = config.frame_period;
  const int64_t period_core = 8 * period;
  program(dut, config);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  wait_adc_cycle(sim, mid_frame(config, 0, frame_starts(dut)[0]));
  dut.stream.stall(2 * period_core);

  // ABORT once frame 1 has taken its number
  wait_frame_starts(dut, 2, 2 * period);
  wait_first_ramp(dut, frame_starts(dut)[1]);
  const StartReport start = read_start_report(dut);
  ctx.check(start.number == 1, format("START_NUMBER %u at the abort, 1 expected", start.number));
  const FrameReport before = read_frame_report(dut);
  ctx.check(!(before.status & reg::kFrameValid), format("FRAME_STATUS 0x%04x before the abort: frame 0 already ended",
                                                        before.status));
  dut.host.write(reg::kCtrl, reg::kAbort);
  dut.host.poll(reg::kStatus, reg::kAbortBusy, 0, 2 * period_core + 400000, "ABORT_BUSY to clear");
  sim.run_core_cycles(64);

  const uint32_t aborted = read_err_count(dut, reg::err::kFrameAborted);
  ctx.check(aborted == 2, format("ERR_COUNT[FRAME_ABORTED] %u, 2 expected for frames 0 and 1", aborted));
  const FrameReport report = read_frame_report(dut);
  ctx.note(format("FRAME_STATUS 0x%04x FRAME_NUMBER %u after the abort", report.status, report.number));
  ctx.check(report.has(reg::kFrameAborted) && report.number <= 1,
            format("FRAME_STATUS 0x%04x FRAME_NUMBER %u, frame 0 or 1 aborted expected", report.status, report.number));
  ctx.check((dut.host.read(reg::kStatus) & reg::kFrameActive) == 0, "FRAME_ACTIVE set after both frames ended");
}
#endif

// A commit completes only once the engine has adopted it. A slave waits
// for sync, APPLY arrives, sync follows a few cycles later, and another
// APPLY comes during the frame. Every frame keeps one generation.
CTG_TEST(commit_waits_for_adoption) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 1.9e6, -10.0));

  model::Config base = small_config(random);
  base.slave = true;
  base.sync_out_en = true;  // marks the slave's frame starts
  base.sync_timeout = 0;
  const std::vector<model::Config> variants = variants_of(base);
  const int64_t length = base.frame_period;  // every variant's frame fits

  std::vector<int64_t> sync_cycles;
  dut.adc.set_sync_source([&sync_cycles](int64_t cycle) {
    return std::binary_search(sync_cycles.begin(), sync_cycles.end(), cycle);
  });
  FrameTracker tracker(dut, 120);
  dut.host.write(reg::kIrqEnable, reg::kIrqFrameDone);

  program(dut, variants[0]);
  apply(dut);
  wait_commit(dut);
  std::map<unsigned, unsigned> variant_of = {{1, 0}};
  unsigned generation = 1;

  for (int delay = 0; delay <= 12; delay += 2) {
    // APPLY while waiting, presented at a planned cycle, and sync_in rising
    // a few ADC cycles after it
    const unsigned next = (generation) % model::kProfiles;
    dut.host.write(reg::slot(0, 0), variants[next].read_register(reg::slot(0, 0)));
    const int64_t apply_core = sim.core_cycle() + 64;
    const int64_t sync = sim.adc_cycle_at(sim.core_edge(apply_core)) + delay;
    sync_cycles.push_back(sync);
    const size_t frames = frame_starts(dut).size();
    harness::AxilHandle commit = post_apply(dut, true, apply_core, true);
    dut.host.wait(commit);
    variant_of[++generation & 0xff] = next;
    ctx.note(format("APPLY of generation %u accepted in ADC cycle %lld, sync_in rises in %lld", generation,
                    (long long)sim.adc_cycle_at(sim.core_edge(commit->data_cycle)), (long long)sync));
    wait_frame_starts(dut, frames + 1, delay + 64);
    const int64_t start = frame_starts(dut).back();
    ctx.check(start == sync + 2, format("slave frame started %lld cycles after sync_in rose, 2 expected",
                                        (long long)(start - sync)));

    // Another APPLY during that frame
    wait_adc_cycle(sim, start + length / 3);
    const unsigned later = (generation) % model::kProfiles;
    dut.host.write(reg::slot(0, 0), variants[later].read_register(reg::slot(0, 0)));
    apply(dut);
    variant_of[++generation & 0xff] = later;

    // One more frame to adopt it
    wait_adc_cycle(sim, start + length + 16);
    sync_cycles.push_back(sim.adc_cycle() + 2);
    wait_frame_starts(dut, frames + 2, 64);
    wait_adc_cycle(sim, frame_starts(dut).back() + length + 16);
    dut.host.poll(reg::kCtrl, reg::kApply, 0, 200000, "the commits to complete");
  }
  sim.run_core_cycles(20000);
  check_generations(ctx, dut, tracker, variants, variant_of, frame_starts(dut).back() + length, nullptr);
}

}  // namespace ctg::tests
