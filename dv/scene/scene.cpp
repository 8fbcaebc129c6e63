#include "scene.h"

#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <stdexcept>

namespace ctg::scene {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr double kDegree = 3.14159265358979323846264338327950 / 180.0;

double frac(double x) { return x - std::floor(x); }

double dbfs_amplitude(double dbfs) { return kFullScale * std::pow(10.0, dbfs / 20.0); }

// Key for the per-chirp and per-lane random streams, so any chirp can be
// made alone and still match a whole run
constexpr uint64_t kNoiseStream = 0x6e6f697365ull;
constexpr uint64_t kInterferStream = 0x696e746572ull;
constexpr uint64_t kTargetStream = 0x7461726765ull;
constexpr uint64_t kToneStream = 0x746f6e65ull;
constexpr uint64_t kSpanStream = 0x7370616eull;

}  // namespace

// RANDOM NUMBERS

uint64_t SplitMix64::next() {
  uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double SplitMix64::uniform() { return double(next() >> 11) * 0x1.0p-53; }

double SplitMix64::gaussian() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  const double u1 = 1.0 - uniform();
  const double u2 = uniform();
  const double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(kTwoPi * u2);
  spare_valid_ = true;
  return radius * std::cos(kTwoPi * u2);
}

uint64_t mix_key(uint64_t a, uint64_t b) {
  SplitMix64 first(a);
  SplitMix64 second(first.next() ^ b);
  return second.next();
}

// GEOMETRY

Position receiver_position(int lane) { return {0.5 * (lane % 4), 0.5 * (lane / 4)}; }

Position transmitter_position(int transmitter) {
  return {2.0 * (transmitter % 6), 2.0 * (transmitter / 6)};
}

double beat_frequency_hz(const Scene& scene, double range_m) {
  return 2.0 * scene.slope_hz_per_s * range_m / kLightSpeed;
}

double doppler_frequency_hz(const Scene& scene, double velocity_mps) {
  return 2.0 * scene.carrier_hz * velocity_mps / kLightSpeed;
}

int16_t quantize(double value) {
  double rounded = std::floor(value + 0.5);
  if (rounded < kAdcMin) rounded = kAdcMin;
  if (rounded > kAdcMax) rounded = kAdcMax;
  return int16_t(rounded);
}

// GENERATOR

Generator::Generator(const Scene& scene) : scene_(scene) {
  if (scene_.adc_rate_hz <= 0.0) throw std::runtime_error("scene: ADC rate must be positive");
  SplitMix64 phases(mix_key(scene_.seed, kTargetStream));
  for (const Target& target : scene_.targets) {
    const double drawn = phases.uniform();
    target_phase_.push_back(target.phase_given ? frac(target.phase_deg / 360.0) : drawn);
  }
  SplitMix64 tone(mix_key(scene_.seed, kToneStream));
  for (int lane = 0; lane < kLanes; ++lane) {
    const double drawn = tone.uniform();
    tone_phase_.push_back(scene_.tone.random_phase ? drawn : 0.0);
  }
}

void Generator::lane_samples(const Chirp* chirp, int64_t start, uint32_t length, int lane,
                             std::vector<double>& re, std::vector<double>& im) const {
  re.assign(length, scene_.dc_i[lane]);
  im.assign(length, scene_.dc_q[lane]);
  const double fs = scene_.adc_rate_hz;

  // Direct tone
  if (scene_.tone_mode) {
    const double amplitude = dbfs_amplitude(scene_.tone.level_dbfs);
    const double step = scene_.tone.frequency_hz / fs;
    for (uint32_t n = 0; n < length; ++n) {
      const double cycles = frac(step * double(start + n)) + tone_phase_[lane];
      re[n] += amplitude * std::cos(kTwoPi * cycles);
      im[n] += amplitude * std::sin(kTwoPi * cycles);
    }
    return;
  }
  if (chirp == nullptr) return;

  // Point targets
  const Position rx = receiver_position(lane);
  const double slope = scene_.slope_hz_per_s;
  for (size_t k = 0; k < scene_.targets.size(); ++k) {
    const Target& target = scene_.targets[k];
    const double amplitude = dbfs_amplitude(target.amplitude_dbfs);
    const double az = target.azimuth_deg * kDegree;
    const double el = target.elevation_deg * kDegree;
    const double ux = std::cos(el) * std::sin(az);
    const double uz = std::sin(el);
    const double doppler_hz = doppler_frequency_hz(scene_, target.velocity_mps);
    const double carrier_range = frac(2.0 * scene_.carrier_hz * target.range_m / kLightSpeed);
    for (int m = 0; m < kTransmitters; ++m) {
      if (((chirp->tx_enable >> m) & 1u) == 0) continue;
      const Position tx = transmitter_position(m);
      const double early = (tx.x + rx.x) * ux + (tx.z + rx.z) * uz;  // wavelengths
      const double early_s = early / scene_.carrier_hz;
      const double code = double(chirp->phase[m] % kPhaseCodes) / kPhaseCodes;
      for (uint32_t n = 0; n < length; ++n) {
        const int64_t cycle = start + n;
        const double fast = double(cycle - chirp->ramp_cycle) / fs;
        const double absolute = double(cycle) / fs;
        double beat_range = target.range_m;
        if (scene_.migration) beat_range += target.velocity_mps * absolute;
        const double delay = 2.0 * beat_range / kLightSpeed - early_s;
        double cycles = carrier_range + frac(doppler_hz * double(cycle) / fs) - early;
        cycles += slope * fast * delay - 0.5 * slope * delay * delay;
        cycles += target_phase_[k] + code;
        cycles = frac(cycles);
        re[n] += amplitude * std::cos(kTwoPi * cycles);
        im[n] += amplitude * std::sin(kTwoPi * cycles);
      }
    }
  }

  // Interfering sweeps
  for (size_t k = 0; k < scene_.interferers.size(); ++k) {
    const Interferer& sweep = scene_.interferers[k];
    if (((sweep.lane_mask >> lane) & 1u) == 0) continue;
    bool hit = false;
    for (uint32_t c : sweep.chirps) hit = hit || c == chirp->index;
    if (!hit) continue;
    const uint64_t key = mix_key(mix_key(mix_key(scene_.seed, kInterferStream), k),
                                 (uint64_t(chirp->index) << 8) | uint64_t(lane));
    SplitMix64 draw(key);
    const double offset = draw.uniform();
    const double amplitude = dbfs_amplitude(sweep.amplitude_dbfs);
    const double pass_edge = sweep.cutoff_hz - sweep.transition_hz;
    for (uint32_t n = 0; n < length; ++n) {
      const double fast = double(start + n - chirp->ramp_cycle - sweep.crossing_cycle) / fs;
      const double frequency = sweep.relative_slope_hz_per_s * fast;
      const double magnitude = std::fabs(frequency);
      double gain = 1.0;
      if (magnitude >= sweep.cutoff_hz) {
        gain = 0.0;
      } else if (magnitude > pass_edge && sweep.transition_hz > 0.0) {
        gain = 0.5 * (1.0 + std::cos(kTwoPi * 0.5 * (magnitude - pass_edge) / sweep.transition_hz));
      }
      if (gain == 0.0) continue;
      const double cycles = frac(0.5 * sweep.relative_slope_hz_per_s * fast * fast + offset);
      re[n] += gain * amplitude * std::cos(kTwoPi * cycles);
      im[n] += gain * amplitude * std::sin(kTwoPi * cycles);
    }
  }
}

void Generator::add_noise(uint64_t key, uint32_t length, std::vector<double>& re,
                          std::vector<double>& im) const {
  if (!scene_.noise_on) return;
  const double sigma = kFullScale * std::sqrt(std::pow(10.0, scene_.noise_dbfs / 10.0) / 2.0);
  SplitMix64 draw(key);
  for (uint32_t n = 0; n < length; ++n) {
    re[n] += sigma * draw.gaussian();
    im[n] += sigma * draw.gaussian();
  }
}

Segment Generator::chirp(const Chirp& chirp, int64_t end_limit) const {
  const int64_t ramp_end = chirp.ramp_cycle + chirp.ramp_len;
  const int64_t window_end = chirp.window_cycle + chirp.window_len;
  int64_t end = ramp_end > window_end ? ramp_end : window_end;
  if (end > end_limit) end = end_limit;
  Segment segment;
  segment.start_cycle = chirp.ramp_cycle;
  segment.length = end > chirp.ramp_cycle ? uint32_t(end - chirp.ramp_cycle) : 0;
  segment.iq.assign(size_t(segment.length) * kLanes * 2, 0);
  std::vector<double> re, im;
  for (int lane = 0; lane < kLanes; ++lane) {
    lane_samples(&chirp, segment.start_cycle, segment.length, lane, re, im);
    const uint64_t key = mix_key(mix_key(scene_.seed, kNoiseStream),
                                 (uint64_t(chirp.index) << 8) | uint64_t(lane));
    add_noise(key, segment.length, re, im);
    for (uint32_t n = 0; n < segment.length; ++n) {
      segment.iq[(size_t(n) * kLanes + lane) * 2] = quantize(re[n]);
      segment.iq[(size_t(n) * kLanes + lane) * 2 + 1] = quantize(im[n]);
    }
  }
  return segment;
}

std::vector<Segment> Generator::run(const std::vector<Chirp>& chirps) const {
  std::vector<Segment> segments;
  for (size_t c = 0; c < chirps.size(); ++c) {
    const int64_t limit = c + 1 < chirps.size() ? chirps[c + 1].ramp_cycle : INT64_MAX;
    segments.push_back(chirp(chirps[c], limit));
  }
  return segments;
}

Segment Generator::span(int64_t start_cycle, uint32_t length) const {
  Segment segment;
  segment.start_cycle = start_cycle;
  segment.length = length;
  segment.iq.assign(size_t(length) * kLanes * 2, 0);
  Chirp still;
  still.ramp_cycle = start_cycle;
  still.ramp_len = length;
  still.tx_enable = 1;
  std::vector<double> re, im;
  for (int lane = 0; lane < kLanes; ++lane) {
    lane_samples(&still, start_cycle, length, lane, re, im);
    const uint64_t key = mix_key(mix_key(scene_.seed, kSpanStream),
                                 (uint64_t(start_cycle) << 8) | uint64_t(lane));
    add_noise(key, length, re, im);
    for (uint32_t n = 0; n < length; ++n) {
      segment.iq[(size_t(n) * kLanes + lane) * 2] = quantize(re[n]);
      segment.iq[(size_t(n) * kLanes + lane) * 2 + 1] = quantize(im[n]);
    }
  }
  return segment;
}

void Generator::clean_sample(const Chirp& chirp, int64_t cycle, int lane, double& re,
                             double& im) const {
  std::vector<double> vr, vi;
  lane_samples(&chirp, cycle, 1, lane, vr, vi);
  re = vr[0];
  im = vi[0];
}

// SCENE FILE

namespace {

std::vector<uint32_t> parse_list(const std::string& text) {
  std::vector<uint32_t> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (item.empty()) continue;
    const size_t dash = item.find('-');
    if (dash == std::string::npos) {
      values.push_back(uint32_t(std::stoul(item)));
    } else {
      const uint32_t first = uint32_t(std::stoul(item.substr(0, dash)));
      const uint32_t last = uint32_t(std::stoul(item.substr(dash + 1)));
      for (uint32_t v = first; v <= last; ++v) values.push_back(v);
    }
  }
  return values;
}

std::map<std::string, std::string> parse_fields(std::istringstream& line, const std::string& where) {
  std::map<std::string, std::string> fields;
  std::string token;
  while (line >> token) {
    const size_t equal = token.find('=');
    if (equal == std::string::npos) throw std::runtime_error(where + ": expected key=value, got " + token);
    fields[token.substr(0, equal)] = token.substr(equal + 1);
  }
  return fields;
}

double take(std::map<std::string, std::string>& fields, const std::string& key, double fallback) {
  auto it = fields.find(key);
  if (it == fields.end()) return fallback;
  const double value = std::stod(it->second);
  fields.erase(it);
  return value;
}

void reject_rest(const std::map<std::string, std::string>& fields, const std::string& where) {
  if (!fields.empty()) throw std::runtime_error(where + ": unknown field " + fields.begin()->first);
}

bool parse_bool(const std::string& text, const std::string& where) {
  if (text == "on" || text == "1" || text == "true") return true;
  if (text == "off" || text == "0" || text == "false") return false;
  throw std::runtime_error(where + ": expected on or off, got " + text);
}

}  // namespace

Scene read_scene(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open scene " + path);
  Scene scene;
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    const size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream line(text);
    std::string keyword;
    if (!(line >> keyword)) continue;
    const std::string where = path + ":" + std::to_string(number);
    if (keyword == "target") {
      auto fields = parse_fields(line, where);
      Target target;
      target.range_m = take(fields, "range_m", target.range_m);
      target.velocity_mps = take(fields, "velocity_mps", target.velocity_mps);
      target.azimuth_deg = take(fields, "azimuth_deg", target.azimuth_deg);
      target.elevation_deg = take(fields, "elevation_deg", target.elevation_deg);
      target.amplitude_dbfs = take(fields, "amplitude_dbfs", target.amplitude_dbfs);
      target.phase_given = fields.count("phase_deg") != 0;
      target.phase_deg = take(fields, "phase_deg", 0.0);
      reject_rest(fields, where);
      scene.targets.push_back(target);
    } else if (keyword == "interferer") {
      auto fields = parse_fields(line, where);
      Interferer sweep;
      sweep.amplitude_dbfs = take(fields, "amplitude_dbfs", sweep.amplitude_dbfs);
      sweep.relative_slope_hz_per_s = take(fields, "relative_slope_hz_per_s", sweep.relative_slope_hz_per_s);
      sweep.crossing_cycle = take(fields, "crossing_cycle", sweep.crossing_cycle);
      sweep.cutoff_hz = take(fields, "cutoff_hz", sweep.cutoff_hz);
      sweep.transition_hz = take(fields, "transition_hz", sweep.transition_hz);
      if (fields.count("chirps")) {
        sweep.chirps = parse_list(fields["chirps"]);
        fields.erase("chirps");
      }
      if (fields.count("lanes")) {
        sweep.lane_mask = uint32_t(std::stoul(fields["lanes"], nullptr, 0));
        fields.erase("lanes");
      }
      reject_rest(fields, where);
      scene.interferers.push_back(sweep);
    } else if (keyword == "dc") {
      auto fields = parse_fields(line, where);
      uint32_t lanes = 0xffff;
      if (fields.count("lanes")) {
        lanes = uint32_t(std::stoul(fields["lanes"], nullptr, 0));
        fields.erase("lanes");
      }
      const double offset_i = take(fields, "i", 0.0);
      const double offset_q = take(fields, "q", 0.0);
      reject_rest(fields, where);
      for (int lane = 0; lane < kLanes; ++lane) {
        if (((lanes >> lane) & 1u) == 0) continue;
        scene.dc_i[lane] = offset_i;
        scene.dc_q[lane] = offset_q;
      }
    } else if (keyword == "tone") {
      auto fields = parse_fields(line, where);
      scene.tone_mode = true;
      scene.tone.frequency_hz = take(fields, "frequency_hz", scene.tone.frequency_hz);
      scene.tone.level_dbfs = take(fields, "level_dbfs", scene.tone.level_dbfs);
      if (fields.count("random_phase")) {
        scene.tone.random_phase = parse_bool(fields["random_phase"], where);
        fields.erase("random_phase");
      }
      reject_rest(fields, where);
    } else {
      std::string value;
      if (!(line >> value)) throw std::runtime_error(where + ": " + keyword + " needs a value");
      if (keyword == "seed") {
        scene.seed = std::stoull(value, nullptr, 0);
      } else if (keyword == "carrier_hz") {
        scene.carrier_hz = std::stod(value);
      } else if (keyword == "slope_hz_per_s") {
        scene.slope_hz_per_s = std::stod(value);
      } else if (keyword == "adc_rate_hz") {
        scene.adc_rate_hz = std::stod(value);
      } else if (keyword == "noise_dbfs") {
        scene.noise_on = true;
        scene.noise_dbfs = std::stod(value);
      } else if (keyword == "migration") {
        scene.migration = parse_bool(value, where);
      } else {
        throw std::runtime_error(where + ": unknown keyword " + keyword);
      }
    }
  }
  return scene;
}

// SCHEDULE FILE

std::vector<Chirp> read_schedule(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open schedule " + path);
  std::vector<Chirp> chirps;
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    std::istringstream line(text);
    std::string keyword;
    if (!(line >> keyword) || keyword != "chirp") continue;
    const std::string where = path + ":" + std::to_string(number);
    Chirp chirp;
    if (!(line >> chirp.index)) throw std::runtime_error(where + ": chirp needs its number");
    std::string key, value;
    int seen = 0;
    while (line >> key >> value) {
      if (key == "frame") chirp.frame = uint32_t(std::stoul(value));
      else if (key == "loop") chirp.loop = uint32_t(std::stoul(value));
      else if (key == "slot") chirp.slot = uint32_t(std::stoul(value));
      else if (key == "profile") chirp.profile = uint32_t(std::stoul(value));
      else if (key == "ramp") { chirp.ramp_cycle = std::stoll(value); seen |= 1; }
      else if (key == "ramp_len") { chirp.ramp_len = uint32_t(std::stoul(value)); seen |= 2; }
      else if (key == "window") { chirp.window_cycle = std::stoll(value); seen |= 4; }
      else if (key == "window_len") { chirp.window_len = uint32_t(std::stoul(value)); seen |= 8; }
      else if (key == "tx_en") { chirp.tx_enable = uint32_t(std::stoul(value, nullptr, 0)); seen |= 16; }
      else if (key == "phase") {
        std::vector<uint32_t> codes = parse_list(value);
        if (codes.size() != kTransmitters) throw std::runtime_error(where + ": phase needs 12 codes");
        for (int m = 0; m < kTransmitters; ++m) chirp.phase[m] = uint8_t(codes[m]);
      }
      // other keys belong to the model and are skipped
    }
    if (seen != 31) throw std::runtime_error(where + ": chirp lacks ramp, ramp_len, window, window_len or tx_en");
    chirps.push_back(chirp);
  }
  return chirps;
}

void write_schedule(const std::string& path, const std::vector<Chirp>& chirps) {
  std::ofstream file(path);
  if (!file) throw std::runtime_error("cannot write schedule " + path);
  for (const Chirp& chirp : chirps) {
    char mask[16];
    std::snprintf(mask, sizeof(mask), "0x%03x", chirp.tx_enable);
    file << "chirp " << chirp.index << " frame " << chirp.frame << " loop " << chirp.loop
         << " slot " << chirp.slot << " profile " << chirp.profile << " ramp " << chirp.ramp_cycle
         << " ramp_len " << chirp.ramp_len << " window " << chirp.window_cycle << " window_len "
         << chirp.window_len << " tx_en " << mask << " phase ";
    for (int m = 0; m < kTransmitters; ++m) file << (m ? "," : "") << int(chirp.phase[m]);
    file << "\n";
  }
  if (!file) throw std::runtime_error("write failed on " + path);
}

// SAMPLE FILE
//
// Little endian. Magic "CTGADC01", u32 lanes, u32 segment count, then per
// segment i64 start cycle, u32 length, u32 zero, and int16 I and Q in
// [cycle][lane][I, Q] order.

namespace {

constexpr char kSampleMagic[8] = {'C', 'T', 'G', 'A', 'D', 'C', '0', '1'};

template <typename T>
void put(std::ofstream& file, T value) {
  file.write(reinterpret_cast<const char*>(&value), sizeof(value));
}

template <typename T>
T get(std::ifstream& file, const std::string& path) {
  T value;
  if (!file.read(reinterpret_cast<char*>(&value), sizeof(value)))
    throw std::runtime_error("truncated sample file " + path);
  return value;
}

}  // namespace

void write_segments(const std::string& path, const std::vector<Segment>& segments) {
  std::ofstream file(path, std::ios::binary);
  if (!file) throw std::runtime_error("cannot write samples " + path);
  file.write(kSampleMagic, sizeof(kSampleMagic));
  put<uint32_t>(file, kLanes);
  put<uint32_t>(file, uint32_t(segments.size()));
  for (const Segment& segment : segments) {
    put<int64_t>(file, segment.start_cycle);
    put<uint32_t>(file, segment.length);
    put<uint32_t>(file, 0);
    file.write(reinterpret_cast<const char*>(segment.iq.data()),
               std::streamsize(segment.iq.size() * sizeof(int16_t)));
  }
  if (!file) throw std::runtime_error("write failed on " + path);
}

std::vector<Segment> read_segments(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) throw std::runtime_error("cannot open samples " + path);
  char magic[8];
  if (!file.read(magic, sizeof(magic)) || std::memcmp(magic, kSampleMagic, sizeof(magic)) != 0)
    throw std::runtime_error("not a sample file: " + path);
  if (get<uint32_t>(file, path) != kLanes) throw std::runtime_error("sample file lane count: " + path);
  const uint32_t count = get<uint32_t>(file, path);
  std::vector<Segment> segments(count);
  for (Segment& segment : segments) {
    segment.start_cycle = get<int64_t>(file, path);
    segment.length = get<uint32_t>(file, path);
    get<uint32_t>(file, path);
    segment.iq.resize(size_t(segment.length) * kLanes * 2);
    if (!file.read(reinterpret_cast<char*>(segment.iq.data()),
                   std::streamsize(segment.iq.size() * sizeof(int16_t))))
      throw std::runtime_error("truncated sample file " + path);
  }
  return segments;
}

}  // namespace ctg::scene
