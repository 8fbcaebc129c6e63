#include <algorithm>

#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

// Dither seen on the outputs: idle of chirp 0 beyond its profile's IDLE
int64_t seen_dither(Device& device, const model::Config& config, int64_t frame_start) {
  const auto& ramps = device.mmic.ramp_cycles();
  auto first = std::lower_bound(ramps.begin(), ramps.end(), frame_start);
  if (first == ramps.end()) return -1;
  return *first - frame_start - config.profile_of_slot(0).idle;
}

// Runs a master configuration for a number of frames and checks the MMIC
// event schedule, the dither of every frame and the frame timestamps
void run_master_schedule(TestContext& ctx, const model::Config& base, unsigned frames) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 1.3e6, -12.0));

  model::Config config = base;
  config.frame_limit = frames;
  int64_t idle = 0;
  for (const auto& profile : config.profile) idle = std::max<int64_t>(idle, profile.idle);
  FrameTracker tracker(dut, idle + (config.dither_en ? 255 : 0) + 60);
  dut.host.write(reg::kIrqEnable, reg::kIrqFrameDone);
  program(dut, config);
  harness::AxilHandle run = post_apply(dut);
  dut.host.wait(run);
  const int64_t run_cycle = bench.sim.adc_cycle_at(bench.sim.core_edge(run->response_cycle));
  wait_frame_starts(dut, 1, 1000);

  // First frame start within four ADC cycles of RUN crossing
  const int64_t first = frame_starts(dut)[0];
  ctx.note(format("first frame start %lld ADC cycles after the APPLY write response", (long long)(first - run_cycle)));
  ctx.check(first - run_cycle <= 8, format("first frame started %lld ADC cycles after RUN", (long long)(first - run_cycle)));

  const auto expected = master_frames(config, first, 0, frames, 1, time_bus(dut));
  const int64_t end = expected.back().last_end;
  wait_adc_cycle(bench.sim, end + 64);

  // Event schedule over the whole run, and silence after FRAME_LIMIT frames
  check_schedule(ctx, dut, expected, run_cycle, end + 64, "MMIC event schedule");
  ctx.check(frame_starts(dut).size() == frames,
            format("%zu frame starts seen, FRAME_LIMIT is %u", frame_starts(dut).size(), frames));

  // Frame timestamps: FRAME_TIME of each finished frame, read when it
  // raises FRAME_DONE, against the time bus in the cycle of its first ramp
  wait_frame_report(dut, frames - 1, 8 * (longest_frame(config) + 100000));
  bench.sim.run_core_cycles(200);
  for (unsigned f = 0; f < frames; ++f) {
    const FrameTracker::Report* report = tracker.report(f);
    const FrameTracker::Start* start = f < tracker.starts().size() ? &tracker.starts()[f] : nullptr;
    if (!report || !start || !start->read()) {
      ctx.check(false, format("frame %u: START or FRAME_DONE report not read", f));
      continue;
    }
    const uint32_t status = report->status->data;
    const auto& ramps = dut.mmic.ramp_cycles();
    auto ramp = std::lower_bound(ramps.begin(), ramps.end(), expected[f].start);
    const uint64_t bus = ramp == ramps.end() ? 0 : dut.adc.time_at(*ramp);
    const int64_t dither = seen_dither(dut, config, expected[f].start);
    ctx.note(format("frame %u: start %lld dither %lld (model %u)%s START %u/%u, FRAME_STATUS 0x%04x", f,
                    (long long)expected[f].start, (long long)dither, expected[f].dither,
                    expected[f].overrun ? " delayed," : ",", start->number->data, start->generation->data, status));
    ctx.note(format("frame %u: FRAME_TIME %llu, time_ns at first ramp %llu, model %llu", f,
                    (unsigned long long)report->time(), (unsigned long long)bus,
                    (unsigned long long)expected[f].timestamp));
    ctx.check(start->number->data == f && start->generation->data == 1,
              format("frame %u: START_NUMBER %u START_GEN %u", f, start->number->data, start->generation->data));
    ctx.check(report->time() == expected[f].timestamp && bus == expected[f].timestamp,
              format("frame %u timestamp differs", f));
    ctx.check((status & 0xff) == 1 && (status & reg::kFrameValid), format("frame %u FRAME_STATUS 0x%04x", f, status));
    ctx.check((status & (reg::kFrameAborted | reg::kFrameChirpOverrun)) == 0,
              format("frame %u FRAME_STATUS 0x%04x has error flags", f, status));
    ctx.check(bool(status & reg::kFrameFrameOverrun) == expected[f].overrun,
              format("frame %u FRAME_STATUS.FRAME_OVERRUN differs from the model", f));
  }
#if !defined(CTG_BUILD_FULL)
  size_t packets = 0;
  for (const harness::StreamPacket& packet : dut.stream.packets()) {
    const harness::PacketHeader header = packet.header();
    ++packets;
    if (header.frame >= frames) continue;
    const model::ChirpEvent& chirp = expected[header.frame].chirps[header.loop * config.num_slots + header.slot];
    if (header.timestamp != chirp.timestamp) {
      ctx.check(false, format("packet timestamp %llu, model %llu: %s", (unsigned long long)header.timestamp,
                              (unsigned long long)chirp.timestamp, header.describe().c_str()));
      break;
    }
  }
  const size_t want = size_t(frames) * config.chirps_per_frame() * model::Packetizer::packets_per_chirp(config);
  ctx.check(packets == want, format("%zu packets on the stream, %zu expected", packets, want));
#endif
}

}  // namespace

// Reduced frame with dither and profiles switching slot to slot
CTG_TEST(schedule_dither_profiles) {
  std::mt19937_64 random(ctx.seed * 7919 + 1);
  run_master_schedule(ctx, reduced_config(random), 3);
}

// Target 1: the default frame, 12 slots of 64 chirps
CTG_TEST(target1_default_frame) {
  std::mt19937_64 random(ctx.seed * 7919 + 2);
  model::Config config = default_frame_config(random);
  run_master_schedule(ctx, config, 1);
}

// Dither pushes the last chirp past the next programmed start. FRAME_PERIOD
// is set to the length of one frame, so frames with more dither delay their
// successor and the frame with that dither ends exactly on the grid.
CTG_TEST(dither_overrun) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 8);

  const unsigned frames = 6;
  model::Config config = reduced_config(random);
  config.log2_chirps = 4;
  config.num_slots = 2;

  // A seed whose dithers spread around a middle value
  std::vector<unsigned> dithers;
  for (;;) {
    config.dither_seed = uint16_t(1 + random() % 0xffff);
    dithers.clear();
    for (unsigned f = 0; f < frames - 1; ++f) dithers.push_back(model::TimingEngine::dither(config.dither_seed, f));
    std::vector<unsigned> sorted = dithers;
    std::sort(sorted.begin(), sorted.end());
    if (std::unique(sorted.begin(), sorted.end()) == sorted.end()) break;
  }
  std::vector<unsigned> sorted = dithers;
  std::sort(sorted.begin(), sorted.end());
  const unsigned middle = sorted[sorted.size() / 2];
  config.frame_period = uint32_t(frame_length(config, middle));
  config.frame_limit = frames;
  ctx.note(format("FRAME_PERIOD %u, dithers of frames 0 to %u:", config.frame_period, frames - 2));
  for (unsigned f = 0; f + 1 < frames; ++f)
    ctx.note(format("  frame %u dither %u, last chirp ends at F + %lld", f, dithers[f],
                    (long long)frame_length(config, dithers[f])));

  program(dut, config);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto expected = master_frames(config, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));
  unsigned overruns = 0;
  for (const auto& frame : expected) overruns += frame.overrun;

  for (unsigned f = 0; f < frames; ++f) {
    const FrameReport report = wait_frame_report(dut, f, 8 * longest_frame(config) + 200000);
    ctx.note(format("frame %u: model start %lld%s, FRAME_STATUS 0x%04x", f, (long long)expected[f].start,
                    expected[f].overrun ? " (delayed)" : "", report.status));
    ctx.check(report.has(reg::kFrameFrameOverrun) == expected[f].overrun,
              format("frame %u FRAME_STATUS.FRAME_OVERRUN %d, model %d", f, report.has(reg::kFrameFrameOverrun),
                     expected[f].overrun));
  }
  check_schedule(ctx, dut, expected, expected.front().start - 1, expected.back().last_end + 16, "MMIC event schedule");

  const uint32_t count = read_err_count(dut, reg::err::kFrameOverrun);
  ctx.note(format("ERR_COUNT[FRAME_OVERRUN] %u, model %u delayed frames", count, overruns));
  ctx.check(overruns > 0, "the chosen dithers gave no overrun");
  ctx.check(count == overruns, "FRAME_OVERRUN count differs from the delayed frames");
  ctx.check(err_status(dut, reg::err::kFrameOverrun), "ERR_STATUS.FRAME_OVERRUN not set");

#if !defined(CTG_BUILD_FULL)
  for (const harness::StreamPacket& packet : dut.stream.packets()) {
    const harness::PacketHeader header = packet.header();
    if (header.frame >= frames) continue;
    const bool flag = header.flags & harness::PacketHeader::kFrameOverrun;
    if (flag != expected[header.frame].overrun) {
      ctx.check(false, format("packet FRAME_OVERRUN flag %d, model %d: %s", flag, expected[header.frame].overrun,
                              header.describe().c_str()));
      break;
    }
  }
#endif
}

// FRAME_OVERRUN in every frame: the count grows by one per frame, and
// write-1-to-clear works on ERR_STATUS and IRQ_STATUS
CTG_TEST(dr9_overrun_every_frame) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 8);

  const unsigned frames = 6;
  model::Config config = reduced_config(random);
  config.num_slots = 2;
  config.frame_period = uint32_t(frame_length(config, 0) / 2);
  config.frame_limit = frames;
  program(dut, config);
  dut.host.write(reg::kIrqEnable, reg::kIrqError);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto expected = master_frames(config, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));

  for (unsigned f = 1; f < frames; ++f) {
    // Settle a little after the delayed start, then read
    wait_frame_starts(dut, f + 1, 2 * longest_frame(config));
    wait_first_ramp(dut, frame_starts(dut).back());
    const uint32_t count = read_err_count(dut, reg::err::kFrameOverrun);
    const uint32_t status = dut.host.read(reg::kErrStatus);
    const bool irq = dut.top().irq;
    ctx.note(format("frame %u started: ERR_COUNT[FRAME_OVERRUN] %u, ERR_STATUS 0x%03x, irq %d", f, count, status, irq));
    const uint32_t want = f == 4 ? 1 : (f > 4 ? f - 3 : f);  // ERR_COUNT is cleared after frame 3
    ctx.check(count == want, format("frame %u: count %u, %u expected", f, count, want));
    ctx.check((status >> reg::err::kFrameOverrun) & 1u, format("frame %u: ERR_STATUS.FRAME_OVERRUN clear", f));
    ctx.check(irq, format("frame %u: irq low with IRQ_STATUS.ERROR enabled", f));

    // Clear the sticky bits and see them clear
    dut.host.write(reg::kErrStatus, 1u << reg::err::kFrameOverrun);
    dut.host.write(reg::kIrqStatus, reg::kIrqError);
    ctx.check(((dut.host.read(reg::kErrStatus) >> reg::err::kFrameOverrun) & 1u) == 0,
              format("frame %u: ERR_STATUS.FRAME_OVERRUN does not clear on write 1", f));
    ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqError) == 0,
              format("frame %u: IRQ_STATUS.ERROR does not clear on write 1", f));
    bench.sim.run_core_cycles(2);
    ctx.check(!dut.top().irq, format("frame %u: irq stays high after IRQ_STATUS is cleared", f));
    if (f == 3) {
      dut.host.write(reg::err_count(reg::err::kFrameOverrun), 0);
      ctx.check(read_err_count(dut, reg::err::kFrameOverrun) == 0, "ERR_COUNT write does not clear it");
    }
  }
  wait_adc_cycle(bench.sim, expected.back().last_end + 16);
  check_schedule(ctx, dut, expected, expected.front().start - 1, expected.back().last_end + 16, "MMIC event schedule");
}

}  // namespace ctg::tests
