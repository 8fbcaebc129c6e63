#include "common.h"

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

#endif

}  // namespace ctg::tests
