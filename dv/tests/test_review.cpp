#include <algorithm>
#include <cmath>
#include <unordered_map>

#include "backend_check.h"
#include "backlog.h"

namespace ctg::tests {

#if defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

// SETUP

// Reduced front end: one profile in every slot, no dither, the whole
// spectrum kept
model::Config review_front(std::mt19937_64& random, unsigned slots, unsigned log2_chirps, unsigned bin_count) {
  return backend_front(random, slots, log2_chirps, 7, bin_count);
}

int64_t doppler_estimate(const model::Config& config) {
  return int64_t(config.bin_count) * config.num_slots * 16 * config.chirps_per_slot() / 2;
}

int64_t frame_core_cycles(const model::Config& config) {
  return int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
}

int64_t budget(const model::Config& config) {
  return 8 * int64_t(config.frame_period) + 4 * doppler_estimate(config) + 400000;
}

double row_range(const model::Config& config, const scene::Scene& scene, double bin) {
  const double rate = 50.0e6 / config.decimation();
  const double beat = bin * rate / config.fft_size();
  return beat * scene::kLightSpeed / (2.0 * scene.slope_hz_per_s);
}

// Still targets without noise, so every frame has the same map
scene::Scene still_scene(std::mt19937_64& random, const model::Config& config, int targets) {
  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  for (int k = 0; k < targets; ++k) {
    scene::Target target;
    target.range_m = row_range(config, scene, 3.0 + 7.3 * k);
    target.amplitude_dbfs = -14.0 - 3.0 * k;
    target.azimuth_deg = 7.0 * k;
    scene.targets.push_back(target);
  }
  return scene;
}

model::BackendConfig listing_backend(const model::Config& config) {
  model::BackendConfig backend = backend_of(config);
  backend.nci_shift = 4;
  backend.range_scale = 0x200;
  backend.doppler_scale = 0x200;
  return backend;
}

// Noise well above the map's LSB and scales near each arm's mean, so noise
// cells pass often and the list holds many entries
scene::Scene noisy_scene(std::mt19937_64& random, const model::Config& config) {
  scene::Scene scene = still_scene(random, config, 2);
  scene.noise_on = true;
  scene.noise_dbfs = -60.0;
  return scene;
}

model::BackendConfig busy_backend(const model::Config& config) {
  model::BackendConfig backend = backend_of(config);
  backend.doppler_shift = config.log2_chirps > 3 ? config.log2_chirps - 3 : 0;
  backend.nci_shift = 0;
  backend.range_scale = 0x100;
  backend.doppler_scale = uint16_t(0x100 / (2 * backend.doppler_train));
  return backend;
}

void load_backend(Device& device, const model::BackendConfig& backend) {
  program_backend(device, backend);
  write_backend_tables(device, backend);
}

void clear_logs(Device& device) {
  device.memory.storage().clear_counts();
  device.memory.clear_log();
  harness::RdMonitor::instance().clear();
}

// A run split in two, so a test can act while its frames go by: start
// returns after the first frame start, finish after the last frame's end
struct Started {
  model::Config run;
  std::vector<model::FrameSchedule> frames;
  uint8_t generation = 0;
};

Started start_frames(Bench& bench, const model::Config& config, const scene::Scene& scene, unsigned frames,
                     uint32_t first_frame, uint32_t ctrl_extra, const std::function<void(Device&)>& before_apply) {
  Device& dut = bench.dut();
  auto source = std::make_shared<harness::SceneSource>(scene, config);
  dut.adc.set_source(source);
  Started started;
  started.run = config;
  started.run.frame_limit = frames;
  program(dut, started.run);
  if (before_apply) before_apply(dut);
  const size_t before = frame_starts(dut).size();
  harness::AxilHandle commit;
  if (dut.host.read(reg::kStatus) & reg::kConfigured) {
    dut.host.write(reg::kCtrl, reg::kApply | ctrl_extra);
    wait_commit(dut);
    commit = dut.host.post_write(reg::kCtrl, reg::kRun | ctrl_extra);
  } else {
    commit = dut.host.post_write(reg::kCtrl, reg::kRun | reg::kApply | ctrl_extra);
  }
  dut.host.wait(commit);
  wait_frame_starts(dut, before + 1, 1000);
  started.generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  started.frames = master_frames(started.run, frame_starts(dut)[before], first_frame, frames, started.generation,
                                 time_bus(dut));
  return started;
}

Expected finish_frames(Bench& bench, const Started& started) {
  wait_adc_cycle(bench.sim, started.frames.back().last_end + 8);
  model::FrameModel frame_model(model::Build::kFull);
  return model_frames(frame_model, started.run, started.frames, bench.dut());
}

// One frame's back end against the model: write-back, RD map from the
// monitor cursor, list, and memory order
// Waits for DETECTIONS of the frame or of a later one; true when LIST_FRAME
// still names the frame
std::string back_end_state(Device& device) {
  namespace r = reg;
  return format("STATUS 0x%x, BE_STATUS 0x%x, CUBE_STATUS 0x%x, LIST_FRAME %u, FRAME_NUMBER %u, FRAME_STATUS 0x%04x, "
                "ERR_STATUS 0x%03x, IRQ_STATUS 0x%x; memory: %zu reads, %lld read beats, %lld reads and %lld writes "
                "outstanding, %zu write bursts",
                device.host.read(r::kStatus), device.host.read(r::kBeStatus), device.host.read(r::kCubeStatus),
                device.host.read(r::kListFrame), device.host.read(r::kFrameNumber), device.host.read(r::kFrameStatus),
                device.host.read(r::kErrStatus), device.host.read(r::kIrqStatus), device.memory.reads().size(),
                (long long)device.memory.read_beats(), (long long)device.memory.outstanding_reads(),
                (long long)device.memory.outstanding_writes(), device.memory.bursts().size());
}

bool wait_listed(Device& device, uint32_t frame, int64_t max_core_cycles) {
  Sim& sim = device.sim();
  const int64_t limit = sim.core_cycle() + max_core_cycles;
  int64_t next_note = sim.core_cycle() + 2000000;
  for (;;) {
    if (sim.core_cycle() >= next_note) {
      sim.report().note(format("cycle %lld, waiting for frame %u: %s", (long long)sim.core_cycle(), frame,
                               back_end_state(device).c_str()));
      next_note += 2000000;
    }
    if (device.host.read(reg::kIrqStatus) & reg::kIrqDetections) {
      const uint32_t listed = device.host.read(reg::kListFrame);
      if (listed == frame) {
        device.host.write(reg::kIrqStatus, reg::kIrqDetections);
        return true;
      }
      if (int32_t(listed - frame) > 0) return false;
      device.host.write(reg::kIrqStatus, reg::kIrqDetections);
    }
    if (sim.core_cycle() >= limit)
      throw Failure(format("no DETECTIONS for frame %u within %lld core cycles (%s)", frame,
                           (long long)max_core_cycles, back_end_state(device).c_str()));
    sim.run_core_cycles(512);
  }
}

size_t check_frame(TestContext& ctx, Device& dut, const model::BackendConfig& backend, const Expected& front,
                   uint32_t frame, size_t cell, int64_t wait_cycles, bool registers = true, bool bad = false) {
  if (!wait_listed(dut, frame, wait_cycles)) {
    ctx.note(format("a later list was written before frame %u was looked at, so LIST_* are not compared", frame));
    registers = false;
  }
  const BackendFrame expected = backend_frame(backend, front, frame, bad);
  ctx.note(format("model, frame %u: %zu detections, %zu listed, %u overwritten", frame, expected.result.found.size(),
                  expected.result.list.size(), expected.result.overwritten));
  compare_write_back(ctx, dut, expected);
  cell = compare_rd_map(ctx, expected, cell);
  compare_list(ctx, dut, expected, registers);
  check_backend_order(ctx, dut, expected, backend);
  return cell;
}

// Front-end bursts in the memory log against the model's cube writes:
// every byte once and equal, although the write-back has since replaced it
void compare_front_writes(TestContext& ctx, Device& dut, const Expected& expected) {
  std::vector<std::pair<uint64_t, uint8_t>> wanted;
  for (const model::ChirpResult& chirp : expected.chirps)
    for (const model::CubeWrite& write : chirp.writes)
      for (size_t b = 0; b < write.data.size(); ++b) wanted.push_back({write.address + b, write.data[b]});
  std::sort(wanted.begin(), wanted.end());
  std::vector<uint8_t> seen(wanted.size(), 0);
  size_t wrong = 0;
  size_t stray = 0;
  for (const harness::WriteBurst& burst : dut.memory.bursts()) {
    if (burst.id != reg::kClientFrontEnd) continue;
    for (size_t b = 0; b < burst.bytes.size(); ++b) {
      auto it = std::lower_bound(wanted.begin(), wanted.end(), std::make_pair(burst.bytes[b], uint8_t(0)));
      if (it == wanted.end() || it->first != burst.bytes[b]) {
        ++stray;
        continue;
      }
      const size_t index = size_t(it - wanted.begin());
      if (seen[index] < 255) ++seen[index];
      wrong += it->second != burst.data[b];
    }
  }
  const size_t not_once = size_t(std::count_if(seen.begin(), seen.end(), [](uint8_t count) { return count != 1; }));
  ctx.note(format("front-end writes: %zu model bytes, %zu differ, %zu not written once, %zu written elsewhere",
                  wanted.size(), wrong, not_once, stray));
  ctx.check(wrong == 0 && not_once == 0 && stray == 0, "front-end cube writes differ from the model");
}

int64_t core_cycle_of_adc(Sim& sim, int64_t adc_cycle) { return sim.core_cycle_at(sim.adc_edge(adc_cycle)); }

// Errors other than LIST_OVERFLOW where the model's list overflows
void check_errors(TestContext& ctx, Device& dut, bool overflow) {
  const uint32_t wanted = overflow ? 1u << reg::err::kListOverflow : 0u;
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == wanted, format("ERR_STATUS 0x%03x, 0x%03x expected", errors, wanted));
}

// BR6: WRITE STALLS WHILE DOPPLER OVERLAPS ACQUISITION

// Default-size chirps, 16 loops of one slot, two frames at the shortest
// period, so frame 0's DOPPLER runs while frame 1 is acquired
void overlap_stall(TestContext& ctx, bool random_points, unsigned slots, unsigned log2_chirps,
                   double bandwidth = 8.0e9, bool write_first = false) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);

  model::Config config = default_frame_config(random);
  config.num_slots = slots;
  config.log2_chirps = log2_chirps;
  config.range_shift = 9;
  config.frame_period = uint32_t(longest_frame(config) + 64);
  model::BackendConfig backend = backend_of(config);
  dut.memory.set_bandwidth(bandwidth);
  dut.memory.set_write_first(write_first);

  Device* target = &dut;
  std::unique_ptr<ChirpStallPlan> plan;
  if (random_points) {
    plan = std::make_unique<ChirpStallPlan>(dut, config, kChirpStall,
                                            [target](int64_t cycles) { target->memory.stall_writes(cycles); });
  } else {
    dut.mmic.on_cycle([target](int64_t, const model::MmicOutputs& value) {
      if (value.ramp_start) target->memory.stall_writes(kChirpStall);
    });
  }

  clear_logs(dut);
  const FullRun run = full_frames(bench, config, random_scene(random, config, false), 2, 0, 0,
                                  [&](Device& device) { load_backend(device, backend); });
  const int64_t wait_cycles = 4 * doppler_estimate(config) + 1000000;
  sim.set_watchdog(std::max(sim.watchdog(), 3 * budget(config)));
  size_t cell = check_frame(ctx, dut, backend, run.expected, 0, 0, wait_cycles);
  cell = check_frame(ctx, dut, backend, run.expected, 1, cell, wait_cycles);
  compare_front_writes(ctx, dut, run.expected);

  // Frame 0's back end against frame 1's acquisition
  const uint64_t a_begin = backend.cube_mant[0];
  const uint64_t a_end = a_begin + uint64_t(backend.pairs()) * backend.num_slots * backend.chirps() * 64;
  int64_t first_read = INT64_MAX;
  for (const harness::ReadBurstLog& read : dut.memory.reads())
    if (read.address >= a_begin && read.address < a_end) first_read = std::min(first_read, read.address_cycle);
  int64_t last_write_back = -1;
  for (const harness::WriteBurst& burst : dut.memory.bursts())
    if (burst.id == reg::kClientDoppler && burst.address >= a_begin && burst.address < a_end)
      last_write_back = std::max(last_write_back, burst.response_cycle);
  const int64_t frame1_start = core_cycle_of_adc(sim, run.frames[1].start);
  const int64_t frame1_end = core_cycle_of_adc(sim, run.frames[1].last_end);
  ctx.note(format("frame 0 back end from cycle %lld to %lld, frame 1 acquired from %lld to %lld; %lld stalls",
                  (long long)first_read, (long long)last_write_back, (long long)frame1_start, (long long)frame1_end,
                  (long long)dut.memory.stalls()));
  ctx.check(first_read < frame1_end && last_write_back > frame1_start,
            "frame 0's DOPPLER did not overlap frame 1's acquisition");

  const FrameReport report = read_frame_report(dut);
  ctx.check(report.number == 1 && !report.has(reg::kFrameBad | reg::kFrameChirpOverrun | reg::kFrameDropped),
            format("FRAME_NUMBER %u, FRAME_STATUS 0x%04x", report.number, report.status));
  const BackendFrame last = backend_frame(backend, run.expected, 1);
  const BackendFrame first = backend_frame(backend, run.expected, 0);
  check_errors(ctx, dut, first.result.list_overflow() || last.result.list_overflow());
  check_bursts(ctx, dut);
  if (plan)
    ctx.note(format("%lld planned stalls, %lld pairs joined, longest joined stall %.1f us", (long long)plan->planned(),
                    (long long)plan->joined_pairs(), double(plan->longest_ticks()) / double(Sim::kTickHz) * 1.0e6));
}

}  // namespace

// 20 us stall at every ramp start while frame 0's DOPPLER overlaps frame 1
CTG_TEST(review_br6_stall_each_chirp_overlap) { overlap_stall(ctx, false, 1, 4); }

// The same with the stall at a random point of each chirp period
CTG_TEST(review_br6_stall_random_overlap) { overlap_stall(ctx, true, 1, 4); }

// Middle sizes, where frame 0's back end outlasts frame 1's acquisition
CTG_TEST(review_br6_stall_each_chirp_overlap_s2_nc32) { overlap_stall(ctx, false, 2, 5); }
CTG_TEST(review_br6_stall_each_chirp_overlap_s4_nc32) { overlap_stall(ctx, false, 4, 5); }

// The S = 2 case with the memory at 16 GB/s, to tell a bandwidth limit from
// an ordering fault
CTG_TEST(review_br6_stall_each_chirp_overlap_s2_nc32_16gbs) { overlap_stall(ctx, false, 2, 5, 16.0e9); }

// The S = 2 case at 8 GB/s with write beats served before read beats
CTG_TEST(review_br6_stall_each_chirp_overlap_s2_nc32_write_first) { overlap_stall(ctx, false, 2, 5, 8.0e9, true); }

// Both over the default frame
CTG_TEST(review_br6_stall_each_chirp_overlap_default) { overlap_stall(ctx, false, 12, 6); }
CTG_TEST(review_br6_stall_random_overlap_default) { overlap_stall(ctx, true, 12, 6); }

// Front end alone, default chirps, interference mitigation on with an
// interfering chirp, one 300 us stall of the write channels from frame 0's
// second ramp: chirps lose beats or find no buffer half, both frames must
// end and free their buffers, and every chirp's cube must be what the model
// gives for some way it crossed, with the running averages that the chirps
// before it left
CTG_TEST(review_overflow_frame_ends) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = default_frame_config(random);
  config.num_slots = 1;
  config.log2_chirps = 4;
  config.range_shift = 9;
  backlog_mitigation(config);
  config.frame_period = uint32_t(longest_frame(config) + 64);
  Device* target = &dut;
  int ramps = 0;
  dut.mmic.on_cycle([target, &ramps](int64_t, const model::MmicOutputs& value) {
    if (value.ramp_start && ++ramps == 2) target->memory.stall_writes(300 * kMicrosecond);
  });

  scene::Scene scene = random_scene(random, config, true);
  spread_interferer(scene, 3, 3, 32);
  const Started started = start_frames(bench, config, scene, 2, 0, 0, {});
  BacklogWatch watch(dut);
  watch.run([&] { return watch.ended(1, started.generation); }, 4 * frame_core_cycles(config) + 400000);
  watch.run_for(20000);
  const uint32_t status = dut.host.read(reg::kStatus);
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(!(status & reg::kFrameActive) && cubes == 0,
            format("STATUS 0x%x, CUBE_STATUS 0x%x after both frames", status, cubes));

  std::vector<SeenFrame> seen = seen_frames(started.run, started.frames);
  attach_ends(ctx, watch, seen);
  for (const SeenFrame& frame : seen)
    ctx.check(frame.end_seen,
              format("frame %u was not seen to end (%s)", frame.schedule.frame, back_end_state(dut).c_str()));
  place_skips(ctx, dut, watch, seen);
  collect_writes(ctx, dut, seen, bench.sim.core_cycle());
  const BacklogResult result = check_backlog(ctx, dut, seen, model::Build::kFull);
  if (result.explained) {
    check_backlog_counts(ctx, dut, result);
    ctx.check(result.total().overrun_chirps > 0, "no chirp overran under a 300 us stall");
  }
  check_bursts(ctx, dut);
}

// DESCRIPTOR FIFO FULL

namespace {

enum class BacklogReset { kNone, kAdc, kCore };

// Frames of a schedule that took a number before an ADC cycle, with the
// chirps whose ramp came before it
std::vector<SeenFrame> frames_before(const model::Config& config, const std::vector<model::FrameSchedule>& frames,
                                     int64_t adc_cycle) {
  std::vector<SeenFrame> seen;
  for (SeenFrame& frame : seen_frames(config, frames)) {
    if (frame.schedule.first_ramp >= adc_cycle) break;
    frame.issued = 0;
    while (frame.issued < frame.chirps.size() && frame.schedule.chirps[frame.issued].ramp < adc_cycle) ++frame.issued;
    seen.push_back(std::move(frame));
  }
  return seen;
}

// Short chirps (N = 128, 16 loops of one slot, 3.4 us apart, frames 56 us
// apart), interference mitigation on with an interfering chirp, and one
// 300 us write stall from frame 0's second ramp, so the crossing FIFOs fill
// and chirps and frames are skipped. Optionally one domain's reset alone
// 150 us into the stall, with an access in the first cycle after it.
void descriptor_backlog(TestContext& ctx, BacklogReset reset) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::Config config = review_front(random, 1, 4, 128);
  backlog_mitigation(config);
  config.frame_period = uint32_t(frame_length(config, 0) + 64);
  const unsigned frames = 10;
  const int64_t stall = 300 * kMicrosecond;
  const int64_t period = frame_core_cycles(config);

  Device* target = &dut;
  int ramps = 0;
  int64_t stall_start = -1;
  dut.mmic.on_cycle([target, &ramps, &stall_start, stall](int64_t, const model::MmicOutputs& value) {
    if (!value.ramp_start || ++ramps != 2) return;
    target->memory.stall_writes(stall);
    stall_start = target->sim().core_cycle();
  });
  clear_logs(dut);

  scene::Scene scene = random_scene(random, config, true);
  spread_interferer(scene, 2, 5, 400);
  const Started started = start_frames(bench, config, scene, frames, 0, 0, {});
  BacklogWatch watch(dut);
  std::vector<SeenFrame> seen;
  size_t counted_from = 0;         // first frame of the walk that the error counts still hold
  std::vector<size_t> exact;       // frames that must run as without the stall
  int64_t first_after_reset = -1;  // SKIPPED_CHIRPS in the first cycle after an ADC reset
  size_t reset_frames = 0;         // frames of the walk before that reset

  if (reset == BacklogReset::kNone) {
    watch.run([&] { return watch.ended(frames - 1, started.generation); }, int64_t(frames + 4) * period + stall);
    watch.run_for(20000);
    seen = seen_frames(started.run, started.frames);
  } else {
    // Into the backlog
    watch.run([&] { return stall_start >= 0 && sim.core_cycle() >= stall_start + 150 * kMicrosecond; },
              4 * period + stall);
    ctx.check(stall_start >= 0, "the stall did not start");
    sim.run_ticks(1 + int64_t(random() % (Sim::kAdcPeriod - 1)));
    const int64_t assert_adc = sim.adc_cycle();
    const int64_t assert_core = sim.core_cycle();
    const uint32_t skipped_before = watch.polls().empty() ? 0 : watch.polls().back().skipped;

    if (reset == BacklogReset::kAdc) {
      // APPLY written while the ADC domain is in reset is taken as it leaves
      // it, so the first thing the ADC side does is start a run of three
      // frames under the stall
      dut.set_adc_reset(true);
      ctx.check(harness::inactive(dut.mmic.read_now()), "MMIC outputs not inactive at the ADC reset assertion");
      model::Config second = started.run;
      second.frame_limit = 3;
      dut.host.write(reg::kFrameLimit, second.frame_limit);
      dut.host.write(reg::kCtrl, reg::kRun | reg::kApply);
      const size_t starts = frame_starts(dut).size();
      sim.run_ticks(40 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
      dut.set_adc_reset(false);
      const int64_t release_core = sim.core_cycle_at(sim.now());
      const int64_t release_adc = sim.adc_cycle();

      // A read in the first core cycle after the release sees the counts as
      // they stood
      harness::AxilHandle first = dut.host.post_read(reg::kSkippedChirps, release_core + 1, true);
      dut.host.wait(first);
      ctx.note(
          format("ADC reset from ADC cycle %lld to %lld (core %lld to %lld), %lld core cycles into the stall; "
                 "SKIPPED_CHIRPS %u read in core cycle %lld, %u before the reset",
                 (long long)assert_adc, (long long)release_adc, (long long)assert_core, (long long)release_core,
                 (long long)(assert_core - stall_start), first->data, (long long)first->address_cycle, skipped_before));
      ctx.check(first->response == reg::kOkay && first->address_cycle <= release_core + 3,
                format("read after the ADC reset: response %u in cycle %lld", first->response,
                       (long long)first->address_cycle));

      // The run the APPLY started, then the last frames of the stall drained
      watch.run([&] { return frame_starts(dut).size() > starts; }, 4000);
      ctx.check(frame_starts(dut).size() > starts, "no frame started after the ADC reset with APPLY pending");
      if (frame_starts(dut).size() <= starts) return;
      const int64_t second_start = frame_starts(dut)[starts];
      const uint8_t second_generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
      ctx.note(format("first frame after the reset starts %lld ADC cycles after the release, generation %u",
                      (long long)(second_start - release_adc), second_generation));
      const auto second_frames = master_frames(second, second_start, 0, 3, second_generation, time_bus(dut));
      watch.run([&] { return watch.ended(2, second_generation); }, 6 * period + stall);
      watch.run([&] { return sim.core_cycle() >= stall_start + stall + 2 * period; }, stall + 4 * period);

      // Then APPLY and two frames that run exactly
      model::Config third = started.run;
      third.frame_limit = 2;
      dut.host.write(reg::kFrameLimit, third.frame_limit);
      const size_t third_starts = frame_starts(dut).size();
      dut.host.write(reg::kCtrl, reg::kRun | reg::kApply);
      watch.run([&] { return frame_starts(dut).size() > third_starts; }, 4 * period);
      ctx.check(frame_starts(dut).size() > third_starts, "no frame started after the last APPLY");
      if (frame_starts(dut).size() <= third_starts) return;
      const uint8_t third_generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);

      // Frame numbers count on from the reset
      const auto third_frames = master_frames(third, frame_starts(dut)[third_starts], uint32_t(second_frames.size()), 2,
                                              third_generation, time_bus(dut));
      watch.run([&] { return watch.ended(third_frames.back().frame, third_generation); }, 4 * period + 400000);
      watch.run_for(20000);
      wait_adc_cycle(sim, third_frames.back().last_end + 8);
      check_schedule(ctx, dut, second_frames, second_frames.front().start - 1, second_frames.back().last_end + 8,
                     "MMIC event schedule after the ADC reset");
      check_schedule(ctx, dut, third_frames, third_frames.front().start - 1, third_frames.back().last_end + 8,
                     "MMIC event schedule of the last run");

      seen = frames_before(started.run, started.frames, assert_adc);
      if (!seen.empty()) seen.back().adc_reset_after = true;
      const size_t before = seen.size();
      for (SeenFrame& frame : seen_frames(second, second_frames)) seen.push_back(std::move(frame));
      for (SeenFrame& frame : seen_frames(third, third_frames)) seen.push_back(std::move(frame));
      for (size_t f = before + 3; f < seen.size(); ++f) exact.push_back(f);

      first_after_reset = first->data;
      reset_frames = before;
    } else {
      // Core reset: ports idle, then the register file at its reset values
      dut.set_core_reset(true);
      sim.run_ticks(8 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
      dut.set_core_reset(false);
      const int64_t release_core = sim.core_cycle_at(sim.now());
      harness::AxilHandle first = dut.host.post_read(reg::kSkippedChirps, release_core + 1, true);
      dut.host.wait(first);
      ctx.note(
          format("core reset from core cycle %lld to %lld, %lld core cycles into the stall; SKIPPED_CHIRPS %u "
                 "read in cycle %lld, %u before the reset",
                 (long long)assert_core, (long long)release_core, (long long)(assert_core - stall_start), first->data,
                 (long long)first->address_cycle, skipped_before));
      ctx.check(first->response == reg::kOkay && first->address_cycle == release_core + 3 && first->data == 0,
                format("first read after the core reset: response %u, SKIPPED_CHIRPS %u, taken in cycle %lld after "
                       "the pin rose (3 expected)",
                       first->response, first->data, (long long)(first->address_cycle - release_core)));
      const uint32_t frame_chirps = dut.host.read(reg::kFrameChirps);
      const uint32_t frame_status = dut.host.read(reg::kFrameStatus);
      ctx.check(frame_chirps == 0 && frame_status == 0,
                format("FRAME_CHIRPS 0x%08x, FRAME_STATUS 0x%04x after the core reset", frame_chirps, frame_status));
      for (unsigned e = 0; e < reg::kErrors; ++e)
        ctx.check(read_err_count(dut, e) == 0, format("ERR_COUNT[%u] not 0 after the core reset", e));

      // Nothing of the frames before the reset reaches the memory afterwards
      watch.run([&] { return sim.core_cycle() >= stall_start + stall + 2 * period; }, stall + 4 * period);
      size_t late = 0;
      for (const harness::WriteBurst& burst : dut.memory.bursts()) late += burst.address_cycle >= assert_core ? 1 : 0;
      ctx.check(late == 0, format("%zu write bursts after the core reset, before any APPLY", late));
      ctx.check(dut.host.read(reg::kSkippedChirps) == 0, "chirps skipped after the core reset");

      // APPLY and two frames that run exactly, frame numbers going on
      model::Config third = started.run;
      third.frame_limit = 2;
      program(dut, third);
      const uint32_t next_frame = numbered_frames(dut);
      const size_t third_starts = frame_starts(dut).size();
      dut.host.write(reg::kCtrl, reg::kRun | reg::kApply);
      watch.run([&] { return frame_starts(dut).size() > third_starts; }, 4 * period);
      ctx.check(frame_starts(dut).size() > third_starts, "no frame started after APPLY");
      if (frame_starts(dut).size() <= third_starts) return;
      const uint8_t third_generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
      ctx.check(third_generation == 1, format("first APPLY after the core reset made generation %u", third_generation));
      const auto third_frames =
          master_frames(third, frame_starts(dut)[third_starts], next_frame, 2, third_generation, time_bus(dut));
      watch.run([&] { return watch.ended(next_frame + 1, third_generation); }, 4 * period + 400000);
      watch.run_for(20000);
      wait_adc_cycle(sim, third_frames.back().last_end + 8);
      check_schedule(ctx, dut, third_frames, third_frames.front().start - 1, third_frames.back().last_end + 8,
                     "MMIC event schedule after the core reset");

      seen = frames_before(started.run, started.frames, assert_adc);
      for (SeenFrame& frame : seen) {
        frame.window_end = assert_core;
        frame.reports_to = assert_core;
      }
      if (!seen.empty()) seen.back().core_reset_after = true;
      counted_from = seen.size();
      for (SeenFrame& frame : seen_frames(third, third_frames)) {
        frame.reports_from = release_core;
        seen.push_back(std::move(frame));
      }
      for (size_t f = counted_from; f < seen.size(); ++f) exact.push_back(f);
    }
  }

  // How every frame ended and what crossed
  const uint32_t status = dut.host.read(reg::kStatus);
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(!(status & reg::kFrameActive) && cubes == 0,
            format("STATUS 0x%x, CUBE_STATUS 0x%x after the last frame", status, cubes));
  attach_ends(ctx, watch, seen);
  for (size_t f = 0; f < seen.size(); ++f) {
    const bool forgotten = reset == BacklogReset::kCore && f < counted_from && !seen[f].end_seen;
    if (forgotten) continue;
    ctx.check(seen[f].end_seen, format("frame %u (generation %u) was not seen to end", seen[f].schedule.frame,
                                       seen[f].schedule.generation));
  }
  place_skips(ctx, dut, watch, seen);
  collect_writes(ctx, dut, seen, sim.core_cycle());

  // The counts as they stood at the ADC reset
  if (first_after_reset >= 0) {
    unsigned skipped = 0;
    for (size_t f = 0; f < reset_frames; ++f)
      for (const SeenChirp& chirp : seen[f].chirps) skipped += chirp.skipped ? 1 : 0;
    ctx.check(first_after_reset == int64_t(skipped),
              format("SKIPPED_CHIRPS %lld in the first cycle after the ADC reset, %u chirps skipped before it",
                     (long long)first_after_reset, skipped));
  }

  const BacklogResult result = check_backlog(ctx, dut, seen, model::Build::kFull);
  if (!result.explained) return;
  check_backlog_counts(ctx, dut, result, counted_from);
  ctx.check(err_status(dut, reg::err::kChirpOverrun) || reset == BacklogReset::kCore,
            "no CHIRP_OVERRUN under the stall");
  ctx.check(result.total().skipped_chirps > 0, "no chirp skipped under the stall");

  // An aborted frame never delivered its last chirp
  for (size_t f = 0; f < seen.size(); ++f)
    if (seen[f].end == FrameEnd::kAborted)
      ctx.check(!seen[f].chirps.back().delivered,
                format("frame %u ended aborted after delivering its last chirp", seen[f].schedule.frame));

  // Frames a period after the stall, and the runs after a reset, as without it
  const int64_t settled = stall_start + stall + period;
  for (size_t f = 0; f < seen.size(); ++f) {
    const bool late = reset == BacklogReset::kNone && core_cycle_of_adc(sim, seen[f].schedule.start) >= settled;
    const bool listed = std::find(exact.begin(), exact.end(), f) != exact.end();
    if (!late && !listed) continue;
    const model::FrameResult& frame = result.frames[f];
    const BacklogTally& tally = result.tallies[f];
    ctx.check(seen[f].end == FrameEnd::kDone && !frame.chirp_overrun && tally.skipped_chirps == 0,
              format("frame %u (generation %u) after the stall: FRAME_STATUS 0x%04x, %u chirps skipped",
                     seen[f].schedule.frame, seen[f].schedule.generation, seen[f].report.status, tally.skipped_chirps));
  }
  check_bursts(ctx, dut);
}

}  // namespace

// The backlog alone: every frame ends as the crossing rules say, and every
// chirp that crossed equals the model
CTG_TEST(review_descriptor_fifo_full) { descriptor_backlog(ctx, BacklogReset::kNone); }

// The same with an ADC-domain reset in the middle of the backlog, APPLY
// pending across it, and a run that ends exactly
CTG_TEST(review_descriptor_fifo_full_adc_reset) { descriptor_backlog(ctx, BacklogReset::kAdc); }

// The same with a core reset in the middle of the backlog and a read in
// the first core cycle after it
CTG_TEST(review_descriptor_fifo_full_core_reset) { descriptor_backlog(ctx, BacklogReset::kCore); }

// BR1 AND BR2: BURSTS HELD IN THE CUBE PORT QUEUE

// AW held low for 20,000 cycles once the second-to-last write-back burst is
// taken, so the last one waits in the queue: DOPPLER must not end, and no
// list write may leave, before its response
CTG_TEST(review_br1_last_write_back_queued) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 4, 4, 64);
  const model::BackendConfig backend = listing_backend(config);
  const scene::Scene scene = still_scene(random, config, 4);

  const size_t total = size_t(config.bin_count) * config.num_slots * config.chirps_per_slot();
  const int64_t hold = 20000;
  size_t taken = 0;
  int64_t stall_cycle = -1;
  dut.memory.on_write_address([&](unsigned id, uint64_t, int64_t cycle) {
    if (id != reg::kClientDoppler) return;
    if (++taken == total - 1) {
      dut.memory.stall_addresses(hold);
      stall_cycle = cycle;
    }
  });
  clear_logs(dut);
  const FullRun run = full_frames(bench, config, scene, 1, 0, 0, [&](Device& device) { load_backend(device, backend); });
  const BackendFrame expected = backend_frame(backend, run.expected, 0);
  ctx.check(expected.write_back.size() == total,
            format("model: %zu write-back bursts, %zu expected", expected.write_back.size(), total));

  sim.run_until([&] { return stall_cycle >= 0; }, budget(config), "the second-to-last write-back address");
  sim.run_core_cycles(hold / 2);
  const uint32_t phase = dut.host.read(reg::kBeStatus) & reg::kBePhaseMask;
  ctx.check(phase == reg::kBePhaseDoppler,
            format("BE_STATUS.PHASE %u halfway through the stall with the last write-back queued; 1 expected", phase));
  check_frame(ctx, dut, backend, run.expected, 0, 0, budget(config));
  const uint32_t doppler = dut.host.read(reg::kDopplerCycles);
  ctx.note(format("AW held from cycle %lld for %lld cycles, DOPPLER_CYCLES %u", (long long)stall_cycle,
                  (long long)hold, doppler));
}

// AW held for 3,000 cycles after every list address, so record bursts and
// the header wait in the queue, and the last record answered with SLVERR:
// the header waits for that response and carries BAD
CTG_TEST(review_br2_list_queued_last_record_slverr) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 2, 4, 64);
  const model::BackendConfig backend = busy_backend(config);
  const scene::Scene scene = noisy_scene(random, config);

  size_t list_addresses = 0;
  dut.memory.on_write_address([&](unsigned id, uint64_t, int64_t) {
    if (id != reg::kClientList) return;
    ++list_addresses;
    dut.memory.stall_addresses(3000);
  });
  clear_logs(dut);
  const FullRun run = full_frames(bench, config, scene, 1, 0, 0, [&](Device& device) { load_backend(device, backend); });
  const BackendFrame clean = backend_frame(backend, run.expected, 0);
  const size_t count = clean.result.list.size();
  if (count < 17) throw Failure(format("the scene gives %zu detections, at least 17 needed for three bursts", count));
  const uint64_t last_record = backend.list_base[0] + 32 + 32 * (count - 1);
  dut.memory.inject_error(last_record, last_record + 31, reg::kSlverr);
  dut.host.write(reg::kErrStatus, 0x1ff);

  check_frame(ctx, dut, backend, run.expected, 0, 0, budget(config), true, true);
  const harness::DetectionList list = harness::read_list(dut.memory.storage(), backend.list_base[0], unsigned(count));
  ctx.check((list.header.status & harness::ListHeader::kBad) != 0, "header without BAD: " + list.header.describe());
  ctx.check(dut.memory.error_responses() == 1,
            format("%lld SLVERR responses given, one expected", (long long)dut.memory.error_responses()));
  const uint32_t info = dut.host.read(reg::kAxiErrInfo);
  ctx.check(info == ((reg::kSlverr << 2) | reg::kClientList),
            format("AXI_ERR_INFO 0x%x, list client SLVERR expected", info));
  ctx.note(format("%zu list addresses, each followed by 3,000 cycles of AW low", list_addresses));
}

// BR3: SOFTWARE RELEASE DURING THE BACK END

// CUBE_HOLD set, frame 0 (A) in a DOPPLER phase made long by slow reads.
// CUBE_RELEASE of A, then CUBE_HOLD cleared: A stays held until the back
// end ends, so frames 2 and 4 (A) and 3 (B, frame 1 queued) are dropped
// and no front-end byte lands in A or B twice
CTG_TEST(review_br3_release_during_doppler) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 2, 4, 32);
  const model::BackendConfig backend = listing_backend(config);
  const scene::Scene scene = still_scene(random, config, 3);

  // Reads answered after 2.5 frame periods, so the phase spans frames 1 to 4
  dut.memory.set_read_latency(5 * frame_core_cycles(config) / 2);
  clear_logs(dut);
  const Started started = start_frames(bench, config, scene, 5, 0, reg::kCubeHold,
                                       [&](Device& device) { load_backend(device, backend); });
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseDoppler, budget(config), "frame 0's DOPPLER", 8);

  dut.host.write(reg::kCubeRelease, 1);
  const uint32_t after_release = dut.host.read(reg::kCubeStatus);
  dut.host.write(reg::kCtrl, reg::kRun);
  const uint32_t after_clear = dut.host.read(reg::kCubeStatus);
  ctx.check((after_release & 1) && (after_clear & 1),
            format("CUBE_STATUS 0x%x after CUBE_RELEASE of A and 0x%x after CUBE_HOLD was cleared, A held expected",
                   after_release, after_clear));

  wait_frame_starts(dut, 5, 6 * config.frame_period);
  wait_first_ramp(dut, frame_starts(dut)[4]);
  const uint32_t status = dut.host.read(reg::kBeStatus);
  if ((status & reg::kBePhaseMask) != reg::kBePhaseDoppler || (status & reg::kBeBufferB))
    throw Failure(format("BE_STATUS 0x%x at frame 4's first ramp: the read delay did not keep frame 0 in DOPPLER",
                         status));
  dut.memory.set_read_latency(58);

  const Expected front = finish_frames(bench, started);
  size_t cell = check_frame(ctx, dut, backend, front, 0, 0, budget(config));
  cell = check_frame(ctx, dut, backend, front, 1, cell, budget(config));
  const uint32_t dropped = read_err_count(dut, reg::err::kFrameDropped);
  ctx.check(dropped == 3, format("ERR_COUNT[FRAME_DROPPED] %u, frames 2, 3 and 4 expected (3)", dropped));
  const FrameReport report = read_frame_report(dut);
  ctx.note(format("last frame report: number %u, FRAME_STATUS 0x%04x", report.number, report.status));
  wait_backend_idle(dut, 100000);
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x after both back ends with CUBE_HOLD clear", cubes));
}

// CUBE_HOLD kept set and CUBE_RELEASE of A written in frame 0's DOPPLER:
// the release meets no software hold, so after both back ends A and B are
// both held until a second CUBE_RELEASE
CTG_TEST(review_br3_early_release_kept_hold) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 2, 4, 64);
  const model::BackendConfig backend = listing_backend(config);
  const scene::Scene scene = still_scene(random, config, 4);

  clear_logs(dut);
  const Started started = start_frames(bench, config, scene, 2, 0, reg::kCubeHold,
                                       [&](Device& device) { load_backend(device, backend); });
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseDoppler, budget(config), "frame 0's DOPPLER", 8);
  dut.host.write(reg::kCubeRelease, 1);
  const uint32_t during = dut.host.read(reg::kCubeStatus);
  ctx.check(during & 1, format("CUBE_STATUS 0x%x after CUBE_RELEASE of A in its DOPPLER, A held expected", during));

  const Expected front = finish_frames(bench, started);
  size_t cell = check_frame(ctx, dut, backend, front, 0, 0, budget(config));
  check_frame(ctx, dut, backend, front, 1, cell, budget(config));
  wait_backend_idle(dut, 100000);
  const uint32_t held = dut.host.read(reg::kCubeStatus);
  ctx.check((held & 3) == 3, format("CUBE_STATUS 0x%x after both back ends with CUBE_HOLD set, 0x3 expected", held));
  dut.host.write(reg::kCubeRelease, 3);
  const uint32_t released = dut.host.read(reg::kCubeStatus);
  ctx.check(released == 0, format("CUBE_STATUS 0x%x after CUBE_RELEASE of both", released));
}

// BR4: A WRITE ERROR AND A READ ERROR IN ONE CYCLE

// Frame 1's first front-end burst answered with SLVERR in the cycle a
// Doppler read beat of frame 0 returns SLVERR: both counted, both frames BAD,
// and AXI_ERR_INFO names the write
CTG_TEST(review_br4_write_and_read_error_same_cycle) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 2, 4, 64);
  const model::BackendConfig backend = listing_backend(config);
  const scene::Scene scene = still_scene(random, config, 4);

  const uint64_t a_begin = backend.cube_mant[0];
  const uint64_t a_end = a_begin + uint64_t(backend.pairs()) * backend.num_slots * backend.chirps() * 64;
  const uint64_t b_record = model::CubeWriter::record_address(config, 1, backend.pairs() - 1, 0, 0);
  dut.memory.inject_error(b_record, b_record + 63, reg::kSlverr);
  dut.memory.inject_read_error(a_begin, a_end - 1, reg::kSlverr);
  dut.memory.meet_error_responses();

  clear_logs(dut);
  const FullRun run = full_frames(bench, config, scene, 2, 0, 0, [&](Device& device) { load_backend(device, backend); });
  const uint32_t count0 = wait_list(dut, 0, budget(config));
  const uint32_t count1 = wait_list(dut, 1, budget(config));
  ctx.check(dut.memory.met_cycle() >= 0, "the harness did not place the two errors in one cycle");
  int64_t write_error_cycle = -1;
  for (const harness::WriteBurst& burst : dut.memory.bursts())
    if (burst.response != 0) write_error_cycle = burst.response_cycle;
  ctx.note(format("write and read SLVERR presented in cycle %lld, write response taken in cycle %lld",
                  (long long)dut.memory.met_cycle(), (long long)write_error_cycle));
  ctx.check(write_error_cycle == dut.memory.met_cycle(),
            "the SLVERR write response was not taken in the cycle it met the read beat");

  const uint32_t errors = read_err_count(dut, reg::err::kAxiError);
  ctx.check(errors == 2, format("ERR_COUNT[AXI_ERROR] %u, 2 expected", errors));
  const uint32_t info = dut.host.read(reg::kAxiErrInfo);
  ctx.check(info == ((reg::kSlverr << 2) | reg::kClientFrontEnd),
            format("AXI_ERR_INFO 0x%x, the front-end write SLVERR expected (0x%x)", info,
                   (reg::kSlverr << 2) | reg::kClientFrontEnd));
  const FrameReport report = read_frame_report(dut);
  ctx.check(report.number == 1 && report.has(reg::kFrameBad),
            format("FRAME_NUMBER %u, FRAME_STATUS 0x%04x; frame 1 BAD expected", report.number, report.status));
  const harness::DetectionList first = harness::read_list(dut.memory.storage(), backend.list_base[0], count0);
  const harness::DetectionList second = harness::read_list(dut.memory.storage(), backend.list_base[1], count1);
  ctx.check((first.header.status & harness::ListHeader::kBad) != 0,
            "frame 0 (Doppler read SLVERR) header without BAD: " + first.header.describe());
  ctx.check((second.header.status & harness::ListHeader::kBad) != 0,
            "frame 1 (front-end SLVERR) header without BAD: " + second.header.describe());

  // Frame 1's data are whole, so its back end is compared in full
  const BackendFrame expected = backend_frame(backend, run.expected, 1, true);
  compare_write_back(ctx, dut, expected);
  compare_list(ctx, dut, expected, true);
}

// BR7: BACKEND_PAUSE

namespace {

// Table contents unlike the defaults, so a frame run with the wrong table
// shows in its map
void odd_tables(model::BackendConfig& backend, std::mt19937_64& random) {
  for (auto& entry : backend.doppler_window) entry = uint16_t(8192 + random() % 24576);
  for (unsigned j = 0; j < 32; ++j)
    backend.cfar_weight[j] = (j % 16) < backend.range_train ? uint16_t(2048 + random() % 6144) : 0;
}

}  // namespace

// Pause set in frame 0's DOPPLER, PHASE 0 awaited with frame 1 queued,
// tables 2 and 3 reloaded and Nc doubled by APPLY (new buffer and list
// bases), then the pause cleared: frame 1 runs with its own settings and
// the new tables, frames 2 and 3 with the new settings
CTG_TEST(review_br7_pause_new_tables_and_size) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  const model::Config first = review_front(random, 2, 4, 64);
  model::BackendConfig old_backend = listing_backend(first);
  old_backend.window_en = true;
  doppler_hann(old_backend);
  const scene::Scene scene = still_scene(random, first, 4);

  clear_logs(dut);
  const Started run_one = start_frames(bench, first, scene, 2, 0, 0,
                                       [&](Device& device) { load_backend(device, old_backend); });
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseDoppler, budget(first), "frame 0's DOPPLER", 8);
  dut.host.write(reg::kCtrl, reg::kRun | reg::kBackendPause);
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask | reg::kBeQueuedB, reg::kBeQueuedB, budget(first),
                "PHASE 0 with frame 1 queued", 64);
  sim.run_core_cycles(20000);
  const uint32_t paused = dut.host.read(reg::kBeStatus);
  ctx.check((paused & reg::kBePhaseMask) == 0 && (paused & reg::kBeQueuedB),
            format("BE_STATUS 0x%x 20,000 cycles into the pause, PHASE 0 with B queued expected", paused));
  const Expected front_one = finish_frames(bench, run_one);
  size_t cell = check_frame(ctx, dut, old_backend, front_one, 0, 0, budget(first));

  // New tables, then Nc = 32 with new bases by APPLY, the pause kept
  model::Config second = first;
  second.log2_chirps = 5;
  second.frame_period = uint32_t(longest_frame(second) + 64);
  second.cube_mant[0] += 0x0040000000ull;
  second.cube_exp[0] += 0x0040000000ull;
  second.cube_mant[1] += 0x0040000000ull;
  second.cube_exp[1] += 0x0040000000ull;
  model::BackendConfig new_backend = listing_backend(second);
  new_backend.window_en = true;
  new_backend.list_base[0] += 0x0000400000ull;
  new_backend.list_base[1] += 0x0000400000ull;
  odd_tables(new_backend, random);
  model::BackendConfig queued_backend = old_backend;
  queued_backend.doppler_window = new_backend.doppler_window;
  queued_backend.cfar_weight = new_backend.cfar_weight;

  const Started run_two = start_frames(bench, second, scene, 2, 2, reg::kBackendPause,
                                       [&](Device& device) { load_backend(device, new_backend); });
  dut.host.write(reg::kCtrl, reg::kRun);
  const Expected front_two = finish_frames(bench, run_two);
  const BackendFrame with_old = backend_frame(old_backend, front_one, 1);
  const BackendFrame with_new = backend_frame(queued_backend, front_one, 1);
  ctx.check(with_old.result.map != with_new.result.map, "model: frame 1's map does not depend on the tables");
  cell = check_frame(ctx, dut, queued_backend, front_one, 1, cell, budget(second));
  cell = check_frame(ctx, dut, new_backend, front_two, 2, cell, budget(second));
  cell = check_frame(ctx, dut, new_backend, front_two, 3, cell, budget(second));
  const uint32_t dropped = read_err_count(dut, reg::err::kFrameDropped);
  ctx.check(dropped == 0, format("ERR_COUNT[FRAME_DROPPED] %u with the pause cleared in time", dropped));
}

// Pause set from the start over four frames: frames 0 (A) and 1 (B) stay
// queued with their buffers held, frames 2 and 3 are dropped, and clearing
// the pause runs 0 then 1
CTG_TEST(review_br7_long_pause_drops) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 2, 4, 64);
  const model::BackendConfig backend = listing_backend(config);
  const scene::Scene scene = still_scene(random, config, 4);

  clear_logs(dut);
  const Started started = start_frames(bench, config, scene, 4, 0, reg::kBackendPause,
                                       [&](Device& device) { load_backend(device, backend); });
  const Expected front = finish_frames(bench, started);
  bench.sim.run_core_cycles(5000);
  const uint32_t status = dut.host.read(reg::kBeStatus);
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  const uint32_t dropped = read_err_count(dut, reg::err::kFrameDropped);
  ctx.check(status == (reg::kBeQueuedA | reg::kBeQueuedB),
            format("BE_STATUS 0x%x during the pause, A and B queued at PHASE 0 expected", status));
  ctx.check((cubes & 3) == 3, format("CUBE_STATUS 0x%x during the pause, both held expected", cubes));
  ctx.check(dropped == 2, format("ERR_COUNT[FRAME_DROPPED] %u, frames 2 and 3 expected (2)", dropped));
  ctx.check(dut.memory.reads().empty(), format("%zu reads issued during the pause", dut.memory.reads().size()));
  ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqDetections) == 0, "DETECTIONS raised during the pause");

  dut.host.write(reg::kCtrl, reg::kRun);
  size_t cell = check_frame(ctx, dut, backend, front, 0, 0, budget(config));
  check_frame(ctx, dut, backend, front, 1, cell, budget(config));
}

// BR8: A FRAME DONE DURING AN ABORT

// Front-end responses held from the last chirp on, ABORT written once
// every front-end burst of frame 0 is taken: the frame becomes done while
// the abort waits, is not queued, and its buffer is released
CTG_TEST(review_br8_done_during_abort) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 2, 4, 64);
  const model::BackendConfig backend = listing_backend(config);
  const scene::Scene scene = still_scene(random, config, 4);

  clear_logs(dut);
  const Started started = start_frames(bench, config, scene, 1, 0, 0,
                                       [&](Device& device) { load_backend(device, backend); });
  const int64_t last_ramp = started.frames.back().last_end - int64_t(config.profile_of_slot(0).ramp_len);
  wait_adc_cycle(sim, last_ramp);
  dut.memory.set_id_response_latency(reg::kClientFrontEnd, 20000);
  const size_t bursts = size_t(config.chirps_per_frame()) * config.bin_count;
  auto front_bursts = [&] {
    size_t taken = 0;
    for (const harness::WriteBurst& burst : dut.memory.bursts()) taken += burst.id == reg::kClientFrontEnd;
    return taken;
  };
  sim.run_until([&] { return front_bursts() == bursts; }, 200000, "every front-end burst of frame 0");
  const int64_t outstanding = dut.memory.outstanding_writes();
  dut.host.write(reg::kCtrl, reg::kAbort);
  dut.host.poll(reg::kCtrl, reg::kAbort, 0, 400000, "CTRL.ABORT to clear");
  dut.memory.set_id_response_latency(reg::kClientFrontEnd, 0);
  ctx.note(format("ABORT written with %lld write responses outstanding", (long long)outstanding));
  ctx.check(outstanding > 0, "no front-end response outstanding when ABORT was written");

  sim.run_core_cycles(20000);
  const uint32_t status = dut.host.read(reg::kBeStatus);
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(status == 0, format("BE_STATUS 0x%x after the abort, the frame must not be queued", status));
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x after the abort, buffer A released expected", cubes));
  ctx.check(dut.memory.reads().empty(), format("%zu back-end reads after the abort", dut.memory.reads().size()));
  ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqDetections) == 0, "DETECTIONS raised for frame 0");
  const FrameReport report = read_frame_report(dut);
  const uint32_t irq = dut.host.read(reg::kIrqStatus);
  ctx.note(format("frame report after the abort: number %u, FRAME_STATUS 0x%04x, IRQ_STATUS 0x%x", report.number,
                  report.status, irq));
  ctx.check(report.number == 0 && report.has(reg::kFrameValid) && !report.has(reg::kFrameAborted) &&
                (irq & reg::kIrqFrameDone),
            "frame 0 did not end as done (FRAME_STATUS without ABORTED, FRAME_DONE raised)");
  finish_frames(bench, started);

  // Two frames of a new run take both buffers and complete
  clear_logs(dut);
  const uint32_t next = numbered_frames(dut);
  const Started again = start_frames(bench, config, scene, 2, next, 0, {});
  const Expected front = finish_frames(bench, again);
  size_t cell = check_frame(ctx, dut, backend, front, next, 0, budget(config));
  check_frame(ctx, dut, backend, front, next + 1, cell, budget(config));
}

// BR10: GEOMETRY OF A QUEUED FRAME

// Frame 0 (S = 2, Nc = 16) queued by the pause, then APPLY with S = 4,
// Nc = 32 and new cube and list bases: frame 1 takes B, frame 2 meets A
// held and is dropped. After the pause frame 0 is fetched and written back
// at its own addresses.
CTG_TEST(review_br10_queued_frame_keeps_geometry) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config first = review_front(random, 2, 4, 64);
  const model::BackendConfig old_backend = listing_backend(first);
  const scene::Scene scene = still_scene(random, first, 4);

  clear_logs(dut);
  const Started run_one = start_frames(bench, first, scene, 1, 0, reg::kBackendPause,
                                       [&](Device& device) { load_backend(device, old_backend); });
  const Expected front_one = finish_frames(bench, run_one);
  dut.host.poll(reg::kBeStatus, reg::kBeQueuedA, reg::kBeQueuedA, budget(first), "frame 0 queued", 64);

  model::Config second = review_front(random, 4, 5, 32);
  second.cube_mant[0] = 0x0044000000ull;
  second.cube_exp[0] = 0x0048000000ull;
  second.cube_mant[1] = 0x0054000000ull;
  second.cube_exp[1] = 0x0058000000ull;
  model::BackendConfig new_backend = listing_backend(second);
  new_backend.list_base[0] = 0x0060000000ull;
  new_backend.list_base[1] = 0x0060100000ull;
  const Started run_two = start_frames(bench, second, still_scene(random, second, 3), 2, 1, reg::kBackendPause,
                                       [&](Device& device) { load_backend(device, new_backend); });
  const Expected front_two = finish_frames(bench, run_two);
  dut.host.poll(reg::kErrStatus, 1u << reg::err::kFrameDropped, 1u << reg::err::kFrameDropped, budget(second),
                "FRAME_DROPPED of frame 2", 64);

  dut.host.write(reg::kCtrl, reg::kRun);
  size_t cell = check_frame(ctx, dut, old_backend, front_one, 0, 0, budget(first));
  check_frame(ctx, dut, new_backend, front_two, 1, cell, budget(second));

  // Nothing of frame 0's back end at the new A addresses
  size_t stray = 0;
  const uint64_t mant_end = second.cube_mant[0] + uint64_t(second.bin_count / 2) * 4 * 32 * 64;
  const uint64_t exp_end = second.cube_exp[0] + uint64_t(second.bin_count / 2) * 4 * 32;
  dut.memory.storage().for_each_written([&](uint64_t address, uint8_t, unsigned) {
    stray += (address >= second.cube_mant[0] && address < mant_end) || (address >= second.cube_exp[0] && address < exp_end);
  });
  size_t stray_reads = 0;
  for (const harness::ReadBurstLog& read : dut.memory.reads())
    stray_reads += (read.address >= second.cube_mant[0] && read.address < mant_end) ||
                   (read.address >= second.cube_exp[0] && read.address < exp_end);
  ctx.check(stray == 0 && stray_reads == 0,
            format("%zu bytes written and %zu reads at the new A addresses, none expected", stray, stray_reads));
  ctx.check(read_err_count(dut, reg::err::kFrameDropped) == 1, "ERR_COUNT[FRAME_DROPPED] not 1 (frame 2)");
}

// BR11, BR12 AND BR14: ABORT IN LIST AFTER THE HEADER LEFT

// M = 1 so both frames overflow their list. Frame 0 completes; frame 1's
// header response is held and ABORT is written while it is outstanding: no
// DETECTIONS, LIST_* and *_CYCLES keep frame 0's values, and LIST_OVERFLOW
// is not raised for frame 1
CTG_TEST(review_br11_abort_after_header) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = review_front(random, 2, 4, 64);
  model::BackendConfig backend = listing_backend(config);
  backend.list_depth = 1;
  const scene::Scene scene = still_scene(random, config, 4);
  dut.memory.hold_response(reg::kClientList, backend.list_base[1], backend.list_base[1] + 31, 30000);

  clear_logs(dut);
  const FullRun run = full_frames(bench, config, scene, 2, 0, 0, [&](Device& device) { load_backend(device, backend); });
  check_frame(ctx, dut, backend, run.expected, 0, 0, budget(config));
  const BackendFrame second = backend_frame(backend, run.expected, 1);
  ctx.check(second.result.list_overflow(), "model: frame 1's list does not overflow at M = 1");
  dut.host.write(reg::kErrStatus, 1u << reg::err::kListOverflow);
  dut.host.write(reg::err_count(reg::err::kListOverflow), 0);
  const std::vector<uint32_t> kept = {reg::kListFrame,    reg::kListCount,  reg::kListOverwrites, reg::kDopplerCycles,
                                      reg::kAoaCycles,    reg::kListCycles, reg::kLatencyCycles};
  std::vector<uint32_t> before;
  for (uint32_t address : kept) before.push_back(dut.host.read(address));

  int64_t header_cycle = -1;
  sim.run_until(
      [&] {
        for (const harness::WriteBurst& burst : dut.memory.bursts())
          if (burst.id == reg::kClientList && burst.address == backend.list_base[1] && burst.response_cycle < 0) {
            header_cycle = burst.address_cycle;
            return true;
          }
        return false;
      },
      budget(config), "frame 1's header in flight");
  dut.host.write(reg::kCtrl, reg::kAbort);
  dut.host.poll(reg::kCtrl, reg::kAbort, 0, 400000, "CTRL.ABORT to clear");
  sim.run_core_cycles(5000);

  ctx.note(format("header address taken in cycle %lld, abort complete by cycle %lld", (long long)header_cycle,
                  (long long)sim.core_cycle()));
  ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqDetections) == 0, "DETECTIONS raised for the aborted frame");
  for (size_t k = 0; k < kept.size(); ++k) {
    const uint32_t value = dut.host.read(kept[k]);
    ctx.check(value == before[k],
              format("register 0x%03x reads 0x%x after the abort, 0x%x before", kept[k], value, before[k]));
  }
  ctx.check(!err_status(dut, reg::err::kListOverflow) && read_err_count(dut, reg::err::kListOverflow) == 0,
            format("LIST_OVERFLOW status %d, count %u for the aborted frame; neither expected",
                   err_status(dut, reg::err::kListOverflow), read_err_count(dut, reg::err::kListOverflow)));
  ctx.check(dut.host.read(reg::kBeStatus) == 0 && dut.host.read(reg::kCubeStatus) == 0,
            format("BE_STATUS 0x%x, CUBE_STATUS 0x%x after the abort", dut.host.read(reg::kBeStatus),
                   dut.host.read(reg::kCubeStatus)));
}

#endif

}  // namespace ctg::tests
