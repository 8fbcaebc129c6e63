#include <algorithm>
#include <cmath>
#include <iterator>
#include <set>

#include "backlog.h"
#include "common.h"
#if defined(CTG_BUILD_FULL)
#include "backend_check.h"
#include "rd_monitor.h"
#endif

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

unsigned draw(std::mt19937_64& random, unsigned low, unsigned high) {
  return low + unsigned(random() % (high - low + 1));
}

#if defined(CTG_BUILD_FULL)
constexpr model::Build kBuild = model::Build::kFull;
#else
constexpr model::Build kBuild = model::Build::kHead;
#endif

// PEAK BEAT RATE

// N = 1,024 at D = 1 with the shortest valid idle and every window ending in
// its ramp's last cycle, frames back to back, so beats arrive at 50 MHz for
// all but 16 cycles of every 1,040
model::Config peak_config(std::mt19937_64& random) {
  model::Config config = reduced_config(random);
  config.num_slots = 1;
  config.log2_chirps = 4;
  config.log2_fft = 10;
  config.decim = 0;
  for (model::Profile& profile : config.profile) {
    profile.idle = 16;
    profile.adc_start = 0;
    profile.ramp_len = 1024;
    profile.tx_lead = uint16_t(draw(random, 0, 16));
  }
  config.dither_en = false;
  config.window_en = false;
  config.range_shift = 10;
  config.first_bin = 0;
  config.bin_count = 1024;
  config.packet_pairs = 64;
  config.frame_period = uint32_t(frame_length(config, 0));
  return config;
}

// Chirps of the run that found no range-FFT buffer half, by their place in
// the run, from the NO_BUFFER flag of their first packet (head build)
std::set<unsigned> no_buffer_chirps(Device& device, unsigned per_frame) {
  std::set<unsigned> chirps;
#if !defined(CTG_BUILD_FULL)
  for (const harness::StreamPacket& packet : device.stream.packets()) {
    const harness::PacketHeader header = packet.header();
    if ((header.flags & harness::PacketHeader::kFirstPacket) &&
        (header.chirp_flags & harness::PacketHeader::kNoBuffer))
      chirps.insert(header.frame * per_frame + header.loop);
  }
#else
  (void)device;
  (void)per_frame;
#endif
  return chirps;
}

// Three frames at the peak rate. Without a stall no beat may be lost at the
// crossing, and the only chirps shed are those that the range-FFT timing
// leaves without a buffer half. With one 300 us output stall from frame 0's
// second ramp, only the shedding of the crossing rules may occur and every
// frame must end.
void peak_rate(TestContext& ctx, bool stall) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = peak_config(random);
  if (stall) backlog_mitigation(config);
  const unsigned frames = 3;
  config.frame_limit = frames;
  ctx.note(format("N %u, D %u, IDLE 16, RAMP_LEN 1,024, chirp every %u ADC cycles, FRAME_PERIOD %u", config.fft_size(),
                  config.decimation(), 16 + 1024, config.frame_period));

  Device* target = &dut;
  int ramps = 0;
  if (stall)
    dut.mmic.on_cycle([target, &ramps](int64_t, const model::MmicOutputs& value) {
      if (!value.ramp_start || ++ramps != 2) return;
#if defined(CTG_BUILD_FULL)
      target->memory.stall_writes(300 * kMicrosecond);
#else
      target->stream.stall(300 * kMicrosecond);
#endif
    });

  scene::Scene scene = random_scene(random, config, stall);
  if (stall) spread_interferer(scene, 3, 3, frames * config.chirps_per_frame());
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  BacklogWatch watch(dut);
  watch.run_for(200);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto schedule = master_frames(config, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));
  const int64_t frame_core = int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
  watch.run([&] { return watch.ended(frames - 1, 1); }, 4 * frames * frame_core + 600000);
  watch.run_for(20000);
  check_schedule(ctx, dut, schedule, schedule.front().start - 1, schedule.back().last_end + 8, "MMIC event schedule");

  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check(!(status & reg::kFrameActive), format("STATUS 0x%x after the last frame", status));
#if defined(CTG_BUILD_FULL)
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x after the last frame", cubes));
#endif

  // What crossed and how each frame ended, then every chirp against the walk
  std::vector<SeenFrame> seen = seen_frames(config, schedule);
  attach_ends(ctx, watch, seen);
  for (const SeenFrame& frame : seen)
    ctx.check(frame.end_seen, format("frame %u was not seen to end", frame.schedule.frame));
  place_skips(ctx, dut, watch, seen);
#if defined(CTG_BUILD_FULL)
  collect_writes(ctx, dut, seen, bench.sim.core_cycle());
#else
  collect_packets(ctx, dut, seen);
#endif
  const BacklogResult result = check_backlog(ctx, dut, seen, kBuild);
  if (!result.explained) return;
  check_backlog_counts(ctx, dut, result);
  const BacklogTally total = result.total();
  ctx.note(format("%u chirps overran, %u lost beats, %u closing chirps, %u skipped, %u frames dropped, %u aborted",
                  total.overrun_chirps, total.lost_beat_chirps, total.closing_chirps, total.skipped_chirps,
                  total.dropped_frames, total.aborted_frames));
#if defined(CTG_BUILD_FULL)
  check_bursts(ctx, dut);
#endif

  if (stall) {
    ctx.check(total.lost_beat_chirps + total.skipped_chirps > 0, "no chirp lost beats or was skipped under the stall");
    return;
  }

  // No beat lost at the crossing
  const uint32_t overflow = read_err_count(dut, reg::err::kFifoOverflow);
  const uint32_t skipped = dut.host.read(reg::kSkippedChirps);
  ctx.check(overflow == 0 && skipped == 0 && total.lost_beat_chirps == 0 && total.closing_chirps == 0 &&
                total.dropped_frames == 0 && total.aborted_frames == 0,
            format("FIFO_OVERFLOW %u, SKIPPED_CHIRPS %u without a stall", overflow, skipped));
  for (const SeenFrame& frame : seen) {
    const uint32_t lost = frame.report.chirps >> 16;
    ctx.check(frame.end == FrameEnd::kDone && lost == 0,
              format("frame %u: FRAME_STATUS 0x%04x, FRAME_CHIRPS 0x%08x", frame.schedule.frame, frame.report.status,
                     frame.report.chirps));
  }

  // The range-FFT note gives every fourth chirp of a 1,040-cycle chirp
  // train without a buffer half, from the fourth chirp of the run on
  std::set<unsigned> planned;
  const unsigned per_frame = config.chirps_per_frame();
  for (unsigned c = 3; c < frames * per_frame; c += 4) planned.insert(c);
  std::string listed;
  if (kBuild == model::Build::kHead) {
    const std::set<unsigned> flagged = no_buffer_chirps(dut, per_frame);
    for (unsigned c : flagged) listed += format(" %u", c);
    ctx.note(format("chirps flagged NO_BUFFER:%s", listed.empty() ? " none" : listed.c_str()));
    ctx.check(flagged == planned, "NO_BUFFER chirps other than every fourth chirp of the run");
  } else {
    for (const SeenFrame& frame : seen) {
      const uint32_t no_buffer = frame.report.chirps & 0xffff;
      ctx.check(no_buffer == per_frame / 4,
                format("frame %u: %u chirps without a buffer half, every fourth chirp (%u) expected",
                       frame.schedule.frame, no_buffer, per_frame / 4));
    }
  }
  ctx.check(total.overrun_chirps == planned.size(),
            format("%u CHIRP_OVERRUN events, %zu expected", total.overrun_chirps, planned.size()));
}

// FRAME REPORTS ACROSS GENERATIONS

// Every interrupt seen on irq, with the registers it names, read at once
// in one burst of accesses and then cleared by writing back the bits read
class IrqLog {
 public:
  struct Entry {
    harness::AxilHandle status;
    harness::AxilHandle start_number;
    harness::AxilHandle start_gen;
    harness::AxilHandle frame_status;
    harness::AxilHandle frame_number;
    harness::AxilHandle time_lo;
    harness::AxilHandle time_hi;
    harness::AxilHandle acq_cycles;
    harness::AxilHandle list_frame;
    harness::AxilHandle list_count;
    int64_t cycle = 0;
    bool read() const { return acq_cycles && acq_cycles->done && (!list_count || list_count->done); }
    uint64_t time() const { return time_lo->data | (uint64_t(time_hi->data) << 32); }
  };

  IrqLog(Device& device, uint32_t mask) : device_(device), mask_(mask) {
    device.sim().on_core_rise([this] { step(); });
  }
  const std::vector<Entry>& entries() const { return entries_; }

 private:
  void step() {
    Device& dut = device_;
    if (clear_) {
      if (!clear_->done) return;
      clear_.reset();
    }
    if (pending_) {
      if (!entries_.back().read()) return;
      clear_ = dut.host.post_write(reg::kIrqStatus, entries_.back().status->data & mask_);
      pending_ = false;
      return;
    }
    if (!dut.top().irq || dut.core_in_reset()) return;
    Entry entry;
    entry.cycle = dut.sim().core_cycle();
    entry.status = dut.host.post_read(reg::kIrqStatus);
    entry.start_number = dut.host.post_read(reg::kStartNumber);
    entry.start_gen = dut.host.post_read(reg::kStartGen);
    entry.frame_status = dut.host.post_read(reg::kFrameStatus);
    entry.frame_number = dut.host.post_read(reg::kFrameNumber);
    entry.time_lo = dut.host.post_read(reg::kFrameTimeLo);
    entry.time_hi = dut.host.post_read(reg::kFrameTimeHi);
    entry.acq_cycles = dut.host.post_read(reg::kAcqCycles);
#if defined(CTG_BUILD_FULL)
    entry.list_frame = dut.host.post_read(reg::kListFrame);
    entry.list_count = dut.host.post_read(reg::kListCount);
#endif
    entries_.push_back(entry);
    pending_ = true;
  }

  Device& device_;
  uint32_t mask_;
  std::vector<Entry> entries_;
  bool pending_ = false;
  harness::AxilHandle clear_;
};

// Three generations of two frames each in one run, each APPLY written while
// the second frame of the generation before runs, so it is adopted at the
// next boundary. The generations differ in slots, loops, decimation, range
// selection, profiles, dither and period, and in the full build in their
// cube and list bases, so nothing is written twice by one client.
std::vector<model::Config> generation_configs(std::mt19937_64& random) {
  std::vector<model::Config> configs;
  model::Config first = reduced_config(random);
  first.num_slots = 2;
  first.log2_chirps = 4;
  first.log2_fft = 7;
  first.decim = 0;
  first.range_shift = 7;
  first.bin_count = 64;
  first.first_bin = 8;
  configs.push_back(first);

  model::Config second = reduced_config(random);
  second.num_slots = 1;
  second.log2_chirps = 5;
  second.log2_fft = 7;
  second.decim = 1;
  second.dither_seed = uint16_t(first.dither_seed ^ 0x5a5a);
  second.range_shift = 7;
  second.bin_count = 96;
  second.first_bin = 30;
  configs.push_back(second);

  model::Config third = reduced_config(random);
  third.num_slots = 3;
  third.log2_chirps = 4;
  third.log2_fft = 7;
  third.decim = 0;
  third.dither_en = false;
  third.range_shift = 7;
  third.bin_count = 128;
  third.first_bin = 0;
  configs.push_back(third);

  for (size_t g = 0; g < configs.size(); ++g) {
    model::Config& config = configs[g];
    const unsigned window = config.fft_size() * config.decimation();
    for (model::Profile& profile : config.profile) {
      profile.idle = uint16_t(std::max<unsigned>(profile.idle, 24));
      profile.ramp_len = uint16_t(profile.adc_start + window + draw(random, 0, 9));
      profile.tx_lead = uint16_t(std::min<unsigned>(profile.tx_lead, profile.idle));
    }
    config.frame_period = uint32_t(longest_frame(config) + 40);
    config.frame_limit = g + 1 == configs.size() ? 2 : 0;
    const uint64_t offset = 0x0100000000ull * (g + 1);
    for (int b = 0; b < 2; ++b) {
      config.cube_mant[b] += offset;
      config.cube_exp[b] += offset;
      config.list_base[b] += offset;
    }
  }
  return configs;
}

#if defined(CTG_BUILD_FULL)
model::BackendConfig generation_backend(const model::Config& config) {
  model::BackendConfig backend = backend_of(config);
  backend.doppler_shift = std::min<unsigned>(backend.doppler_shift, config.log2_chirps + 1);
  for (int b = 0; b < 2; ++b) backend.list_base[b] = config.list_base[b];
  return backend;
}
#endif

void frame_reports(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
#if !defined(CTG_BUILD_FULL)
  dut.stream.set_ready_percent(80);
#endif

  const std::vector<model::Config> configs = generation_configs(random);
  const unsigned per_generation = 2;
  const unsigned frames = unsigned(configs.size()) * per_generation;
  for (size_t g = 0; g < configs.size(); ++g)
    ctx.note(format("generation %zu: S %u, Nc %u, D %u, bins %u+%u, dither %d seed 0x%04x, FRAME_PERIOD %u", g + 1,
                    configs[g].num_slots, configs[g].chirps_per_slot(), configs[g].decimation(), configs[g].first_bin,
                    configs[g].bin_count, configs[g].dither_en, configs[g].dither_seed, configs[g].frame_period));

  // The scene source follows the configuration at each frame start
  const scene::Scene scene = random_scene(random, configs[0], false);
  auto source = std::make_shared<harness::SceneSource>(scene, configs[0]);
  dut.adc.set_source(source);
  int starts = 0;
  dut.mmic.on_cycle([&](int64_t, const model::MmicOutputs& value) {
    if (!value.sync_out) return;
    const unsigned generation = std::min<unsigned>(unsigned(starts++) / per_generation, unsigned(configs.size()) - 1);
    source->set_config(configs[generation]);
  });

  uint32_t mask = reg::kIrqFrameStart | reg::kIrqFrameDone;
#if defined(CTG_BUILD_FULL)
  mask |= reg::kIrqDetections;
  std::vector<model::BackendConfig> backends;
  for (const model::Config& config : configs) backends.push_back(generation_backend(config));
#endif
  IrqLog log(dut, mask);
  dut.host.write(reg::kIrqEnable, mask);

  // First generation, then each next one while the generation before
  // runs its second frame
  std::vector<int64_t> apply_cycles;
  for (size_t g = 0; g < configs.size(); ++g) {
    if (g > 0) {
      wait_frame_starts(dut, per_generation * g, 8 * int64_t(configs[g - 1].frame_period) + 1000);
      dut.host.poll(reg::kGeneration, 0xff00, uint32_t(g) << 8, 400000,
                    format("generation %zu to be committed", g));
    }
    program(dut, configs[g]);
#if defined(CTG_BUILD_FULL)
    program_backend(dut, backends[g]);
    if (g == 0) write_backend_tables(dut, backends[g]);
#endif
    harness::AxilHandle commit = post_apply(dut);
    dut.host.wait(commit);
    apply_cycles.push_back(commit->response_cycle);
    if (g == 0) wait_frame_starts(dut, 1, 1000);
  }

  model::MasterRun run(frame_starts(dut)[0], 0, time_bus(dut));
  std::vector<model::FrameSchedule> schedule;
  std::vector<uint8_t> generation_of;
  for (unsigned k = 0; k < frames; ++k) {
    generation_of.push_back(uint8_t(k / per_generation + 1));
    schedule.push_back(run.next(configs[k / per_generation], generation_of.back()));
  }
  for (size_t g = 1; g < configs.size(); ++g) {
    const int64_t boundary = sim.core_cycle_at(sim.adc_edge(schedule[per_generation * g].start));
    ctx.check(boundary - apply_cycles[g] >= 96,
              format("APPLY of generation %zu answered %lld core cycles before its boundary, 96 needed", g + 1,
                     (long long)(boundary - apply_cycles[g])));
  }

  // Until the last frame's report, and in the full build its list
  wait_adc_cycle(sim, schedule.back().last_end + 8);
  auto seen_done = [&](uint32_t bit, uint32_t frame) {
    for (const IrqLog::Entry& entry : log.entries()) {
      if (!entry.read() || !(entry.status->data & bit)) continue;
      const uint32_t number = bit == reg::kIrqDetections ? entry.list_frame->data : entry.frame_number->data;
      if (number == frame) return true;
    }
    return false;
  };
  const uint32_t last = frames - 1;
  sim.run_until(
      [&] {
        return seen_done(reg::kIrqFrameDone, last) &&
               (kBuild == model::Build::kHead || seen_done(reg::kIrqDetections, last));
      },
      4000000, "the last frame's reports");
  sim.run_adc_cycles(int64_t(configs.back().frame_period) + 200);
  check_schedule(ctx, dut, schedule, schedule.front().start - 1, schedule.back().last_end + 8, "MMIC event schedule");
  ctx.check(frame_starts(dut).size() == frames,
            format("%zu frame starts, %u expected with FRAME_LIMIT 2 in the last generation", frame_starts(dut).size(),
                   frames));

  // Registers at each interrupt
  std::vector<uint32_t> started, done, listed;
  for (const IrqLog::Entry& entry : log.entries()) {
    if (!entry.read()) continue;
    const uint32_t bits = entry.status->data;
    if (bits & reg::kIrqFrameStart) {
      const uint32_t k = entry.start_number->data;
      const uint32_t generation = entry.start_gen->data & 0xff;
      ctx.check(k == started.size() && k < frames && generation == generation_of[k],
                format("FRAME_START at cycle %lld: START_NUMBER %u, START_GEN %u; frame %zu of generation %d expected",
                       (long long)entry.cycle, k, generation, started.size(),
                       started.size() < frames ? int(generation_of[started.size()]) : -1));
      started.push_back(k);
    }
    if (bits & reg::kIrqFrameDone) {
      const uint32_t k = entry.frame_number->data;
      const uint32_t status = entry.frame_status->data;
      const bool known = k == done.size() && k < frames;
      uint32_t want = reg::kFrameValid;
      if (known) {
        want |= generation_of[k];
        if (kBuild == model::Build::kFull && (k % 2)) want |= reg::kFrameBufferB;
      }
      const uint32_t compared = reg::kFrameValid | reg::kFrameGenMask | reg::kFrameBufferB | reg::kFrameChirpOverrun |
                                reg::kFrameFrameOverrun | reg::kFrameBad | reg::kFrameDropped | reg::kFrameAborted;
      const uint64_t time = entry.time();
      const uint64_t want_time = known ? schedule[k].timestamp : 0;
      ctx.check(known && (status & compared) == want && time == want_time,
                format("FRAME_DONE at cycle %lld: FRAME_NUMBER %u, FRAME_STATUS 0x%04x, FRAME_TIME %llu; frame %zu "
                       "with 0x%04x and %llu expected",
                       (long long)entry.cycle, k, status, (unsigned long long)time, done.size(), want,
                       (unsigned long long)want_time));
      if (known) {
        // ACQ_CYCLES spans at least the frame's first ramp to its last sample
        const model::ChirpEvent& chirp = schedule[k].chirps.back();
        const int64_t span = (chirp.window + int64_t(chirp.window_len) - schedule[k].first_ramp) * Sim::kAdcPeriod /
                             Sim::kCorePeriod;
        const uint32_t acq = entry.acq_cycles->data;
        ctx.check(int64_t(acq) >= span - 16 && int64_t(acq) <= span + 200000,
                  format("frame %u: ACQ_CYCLES %u, the acquisition spans %lld core cycles", k, acq, (long long)span));
      }
      done.push_back(k);
    }
    if (bits & reg::kIrqDetections) {
      const uint32_t k = entry.list_frame->data;
      ctx.check(k == listed.size() && k < frames,
                format("DETECTIONS at cycle %lld: LIST_FRAME %u, frame %zu expected", (long long)entry.cycle, k,
                       listed.size()));
      listed.push_back(k);
    }
  }
  ctx.note(format("%zu FRAME_START, %zu FRAME_DONE and %zu DETECTIONS interrupts read", started.size(), done.size(),
                  listed.size()));
  ctx.check(started.size() == frames && done.size() == frames, "not every frame raised FRAME_START and FRAME_DONE");

  // Records against the model, frame by frame under its own generation
  model::FrameModel frame_model(kBuild);
  Expected want;
  for (unsigned k = 0; k < frames; ++k) {
    const Expected part = model_frames(frame_model, configs[k / per_generation], {schedule[k]}, dut);
    want.chirps.insert(want.chirps.end(), part.chirps.begin(), part.chirps.end());
    want.frames.insert(want.frames.end(), part.frames.begin(), part.frames.end());
  }
#if defined(CTG_BUILD_FULL)
  ctx.check(listed.size() == frames, format("%zu lists reported, %u expected", listed.size(), frames));
  for (unsigned k = 0; k < frames; ++k) {
    const BackendFrame expected = backend_frame(backends[k / per_generation], want, k);
    compare_write_back(ctx, dut, expected);
    compare_list(ctx, dut, expected, false);
    const harness::DetectionList seen =
        harness::read_list(dut.memory.storage(), expected.list_base, unsigned(expected.result.list.size()));
    ctx.check(seen.header.frame == k && seen.header.generation == generation_of[k] &&
                  seen.header.timestamp == schedule[k].timestamp,
              format("list header of frame %u: %s", k, seen.header.describe().c_str()));
  }
  check_bursts(ctx, dut);
#else
  compare_stream(ctx, dut, want, 0);
  const auto streamed = stream_generations(ctx, dut);
  for (unsigned k = 0; k < frames; ++k) {
    auto it = streamed.find(k);
    ctx.check(it != streamed.end() && it->second == generation_of[k],
              format("frame %u: stream generation %d, %u expected", k, it == streamed.end() ? -1 : int(it->second),
                     generation_of[k]));
  }
#endif
  const uint32_t generation = dut.host.read(reg::kGeneration);
  ctx.check(generation == 0x030303, format("GENERATION 0x%06x after the run, 0x030303 expected", generation));
}

// CLEARS AGAINST EVENTS

// W1C writes of FRAME_START and FRAME_DONE back to back over 32 frames. An event that meets a
// clear in its own cycle must still set its bit, so every event shows as a
// rise of irq, and nothing else does.
void clears_meet_events(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 2.1e6, -14.0));
  model::Config config = small_config(random);
  config.frame_period += 2000;
  const unsigned frames = 32;
  config.frame_limit = frames;
  const uint32_t mask = reg::kIrqFrameStart | reg::kIrqFrameDone;

  std::vector<int64_t> rises;
  bool irq_before = false;
  sim.on_core_rise([&] {
    const bool irq = dut.top().irq;
    if (irq && !irq_before) rises.push_back(sim.core_cycle());
    irq_before = irq;
  });
  program(dut, config);
  dut.host.write(reg::kIrqStatus, 0x1f);
  dut.host.write(reg::kIrqEnable, mask);
  // No valid delay and ready always high, so a clear lands every few cycles
  dut.host.set_delays(0, 100);
  bool clearing = true;
  int64_t clears = 0;
  sim.on_core_rise([&] {
    if (!clearing || !dut.host.idle()) return;
    dut.host.post_write(reg::kIrqStatus, mask);
    ++clears;
  });
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto schedule = master_frames(config, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));
  wait_adc_cycle(sim, schedule.back().last_end + 8);
  sim.run_core_cycles(40000);
  clearing = false;
  sim.run_until([&] { return dut.host.idle(); }, 1000, "the last clear");
  dut.host.set_delays(3, 70);
  sim.run_core_cycles(8);
  check_schedule(ctx, dut, schedule, schedule.front().start - 1, schedule.back().last_end + 8, "MMIC event schedule");

  // One rise shortly after each first ramp, one for each frame end, and no other
  size_t start_rises = 0;
  for (const model::FrameSchedule& frame : schedule) {
    const int64_t ramp = sim.core_cycle_at(sim.adc_edge(frame.first_ramp));
    const auto count = std::count_if(rises.begin(), rises.end(),
                                     [&](int64_t cycle) { return cycle > ramp && cycle <= ramp + 400; });
    ctx.check(count == 1, format("frame %u: %lld rises of irq within 400 core cycles of its first ramp", frame.frame,
                                 (long long)count));
    start_rises += size_t(count);
  }
  const FrameReport report = read_frame_report(dut);
  ctx.note(format("%lld clears written, %zu rises of irq, %zu of them at a FRAME_START; last frame %u, FRAME_STATUS "
                  "0x%04x",
                  (long long)clears, rises.size(), start_rises, report.number, report.status));
  ctx.check(rises.size() == 2 * size_t(frames),
            format("%zu rises of irq for %u FRAME_START and %u FRAME_DONE events", rises.size(), frames, frames));
  ctx.check(report.number == frames - 1 && (report.status & reg::kFrameValid), "the last frame was not reported");
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == 0, format("ERR_STATUS 0x%03x", errors));
}

#if defined(CTG_BUILD_FULL)

// FULL LIST WITH ANGLES

constexpr uint32_t kAoaCtrl = 0x340;
constexpr uint32_t kAoaGrid = 0x344;
constexpr unsigned kTableCalibration = 4;
constexpr unsigned kTableStep = 7;

// Steering vectors of an AZ_COUNT by EL_COUNT grid over the scene's array
// (receiver r at (0.5 (r % 4), 0.5 (r / 4)), transmitter t at
// (2 (t % 6), 2 (t / 6)) wavelengths), u_x over -0.75 to 0.75 and u_z over
// -0.5 to 0.5
void grid_steering(model::BackendConfig& backend) {
  backend.steering.assign(model::kSteeringEntries, 0);
  for (unsigned el = 0; el < backend.el_count; ++el)
    for (unsigned az = 0; az < backend.az_count; ++az) {
      const double ux = (az + 0.5) * 1.5 / backend.az_count - 0.75;
      const double uz = (el + 0.5) * 1.0 / backend.el_count - 0.5;
      for (unsigned t = 0; t < backend.num_slots; ++t)
        for (unsigned r = 0; r < 16; ++r) {
          const scene::Position tx = scene::transmitter_position(int(t));
          const scene::Position rx = scene::receiver_position(int(r));
          const double phase = 2.0 * M_PI * ((tx.x + rx.x) * ux + (tx.z + rx.z) * uz);
          const int i = int(std::floor(32767.0 * std::cos(phase) + 0.5));
          const int q = int(std::floor(32767.0 * std::sin(phase) + 0.5));
          backend.steering[size_t(el * backend.az_count + az) * model::kVirtualChannels + 16 * t + r] =
              model::complex_word(i, q);
        }
    }
}

// Tables 4 to 7 for the vectors and channels in use, every write taken
void write_angles(TestContext& ctx, Device& device, const model::BackendConfig& backend) {
  device.host.write(kAoaCtrl, (backend.aoa_enable ? 1u : 0u) | (backend.beam_shift << 8));
  device.host.write(kAoaGrid, backend.az_count | (backend.el_count << 16));
  unsigned refused = 0;
  auto put = [&](uint32_t value) { refused += device.host.write_response(reg::kTableData, value) != reg::kOkay; };
  device.host.write(reg::kTableAddr, kTableCalibration << 16);
  for (uint32_t word : backend.calibration) put(word);
  for (unsigned a = 0; a < backend.vectors(); ++a) {
    device.host.write(reg::kTableAddr, (model::Angle::steering_table(a) << 16) | model::Angle::steering_index(a, 0));
    for (unsigned v = 0; v < 16 * backend.num_slots; ++v) put(backend.steering_word(a, v));
  }
  device.host.write(reg::kTableAddr, kTableStep << 16);
  for (uint16_t step : backend.tdm_step) put(step);
  ctx.check(refused == 0, format("%u angle table writes refused before the run", refused));
}

// N = R = 1,024, two slots of 16 loops, both CFAR arms off over noise, so
// far more than 1,024 cells are local maxima and the list is full. An 8 by
// 4 grid gives every record azimuth and elevation neighbours on both sides
// somewhere in the list, and the second slot's TDM step is applied.
void full_list_angles(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config front = backend_front(random, 2, 4, 10, 1024);
  for (unsigned t = 0; t < unsigned(model::kSlots); ++t) {
    front.slot[t].tx_enable = uint16_t(1u << t);
    front.slot[t].profile = 0;
    std::fill(std::begin(front.slot[t].phase), std::end(front.slot[t].phase), 0);
  }
  model::BackendConfig backend = backend_of(front);
  backend.range_mode = model::kCfarOff;
  backend.doppler_mode = model::kCfarOff;
  backend.doppler_shift = 2;
  backend.nci_shift = 0;
  backend.list_depth = 1024;
  backend.aoa_enable = true;
  backend.beam_shift = 16;
  backend.az_count = 8;
  backend.el_count = 4;
  for (uint32_t& word : backend.calibration)
    word = model::complex_word(int(16384 - random() % 2048), int(random() % 2048) - 1024);
  grid_steering(backend);
  backend.tdm_step.fill(0);
  for (unsigned t = 0; t < backend.num_slots; ++t)
    backend.tdm_step[t] = uint16_t(std::lround(65536.0 * t / (backend.chirps() * backend.num_slots)) & 0xffff);
  const std::string rule = backend.check();
  if (!rule.empty()) throw Failure("setting breaks a rule of the model: " + rule);

  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  scene.noise_on = true;
  scene.noise_dbfs = -35.0;
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  const FullRun run = full_frames(bench, front, scene, 1, 0, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
    write_angles(ctx, device, backend);
  });
  const BackendFrame expected = backend_frame(backend, run.expected, 0);
  const model::BackendResult& model_list = expected.result;
  size_t with_angles = 0;
  std::set<std::pair<unsigned, unsigned>> peaks;
  for (const model::Detection& detection : model_list.list) {
    peaks.insert({detection.azimuth, detection.elevation});
    with_angles += detection.azimuth != 0 || detection.elevation != 0;
  }
  ctx.note(format("model: %zu records, %u overwritten, %zu of them off beam (0, 0), %zu grid cells hold a peak",
                  model_list.list.size(), model_list.overwritten, with_angles, peaks.size()));
  ctx.check(model_list.list.size() == 1024 && model_list.overwritten > 0,
            "the model's list is not full with overwrites, so the case does not test a full list");
  ctx.check(2 * peaks.size() >= size_t(backend.vectors()), "the model's peaks reach fewer than half the grid cells");

  const int64_t frame_core = int64_t(front.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
  wait_list(dut, 0, 4 * frame_core + 8000000);
  compare_write_back(ctx, dut, expected);
  compare_list(ctx, dut, expected, true);
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == (1u << reg::err::kListOverflow),
            format("ERR_STATUS 0x%03x, LIST_OVERFLOW alone expected", errors));
}

// RELEASES AGAINST OWNERSHIP CHANGES

// CUBE_HOLD set and CUBE_RELEASE of both buffers written back to back over
// six frames through the back end. A release acts only on a buffer kept for
// software, also in the cycle a frame or its back end ends, so no buffer is
// freed under the front end or the back end. Every frame is done and none
// dropped, and each frame's map and list equal the model. The cube is
// written again by later frames, so the map stands for its contents.
void releases_meet_ends(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 2, 4, 7, 64);
  const unsigned frames = 6;
  const model::BackendConfig backend = backend_of(config);
  const scene::Scene scene = random_scene(random, config, false);
  harness::RdMonitor::instance().clear();

  bool releasing = true;
  int64_t releases = 0;
  sim.on_core_rise([&] {
    if (!releasing || !dut.host.idle() || dut.core_in_reset()) return;
    dut.host.post_write(reg::kCubeRelease, 3);
    ++releases;
  });
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  model::Config run = config;
  run.frame_limit = frames;
  program(dut, run);
  program_backend(dut, backend);
  write_backend_tables(dut, backend);
  harness::AxilHandle start = dut.host.post_write(reg::kCtrl, reg::kRun | reg::kApply | reg::kCubeHold);
  dut.host.wait(start);
  wait_frame_starts(dut, 1, 1000);
  const auto schedule = master_frames(run, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));

  // Each list as its DETECTIONS comes, before a later frame on the same
  // buffer writes its list again
  model::FrameModel frame_model(model::Build::kFull);
  size_t cell = 0;
  const int64_t frame_core = int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
  for (unsigned k = 0; k < frames; ++k) {
    wait_list(dut, k, 4 * frame_core + 400000);
    const Expected front = model_frames(frame_model, run, {schedule[k]}, dut);
    const BackendFrame expected = backend_frame(backend, front, k);
    cell = compare_rd_map(ctx, expected, cell);
    size_t wrong = 0;
    for (const model::CubeWrite& write : expected.list)
      for (size_t b = 0; b < write.data.size(); ++b)
        wrong += dut.memory.storage().byte(write.address + b) != write.data[b];
    const harness::DetectionList seen =
        harness::read_list(dut.memory.storage(), expected.list_base, unsigned(expected.result.list.size()));
    ctx.check(wrong == 0, format("frame %u: %zu list bytes differ from the model; header seen: %s", k, wrong,
                                 seen.header.describe().c_str()));
  }
  wait_backend_idle(dut, 400000);
  releasing = false;
  sim.run_until([&] { return dut.host.idle(); }, 1000, "the last release");

  const uint32_t dropped = read_err_count(dut, reg::err::kFrameDropped);
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  const FrameReport report = read_frame_report(dut);
  ctx.note(format("%lld releases written, FRAME_DROPPED %u, ERR_STATUS 0x%03x, CUBE_STATUS 0x%x", (long long)releases,
                  dropped, errors, cubes));
  ctx.check(dropped == 0 && errors == 0, "a frame dropped or an error raised under releases");
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x once the back end is idle, the last releases after it", cubes));
  ctx.check(report.number == frames - 1 && (report.status & 0xff00) == reg::kFrameValid + reg::kFrameBufferB,
            format("last frame %u, FRAME_STATUS 0x%04x", report.number, report.status));
}

// ABORT WITH DOPPLER READS IN FLIGHT

// Reads answered 2,000 cycles late, so the Doppler fetch keeps 16 reads
// outstanding and its next requests wait inside the core. ABORT is written
// at eight offsets into DOPPLER, one frame each, and each abort must
// complete with nothing outstanding and no traffic after it. A clean frame
// follows each abort and is compared in full.
void abort_fetch_in_flight(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 2, 4, 7, 64);
  const model::BackendConfig backend = backend_of(config);
  const scene::Scene scene = random_scene(random, config, false);
  const int64_t frame_core = int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
  const int64_t budget = 4 * frame_core + 400000;
  const int64_t offsets[] = {40, 300, 700, 1500, 2600, 4000, 6500, 9000};

  dut.memory.set_read_latency(2000);
  model::Config run_config = config;
  run_config.frame_limit = 1;
  model::FrameModel frame_model(model::Build::kFull);
  const FullRun first = full_frames(bench, config, scene, 1, 0, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
  });
  model_frames(frame_model, run_config, first.frames, dut);
  uint32_t number = 1;
  // A run that ended at FRAME_LIMIT keeps RUN set, and only RUN seen clear
  // and then set again starts the next one
  auto next_frame = [&]() {
    const size_t before = frame_starts(dut).size();
    if (dut.host.read(reg::kCtrl) & reg::kRun) {
      dut.host.write(reg::kCtrl, 0);
      dut.host.poll(reg::kStatus, reg::kRunning, 0, 4000, "STATUS.RUNNING to clear");
      sim.run_adc_cycles(16);
    }
    dut.host.write(reg::kCtrl, reg::kRun);
    wait_frame_starts(dut, before + 1, 1000);
    const auto schedule =
        master_frames(run_config, frame_starts(dut)[before], number++, 1, first.generation, time_bus(dut));
    wait_adc_cycle(sim, schedule.back().last_end + 8);
    return model_frames(frame_model, run_config, schedule, dut);
  };

  for (size_t k = 0; k < std::size(offsets); ++k) {
    if (k > 0) next_frame();
    dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseDoppler, budget, "the DOPPLER phase", 8);
    sim.run_core_cycles(offsets[k]);
    const int64_t in_flight = dut.memory.outstanding_reads();
    harness::AxilHandle abort = dut.host.post_write(reg::kCtrl, reg::kAbort);
    dut.host.wait(abort);
    const int64_t written = abort->response_cycle;
    const int64_t limit = sim.core_cycle() + 200000;
    while ((dut.host.read(reg::kCtrl) & reg::kAbort) && sim.core_cycle() < limit) sim.run_core_cycles(16);
    const int64_t done = sim.core_cycle();
    if (done >= limit) {
      ctx.check(false, format("offset %lld: CTRL.ABORT still set 200,000 cycles after the write, %lld reads and %lld "
                              "writes outstanding, %zu reads issued, STATUS 0x%x, BE_STATUS 0x%x",
                              (long long)offsets[k], (long long)dut.memory.outstanding_reads(),
                              (long long)dut.memory.outstanding_writes(), dut.memory.reads().size(),
                              dut.host.read(reg::kStatus), dut.host.read(reg::kBeStatus)));
      return;
    }
    const int64_t reads_left = dut.memory.outstanding_reads();
    const int64_t writes_left = dut.memory.outstanding_writes();
    const size_t reads = dut.memory.reads().size();
    const size_t writes = dut.memory.bursts().size();
    sim.run_core_cycles(20000);
    const uint32_t phase = dut.host.read(reg::kBeStatus);
    const uint32_t cubes = dut.host.read(reg::kCubeStatus);
    const bool detections = dut.host.read(reg::kIrqStatus) & reg::kIrqDetections;
    ctx.note(format("offset %5lld: %2lld reads outstanding at ABORT, ABORT_BUSY cleared %lld cycles after the write",
                    (long long)offsets[k], (long long)in_flight, (long long)(done - written)));
    ctx.check(in_flight > 0, format("offset %lld: no read outstanding at ABORT", (long long)offsets[k]));
    ctx.check(reads_left == 0 && writes_left == 0 && dut.memory.reads().size() == reads &&
                  dut.memory.bursts().size() == writes,
              format("offset %lld: %lld reads and %lld writes outstanding at the end of the abort, or traffic after it",
                     (long long)offsets[k], (long long)reads_left, (long long)writes_left));
    ctx.check(phase == 0 && cubes == 0 && !detections,
              format("offset %lld: BE_STATUS 0x%x, CUBE_STATUS 0x%x, DETECTIONS %d after the abort",
                     (long long)offsets[k], phase, cubes, detections));

    // A clean frame through the back end
    dut.memory.storage().clear_counts();
    dut.memory.clear_log();
    harness::RdMonitor::instance().clear();
    const Expected front = next_frame();
    const BackendFrame expected = backend_frame(backend, front, number - 1);
    wait_list(dut, number - 1, budget);
    compare_write_back(ctx, dut, expected);
    compare_rd_map(ctx, expected, 0);
    compare_list(ctx, dut, expected, true);
  }
}

#endif

}  // namespace

#if defined(CTG_BUILD_FULL)

// ABORT at eight offsets into DOPPLER with the fetch's reads outstanding and
// its next requests waiting
CTG_TEST(full_abort_with_doppler_reads_in_flight) { abort_fetch_in_flight(ctx); }

// CUBE_RELEASE back to back under CUBE_HOLD over six frames and their back
// ends
CTG_TEST(full_cube_releases_meet_ends) { releases_meet_ends(ctx); }

// Interrupt clears against FRAME_START and FRAME_DONE
CTG_TEST(full_irq_clears_meet_events) { clears_meet_events(ctx); }

// A full list of 1,024 detections with angle fields on an 8 by 4 grid
CTG_TEST(full_list_1024_angles_grid) { full_list_angles(ctx); }

// Peak ADC beat rate into the cube without a stall
CTG_TEST(full_peak_beat_rate) { peak_rate(ctx, false); }

// The same with one 300 us stall of AW and W
CTG_TEST(full_peak_beat_rate_write_stall) { peak_rate(ctx, true); }

// Frame numbers, generations and timestamps in the registers and the list
// headers over three generations of one run
CTG_TEST(full_frame_reports_across_generations) { frame_reports(ctx); }

#else

// Interrupt clears against FRAME_START and FRAME_DONE
CTG_TEST(stream_irq_clears_meet_events) { clears_meet_events(ctx); }

// Peak ADC beat rate onto the stream without a stall
CTG_TEST(stream_peak_beat_rate) { peak_rate(ctx, false); }

// The same with one 300 us tready stall
CTG_TEST(stream_peak_beat_rate_stall) { peak_rate(ctx, true); }

// Frame numbers, generations and timestamps in the registers and the packet
// headers over three generations of one run
CTG_TEST(stream_frame_reports_across_generations) { frame_reports(ctx); }

#endif

}  // namespace ctg::tests
