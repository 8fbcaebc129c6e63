#include <algorithm>
#include <cmath>
#include <filesystem>

#include "backend_check.h"
#include "backend_files.h"

namespace ctg::tests {

#if defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

// Core cycles a frame needs: acquisition, then the Doppler phase with a
// generous margin
int64_t frame_budget(const model::Config& config) {
  const int64_t acquisition = 8 * int64_t(config.frame_period);
  const int64_t doppler = int64_t(config.bin_count) * config.num_slots * 16 * config.chirps_per_slot() / 2;
  return acquisition + 4 * doppler + 400000;
}

struct BackendRun {
  FullRun run;
  std::vector<BackendFrame> frames;
};

// Frames of one APPLY through the back end. Counts and logs start clean,
// and each frame's write-back, RD map, list and memory order are compared
// with the model.
BackendRun run_backend(TestContext& ctx, Bench& bench, const model::Config& config,
                       const model::BackendConfig& backend, const scene::Scene& scene, unsigned frames,
                       uint32_t first_frame, bool order = true) {
  Device& dut = bench.dut();
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  harness::RdMonitor::instance().clear();
  BackendRun result;
  result.run = full_frames(bench, config, scene, frames, first_frame, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
  });
  for (unsigned k = 0; k < frames; ++k) {
    result.frames.push_back(backend_frame(backend, result.run.expected, first_frame + k));
    const model::BackendResult& model = result.frames.back().result;
    std::string listed;
    for (size_t n = 0; n < std::min<size_t>(model.list.size(), 6); ++n)
      listed += format(" (%u, %u)", model.list[n].range_bin, model.list[n].doppler_bin);
    ctx.note(format("model, frame %u: %zu detections, %zu listed, %u overwritten, first in the list:%s",
                    first_frame + k, model.found.size(), model.list.size(), model.overwritten, listed.c_str()));
  }
  size_t cell = 0;
  for (unsigned k = 0; k < frames; ++k) {
    const uint32_t frame = first_frame + k;
    wait_list(dut, frame, frame_budget(config));
    const BackendFrame& expected = result.frames[k];
    compare_write_back(ctx, dut, expected);
    cell = compare_rd_map(ctx, expected, cell);
    compare_list(ctx, dut, expected, k + 1 == frames);
    if (order) check_backend_order(ctx, dut, expected, backend);
  }
  return result;
}

// FLOAT CHECKS

std::string case_folder(const TestContext& ctx, const std::string& part) {
  return ctx.out_dir + "/" + ctx.name + "/" + part;
}

BackendFiles float_files(TestContext& ctx, Bench& bench, const std::string& part, const model::Config& config,
                         const model::BackendConfig& backend, const FullRun& run,
                         const std::vector<BackendFrame>& frames) {
  return write_backend_files(ctx, bench.dut(), case_folder(ctx, part), config, backend, run, frames, false);
}

// One interpreter for every set of files, because loading SciPy takes
// longer than checking a small frame
bool float_cfar(TestContext& ctx, const std::vector<BackendFiles>& sets, const std::vector<std::string>& extra = {}) {
  std::vector<std::string> arguments;
  for (const BackendFiles& files : sets) {
    if (!arguments.empty()) arguments.push_back("--next");
    arguments.insert(arguments.end(), {"--config", files.config, "--schedule", files.schedule, "--samples",
                                       files.samples, "--backend", files.backend});
    arguments.insert(arguments.end(), extra.begin(), extra.end());
  }
  return run_script(ctx, "check_cfar_float_sets.py", arguments);
}

// The model's lists against a float64 CFAR on the pins the device was
// driven with. The samples are the bulk of the files, so they are removed
// once the check passes, and every file stays after a failure.
void check_in_float(TestContext& ctx, const std::vector<BackendFiles>& sets) {
  if (float_cfar(ctx, sets))
    for (const BackendFiles& files : sets) std::filesystem::remove(files.samples);
}

scene::Scene quiet_scene(std::mt19937_64& random) {
  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  scene.noise_on = true;
  scene.noise_dbfs = -60.0;
  return scene;
}

// Beat frequency of a map row for the scene slope, at the centre of its bin
double row_range(const model::Config& config, const scene::Scene& scene, double bin) {
  const double rate = 50.0e6 / config.decimation();
  const double beat = bin * rate / config.fft_size();
  return beat * scene::kLightSpeed / (2.0 * scene.slope_hz_per_s);
}

// Velocity whose Doppler phase steps by cycles per loop, for a chirp
// period of the given ADC cycles (one slot)
double bin_velocity(double cycles_per_loop, int64_t loop_cycles) {
  const double doppler = cycles_per_loop * 50.0e6 / double(loop_cycles);
  return doppler * scene::kLightSpeed / (2.0 * scene::kCarrierHz);
}

int64_t loop_cycles(const model::Config& config);

// A target whose beat plus Doppler shift falls on the centre of a range bin
// and whose phase steps by cycles_per_loop from loop to loop
scene::Target centred_target(const model::Config& config, const scene::Scene& scene, double bin,
                             double cycles_per_loop, double dbfs) {
  const double doppler = cycles_per_loop * 50.0e6 / double(loop_cycles(config));
  const double bin_hz = 50.0e6 / config.decimation() / config.fft_size();
  scene::Target target;
  target.range_m = row_range(config, scene, bin - doppler / bin_hz);
  target.velocity_mps = bin_velocity(cycles_per_loop, loop_cycles(config));
  target.amplitude_dbfs = dbfs;
  return target;
}

int64_t loop_cycles(const model::Config& config) {
  int64_t cycles = 0;
  for (unsigned t = 0; t < config.num_slots; ++t)
    cycles += int64_t(config.profile_of_slot(t).idle) + config.profile_of_slot(t).ramp_len;
  return cycles;
}

// Scales near the mean of each arm's estimate, so noise cells pass often
// and a frame gives many detections: the range weights carry the mean,
// the Doppler CA sum holds 2 Td cells, GO and SO compare sums of Td cells
// and OS picks one cell
void busy_scales(model::BackendConfig& config, std::mt19937_64& random) {
  const double k = 1.0 + 0.3 * double(random() % 1000) / 1000.0;
  config.range_scale = uint16_t(256.0 * k);
  double cells = 1.0;
  if (config.doppler_mode == model::kCfarCa) cells = 2.0 * config.doppler_train;
  if (config.doppler_mode == model::kCfarGo || config.doppler_mode == model::kCfarSo) cells = config.doppler_train;
  config.doppler_scale = uint16_t(std::max(1.0, std::floor(256.0 * k / cells + 0.5)));
}

// A Doppler shift that keeps strong peaks out of saturation and the noise
// above the map's LSB
unsigned quiet_shift(const model::Config& config, std::mt19937_64& random) {
  const unsigned low = config.log2_chirps > 3 ? config.log2_chirps - 3 : 0;
  return low + unsigned(random() % 2);
}

// Noise well above the map's LSB with two weak targets, so that noise
// cells pass often and the list holds many entries
scene::Scene busy_scene(std::mt19937_64& random, const model::Config& config) {
  scene::Scene scene = quiet_scene(random);
  for (int k = 0; k < 2; ++k) {
    const double bin = 4.0 + double(random() % (config.bin_count - 8));
    const double cycles = double(random() % 1000) / 1000.0 - 0.5;
    scene.targets.push_back(centred_target(config, scene, bin, cycles, -30.0 - 10.0 * k));
  }
  return scene;
}

void size_case(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned log2_fft, unsigned bin_count) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, slots, log2_chirps, log2_fft, bin_count);
  config.first_bin = 2 * unsigned(random() % ((config.fft_size() - bin_count) / 2 + 1));
  model::BackendConfig backend = backend_of(config);
  backend.window_en = random() % 2;
  doppler_hann(backend);
  backend.doppler_shift = std::min(log2_chirps + 1, quiet_shift(config, random));
  backend.nci_shift = unsigned(random() % 4);
  busy_scales(backend, random);
  ctx.note(format("S %u, Nc %u, N %u, bins %u+%u, Doppler window %d, DOPPLER_SHIFT %u, NCI_SHIFT %u", slots,
                  1u << log2_chirps, 1u << log2_fft, config.first_bin, bin_count, backend.window_en,
                  backend.doppler_shift, backend.nci_shift));
  const BackendRun run = run_backend(ctx, bench, config, backend, busy_scene(random, config), 1, 0);
  check_in_float(ctx, {float_files(ctx, bench, "frame0", config, backend, run.run, run.frames)});
  const uint32_t wanted = run.frames[0].result.list_overflow() ? 1u << reg::err::kListOverflow : 0u;
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == wanted, format("ERR_STATUS 0x%03x, 0x%03x expected", errors, wanted));
  if (wanted)
    ctx.check(read_err_count(dut, reg::err::kListOverflow) == 1, "LIST_OVERFLOW not counted once for the frame");
  check_bursts(ctx, dut);
}

}  // namespace

// SIZES

// Every write-back byte, the RD map at the CFAR input and the list equal to
// the model at the corners of the size range
CTG_TEST(backend_size_s1_nc256) { size_case(ctx, 1, 8, 7, 64); }
CTG_TEST(backend_size_s12_nc16) { size_case(ctx, 12, 4, 7, 128); }
CTG_TEST(backend_size_n1024) { size_case(ctx, 1, 4, 10, 1024); }
CTG_TEST(backend_size_default) { size_case(ctx, 12, 6, 9, 512); }

// CFAR MODES

namespace {

struct CfarSetting {
  unsigned range_mode;
  unsigned doppler_mode;
  unsigned os_rank;
  unsigned range_guard;
  unsigned range_train;
  unsigned doppler_guard;
  unsigned doppler_train;
  unsigned list_depth;
  bool random_weights;
};

// One frame per setting, frame numbers running on, each compared with the
// model record for record
void cfar_sweep(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned bin_count,
                const std::vector<CfarSetting>& settings) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, slots, log2_chirps, 7, bin_count);

  uint32_t frame = 0;
  std::vector<BackendFiles> sets;
  for (const CfarSetting& setting : settings) {
    model::BackendConfig backend = backend_of(config);
    backend.range_mode = setting.range_mode;
    backend.doppler_mode = setting.doppler_mode;
    backend.os_rank = setting.os_rank;
    backend.range_guard = setting.range_guard;
    backend.range_train = setting.range_train;
    backend.doppler_guard = setting.doppler_guard;
    backend.doppler_train = setting.doppler_train;
    backend.list_depth = setting.list_depth;
    backend.doppler_shift = quiet_shift(config, random);
    backend.nci_shift = unsigned(random() % 3);
    busy_scales(backend, random);
    mean_weights(backend);
    if (setting.random_weights)
      for (unsigned j = 0; j < setting.range_train; ++j) {
        backend.cfar_weight[j] = uint16_t(random() % 65536);
        backend.cfar_weight[16 + j] = uint16_t(random() % 65536);
      }
    const std::string rule = backend.check();
    if (!rule.empty()) throw Failure("setting breaks a rule of the model: " + rule);
    backend.window_en = true;
    doppler_hann(backend);
    const BackendRun run = run_backend(ctx, bench, config, backend, busy_scene(random, config), 1, frame);
    const BackendFrame& result = run.frames.back();
    ctx.note(format("frame %u: range mode %u Gr %u Tr %u, Doppler mode %u Gd %u Td %u k %u, M %u: %zu found, %zu "
                    "listed, %u overwritten",
                    frame, setting.range_mode, setting.range_guard, setting.range_train, setting.doppler_mode,
                    setting.doppler_guard, setting.doppler_train, setting.os_rank, setting.list_depth,
                    result.result.found.size(), result.result.list.size(), result.result.overwritten));
    sets.push_back(float_files(ctx, bench, format("frame%u", frame), config, backend, run.run, run.frames));
    ++frame;
  }
  check_in_float(ctx, sets);
}

}  // namespace

// CA, GO and SO on the range arm alone and on the Doppler arm alone, and
// both arms together
CTG_TEST(backend_cfar_arm_modes) {
  cfar_sweep(ctx, 2, 4, 64,
             {{1, 0, 1, 2, 8, 2, 4, 1024, false},
              {2, 0, 1, 1, 4, 2, 4, 1024, false},
              {3, 0, 1, 3, 2, 2, 4, 1024, true},
              {0, 1, 1, 2, 8, 2, 4, 1024, false},
              {0, 2, 1, 2, 8, 1, 3, 1024, false},
              {0, 3, 1, 2, 8, 0, 5, 1024, false},
              {2, 3, 1, 2, 6, 1, 2, 1024, true},
              {0, 0, 1, 2, 8, 2, 4, 1024, false}});
}

// OS mode with several ranks, the range arm on
CTG_TEST(backend_cfar_os_ranks) {
  cfar_sweep(ctx, 2, 5, 64,
             {{1, 4, 1, 2, 8, 2, 4, 1024, false},
              {1, 4, 6, 2, 8, 2, 4, 1024, false},
              {1, 4, 8, 2, 8, 2, 4, 1024, false},
              {0, 4, 12, 2, 8, 1, 6, 1024, false}});
}

// Guard and training at their limits (Gr + Tr = 16, Gd + Td = 16 with
// 2 (Gd + Td) + 1 = 33 <= Nc), random weights, and M from 1 to 1,024
CTG_TEST(backend_cfar_limits) {
  cfar_sweep(ctx, 1, 6, 34,
             {{1, 1, 1, 0, 16, 0, 16, 1024, true},
              {2, 3, 1, 15, 1, 15, 1, 1, false},
              {3, 2, 1, 1, 15, 1, 15, 2, false},
              {1, 4, 24, 4, 12, 4, 12, 1024, true},
              {1, 4, 1, 12, 4, 12, 4, 7, true}});
}

// CHAPTER EXAMPLE

// "Automotive Radar", section 20.3: three targets at 30 m with Doppler
// shifts of 18.5, 11.4 and -2.8 kHz, and the ramp of 500 MHz in 0.5 ms.
// Section 20.9: 51.2 us of sampling per pulse, 5 us between pulses and 256
// pulses. Our own choices map these onto one slot of 256 chirps, N = 1,024
// complex samples at 25 Msps (D = 2), both windows Hann and the default
// CFAR. The expected bins follow from the physics below, the beat and the
// Doppler shift both landing in the range spectrum of a chirp.
CTG_TEST(backend_chapter_example) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  const double ramp_slope = 500.0e6 / 0.5e-3;
  const double target_range = 30.0;
  const double doppler_hz[3] = {18.5e3, 11.4e3, -2.8e3};
  const int64_t sampling_cycles = 2560;  // 51.2 us at 50 MHz
  const int64_t gap_cycles = 250;        // 5 us

  model::Config config = backend_front(random, 1, 8, 10, 64);
  config.decim = 1;
  for (auto& profile : config.profile) {
    profile.adc_start = uint16_t(sampling_cycles - 2048);
    profile.ramp_len = uint16_t(sampling_cycles);
    profile.idle = uint16_t(gap_cycles);
    profile.tx_lead = 10;
  }
  config.slot[0].tx_enable = 1;
  config.window_en = true;
  hann_window(config, config.fft_size());
  config.range_shift = 10;
  config.frame_period = uint32_t(longest_frame(config) + 64);

  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = ramp_slope;
  scene.noise_on = true;
  scene.noise_dbfs = -70.0;
  for (double shift : doppler_hz) {
    scene::Target target;
    target.range_m = target_range;
    target.velocity_mps = shift * scene::kLightSpeed / (2.0 * scene.carrier_hz);
    target.amplitude_dbfs = -20.0;
    scene.targets.push_back(target);
  }

  model::BackendConfig backend = backend_of(config);
  backend.window_en = true;
  doppler_hann(backend);

  // Expected bins: range from the beat plus the Doppler shift over the bin
  // width of 25 MHz / 1,024, Doppler from the phase step per chirp period
  const double bin_hz = 25.0e6 / 1024.0;
  const double period_s = double(sampling_cycles + gap_cycles) / 50.0e6;
  const double beat_hz = 2.0 * ramp_slope * target_range / scene::kLightSpeed;
  std::vector<std::pair<unsigned, unsigned>> wanted;
  for (double shift : doppler_hz) {
    const unsigned range_bin = unsigned(std::lround((beat_hz + shift) / bin_hz));
    const long step = std::lround(shift * period_s * 256.0);
    wanted.push_back({range_bin, unsigned(((step % 256) + 256) % 256)});
  }
  std::sort(wanted.begin(), wanted.end());

  const BackendRun run = run_backend(ctx, bench, config, backend, scene, 1, 0);
  std::vector<std::pair<unsigned, unsigned>> seen;
  const harness::DetectionList list = harness::read_list(dut.memory.storage(), backend.list_base[0],
                                                         dut.host.read(reg::kListCount) & 0x7ff);
  for (const harness::ListRecord& record : list.records) seen.push_back({record.range_bin, record.doppler_bin});
  std::sort(seen.begin(), seen.end());
  std::string text;
  for (const auto& [range_bin, doppler_bin] : wanted) text += format(" (%u, %u)", range_bin, doppler_bin);
  std::string found;
  for (const auto& [range_bin, doppler_bin] : seen) found += format(" (%u, %u)", range_bin, doppler_bin);
  ctx.note("expected range and Doppler bins:" + text + "; listed:" + found);
  ctx.check(seen == wanted, "the list does not hold exactly the three targets at their bins");
  ctx.check(run.frames[0].result.list.size() == 3,
            format("the model lists %zu detections, three expected", run.frames[0].result.list.size()));

  // Float CFAR, and the float Doppler spectra and map against their error
  // budget, on the same frame
  const BackendFiles files =
      write_backend_files(ctx, dut, case_folder(ctx, "frame0"), config, backend, run.run, run.frames, true);
  std::string cells;
  for (const auto& [range_bin, doppler_bin] : wanted)
    cells += format("%s%u:%u", cells.empty() ? "" : ",", range_bin, doppler_bin);
  const bool cfar = float_cfar(ctx, {files}, {"--expect-detections", "3", "--expect-cells", cells});
  const bool spectra = run_script(ctx, "check_backend.py",
                                  {"--config", files.config, "--schedule", files.schedule, "--cube", files.cube,
                                   "--backend", files.backend, "--expect-detections", "3", "--expect-cells", cells});
  if (cfar && spectra) std::filesystem::remove(files.samples);
}

// LIST DEPTH

namespace {

// Still targets without noise or dither give the same samples in every
// chirp of every frame, so every frame has the same map
scene::Scene still_scene(std::mt19937_64& random, const model::Config& config, int targets) {
  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  for (int k = 0; k < targets; ++k) {
    scene::Target target;
    target.range_m = row_range(config, scene, 3.0 + 7.3 * k);
    target.amplitude_dbfs = -14.0 - 3.0 * k;
    target.azimuth_deg = 7.0 * k;
    scene.targets.push_back(target);
  }
  return scene;
}

}  // namespace

// The same frame with M = 1,024, then M equal to the detections found,
// then one fewer: the list fills exactly, then drops its farthest entry
// and counts one overwrite
CTG_TEST(backend_list_fill_at_m) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 2, 4, 7, 64);
  const scene::Scene scene = still_scene(random, config, 4);
  model::BackendConfig backend = backend_of(config);
  backend.nci_shift = 4;
  backend.range_scale = 0x200;
  backend.doppler_scale = 0x200;

  const BackendRun open = run_backend(ctx, bench, config, backend, scene, 1, 0);
  const size_t found = open.frames[0].result.found.size();
  ctx.note(format("%zu detections with M = 1,024", found));
  if (found < 2) throw Failure("the scene gives fewer than two detections, so M cannot be set below them");

  backend.list_depth = unsigned(found);
  const BackendRun exact = run_backend(ctx, bench, config, backend, scene, 1, 1);
  ctx.check(exact.frames[0].result.list.size() == found && exact.frames[0].result.overwritten == 0,
            "model: the list at M does not hold every detection");
  ctx.check(!err_status(dut, reg::err::kListOverflow), "LIST_OVERFLOW raised with the list filled exactly at M");

  backend.list_depth = unsigned(found - 1);
  const BackendRun over = run_backend(ctx, bench, config, backend, scene, 1, 2);
  const harness::DetectionList list =
      harness::read_list(dut.memory.storage(), backend.list_base[0], unsigned(found - 1));
  ctx.check(list.header.count == found - 1 && list.header.overwritten == 1 &&
                (list.header.status & harness::ListHeader::kListOverflow),
            "header at M + 1: " + list.header.describe());
  ctx.check(err_status(dut, reg::err::kListOverflow) && read_err_count(dut, reg::err::kListOverflow) == 1,
            format("LIST_OVERFLOW status %d, count %u; one expected", err_status(dut, reg::err::kListOverflow),
                   read_err_count(dut, reg::err::kListOverflow)));
  const model::Detection& farthest = exact.frames[0].result.list.front();
  bool farthest_kept = false;
  for (const harness::ListRecord& record : list.records)
    farthest_kept |= record.range_bin == farthest.range_bin && record.doppler_bin == farthest.doppler_bin;
  ctx.check(!farthest_kept, "the farthest detection was kept at M + 1");
}

// DOPPLER WRAP AND RANGE EDGES

// Two equal saturated cells at Doppler bins Nc - 1 and 0 of one row give
// one detection at bin 0, a target half a bin below 0 straddles the wrap,
// and targets on the first and last rows are detected with their side
// dropped
CTG_TEST(backend_doppler_wrap_and_edges) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 1, 5, 7, 32);
  config.first_bin = 40;
  config.slot[0].tx_enable = 1;
  const unsigned rows = config.bin_count;
  const unsigned chirps = config.chirps_per_slot();

  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  auto add = [&](double bin, double cycles_per_loop, double dbfs) {
    scene.targets.push_back(centred_target(config, scene, bin, cycles_per_loop, dbfs));
  };
  const unsigned middle = 16;
  add(config.first_bin + middle, -1.0 / chirps, -12.0);
  add(config.first_bin + middle, 0.0, -12.0);
  add(config.first_bin + 8, -0.5 / chirps, -40.0);
  add(config.first_bin, 5.0 / chirps, -20.0);
  add(config.first_bin + rows - 1, 11.0 / chirps, -20.0);

  model::BackendConfig backend = backend_of(config);
  backend.range_guard = 1;
  backend.range_train = 4;
  mean_weights(backend);
  // Saturation needs A >> NCI_SHIFT at 2^24 or more, while the Doppler arm
  // sees the BFP error floor about 48 dB below the strong pair; NCI_SHIFT 8
  // keeps both pair cells saturated and that floor well under the scale
  backend.nci_shift = 8;
  backend.doppler_shift = 0;
  backend.doppler_scale = 0x400;

  const BackendRun run = run_backend(ctx, bench, config, backend, scene, 1, 0);
  const model::BackendResult& result = run.frames[0].result;
  const unsigned row = middle;
  const uint32_t top = model::kMapWordMax;
  ctx.check(result.power(row, chirps - 1) == top && result.power(row, 0) == top,
            format("model: cells (%u, %u) and (%u, 0) read %u and %u, both saturated expected", row, chirps - 1, row,
                   result.power(row, chirps - 1), result.power(row, 0)));
  unsigned at_zero = 0;
  unsigned at_last = 0;
  unsigned straddle = 0;
  bool first_row = false;
  bool last_row = false;
  const harness::DetectionList list = harness::read_list(dut.memory.storage(), backend.list_base[0],
                                                         unsigned(result.list.size()));
  for (const harness::ListRecord& record : list.records) {
    if (record.range_bin == config.first_bin + row && record.doppler_bin == 0) ++at_zero;
    if (record.range_bin == config.first_bin + row && record.doppler_bin == chirps - 1) ++at_last;
    straddle += record.range_bin == config.first_bin + 8 && (record.doppler_bin == 0 || record.doppler_bin == chirps - 1);
    first_row |= record.range_bin == config.first_bin && (record.flags & 2);
    last_row |= record.range_bin == config.first_bin + rows - 1 && (record.flags & 1);
  }
  ctx.check(at_zero == 1 && at_last == 0,
            format("row %u: %u detections at bin 0 and %u at bin %u; one at bin 0 only expected", row, at_zero,
                   at_last, chirps - 1));
  ctx.check(straddle == 1, format("%u detections of the target straddling the wrap, one expected", straddle));
  ctx.check(first_row && last_row, format("detections with the dropped side flag: first row %d, last row %d",
                                          first_row, last_row));
}

// LIST ERRORS

namespace {

// Rises of irq, as core cycles
class IrqWatch {
 public:
  explicit IrqWatch(Device& device) {
    Device* target = &device;
    device.sim().on_core_rise([this, target] {
      const bool level = target->top().irq;
      if (level && !level_) rises_.push_back(target->sim().core_cycle() - 1);
      level_ = level;
    });
  }
  const std::vector<int64_t>& rises() const { return rises_; }

 private:
  bool level_ = false;
  std::vector<int64_t> rises_;
};

}  // namespace

// The last record write of a list answered with SLVERR and its response
// held back: the header waits for it, carries BAD, and DETECTIONS follows
// the header's own response
CTG_TEST(backend_list_record_slverr) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 2, 4, 7, 64);
  const scene::Scene scene = still_scene(random, config, 4);
  model::BackendConfig backend = backend_of(config);
  backend.nci_shift = 4;
  backend.range_scale = 0x200;
  backend.doppler_scale = 0x200;

  // Frame 0 gives the count, frame 1 (buffer B) meets the error
  const BackendRun open = run_backend(ctx, bench, config, backend, scene, 1, 0);
  const size_t count = open.frames[0].result.list.size();
  if (count == 0) throw Failure("the scene gives no detection");
  const uint64_t last_record = backend.list_base[1] + 32 + 32 * (count - 1);
  dut.memory.inject_error(last_record, last_record + 31, reg::kSlverr);
  dut.memory.hold_response(reg::kClientList, last_record, last_record + 31, 4000);
  dut.host.write(reg::kErrStatus, 0x1ff);
  dut.host.write(reg::kIrqStatus, 0x1f);
  dut.host.write(reg::kIrqEnable, reg::kIrqDetections);
  IrqWatch irq(dut);

  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  harness::RdMonitor::instance().clear();
  FullRun run = full_frames(bench, config, scene, 1, 1, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
  });
  bench.sim.run_until([&] { return !irq.rises().empty(); }, frame_budget(config), "the DETECTIONS interrupt");
  ctx.check(dut.memory.error_responses() == 1, format("%lld SLVERR responses given, one expected",
                                                     (long long)dut.memory.error_responses()));
  BackendFrame expected = backend_frame(backend, run.expected, 1, dut.memory.error_responses() > 0);
  compare_write_back(ctx, dut, expected);
  compare_rd_map(ctx, expected, 0);
  compare_list(ctx, dut, expected, true);
  check_backend_order(ctx, dut, expected, backend);

  const harness::DetectionList list = harness::read_list(dut.memory.storage(), backend.list_base[1], unsigned(count));
  ctx.check((list.header.status & harness::ListHeader::kBad) != 0, "header without BAD: " + list.header.describe());
  int64_t header_response = -1;
  for (const harness::WriteBurst& burst : dut.memory.bursts())
    if (burst.id == reg::kClientList && burst.address == backend.list_base[1]) header_response = burst.response_cycle;
  ctx.note(format("header response in cycle %lld, irq rises in cycle %lld", (long long)header_response,
                  (long long)irq.rises().front()));
  ctx.check(header_response >= 0 && irq.rises().front() > header_response,
            "the DETECTIONS interrupt did not follow the header's response");
  const uint32_t info = dut.host.read(reg::kAxiErrInfo);
  ctx.check(info == ((reg::kSlverr << 2) | reg::kClientList), format("AXI_ERR_INFO 0x%x, list client SLVERR expected", info));
}

// DECERR on one read beat of the first segment: the phase completes, the
// frame is marked BAD in its header and AXI_ERR_INFO names the Doppler
// client. The data of that beat is not specified at the ports, so the
// write-back and the map are not compared here.
CTG_TEST(backend_read_decerr) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 2, 4, 7, 64);
  model::BackendConfig backend = backend_of(config);
  const uint64_t first = backend.record_address(0, backend.pairs() - 1, 0, 0);
  dut.memory.inject_read_error(first, first + 31, reg::kDecerr);
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  harness::RdMonitor::instance().clear();
  const FullRun run = full_frames(bench, config, random_scene(random, config, false), 1, 0, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
  });
  const uint32_t count = wait_list(dut, 0, frame_budget(config));
  const harness::DetectionList list = harness::read_list(dut.memory.storage(), backend.list_base[0], count);
  ctx.check(dut.memory.read_error_responses() == 1, "the memory did not give the DECERR beat");
  ctx.check((list.header.status & harness::ListHeader::kBad) != 0, "header without BAD: " + list.header.describe());
  const uint32_t info = dut.host.read(reg::kAxiErrInfo);
  ctx.check(err_status(dut, reg::err::kAxiError) && info == ((reg::kDecerr << 2) | reg::kClientDoppler),
            format("AXI_ERROR %d, AXI_ERR_INFO 0x%x; Doppler client DECERR expected", err_status(dut, reg::err::kAxiError),
                   info));
  const FrameReport report = read_frame_report(dut);
  ctx.note(format("FRAME_STATUS 0x%04x after the back end", report.status));
  wait_backend_idle(dut, 100000);
  ctx.check(dut.host.read(reg::kCubeStatus) == 0, "cube buffer still held after the list");

  // The device's list is not the model's here, so this checks the model alone
  const BackendFrame model_frame = backend_frame(backend, run.expected, 0, true);
  check_in_float(ctx, {float_files(ctx, bench, "frame0", config, backend, run, {model_frame})});
}

// RESETS AND ABORT IN THE BACK END

namespace {

// Runs one frame into its LIST phase with the list responses held back,
// so list bursts are in flight
void reach_list(Bench& bench, const model::Config& config, model::BackendConfig& backend, const scene::Scene& scene,
                FullRun& run) {
  Device& dut = bench.dut();
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  harness::RdMonitor::instance().clear();
  dut.memory.set_id_response_latency(reg::kClientList, 3000);
  run = full_frames(bench, config, scene, 1, 0, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
  });
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseList, frame_budget(config), "the LIST phase", 8);
  bench.sim.run_until(
      [&] {
        for (const harness::WriteBurst& burst : dut.memory.bursts())
          if (burst.id == reg::kClientList && burst.response_cycle < 0) return true;
        return false;
      },
      200000, "a list burst in flight");
}

model::Config reset_case_config(std::mt19937_64& random, model::BackendConfig& backend) {
  model::Config config = backend_front(random, 2, 4, 7, 64);
  backend = backend_of(config);
  backend.nci_shift = 4;
  backend.range_scale = 0x180;
  backend.doppler_scale = 0x180;
  return config;
}

}  // namespace

// Core reset in mid-LIST with list bursts in flight, an access presented in
// the first cycle after it, then a fresh run through the back end
CTG_TEST(backend_core_reset_mid_list) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::BackendConfig backend;
  const model::Config config = reset_case_config(random, backend);
  const scene::Scene scene = still_scene(random, config, 4);
  FullRun run;
  reach_list(bench, config, backend, scene, run);

  sim.run_ticks(1 + int64_t(random() % Sim::kCorePeriod));
  dut.set_core_reset(true);
  sim.run_ticks(8 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
  dut.set_core_reset(false);
  const int64_t release_core = sim.core_cycle_at(sim.now());
  harness::AxilHandle first = dut.host.post_read(reg::kBeStatus, release_core + 1, true);
  dut.host.wait(first);
  ctx.check(first->address_cycle == release_core + 3 && first->response == reg::kOkay && first->data == 0,
            format("first read after the core reset: cycle %lld after the pin rose, response %u, BE_STATUS 0x%x",
                   (long long)(first->address_cycle - release_core), first->response, first->data));
  const uint32_t cubes = dut.host.read(reg::kCubeStatus);
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x after the core reset", cubes));

  // A fresh run with the back end, frame numbers running on
  dut.memory.set_id_response_latency(reg::kClientList, 0);
  sim.run_core_cycles(20000);
  run_backend(ctx, bench, config, backend, scene, 1, numbered_frames(dut));
}

// ADC reset in mid-LIST: the frame in the back end is not touched, its
// list is written whole, and a register access in the first cycle after the
// release is taken
CTG_TEST(backend_adc_reset_mid_list) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::BackendConfig backend;
  const model::Config config = reset_case_config(random, backend);
  const scene::Scene scene = still_scene(random, config, 4);
  FullRun run;
  reach_list(bench, config, backend, scene, run);

  sim.run_ticks(1 + int64_t(random() % Sim::kAdcPeriod));
  dut.set_adc_reset(true);
  sim.run_ticks(6 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
  dut.set_adc_reset(false);
  const int64_t release_core = sim.core_cycle_at(sim.now());
  harness::AxilHandle first = dut.host.post_read(reg::kStatus, release_core + 1, true);
  dut.host.wait(first);
  ctx.check(first->response == reg::kOkay && first->address_cycle <= release_core + 3,
            format("read after the ADC reset: response %u, accepted %lld cycles after the release", first->response,
                   (long long)(first->address_cycle - release_core)));

  wait_list(dut, 0, 400000);
  BackendFrame expected = backend_frame(backend, run.expected, 0);
  compare_write_back(ctx, dut, expected);
  compare_rd_map(ctx, expected, 0);
  compare_list(ctx, dut, expected, true);
  check_backend_order(ctx, dut, expected, backend);
}

// ABORT in the DOPPLER phase: traffic stops and drains, no header is
// written, no DETECTIONS, both buffers free, and the next run completes
CTG_TEST(backend_abort_mid_doppler) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  model::BackendConfig backend;
  const model::Config config = reset_case_config(random, backend);
  const scene::Scene scene = still_scene(random, config, 4);

  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  harness::RdMonitor::instance().clear();
  full_frames(bench, config, scene, 1, 0, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
  });
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseDoppler, frame_budget(config), "the DOPPLER phase", 8);
  sim.run_core_cycles(2000 + int64_t(random() % 4000));
  dut.host.write(reg::kTableAddr, 2u << 16);
  dut.host.write(reg::kCtrl, reg::kAbort);

  // While the back end drains it stays in DOPPLER and refuses table 2
  uint32_t word = 0;
  const unsigned response = dut.host.read_response(reg::kTableData, &word);
  const uint32_t phase = dut.host.read(reg::kBeStatus) & reg::kBePhaseMask;
  const bool busy = (dut.host.read(reg::kStatus) & reg::kAbortBusy) != 0;
  ctx.note(format("table 2 read during the abort: response %u, then PHASE %u and ABORT_BUSY %d", response, phase,
                  int(busy)));
  ctx.check(phase == reg::kBePhaseDoppler || phase == 0, format("PHASE %u while the abort drains DOPPLER", phase));
  if (phase == reg::kBePhaseDoppler) {
    ctx.check(response == reg::kSlverr, "table 2 accepted while BE_STATUS still reads DOPPLER");
    ctx.check(busy, "ABORT_BUSY clear while BE_STATUS still reads DOPPLER");
  }
  dut.host.poll(reg::kCtrl, reg::kAbort, 0, 400000, "CTRL.ABORT to clear");
  const int64_t done = sim.core_cycle();
  if (response == reg::kSlverr) {
    dut.host.write(reg::kErrStatus, 1u << reg::err::kConfigRefused);
    dut.host.write(reg::err_count(reg::err::kConfigRefused), 0);
    dut.host.write(reg::kIrqStatus, reg::kIrqError);
  }
  const size_t reads = dut.memory.reads().size();
  const size_t writes = dut.memory.bursts().size();
  ctx.check(dut.memory.outstanding_reads() == 0 && dut.memory.outstanding_writes() == 0,
            format("%lld reads and %lld writes outstanding after the abort", (long long)dut.memory.outstanding_reads(),
                   (long long)dut.memory.outstanding_writes()));
  sim.run_core_cycles(50000);
  ctx.check(dut.memory.reads().size() == reads && dut.memory.bursts().size() == writes,
            format("memory traffic after the abort completed in cycle %lld", (long long)done));
  ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqDetections) == 0, "DETECTIONS raised for an aborted back end");
  ctx.check(dut.host.read(reg::kBeStatus) == 0 && dut.host.read(reg::kCubeStatus) == 0,
            format("BE_STATUS 0x%x, CUBE_STATUS 0x%x after the abort", dut.host.read(reg::kBeStatus),
                   dut.host.read(reg::kCubeStatus)));
  size_t header_bytes = 0;
  for (unsigned b = 0; b < 32; ++b) header_bytes += dut.memory.storage().writes(backend.list_base[0] + b, reg::kClientList);
  ctx.check(header_bytes == 0, "a list header was written for the aborted frame");

  run_backend(ctx, bench, config, backend, scene, 1, numbered_frames(dut));
}

// LIST WRITER AFTER AN ABORT

namespace {

// Cycles allowed from the ABORT write to ABORT_BUSY clear. The abort also
// stops the timing engine across the clock crossing, which takes a few
// hundred cycles, while a writer that stops with a burst addressed and its
// data unsent keeps the abort busy for good.
constexpr int64_t kListAbortBound = 1000;

// ABORT write cycles swept, counted from the last write-back response. The
// list's first address leaves about 135 cycles after that response and its
// last burst about 30 cycles later with W paced, so the window runs from
// the end of the DOPPLER phase to past the list's end.
constexpr int64_t kListAbortFirst = 120;
constexpr int64_t kListAbortLast = 170;

// W paced to one beat every three cycles, so that the one-beat burst's beat
// is taken in the cycle after the next burst's address
constexpr double kListAbortPace = 32.0 * 384.0 / 3.0 * 1.0e6;

struct ListAbortRun {
  int64_t abort_cycle = -1;  // write handshake of CTRL.ABORT
  int64_t done_cycle = -1;   // ABORT_BUSY seen clear, -1 if not within the bound
  std::string addresses;     // list addresses taken, cycles from the ABORT write
  std::string bursts;        // list bursts complete, beats and last beat cycle
};

}  // namespace

// Eleven records from nine beats before the end of a 4 KB page, so the list
// leaves as bursts of eight, one and two beats, and every record is read
// before the one-beat burst is sent. W is paced from the end of the
// write-back and ABORT is written at every cycle of a window across the
// list, one sub-run per cycle, so that one sub-run lands it on the one-beat
// burst's beat with the last burst addressed. Every abort must end within
// kListAbortBound cycles with nothing outstanding, and the next frame's
// list and header must equal the model.
CTG_TEST(review_list_abort_second_burst_addressed) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = backend_front(random, 2, 4, 7, 64);
  model::BackendConfig backend = backend_of(config);
  backend.doppler_shift = quiet_shift(config, random);
  backend.nci_shift = unsigned(random() % 4);
  busy_scales(backend, random);
  backend.list_depth = 11;
  const scene::Scene scene = busy_scene(random, config);

  // Record 8 on the last beat of a page, records 9 and 10 on the next one
  backend.list_base[0] = 0x0020000000ull + 4096 - 320;
  backend.list_base[1] = 0x0020100000ull + 4096 - 320;

  std::vector<int64_t> list_addresses;
  dut.memory.on_write_address([&](unsigned id, uint64_t, int64_t cycle) {
    if (id == reg::kClientList) list_addresses.push_back(cycle);
  });
  const size_t write_backs = 2 * size_t(backend.pairs()) * backend.num_slots * backend.chirps();

  auto abort_in_list = [&](int64_t offset) {
    ListAbortRun result;
    dut.memory.storage().clear_counts();
    dut.memory.clear_log();
    harness::RdMonitor::instance().clear();
    list_addresses.clear();
    const uint32_t frame = numbered_frames(dut);
    const FullRun run = full_frames(bench, config, scene, 1, frame, 0, [&](Device& device) {
      program_backend(device, backend);
      write_backend_tables(device, backend);
    });
    const BackendFrame expected = backend_frame(backend, run.expected, frame);
    if (expected.result.list.size() != 11)
      throw Failure(format("model: %zu records in the list, eleven expected", expected.result.list.size()));
    dut.host.write(reg::kIrqStatus, reg::kIrqDetections);

    size_t seen = 0;
    size_t write_back_bursts = 0;
    sim.run_until(
        [&] {
          const std::vector<harness::WriteBurst>& bursts = dut.memory.bursts();
          for (; seen < bursts.size(); ++seen) write_back_bursts += bursts[seen].id == reg::kClientDoppler;
          return write_back_bursts == write_backs && dut.memory.outstanding_writes() == 0;
        },
        frame_budget(config), "every write-back response");
    dut.memory.set_bandwidth(kListAbortPace);
    harness::AxilHandle abort = dut.host.post_write(reg::kCtrl, reg::kAbort, 0xf, sim.core_cycle() + offset, true);
    dut.host.wait(abort);
    result.abort_cycle = std::max(abort->address_cycle, abort->data_cycle);
    const int64_t limit = result.abort_cycle + kListAbortBound;
    while (sim.core_cycle() < limit)
      if ((dut.host.read(reg::kStatus) & reg::kAbortBusy) == 0) {
        result.done_cycle = sim.core_cycle();
        break;
      }
    dut.memory.set_bandwidth(8.0e9);
    for (int64_t cycle : list_addresses) result.addresses += format(" %+lld", (long long)(cycle - result.abort_cycle));
    for (const harness::WriteBurst& burst : dut.memory.bursts())
      if (burst.id == reg::kClientList)
        result.bursts +=
            format(" %u at %+lld", burst.length, (long long)(burst.last_data_cycle - result.abort_cycle));
    return result;
  };

  size_t hung = 0;
  for (int64_t offset = kListAbortFirst; offset <= kListAbortLast; ++offset) {
    const ListAbortRun result = abort_in_list(offset);
    const std::string where = format("offset %lld: list addresses%s, bursts%s, cycles from the ABORT write",
                                     (long long)offset, result.addresses.empty() ? " none" : result.addresses.c_str(),
                                     result.bursts.empty() ? " none" : result.bursts.c_str());
    if (result.done_cycle >= 0) {
      ctx.note(format("%s; ABORT_BUSY clear after %lld cycles", where.c_str(),
                      (long long)(result.done_cycle - result.abort_cycle)));
      ctx.check(dut.memory.outstanding_writes() == 0,
                format("%s: %lld writes outstanding once the abort ended", where.c_str(),
                       (long long)dut.memory.outstanding_writes()));
      const size_t bursts = dut.memory.bursts().size();
      sim.run_core_cycles(2000);
      ctx.check(dut.memory.bursts().size() == bursts && dut.memory.outstanding_writes() == 0,
                format("%s: memory traffic after the abort ended", where.c_str()));
      ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqDetections) == 0,
                format("%s: DETECTIONS raised for the aborted list", where.c_str()));
      const uint32_t status = dut.host.read(reg::kBeStatus);
      const uint32_t cubes = dut.host.read(reg::kCubeStatus);
      ctx.check(status == 0 && cubes == 0,
                format("%s: BE_STATUS 0x%x, CUBE_STATUS 0x%x after the abort", where.c_str(), status, cubes));
    } else {
      ++hung;
      ctx.check(false, format("%s: ABORT_BUSY still set %lld cycles after the write, %lld writes outstanding",
                              where.c_str(), (long long)kListAbortBound, (long long)dut.memory.outstanding_writes()));

      // A core reset ends the stuck abort, so the sweep goes on
      dut.set_core_reset(true);
      sim.run_ticks(8 * Sim::kAdcPeriod);
      dut.set_core_reset(false);
      sim.run_core_cycles(2000);
    }

    // The next frame through the back end, list and header against the model
    run_backend(ctx, bench, config, backend, scene, 1, numbered_frames(dut));
  }
  ctx.note(format("%zu of %lld sub-runs left the abort busy beyond %lld cycles", hung,
                  (long long)(kListAbortLast - kListAbortFirst + 1), (long long)kListAbortBound));
}

// DESIGN-REVIEW CASES

// DR1: one target in bin pair 0, M = 1, and every write-back of the last
// pair held for 20 us in its response: no list write may leave before the
// last write-back response
CTG_TEST(backend_dr1_last_write_back_stall) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 4, 4, 7, 64);
  scene::Scene scene = quiet_scene(random);
  scene.targets.push_back(centred_target(config, scene, 1.0, 0.25, -10.0));
  model::BackendConfig backend = backend_of(config);
  backend.list_depth = 1;
  // The hold is longer than the whole phase would take without it
  const int64_t hold = 2 * int64_t(config.bin_count) * config.num_slots * 16 * config.chirps_per_slot() / 2;
  const uint64_t pair_bytes = uint64_t(config.num_slots) * config.chirps_per_slot() * 64;
  dut.memory.hold_response(reg::kClientDoppler, backend.cube_mant[0], backend.cube_mant[0] + pair_bytes - 1, hold);
  run_backend(ctx, bench, config, backend, scene, 1, 0);
  const uint32_t doppler = dut.host.read(reg::kDopplerCycles);
  ctx.note(format("DOPPLER_CYCLES %u with the last pair's write-back responses held for %lld cycles", doppler,
                  (long long)hold));
  ctx.check(int64_t(doppler) > hold, "DOPPLER ended before the held write-back responses");
}

// DR7: Nc = 256 with Gr + Tr = 16 and one slot, so bin pairs follow back to
// back while CFAR drains the last
CTG_TEST(backend_dr7_back_to_back_pairs) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 1, 8, 7, 40);
  model::BackendConfig backend = backend_of(config);
  backend.range_guard = 4;
  backend.range_train = 12;
  mean_weights(backend);
  backend.range_scale = 0x200;
  backend.doppler_scale = 0x300;
  const BackendRun run = run_backend(ctx, bench, config, backend, random_scene(random, config, false), 1, 0);
  check_in_float(ctx, {float_files(ctx, bench, "frame0", config, backend, run.run, run.frames)});
}

// DR8: a strong target through a Hann Doppler window at Nc = 64, with the
// Doppler shift that keeps its peak out of saturation
CTG_TEST(backend_dr8_strong_target_hann) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = backend_front(random, 2, 6, 7, 64);
  scene::Scene scene = quiet_scene(random);
  scene.targets.push_back(centred_target(config, scene, 20.0, 0.1, -1.0));
  model::BackendConfig backend = backend_of(config);
  backend.window_en = true;
  doppler_hann(backend);
  backend.doppler_shift = config.log2_chirps + 1;
  const BackendRun run = run_backend(ctx, bench, config, backend, scene, 1, 0);
  bool found = false;
  for (const model::Detection& detection : run.frames[0].result.list)
    found |= detection.range_bin == 20 && detection.doppler_bin == 6;
  ctx.check(found, "model: the strong target is not listed at range bin 20 and Doppler bin 6 (0.1 x 64 = 6.4)");
}

// REGISTERS AND TABLES

// Reset values of the back-end registers, invalid settings refused, and
// tables 2 and 3 taken between frames and refused during DOPPLER
CTG_TEST(backend_registers_and_tables) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  const std::vector<std::pair<uint32_t, uint32_t>> resets = {
      {reg::kBeStatus, 0},          {reg::kDopplerCycles, 0},     {reg::kAoaCycles, 0},
      {reg::kListCycles, 0},        {reg::kLatencyCycles, 0},     {reg::kListFrame, 0},
      {reg::kListCount, 0},         {reg::kListOverwrites, 0},    {reg::kBackend, 0},
      {reg::kDopplerCtrl, 0x000A0500}, {reg::kCfarCtrl, 0x111}, {reg::kCfarRange, 0x802},
      {reg::kCfarDoppler, 0x402},   {reg::kCfarScale, 0x08000800}, {reg::kListDepth, 1024},
      {reg::kListABase, 0x20000000}, {reg::kListABase + 4, 0},   {reg::kListBBase, 0x20100000},
      {reg::kListBBase + 4, 0}};
  for (const auto& [address, value] : resets) {
    uint32_t data = 0;
    const unsigned response = dut.host.read_response(address, &data);
    ctx.check(response == reg::kOkay && data == value,
              format("register 0x%03x: response %u, 0x%08x read, reset value 0x%08x", address, response, data, value));
  }

  // Invalid settings with BACKEND.ENABLE set are refused at APPLY
  model::Config config = backend_front(random, 2, 4, 7, 32);
  struct Refusal {
    const char* rule;
    uint32_t address;
    uint32_t value;
  };
  const std::vector<Refusal> refusals = {
      {"M = 0", reg::kListDepth, 0},
      {"M = 1,025", reg::kListDepth, 1025},
      {"DOPPLER_SHIFT above LOG2_CHIRPS + 1", reg::kDopplerCtrl, (6u << 8) | (10u << 16)},
      {"Gr + Tr = 17", reg::kCfarRange, 9 | (8u << 8)},
      {"range arm with Tr = 0", reg::kCfarRange, 2},
      {"BIN_COUNT below 2 (Gr + Tr) + 1", reg::kCfarRange, 8 | (8u << 8)},
      {"2 (Gd + Td) + 1 above Nc", reg::kCfarDoppler, 4 | (4u << 8)},
      {"Doppler mode 5", reg::kCfarCtrl, 1 | (5u << 4) | (1u << 8)},
      {"OS rank above 2 Td", reg::kCfarCtrl, 1 | (4u << 4) | (9u << 8)},
      {"OS rank 0", reg::kCfarCtrl, 1 | (4u << 4)},
  };
  model::BackendConfig backend = backend_of(config);
  backend.doppler_train = 3;
  backend.doppler_guard = 1;
  program(dut, config);
  for (const Refusal& refusal : refusals) {
    program_backend(dut, backend);
    dut.host.write(refusal.address, refusal.value);
    dut.host.write(reg::kErrStatus, 1u << reg::err::kConfigRefused);
    const uint32_t before = dut.host.read(reg::kGeneration) & 0xff;
    dut.host.write(reg::kCtrl, reg::kApply);
    wait_commit(dut);
    const uint32_t after = dut.host.read(reg::kGeneration) & 0xff;
    ctx.check(err_status(dut, reg::err::kConfigRefused) && after == before,
              format("%s: CONFIG_REFUSED %d, LAST_TAKEN %u then %u", refusal.rule,
                     err_status(dut, reg::err::kConfigRefused), before, after));
  }

  // Tables between frames, then during DOPPLER
  for (unsigned table : {reg::kTableDopplerWindow, reg::kTableCfarWeights}) {
    const unsigned entries = table == reg::kTableDopplerWindow ? 256 : 32;
    ctx.check(table_write_response(dut, table, entries - 1, 0x1234) == reg::kOkay,
              format("table %u: last entry refused while idle", table));
    ctx.check(table_write_response(dut, table, entries, 0x1234) == reg::kSlverr,
              format("table %u: index %u beyond the table not refused", table, entries));
    dut.host.write(reg::kTableAddr, (table << 16) | (entries - 1));
    uint32_t data = 0;
    ctx.check(dut.host.read_response(reg::kTableData, &data) == reg::kOkay && (data & 0xffff) == 0x1234,
              format("table %u: entry %u reads 0x%x", table, entries - 1, data));
  }
  dut.host.write(reg::kErrStatus, 0x1ff);
  backend = backend_of(config);
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  full_frames(bench, config, quiet_scene(random), 1, 0, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
  });
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseDoppler, frame_budget(config), "the DOPPLER phase", 8);
  for (unsigned table : {reg::kTableDopplerWindow, reg::kTableCfarWeights}) {
    dut.host.write(reg::kTableAddr, (table << 16) | 3);
    const unsigned response = dut.host.write_response(reg::kTableData, 0x4321);
    const uint32_t index = dut.host.read(reg::kTableAddr) & 0xffff;
    ctx.check(response == reg::kSlverr && index == 3,
              format("table %u during DOPPLER: response %u, INDEX %u after", table, response, index));
  }
  ctx.check(err_status(dut, reg::err::kConfigRefused), "CONFIG_REFUSED not raised by the refused table writes");
  wait_list(dut, 0, frame_budget(config));
}

#endif

}  // namespace ctg::tests
