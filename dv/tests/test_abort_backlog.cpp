// Cases that write ABORT while chirps are owed a marker at the beat crossing.
#include <algorithm>

#include "backlog.h"
#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

// SETUP

enum class AbortPoint { kInStall, kAfterStall };

constexpr unsigned kPlannedFrames = 16;  // of the first run, which has no frame limit
constexpr unsigned kRestartFrames = 3;

#if defined(CTG_BUILD_FULL)
constexpr model::Build kBuild = model::Build::kFull;
void stall_port(Device& device, int64_t core_cycles) { device.memory.stall_writes(core_cycles); }
#else
constexpr model::Build kBuild = model::Build::kHead;
void stall_port(Device& device, int64_t core_cycles) { device.stream.stall(core_cycles); }
#endif

// Short chirps (N = 128, 16 loops of one slot, 3.4 us apart, frames 56 us
// apart) with interference mitigation on, so a long stall fills both
// crossing FIFOs within a few chirps
model::Config short_chirps(std::mt19937_64& random) {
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
  return config;
}

// Frames of the first run that took a number before an ADC cycle, with the
// chirps whose ramp came before it
std::vector<SeenFrame> numbered_before(const model::Config& config, const std::vector<model::FrameSchedule>& frames,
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

// CASE

// A 300 us stall of the stream port (head) or of the write channels (full)
// from frame 0's second ramp, so chirps lose their first beat and wait for
// a marker while their descriptors sit in the crossing. ABORT is written
// 150 us into the stall or just after it releases, and RUN with APPLY in
// the next access. The first run must end as the abort rules say, and the
// run after it must deliver every chirp equal to the model, with no chirp
// of the new run paired with a late marker of the old one.
void abort_marker_backlog(TestContext& ctx, AbortPoint point, bool mitigation) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::Config config = short_chirps(random);
  config.ifm_enable = mitigation;
  config.frame_limit = 0;
  const int64_t stall = 300 * kMicrosecond;
  const int64_t period = int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;

  Device* target = &dut;
  int ramps = 0;
  int64_t stall_start = -1;
  dut.mmic.on_cycle([target, &ramps, &stall_start, stall](int64_t, const model::MmicOutputs& value) {
    if (!value.ramp_start || ++ramps != 2) return;
    stall_port(*target, stall);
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
  const uint8_t first_generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  const auto planned = master_frames(config, frame_starts(dut)[0], 0, kPlannedFrames, first_generation, time_bus(dut));

  // The next generation differs in its frame limit only
  model::Config restart = config;
  restart.frame_limit = kRestartFrames;
  dut.host.write(reg::kFrameLimit, restart.frame_limit);

  // Into the backlog, then ABORT and RUN with APPLY back to back
  const int64_t delay = point == AbortPoint::kInStall ? 150 * kMicrosecond : stall + int64_t(random() % 256);
  watch.run([&] { return stall_start >= 0 && sim.core_cycle() >= stall_start + delay; }, 4 * period + stall);
  ctx.check(stall_start >= 0, "the stall did not start");
  if (stall_start < 0) return;
  harness::AxilHandle abort = dut.host.post_write(reg::kCtrl, reg::kAbort);
  harness::AxilHandle again = dut.host.post_write(reg::kCtrl, reg::kRun | reg::kApply);
  dut.host.wait(again);
  const int64_t abort_core = abort->data_cycle;
  const int64_t abort_adc = sim.adc_cycle_at(sim.core_edge(abort_core));
  ctx.note(format("ABORT accepted in core cycle %lld, %lld cycles after the stall began (stall %lld cycles), "
                  "RUN and APPLY in core cycle %lld",
                  (long long)abort_core, (long long)(abort_core - stall_start), (long long)stall,
                  (long long)again->data_cycle));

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

#else

// ABORT 150 us into a 300 us tready stall, with chirps owed a marker
CTG_TEST(stream_abort_marker_backlog_in_stall) { abort_marker_backlog(ctx, AbortPoint::kInStall, true); }

// ABORT within 256 core cycles of the end of a 300 us tready stall
CTG_TEST(stream_abort_marker_backlog_after_stall) { abort_marker_backlog(ctx, AbortPoint::kAfterStall, true); }

// The same two with interference mitigation off
CTG_TEST(stream_abort_marker_backlog_in_stall_ifm_off) { abort_marker_backlog(ctx, AbortPoint::kInStall, false); }
CTG_TEST(stream_abort_marker_backlog_after_stall_ifm_off) { abort_marker_backlog(ctx, AbortPoint::kAfterStall, false); }

#endif

}  // namespace ctg::tests
