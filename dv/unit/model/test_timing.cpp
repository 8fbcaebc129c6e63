#include <vector>

#include "../../model/config.h"
#include "../../model/timing.h"
#include "check.h"

using namespace ctg::model;

namespace {

Config small_config() {
  Config config;
  config.num_slots = 3;
  config.log2_chirps = 4;
  config.log2_fft = 7;
  config.decim = 0;
  config.frame_period = 20000;
  config.profile[0] = {100, 200, 5, 20};
  config.profile[1] = {40, 150, 3, 40};
  config.profile[2] = {16, 300, 0, 0};
  config.slot[0].profile = 0;
  config.slot[1].profile = 1;
  config.slot[2].profile = 2;
  config.slot[1].tx_enable = 0x0a5;
  config.slot[1].phase[3] = 17;
  config.slot[1].phase[11] = 63;
  return config;
}

}  // namespace

// DITHER

TEST(dither_values_from_independent_lfsr) {
  // Figures from a separate Python implementation of the LFSR rule
  CHECK_EQ(TimingEngine::dither(0xACE1, 0), 98);
  CHECK_EQ(TimingEngine::dither(0xACE1, 1), 35);
  CHECK_EQ(TimingEngine::dither(0xACE1, 2), 224);
  CHECK_EQ(TimingEngine::dither(0x1234, 77), 123);
  CHECK_EQ(TimingEngine::dither(0xACE1, 0xACE1), 98);   // zero state takes 0xACE1
  CHECK_EQ(TimingEngine::dither(0xACE1, 0x1ACE1), 98);  // only frame bits [15:0] count
}

TEST(dither_off_gives_zero_and_one_value_per_frame) {
  Config config = small_config();
  const TimeBus bus = linear_time_bus(0);
  FrameSchedule frame = TimingEngine::frame(config, 1, 1000, false, 1, bus);
  CHECK_EQ(frame.dither, 0);
  config.dither_en = true;
  frame = TimingEngine::frame(config, 1, 1000, false, 1, bus);
  CHECK_EQ(frame.dither, 35);
  for (const ChirpEvent& chirp : frame.chirps) {
    const Profile& p = config.profile[chirp.profile];
    CHECK_EQ(chirp.ramp - chirp.start, int64_t(p.idle) + 35);
  }
}

// SCHEDULE ARITHMETIC

TEST(default_frame_schedule) {
  Config config;
  config.dither_en = true;
  const int64_t start = 1234;
  const FrameSchedule frame = TimingEngine::frame(config, 0, start, false, 1, linear_time_bus(5000));
  const int64_t d = 98;
  const int64_t period = 200 + d + 1025;
  CHECK_EQ(frame.chirps.size(), size_t(768));
  for (const ChirpEvent& chirp : frame.chirps) {
    CHECK_EQ(chirp.start, start + int64_t(chirp.chirp) * period);
    CHECK_EQ(chirp.ramp, chirp.start + 200 + d);
    CHECK_EQ(chirp.end, chirp.ramp + 1025);
    CHECK_EQ(chirp.tx_on, chirp.ramp - 10);
    CHECK_EQ(chirp.window, chirp.ramp + 1);
    CHECK_EQ(chirp.window_len, 1024u);
    CHECK_EQ(chirp.slot, chirp.chirp % 12);
    CHECK_EQ(chirp.loop, chirp.chirp / 12);
    CHECK_EQ(chirp.tx_enable, 1u << chirp.slot);
    CHECK_EQ(chirp.timestamp, uint64_t(5000 + 20 * chirp.ramp));
  }
  CHECK_EQ(frame.last_end, start + 768 * period);
  CHECK_EQ(frame.next_start, start + 2500000);
  CHECK(!frame.next_overrun);
  CHECK_EQ(frame.timestamp, frame.chirps[0].timestamp);
  CHECK(frame.chirps.front().first_of_frame);
  CHECK(frame.chirps.back().last_of_frame);
}

TEST(profiles_switch_chirp_to_chirp) {
  const Config config = small_config();
  const FrameSchedule frame = TimingEngine::frame(config, 0, 0, false, 1, linear_time_bus(0));
  CHECK_EQ(frame.chirps.size(), size_t(48));
  int64_t expected_start = 0;
  for (const ChirpEvent& chirp : frame.chirps) {
    const Profile& p = config.profile[chirp.slot];
    CHECK_EQ(chirp.profile, chirp.slot);
    CHECK_EQ(chirp.start, expected_start);
    CHECK_EQ(chirp.ramp, expected_start + p.idle);
    CHECK_EQ(chirp.window, chirp.ramp + p.adc_start);
    CHECK_EQ(chirp.window_len, 128u);
    CHECK_EQ(chirp.tx_on, chirp.ramp - p.tx_lead);
    expected_start = chirp.ramp + p.ramp_len;
    CHECK_EQ(chirp.end, expected_start);
  }
  // loop of three chirps: 100+200, 40+150, 16+300
  CHECK_EQ(frame.last_end, int64_t(16) * (300 + 190 + 316));
}

TEST(overrun_delays_next_frame) {
  Config config = small_config();
  const int64_t length = 16 * (300 + 190 + 316);
  config.frame_period = uint32_t(length);
  auto run = TimingEngine::master_run(config, 10, 0, 3, 1, linear_time_bus(0));
  CHECK_EQ(run.size(), size_t(3));
  CHECK_EQ(run[1].start, 10 + length);  // ending exactly on the start is no overrun
  CHECK(!run[1].overrun);

  config.frame_period = uint32_t(length - 1);
  config.dither_en = true;
  config.dither_seed = 0x1234;
  run = TimingEngine::master_run(config, 10, 0, 3, 1, linear_time_bus(0));
  const int64_t first_length = length + 16 * 3 * TimingEngine::dither(0x1234, 0);
  CHECK_EQ(run[1].start, 10 + first_length);
  CHECK(run[1].overrun);
  CHECK(run[1].chirps.front().frame_overrun);
  CHECK(!run[0].overrun);
  CHECK_EQ(run[2].start, run[1].last_end);
}

TEST(frame_limit_caps_a_run) {
  Config config = small_config();
  config.frame_limit = 2;
  const auto run = TimingEngine::master_run(config, 0, 7, 5, 3, linear_time_bus(0));
  CHECK_EQ(run.size(), size_t(2));
  CHECK_EQ(run[1].frame, 8u);
  CHECK_EQ(run[1].start, 20000);
  CHECK_EQ(run[1].generation, 3);
}

TEST(mmic_outputs_cycle_by_cycle) {
  const Config config = small_config();
  MmicTimeline timeline;
  const FrameSchedule frame = TimingEngine::frame(config, 0, 50, false, 1, linear_time_bus(0));
  timeline.add(frame);
  const ChirpEvent& chirp = frame.chirps[1];  // slot 1, profile 1
  CHECK(timeline.at(50).sync_out);
  CHECK(!timeline.at(51).sync_out);
  CHECK_EQ(timeline.at(chirp.tx_on - 1).tx_enable, 0x001);  // slot 0 runs to its chirp end
  const ChirpEvent& third = frame.chirps[2];               // profile 2 has no lead
  CHECK_EQ(third.tx_on, third.ramp);
  CHECK_EQ(timeline.at(third.ramp - 1).tx_enable, 0);
  CHECK_EQ(timeline.at(third.ramp).tx_enable, 0x004);
  CHECK_EQ(timeline.at(chirp.tx_on).tx_enable, 0x0a5);
  CHECK_EQ(timeline.at(chirp.tx_on).tx_phase[3], 17);
  CHECK_EQ(timeline.at(chirp.tx_on).tx_phase[11], 63);
  CHECK_EQ(timeline.at(chirp.end - 1).tx_enable, 0x0a5);
  CHECK(timeline.at(chirp.ramp).ramp_start);
  CHECK(!timeline.at(chirp.ramp + 1).ramp_start);
  CHECK(!timeline.at(chirp.window - 1).adc_window);
  CHECK(timeline.at(chirp.window).adc_window);
  CHECK(timeline.at(chirp.window + 127).adc_window);
  CHECK(!timeline.at(chirp.window + 128).adc_window);
  // tx_lead equals idle in profile 1, so the enables begin at chirp start
  CHECK_EQ(chirp.tx_on, chirp.start);
  CHECK(timeline.at(frame.last_end) == MmicOutputs());
  CHECK(timeline.at(49) == MmicOutputs());
}

// CONFIGURATION

TEST(register_round_trip) {
  Config config = small_config();
  config.dc_offset_q[5] = -77;
  config.mac_dst = 0x0102030405aaull;
  config.cube_mant[1] = 0x3456789000ull;
  Config copy;
  for (const auto& [address, value] : config.register_writes()) copy.write_register(address, value);
  for (const auto& [address, value] : config.register_writes()) CHECK_EQ(copy.read_register(address), value);
  CHECK_EQ(copy.dc_offset_q[5], -77);
  CHECK_EQ(copy.mac_dst, 0x0102030405aaull);
  CHECK_EQ(copy.cube_mant[1], 0x3456789000ull);
  CHECK_EQ(copy.slot[1].phase[11], 63);
}

TEST(reset_values_match_register_map) {
  const Config config;
  CHECK_EQ(config.read_register(0x100), 0x0109060Cu);
  CHECK_EQ(config.read_register(0x10C), 0xACE10004u);
  CHECK_EQ(config.read_register(0x124), 1025u);
  CHECK_EQ(config.read_register(0x160 + 16 * 7), 1u << 7);
  CHECK_EQ(config.read_register(0x220), 0x00000A00u);
  CHECK_EQ(config.read_register(0x280), 0x08024060u);
  CHECK_EQ(config.read_register(0x290), 0x00000090u);
  CHECK_EQ(config.read_register(0x294), 0x02000000u);
  CHECK_EQ(config.read_register(0x2CC), 0u);
  CHECK_EQ(config.read_register(0x2C8), 0x08000000u);
  CHECK(config.check(Build::kHead).empty());
}

TEST(valid_settings_rules) {
  Config config;
  config.bin_count = 511;
  CHECK(!config.check(Build::kFull).empty());
  config = Config();
  config.first_bin = 2;
  CHECK(!config.check(Build::kFull).empty());  // 2 + 512 > 512
  config = Config();
  config.profile[0].adc_start = 2;
  CHECK(!config.check(Build::kFull).empty());  // 2 + 1024 > 1025
  config = Config();
  config.profile[3].idle = 5;                  // profile no slot names
  CHECK(config.check(Build::kFull).empty());
  config.slot[0].profile = 3;
  CHECK(!config.check(Build::kFull).empty());
  config = Config();
  config.packet_pairs = 0;
  CHECK(!config.check(Build::kHead).empty());
  CHECK(config.check(Build::kFull).empty());
}

TEST(sync_timeout_and_taper_length_rules) {
  Config config;
  for (uint32_t timeout : {0u, 2u, 3u, 5000000u}) {
    config.sync_timeout = timeout;
    CHECK(config.check(Build::kHead).empty());
  }
  config.sync_timeout = 1;
  CHECK(!config.check(Build::kHead).empty());
  config = Config();
  config.ifm_taper_len = 16;
  CHECK(config.check(Build::kFull).empty());
  config.ifm_taper_len = 17;
  CHECK(!config.check(Build::kFull).empty());
  config.write_register(0x280, 0x1F000000);  // TAPER_LEN field at its largest
  CHECK_EQ(config.ifm_taper_len, 31u);
  CHECK(!config.check(Build::kFull).empty());
}

// FRAME EVENTS

TEST(frame_start_is_taken_at_the_first_ramp) {
  Config config = small_config();
  config.dither_en = true;
  const FrameSchedule frame = TimingEngine::frame(config, 2, 500, false, 1, linear_time_bus(0));
  CHECK_EQ(frame.first_ramp, int64_t(500 + 100 + 224));
  CHECK_EQ(frame.first_ramp, frame.chirps.front().ramp);
  CHECK(frame.first_ramp > frame.start);
}

TEST(disabled_transmitters_drive_their_phase_codes) {
  Config config = small_config();
  config.slot[0].tx_enable = 0x001;
  for (int m = 0; m < kTransmitters; ++m) config.slot[0].phase[m] = uint8_t(5 * m + 3);
  MmicTimeline timeline;
  const FrameSchedule frame = TimingEngine::frame(config, 0, 0, false, 1, linear_time_bus(0));
  timeline.add(frame);
  const ChirpEvent& chirp = frame.chirps[0];
  for (int64_t cycle : {chirp.tx_on, chirp.ramp, chirp.end - 1}) {
    const MmicOutputs out = timeline.at(cycle);
    CHECK_EQ(out.tx_enable, 0x001);
    for (int m = 0; m < kTransmitters; ++m) CHECK_EQ(out.tx_phase[m], 5 * m + 3);
  }
  const MmicOutputs before = timeline.at(chirp.tx_on - 1);
  for (int m = 0; m < kTransmitters; ++m) CHECK_EQ(before.tx_phase[m], 0);
}

// GENERATION CHANGES

TEST(generation_change_keeps_the_old_grid_for_one_start) {
  Config old_config = small_config();
  old_config.frame_period = 20000;
  Config new_config = small_config();
  new_config.frame_period = 31000;
  new_config.dither_en = true;
  new_config.slot[0].tx_enable = 0x800;

  MasterRun run(100, 4, linear_time_bus(0));
  run.next(old_config, 1);
  run.next(old_config, 1);
  const FrameSchedule first_new = run.next(new_config, 2);
  const FrameSchedule second_new = run.next(new_config, 2);
  CHECK_EQ(run.frames()[1].start, 20100);
  CHECK_EQ(first_new.start, 40100);  // where the old grid puts it
  CHECK_EQ(first_new.frame, 6u);
  CHECK_EQ(first_new.generation, 2);
  CHECK_EQ(first_new.dither, TimingEngine::dither(0xACE1, 6));
  CHECK_EQ(first_new.chirps.front().tx_enable, 0x800);
  CHECK(!first_new.overrun);
  CHECK_EQ(second_new.start, 40100 + 31000);  // new FRAME_PERIOD from then on
  CHECK_EQ(run.next_frame(), 8u);
}

TEST(generation_change_after_an_overrun_frame) {
  Config old_config = small_config();
  const int64_t length = 16 * (300 + 190 + 316);
  old_config.frame_period = uint32_t(length - 10);
  Config new_config = small_config();
  new_config.frame_period = uint32_t(length + 1000);
  MasterRun run(0, 0, linear_time_bus(0));
  run.next(old_config, 7);
  const FrameSchedule adopted = run.next(new_config, 8);
  CHECK_EQ(adopted.start, length);
  CHECK(adopted.overrun);
  CHECK(adopted.chirps.back().frame_overrun);
  CHECK_EQ(adopted.next_start, length + length + 1000);
  CHECK(!adopted.next_overrun);
}

TEST(frame_limit_counts_again_from_an_adopted_generation) {
  Config config = small_config();
  config.frame_limit = 2;
  MasterRun run(0, 0, linear_time_bus(0));
  run.next(config, 1);
  CHECK(run.can_continue());
  Config next = config;
  next.frame_limit = 3;
  for (int f = 0; f < 3; ++f) {
    CHECK(run.can_continue());
    run.next(next, 2);
  }
  CHECK(!run.can_continue());
  CHECK_EQ(run.frames().size(), size_t(4));
  CHECK_EQ(run.frames().back().frame, 3u);

  // A run whose limit was reached has stopped
  MasterRun stopped(0, 0, linear_time_bus(0));
  stopped.next(config, 1);
  stopped.next(config, 1);
  CHECK(!stopped.can_continue());
  CHECK_EQ(TimingEngine::master_run(config, 0, 0, 5, 1, linear_time_bus(0)).size(), size_t(2));
}

// CASCADE

TEST(slave_takes_edges_once_its_frame_has_ended) {
  Config config = small_config();
  config.slave = true;
  config.frame_period = 1;  // ignored by a slave
  config.sync_timeout = 0;
  SlaveRun run(config, 1, 50, 0, linear_time_bus(0));
  FrameSchedule frame;
  CHECK(run.sync(60, frame));
  CHECK_EQ(frame.start, 62);
  CHECK_EQ(frame.frame, 0u);
  CHECK(!frame.overrun);
  CHECK(!frame.next_overrun);
  const int64_t end = frame.last_end;

  // Edges while the frame runs are ignored up to the one that starts at its end
  CHECK(!run.sync(100, frame));
  CHECK(!run.sync(end - 3, frame));
  CHECK(run.sync(end - 2, frame));
  CHECK_EQ(frame.start, end);
  CHECK_EQ(frame.frame, 1u);
  CHECK(!frame.overrun);
  CHECK(!frame.chirps.front().frame_overrun);
  CHECK_EQ(run.frames().size(), size_t(2));
}

TEST(slave_timeouts_fall_on_the_wait_grid) {
  Config config = small_config();
  config.slave = true;
  config.sync_timeout = 1000;
  SlaveRun run(config, 1, 200, 0, linear_time_bus(0));
  CHECK(run.timeouts(1200).empty());
  CHECK(run.timeouts(1201) == std::vector<int64_t>({1200}));
  FrameSchedule frame;
  CHECK(run.sync(3198, frame));  // starts in 3200, so the event in 3200 is not seen
  CHECK(run.timeouts(frame.last_end) == std::vector<int64_t>({1200, 2200}));
  const int64_t w = frame.last_end;
  CHECK(run.timeouts(w + 2501) == std::vector<int64_t>({1200, 2200, w + 1000, w + 2000}));

  // Adopting a generation restarts the count
  Config longer = config;
  longer.sync_timeout = 700;
  run.adopt(longer, 2, w + 1500);
  CHECK(run.timeouts(w + 2201) == std::vector<int64_t>({1200, 2200, w + 1000, w + 2200}));

  // A generation that makes it a master ends the waiting
  Config master = longer;
  master.slave = false;
  run.adopt(master, 3, w + 2300);
  CHECK(run.timeouts(w + 9000) == std::vector<int64_t>({1200, 2200, w + 1000, w + 2200}));
  CHECK(!run.sync(w + 2400, frame));
}

TEST(slave_adopts_at_the_end_of_its_frame) {
  Config config = small_config();
  config.slave = true;
  config.sync_timeout = 400;
  SlaveRun run(config, 1, 0, 0, linear_time_bus(0));
  FrameSchedule frame;
  CHECK(run.sync(10, frame));
  Config next = config;
  next.profile[0].idle = 150;
  run.adopt(next, 2, frame.start + 100);  // requested while the frame runs
  const int64_t w = frame.last_end;
  CHECK(run.timeouts(w + 401) == std::vector<int64_t>({w + 400}));
  CHECK(run.sync(w + 500, frame));
  CHECK_EQ(frame.generation, 2);
  CHECK_EQ(frame.chirps.front().ramp, w + 502 + 150);
}
