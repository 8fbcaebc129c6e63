#include <cstdio>
#include <cstdlib>
#include <map>
#include <sstream>
#include <stdexcept>
#include <string>

#include "../scene.h"

namespace {

using namespace ctg::scene;

void usage() {
  std::fprintf(stderr,
               "usage: ctg_scene --scene FILE --out FILE\n"
               "                 (--schedule FILE | --span START,LENGTH | --simple-schedule SPEC)\n"
               "                 [--slope HZ_PER_S] [--adc-rate HZ] [--seed N]\n"
               "                 [--tone FREQUENCY_HZ,LEVEL_DBFS] [--noise DBFS]\n"
               "                 [--write-schedule FILE]\n"
               "SPEC is chirps=C,slots=S,idle=I,ramp=L,window=W,length=N,dither=0|1,start=T\n");
}

// A stand-in schedule for scene checks that run without the model: fixed
// idle plus a dither of 0 to 255 cycles from the scene seed, one
// transmitter per slot in turn
std::vector<Chirp> simple_schedule(const std::string& spec, uint64_t seed) {
  std::map<std::string, long long> fields = {{"chirps", 16}, {"slots", 1},   {"idle", 100},
                                             {"ramp", 1100}, {"window", 40}, {"length", 1024},
                                             {"dither", 1},  {"start", 0}};
  std::stringstream stream(spec);
  std::string item;
  while (std::getline(stream, item, ',')) {
    const size_t equal = item.find('=');
    if (equal == std::string::npos || !fields.count(item.substr(0, equal)))
      throw std::runtime_error("bad schedule field " + item);
    fields[item.substr(0, equal)] = std::stoll(item.substr(equal + 1));
  }
  SplitMix64 dither(mix_key(seed, 0x646974686572ull));
  std::vector<Chirp> chirps;
  int64_t cycle = fields["start"];
  for (long long c = 0; c < fields["chirps"]; ++c) {
    Chirp chirp;
    chirp.index = uint32_t(c);
    chirp.slot = uint32_t(c % fields["slots"]);
    chirp.loop = uint32_t(c / fields["slots"]);
    cycle += fields["idle"] + (fields["dither"] ? int64_t(dither.next() & 0xff) : 0);
    chirp.ramp_cycle = cycle;
    chirp.ramp_len = uint32_t(fields["ramp"]);
    chirp.window_cycle = cycle + fields["window"];
    chirp.window_len = uint32_t(fields["length"]);
    chirp.tx_enable = 1u << chirp.slot;
    chirps.push_back(chirp);
    cycle += fields["ramp"];
  }
  return chirps;
}

}  // namespace

int main(int argc, char** argv) {
  std::map<std::string, std::string> options;
  for (int a = 1; a < argc; ++a) {
    const std::string key = argv[a];
    if (key.rfind("--", 0) != 0 || a + 1 >= argc) {
      usage();
      return 2;
    }
    options[key.substr(2)] = argv[++a];
  }
  try {
    Scene scene;
    if (options.count("scene")) scene = read_scene(options["scene"]);
    if (options.count("slope")) scene.slope_hz_per_s = std::stod(options["slope"]);
    if (options.count("adc-rate")) scene.adc_rate_hz = std::stod(options["adc-rate"]);
    if (options.count("seed")) scene.seed = std::stoull(options["seed"], nullptr, 0);
    if (options.count("noise")) {
      scene.noise_on = true;
      scene.noise_dbfs = std::stod(options["noise"]);
    }
    if (options.count("tone")) {
      const std::string& text = options["tone"];
      const size_t comma = text.find(',');
      if (comma == std::string::npos) throw std::runtime_error("--tone needs FREQUENCY_HZ,LEVEL_DBFS");
      scene.tone_mode = true;
      scene.tone.frequency_hz = std::stod(text.substr(0, comma));
      scene.tone.level_dbfs = std::stod(text.substr(comma + 1));
    }
    if (!options.count("out")) {
      usage();
      return 2;
    }
    if (!scene.tone_mode && scene.slope_hz_per_s == 0.0 && !scene.targets.empty())
      throw std::runtime_error("a scene with targets needs a slope (--slope or slope_hz_per_s)");

    Generator generator(scene);
    std::vector<Segment> segments;
    if (options.count("schedule") || options.count("simple-schedule")) {
      const std::vector<Chirp> chirps = options.count("schedule")
                                            ? read_schedule(options["schedule"])
                                            : simple_schedule(options["simple-schedule"], scene.seed);
      if (options.count("write-schedule")) write_schedule(options["write-schedule"], chirps);
      segments = generator.run(chirps);
    } else if (options.count("span")) {
      const std::string& text = options["span"];
      const size_t comma = text.find(',');
      if (comma == std::string::npos) throw std::runtime_error("--span needs START,LENGTH");
      segments.push_back(generator.span(std::stoll(text.substr(0, comma)),
                                        uint32_t(std::stoul(text.substr(comma + 1)))));
    } else {
      usage();
      return 2;
    }
    write_segments(options["out"], segments);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "ctg_scene: %s\n", error.what());
    return 1;
  }
  return 0;
}
