#include "backend_files.h"

#include <sys/wait.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <filesystem>

#include "export.h"

#if defined(CTG_BUILD_FULL)

namespace ctg::tests {

namespace {

// Front-end configuration of the run with the back end that was programmed
// beside it
model::Config programmed(const model::Config& config, const model::BackendConfig& backend, unsigned frames) {
  model::Config merged = config;
  merged.frame_limit = frames;
  merged.backend_enable = backend.enable;
  merged.doppler_window_en = backend.window_en;
  merged.doppler_shift = backend.doppler_shift;
  merged.nci_shift = backend.nci_shift;
  merged.range_mode = backend.range_mode;
  merged.doppler_mode = backend.doppler_mode;
  merged.os_rank = backend.os_rank;
  merged.range_guard = backend.range_guard;
  merged.range_train = backend.range_train;
  merged.doppler_guard = backend.doppler_guard;
  merged.doppler_train = backend.doppler_train;
  merged.range_scale = backend.range_scale;
  merged.doppler_scale = backend.doppler_scale;
  merged.list_depth = backend.list_depth;
  for (int b = 0; b < 2; ++b) merged.list_base[b] = backend.list_base[b];
  std::copy(backend.doppler_window.begin(), backend.doppler_window.end(), std::begin(merged.doppler_window));
  std::copy(backend.cfar_weight.begin(), backend.cfar_weight.end(), std::begin(merged.cfar_weight));
  merged.aoa_enable = backend.aoa_enable;
  merged.beam_shift = backend.beam_shift;
  merged.az_count = backend.az_count;
  merged.el_count = backend.el_count;
  std::copy(backend.calibration.begin(), backend.calibration.end(), std::begin(merged.calibration));
  merged.steering = backend.steering;
  std::copy(backend.tdm_step.begin(), backend.tdm_step.end(), std::begin(merged.tdm_step));
  return merged;
}

// First group of settings in which two back ends differ, empty for none
std::string backend_difference(const model::BackendConfig& a, const model::BackendConfig& b) {
  const std::pair<const char*, bool> groups[] = {
      {"sizes", a.num_slots == b.num_slots && a.log2_chirps == b.log2_chirps && a.first_bin == b.first_bin &&
                    a.bin_count == b.bin_count},
      {"BACKEND", a.enable == b.enable},
      {"DOPPLER_CTRL", a.window_en == b.window_en && a.doppler_shift == b.doppler_shift && a.nci_shift == b.nci_shift},
      {"CFAR_CTRL", a.range_mode == b.range_mode && a.doppler_mode == b.doppler_mode && a.os_rank == b.os_rank},
      {"CFAR_RANGE", a.range_guard == b.range_guard && a.range_train == b.range_train},
      {"CFAR_DOPPLER", a.doppler_guard == b.doppler_guard && a.doppler_train == b.doppler_train},
      {"CFAR_SCALE", a.range_scale == b.range_scale && a.doppler_scale == b.doppler_scale},
      {"LIST_DEPTH", a.list_depth == b.list_depth},
      {"buffer bases", std::equal(a.cube_mant, a.cube_mant + 2, b.cube_mant) &&
                           std::equal(a.cube_exp, a.cube_exp + 2, b.cube_exp) &&
                           std::equal(a.list_base, a.list_base + 2, b.list_base)},
      {"table 2", a.doppler_window == b.doppler_window},
      {"table 3", a.cfar_weight == b.cfar_weight},
      {"AOA_CTRL or AOA_GRID", a.aoa_enable == b.aoa_enable && a.beam_shift == b.beam_shift &&
                                   a.az_count == b.az_count && a.el_count == b.el_count},
      {"tables 4 to 7", a.calibration == b.calibration && a.steering == b.steering && a.tdm_step == b.tdm_step},
  };
  for (const auto& [name, same] : groups)
    if (!same) return name;
  return "";
}

std::string quoted(const std::string& text) {
  std::string result = "'";
  for (char c : text) result += c == '\'' ? std::string("'\\''") : std::string(1, c);
  return result + "'";
}

}  // namespace

// FILES

BackendFiles write_backend_files(TestContext& ctx, Device& device, const std::string& folder,
                                 const model::Config& config, const model::BackendConfig& backend, const FullRun& run,
                                 const std::vector<BackendFrame>& frames, bool cube) {
  const auto begin = std::chrono::steady_clock::now();
  std::error_code error;
  std::filesystem::create_directories(folder, error);
  if (error) throw Failure("cannot create " + folder + ": " + error.message());
  BackendFiles files;
  files.folder = folder;
  files.config = folder + "/config.txt";
  files.schedule = folder + "/schedule.txt";
  files.samples = folder + "/samples.adc";
  files.backend = folder + "/backend.bef";

  // Configuration, read back
  model::write_config(files.config, programmed(config, backend, unsigned(run.frames.size())));
  const std::string differs = backend_difference(model::BackendConfig::from(model::read_config(files.config)), backend);
  if (!differs.empty()) throw Failure(files.config + ": " + differs + " differs from the back end programmed");

  model::write_schedule(files.schedule, run.frames);

  // Pins over every chirp window, as the source drove them
  const model::PinSource pins = device.adc.source().pins();
  std::vector<scene::Segment> segments;
  for (const model::FrameSchedule& frame : run.frames)
    for (const model::ChirpEvent& chirp : frame.chirps) {
      scene::Segment segment;
      segment.start_cycle = chirp.window;
      segment.length = chirp.window_len;
      segment.iq.resize(size_t(chirp.window_len) * model::kLanes * 2);
      for (uint32_t n = 0; n < chirp.window_len; ++n) {
        const model::PinSample pin = pins(chirp.window + n);
        for (int lane = 0; lane < model::kLanes; ++lane) {
          segment.iq[(size_t(n) * model::kLanes + lane) * 2] = pin.i[lane];
          segment.iq[(size_t(n) * model::kLanes + lane) * 2 + 1] = pin.q[lane];
        }
      }
      segments.push_back(std::move(segment));
    }
  scene::write_segments(files.samples, segments);

  model::BackendExport export_file(files.backend);
  for (const BackendFrame& frame : frames) export_file.add(backend, frame.buffer, frame.facts, frame.result);
  export_file.close();

  if (cube) {
    files.cube = folder + "/cube.cub";
    model::ExportFile writes(files.cube, model::ExportFile::Kind::kCube);
    for (const model::ChirpResult& chirp : run.expected.chirps) writes.add(chirp);
    writes.close();
  }

  uintmax_t bytes = 0;
  for (const auto& entry : std::filesystem::directory_iterator(folder))
    if (entry.is_regular_file()) bytes += entry.file_size();
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  ctx.note(format("%s: %.2f MB written in %.1f s", folder.c_str(), double(bytes) / 1.0e6, seconds));
  return files;
}

// SCRIPTS

bool run_script(TestContext& ctx, const std::string& script, const std::vector<std::string>& arguments) {
  const char* folder = std::getenv("CTG_PY_DIR");
  if (folder == nullptr || *folder == '\0') {
    ctx.check(false, script + " cannot run: CTG_PY_DIR is not set");
    return false;
  }
  std::string command = "PYTHONDONTWRITEBYTECODE=1 python3 " + quoted(std::string(folder) + "/" + script);
  for (const std::string& argument : arguments) command += " " + quoted(argument);
  ctx.note("$ " + command);
  std::fflush(stdout);
  const auto begin = std::chrono::steady_clock::now();
  const int status = std::system(command.c_str());
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  const int code = status != -1 && WIFEXITED(status) ? WEXITSTATUS(status) : -1;
  ctx.note(format("%s: exit status %d after %.1f s", script.c_str(), code, seconds));
  ctx.check(code == 0, format("%s failed with exit status %d", script.c_str(), code));
  return code == 0;
}

}  // namespace ctg::tests

#endif
