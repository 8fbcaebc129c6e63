#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "../config.h"
#include "../export.h"
#include "../backend.h"
#include "../frame_model.h"
#include "../timing.h"

namespace {

using namespace ctg::model;

void usage() {
  std::fprintf(stderr,
               "usage: ctg_model [--config FILE] [--build head|full] [--frames N]\n"
               "                 [--first-start CYCLE] [--first-frame NUMBER] [--generation G]\n"
               "                 [--apply FRAME:FILE ...]\n"
               "                 [--time-zero NS]\n"
               "                 [--scene FILE [--slope HZ_PER_S] [--adc-rate HZ] [--seed N]\n"
               "                  [--adc-out FILE] | --samples FILE]\n"
               "                 [--schedule FILE] [--packets FILE] [--cube FILE]\n"
               "                 [--decimated FILE] [--blanked FILE] [--fft FILE] [--summary FILE]\n"
               "                 [--backend FILE]\n");
}

// One generation, used from frame index first of the run on
struct Apply {
  unsigned first = 0;
  Config config;
};

Apply parse_apply(const std::string& text) {
  const size_t colon = text.find(':');
  if (colon == std::string::npos || colon == 0) throw std::runtime_error("--apply takes FRAME:FILE");
  Apply apply;
  apply.first = unsigned(std::stoul(text.substr(0, colon), nullptr, 0));
  if (apply.first == 0) throw std::runtime_error("--apply needs a frame index of 1 or more, --config sets frame 0");
  apply.config = read_config(text.substr(colon + 1));
  return apply;
}

}  // namespace

int main(int argc, char** argv) {
  std::map<std::string, std::string> options;
  std::vector<std::string> apply_options;
  for (int a = 1; a < argc; ++a) {
    const std::string key = argv[a];
    if (key.rfind("--", 0) != 0 || a + 1 >= argc) {
      usage();
      return 2;
    }
    if (key == "--apply") {
      apply_options.push_back(argv[++a]);
    } else {
      options[key.substr(2)] = argv[++a];
    }
  }
  auto number = [&](const char* key, long long fallback) {
    return options.count(key) ? std::stoll(options[key], nullptr, 0) : fallback;
  };

  try {
    // Configurations, one generation each
    const Build build = options.count("build") && options["build"] == "full" ? Build::kFull : Build::kHead;
    if (options.count("build") && options["build"] != "full" && options["build"] != "head")
      throw std::runtime_error("--build takes head or full");
    std::vector<Apply> generations(1);
    if (options.count("config")) generations[0].config = read_config(options["config"]);
    for (const std::string& text : apply_options) generations.push_back(parse_apply(text));
    std::stable_sort(generations.begin(), generations.end(),
                     [](const Apply& a, const Apply& b) { return a.first < b.first; });
    for (size_t g = 1; g < generations.size(); ++g)
      if (generations[g].first == generations[g - 1].first)
        throw std::runtime_error("two --apply options name frame " + std::to_string(generations[g].first));
    for (const Apply& generation : generations) {
      const std::string refused = generation.config.check(build);
      if (!refused.empty()) throw std::runtime_error("APPLY would be refused: " + refused);
    }

    // Schedule, frame by frame
    const TimeBus bus = linear_time_bus(uint64_t(number("time-zero", 0)));
    MasterRun run(number("first-start", 0), uint32_t(number("first-frame", 0)), bus);
    std::vector<const Config*> frame_configs;
    size_t current = 0;
    const unsigned frame_count = unsigned(number("frames", 1));
    for (unsigned f = 0; f < frame_count; ++f) {
      while (current + 1 < generations.size() && generations[current + 1].first <= f) ++current;
      if (!run.can_continue()) break;
      run.next(generations[current].config, uint8_t(number("generation", 1) + long(current)));
      frame_configs.push_back(&generations[current].config);
    }
    const std::vector<FrameSchedule>& frames = run.frames();
    if (options.count("schedule")) write_schedule(options["schedule"], frames);

    // ADC pins
    std::vector<ctg::scene::Segment> segments;
    if (options.count("scene")) {
      ctg::scene::Scene scene = ctg::scene::read_scene(options["scene"]);
      if (options.count("slope")) scene.slope_hz_per_s = std::stod(options["slope"]);
      if (options.count("adc-rate")) scene.adc_rate_hz = std::stod(options["adc-rate"]);
      if (options.count("seed")) scene.seed = std::stoull(options["seed"], nullptr, 0);
      segments = ctg::scene::Generator(scene).run(scene_chirps(frames));
      if (options.count("adc-out")) ctg::scene::write_segments(options["adc-out"], segments);
    } else if (options.count("samples")) {
      segments = ctg::scene::read_segments(options["samples"]);
    }
    const PinSource pins = pins_from_segments(segments);

    // Front end
    std::vector<std::unique_ptr<ExportFile>> exports;
    const std::pair<const char*, ExportFile::Kind> kinds[] = {
        {"decimated", ExportFile::Kind::kDecimated}, {"blanked", ExportFile::Kind::kBlanked},
        {"fft", ExportFile::Kind::kFft},             {"packets", ExportFile::Kind::kPackets},
        {"cube", ExportFile::Kind::kCube}};
    for (const auto& [key, kind] : kinds)
      if (options.count(key)) exports.push_back(std::make_unique<ExportFile>(options[key], kind));
    FrameModel model(build);
    std::unique_ptr<std::FILE, int (*)(std::FILE*)> summary(nullptr, std::fclose);
    if (options.count("summary")) {
      summary.reset(std::fopen(options["summary"].c_str(), "w"));
      if (!summary) throw std::runtime_error("cannot write " + options["summary"]);
    }
    std::unique_ptr<BackendExport> backend;
    if (options.count("backend")) {
      if (build != Build::kFull) throw std::runtime_error("--backend needs --build full");
      backend = std::make_unique<BackendExport>(options["backend"]);
    }
    for (size_t f = 0; f < frames.size(); ++f) {
      const FrameSchedule& schedule = frames[f];
      std::vector<std::vector<Record>> chirp_records;
      const FrameResult totals = model.frame(*frame_configs[f], schedule, pins, [&](const ChirpResult& result) {
        for (auto& file : exports) file->add(result);
        if (backend) chirp_records.push_back(result.records);
      });

      // Back end of every frame whose generation enables it
      if (backend && frame_configs[f]->backend_enable) {
        const BackendConfig config = BackendConfig::from(*frame_configs[f]);
        FrameFacts facts;
        facts.frame = totals.frame;
        facts.timestamp = totals.timestamp;
        facts.generation = totals.generation;
        facts.chirp_overrun = totals.chirp_overrun;
        facts.frame_overrun = totals.frame_overrun;
        const BackendResult result = Backend::frame(config, cube_from_chirps(config, chirp_records));
        backend->add(config, totals.buffer, facts, result);
      }
      if (summary) {
        std::fprintf(summary.get(), "frame %u generation %u buffer %u timestamp %llu chirp_overrun %d frame_overrun %d ifm_hit %d hits",
                     totals.frame, unsigned(totals.generation), totals.buffer,
                     static_cast<unsigned long long>(totals.timestamp), int(totals.chirp_overrun),
                     int(totals.frame_overrun), int(totals.ifm_hit));
        for (int lane = 0; lane < kLanes; ++lane) std::fprintf(summary.get(), "%c%u", lane ? ',' : ' ', totals.ifm_hits[lane]);
        std::fprintf(summary.get(), "\n");
      }
    }
    for (auto& file : exports) file->close();
    if (backend) backend->close();
  } catch (const std::exception& error) {
    std::fprintf(stderr, "ctg_model: %s\n", error.what());
    return 1;
  }
  return 0;
}
