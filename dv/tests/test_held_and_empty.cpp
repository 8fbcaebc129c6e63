#include <algorithm>
#include <cmath>
#include <map>

#include "backend_check.h"
#include "backlog.h"

namespace ctg::tests {

#if defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

constexpr uint32_t kBackendBusy = reg::kBePhaseMask | reg::kBeQueuedA | reg::kBeQueuedB;

unsigned draw(std::mt19937_64& random, unsigned low, unsigned high) {
  return low + unsigned(random() % (high - low + 1));
}

uint64_t cube_records(const model::Config& config) {
  return uint64_t(config.bin_count / 2) * config.num_slots * config.chirps_per_slot();
}

// Buffer whose mantissa or exponent plane holds an address, -1 for none
int cube_buffer(const model::Config& config, uint64_t address) {
  const uint64_t records = cube_records(config);
  for (unsigned b = 0; b < 2; ++b) {
    if (address >= config.cube_mant[b] && address < config.cube_mant[b] + records * model::kRecordBytes) return int(b);
    if (address >= config.cube_exp[b] && address < config.cube_exp[b] + records) return int(b);
  }
  return -1;
}

// Pair, slot and loop of a cube address of a buffer
std::string cube_place(const model::Config& config, unsigned buffer, uint64_t address) {
  const bool exponent = address >= config.cube_exp[buffer] && address < config.cube_exp[buffer] + cube_records(config);
  const uint64_t index = exponent ? address - config.cube_exp[buffer]
                                  : (address - config.cube_mant[buffer]) / model::kRecordBytes;
  const unsigned loop = unsigned(index % config.chirps_per_slot());
  const unsigned slot = unsigned(index / config.chirps_per_slot() % config.num_slots);
  const unsigned pair = unsigned(index / config.chirps_per_slot() / config.num_slots);
  return format("%s of pair %u, slot %u, loop %u (chirp %u)", exponent ? "exponent" : "record", pair, slot, loop,
                loop * config.num_slots + slot);
}

// DROPPED FRAMES

// Frame 0 of the round is written whole, AW and W are held low from the
// middle of frame 1 until 6 to 7 us before the first ramp start of the
// round's last frame, and CUBE_HOLD is set when they are released. Frames
// from 3 on find their buffer still written by frame 1 or 2 and are
// dropped, and buffers A and B must keep what frames 1 and 2 delivered.
void dropped_round(TestContext& ctx, Bench& bench, const model::Config& base, const scene::Scene& scene,
                   unsigned frames) {
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  std::mt19937_64& random = sim.random();
  model::Config config = base;
  config.frame_limit = frames;
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  for (unsigned e = 0; e < reg::kErrors; ++e) dut.host.write(reg::err_count(e), 0);
  dut.host.write(reg::kSkippedChirps, 0);
  dut.host.write(reg::kErrStatus, 0x1ff);

  // CUBE_HOLD falls with the APPLY write and frees what the last round kept
  const size_t before = frame_starts(dut).size();
  const uint32_t first_frame = numbered_frames(dut);
  if (dut.host.read(reg::kStatus) & reg::kConfigured) {
    dut.host.write(reg::kCtrl, reg::kApply);
    wait_commit(dut);
    dut.host.write(reg::kCtrl, reg::kRun);
  } else {
    dut.host.write(reg::kCtrl, reg::kRun | reg::kApply);
  }
  wait_frame_starts(dut, before + 1, 1000);
  const uint8_t generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  const auto schedule =
      master_frames(config, frame_starts(dut)[before], first_frame, frames, generation, time_bus(dut));

  // Stall plan
  const int64_t stall_from = sim.adc_edge(mid_frame(config, first_frame + 1, schedule[1].start));
  const int64_t lead = 6 * kMicrosecond + int64_t(random() % kMicrosecond);
  const int64_t stall_to = sim.adc_edge(schedule.back().first_ramp) - lead * Sim::kCorePeriod;
  const int64_t period = int64_t(config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
  ctx.note(format("frames %u to %u, FRAME_PERIOD %u ADC cycles for frames of %lld; AW and W low for %.1f us, "
                  "released %.2f us before frame %u's first ramp start",
                  first_frame, first_frame + frames - 1, config.frame_period, (long long)frame_length(config, 0),
                  double(stall_to - stall_from) * 1.0e6 / double(Sim::kTickHz), double(lead) / kMicrosecond,
                  schedule.back().frame));

  BacklogWatch watch(dut);
  watch.run([&] { return sim.now() >= stall_from; }, 4 * period);
  dut.memory.stall_writes((stall_to - sim.now()) / Sim::kCorePeriod);
  watch.run([&] { return sim.now() >= stall_to; }, int64_t(frames + 2) * period);
  dut.host.write(reg::kCtrl, reg::kRun | reg::kCubeHold);
  watch.run(
      [&] {
        return sim.adc_cycle() > schedule.back().last_end && watch.ended(schedule.back().frame, generation) &&
               watch.ended(schedule[1].frame, generation) && watch.ended(schedule[2].frame, generation) &&
               dut.memory.outstanding_writes() == 0;
      },
      int64_t(frames + 4) * period);
  watch.run_for(20000);

  // Frame ends
  std::vector<SeenFrame> seen = seen_frames(config, schedule);
  attach_ends(ctx, watch, seen);
  for (const SeenFrame& frame : seen) {
    const bool drop = frame.schedule.frame >= first_frame + 3;
    const std::string end = frame.end_seen ? format("FRAME_STATUS 0x%04x, FRAME_CHIRPS 0x%08x", frame.report.status,
                                                    frame.report.chirps)
                                           : std::string("end not seen");
    ctx.note(format("frame %u: %s", frame.schedule.frame, end.c_str()));
    ctx.check(frame.end_seen && (frame.end == FrameEnd::kDropped) == drop,
              format("frame %u %s", frame.schedule.frame, drop ? "not dropped" : "not done"));
  }
  const uint32_t dropped = read_err_count(dut, reg::err::kFrameDropped);
  ctx.check(dropped == frames - 3, format("ERR_COUNT[FRAME_DROPPED] %u, %u expected", dropped, frames - 3));

  // Front-end writes inside the cubes, and none into a buffer once frame 1
  // or 2, the last to take it, has ended
  model::FrameModel frame_model(model::Build::kFull);
  const Expected all = model_frames(frame_model, config, schedule, dut);
  std::multimap<uint64_t, const model::ChirpResult*> dropped_writes;
  for (const model::ChirpResult& chirp : all.chirps)
    if (chirp.status.frame >= first_frame + 3)
      for (const model::CubeWrite& write : chirp.writes)
        if (!write.exponent) dropped_writes.insert({write.address, &chirp});
  size_t outside = 0;
  size_t late = 0;
  size_t late_records = 0;
  std::map<uint32_t, size_t> carried;
  for (const harness::WriteBurst& burst : dut.memory.bursts()) {
    if (burst.id != reg::kClientFrontEnd) continue;
    const int buffer = cube_buffer(config, burst.address);
    if (buffer < 0) {
      if (outside++ < 4)
        ctx.note(format("front-end write at 0x%010llx in cycle %lld, outside both cubes",
                        (unsigned long long)burst.address, (long long)burst.address_cycle));
      continue;
    }
    const SeenFrame& owner = seen[(unsigned(buffer) ^ schedule[1].frame) & 1u ? 2 : 1];
    if (!owner.end_seen || burst.address_cycle <= owner.report.cycle) continue;
    if (late++ < 6)
      ctx.note(format("front-end write at 0x%010llx in cycle %lld, after frame %u ended on buffer %c: %s",
                      (unsigned long long)burst.address, (long long)burst.address_cycle, owner.schedule.frame,
                      'A' + buffer, cube_place(config, unsigned(buffer), burst.address).c_str()));
    late_records += burst.bytes.size() == size_t(model::kRecordBytes);
    const auto [first, last] = dropped_writes.equal_range(burst.address);
    for (auto it = first; it != last; ++it) {
      const auto& writes = it->second->writes;
      if (std::any_of(writes.begin(), writes.end(), [&](const model::CubeWrite& write) {
            return write.address == burst.address && write.data == burst.data;
          })) {
        ++carried[it->second->status.frame];
        break;
      }
    }
  }
  if (late > 0) {
    std::string text;
    for (const auto& [frame, count] : carried) text += format(", %zu of frame %u", count, frame);
    ctx.note(format("writes after the last frame on their buffer ended: %zu, of them %zu records, equal to the "
                    "model's records of a dropped frame%s",
                    late, late_records, text.empty() ? ": none" : text.c_str()));
  }
  ctx.check(outside == 0, format("%zu front-end writes outside both cubes", outside));
  ctx.check(late == 0, format("%zu front-end writes into a buffer after its last frame ended, so from a dropped frame",
                              late));
  size_t open = 0;
  for (const harness::WriteBurst& burst : dut.memory.bursts()) open += burst.response_cycle < 0;
  ctx.check(open == 0 && dut.memory.outstanding_writes() == 0,
            format("%zu write bursts never answered", open + size_t(dut.memory.outstanding_writes())));

  // Every chirp that crossed against the model
  place_skips(ctx, dut, watch, seen);
  collect_writes(ctx, dut, seen, sim.core_cycle());
  const BacklogResult result = check_backlog(ctx, dut, seen, model::Build::kFull);
  if (result.explained) check_backlog_counts(ctx, dut, result);

  // Both cubes kept, with the values the walk compared
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check((cubes & 0xf) == 0x3, format("CUBE_STATUS 0x%x, both buffers kept expected", cubes));
  check_bursts(ctx, dut);
}

// ANGLE FRAMES

// Transmitter t alone in slot t, one profile, no dither, N = 128 with
// eight bins and 16 loops, one frame a run
model::Config small_angle_front(std::mt19937_64& random, unsigned slots) {
  model::Config config = backend_front(random, slots, 4, 7, 8);
  for (unsigned t = 0; t < unsigned(model::kSlots); ++t) {
    config.slot[t].tx_enable = uint16_t(1u << t);
    config.slot[t].profile = 0;
    std::fill(std::begin(config.slot[t].phase), std::end(config.slot[t].phase), 0);
  }
  config.first_bin = 2 * draw(random, 1, 59);
  config.frame_limit = 1;
  return config;
}

uint32_t unit_word(std::mt19937_64& random, double magnitude) {
  const double phase = 2.0 * M_PI * double(random() % 4096) / 4096.0;
  return model::complex_word(int(std::lround(magnitude * std::cos(phase))),
                             int(std::lround(magnitude * std::sin(phase))));
}

// Both CFAR arms off, so every local maximum of the map is listed, and a
// 2 x 2 grid of random steering vectors with random calibration and steps
model::BackendConfig listing_angles(const model::Config& config, std::mt19937_64& random) {
  model::BackendConfig backend = backend_of(config);
  backend.range_mode = model::kCfarOff;
  backend.doppler_mode = model::kCfarOff;
  backend.os_rank = 1;
  backend.range_guard = 1;
  backend.range_train = 2;
  mean_weights(backend);
  backend.doppler_shift = 2;
  backend.nci_shift = 0;
  backend.aoa_enable = true;
  backend.beam_shift = draw(random, 14, 19);
  backend.az_count = 2;
  backend.el_count = 2;
  for (uint32_t& word : backend.calibration)
    word = unit_word(random, 16384.0 * (0.6 + 0.4 * double(random() % 1000) / 1000.0));
  backend.steering.assign(model::kSteeringEntries, 0);
  for (unsigned a = 0; a < backend.vectors(); ++a)
    for (unsigned v = 0; v < 16 * backend.num_slots; ++v)
      backend.steering[size_t(a) * model::kVirtualChannels + v] = unit_word(random, 32767.0);
  for (uint16_t& step : backend.tdm_step) step = uint16_t(random());
  return backend;
}

void write_angle_tables(TestContext& ctx, Device& device, const model::BackendConfig& backend) {
  device.host.write(reg::kAoaCtrl, (backend.aoa_enable ? 1u : 0u) | (backend.beam_shift << 8));
  device.host.write(reg::kAoaGrid, backend.az_count | (backend.el_count << 16));
  unsigned refused = 0;
  auto put = [&](uint32_t value) { refused += device.host.write_response(reg::kTableData, value) != reg::kOkay; };
  device.host.write(reg::kTableAddr, reg::kTableCalibration << 16);
  for (uint32_t word : backend.calibration) put(word);
  for (unsigned a = 0; a < backend.vectors(); ++a) {
    device.host.write(reg::kTableAddr, (model::Angle::steering_table(a) << 16) | model::Angle::steering_index(a, 0));
    for (unsigned v = 0; v < 16 * backend.num_slots; ++v) put(backend.steering_word(a, v));
  }
  device.host.write(reg::kTableAddr, reg::kTableTdmStep << 16);
  for (uint16_t step : backend.tdm_step) put(step);
  ctx.check(refused == 0, format("%u angle table writes refused with the back end idle", refused));
}

// Noise alone, with a seed of its own, so no two frames carry the same map
scene::Scene noise_scene(std::mt19937_64& random) {
  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  scene.noise_on = true;
  scene.noise_dbfs = -40.0 - double(random() % 10);
  return scene;
}

int64_t list_budget(const model::Config& config) {
  const int64_t doppler = int64_t(config.bin_count) * config.num_slots * 16 * config.chirps_per_slot() / 2;
  return 8 * int64_t(config.frame_period) + 4 * doppler + 400000;
}

// One frame of a new generation: APPLY with RUN clear, and RUN cleared and
// set again once CONFIG_APPLIED is raised. Returns the model's front end
// once the last chirp has ended.
FullRun generation_frame(TestContext& ctx, Bench& bench, const model::Config& config,
                         const model::BackendConfig& backend, const scene::Scene& scene) {
  const std::string rule = backend.check();
  if (!rule.empty()) throw Failure("setting breaks a rule of the model: " + rule);
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  program(dut, config);
  program_backend(dut, backend);
  write_backend_tables(dut, backend);
  write_angle_tables(ctx, dut, backend);
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  harness::RdMonitor::instance().clear();

  dut.host.write(reg::kIrqStatus, reg::kIrqConfigApplied);
  dut.host.write(reg::kCtrl, reg::kApply);
  dut.host.poll(reg::kIrqStatus, reg::kIrqConfigApplied, reg::kIrqConfigApplied, 400000, "CONFIG_APPLIED");
  dut.host.write(reg::kCtrl, 0);
  const size_t before = frame_starts(dut).size();
  const uint32_t frame = numbered_frames(dut);
  dut.host.write(reg::kCtrl, reg::kRun);
  wait_frame_starts(dut, before + 1, 1000);

  FullRun run;
  run.generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  run.frames = master_frames(config, frame_starts(dut)[before], frame, 1, run.generation, time_bus(dut));
  wait_adc_cycle(sim, run.frames.back().last_end + 8);
  model::FrameModel frame_model(model::Build::kFull);
  run.expected = model_frames(frame_model, config, run.frames, dut);
  return run;
}

// Read beats of a frame in the memory log, before and after its last
// write-back response, and outside its two planes
struct FrameReads {
  int64_t write_back_done = -1;
  size_t before_beats = 0;
  size_t after_beats = 0;
  size_t outside_beats = 0;
  std::string first_outside;
};

FrameReads frame_reads(Device& device, const model::BackendConfig& backend, unsigned buffer) {
  FrameReads reads;
  for (const harness::WriteBurst& burst : device.memory.bursts())
    if (burst.id == reg::kClientDoppler) reads.write_back_done = std::max(reads.write_back_done, burst.response_cycle);
  const uint64_t records = uint64_t(backend.pairs()) * backend.num_slots * backend.chirps();
  const uint64_t mant = backend.cube_mant[buffer];
  const uint64_t exp = backend.cube_exp[buffer];
  for (const harness::ReadBurstLog& read : device.memory.reads())
    for (unsigned beat = 0; beat < read.length; ++beat) {
      const uint64_t address = read.address + 32ull * beat;
      const bool inside = (address >= mant && address < mant + records * model::kRecordBytes) ||
                          (address + 32 > exp && address < exp + records);
      if (read.address_cycle > reads.write_back_done) {
        ++reads.after_beats;
      } else {
        ++reads.before_beats;
      }
      if (!inside && reads.outside_beats++ == 0)
        reads.first_outside =
            format("0x%010llx in cycle %lld", (unsigned long long)address, (long long)read.address_cycle);
    }
  return reads;
}

}  // namespace

// Two slots of 16 loops at N = 128 with 48 bins, the back end off. Frames
// 3 and 4 meet their buffers still written by frames 1 and 2 after a long
// write stall. Then a run of seven frames whose stall spans two more
// periods, so frames 3 and 5 are dropped on one buffer while chirps of
// frame 3 are still on their way, and 4 and 6 on the other.
CTG_TEST(full_dropped_frames_never_written) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  model::Config config = reduced_config(random);
  config.num_slots = 2;
  config.log2_chirps = 4;
  config.log2_fft = 7;
  config.decim = 0;
  config.dither_en = false;
  config.ifm_enable = false;
  config.range_shift = config.log2_fft;
  config.bin_count = 48;
  config.first_bin = 2 * draw(random, 0, (config.fft_size() - config.bin_count) / 2);
  for (auto& profile : config.profile) {
    profile.idle = uint16_t(draw(random, 16, 23));
    profile.tx_lead = uint16_t(draw(random, 0, profile.idle));
    profile.adc_start = uint16_t(draw(random, 0, 3));
    profile.ramp_len = uint16_t(profile.adc_start + config.fft_size() + draw(random, 0, 9));
  }
  config.frame_period = uint32_t(frame_length(config, 0) + draw(random, 5, 54));
  dropped_round(ctx, bench, config, random_scene(random, config, false), 5);
  dropped_round(ctx, bench, config, random_scene(random, config, false), 7);
}

// EMPTY LIST AND ANGLES OFF

// S of 1 or 2, Nc 16, eight bins, a 2 x 2 grid and reads answered after
// 30 cycles. Four generations of one frame each: angles on a list of every
// local maximum, a list left empty by scales of 0xFFFF on both CFAR arms,
// angles on a full list again, and a full list with angles off. Frames
// whose list has no angles to estimate may read nothing after their
// DOPPLER phase.
CTG_TEST(angle_empty_list_after_detections) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.memory.set_read_latency(30);

  const model::Config config = small_angle_front(random, draw(random, 1, 2));
  const model::BackendConfig listing = listing_angles(config, random);
  model::BackendConfig silent = listing;
  silent.range_mode = model::kCfarCa;
  silent.doppler_mode = model::kCfarCa;
  silent.range_scale = 0xffff;
  silent.doppler_scale = 0xffff;
  model::BackendConfig plain = listing;
  plain.aoa_enable = false;
  ctx.note(format("S %u, Nc 16, FIRST_BIN %u, 8 bins, BEAM_SHIFT %u", config.num_slots, config.first_bin,
                  listing.beam_shift));

  struct Round {
    const model::BackendConfig* backend;
    const char* name;
    bool empty;
  };
  for (const Round& round : {Round{&listing, "angles on", false}, Round{&silent, "empty list", true},
                             Round{&listing, "angles on", false}, Round{&plain, "angles off", false}}) {
    const model::BackendConfig& backend = *round.backend;
    const FullRun run = generation_frame(ctx, bench, config, backend, noise_scene(random));
    const uint32_t frame = run.frames[0].frame;
    const BackendFrame expected = backend_frame(backend, run.expected, frame);
    const size_t listed = expected.result.list.size();
    ctx.note(format("frame %u, %s: CFAR_CTRL 0x%03x, CFAR_SCALE 0x%08x, AOA_CTRL.ENABLE %d, %zu listed in the model",
                    frame, round.name, backend.range_mode | (backend.doppler_mode << 4) | (backend.os_rank << 8),
                    uint32_t(backend.range_scale) | (uint32_t(backend.doppler_scale) << 16), int(backend.aoa_enable),
                    listed));
    ctx.check(round.empty ? listed == 0 : listed > 0,
              format("frame %u: the model lists %zu detections, the case needs %s", frame, listed,
                     round.empty ? "none" : "some"));
    wait_list(dut, frame, list_budget(config));
    bench.sim.run_core_cycles(30000);
    compare_write_back(ctx, dut, expected);
    compare_rd_map(ctx, expected, 0);
    compare_list(ctx, dut, expected, true);

    const FrameReads reads = frame_reads(dut, backend, expected.buffer);
    const size_t due = backend.aoa_enable ? listed * (backend.num_slots + (backend.num_slots + 1) / 2) : 0;
    ctx.note(format("frame %u: %zu read beats up to the last write-back response (cycle %lld), %zu after it with "
                    "%zu due, %zu outside the cube%s%s",
                    frame, reads.before_beats, (long long)reads.write_back_done, reads.after_beats, due,
                    reads.outside_beats, reads.outside_beats ? ", the first at " : "", reads.first_outside.c_str()));
    ctx.check(reads.outside_beats == 0,
              format("frame %u: %zu read beats outside its cube", frame, reads.outside_beats));
    ctx.check(reads.after_beats == due,
              format("frame %u: %zu read beats after the DOPPLER phase, %zu due", frame, reads.after_beats, due));
    const uint32_t phase = dut.host.read(reg::kBeStatus);
    ctx.check((phase & kBackendBusy) == 0,
              format("frame %u: BE_STATUS 0x%x 30,000 cycles after DETECTIONS", frame, phase));
    ctx.check(!err_status(dut, reg::err::kAxiError) && read_err_count(dut, reg::err::kAxiError) == 0,
              format("frame %u: AXI_ERROR raised (AXI_ERR_INFO 0x%x)", frame, dut.host.read(reg::kAxiErrInfo)));
  }
}

// ABORT IN THE AOA PHASE

// S 2, Nc 16, eight bins, both CFAR arms off and a 2 x 2 grid. Three rounds
// of a frame aborted 0 to 200 cycles after BE_STATUS first reads AOA, then
// a whole frame with no reset between, whose list must equal the model
CTG_TEST(angle_abort_in_phase_then_frame) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  dut.memory.set_read_latency(58);

  const model::Config config = small_angle_front(random, 2);
  const model::BackendConfig backend = listing_angles(config, random);
  ctx.note(format("S 2, Nc 16, FIRST_BIN %u, 8 bins, BEAM_SHIFT %u", config.first_bin, backend.beam_shift));

  unsigned in_phase = 0;
  for (unsigned round = 0; round < 3; ++round) {
    // The aborted frame
    const FullRun doomed = generation_frame(ctx, bench, config, backend, noise_scene(random));
    const uint32_t frame = doomed.frames[0].frame;
    const size_t listed = backend_frame(backend, doomed.expected, frame).result.list.size();
    if (listed == 0) throw Failure(format("frame %u: no detection in the model, so no AOA phase to abort", frame));
    dut.host.write(reg::kIrqStatus, reg::kIrqDetections);
    const uint32_t list_frame = dut.host.read(reg::kListFrame);
    dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseAoa, list_budget(config), "the AOA phase", 1);
    const int64_t seen = sim.core_cycle();
    const int64_t delay = draw(random, 0, 200);
    harness::AxilHandle abort = dut.host.post_write(reg::kCtrl, reg::kAbort, 0xf, seen + delay, true);
    dut.host.wait(abort);
    const int64_t written = std::max(abort->address_cycle, abort->data_cycle);
    dut.host.poll(reg::kStatus, reg::kAbortBusy, 0, 400000, "ABORT_BUSY to fall", 1);
    const int64_t done = sim.core_cycle();
    const bool listed_anyway = (dut.host.read(reg::kIrqStatus) & reg::kIrqDetections) != 0;
    const uint32_t list_after = dut.host.read(reg::kListFrame);
    in_phase += listed_anyway ? 0 : 1;
    ctx.note(format("round %u: frame %u with %zu detections in the model, ABORT written %lld cycles after AOA was "
                    "read, ABORT_BUSY clear %lld cycles later, %s (LIST_FRAME %u, %u before)",
                    round, frame, listed, (long long)(written - seen), (long long)(done - written),
                    listed_anyway ? "its list was done first" : "no DETECTIONS", list_after, list_frame));
    ctx.check(listed_anyway || list_after == list_frame,
              format("round %u: LIST_FRAME %u after the abort, %u before, and no DETECTIONS", round, list_after,
                     list_frame));
    ctx.check(dut.memory.outstanding_reads() == 0 && dut.memory.outstanding_writes() == 0,
              format("round %u: %lld reads and %lld writes outstanding after the abort", round,
                     (long long)dut.memory.outstanding_reads(), (long long)dut.memory.outstanding_writes()));
    const uint32_t phase = dut.host.read(reg::kBeStatus);
    const uint32_t cubes = dut.host.read(reg::kCubeStatus);
    ctx.check((phase & kBackendBusy) == 0 && cubes == 0,
              format("round %u: BE_STATUS 0x%x, CUBE_STATUS 0x%x after the abort", round, phase, cubes));
    dut.host.write(reg::kIrqStatus, reg::kIrqDetections);

    // A whole frame after it
    const FullRun clean = generation_frame(ctx, bench, config, backend, noise_scene(random));
    const BackendFrame expected = backend_frame(backend, clean.expected, clean.frames[0].frame);
    ctx.check(!expected.result.list.empty(), format("frame %u: no detection in the model, the case needs some",
                                                    expected.frame));
    wait_list(dut, expected.frame, list_budget(config));
    compare_write_back(ctx, dut, expected);
    compare_rd_map(ctx, expected, 0);
    compare_list(ctx, dut, expected, true);
  }
  ctx.check(in_phase > 0, "every abort came after its frame's list was done, so none met the back end");
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == 0, format("ERR_STATUS 0x%03x", errors));
}

#endif

}  // namespace ctg::tests
