#include <algorithm>

#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

}  // namespace

// Two heads in cascade: the master's sync_out drives the slave's sync_in.
// With the same seed the slave starts every frame two cycles after the
// master and both dither the same way.
CTG_TEST(cascade_sync_and_dither) {
  Bench bench(ctx.seed, 2);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& master = bench.dut(0);
  Device& slave = bench.dut(1);
  Sim& sim = bench.sim;
  const uint64_t time_start = random() >> 8;
  master.adc.set_time_start(time_start);
  slave.adc.set_time_start(time_start);
  harness::Top* master_top = &master.top();
  slave.adc.set_sync_source([master_top](int64_t) { return bool(master_top->sync_out); });

  const unsigned frames = 3;
  model::Config master_config = reduced_config(random);
  master_config.num_slots = 2;
  master_config.frame_limit = frames;

  // The slave has its own transmitters and profiles but the same seed
  std::mt19937_64 other(random());
  model::Config slave_config = reduced_config(other);
  slave_config.num_slots = master_config.num_slots;
  slave_config.dither_seed = master_config.dither_seed;
  slave_config.slave = true;
  slave_config.sync_out_en = false;
  slave_config.sync_timeout = 0;
  master_config.frame_period =
      uint32_t(std::max(longest_frame(master_config), longest_frame(slave_config)) + 60);

  program(slave, slave_config);
  apply(slave);
  program(master, master_config);
  apply(master);
  wait_frame_starts(master, frames, frames * master_config.frame_period + 1000);

  const auto master_frames_seen = master_frames(master_config, frame_starts(master)[0], 0, frames, 1, time_bus(master));
  std::vector<model::FrameSchedule> slave_frames;
  for (unsigned f = 0; f < frames; ++f)
    slave_frames.push_back(model::TimingEngine::frame(slave_config, f, frame_starts(master)[f] + 2, false, 1,
                                                      time_bus(slave)));
  const int64_t end = std::max(master_frames_seen.back().last_end, slave_frames.back().last_end) + 32;
  wait_adc_cycle(sim, end);

  check_schedule(ctx, master, master_frames_seen, 0, end, "master schedule");
  check_schedule(ctx, slave, slave_frames, 0, end, "slave schedule");

  // Frame starts and dither as seen on the outputs
  const auto& master_ramps = master.mmic.ramp_cycles();
  const auto& slave_ramps = slave.mmic.ramp_cycles();
  for (unsigned f = 0; f < frames; ++f) {
    const int64_t master_start = frame_starts(master)[f];
    const int64_t slave_start = master_start + 2;
    auto master_ramp = std::lower_bound(master_ramps.begin(), master_ramps.end(), master_start);
    auto slave_ramp = std::lower_bound(slave_ramps.begin(), slave_ramps.end(), slave_start);
    const int64_t master_dither = master_ramp == master_ramps.end()
                                      ? -1
                                      : *master_ramp - master_start - master_config.profile_of_slot(0).idle;
    const int64_t slave_dither =
        slave_ramp == slave_ramps.end() ? -1 : *slave_ramp - slave_start - slave_config.profile_of_slot(0).idle;
    ctx.note(format("frame %u: master start %lld dither %lld, slave first ramp %lld dither %lld, model dither %u", f,
                    (long long)master_start, (long long)master_dither,
                    (long long)(slave_ramp == slave_ramps.end() ? -1 : *slave_ramp), (long long)slave_dither,
                    master_frames_seen[f].dither));
    ctx.check(master_dither == slave_dither && master_dither == master_frames_seen[f].dither,
              format("frame %u: master and slave dither differ", f));
  }

  // The slave's frames are numbered and stamped like the master's
  const FrameReport report = wait_frame_report(slave, frames - 1, 400000);
  ctx.check(report.time == slave_frames.back().timestamp,
            format("slave frame %u FRAME_TIME %llu, model %llu", frames - 1, (unsigned long long)report.time,
                   (unsigned long long)slave_frames.back().timestamp));
#if !defined(CTG_BUILD_FULL)
  sim.run_core_cycles(20000);
  size_t first_chirps = 0;
  for (const harness::StreamPacket& packet : slave.stream.packets()) {
    const harness::PacketHeader header = packet.header();
    if (!(header.flags & harness::PacketHeader::kFirstChirp) || header.index != 0) continue;
    ++first_chirps;
    ctx.check(header.frame < frames && header.timestamp == slave_frames[header.frame].timestamp,
              "slave frame timestamp in the stream: " + header.describe());
  }
  ctx.check(first_chirps == frames, format("%zu first chirps of a frame on the slave's stream", first_chirps));
#endif
  ctx.check(read_err_count(slave, reg::err::kSyncTimeout) == 0, "SYNC_TIMEOUT on the slave");
}

}  // namespace ctg::tests
