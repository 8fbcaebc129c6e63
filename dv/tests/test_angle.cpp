#include <algorithm>
#include <cmath>
#include <complex>
#include <map>
#include <memory>
#include <set>
#include <tuple>

#include "backend_check.h"

namespace ctg::tests {

#if defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

// REGISTERS AND TABLES
constexpr uint32_t kAoaCtrl = 0x340;
constexpr uint32_t kAoaGrid = 0x344;
constexpr unsigned kTableCalibration = 4;
constexpr unsigned kTableStep = 7;
constexpr unsigned kChannels = model::kVirtualChannels;

void program_angles(Device& device, const model::BackendConfig& config) {
  device.host.write(kAoaCtrl, (config.aoa_enable ? 1u : 0u) | (config.beam_shift << 8));
  device.host.write(kAoaGrid, config.az_count | (config.el_count << 16));
}

// Table 4 whole, tables 5 and 6 for the vectors and channels in use, table 7
// whole. Every write must be taken.
void write_angle_tables(TestContext& ctx, Device& device, const model::BackendConfig& config) {
  unsigned refused = 0;
  auto put = [&](uint32_t value) { refused += device.host.write_response(reg::kTableData, value) != reg::kOkay; };
  device.host.write(reg::kTableAddr, kTableCalibration << 16);
  for (uint32_t word : config.calibration) put(word);
  for (unsigned a = 0; a < config.vectors(); ++a) {
    device.host.write(reg::kTableAddr,
                      (model::Angle::steering_table(a) << 16) | model::Angle::steering_index(a, 0));
    for (unsigned v = 0; v < 16 * config.num_slots; ++v) put(config.steering_word(a, v));
  }
  device.host.write(reg::kTableAddr, kTableStep << 16);
  for (uint16_t step : config.tdm_step) put(step);
  ctx.check(refused == 0, format("%u angle table writes refused between frames", refused));
}

// ARRAY AND GRID
// The scene generator places receiver r at (0.5 (r % 4), 0.5 (r / 4)) and
// transmitter m at (2 (m % 6), 2 (m / 6)) wavelengths. With transmitter t
// alone in slot t, channel v = 16 t + r is the virtual element at their sum.
// Our grid: AZ_COUNT directions evenly over u_x = cos(el) sin(az) in
// -0.75 to 0.75 and EL_COUNT over u_z = sin(el) in -0.5 to 0.5, each at the
// centre of its cell.
constexpr double kAzimuthSpan = 1.5;
constexpr double kElevationSpan = 1.0;

double grid_ux(unsigned az, unsigned count) { return (az + 0.5) * kAzimuthSpan / count - kAzimuthSpan / 2; }
double grid_uz(unsigned el, unsigned count) { return (el + 0.5) * kElevationSpan / count - kElevationSpan / 2; }

// Steering vector a at the grid direction u: W = exp(+2 pi j p . u), because
// the scene delays the phase of the element at p by 2 pi p . u
void steering_from_geometry(model::BackendConfig& config) {
  config.steering.assign(model::kSteeringEntries, 0);
  for (unsigned el = 0; el < config.el_count; ++el)
    for (unsigned az = 0; az < config.az_count; ++az) {
      const double ux = grid_ux(az, config.az_count);
      const double uz = grid_uz(el, config.el_count);
      for (unsigned t = 0; t < config.num_slots; ++t)
        for (unsigned r = 0; r < 16; ++r) {
          const scene::Position tx = scene::transmitter_position(int(t));
          const scene::Position rx = scene::receiver_position(int(r));
          const double phase = 2.0 * M_PI * ((tx.x + rx.x) * ux + (tx.z + rx.z) * uz);
          const int i = int(std::floor(32767.0 * std::cos(phase) + 0.5));
          const int q = int(std::floor(32767.0 * std::sin(phase) + 0.5));
          config.steering[size_t(el * config.az_count + az) * kChannels + 16 * t + r] = model::complex_word(i, q);
        }
    }
}

void nominal_steps(model::BackendConfig& config) {
  config.tdm_step.fill(0);
  for (unsigned t = 0; t < config.num_slots; ++t)
    config.tdm_step[t] = uint16_t(std::lround(65536.0 * t / (config.chirps() * config.num_slots)) & 0xffff);
}

// Azimuth and elevation in degrees of a grid position plus a fraction of a
// grid step
std::pair<double, double> grid_direction(const model::BackendConfig& config, unsigned az, unsigned el, double dx,
                                         double dz) {
  const double ux = grid_ux(az, config.az_count) + dx * kAzimuthSpan / config.az_count;
  const double uz = grid_uz(el, config.el_count) + dz * kElevationSpan / config.el_count;
  const double elevation = std::asin(uz);
  return {std::asin(ux / std::cos(elevation)) * 180.0 / M_PI, elevation * 180.0 / M_PI};
}

// FRONT END
// One profile in every slot, transmitter t alone in slot t with phase code 0,
// no dither, so the slots are evenly spaced
model::Config angle_front(std::mt19937_64& random, unsigned slots, unsigned log2_chirps, unsigned log2_fft,
                          unsigned bin_count) {
  model::Config config = backend_front(random, slots, log2_chirps, log2_fft, bin_count);
  for (unsigned t = 0; t < unsigned(model::kSlots); ++t) {
    config.slot[t].tx_enable = uint16_t(1u << t);
    config.slot[t].profile = 0;
    std::fill(std::begin(config.slot[t].phase), std::end(config.slot[t].phase), 0);
  }
  return config;
}

int64_t loop_cycles(const model::Config& config) {
  int64_t cycles = 0;
  for (unsigned t = 0; t < config.num_slots; ++t)
    cycles += int64_t(config.profile_of_slot(t).idle) + config.profile_of_slot(t).ramp_len;
  return cycles;
}

// A target on the centre of a range bin (beat plus Doppler shift) whose
// phase steps by doppler_bin / Nc cycles per loop
scene::Target angle_target(const model::Config& config, const scene::Scene& scene, unsigned range_bin,
                           int doppler_bin, double azimuth, double elevation, double dbfs) {
  const double doppler = double(doppler_bin) / config.chirps_per_slot() * 50.0e6 / double(loop_cycles(config));
  const double bin_hz = 50.0e6 / config.decimation() / config.fft_size();
  scene::Target target;
  target.range_m = (range_bin * bin_hz - doppler) * scene::kLightSpeed / (2.0 * scene.slope_hz_per_s);
  target.velocity_mps = doppler * scene::kLightSpeed / (2.0 * scene::kCarrierHz);
  target.azimuth_deg = azimuth;
  target.elevation_deg = elevation;
  target.amplitude_dbfs = dbfs;
  return target;
}

scene::Scene quiet_scene(std::mt19937_64& random, double noise_dbfs = -60.0) {
  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  scene.noise_on = true;
  scene.noise_dbfs = noise_dbfs;
  return scene;
}

model::BackendConfig angle_backend(const model::Config& config, unsigned az_count, unsigned el_count,
                                   unsigned beam_shift) {
  model::BackendConfig backend = backend_of(config);
  backend.doppler_shift = config.log2_chirps;
  backend.nci_shift = 6;
  backend.range_mode = model::kCfarOff;
  backend.doppler_mode = model::kCfarCa;
  backend.doppler_guard = 1;
  backend.doppler_train = 2;
  backend.doppler_scale = 0x600;
  backend.aoa_enable = true;
  backend.beam_shift = beam_shift;
  backend.az_count = az_count;
  backend.el_count = el_count;
  backend.calibration.fill(model::complex_word(16384, 0));
  steering_from_geometry(backend);
  nominal_steps(backend);
  return backend;
}

int64_t frame_budget(const model::Config& config, const model::BackendConfig& backend, size_t detections) {
  const int64_t acquisition = 8 * int64_t(config.frame_period);
  const int64_t doppler =
      int64_t(model::Angle::doppler_cycles(config.bin_count, config.num_slots, config.chirps_per_slot()));
  const int64_t angles = int64_t(model::Angle::mac_cycles(detections, backend.vectors(), backend.num_slots));
  return acquisition + 4 * (doppler + angles) + 400000;
}

struct AngleRun {
  FullRun run;
  std::vector<BackendFrame> frames;
};

// Frames of one APPLY through the back end with angles, each list compared
// with the model byte for byte (angle fields included)
AngleRun run_angles(TestContext& ctx, Bench& bench, const model::Config& config, const model::BackendConfig& backend,
                    const scene::Scene& scene, unsigned frames, uint32_t first_frame,
                    const std::function<void(Device&)>& extra = {}) {
  const std::string rule = backend.check();
  if (!rule.empty()) throw Failure("setting breaks a rule of the model: " + rule);
  Device& dut = bench.dut();
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  AngleRun result;
  result.run = full_frames(bench, config, scene, frames, first_frame, 0, [&](Device& device) {
    program_backend(device, backend);
    write_backend_tables(device, backend);
    program_angles(device, backend);
    write_angle_tables(ctx, device, backend);
    if (extra) extra(device);
  });
  for (unsigned k = 0; k < frames; ++k) {
    result.frames.push_back(backend_frame(backend, result.run.expected, first_frame + k));
    const model::BackendResult& model = result.frames.back().result;
    std::string listed;
    for (size_t n = 0; n < std::min<size_t>(model.list.size(), 6); ++n)
      listed += format(" (%u, %u: az %u el %u)", model.list[n].range_bin, model.list[n].doppler_bin,
                       model.list[n].azimuth, model.list[n].elevation);
    ctx.note(format("model, frame %u: %zu listed, first:%s", first_frame + k, model.list.size(), listed.c_str()));
  }
  for (unsigned k = 0; k < frames; ++k) {
    wait_list(dut, first_frame + k, frame_budget(config, backend, result.frames[k].result.list.size()));
    compare_list(ctx, dut, result.frames[k], k + 1 == frames);
  }
  return result;
}

// The model's detection at a cell must carry the expected peak
void expect_peak(TestContext& ctx, const BackendFrame& frame, unsigned range_bin, unsigned doppler_bin, unsigned az,
                 unsigned el) {
  for (const model::Detection& detection : frame.result.list)
    if (detection.range_bin == range_bin && detection.doppler_bin == doppler_bin) {
      ctx.note(format("detection (%u, %u): peak at azimuth %u, elevation %u, nearest vector %u, %u", range_bin,
                      doppler_bin, detection.azimuth, detection.elevation, az, el));
      ctx.check(detection.azimuth == az && detection.elevation == el,
                format("detection (%u, %u) peaks at (%u, %u), the nearest vector is (%u, %u)", range_bin,
                       doppler_bin, detection.azimuth, detection.elevation, az, el));
      return;
    }
  ctx.check(false, format("no detection at range bin %u, Doppler bin %u", range_bin, doppler_bin));
}

struct PointTarget {
  unsigned range_bin;
  int doppler_bin;
  unsigned az;
  unsigned el;
  double dx;  // offset from the grid direction, in grid steps
  double dz;
  double dbfs;
};

void point_case(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned bins, unsigned az_count,
                unsigned el_count, unsigned beam_shift, const std::vector<PointTarget>& targets,
                const std::function<void(model::BackendConfig&)>& adjust = {}) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = angle_front(random, slots, log2_chirps, 7, bins);
  model::BackendConfig backend = angle_backend(config, az_count, el_count, beam_shift);
  if (adjust) adjust(backend);
  scene::Scene scene = quiet_scene(random);
  for (const PointTarget& point : targets) {
    const auto [azimuth, elevation] = grid_direction(backend, point.az, point.el, point.dx, point.dz);
    scene.targets.push_back(angle_target(config, scene, point.range_bin, point.doppler_bin, azimuth, elevation,
                                         point.dbfs));
  }
  ctx.note(format("S %u, Nc %u, R %u, %u x %u vectors, BEAM_SHIFT %u", slots, 1u << log2_chirps, bins, az_count,
                  el_count, beam_shift));
  const AngleRun run = run_angles(ctx, bench, config, backend, scene, 1, 0);
  for (const PointTarget& point : targets)
    expect_peak(ctx, run.frames[0], point.range_bin,
                unsigned((point.doppler_bin + (1 << log2_chirps)) % (1 << log2_chirps)), point.az, point.el);
  ctx.check(dut.host.read(reg::kErrStatus) == 0, format("ERR_STATUS 0x%03x", dut.host.read(reg::kErrStatus)));
}

}  // namespace

// POINT TARGETS

// Twelve slots, 32 x 8 vectors: three moving targets off the grid directions
// peak at the nearest vector, and the lists equal the model
CTG_TEST(angle_point_targets_s12) {
  point_case(ctx, 12, 4, 32, 32, 8, 20,
             {{20, 3, 20, 5, 0.3, -0.2, -20}, {12, -5, 7, 1, -0.25, 0.3, -24}, {26, 6, 25, 6, 0.1, 0.1, -26}});
}

// Six slots with targets on grid directions at Doppler bins 7 and -6 of 16.
// Without the TDM correction the slot phase would move them by 0.78 and 0.67
// of a grid step in azimuth.
CTG_TEST(angle_tdm_moving_targets_s6) {
  point_case(ctx, 6, 4, 32, 32, 4, 19, {{22, 7, 12, 1, 0.0, 0.0, -20}, {12, -6, 19, 2, 0.0, 0.0, -22}});
}

// Peaks in the corners of the grid, whose neighbours off the grid read 0
CTG_TEST(angle_grid_edges_s4) {
  point_case(ctx, 4, 5, 32, 16, 4, 19, {{10, 2, 0, 0, -0.2, -0.2, -20}, {24, -3, 15, 3, 0.2, 0.2, -22}});
}

// Calibration that is not unity: the transmitters carry random phase codes
// and table 4 takes them out with a random common gain, so the peaks stay at
// the nearest vector
CTG_TEST(angle_calibration_phase_codes) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  model::Config config = angle_front(random, 4, 4, 7, 32);
  model::BackendConfig backend = angle_backend(config, 16, 4, 19);
  const double gain = 0.6 + 0.5 * double(random() % 1000) / 1000.0;
  for (unsigned t = 0; t < config.num_slots; ++t) {
    const unsigned code = unsigned(random() % 64);
    config.slot[t].phase[t] = uint8_t(code);
    for (unsigned r = 0; r < 16; ++r) {
      const double phase = -2.0 * M_PI * code / 64.0 + 0.01 * double(random() % 100);
      backend.calibration[16 * t + r] = model::complex_word(int(std::lround(16384.0 * gain * std::cos(phase))),
                                                            int(std::lround(16384.0 * gain * std::sin(phase))));
    }
  }
  scene::Scene scene = quiet_scene(random);
  const std::vector<PointTarget> targets = {{20, 2, 3, 1, 0.2, 0.1, -20}, {9, -4, 11, 2, -0.2, -0.2, -22}};
  for (const PointTarget& point : targets) {
    const auto [azimuth, elevation] = grid_direction(backend, point.az, point.el, point.dx, point.dz);
    scene.targets.push_back(
        angle_target(config, scene, point.range_bin, point.doppler_bin, azimuth, elevation, point.dbfs));
  }
  ctx.note(format("calibration gain %.3f with the phase codes taken out", gain));
  const AngleRun run = run_angles(ctx, bench, config, backend, scene, 1, 0);
  for (const PointTarget& point : targets)
    expect_peak(ctx, run.frames[0], point.range_bin, unsigned((point.doppler_bin + 16) % 16), point.az, point.el);
}

// DR1, second half: one target in bin pair 0, M = 1, and every write-back
// of that pair held in its response for twice the phase. The angle fetch of
// the detection's record and exponent byte must follow the write-back
// responses of those bytes, and the angles must equal the model.
CTG_TEST(angle_dr1_fetch_after_write_back) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = angle_front(random, 4, 4, 7, 64);
  model::BackendConfig backend = angle_backend(config, 16, 4, 19);
  backend.list_depth = 1;
  scene::Scene scene = quiet_scene(random);
  const auto [azimuth, elevation] = grid_direction(backend, 5, 2, 0.1, -0.1);
  scene.targets.push_back(angle_target(config, scene, 1, 4, azimuth, elevation, -20.0));
  const int64_t hold = 2 * int64_t(model::Angle::doppler_cycles(config.bin_count, config.num_slots,
                                                                 config.chirps_per_slot()));
  const uint64_t pair_bytes = uint64_t(config.num_slots) * config.chirps_per_slot() * 64;
  dut.memory.hold_response(reg::kClientDoppler, backend.cube_mant[0], backend.cube_mant[0] + pair_bytes - 1, hold);
  dut.memory.hold_response(reg::kClientDoppler, backend.cube_exp[0], backend.cube_exp[0] + pair_bytes / 64 - 1,
                           hold);
  const AngleRun run = run_angles(ctx, bench, config, backend, scene, 1, 0);
  expect_peak(ctx, run.frames[0], 1, 4, 5, 2);

  // Bytes of the detection that the angle fetch needs: the half record of
  // its bin and its exponent byte, in every slot
  const model::Detection& detection = run.frames[0].result.list.at(0);
  const unsigned pair = detection.row / 2;
  const unsigned half = detection.row % 2;
  const unsigned buffer = run.frames[0].buffer;
  size_t fetched = 0;
  size_t early = 0;
  for (unsigned t = 0; t < config.num_slots; ++t) {
    const uint64_t record = backend.record_address(buffer, pair, t, detection.doppler_bin) + 32 * half;
    const uint64_t exponent = backend.exponent_address(buffer, pair, t, detection.doppler_bin);
    for (const auto& [first, last] : std::vector<std::pair<uint64_t, uint64_t>>{{record, record + 31},
                                                                                  {exponent, exponent}}) {
      int64_t issued = -1;
      int64_t answered = -1;
      for (const harness::WriteBurst& burst : dut.memory.bursts())
        if (burst.id == reg::kClientDoppler && burst.address <= last &&
            burst.address + uint64_t(burst.length) * (1u << burst.size) > first) {
          issued = burst.address_cycle;
          answered = burst.response_cycle;
        }
      if (issued < 0) throw Failure(format("no write-back of 0x%llx", (unsigned long long)first));
      for (const harness::ReadBurstLog& read : dut.memory.reads()) {
        const uint64_t end = read.address + 32ull * read.length;
        if (read.address > last || end <= first || read.address_cycle < issued) continue;
        ++fetched;
        if (answered < 0 || read.address_cycle <= answered) ++early;
      }
    }
  }
  ctx.note(format("detection (%u, %u): %zu reads of its bytes after their write-back, %zu before the response",
                  detection.range_bin, detection.doppler_bin, fetched, early));
  ctx.check(fetched >= 2 * config.num_slots, format("%zu angle reads of the detection, at least %u expected", fetched,
                                                    2 * config.num_slots));
  ctx.check(early == 0, format("%zu reads of the detection issued before their write-back response", early));
  const uint32_t doppler = dut.host.read(reg::kDopplerCycles);
  ctx.check(int64_t(doppler) > hold, format("DOPPLER_CYCLES %u within the %lld-cycle hold", doppler, (long long)hold));
}

// RANDOM SCENES AT SEVERAL SIZES

namespace {

void random_case(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned bins, unsigned az_count,
                 unsigned el_count, unsigned frames, bool vary_handshakes = false) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = angle_front(random, slots, log2_chirps, 7, bins);
  model::BackendConfig backend = angle_backend(config, az_count, el_count, 0);
  backend.beam_shift = 14 + unsigned(random() % 6);
  backend.list_depth = 1 + unsigned(random() % 64);
  for (uint32_t& word : backend.calibration) {
    const double gain = 0.5 + 0.7 * double(random() % 1000) / 1000.0;
    const double phase = 2.0 * M_PI * double(random() % 4096) / 4096.0;
    word = model::complex_word(int(std::lround(16384.0 * gain * std::cos(phase))),
                               int(std::lround(16384.0 * gain * std::sin(phase))));
  }
  for (uint16_t& step : backend.tdm_step) step = uint16_t(random());
  ctx.note(format("S %u, Nc %u, R %u, %u x %u vectors, BEAM_SHIFT %u, M %u, random calibration and steps", slots,
                  1u << log2_chirps, bins, az_count, el_count, backend.beam_shift, backend.list_depth));
  // Targets inside the map at random directions, speeds and levels
  scene::Scene scene = quiet_scene(random, -50.0 - double(random() % 15));
  const int chirps = int(config.chirps_per_slot());
  for (int k = 0; k < 3; ++k) {
    const double ux = (double(random() % 1000) / 1000.0 - 0.5) * kAzimuthSpan;
    const double uz = (double(random() % 1000) / 1000.0 - 0.5) * kElevationSpan;
    const double elevation = std::asin(uz);
    scene.targets.push_back(angle_target(config, scene, 2 + unsigned(random() % (bins - 4)),
                                         int(random() % chirps) - chirps / 2,
                                         std::asin(ux / std::cos(elevation)) * 180.0 / M_PI,
                                         elevation * 180.0 / M_PI, -15.0 - double(random() % 15)));
  }
  std::shared_ptr<HandshakeDraws> draws;
  if (vary_handshakes) draws = vary_memory_handshakes(dut, random);
  const AngleRun run = run_angles(ctx, bench, config, backend, scene, frames, 0);
  if (draws) note_handshakes(ctx, dut, *draws);
  for (const BackendFrame& frame : run.frames)
    ctx.check(!frame.result.list.empty(), format("frame %u: no detection, the case needs one", frame.frame));
  const uint32_t errors = dut.host.read(reg::kErrStatus) & ~(1u << reg::err::kListOverflow);
  ctx.check(errors == 0, format("ERR_STATUS 0x%03x besides LIST_OVERFLOW", errors));
}

}  // namespace

CTG_TEST(angle_random_s1_nc16_16x1) { random_case(ctx, 1, 4, 64, 16, 1, 2); }
CTG_TEST(angle_random_s3_nc64_5x3) { random_case(ctx, 3, 6, 32, 5, 3, 1); }
CTG_TEST(angle_random_s12_nc16_32x16) { random_case(ctx, 12, 4, 16, 32, 16, 1); }
CTG_TEST(angle_random_s2_nc256_1x1) { random_case(ctx, 2, 8, 16, 1, 1, 1); }

// The same as the S = 3 case with every memory channel redrawing its
// behaviour over the run, so the angle fetch meets it too
CTG_TEST(ports_random_handshakes_angles) { random_case(ctx, 3, 6, 32, 5, 3, 1, true); }

// REGISTERS AND TABLES

// Reset values, the grid rule at APPLY, table bounds and widths, and tables
// 4 to 7 refused during AOA with the refused word left out of the result
CTG_TEST(angle_registers_and_tables) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  for (const auto& [address, value] : std::vector<std::pair<uint32_t, uint32_t>>{{kAoaCtrl, 0x00001700},
                                                                                {kAoaGrid, 0x00080020}}) {
    uint32_t data = 0;
    const unsigned response = dut.host.read_response(address, &data);
    ctx.check(response == reg::kOkay && data == value,
              format("register 0x%03x: response %u, 0x%08x read, reset value 0x%08x", address, response, data, value));
  }

  // Grids outside 1 to 512 vectors are refused with angles on
  model::Config config = angle_front(random, 1, 4, 7, 32);
  model::BackendConfig backend = angle_backend(config, 16, 1, 14);
  program(dut, config);
  for (const auto& [az, el] : std::vector<std::pair<unsigned, unsigned>>{{0, 4}, {4, 0}, {513, 1}, {32, 17}}) {
    program_backend(dut, backend);
    dut.host.write(kAoaCtrl, 1 | (14u << 8));
    dut.host.write(kAoaGrid, az | (el << 16));
    dut.host.write(reg::kErrStatus, 1u << reg::err::kConfigRefused);
    const uint32_t before = dut.host.read(reg::kGeneration) & 0xff;
    dut.host.write(reg::kCtrl, reg::kApply);
    wait_commit(dut);
    const uint32_t after = dut.host.read(reg::kGeneration) & 0xff;
    ctx.check(err_status(dut, reg::err::kConfigRefused) && after == before,
              format("AZ_COUNT %u, EL_COUNT %u: CONFIG_REFUSED %d, LAST_TAKEN %u then %u", az, el,
                     err_status(dut, reg::err::kConfigRefused), before, after));
  }

  // Last entries taken and read back, one past refused, 16-bit table 7
  struct Entry {
    unsigned table;
    unsigned entries;
    uint32_t value;
    uint32_t mask;
  };
  for (const Entry& entry : std::vector<Entry>{{4, 192, 0x89ab4567, 0xffffffff},
                                               {5, 49152, 0xfedc0123, 0xffffffff},
                                               {6, 49152, 0x13579bdf, 0xffffffff},
                                               {7, 12, 0xabcd1234, 0x0000ffff}}) {
    dut.host.write(reg::kTableAddr, (entry.table << 16) | (entry.entries - 1));
    const unsigned taken = dut.host.write_response(reg::kTableData, entry.value);
    dut.host.write(reg::kTableAddr, (entry.table << 16) | (entry.entries - 1));
    uint32_t data = 0;
    const unsigned read = dut.host.read_response(reg::kTableData, &data);
    ctx.check(taken == reg::kOkay && read == reg::kOkay && (data & entry.mask) == (entry.value & entry.mask),
              format("table %u entry %u: write %u, read %u, 0x%08x read", entry.table, entry.entries - 1, taken, read,
                     data));
    ctx.check(table_write_response(dut, entry.table, entry.entries, 0x1234) == reg::kSlverr,
              format("table %u: index %u beyond the table not refused", entry.table, entry.entries));
  }
  dut.host.write(reg::kErrStatus, 0x1ff);

  // A frame with many detections and 512 vectors keeps AOA long enough to
  // write into it. The refused writes must not reach the result.
  backend = angle_backend(config, 32, 16, 15);
  backend.doppler_mode = model::kCfarOff;
  backend.doppler_shift = 2;
  backend.nci_shift = 0;
  backend.list_depth = 40;
  std::vector<unsigned> responses;
  std::vector<unsigned> indices;
  bool in_aoa = false;
  const AngleRun run = [&] {
    const std::string rule = backend.check();
    if (!rule.empty()) throw Failure("setting breaks a rule of the model: " + rule);
    dut.memory.storage().clear_counts();
    dut.memory.clear_log();
    AngleRun result;
    result.run = full_frames(bench, config, quiet_scene(random, -35.0), 1, 0, 0, [&](Device& device) {
      program_backend(device, backend);
      write_backend_tables(device, backend);
      program_angles(device, backend);
      write_angle_tables(ctx, device, backend);
    });
    result.frames.push_back(backend_frame(backend, result.run.expected, 0));
    dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseAoa,
                  frame_budget(config, backend, backend.list_depth), "the AOA phase", 8);
    in_aoa = true;
    for (unsigned table : {4u, 5u, 6u, 7u}) {
      dut.host.write(reg::kTableAddr, (table << 16) | 5);
      responses.push_back(dut.host.write_response(reg::kTableData, 0x7fff7fff));
      indices.push_back(dut.host.read(reg::kTableAddr) & 0xffff);
    }
    const uint32_t phase = dut.host.read(reg::kBeStatus) & reg::kBePhaseMask;
    ctx.note(format("BE_STATUS phase %u after the writes", phase));
    wait_list(dut, 0, frame_budget(config, backend, backend.list_depth));
    compare_list(ctx, dut, result.frames[0], true);
    return result;
  }();
  ctx.note(format("model: %zu listed of %zu found", run.frames[0].result.list.size(),
                  run.frames[0].result.found.size()));
  for (size_t n = 0; n < responses.size(); ++n)
    ctx.check(in_aoa && responses[n] == reg::kSlverr && indices[n] == 5,
              format("table %zu during AOA: response %u, INDEX %u after", n + 4, responses[n], indices[n]));
  ctx.check(err_status(dut, reg::err::kConfigRefused), "CONFIG_REFUSED not raised by the refused table writes");
  const uint32_t aoa_cycles = dut.host.read(reg::kAoaCycles);
  const uint64_t macs = model::Angle::mac_cycles(run.frames[0].result.list.size(), backend.vectors(), 1);
  ctx.note(format("AOA_CYCLES %u, MAC cycles %llu", aoa_cycles, (unsigned long long)macs));
  ctx.check(aoa_cycles >= macs, format("AOA_CYCLES %u below the %llu MAC cycles", aoa_cycles,
                                       (unsigned long long)macs));
}

// Angles off with the tables loaded: bytes 12 to 31 stay zero and AOA
// makes no reads
CTG_TEST(angle_disabled_fields_zero) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = angle_front(random, 4, 4, 7, 32);
  model::BackendConfig backend = angle_backend(config, 16, 4, 19);
  backend.aoa_enable = false;
  scene::Scene scene = quiet_scene(random);
  const auto [azimuth, elevation] = grid_direction(backend, 3, 1, 0.0, 0.0);
  scene.targets.push_back(angle_target(config, scene, 20, 3, azimuth, elevation, -20.0));
  const AngleRun run = run_angles(ctx, bench, config, backend, scene, 1, 0);
  ctx.check(!run.frames[0].result.list.empty(), "no detection, the case needs one");
  const uint32_t cycles = dut.host.read(reg::kAoaCycles);
  ctx.note(format("AOA_CYCLES %u with angles off", cycles));
  ctx.check(cycles < 64, format("AOA_CYCLES %u with angles off", cycles));
}

// Tables 4 and 7 written during DOPPLER are taken, and under our reading
// (tables read as they stand when AOA starts) the same frame's angles use
// them
CTG_TEST(angle_tables_written_during_doppler) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const model::Config config = angle_front(random, 4, 4, 7, 64);
  const model::BackendConfig before = angle_backend(config, 16, 4, 19);
  model::BackendConfig after = before;
  for (uint32_t& word : after.calibration) word = model::complex_word(0, 12000);  // times 0.73 j
  for (unsigned t = 0; t < config.num_slots; ++t) after.tdm_step[t] = uint16_t(after.tdm_step[t] + 4096 * t);
  scene::Scene scene = quiet_scene(random);
  for (const auto& [bin, doppler, az, el] : std::vector<std::tuple<unsigned, int, unsigned, unsigned>>{
           {40, 5, 4, 1}, {22, -3, 11, 2}}) {
    const auto [azimuth, elevation] = grid_direction(before, az, el, 0.0, 0.0);
    scene.targets.push_back(angle_target(config, scene, bin, doppler, azimuth, elevation, -20.0));
  }

  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  FullRun front = full_frames(bench, config, scene, 1, 0, 0, [&](Device& device) {
    program_backend(device, before);
    write_backend_tables(device, before);
    program_angles(device, before);
    write_angle_tables(ctx, device, before);
  });
  const BackendFrame expected = backend_frame(after, front.expected, 0);
  const BackendFrame unchanged = backend_frame(before, front.expected, 0);
  dut.host.poll(reg::kBeStatus, reg::kBePhaseMask, reg::kBePhaseDoppler,
                frame_budget(config, before, expected.result.list.size()), "the DOPPLER phase", 8);
  unsigned refused = 0;
  dut.host.write(reg::kTableAddr, kTableCalibration << 16);
  for (uint32_t word : after.calibration) refused += dut.host.write_response(reg::kTableData, word) != reg::kOkay;
  dut.host.write(reg::kTableAddr, kTableStep << 16);
  for (uint16_t step : after.tdm_step) refused += dut.host.write_response(reg::kTableData, step) != reg::kOkay;
  const uint32_t phase = dut.host.read(reg::kBeStatus) & reg::kBePhaseMask;
  ctx.note(format("tables 4 and 7 written during DOPPLER, %u refused, BE_STATUS phase %u after", refused, phase));
  ctx.check(refused == 0 && phase == reg::kBePhaseDoppler,
            format("%u table words refused during DOPPLER, or DOPPLER ended during the writes (phase %u)", refused,
                   phase));
  wait_list(dut, 0, frame_budget(config, before, expected.result.list.size()));

  // Which table set the list in memory matches
  const harness::DetectionList seen = harness::read_list(dut.memory.storage(), expected.list_base,
                                                         unsigned(expected.result.list.size()));
  auto matches = [&](const BackendFrame& frame) {
    if (seen.record_bytes.size() != frame.result.list.size()) return false;
    for (size_t n = 0; n < seen.record_bytes.size(); ++n) {
      const auto bytes = frame.result.list[n].bytes();
      if (!std::equal(bytes.begin(), bytes.end(), seen.record_bytes[n].begin())) return false;
    }
    return true;
  };
  ctx.note(format("list equal to the model with the new tables: %d, with the old tables: %d", matches(expected),
                  matches(unchanged)));
  compare_list(ctx, dut, expected, true);
}

// LATENCY

namespace {

// For a list that differs from the model: records whose CFAR part (bytes 0
// to 11) or angle part differs, list cells the model did not find, and the
// model's detections in the same stretch of the scan that the list lacks,
// each with its 3 x 3 neighbourhood of the model's map
void explain_list(TestContext& ctx, Device& dut, const BackendFrame& frame) {
  const model::BackendResult& result = frame.result;
  const harness::DetectionList seen =
      harness::read_list(dut.memory.storage(), frame.list_base, unsigned(result.list.size()));
  size_t cfar_part = 0;
  size_t angle_part = 0;
  for (size_t n = 0; n < seen.record_bytes.size(); ++n) {
    const auto expected = result.list[n].bytes();
    cfar_part += !std::equal(expected.begin(), expected.begin() + 12, seen.record_bytes[n].begin());
    angle_part += !std::equal(expected.begin() + 12, expected.end(), seen.record_bytes[n].begin() + 12);
  }
  size_t saturated = 0;
  for (uint32_t word : result.map) saturated += word == model::kMapWordMax;
  ctx.note(format("records differing in bytes 0 to 11: %zu, in bytes 12 to 31: %zu; saturated map words: %zu of %zu",
                  cfar_part, angle_part, saturated, result.map.size()));
  if (cfar_part == 0) return;

  auto scan = [&](unsigned row, unsigned bin) { return size_t(result.rows - 1 - row) * result.bins + bin; };
  auto around = [&](unsigned row, unsigned bin) {
    std::string text;
    for (int dr = 1; dr >= -1; --dr) {
      const int r = int(row) + dr;
      text += " |";
      for (int db = -1; db <= 1; ++db) {
        if (r < 0 || r >= int(result.rows)) {
          text += " -";
          continue;
        }
        text += format(" %u", result.power(unsigned(r), (bin + result.bins + unsigned(db + 1) - 1) % result.bins));
      }
    }
    return text;
  };
  std::set<std::pair<unsigned, unsigned>> found;
  for (const model::Detection& detection : result.found) found.insert({detection.row, detection.doppler_bin});
  std::set<std::pair<unsigned, unsigned>> listed;
  size_t first = SIZE_MAX;
  size_t last = 0;
  int printed = 0;
  for (const harness::ListRecord& record : seen.records) {
    const unsigned row = record.range_bin - frame.result.list.front().range_bin + frame.result.list.front().row;
    listed.insert({row, record.doppler_bin});
    if (row >= result.rows || record.doppler_bin >= result.bins) continue;
    first = std::min(first, scan(row, record.doppler_bin));
    last = std::max(last, scan(row, record.doppler_bin));
    if (!found.count({row, record.doppler_bin}) && printed++ < 8) {
      const model::CfarCell& cell = result.cell(row, record.doppler_bin);
      ctx.note(format("  listed, not found by the model: row %u bin %u, pass %d, local max %d, map rows i+1, i, i-1:%s",
                      row, record.doppler_bin, cell.pass, cell.local_max, around(row, record.doppler_bin).c_str()));
    }
  }
  printed = 0;
  for (const model::Detection& detection : result.found) {
    const size_t at = scan(detection.row, detection.doppler_bin);
    if (at < first || at > last || listed.count({detection.row, detection.doppler_bin})) continue;
    if (printed++ < 8)
      ctx.note(format("  found by the model, not listed: row %u bin %u, map rows i+1, i, i-1:%s", detection.row,
                      detection.doppler_bin, around(detection.row, detection.doppler_bin).c_str()));
  }
}

struct LatencyFigures {
  size_t detections = 0;
  uint64_t macs = 0;
  double bound = 0.0;
  int64_t measured = 0;
  uint32_t aoa_cycles = 0;
};

// Replaces the scene's ADC source before APPLY, given the scene that
// full_frames drives
using SourceHook = std::function<void(Device&, const scene::Scene&)>;

// Last ADC sample of the frame to the rise of irq with only DETECTIONS
// enabled, in core cycles, against 1.1 (Doppler FFT cycles + AoA MAC
// cycles) + 20,000
LatencyFigures latency_case(TestContext& ctx, const model::Config& front, model::BackendConfig backend, Bench& bench,
                            unsigned min_detections, double noise_dbfs = -35.0, const SourceHook& source = {}) {
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  std::mt19937_64& random = sim.random();
  int64_t irq_rise = -1;
  bool irq_before = false;
  sim.on_core_sample([&] {
    const bool irq = dut.top().irq;
    if (irq && !irq_before && irq_rise < 0) irq_rise = sim.core_cycle() + 1;
    irq_before = irq;
  });
  const AngleRun run = [&] {
    dut.memory.storage().clear_counts();
    dut.memory.clear_log();
    harness::RdMonitor::instance().clear();
    AngleRun result;
    // Noise alone by default, well above the rounding floor, so nearly
    // every ninth cell is a local maximum and the count does not hang on
    // the targets
    scene::Scene scene = quiet_scene(random, noise_dbfs);
    result.run = full_frames(bench, front, scene, 1, 0, 0, [&](Device& device) {
      if (source) source(device, scene);
      program_backend(device, backend);
      write_backend_tables(device, backend);
      program_angles(device, backend);
      write_angle_tables(ctx, device, backend);
      device.host.write(reg::kIrqStatus, 0xff);
      device.host.write(reg::kIrqEnable, reg::kIrqDetections);
    });
    result.frames.push_back(backend_frame(backend, result.run.expected, 0));
    const int64_t budget = frame_budget(front, backend, result.frames[0].result.list.size());
    sim.run_until([&] { return irq_rise >= 0; }, budget, "irq with DETECTIONS");
    wait_list(dut, 0, budget);

    // Doppler cube and RD map first, so a list that differs is placed
    compare_write_back(ctx, dut, result.frames[0]);
    compare_rd_map(ctx, result.frames[0]);
    const int errors = ctx.report().errors();
    compare_list(ctx, dut, result.frames[0], true);
    if (ctx.report().errors() != errors) explain_list(ctx, dut, result.frames[0]);
    return result;
  }();

  const model::ChirpEvent& last = run.run.frames.back().chirps.back();
  const int64_t sample_cycle = last.window + int64_t(last.window_len) - 1;
  const int64_t sample_core = sim.core_cycle_at(sim.adc_edge(sample_cycle));
  const int64_t measured = irq_rise - sample_core;
  const size_t detections = run.frames[0].result.list.size();
  const uint64_t doppler = model::Angle::doppler_cycles(front.bin_count, front.num_slots, front.chirps_per_slot());
  const uint64_t macs = model::Angle::mac_cycles(detections, backend.vectors(), backend.num_slots);
  const double bound = 1.1 * double(doppler + macs) + 20000.0;
  const uint32_t latency = dut.host.read(reg::kLatencyCycles);
  ctx.note(format("R %u, S %u, Nc %u, %u vectors, %zu detections: Doppler FFT %llu + AoA MAC %llu cycles, bound %.0f",
                  front.bin_count, front.num_slots, front.chirps_per_slot(), backend.vectors(), detections,
                  (unsigned long long)doppler, (unsigned long long)macs, bound));
  ctx.note(format("latency: %lld core cycles from the last ADC sample to irq (%.1f %% of the bound), "
                  "LATENCY_CYCLES %u, DOPPLER_CYCLES %u, AOA_CYCLES %u, LIST_CYCLES %u",
                  (long long)measured, 100.0 * double(measured) / bound, latency,
                  dut.host.read(reg::kDopplerCycles), dut.host.read(reg::kAoaCycles),
                  dut.host.read(reg::kListCycles)));
  // Angle reads: every read issued after the last write-back response
  int64_t write_back_done = -1;
  for (const harness::WriteBurst& burst : dut.memory.bursts())
    if (burst.id == reg::kClientDoppler) write_back_done = std::max(write_back_done, burst.response_cycle);
  size_t angle_reads = 0;
  int64_t first_issue = INT64_MAX;
  int64_t last_data = -1;
  int64_t latency_sum = 0;
  int64_t previous_issue = -1;
  int64_t longest_gap = 0;
  for (const harness::ReadBurstLog& read : dut.memory.reads()) {
    if (read.address_cycle <= write_back_done || read.last_data_cycle < 0) continue;
    ++angle_reads;
    first_issue = std::min(first_issue, read.address_cycle);
    last_data = std::max(last_data, read.last_data_cycle);
    latency_sum += read.last_data_cycle - read.address_cycle;
    if (previous_issue >= 0) longest_gap = std::max(longest_gap, read.address_cycle - previous_issue);
    previous_issue = read.address_cycle;
  }
  if (angle_reads > 0)
    ctx.note(format("angle reads: %zu from cycle %lld to %lld, address to last data %.1f cycles on average, %.1f "
                    "outstanding on average, longest gap between addresses %lld cycles",
                    angle_reads, (long long)first_issue, (long long)last_data,
                    double(latency_sum) / double(angle_reads),
                    double(latency_sum) / double(std::max<int64_t>(last_data - first_issue, 1)),
                    (long long)longest_gap));

  const int64_t outstanding = dut.memory.max_outstanding_reads();
  ctx.note(format("at most %lld reads outstanding; AOA_CYCLES %.3f times the MAC cycles", (long long)outstanding,
                  double(dut.host.read(reg::kAoaCycles)) / double(std::max<uint64_t>(macs, 1))));
  ctx.check(outstanding <= 16, format("%lld reads outstanding, at most 16 allowed", (long long)outstanding));
  ctx.check(detections >= min_detections,
            format("%zu detections in the model, the case needs %u", detections, min_detections));
  ctx.check(measured > 0 && double(measured) <= bound,
            format("latency %lld core cycles above the bound %.0f", (long long)measured, bound));
  ctx.check(latency > 0 && int64_t(latency) <= measured,
            format("LATENCY_CYCLES %u against %lld measured from the pins", latency, (long long)measured));

  LatencyFigures figures;
  figures.detections = detections;
  figures.macs = macs;
  figures.bound = bound;
  figures.measured = measured;
  figures.aoa_cycles = dut.host.read(reg::kAoaCycles);
  return figures;
}

// Both CFAR arms off, so every local maximum of a noisy map is a detection
model::BackendConfig latency_backend(const model::Config& front, unsigned az_count, unsigned el_count) {
  model::BackendConfig backend = angle_backend(front, az_count, el_count, 16);
  backend.range_mode = model::kCfarOff;
  backend.doppler_mode = model::kCfarOff;
  backend.doppler_shift = 2;
  backend.nci_shift = 0;
  backend.list_depth = 1024;
  return backend;
}

// RD-map lattice
// Every chirp carries the product of a loop comb a(l) over the even Doppler
// bins and a sample comb b(n) over the odd range bins, each with random
// phases and unit mean power, on top of the scene's noise. Both combs are
// periodic in their axis, so the lattice does not depend on where the range
// window starts in the ramp. Each lattice cell is then a local maximum and
// every other cell touches one, so the map holds exactly R Nc / 4
// detections, four times the density of noise alone. Range bin 0 is left
// out to keep the lattice off DC.
class LatticeSource : public harness::AdcSource {
 public:
  LatticeSource(const scene::Scene& scene, const model::Config& config, std::mt19937_64& random, double dbfs)
      : noise_(scene, config), config_(config) {
    const unsigned points = config.fft_size();
    const unsigned loops = config.chirps_per_slot();
    std::uniform_real_distribution<double> turn(0.0, 2.0 * M_PI);
    std::vector<std::complex<double>> loop_comb(loops);
    std::vector<std::complex<double>> sample_comb(points);
    for (unsigned d = 0; d < loops; d += 2) {
      const double phase = turn(random);
      for (unsigned l = 0; l < loops; ++l)
        loop_comb[l] += std::polar(1.0, phase + 2.0 * M_PI * double(d * l % loops) / loops);
    }
    unsigned bins = 0;
    for (unsigned k = 1; k < config.bin_count; k += 2, ++bins) {
      const double phase = turn(random);
      for (unsigned n = 0; n < points; ++n)
        sample_comb[n] += std::polar(1.0, phase + 2.0 * M_PI * double(uint64_t(k) * n % points) / points);
    }
    const double scale = scene::kFullScale * std::pow(10.0, dbfs / 20.0) / std::sqrt(double(loops / 2) * bins);
    for (int lane = 0; lane < scene::kLanes; ++lane) lane_phase_[lane] = std::polar(1.0, turn(random));
    value_.resize(size_t(loops) * points);
    for (unsigned l = 0; l < loops; ++l)
      for (unsigned n = 0; n < points; ++n) value_[size_t(l) * points + n] = scale * loop_comb[l] * sample_comb[n];
  }

  void observe(int64_t cycle, const model::MmicOutputs& mmic) override {
    noise_.observe(cycle, mmic);
    if (!mmic.ramp_start) return;
    const unsigned slots = config_.num_slots ? config_.num_slots : 1;
    const model::Profile& profile = config_.profile_of_slot(chirp_in_frame_ % slots);
    chirps_[cycle] = Chirp{chirp_in_frame_ / slots, cycle + profile.adc_start, cycle + profile.ramp_len};
    if (++chirp_in_frame_ >= config_.chirps_per_frame()) chirp_in_frame_ = 0;
  }

  model::PinSample at(int64_t cycle) override {
    model::PinSample sample = noise_.at(cycle);
    auto after = chirps_.upper_bound(cycle);
    if (after == chirps_.begin()) return sample;
    const Chirp& chirp = std::prev(after)->second;
    if (cycle >= chirp.end) return sample;
    const int64_t points = config_.fft_size();
    const int64_t n = ((cycle - chirp.window) % points + points) % points;
    const std::complex<double> value = value_[size_t(chirp.loop) * size_t(points) + size_t(n)];
    for (int lane = 0; lane < scene::kLanes; ++lane) {
      const std::complex<double> lane_value = value * lane_phase_[lane];
      sample.i[lane] = clamp(sample.i[lane] + std::lround(lane_value.real()));
      sample.q[lane] = clamp(sample.q[lane] + std::lround(lane_value.imag()));
    }
    return sample;
  }

 private:
  struct Chirp {
    unsigned loop;
    int64_t window;
    int64_t end;
  };
  static int16_t clamp(long value) { return int16_t(std::clamp<long>(value, scene::kAdcMin, scene::kAdcMax)); }

  harness::SceneSource noise_;
  model::Config config_;
  std::vector<std::complex<double>> value_;
  std::complex<double> lane_phase_[scene::kLanes];
  std::map<int64_t, Chirp> chirps_;
  unsigned chirp_in_frame_ = 0;
};

// Angle fetch time of one detection as the angle estimation section of the
// back-end arithmetic gives it: 16 reads outstanding, each holding its place
// for 60 core cycles and 1.5 more for each further beat of its burst. The
// reads are S single mantissa beats and the exponent beats, S single beats at
// Nc of 64 and more, one request of S beats at Nc = 32 and of ceil(S / 2)
// beats at Nc = 16, cut into bursts of up to eight.
double fetch_cycles(unsigned slots, unsigned log2_chirps) {
  double places = slots * 60.0;
  if (log2_chirps >= 6) return (places + slots * 60.0) / 16.0;
  const unsigned beats = log2_chirps == 5 ? slots : (slots + 1) / 2;
  for (unsigned left = beats; left > 0; left -= std::min(left, 8u)) places += 60.0 + 1.5 * (std::min(left, 8u) - 1);
  return places / 16.0;
}

void note_fetch(TestContext& ctx, const model::BackendConfig& backend, const LatencyFigures& figures) {
  const double detections = double(std::max<size_t>(figures.detections, 1));
  ctx.note(format("AR1, S %u, %u vectors: AOA_CYCLES %u (%.1f a detection), MAC %llu (%.1f a detection), fetch "
                  "estimate %.1f a detection; latency %lld against %.0f (%.1f %%)",
                  backend.num_slots, backend.vectors(), figures.aoa_cycles, double(figures.aoa_cycles) / detections,
                  (unsigned long long)figures.macs, double(figures.macs) / detections,
                  fetch_cycles(backend.num_slots, backend.log2_chirps), (long long)figures.measured, figures.bound,
                  100.0 * double(figures.measured) / figures.bound));
}

}  // namespace

// CI figure of target 4 on a reduced frame: R = 128, S = 4, Nc = 16,
// 16 x 4 vectors
CTG_TEST(angle_target4_reduced) {
  Bench bench(ctx.seed);
  bench.power_on();
  bench.dut().adc.set_time_start(bench.sim.random()() >> 4);
  const model::Config front = angle_front(bench.sim.random(), 4, 4, 7, 128);
  latency_case(ctx, front, latency_backend(front, 16, 4), bench, 100);
}

// DR5: N = R = 1,024, S = 1, Nc = 16, 16 vectors and 1,024 detections
CTG_TEST(angle_dr5_fetch_queue) {
  Bench bench(ctx.seed);
  bench.power_on();
  bench.dut().adc.set_time_start(bench.sim.random()() >> 4);
  const model::Config front = angle_front(bench.sim.random(), 1, 4, 10, 1024);
  latency_case(ctx, front, latency_backend(front, 16, 1), bench, 1024);
}

// Latency with 12 slots of 64 loops on a short range axis, 32 x 8 vectors
CTG_TEST(angle_latency_s12_nc64) {
  Bench bench(ctx.seed);
  bench.power_on();
  bench.dut().adc.set_time_start(bench.sim.random()() >> 4);
  const model::Config front = angle_front(bench.sim.random(), 12, 6, 7, 64);
  latency_case(ctx, front, latency_backend(front, 32, 8), bench, 300);
}

// Target 4 on the default frame sizes (12 slots, 64 loops, N = 512, D = 2,
// R = 512) with 32 x 8 vectors and 1,024 detections
CTG_TEST(angle_target4_default) {
  Bench bench(ctx.seed);
  bench.power_on();
  bench.dut().adc.set_time_start(bench.sim.random()() >> 4);
  model::Config front = angle_front(bench.sim.random(), 12, 6, 9, 512);
  front.decim = 1;
  for (auto& profile : front.profile) {
    profile.ramp_len = uint16_t(front.fft_size() * front.decimation() + 4);
    profile.idle = 200;
  }
  front.frame_period = uint32_t(longest_frame(front) + 64);
  latency_case(ctx, front, latency_backend(front, 32, 8), bench, 1024);
}

// AR1
// S = 12 with few steering vectors, where the angle fetch of 2 S reads a
// detection is longer than its MAC cycles. R = 128 and Nc = 32 with the
// RD-map lattice give the 1,024 detections of a full list in 4,096 cells,
// so the DOPPLER phase that the bound allows for is as short as such a list
// can have.
namespace {

LatencyFigures ar1_dense_case(TestContext& ctx, uint64_t seed, unsigned vectors, unsigned log2_chirps = 5,
                              unsigned log2_fft = 7, unsigned bin_count = 0) {
  Bench bench(seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  bench.dut().adc.set_time_start(random() >> 4);
  const model::Config front =
      angle_front(random, 12, log2_chirps, log2_fft, bin_count != 0 ? bin_count : 1u << log2_fft);
  const model::BackendConfig backend = latency_backend(front, vectors, 1);
  const SourceHook lattice = [&](Device& device, const scene::Scene& scene) {
    device.adc.set_source(std::make_shared<LatticeSource>(scene, front, random, -30.0));
  };
  const LatencyFigures figures = latency_case(ctx, front, backend, bench, 1024, -50.0, lattice);
  note_fetch(ctx, backend, figures);
  return figures;
}

}  // namespace

CTG_TEST(angle_ar1_fetch_s12_one_vector) { ar1_dense_case(ctx, ctx.seed, 1); }

// Nc 16 reads every exponent as a single beat. R = N = 256 keeps the
// lattice at 1,024 detections.
CTG_TEST(angle_ar1_fetch_s12_nc16_one_vector) { ar1_dense_case(ctx, ctx.seed, 1, 4, 8); }

// Nc 64 reads each exponent as its own beat, 2 S reads a detection. R = 128
// gives a lattice of 2,048 cells, of which the list keeps the nearest 1,024.
CTG_TEST(angle_ar1_fetch_s12_nc64_one_vector) { ar1_dense_case(ctx, ctx.seed, 1, 6, 7); }

// R = 64 at Nc 64 (N = 128) gives exactly 1,024 lattice cells, the least
// DOPPLER work for a full list with single exponent beats, as R = 128 does at
// Nc 32.
CTG_TEST(angle_ar1_fetch_s12_nc64_r64_one_vector) { ar1_dense_case(ctx, ctx.seed, 1, 6, 7, 64); }

// One vector at the default R, S and Nc (N = 512, D = 1 to halve the
// acquisition) with noise alone, then the dense list of the CI case with
// 2 to 32 vectors in one grid row, each frame on a fresh bench. Every frame
// must meet the bound. AOA_CYCLES a detection does not depend on R or Nc,
// so the table shows where the MACs take over from the fetch.
CTG_TEST(angle_ar1_fetch_s12_vector_sweep) {
  std::vector<std::tuple<unsigned, unsigned, LatencyFigures>> rows;
  {
    Bench bench(ctx.seed);
    bench.power_on();
    bench.dut().adc.set_time_start(bench.sim.random()() >> 4);
    const model::Config front = angle_front(bench.sim.random(), 12, 6, 9, 512);
    const model::BackendConfig backend = latency_backend(front, 1, 1);
    const LatencyFigures figures = latency_case(ctx, front, backend, bench, 1024);
    note_fetch(ctx, backend, figures);
    rows.emplace_back(512, 1, figures);
  }
  for (unsigned vectors : {2u, 4u, 8u, 16u, 32u}) {
    ctx.note(format("R 128, Nc 32, lattice, %u x 1 vectors", vectors));
    rows.emplace_back(128, vectors, ar1_dense_case(ctx, ctx.seed + vectors, vectors));
  }
  ctx.note("R, vectors, detections, AOA_CYCLES, MAC cycles, AOA / MAC, latency, bound, latency / bound");
  for (const auto& [bins, vectors, figures] : rows)
    ctx.note(format("  %3u  %2u  %zu  %u  %llu  %.2f  %lld  %.0f  %.1f %%", bins, vectors, figures.detections,
                    figures.aoa_cycles, (unsigned long long)figures.macs,
                    double(figures.aoa_cycles) / double(std::max<uint64_t>(figures.macs, 1)),
                    (long long)figures.measured, figures.bound, 100.0 * double(figures.measured) / figures.bound));
}

#endif

}  // namespace ctg::tests
