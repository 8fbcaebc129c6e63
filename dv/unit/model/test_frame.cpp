#include <cmath>
#include <memory>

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

// CHIRPS THAT CROSSED SHORT

namespace {

// Reduced frame with mitigation on and an interferer on lanes 0 and 2 of
// chirps 1 and 3, so averages and hits both move
struct ShortCase {
  Config config;
  std::vector<FrameSchedule> frames;
  std::shared_ptr<std::vector<ctg::scene::Segment>> segments;  // the pins point into these
  PinSource pins;
};

ShortCase short_case() {
  ShortCase setup;
  setup.config = reduced_config();
  setup.config.ifm_enable = true;
  setup.config.ifm_avg_shift = 3;
  setup.config.ifm_factor = 0x30;
  setup.config.ifm_min = 300;
  setup.config.ifm_guard = 1;
  setup.config.ifm_taper_len = 2;
  setup.config.taper[0] = 8192;
  setup.config.taper[1] = 24576;
  ctg::scene::Scene scene = simple_scene();
  ctg::scene::Interferer sweep;
  sweep.amplitude_dbfs = -3.0;
  sweep.relative_slope_hz_per_s = 3e13;
  sweep.crossing_cycle = 60;
  sweep.chirps = {1, 3};
  sweep.lane_mask = 0x0005;
  scene.interferers.push_back(sweep);
  setup.frames = TimingEngine::master_run(setup.config, 0, 0, 1, 1, linear_time_bus(0));
  setup.segments =
      std::make_shared<std::vector<ctg::scene::Segment>>(ctg::scene::Generator(scene).run(scene_chirps(setup.frames)));
  setup.pins = pins_from_segments(*setup.segments);
  return setup;
}

// Independent walk of the detection rule over one lane's samples
struct LaneWalk {
  int64_t average = 0;
  unsigned hits = 0;
  void step(const Config& config, int64_t re, int64_t im) {
    const int64_t envelope = std::min<int64_t>(std::llabs(re) + std::llabs(im), 65535);
    const int64_t threshold = std::max<int64_t>(config.ifm_min, (average * config.ifm_factor) >> 4);
    const bool hit = envelope > threshold;
    hits += hit ? 1 : 0;
    const unsigned shift = config.ifm_avg_shift + (hit ? 4 : 0);
    const int64_t difference = envelope - average;
    average += difference >= 0 ? difference >> shift : -((-difference + (int64_t(1) << shift) - 1) >> shift);
  }
};

bool all_zero(const std::vector<Record>& records) {
  for (const Record& record : records) {
    if (record.exponents != 0) return false;
    for (uint8_t byte : record.bytes)
      if (byte != 0) return false;
  }
  return true;
}

}  // namespace

TEST(cut_chirp_moves_the_average_by_the_kept_samples_and_the_closing_zero) {
  const ShortCase setup = short_case();
  const Config& config = setup.config;
  FrameModel model(Build::kHead);
  model.start_frame();
  model.chirp(config, setup.frames[0].chirps[0], setup.pins);
  const ChirpResult whole = model.chirp(config, setup.frames[0].chirps[1], setup.pins);
  CHECK(whole.status.ifm_hit);

  for (unsigned kept : {1u, 37u, 90u, 127u}) {
    const ChirpResult cut = model.cut_chirp(config, whole, kept);
    CHECK(cut.status.chirp_overrun && cut.status.samples_lost && !cut.status.no_buffer);
    CHECK_EQ(cut.packets.front().bytes[15] & 0x81, 0x81);
    CHECK_EQ(cut.packets.front().bytes[40], 0);
    for (int lane : {0, 2, 9}) {
      LaneWalk walk;
      walk.average = whole.interference_before.average(lane);
      walk.hits = whole.interference_before.hits(lane);
      for (unsigned n = 0; n < kept; ++n) walk.step(config, whole.decimated.re(n, lane), whole.decimated.im(n, lane));
      walk.step(config, 0, 0);
      CHECK_EQ(int64_t(cut.interference_after.average(lane)), walk.average);
      CHECK_EQ(unsigned(cut.interference_after.hits(lane)), walk.hits);
      for (unsigned n = kept; n < cut.blanked.points; ++n) CHECK_EQ(cut.blanked.re(n, lane), 0);
    }
  }

  // Cut after N samples is the whole chirp
  const ChirpResult full = model.cut_chirp(config, whole, config.fft_size());
  CHECK(!full.status.chirp_overrun);
  CHECK(full.interference_after == whole.interference_after);
  CHECK(full.packets.front().bytes == whole.packets.front().bytes);
}

TEST(cut_chirp_state_carries_to_the_next_chirp) {
  const ShortCase setup = short_case();
  const Config& config = setup.config;
  FrameModel model(Build::kFull);
  model.start_frame();
  model.chirp(config, setup.frames[0].chirps[0], setup.pins);
  const ChirpResult whole = model.chirp(config, setup.frames[0].chirps[1], setup.pins);
  const ChirpResult cut = model.cut_chirp(config, whole, 50);
  CHECK(model.ifm() == whole.interference_after);
  CHECK(cut.interference_after != whole.interference_after);
  model.take(cut);
  const ChirpResult next = model.chirp(config, setup.frames[0].chirps[2], setup.pins);
  CHECK(next.interference_before == cut.interference_after);

  // The hit counts of the frame follow the cut chirp
  const FrameResult totals = model.end_frame(setup.frames[0], {whole.status, cut.status, next.status});
  for (int lane = 0; lane < kLanes; ++lane) CHECK_EQ(totals.ifm_hits[lane], next.interference_after.hits(lane));
  CHECK_EQ(totals.samples_lost_chirps, 1);
  CHECK_EQ(totals.no_buffer_chirps, 0);
  CHECK(totals.chirp_overrun);
}

TEST(marker_chirp_leaves_the_running_state) {
  const ShortCase setup = short_case();
  const Config& config = setup.config;
  FrameModel model(Build::kFull);
  model.start_frame();
  model.chirp(config, setup.frames[0].chirps[0], setup.pins);
  const ChirpResult whole = model.chirp(config, setup.frames[0].chirps[1], setup.pins);
  const ChirpResult marker = model.cut_chirp(config, whole, 0);
  CHECK(marker.interference_after == whole.interference_before);
  CHECK(!marker.status.ifm_hit);
  CHECK(marker.status.samples_lost && marker.status.chirp_overrun);
  CHECK(all_zero(marker.records));
  for (const CubeWrite& write : marker.writes)
    for (uint8_t byte : write.data) CHECK_EQ(byte, 0);
}

TEST(no_buffer_chirp_is_zero_and_keeps_the_whole_update) {
  const ShortCase setup = short_case();
  const Config& config = setup.config;
  FrameModel model(Build::kHead);
  model.start_frame();
  model.chirp(config, setup.frames[0].chirps[0], setup.pins);
  FrameModel copy = model;
  const ChirpResult whole = model.chirp(config, setup.frames[0].chirps[1], setup.pins);
  const ChirpResult dropped = copy.chirp(config, setup.frames[0].chirps[1], setup.pins, true);
  CHECK(all_zero(dropped.records));
  CHECK(dropped.interference_after == whole.interference_after);
  CHECK(copy.ifm() == model.ifm());
  CHECK(dropped.status.ifm_hit && dropped.status.no_buffer && !dropped.status.samples_lost);
  CHECK_EQ(dropped.packets.front().bytes[15] & 0x83, 0x03);
  CHECK_EQ(dropped.packets.front().bytes[40], 1);
  const ChirpResult made = model.without_buffer(config, whole);
  CHECK(made.packets.front().bytes == dropped.packets.front().bytes);

  // Both flags: the range input is zero and the state follows the kept samples
  const ChirpResult both = model.cut_chirp(config, whole, 40, true);
  CHECK(all_zero(both.records));
  CHECK(both.interference_after == model.cut_chirp(config, whole, 40).interference_after);
  CHECK_EQ(both.packets.front().bytes[15] & 0x81, 0x81);
  CHECK_EQ(both.packets.front().bytes[40], 1);
}

TEST(closing_chirp_is_one_zero_sample_delivered_last) {
  const ShortCase setup = short_case();
  const Config& config = setup.config;
  FrameModel model(Build::kHead);
  model.start_frame();
  for (unsigned c = 0; c < 5; ++c) model.chirp(config, setup.frames[0].chirps[c], setup.pins);
  const InterferenceMitigator before = model.ifm();
  const ChirpEvent& refused = setup.frames[0].chirps[5];
  const ChirpResult closing = model.closing_chirp(config, refused);
  CHECK(model.ifm() == before);
  CHECK(closing.interference_after == before);
  CHECK_EQ(closing.status.loop, refused.loop);
  CHECK_EQ(closing.status.slot, refused.slot);
  CHECK_EQ(closing.status.timestamp, refused.timestamp);
  CHECK(closing.status.last_of_frame && !closing.status.first_of_frame);
  CHECK(closing.status.samples_lost && closing.status.chirp_overrun && !closing.status.ifm_hit);
  CHECK(all_zero(closing.records));
  CHECK_EQ(closing.packets.back().bytes[15], 0x20 | 0x80 | 0x01 | 0x08);

  FrameModel full(Build::kFull);
  const ChirpResult written = full.closing_chirp(config, refused);
  CHECK_EQ(written.writes.size(), size_t(config.bin_count));
  CHECK_EQ(written.writes.front().address,
           CubeWriter::record_address(config, 0, 0, refused.slot, refused.loop));
}

TEST(skipped_chirp_moves_the_dc_estimate_only) {
  ShortCase setup = short_case();
  Config& config = setup.config;
  config.dc_mode = 2;
  config.dc_shift = 5;
  const FrameSchedule& frame = setup.frames[0];

  FrameModel model(Build::kHead);
  model.start_frame();
  const ChirpResult first = model.chirp(config, frame.chirps[0], setup.pins);
  model.skip(config, frame.chirps[1], setup.pins);
  const ChirpResult third = model.chirp(config, frame.chirps[2], setup.pins);
  CHECK(third.interference_before == first.interference_after);

  // The DC estimate took the skipped window
  AdcFrontEnd adc;
  for (unsigned c = 0; c < 2; ++c) adc.chirp(config, frame.chirps[c].window, setup.pins);
  const LaneBlock expected = adc.chirp(config, frame.chirps[2].window, setup.pins);
  CHECK(third.decimated.i == expected.i);
  CHECK(third.decimated.q == expected.q);
}

TEST(frame_report_counts_flags_of_delivered_chirps) {
  const ShortCase setup = short_case();
  const FrameModel model(Build::kFull);
  ChirpStatus lost, no_buffer, both, hit;
  lost.samples_lost = lost.chirp_overrun = true;
  no_buffer.no_buffer = no_buffer.chirp_overrun = true;
  both.samples_lost = both.no_buffer = both.chirp_overrun = true;
  hit.ifm_hit = true;
  const FrameResult totals = model.end_frame(setup.frames[0], {lost, no_buffer, both, hit, ChirpStatus()});
  CHECK_EQ(totals.samples_lost_chirps, 2);
  CHECK_EQ(totals.no_buffer_chirps, 2);
  CHECK(totals.chirp_overrun && totals.ifm_hit && !totals.dropped);
  const FrameResult clean = model.end_frame(setup.frames[0], {ChirpStatus()});
  CHECK(!clean.chirp_overrun && !clean.ifm_hit);

  const FrameResult dropped = FrameModel::dropped_frame(setup.frames[0]);
  CHECK(dropped.dropped && !dropped.chirp_overrun && dropped.samples_lost_chirps == 0);
  CHECK_EQ(dropped.generation, setup.frames[0].generation);
}
