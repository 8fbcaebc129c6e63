#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "common.h"

namespace ctg::tests {

#if !defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

void random_scene_run(TestContext& ctx, uint64_t seed) {
  Bench bench(seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.stream.set_ready_percent(70);

  model::Config config = reduced_config(random);
  config.num_slots = 2;
  config.decim = unsigned(random() % 3);
  const unsigned window = config.fft_size() * config.decimation();
  for (auto& profile : config.profile) profile.ramp_len = uint16_t(profile.adc_start + window + random() % 8);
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
  config.window_en = random() % 2;
  hann_window(config, config.fft_size());
  const unsigned pairs = config.fft_size() / 2;
  config.bin_count = 2 * (1 + unsigned(random() % pairs));
  config.first_bin = 2 * unsigned(random() % ((config.fft_size() - config.bin_count) / 2 + 1));
  config.packet_pairs = 1 + unsigned(random() % 64);
  config.range_shift = config.log2_fft - 1 + unsigned(random() % 3);
  ctx.note(format("D %u, DC_MODE %u, WINDOW_EN %d, bins %u+%u, PACKET_PAIRS %u, RANGE_SHIFT %u, taper %u guard %u",
                  config.decimation(), config.dc_mode, config.window_en, config.first_bin, config.bin_count,
                  config.packet_pairs, config.range_shift, config.ifm_taper_len, config.ifm_guard));

  const scene::Scene scene = random_scene(random, config, true);
  stream_run(ctx, bench, config, scene, 2);
  check_clean(ctx, dut);
}

}  // namespace

// Random scenes (targets, noise, an interfering chirp) through a reduced
// frame with random front-end settings; the stream equals the model
CTG_TEST(stream_random_scenes) { random_scene_run(ctx, ctx.seed); }

// A second draw of the same, so one seed covers two settings
CTG_TEST(stream_random_scenes_second) { random_scene_run(ctx, ctx.seed * 1000003 + 17); }

namespace {

void stall_run(TestContext& ctx, unsigned slots, unsigned log2_chirps) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.stream.set_chirp_stall(kChirpStall);

  model::Config config = default_frame_config(random);
  config.num_slots = slots;
  config.log2_chirps = log2_chirps;
  config.ifm_enable = true;
  config.range_shift = 9;
  const scene::Scene scene = random_scene(random, config, true);
  stream_run(ctx, bench, config, scene, 1);
  check_clean(ctx, dut);
  ctx.note(format("%lld stalls of %lld core cycles for %u chirps", (long long)dut.stream.stalls(),
                  (long long)kChirpStall, config.chirps_per_frame()));
  ctx.check(dut.stream.stalls() == int64_t(config.chirps_per_frame()), "not one stall per chirp");
}

}  // namespace

// 20 us tready stall once per chirp at the default chirp size, 16 chirps
CTG_TEST(stream_stall_reduced) { stall_run(ctx, 1, 4); }

// Target 2: the same over the default frame, 12 slots of 64 chirps
CTG_TEST(target2_stream_stall) { stall_run(ctx, 12, 6); }

namespace {

// Writes what the NumPy check needs: per chirp and lane the 16-bit FFT
// input, the window, the model's output with each bin's exponent, the model's
// cube samples and the samples decoded from the stream with their group
// exponents. Little endian int32 throughout.
void write_sqnr_file(const std::string& path, const model::Config& config, const Expected& expected,
                     const std::vector<harness::StreamPacket>& packets, size_t first_packet) {
  std::FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) throw Failure("cannot write " + path);
  auto put = [file](int32_t value) { std::fwrite(&value, sizeof(value), 1, file); };
  const unsigned points = config.fft_size();
  put(int32_t(points));
  put(int32_t(expected.chirps.size()));
  put(int32_t(config.range_shift));
  for (unsigned n = 0; n < points; ++n) put(config.window_en ? std::min<int32_t>(config.range_window[n], 32768) : 32768);

  // Stream bytes of each chirp in record order
  size_t packet = first_packet;
  for (const model::ChirpResult& chirp : expected.chirps) {
    std::vector<uint8_t> exponents;
    std::vector<uint8_t> records;
    while (packet < packets.size() && records.size() < size_t(points / 2) * 64) {
      const auto& bytes = packets[packet].bytes;
      const harness::PacketHeader header = packets[packet].header();
      const unsigned pairs = header.bins / 2;
      const size_t body = harness::PacketHeader::kBytes + 16 * ((pairs + 15) / 16);
      for (unsigned r = 0; r < pairs && body + 64 * (r + 1) <= bytes.size(); ++r) {
        exponents.push_back(bytes[harness::PacketHeader::kBytes + r]);
        records.insert(records.end(), bytes.begin() + long(body + 64 * r), bytes.begin() + long(body + 64 * (r + 1)));
      }
      ++packet;
    }
    records.resize(size_t(points / 2) * 64, 0);
    exponents.resize(points / 2, 0);
    for (int lane = 0; lane < model::kLanes; ++lane) {
      for (unsigned n = 0; n < points; ++n) {
        put(chirp.blanked.re(n, lane));
        put(chirp.blanked.im(n, lane));
      }
      for (unsigned k = 0; k < points; ++k) {
        put(chirp.range.mantissa.re(k, lane));
        put(chirp.range.mantissa.im(k, lane));
        put(chirp.range.exponent_at(k, lane));
      }
      for (unsigned k = 0; k < points; ++k) {
        put(chirp.range.bins.re(k, lane));
        put(chirp.range.bins.im(k, lane));
      }
      for (unsigned k = 0; k < points; ++k) {
        const unsigned pair = k / 2;
        const unsigned exponent = (exponents[pair] >> (4 * (k % 2))) & 0xf;
        const size_t offset = size_t(pair) * 64 + 32 * (k % 2) + 2 * lane;
        put(int32_t(int8_t(records[offset])) * (1 << exponent));
        put(int32_t(int8_t(records[offset + 1])) * (1 << exponent));
        put(int32_t(exponent));
      }
    }
  }
  std::fclose(file);
}

}  // namespace

// Target 3: range-FFT SQNR for a complex tone 6 dB below full scale at
// N = 1,024, decimation 1, window at unity and then Hann. The NumPy check
// computes float64 spectra of the same FFT input.
CTG_TEST(target3_sqnr) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  const double frequency = 1.0e6 + 18.0e6 * double(random() % 100000) / 100000.0;
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), frequency, -6.0));
  ctx.note(format("tone at %.6f MHz, -6 dBFS", frequency / 1e6));

  model::Config config;
  config.num_slots = 1;
  config.log2_chirps = 4;
  config.log2_fft = 10;
  config.decim = 0;
  for (auto& profile : config.profile) {
    profile.idle = 120;
    profile.adc_start = 1;
    profile.ramp_len = 1025;
    profile.tx_lead = 10;
  }
  config.dither_en = false;
  config.frame_limit = 1;
  config.frame_period = uint32_t(longest_frame(config) + 100);
  config.first_bin = 0;
  config.bin_count = 1024;
  config.packet_pairs = 64;

  // The range-scale shift that keeps the most bits while no lane can
  // saturate: the DFT peak of the tone is N times its 16-bit amplitude
  const double amplitude = 4.0 * std::floor(scene::kFullScale * std::pow(10.0, -6.0 / 20.0) + 0.5);
  config.range_shift = 0;
  while (1024.0 * amplitude / double(1u << config.range_shift) >= 32767.0) ++config.range_shift;
  ctx.note(format("RANGE_SHIFT %u (DFT peak %.0f on the 16-bit scale)", config.range_shift,
                  1024.0 * amplitude / double(1u << config.range_shift)));

  const char* cases[2] = {"unity", "hann"};
  for (int windowed = 0; windowed < 2; ++windowed) {
    model::Config run = config;
    run.window_en = true;
    if (windowed) hann_window(run, 1024);
    const size_t first_packet = dut.stream.packets().size();
    const size_t before = frame_starts(dut).size();
    program(dut, run);
    apply(dut);
    wait_frame_starts(dut, before + 1, 1000);
    const auto expected = master_frames(run, frame_starts(dut)[before], uint32_t(before), 1,
                                        uint8_t(windowed + 1), time_bus(dut));
    wait_adc_cycle(sim, expected.back().last_end + 8);
    wait_frame_report(dut, uint32_t(before), 400000);

    model::FrameModel frame_model(model::Build::kHead);
    const Expected want = model_frames(frame_model, run, expected, dut);
    compare_stream(ctx, dut, want, first_packet);
    const std::string path = ctx.out_dir + "/target3_" + cases[windowed] + ".bin";
    write_sqnr_file(path, run, want, dut.stream.packets(), first_packet);
  }
  check_clean(ctx, dut);

  // NumPy float64 reference
  const char* script = std::getenv("CTG_SQNR_SCRIPT");
  const std::string command = std::string("python3 ") + (script ? script : "dv/tests/sqnr.py") + " " + ctx.out_dir +
                              "/target3_unity.bin " + ctx.out_dir + "/target3_hann.bin";
  std::fflush(stdout);
  const int status = std::system(command.c_str());
  ctx.check(status == 0, format("the NumPy SQNR check failed (status %d): %s", status, command.c_str()));
}

#endif

}  // namespace ctg::tests
