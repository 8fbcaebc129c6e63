#include <cmath>

#include "../../model/export.h"
#include "../../model/frame_model.h"
#include "check.h"

using namespace ctg::model;

namespace {

Config reduced_config() {
  Config config;
  config.num_slots = 2;
  config.log2_chirps = 4;
  config.log2_fft = 7;
  config.decim = 1;
  config.frame_period = 30000;
  config.bin_count = 40;
  config.first_bin = 4;
  config.packet_pairs = 8;
  for (auto& profile : config.profile) profile = {50, 300, 4, 8};
  return config;
}

ctg::scene::Scene simple_scene() {
  ctg::scene::Scene scene;
  scene.seed = 4;
  scene.slope_hz_per_s = 25e12;
  scene.noise_on = true;
  scene.noise_dbfs = -60.0;
  ctg::scene::Target target;
  target.range_m = 25.0;
  target.velocity_mps = -6.0;
  target.amplitude_dbfs = -20.0;
  scene.targets.push_back(target);
  return scene;
}

}  // namespace

TEST(frame_model_head_chirp_statuses) {
  const Config config = reduced_config();
  const auto frames = TimingEngine::master_run(config, 3, 10, 2, 5, linear_time_bus(777));
  const auto segments = ctg::scene::Generator(simple_scene()).run(scene_chirps(frames));
  FrameModel model(Build::kHead);
  unsigned chirps = 0;
  for (const FrameSchedule& frame : frames) {
    const FrameResult totals = model.frame(config, frame, pins_from_segments(segments), [&](const ChirpResult& r) {
      ++chirps;
      CHECK_EQ(r.records.size(), size_t(20));
      CHECK_EQ(r.packets.size(), size_t(3));
      CHECK(r.writes.empty());
      CHECK_EQ(r.status.frame, r.event.frame);
      CHECK_EQ(r.status.timestamp, uint64_t(777 + 20 * r.event.ramp));
      CHECK_EQ(r.status.generation, 5);
      CHECK_EQ(r.packets.back().bytes[15] & 0x08, 0x08);
      CHECK_EQ(r.decimated.points, 128u);
    });
    CHECK(!totals.ifm_hit);
    CHECK_EQ(totals.buffer, frame.frame & 1u);
  }
  CHECK_EQ(chirps, 64u);
}

TEST(frame_model_overrun_chirp_is_all_zero) {
  const Config config = reduced_config();
  const auto frames = TimingEngine::master_run(config, 0, 0, 1, 1, linear_time_bus(0));
  const auto segments = ctg::scene::Generator(simple_scene()).run(scene_chirps(frames));
  FrameModel model(Build::kFull);
  unsigned seen = 0;
  const FrameResult totals = model.frame(config, frames[0], pins_from_segments(segments), [&](const ChirpResult& r) {
    if (r.event.chirp != 3) return;
    ++seen;
    CHECK(r.status.chirp_overrun);
    CHECK_EQ(r.writes.size(), size_t(40));
    for (const CubeWrite& write : r.writes)
      for (uint8_t byte : write.data) CHECK_EQ(byte, 0);
  }, {3});
  CHECK_EQ(seen, 1u);
  CHECK(totals.chirp_overrun);
}

TEST(frame_model_dc_estimate_removes_scene_offset) {
  Config config = reduced_config();
  config.dc_mode = 2;
  config.dc_shift = 6;
  ctg::scene::Scene scene;
  scene.seed = 2;
  for (int lane = 0; lane < kLanes; ++lane) {
    scene.dc_i[lane] = 300.0 + lane;
    scene.dc_q[lane] = -200.0;
  }
  const auto frames = TimingEngine::master_run(config, 0, 0, 1, 1, linear_time_bus(0));
  const auto segments = ctg::scene::Generator(scene).run(scene_chirps(frames));
  FrameModel model(Build::kHead);
  double last_mean = 1e9;
  model.frame(config, frames[0], pins_from_segments(segments), [&](const ChirpResult& r) {
    double sum = 0.0;
    for (unsigned n = 0; n < r.decimated.points; ++n) sum += r.decimated.re(n, 5);
    last_mean = sum / r.decimated.points;
  });
  CHECK(std::fabs(last_mean) < 2.0);
}

TEST(frame_model_ifm_counts_restart_each_frame) {
  Config config = reduced_config();
  config.ifm_enable = true;
  config.ifm_min = 6000;  // above the target's envelope, so only the interferer hits
  ctg::scene::Scene scene = simple_scene();
  ctg::scene::Interferer sweep;
  sweep.amplitude_dbfs = -3.0;
  sweep.relative_slope_hz_per_s = 3e13;
  sweep.crossing_cycle = 120;
  sweep.chirps = {1};
  sweep.lane_mask = 0x0001;
  scene.interferers.push_back(sweep);
  const auto frames = TimingEngine::master_run(config, 0, 0, 2, 1, linear_time_bus(0));
  const auto segments = ctg::scene::Generator(scene).run(scene_chirps(frames));
  FrameModel model(Build::kHead);
  const PinSource pins = pins_from_segments(segments);
  const FrameResult first = model.frame(config, frames[0], pins, nullptr);
  const FrameResult second = model.frame(config, frames[1], pins, nullptr);
  CHECK(first.ifm_hit);
  CHECK(first.ifm_hits[0] > 0);
  CHECK_EQ(first.ifm_hits[1], 0);
  CHECK(!second.ifm_hit);
  CHECK_EQ(second.ifm_hits[0], 0);
}

TEST(slave_start_and_sync_timeouts) {
  CHECK_EQ(TimingEngine::slave_start(100), 102);
  CHECK_EQ(TimingEngine::sync_timeouts(0, 1000, 1000), 0u);
  CHECK_EQ(TimingEngine::sync_timeouts(0, 1001, 1000), 1u);
  CHECK_EQ(TimingEngine::sync_timeouts(50, 3051, 1000), 3u);
  CHECK_EQ(TimingEngine::sync_timeouts(50, 3050, 1000), 2u);
  CHECK_EQ(TimingEngine::sync_timeouts(0, 5000, 0), 0u);
}

TEST(flushed_chirp_moves_the_dc_estimate_only) {
  Config config = reduced_config();
  config.ifm_enable = true;
  config.dc_mode = 2;
  config.dc_shift = 4;
  ctg::scene::Scene scene = simple_scene();
  scene.dc_i[3] = 500.0;
  const auto frames = TimingEngine::master_run(config, 0, 0, 1, 1, linear_time_bus(0));
  const auto segments = ctg::scene::Generator(scene).run(scene_chirps(frames));
  const PinSource pins = pins_from_segments(segments);
  const ChirpEvent& first = frames[0].chirps[0];
  const ChirpEvent& second = frames[0].chirps[1];

  // Reference: the first chirp alone, then the second chirp's window cut at 99 cycles
  FrameModel reference(Build::kHead);
  reference.chirp(config, first, pins);
  AdcFrontEnd adc_only;
  adc_only.chirp(config, first.window, pins);
  const LaneBlock expected = adc_only.window(config, second.window, 99, pins);

  FrameModel model(Build::kHead);
  model.chirp(config, first, pins);
  const LaneBlock beats = model.flushed_chirp(config, second, pins, 99);
  CHECK_EQ(beats.points, 50u);
  CHECK(beats.i == expected.i);
  CHECK(beats.q == expected.q);
  for (int lane = 0; lane < kLanes; ++lane) {
    CHECK_EQ(model.ifm().average(lane), reference.ifm().average(lane));
    CHECK_EQ(model.ifm().hits(lane), reference.ifm().hits(lane));
  }

  // The next chirp sees the DC estimate after the cut window
  const ChirpResult third = model.chirp(config, frames[0].chirps[2], pins);
  const LaneBlock after = adc_only.chirp(config, frames[0].chirps[2].window, pins);
  CHECK(third.decimated.i == after.i);
}

TEST(frame_by_frame_with_a_configuration_per_frame) {
  Config first = reduced_config();
  Config second = reduced_config();
  second.first_bin = 10;
  second.bin_count = 20;
  second.frame_period = 40000;
  MasterRun run(5, 0, linear_time_bus(0));
  const FrameSchedule a = run.next(first, 1);
  const FrameSchedule b = run.next(second, 2);
  const FrameSchedule c = run.next(second, 2);
  CHECK_EQ(b.start, a.start + 30000);
  CHECK_EQ(c.start, b.start + 40000);
  const auto segments = ctg::scene::Generator(simple_scene()).run(scene_chirps(run.frames()));
  const PinSource pins = pins_from_segments(segments);
  FrameModel model(Build::kHead);
  unsigned records = 0;
  auto count = [&](const ChirpResult& result) { records += unsigned(result.records.size()); };
  CHECK_EQ(model.frame(first, a, pins, count).generation, 1);
  CHECK_EQ(records, 32u * 20u);
  records = 0;
  CHECK_EQ(model.frame(second, b, pins, [&](const ChirpResult& result) {
    records += unsigned(result.records.size());
    CHECK_EQ(result.status.generation, 2);
    CHECK_EQ(result.packets.front().bytes[36], 2);
    CHECK_EQ((result.packets.front().bytes[32] << 8) | result.packets.front().bytes[33], 10);
  }).generation, 2);
  CHECK_EQ(records, 32u * 10u);
}
