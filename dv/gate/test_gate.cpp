#include <algorithm>

#include "backend_check.h"

namespace ctg::tests {

#if !defined(CTG_BUILD_FULL)

// One frame of stream_random_scenes cut to a single slot at D = 1, so the
// netlist runs it in minutes: 16 chirps of N = 128 with dither, DC removal,
// interference mitigation and a random bin range. The schedule, the stream
// and the frame report equal the model.
CTG_TEST(gate_stream_short) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.stream.set_ready_percent(70);

  // Frame
  model::Config config = reduced_config(random);
  config.num_slots = 1;
  config.frame_period = uint32_t(longest_frame(config) + 40);

  // Front end
  config.dc_mode = unsigned(random() % 3);
  config.dc_shift = 4 + unsigned(random() % 9);
  for (int lane = 0; lane < model::kLanes; ++lane) {
    config.dc_offset_i[lane] = int16_t(int(random() % 801) - 400);
    config.dc_offset_q[lane] = int16_t(int(random() % 801) - 400);
  }
  config.ifm_enable = true;
  config.ifm_guard = unsigned(random() % 4);
  config.ifm_taper_len = unsigned(random() % 17);
  for (int k = 0; k < model::kTaperEntries; ++k) config.taper[k] = uint16_t(2048 * (k + 1) - 1 - random() % 64);
  config.window_en = true;
  hann_window(config, config.fft_size());

  // Range selection and packets
  const unsigned pairs = config.fft_size() / 2;
  config.bin_count = 2 * (1 + unsigned(random() % pairs));
  config.first_bin = 2 * unsigned(random() % ((config.fft_size() - config.bin_count) / 2 + 1));
  config.packet_pairs = 1 + unsigned(random() % 64);
  config.range_shift = config.log2_fft - 1 + unsigned(random() % 3);
  ctx.note(format("DC_MODE %u, bins %u+%u, PACKET_PAIRS %u, RANGE_SHIFT %u, taper %u guard %u", config.dc_mode,
                  config.first_bin, config.bin_count, config.packet_pairs, config.range_shift, config.ifm_taper_len,
                  config.ifm_guard));

  const scene::Scene scene = random_scene(random, config, true);
  stream_run(ctx, bench, config, scene, 1);
  check_clean(ctx, dut);
  ctx.note(format("%zu packets, %lld core cycles", dut.stream.packets().size(), (long long)bench.sim.core_cycle()));
}

#else

namespace reg = harness::reg;

// Angle registers and tables
constexpr uint32_t kAoaCtrl = 0x340;
constexpr uint32_t kAoaGrid = 0x344;
constexpr unsigned kTableCalibration = 4;
constexpr unsigned kTableStep = 7;

// Memory order of the frame's back end. The angle fetch reads the Doppler
// cube in place once every write-back response has returned, so reads up to
// the last response belong to the Doppler fetch and later ones to the angle
// fetch. Each segment of the mantissa plane is read whole by the Doppler
// fetch before its write-back starts, list writes follow the last write-back
// response, and the header follows every record response.
void check_memory_order(TestContext& ctx, Device& device, const BackendFrame& expected,
                        const model::BackendConfig& config) {
  const uint64_t mant = config.cube_mant[expected.buffer];
  const uint64_t exp = config.cube_exp[expected.buffer];
  const uint64_t segment_bytes = uint64_t(config.chirps()) * model::kRecordBytes;
  const size_t segments = size_t(config.pairs()) * config.num_slots;
  const uint64_t mant_end = mant + segment_bytes * segments;
  const uint64_t exp_end = exp + uint64_t(config.chirps()) * segments;
  const uint64_t list_end = expected.list_base + 32 + 32 * 1024;

  // Write-back and list bursts
  std::vector<int64_t> first_write(segments, INT64_MAX);
  int64_t last_write_back = -1;
  int64_t first_list = INT64_MAX;
  int64_t header = -1;
  int64_t last_record = -1;
  size_t outstanding = 0;
  for (const harness::WriteBurst& burst : device.memory.bursts()) {
    const bool mantissa = burst.address >= mant && burst.address < mant_end;
    const bool exponent = burst.address >= exp && burst.address < exp_end;
    if (burst.id == reg::kClientDoppler && (mantissa || exponent)) {
      if (burst.response_cycle < 0) ++outstanding;
      last_write_back = std::max(last_write_back, burst.response_cycle);
      if (mantissa) {
        const size_t segment = size_t((burst.address - mant) / segment_bytes);
        first_write[segment] = std::min(first_write[segment], burst.address_cycle);
      }
    } else if (burst.id == reg::kClientList && burst.address >= expected.list_base && burst.address < list_end) {
      first_list = std::min(first_list, burst.address_cycle);
      if (burst.address == expected.list_base)
        header = burst.address_cycle;
      else
        last_record = std::max(last_record, burst.response_cycle);
    }
  }

  // Doppler and angle fetch reads of the mantissa plane
  std::vector<int64_t> last_read(segments, -1);
  std::vector<uint8_t> covered(segments * config.chirps() * 2, 0);
  size_t angle_reads = 0;
  for (const harness::ReadBurstLog& read : device.memory.reads()) {
    if (read.address < mant || read.address >= mant_end) continue;
    if (read.address_cycle > last_write_back) {
      ++angle_reads;
      continue;
    }
    for (unsigned beat = 0; beat < read.length; ++beat) {
      const uint64_t offset = read.address - mant + 32ull * beat;
      if (offset >= mant_end - mant) break;
      const size_t segment = size_t(offset / segment_bytes);
      last_read[segment] = std::max(last_read[segment], read.address_cycle);
      covered[offset / 32] = 1;
    }
  }
  size_t late = 0;
  for (size_t segment = 0; segment < segments; ++segment)
    if (first_write[segment] != INT64_MAX && last_read[segment] >= first_write[segment]) ++late;
  const size_t unread = size_t(std::count(covered.begin(), covered.end(), 0));
  ctx.note(format("memory order: %zu segments, %zu read after their write-back began, %zu mantissa beats not read, "
                  "%zu angle fetch bursts; last write-back response %lld, first list address %lld, last record "
                  "response %lld, header %lld",
                  segments, late, unread, angle_reads, (long long)last_write_back, (long long)first_list,
                  (long long)last_record, (long long)header));
  ctx.check(late == 0 && unread == 0 && outstanding == 0,
            format("Doppler fetch and write-back out of order: %zu segments read late, %zu beats not read, %zu "
                   "write-back bursts without a response",
                   late, unread, outstanding));
  ctx.check(expected.result.list.empty() || angle_reads > 0, "no angle fetch read after the write-back");
  ctx.check(first_list > last_write_back && header > last_record,
            "list writes before the last write-back response, or the header before a record response");
}

// One frame of one slot through the back end at D = 1: 16 chirps of N = 128
// with dither, DC removal, interference mitigation and a random window of 64
// bins, both CFAR arms and the angle unit on a random grid with random
// tables. Write and read channels are paced by the memory. The schedule, the
// Doppler cube written back, the detection list with its registers and the
// frame report equal the model, and irq follows DETECTIONS.
CTG_TEST(gate_full_short) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.memory.set_read_latency(58);
  dut.memory.set_ready_percent(80);

  // Frame and front end
  model::Config config = reduced_config(random);
  config.num_slots = 1;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  config.dc_mode = unsigned(random() % 3);
  config.dc_shift = 4 + unsigned(random() % 9);
  for (int lane = 0; lane < model::kLanes; ++lane) {
    config.dc_offset_i[lane] = int16_t(int(random() % 801) - 400);
    config.dc_offset_q[lane] = int16_t(int(random() % 801) - 400);
  }
  config.ifm_enable = true;
  config.ifm_guard = unsigned(random() % 4);
  config.ifm_taper_len = unsigned(random() % 17);
  for (int k = 0; k < model::kTaperEntries; ++k) config.taper[k] = uint16_t(2048 * (k + 1) - 1 - random() % 64);
  config.window_en = true;
  hann_window(config, config.fft_size());
  config.range_shift = config.log2_fft;
  config.bin_count = 64;
  config.first_bin = 2 * unsigned(random() % ((config.fft_size() - config.bin_count) / 2 + 1));

  // Back end, with CFAR scales near the noise so that the list fills
  model::BackendConfig backend = backend_of(config);
  backend.window_en = true;
  doppler_hann(backend);
  backend.doppler_shift = 1 + unsigned(random() % 2);
  backend.nci_shift = unsigned(random() % 4);
  backend.range_scale = uint16_t(256 + random() % 96);
  backend.doppler_scale = uint16_t(32 + random() % 16);
  backend.list_depth = 1 + unsigned(random() % 64);

  // Angles on a random grid with random tables
  backend.aoa_enable = true;
  backend.az_count = 2 + unsigned(random() % 15);
  backend.el_count = 1 + unsigned(random() % 4);
  backend.beam_shift = 14 + unsigned(random() % 6);
  for (uint32_t& word : backend.calibration) word = uint32_t(random());
  backend.steering.assign(model::kSteeringEntries, 0);
  for (unsigned a = 0; a < backend.vectors(); ++a)
    for (unsigned v = 0; v < 16 * backend.num_slots; ++v)
      backend.steering[size_t(a) * model::kVirtualChannels + v] = uint32_t(random());
  for (uint16_t& step : backend.tdm_step) step = uint16_t(random());
  const std::string rule = backend.check();
  if (!rule.empty()) throw Failure("setting breaks a rule of the model: " + rule);
  ctx.note(format("DC_MODE %u, bins %u+%u, DOPPLER_SHIFT %u, NCI_SHIFT %u, scales %u %u, M %u, grid %u x %u, "
                  "BEAM_SHIFT %u",
                  config.dc_mode, config.first_bin, config.bin_count, backend.doppler_shift, backend.nci_shift,
                  backend.range_scale, backend.doppler_scale, backend.list_depth, backend.az_count, backend.el_count,
                  backend.beam_shift));

  // IRQ rises
  int64_t irq_rises = 0;
  bool irq_seen = false;
  bench.sim.on_core_rise([&] {
    const bool irq = dut.top().irq;
    if (irq && !irq_seen && !dut.core_in_reset()) ++irq_rises;
    irq_seen = irq;
  });

  // Run
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  unsigned refused = 0;
  const FullRun run = full_frames(bench, config, random_scene(random, config, true), 1, 0, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
    device.host.write(kAoaCtrl, 1u | (backend.beam_shift << 8));
    device.host.write(kAoaGrid, backend.az_count | (backend.el_count << 16));
    auto put = [&](uint32_t value) { refused += device.host.write_response(reg::kTableData, value) != reg::kOkay; };
    device.host.write(reg::kTableAddr, kTableCalibration << 16);
    for (uint32_t word : backend.calibration) put(word);
    for (unsigned a = 0; a < backend.vectors(); ++a) {
      device.host.write(reg::kTableAddr,
                        (model::Angle::steering_table(a) << 16) | model::Angle::steering_index(a, 0));
      for (unsigned v = 0; v < 16 * backend.num_slots; ++v) put(backend.steering_word(a, v));
    }
    device.host.write(reg::kTableAddr, kTableStep << 16);
    for (uint16_t step : backend.tdm_step) put(step);
    device.host.write(reg::kIrqEnable, reg::kIrqDetections);
  });
  ctx.check(refused == 0, format("%u angle table writes refused", refused));
  check_schedule(ctx, dut, run.frames, run.frames.front().start - 1, run.frames.back().last_end + 8,
                 "MMIC event schedule");

  // Model
  const BackendFrame expected = backend_frame(backend, run.expected, 0);
  const model::BackendResult& result = expected.result;
  ctx.note(format("model: %zu detections, %zu listed, %u overwritten", result.found.size(), result.list.size(),
                  result.overwritten));
  ctx.check(!result.list.empty(), "the model lists no detection, the case needs one");

  // Back end against the model
  const int64_t doppler = int64_t(model::Angle::doppler_cycles(config.bin_count, 1, config.chirps_per_slot()));
  const int64_t angles = int64_t(model::Angle::mac_cycles(result.found.size(), backend.vectors(), 1));
  wait_list(dut, 0, 8 * int64_t(config.frame_period) + 4 * (doppler + angles) + 400000);
  ctx.check(irq_rises >= 1, "irq did not rise for DETECTIONS");
  bench.sim.run_core_cycles(16);
  ctx.check(!dut.top().irq, "irq still high after DETECTIONS was cleared");
  compare_write_back(ctx, dut, expected);
  compare_list(ctx, dut, expected, true);
  check_memory_order(ctx, dut, expected, backend);
  check_bursts(ctx, dut);

  // Frame report and errors
  const FrameReport report = wait_frame_report(dut, 0, 400000);
  const model::FrameResult& facts = run.expected.frames.back();
  ctx.check(report.generation() == run.generation && !report.has(reg::kFrameBad | reg::kFrameAborted) &&
                report.has(reg::kFrameIfmHit) == facts.ifm_hit &&
                report.has(reg::kFrameChirpOverrun) == facts.chirp_overrun,
            format("FRAME_STATUS 0x%04x, model IFM_HIT %d", report.status, facts.ifm_hit));
  const uint32_t wanted = result.list_overflow() ? 1u << reg::err::kListOverflow : 0u;
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == wanted, format("ERR_STATUS 0x%03x, 0x%03x expected", errors, wanted));
  ctx.note(format("%zu write bursts, %zu read bursts, %lld irq rises, %lld core cycles", dut.memory.bursts().size(),
                  dut.memory.reads().size(), (long long)irq_rises, (long long)bench.sim.core_cycle()));
}

#endif

}  // namespace ctg::tests
