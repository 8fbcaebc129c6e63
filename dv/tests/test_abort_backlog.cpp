// Cases that write ABORT or APPLY while chirps wait at the clock crossing.
#include <algorithm>

#include "backlog.h"
#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

// SETUP

enum class AbortPoint { kInStall, kAfterStall, kOwedMarker };

constexpr unsigned kPlannedFrames = 16;  // of the first run, which has no frame limit
constexpr unsigned kRestartFrames = 3;

#if defined(CTG_BUILD_FULL)
constexpr model::Build kBuild = model::Build::kFull;
void stall_port(Device& device, int64_t core_cycles) { device.memory.stall_writes(core_cycles); }
#else
constexpr model::Build kBuild = model::Build::kHead;
void stall_port(Device& device, int64_t core_cycles) { device.stream.stall(core_cycles); }
#endif

// Stalls the output port from the second ramp start on and notes the core
// cycle it began in stall_start, which stays -1 until then
void stall_from_second_ramp(Device& device, int64_t stall, int64_t& stall_start) {
  stall_start = -1;
  Device* target = &device;
  device.mmic.on_cycle([target, ramps = 0, &stall_start, stall](int64_t, const model::MmicOutputs& value) mutable {
    if (!value.ramp_start || ++ramps != 2) return;
    stall_port(*target, stall);
    stall_start = target->sim().core_cycle();
  });
}

// Chirps that must have lost beats under the stall before ABORT is written
// in the owed-marker case. Every chirp after the first one that lost beats
// finds the beat FIFO still full and is owed a marker.
constexpr uint32_t kOwedChirps = 3;

// One register read and the core cycles between which it was sampled
struct Sample {
  int64_t first_cycle = 0;
  int64_t last_cycle = 0;
  uint32_t value = 0;
};

Sample read_sample(Device& device, uint32_t address) {
  harness::AxilHandle access = device.host.post_read(address, -1, true);
  device.host.wait(access);
  return Sample{access->address_cycle, access->response_cycle, access->data};
}

// CASE

// A 300 us stall of the stream port (head) or of the write channels (full)
// from frame 0's second ramp, so chirps lose their first beat and wait for
// a marker while their descriptors sit in the crossing. ABORT is written
// 150 us into the stall or just after it releases, and RUN with APPLY in
// the next access. In the owed-marker variant ABORT goes out with APPLY
// inside the first window after ERR_COUNT[FIFO_OVERFLOW] shows kOwedChirps
// chirps cut under the stall, and RUN follows the first STATUS read with
// ABORT_BUSY clear. The
// first run must end as the abort rules say, and the run after it must
// deliver every chirp equal to the model, with no chirp of the new run
// paired with a late marker of the old one.
void abort_marker_backlog(TestContext& ctx, AbortPoint point, bool mitigation) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::Config config = short_chirp_config(random);
  config.ifm_enable = mitigation;
  config.frame_limit = 0;

  // The owed-marker variant also estimates DC, which carries the cut
  // window of the stop into the next run
  if (point == AbortPoint::kOwedMarker) config.dc_mode = 2;
  const int64_t stall = 300 * kMicrosecond;
  const int64_t period = int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;

  int64_t stall_start = -1;
  stall_from_second_ramp(dut, stall, stall_start);

  scene::Scene scene = random_scene(random, config, true);
  spread_interferer(scene, 2, 5, 400);
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  BacklogWatch watch(dut);
  watch.run_for(200);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const uint8_t first_generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  const auto planned = master_frames(config, frame_starts(dut)[0], 0, kPlannedFrames, first_generation, time_bus(dut));

  // The next generation differs in its frame limit, and in the owed-marker
  // variant also in its bin count, so its chirps are told apart at the ports.
  // Bin 0 stays in, because it shows the DC estimate that the cut window left.
  const bool owed = point == AbortPoint::kOwedMarker;
  model::Config restart = config;
  restart.frame_limit = kRestartFrames;
  dut.host.write(reg::kFrameLimit, restart.frame_limit);
  if (owed) {
    restart.first_bin = 0;
    restart.bin_count = 96;
    dut.host.write(reg::kRangeSel, restart.first_bin | (restart.bin_count << 16));
  }

  // Into the backlog
  std::vector<Sample> overflow_reads;
  if (owed) {
    watch.run(
        [&] {
          if (stall_start < 0) return false;
          overflow_reads.push_back(read_sample(dut, reg::err_count(reg::err::kFifoOverflow)));
          return overflow_reads.back().value >= kOwedChirps;
        },
        4 * period + stall);
  } else {
    const int64_t delay = point == AbortPoint::kInStall ? 150 * kMicrosecond : stall + int64_t(random() % 256);
    watch.run([&] { return stall_start >= 0 && sim.core_cycle() >= stall_start + delay; }, 4 * period + stall);
  }
  ctx.check(stall_start >= 0, "the stall did not start");
  if (stall_start < 0) return;

  // ABORT and RUN with APPLY back to back, or in the owed-marker variant
  // ABORT with APPLY, then RUN once ABORT_BUSY reads 0
  harness::AxilHandle abort;
  harness::AxilHandle again;
  Sample idle;
  if (owed) {
    const Sample& trigger = overflow_reads.back();
    const uint32_t skipped_then = watch.polls().empty() ? 0 : watch.polls().back().skipped;
    ctx.check(trigger.value >= kOwedChirps && trigger.last_cycle < stall_start + stall - 20 * kMicrosecond,
              format("ERR_COUNT[FIFO_OVERFLOW] %u in core cycle %lld, %lld cycles into a stall of %lld: the backlog "
                     "of owed markers was not seen in time",
                     trigger.value, (long long)trigger.last_cycle, (long long)(trigger.last_cycle - stall_start),
                     (long long)stall));
    ctx.note(format("ERR_COUNT[FIFO_OVERFLOW] %u and SKIPPED_CHIRPS %u read %lld cycles into the stall, after %zu "
                    "reads of the count",
                    trigger.value, skipped_then, (long long)(trigger.last_cycle - stall_start),
                    overflow_reads.size()));

    // On into the next chirp, so that the stop cuts its window at a random
    // point. The watch, which must bracket every ramp with its reads, sees
    // the ramp some ADC cycles late, and the stop follows the write within
    // four, so the point is drawn from 48 cycles into the window to 16
    // before its end.
    const model::Profile& profile = config.profile_of_slot(0);
    const int64_t spacing = int64_t(profile.idle + profile.ramp_len) * Sim::kAdcPeriod / Sim::kCorePeriod;
    const size_t ramps_then = dut.mmic.ramp_cycles().size();
    watch.run([&] { return dut.mmic.ramp_cycles().size() > ramps_then; }, 2 * spacing);
    const unsigned window = config.fft_size() * config.decimation();
    const int64_t cut = 48 + int64_t(random() % (window - 64));
    const int64_t target = sim.adc_edge(dut.mmic.ramp_cycles().back() + profile.adc_start + cut);
    if (sim.now() < target) sim.run_ticks(target - sim.now());
    abort = dut.host.post_write(reg::kCtrl, reg::kAbort | reg::kApply);
    dut.host.wait(abort);
    watch.run(
        [&] {
          idle = read_sample(dut, reg::kStatus);
          return !(idle.value & reg::kAbortBusy);
        },
        stall + 4 * period);
    ctx.check(!(idle.value & reg::kAbortBusy),
              format("ABORT_BUSY still set in core cycle %lld", (long long)idle.last_cycle));
    if (idle.value & reg::kAbortBusy) return;
    again = dut.host.post_write(reg::kCtrl, reg::kRun);
  } else {
    abort = dut.host.post_write(reg::kCtrl, reg::kAbort);
    again = dut.host.post_write(reg::kCtrl, reg::kRun | reg::kApply);
  }
  dut.host.wait(again);
  const int64_t abort_core = abort->data_cycle;
  const int64_t abort_adc = sim.adc_cycle_at(sim.core_edge(abort_core));
  ctx.note(format("ABORT accepted in core cycle %lld, %lld cycles after the stall began (stall %lld cycles), "
                  "%sRUN%s in core cycle %lld",
                  (long long)abort_core, (long long)(abort_core - stall_start), (long long)stall,
                  owed ? format("ABORT_BUSY read 0 in core cycle %lld, ", (long long)idle.last_cycle).c_str() : "",
                  owed ? "" : " and APPLY", (long long)again->data_cycle));

  // The new run, until its last frame of the new generation has ended
  const uint8_t next_generation = uint8_t(first_generation + 1);
  auto new_ends = [&] {
    unsigned count = 0;
    for (const BacklogWatch::End& end : watch.ends())
      count += (end.status & reg::kFrameGenMask) == next_generation && !(end.status & reg::kFrameDropped) ? 1 : 0;
    return count;
  };
  watch.run([&] { return new_ends() >= kRestartFrames; }, stall + int64_t(kRestartFrames + 8) * period + 400000);
  ctx.check(new_ends() >= kRestartFrames,
            format("%u frames of generation %u ended after the abort, %u expected", new_ends(), next_generation,
                   kRestartFrames));
  watch.run_for(20000);

  // Ramps of the first run stop within four ADC cycles of the abort
  const std::vector<int64_t>& ramp_cycles = dut.mmic.ramp_cycles();
  const std::vector<int64_t>& starts = frame_starts(dut);
  const auto new_start = std::find_if(starts.begin(), starts.end(), [&](int64_t start) { return start > abort_adc + 8; });
  ctx.check(new_start != starts.end(), "no frame started after the abort");
  if (new_start == starts.end()) return;
  int64_t last_old_ramp = -1;
  for (int64_t ramp : ramp_cycles)
    if (ramp < *new_start) last_old_ramp = ramp;
  ctx.check(last_old_ramp <= abort_adc + 8,
            format("ramp start in ADC cycle %lld, after the abort was written in %lld", (long long)last_old_ramp,
                   (long long)abort_adc));

  std::vector<SeenFrame> seen = numbered_before(config, planned, last_old_ramp + 1);
  const size_t old_frames = seen.size();
  if (!seen.empty()) mark_cut_window(dut, seen.back());
  if (!seen.empty() && seen.back().last_window >= 0)
    ctx.note(format("the stop cut the window of chirp %u of frame %u to %lld ADC cycles", seen.back().issued - 1,
                    seen.back().schedule.frame, (long long)seen.back().last_window));
  ctx.check(!owed || (!seen.empty() && seen.back().last_window > 0), "the stop cut no sample window");

  // A run started after the abort behaves as on an engine never aborted,
  // and nothing of the first run is written once ABORT_BUSY reads 0
  if (owed) {
    const int64_t run_adc = sim.adc_cycle_at(sim.core_edge(again->response_cycle));
    ctx.check(*new_start <= run_adc + 8,
              format("first frame after the abort starts in ADC cycle %lld, %lld cycles after the RUN write response",
                     (long long)*new_start, (long long)(*new_start - run_adc)));
    for (SeenFrame& frame : seen) frame.window_end = idle.last_cycle;
  }
  ctx.check(old_frames < kPlannedFrames, "the first run outlived its planned frames");
  check_schedule(ctx, dut, planned, planned.front().start - 1, last_old_ramp, "MMIC event schedule before the abort");

  // Frames of the new run, each with the generation its end reports. A
  // frame of the old generation can come first, because RUN and APPLY
  // were written together.
  std::vector<model::FrameSchedule> after;
  for (auto start = new_start; start != starts.end(); ++start) {
    const uint32_t number = uint32_t(old_frames + after.size());
    uint8_t generation = 0;
    for (const BacklogWatch::End& end : watch.ends())
      if (end.number == number) generation = uint8_t(end.status & reg::kFrameGenMask);
    ctx.check(generation != 0, format("frame %u of the new run was not seen to end", number));
    if (generation == 0) break;
    const model::Config& used = generation == next_generation ? restart : config;
    after.push_back(master_frames(used, *start, number, 1, generation, time_bus(dut)).front());
    SeenFrame frame = seen_frames(used, {after.back()}).front();
    seen.push_back(std::move(frame));
  }
  ctx.note(format("%zu frames of the first run took a number, %zu frames after the abort, the first of generation %u",
                  old_frames, after.size(), after.empty() ? 0u : unsigned(after.front().generation)));
  if (after.empty()) return;
  wait_adc_cycle(sim, after.back().last_end + 8);
  check_schedule(ctx, dut, after, after.front().start - 1, after.back().last_end + 8,
                 "MMIC event schedule after the abort");
  const size_t new_generation_frames = size_t(std::count_if(
      after.begin(), after.end(), [&](const model::FrameSchedule& frame) { return frame.generation == next_generation; }));
  ctx.check(new_generation_frames == kRestartFrames && after.size() <= kRestartFrames + 1,
            format("%zu frames after the abort, %zu of generation %u; %u of it expected, after at most one of "
                   "generation %u",
                   after.size(), new_generation_frames, next_generation, kRestartFrames, first_generation));

  // How every frame ended and what crossed
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check(!(status & reg::kFrameActive), format("STATUS 0x%x after the last frame", status));
#if defined(CTG_BUILD_FULL)
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x after the last frame", cubes));
#endif
  attach_ends(ctx, watch, seen);

  // Frames still open at the abort end together once the front end has
  // drained, and the watch then reads the last of them only. An earlier
  // frame of the first run that was not seen to end is taken as aborted
  // with it, unread, and ERR_COUNT[FRAME_ABORTED] must count it.
  bool aborted_end_read = false;
  for (size_t f = 0; f < old_frames; ++f)
    aborted_end_read = aborted_end_read || (seen[f].end_seen && seen[f].end == FrameEnd::kAborted);
  for (size_t f = 0; f < seen.size(); ++f) {
    if (seen[f].end_seen) continue;
    if (f < old_frames && aborted_end_read) {
      seen[f].end = FrameEnd::kAborted;
      ctx.note(format("frame %u taken as aborted in the read round of a later frame", seen[f].schedule.frame));
      continue;
    }
    ctx.check(false, format("frame %u (generation %u) was not seen to end", seen[f].schedule.frame,
                            seen[f].schedule.generation));
  }
  place_skips(ctx, dut, watch, seen);
#if defined(CTG_BUILD_FULL)
  collect_writes(ctx, dut, seen, sim.core_cycle());
#else
  collect_packets(ctx, dut, seen);

  // Nothing of the first run is sent once the new run has begun
  const int64_t new_core = sim.core_cycle_at(sim.adc_edge(*new_start));
  size_t late = 0;
  for (const harness::StreamPacket& packet : dut.stream.packets())
    late += packet.first_cycle >= new_core && packet.header().frame < old_frames ? 1 : 0;
  ctx.check(late == 0, format("%zu packets of the first run began after the new run started", late));
  if (owed) {
    size_t after_idle = 0;
    for (const harness::StreamPacket& packet : dut.stream.packets())
      after_idle += packet.last_cycle >= idle.last_cycle && packet.header().frame < old_frames ? 1 : 0;
    ctx.check(after_idle == 0,
              format("%zu packets of the first run ended after ABORT_BUSY read 0 in core cycle %lld", after_idle,
                     (long long)idle.last_cycle));
  }
#endif
#if defined(CTG_BUILD_FULL)
  if (owed) {
    // Every write of the first run answered before ABORT_BUSY read 0, and
    // no front-end write between then and the new run's first ramp
    const int64_t new_ramp_core = sim.core_cycle_at(sim.adc_edge(after.front().first_ramp));
    size_t open = 0;
    size_t between = 0;
    for (const harness::WriteBurst& burst : dut.memory.bursts()) {
      const bool answered = burst.response_cycle >= 0 && burst.response_cycle < idle.last_cycle;
      if (burst.address_cycle < idle.first_cycle && !answered) ++open;
      const bool front = burst.id == reg::kClientFrontEnd;
      if (front && burst.address_cycle >= idle.last_cycle && burst.address_cycle < new_ramp_core) ++between;
    }
    ctx.check(open == 0, format("%zu write bursts of the first run answered after ABORT_BUSY read 0", open));
    ctx.check(between == 0,
              format("%zu front-end write bursts after ABORT_BUSY read 0 and before the new run", between));
  }
#endif

  // The first run ends on the abort
  size_t aborted = 0;
  for (size_t f = 0; f < old_frames; ++f) {
    if (seen[f].end != FrameEnd::kAborted) continue;
    ++aborted;
    ctx.check(!seen[f].chirps.back().delivered,
              format("frame %u ended aborted after delivering its last chirp", seen[f].schedule.frame));
    ctx.check(!seen[f].end_seen || seen[f].report.cycle >= abort_core,
              format("frame %u ended aborted in core cycle %lld, before the abort", seen[f].schedule.frame,
                     (long long)seen[f].report.cycle));
  }
  ctx.check(aborted > 0, "no frame of the first run ended aborted");

  // Every chirp against the model, then the counts
  const BacklogResult result = check_backlog(ctx, dut, seen, kBuild);
  if (!result.explained) return;
  check_backlog_counts(ctx, dut, result);
  const BacklogTally before = result.total();
  ctx.note(format("first run: %u chirps lost beats, %u skipped, %u crossed and not delivered", before.lost_beat_chirps,
                  before.skipped_chirps, before.unseen_chirps));
  const uint32_t overflows = read_err_count(dut, reg::err::kFifoOverflow);

  // The abort raises no FIFO_OVERFLOW for the cut chirp or the closing
  // beats and markers it forgets. Only a ramp close to the read that
  // triggered the abort, or after it, can add one.
  if (owed) {
    const Sample& trigger = overflow_reads.back();
    const int64_t from = trigger.first_cycle - 2 * BacklogWatch::kCountLatency;
    unsigned ramps_after = 0;
    for (int64_t ramp : ramp_cycles)
      ramps_after += ramp <= last_old_ramp && sim.core_cycle_at(sim.adc_edge(ramp)) >= from ? 1 : 0;
    ctx.check(overflows <= trigger.value + ramps_after,
              format("ERR_COUNT[FIFO_OVERFLOW] %u after the abort, %u before it with %u ramps after that read",
                     overflows, trigger.value, ramps_after));
  }
  ctx.check(overflows > before.skipping_frames,
            format("ERR_COUNT[FIFO_OVERFLOW] %u with %u frames skipping chirps: no chirp lost beats under the stall",
                   overflows, before.skipping_frames));

  // The new run as without the stall
  for (size_t f = old_frames; f < seen.size(); ++f) {
    const model::FrameResult& frame = result.frames[f];
    const BacklogTally& tally = result.tallies[f];
    bool whole = true;
    for (const SeenChirp& chirp : seen[f].chirps) whole = whole && chirp.delivered;
    ctx.check(seen[f].end == FrameEnd::kDone && whole && !frame.chirp_overrun && tally.skipped_chirps == 0 &&
                  tally.lost_beat_chirps == 0,
              format("frame %u (generation %u) after the abort: FRAME_STATUS 0x%04x, FRAME_CHIRPS 0x%08x, "
                     "%u chirps skipped, %u lost beats",
                     seen[f].schedule.frame, seen[f].schedule.generation, seen[f].report.status, seen[f].report.chirps,
                     tally.skipped_chirps, tally.lost_beat_chirps));
  }
#if defined(CTG_BUILD_FULL)
  check_bursts(ctx, dut);
#endif
}

// CASE: COMMIT OVER A DESCRIPTOR BACKLOG

constexpr unsigned kThirdFrames = 3;  // of the third generation, which ends the run

uint8_t committed_of(uint32_t generation) { return uint8_t(generation >> 8); }
uint8_t engine_of(uint32_t generation) { return uint8_t(generation >> 16); }

// A 300 us stall from frame 0's second ramp fills the crossing, so frame 1
// is refused part way and owes a closing descriptor while its chirps wait
// in the descriptor FIFO. APPLY of a second generation is written early in
// frame 1 and adopted at frame 2, and APPLY of a third generation is queued
// behind it, so the third takes the first generation's bank as soon as the
// commit completes. The three generations select different range bins.
// Every chirp must run with its own frame's generation, GENERATION.ENGINE
// must not move while descriptors of the first generation are unread, the
// commit must wait for the last chirp of the first generation, and every
// frame's generation and data must equal the model.
void commit_over_backlog(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::Config first = short_chirp_config(random);
  first.frame_limit = 0;
  model::Config second = first;
  second.first_bin = 16;
  second.bin_count = 64;
  model::Config third = first;
  third.first_bin = 40;
  third.bin_count = 48;
  third.frame_limit = kThirdFrames;
  const int64_t stall = 300 * kMicrosecond;
  const int64_t period = int64_t(first.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;

  int64_t stall_start = -1;
  stall_from_second_ramp(dut, stall, stall_start);

  scene::Scene scene = random_scene(random, first, true);
  spread_interferer(scene, 2, 5, 400);
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, first));
  program(dut, first);
  BacklogWatch watch(dut);
  watch.run_for(200);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const uint8_t generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  const model::Config* configs[3] = {&first, &second, &third};

  // Early in frame 1: the second generation, then the third queued behind it
  watch.run([&] { return frame_starts(dut).size() >= 2; }, 3 * period);
  ctx.check(frame_starts(dut).size() >= 2 && stall_start >= 0, "frame 1 or the stall did not start");
  if (frame_starts(dut).size() < 2 || stall_start < 0) return;
  dut.host.write(reg::kRangeSel, second.first_bin | (second.bin_count << 16));
  harness::AxilHandle second_apply = post_apply(dut);
  dut.host.wait(second_apply);
  dut.host.write(reg::kRangeSel, third.first_bin | (third.bin_count << 16));
  dut.host.write(reg::kFrameLimit, third.frame_limit);
  harness::AxilHandle third_apply = post_apply(dut);
  dut.host.wait(third_apply);
  const uint32_t queued = dut.host.read(reg::kStatus);
  ctx.check((queued & reg::kCommitPending) && (queued & reg::kApplyQueued),
            format("STATUS 0x%x after the third APPLY, a pending commit and a queued APPLY expected", queued));

  // The run to its end, with GENERATION read at every round
  std::vector<Sample> generations;
  const uint8_t last_generation = uint8_t(generation + 2);
  auto last_ends = [&] {
    unsigned count = 0;
    for (const BacklogWatch::End& end : watch.ends())
      count += (end.status & reg::kFrameGenMask) == last_generation && !(end.status & reg::kFrameDropped) ? 1 : 0;
    return count;
  };
  watch.run(
      [&] {
        generations.push_back(read_sample(dut, reg::kGeneration));
        return last_ends() >= kThirdFrames;
      },
      stall + int64_t(kThirdFrames + 12) * period + 400000);
  ctx.check(last_ends() >= kThirdFrames, format("%u frames of generation %u ended, %u expected", last_ends(),
                                                last_generation, kThirdFrames));
  watch.run_for(20000);

  // Every frame with the generation its end reports
  const std::vector<int64_t>& starts = frame_starts(dut);
  std::vector<model::FrameSchedule> schedules;
  std::vector<SeenFrame> seen;
  for (size_t f = 0; f < starts.size(); ++f) {
    int used = -1;
    for (const BacklogWatch::End& end : watch.ends())
      if (end.number == uint32_t(f)) used = int(uint8_t((end.status & reg::kFrameGenMask) - generation));
    ctx.check(used >= 0 && used < 3, format("frame %zu was not seen to end with one of generations %u to %u", f,
                                            generation, last_generation));
    if (used < 0 || used >= 3) return;
    schedules.push_back(
        master_frames(*configs[used], starts[f], uint32_t(f), 1, uint8_t(generation + used), time_bus(dut)).front());
    seen.push_back(seen_frames(*configs[used], {schedules.back()}).front());
  }
  wait_adc_cycle(sim, schedules.back().last_end + 8);
  check_schedule(ctx, dut, schedules, schedules.front().start - 1, schedules.back().last_end + 8,
                 "MMIC event schedule");

  // Generations as the APPLY writes give them: the second from the first
  // boundary 96 core cycles after its write response, the third from the
  // first boundary 96 cycles after the read that saw it taken
  int64_t third_taken_from = -1;
  int64_t third_taken_by = -1;
  for (size_t k = 0; k < generations.size(); ++k)
    if (uint8_t(generations[k].value) == last_generation) {
      third_taken_by = generations[k].last_cycle;
      third_taken_from = k > 0 ? generations[k - 1].first_cycle : second_apply->response_cycle;
      break;
    }
  ctx.check(third_taken_by >= 0, "the queued APPLY was never seen taken in GENERATION.LAST_TAKEN");
  std::string order;
  for (size_t f = 0; f < schedules.size(); ++f) {
    const int64_t start = sim.core_cycle_at(sim.adc_edge(schedules[f].start));
    const unsigned used = uint8_t(schedules[f].generation - generation);
    unsigned low = 0;
    unsigned high = 0;
    if (start >= second_apply->response_cycle + 96) low = 1;
    if (start >= second_apply->response_cycle) high = 1;
    if (third_taken_by >= 0 && start >= third_taken_by + 96) low = 2;
    if (third_taken_by >= 0 && start >= third_taken_from) high = 2;
    order += format(" %zu:%u", f, schedules[f].generation);
    ctx.check(used >= low && used <= high && (f == 0 || schedules[f].generation >= schedules[f - 1].generation),
              format("frame %zu starting in core cycle %lld ran with generation %u, generation %u to %u expected", f,
                     (long long)start, schedules[f].generation, generation + low, generation + high));
  }
  ctx.note(format("frames (number:generation):%s; second APPLY answered in core cycle %lld, third taken between "
                  "%lld and %lld",
                  order.c_str(), (long long)second_apply->response_cycle, (long long)third_taken_from,
                  (long long)third_taken_by));

  // How every frame ended and what crossed
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check(!(status & (reg::kFrameActive | reg::kCommitPending | reg::kApplyQueued)),
            format("STATUS 0x%x after the last frame", status));
  const uint32_t final_generation = dut.host.read(reg::kGeneration);
  ctx.check(final_generation == (uint32_t(last_generation) * 0x010101u),
            format("GENERATION 0x%06x after the last frame", final_generation));
#if defined(CTG_BUILD_FULL)
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x after the last frame", cubes));
#endif
  attach_ends(ctx, watch, seen);
  for (const SeenFrame& frame : seen)
    ctx.check(frame.end_seen, format("frame %u (generation %u) was not seen to end", frame.schedule.frame,
                                     frame.schedule.generation));
  place_skips(ctx, dut, watch, seen);
#if defined(CTG_BUILD_FULL)
  collect_writes(ctx, dut, seen, sim.core_cycle());
#else
  collect_packets(ctx, dut, seen);
#endif

  // The hazard was there: a frame of the first generation refused part
  // way, so its closing descriptor was owed and its chirps filled the
  // descriptor FIFO, and the second generation's first frame dropped
  size_t refused = seen.size();
  for (size_t f = 0; f < seen.size() && seen[f].schedule.generation == generation; ++f)
    if (!seen[f].chirps.front().skipped && seen[f].chirps.back().skipped) refused = f;
  size_t first_second = 0;
  while (first_second < seen.size() && seen[first_second].schedule.generation == generation) ++first_second;
  ctx.check(refused < seen.size() && first_second < seen.size() && seen[first_second].end == FrameEnd::kDropped &&
                seen[first_second].chirps.front().skipped,
            "no frame of the first generation was refused part way with the next generation's first frame "
            "dropped, so no descriptor of the first generation waited across the adoption");

  // Frames skipped whole from the second generation's first one write no
  // descriptor, so at each of their first ramps the FIFO was still full of
  // older descriptors or a close of the first generation was owed. Up to
  // the last such ramp, less a margin for the ADC side's late view of the
  // FIFO level, some chirp of the first generation had not been read.
  int64_t unread_until = -1;
  unsigned unread_frame = 0;
  for (size_t f = first_second; f < seen.size() && seen[f].issued > 0 && seen[f].chirps.front().skipped; ++f) {
    unread_until = sim.core_cycle_at(sim.adc_edge(seen[f].schedule.first_ramp)) - BacklogWatch::kCountLatency;
    unread_frame = seen[f].schedule.frame;
  }

  // ENGINE moves only once those descriptors and the close have been read,
  // and COMMITTED only once the chirps have left, in the head build with
  // their last packet
  int64_t left = unread_until;
#if !defined(CTG_BUILD_FULL)
  for (const SeenFrame& frame : seen)
    if (frame.schedule.generation == generation)
      for (const SeenChirp& chirp : frame.chirps) left = std::max(left, chirp.delivered_cycle);
#endif
  ctx.note(format("first generation unread up to core cycle %lld (first ramp of frame %u), left by %lld",
                  (long long)unread_until, unread_frame, (long long)left));
  std::string trace;
  uint32_t previous = ~0u;
  bool early_engine = false;
  bool early_commit = false;
  for (const Sample& sample : generations) {
    if (sample.value != previous)
      trace += format(" %lld:%02x/%02x/%02x", (long long)sample.first_cycle, sample.value & 0xff,
                      committed_of(sample.value), engine_of(sample.value));
    previous = sample.value;
    const bool engine = engine_of(sample.value) != generation && sample.last_cycle < unread_until;
    const bool committed = committed_of(sample.value) != generation && sample.last_cycle < left;
    if (engine && !early_engine)
      ctx.check(false, format("GENERATION 0x%06x read in core cycles %lld to %lld, while chirps of generation %u "
                              "were still unread",
                              sample.value, (long long)sample.first_cycle, (long long)sample.last_cycle, generation));
    if (committed && !early_commit)
      ctx.check(false, format("GENERATION 0x%06x read in core cycles %lld to %lld, before the chirps of generation "
                              "%u had left",
                              sample.value, (long long)sample.first_cycle, (long long)sample.last_cycle, generation));
    early_engine = early_engine || engine;
    early_commit = early_commit || committed;
  }
  ctx.note("GENERATION (core cycle:LAST_TAKEN/COMMITTED/ENGINE):" + trace);

  // Every chirp against the model, then the counts
  const BacklogResult result = check_backlog(ctx, dut, seen, kBuild);
  if (!result.explained) return;
  check_backlog_counts(ctx, dut, result);
  ctx.check(result.total().skipped_chirps > 0, "no chirp skipped under the stall");

  // Frames a period after the stall as without it
  const int64_t settled = stall_start + stall + period;
  for (size_t f = 0; f < seen.size(); ++f) {
    if (sim.core_cycle_at(sim.adc_edge(seen[f].schedule.start)) < settled) continue;
    const BacklogTally& tally = result.tallies[f];
    bool whole = true;
    for (const SeenChirp& chirp : seen[f].chirps) whole = whole && chirp.delivered;
    ctx.check(seen[f].end == FrameEnd::kDone && whole && !result.frames[f].chirp_overrun && tally.skipped_chirps == 0,
              format("frame %u (generation %u) after the stall: FRAME_STATUS 0x%04x, %u chirps skipped",
                     seen[f].schedule.frame, seen[f].schedule.generation, seen[f].report.status, tally.skipped_chirps));
  }
#if defined(CTG_BUILD_FULL)
  check_bursts(ctx, dut);
#endif
}

}  // namespace

#if defined(CTG_BUILD_FULL)

// ABORT 150 us into a 300 us write stall, with chirps owed a marker
CTG_TEST(review_abort_marker_backlog_in_stall) { abort_marker_backlog(ctx, AbortPoint::kInStall, true); }

// ABORT within 256 core cycles of the end of a 300 us write stall
CTG_TEST(review_abort_marker_backlog_after_stall) { abort_marker_backlog(ctx, AbortPoint::kAfterStall, true); }

// The same two with interference mitigation off, so the new run's chirps
// are compared without the running averages that the abort left
CTG_TEST(review_abort_marker_backlog_in_stall_ifm_off) { abort_marker_backlog(ctx, AbortPoint::kInStall, false); }
CTG_TEST(review_abort_marker_backlog_after_stall_ifm_off) { abort_marker_backlog(ctx, AbortPoint::kAfterStall, false); }

// ABORT as soon as chirps are seen owed a marker under a write stall, RUN
// as soon as ABORT_BUSY reads 0
CTG_TEST(review_abort_owed_marker_then_run) { abort_marker_backlog(ctx, AbortPoint::kOwedMarker, true); }

// A commit and a queued APPLY while descriptors of the old generation wait
// in the crossing under a write stall
CTG_TEST(review_commit_over_descriptor_backlog) { commit_over_backlog(ctx); }

#else

// ABORT 150 us into a 300 us tready stall, with chirps owed a marker
CTG_TEST(stream_abort_marker_backlog_in_stall) { abort_marker_backlog(ctx, AbortPoint::kInStall, true); }

// ABORT within 256 core cycles of the end of a 300 us tready stall
CTG_TEST(stream_abort_marker_backlog_after_stall) { abort_marker_backlog(ctx, AbortPoint::kAfterStall, true); }

// The same two with interference mitigation off
CTG_TEST(stream_abort_marker_backlog_in_stall_ifm_off) { abort_marker_backlog(ctx, AbortPoint::kInStall, false); }
CTG_TEST(stream_abort_marker_backlog_after_stall_ifm_off) { abort_marker_backlog(ctx, AbortPoint::kAfterStall, false); }

// ABORT as soon as chirps are seen owed a marker under a tready stall, RUN
// as soon as ABORT_BUSY reads 0
CTG_TEST(stream_abort_owed_marker_then_run) { abort_marker_backlog(ctx, AbortPoint::kOwedMarker, true); }

// A commit and a queued APPLY while descriptors of the old generation wait
// in the crossing under a tready stall
CTG_TEST(stream_commit_over_descriptor_backlog) { commit_over_backlog(ctx); }

#endif

}  // namespace ctg::tests
