// Doppler unit against a latency memory, compared bit for bit with the back-end arithmetic.
#include <verilated.h>

#include <cstdarg>

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "Vctg_dfft_tb.h"
#include "bfp.h"
#include "fft.h"

using ctg::model::BfpCodec;
using ctg::model::Complex64;
using ctg::model::Group;
using ctg::model::StreamingFft;

namespace {

constexpr int kBeatBytes = 32;
constexpr int kRecordBytes = 64;
constexpr int kLanes = 16;
constexpr uint64_t kMemoryLatency = 58;  // about 150 ns of core_clk
constexpr uint64_t kFillAllowance = 4096;
constexpr int kTableReadCycles = 4;  // request register, two RAM cycles, read register

int failures = 0;

void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));
void fail(const char* format, ...) {
  if (failures < 20) {
    va_list args;
    va_start(args, format);
    std::printf("ERROR ");
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  ++failures;
}

struct Settings {
  int slots = 12;
  int log2_chirps = 4;
  int bins = 8;  // R
  bool window = false;
  int doppler_shift = 0;
  int nci_shift = 0;
  bool buffer = false;
};

struct Traffic {
  double request_ready = 1.0;
  double beat_rate = 1.0;
  double wb_ready = 1.0;
  double cell_ready = 1.0;
  int error_beats = 0;
};

// One frame's range cube as the unit reads it
struct Cube {
  Settings settings;
  std::vector<uint8_t> mant;
  std::vector<uint8_t> exp;
  int chirps() const { return 1 << settings.log2_chirps; }
  int records() const { return settings.bins / 2 * settings.slots * chirps(); }
};

struct Expected {
  std::map<std::tuple<int, int, int>, ctg::model::Record> records;  // (p, t, d)
  std::vector<uint32_t> map;  // scan order
  int saturated_samples = 0;  // z at a 16-bit limit
  int saturated_cells = 0;    // map words at 2^24 - 1
  int clamped_exponents = 0;  // exponents above 8 read
};

// REFERENCE

int64_t rnd(int64_t value, int shift) {
  if (shift == 0) return value;
  const int64_t sum = value + (int64_t(1) << (shift - 1));
  return sum >= 0 ? (sum >> shift) : -((-sum + (int64_t(1) << shift) - 1) >> shift);
}

int64_t sat16(int64_t value) { return std::clamp<int64_t>(value, -32768, 32767); }

int64_t magnitude(int64_t value) { return value >= 0 ? value : -value - 1; }

int64_t doppler_scale(int64_t value, int exponent, int shift) {
  const int s = exponent - shift;
  if (s >= 0) return sat16(value * (int64_t(1) << std::min(s, 40)));
  return sat16(rnd(value, std::min(-s, 40)));
}

Expected reference(const Cube& cube, const std::vector<uint16_t>& window) {
  const Settings& set = cube.settings;
  const int nc = cube.chirps();
  const int pairs = set.bins / 2;
  Expected out;
  std::vector<std::vector<uint64_t>> sums(set.bins, std::vector<uint64_t>(nc, 0));
  for (int p = 0; p < pairs; ++p) {
    for (int t = 0; t < set.slots; ++t) {
      const int segment = p * set.slots + t;
      std::vector<Group> even(nc), odd(nc);
      for (int b = 0; b < 2; ++b) {
        for (int r = 0; r < kLanes; ++r) {
          std::vector<Complex64> u(nc), x(nc);
          uint64_t hint = 0;
          for (int k = 0; k < nc; ++k) {
            const int record = segment * nc + k;
            const int raw_exponent = (cube.exp[record] >> (4 * b)) & 15;
            const int exponent = std::min(raw_exponent, 8);
            if (r == 0 && raw_exponent > 8) ++out.clamped_exponents;
            const int8_t mi = int8_t(cube.mant[record * kRecordBytes + 32 * b + 2 * r]);
            const int8_t mq = int8_t(cube.mant[record * kRecordBytes + 32 * b + 2 * r + 1]);
            u[k] = {int64_t(mi) * (1 << exponent), int64_t(mq) * (1 << exponent)};
            hint |= uint64_t(magnitude(u[k].re)) | uint64_t(magnitude(u[k].im));
            const int64_t w = set.window ? std::min<int64_t>(window[k], 32768) : 32768;
            x[k] = {rnd(u[k].re * w, 15), rnd(u[k].im * w, 15)};
          }
          const StreamingFft::Result result = StreamingFft::transform(x, set.log2_chirps, uint32_t(hint));
          for (int sub = 0; sub < nc; ++sub) {
            const int d = int(StreamingFft::reverse(unsigned(sub), unsigned(set.log2_chirps)));
            const int64_t zi = doppler_scale(result.raw[sub].re, result.raw_exponent[sub], set.doppler_shift);
            const int64_t zq = doppler_scale(result.raw[sub].im, result.raw_exponent[sub], set.doppler_shift);
            for (int64_t value : {zi, zq})
              if (value == 32767 || value == -32768) ++out.saturated_samples;
            Group& group = b == 0 ? even[d] : odd[d];
            group.i[r] = int32_t(zi);
            group.q[r] = int32_t(zq);
            sums[2 * p + b][d] += uint64_t(zi * zi + zq * zq);
          }
        }
      }
      for (int d = 0; d < nc; ++d) out.records[{p, t, d}] = BfpCodec::encode(even[d], odd[d]);
    }
  }
  for (int row = set.bins - 1; row >= 0; --row) {
    for (int d = 0; d < nc; ++d) {
      const uint64_t word = sums[row][d] >> set.nci_shift;
      if (word >= (1u << 24) - 1) ++out.saturated_cells;
      out.map.push_back(uint32_t(std::min<uint64_t>(word, (1u << 24) - 1)));
    }
  }
  return out;
}

// HARNESS

struct Cell {
  uint32_t power;
  int row;
  int dbin;
  int flags;  // row_first, row_last, map_last
};

struct Request {
  uint64_t ready_cycle;
  bool exponent_plane;
  uint64_t address;
  int beats;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), top_(std::make_unique<Vctg_dfft_tb>()) {
    // Give rst_n a falling edge so the asynchronous reset acts before the first clock
    top_->clk = 0;
    top_->start = 0;
    top_->be_abort = 0;
    top_->table_req = 0;
    top_->table_write = 0;
    top_->req_ready = 0;
    top_->beat_valid = 0;
    top_->beat_last = 0;
    top_->beat_error = 0;
    top_->wb_ready = 0;
    top_->cell_ready = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  // Inputs settle with the clock low, so the checkers sample what the flops take.
  void tick() {
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  bool chance(double rate) { return std::uniform_real_distribution<double>(0, 1)(rng_) < rate; }
  uint32_t random() { return uint32_t(rng_()); }

  // Table 2 through the port, checked by reading some entries back
  void load_window(const std::vector<uint16_t>& window) {
    for (int k = 0; k < 256; ++k) {
      top_->table_req = 1;
      top_->table_write = 1;
      top_->table_index = uint8_t(k);
      top_->table_wdata = window[k];
      tick();
    }
    top_->table_req = 0;
    top_->table_write = 0;
    tick();
    for (int k : {0, 1, 77, 128, 200, 255}) {
      top_->table_req = 1;
      top_->table_index = uint8_t(k);
      tick();
      top_->table_req = 0;
      for (int wait = 1; wait <= kTableReadCycles; ++wait) {
        const bool seen = top_->table_rvalid;
        if (seen != (wait == kTableReadCycles)) fail("table read of entry %d: rvalid in cycle %d is %d", k, wait, int(seen));
        if (seen && top_->table_rdata != window[k])
          fail("table entry %d reads 0x%04x, wrote 0x%04x", k, unsigned(top_->table_rdata), unsigned(window[k]));
        tick();
      }
    }
  }

  struct Outcome {
    bool done = false;
    uint64_t cycles = 0;
    uint64_t ring_waits = 0;   // feed waiting for the ring after the first segment
    uint64_t other_waits = 0;  // feed waiting for a staging slot or an integration buffer
    std::map<std::tuple<int, int, int>, ctg::model::Record> records;
    std::vector<Cell> cells;
  };

  // Runs one DOPPLER phase. abort_after > 0 raises the abort that many cycles after the start.
  Outcome run(Cube& cube, const Traffic& traffic, uint64_t abort_after, uint64_t limit) {
    const Settings& set = cube.settings;
    top_->cfg_num_slots = uint8_t(set.slots);
    top_->cfg_log2_chirps = uint8_t(set.log2_chirps);
    top_->cfg_bin_count = uint16_t(set.bins);
    top_->cfg_window_en = set.window;
    top_->cfg_doppler_shift = uint8_t(set.doppler_shift);
    top_->cfg_nci_shift = uint8_t(set.nci_shift);
    top_->frame_buffer = set.buffer;
    if (!top_->idle) fail("unit not idle before the start");

    // Beats to turn into error beats, counted over the phase
    const int total_beats = cube.records() * 2 + cube.records() / 16;
    std::set<int> error_ordinals;
    while (int(error_ordinals.size()) < traffic.error_beats)
      error_ordinals.insert(int(random() % uint32_t(std::max(total_beats, 1))));

    std::deque<Request> requests;
    int beat_ordinal = 0;
    int beat_in_request = 0;
    int dones = 0;
    bool aborting = false;
    uint64_t abort_cycle = 0;
    bool request_held = false;  // presented and not taken in the cycle before
    bool record_held = false;
    bool cell_held = false;
    bool feed_started = false;
    const int nc = cube.chirps();

    Outcome outcome;
    top_->start = 1;
    tick();
    top_->start = 0;
    const uint64_t start_cycle = cycle_;
    while (cycle_ - start_cycle < limit) {
      const uint64_t now = cycle_ - start_cycle;
      if (abort_after != 0 && now == abort_after) {
        aborting = true;
        abort_cycle = now;
        top_->be_abort = 1;
      }
      // The unit acts on its registered copy of the abort, so the outputs seen in the abort's own
      // cycle and in the next one were formed before it stopped.
      if (aborting && now > abort_cycle + 1) {
        if (top_->req_valid && !request_held) fail("read request presented %" PRIu64 " cycles into the abort", now - abort_cycle);
        if (top_->wb_valid && !record_held) fail("record presented %" PRIu64 " cycles into the abort", now - abort_cycle);
        if (top_->cell_valid && !cell_held) fail("cell presented %" PRIu64 " cycles into the abort", now - abort_cycle);
        if (top_->done) fail("done during the abort");
      }
      if (aborting && top_->idle && requests.empty()) break;

      // Requests
      top_->req_ready = chance(traffic.request_ready);
      if (top_->req_valid && top_->req_ready) {
        const uint64_t index = (uint64_t(top_->req_pair) * set.slots + top_->req_slot) * nc + top_->req_loop;
        Request request;
        request.ready_cycle = cycle_ + kMemoryLatency;
        request.exponent_plane = top_->req_exponent_plane;
        request.beats = top_->req_beats;
        if (top_->req_buffer != set.buffer) fail("request names buffer %d", int(top_->req_buffer));
        if (request.exponent_plane) {
          request.address = index;
          if (index % kBeatBytes != 0) fail("exponent read at byte %" PRIu64 " is not beat aligned", index);
        } else {
          request.address = index * kRecordBytes + uint64_t(top_->req_half) * kBeatBytes;
        }
        if (request.beats < 1 || request.beats > 512) fail("request of %d beats", request.beats);
        requests.push_back(request);
      }

      // Read beats, in request order, at most one per cycle
      top_->beat_valid = 0;
      top_->beat_last = 0;
      top_->beat_error = 0;
      if (!requests.empty() && requests.front().ready_cycle <= cycle_ && chance(traffic.beat_rate)) {
        Request& request = requests.front();
        const uint64_t address = request.address + uint64_t(beat_in_request) * kBeatBytes;
        const bool shared_exponent = request.exponent_plane && set.log2_chirps == 4;
        const bool error = error_ordinals.count(beat_ordinal) != 0 && !shared_exponent;
        for (int word = 0; word < 8; ++word) {
          uint32_t value = 0;
          for (int byte = 0; byte < 4; ++byte) {
            const uint64_t at = address + uint64_t(word * 4 + byte);
            uint8_t data = 0;
            if (request.exponent_plane) {
              if (at < cube.exp.size()) {
                data = cube.exp[at];
                if (error) cube.exp[at] = 0;
              }
            } else if (at < cube.mant.size()) {
              data = cube.mant[at];
              if (error) cube.mant[at] = 0;
            } else {
              fail("mantissa read past the plane at byte %" PRIu64, at);
            }
            value |= uint32_t(error ? 0 : data) << (8 * byte);
          }
          top_->beat_data[word] = value;
        }
        top_->beat_valid = 1;
        top_->beat_error = error;
        ++beat_ordinal;
        if (++beat_in_request == request.beats) {
          top_->beat_last = 1;
          beat_in_request = 0;
          requests.pop_front();
        }
      }

      // Write-back records
      top_->wb_ready = chance(traffic.wb_ready);
      if (top_->wb_valid && top_->wb_ready) {
        const std::tuple<int, int, int> key{int(top_->wb_pair), int(top_->wb_slot), int(top_->wb_loop)};
        if (top_->wb_buffer != set.buffer) fail("record names buffer %d", int(top_->wb_buffer));
        ctg::model::Record record;
        record.exponents = uint8_t(top_->wb_exponents);
        for (int byte = 0; byte < kRecordBytes; ++byte)
          record.bytes[byte] = uint8_t(top_->wb_data[byte / 4] >> (8 * (byte % 4)));
        if (!outcome.records.emplace(key, record).second)
          fail("record (%d, %d, %d) written twice", std::get<0>(key), std::get<1>(key), std::get<2>(key));
      }

      // Map cells
      top_->cell_ready = chance(traffic.cell_ready);
      if (top_->cell_valid && top_->cell_ready) {
        Cell cell;
        cell.power = top_->cell_power;
        cell.row = top_->cell_row;
        cell.dbin = top_->cell_dbin;
        cell.flags = (top_->cell_row_first ? 4 : 0) | (top_->cell_row_last ? 2 : 0) | (top_->cell_map_last ? 1 : 0);
        outcome.cells.push_back(cell);
      }

      if (feed_started) outcome.ring_waits += top_->feed_wait_ring;
      feed_started = feed_started || top_->feed_issue;
      outcome.other_waits += top_->feed_wait_other;
      if (top_->done) {
        ++dones;
        if (!outcome.done) outcome.cycles = now;
        outcome.done = true;
        if (outcome.records.size() != size_t(cube.records()) ||
            outcome.cells.size() != size_t(set.bins * nc))
          fail("done with %zu records and %zu cells", outcome.records.size(), outcome.cells.size());
      }
      if (outcome.done && top_->idle) {
        if (now > outcome.cycles + 2) fail("idle %" PRIu64 " cycles after done", now - outcome.cycles);
        break;
      }
      request_held = top_->req_valid && !top_->req_ready;
      record_held = top_->wb_valid && !top_->wb_ready;
      cell_held = top_->cell_valid && !top_->cell_ready;
      tick();
    }
    top_->be_abort = 0;
    top_->req_ready = 0;
    top_->beat_valid = 0;
    top_->wb_ready = 0;
    top_->cell_ready = 0;
    if (aborting) {
      if (!top_->idle || !requests.empty()) fail("not idle %" PRIu64 " cycles after the abort", limit - abort_after);
      if (dones != 0 && !outcome.done) fail("done during the abort");
    } else {
      if (!outcome.done) fail("no done within %" PRIu64 " cycles", limit);
      if (dones > 1) fail("%d done pulses", dones);
    }
    for (int i = 0; i < 20; ++i) tick();
    return outcome;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<Vctg_dfft_tb> top_;
  uint64_t cycle_ = 0;
};

// Random cube: most groups use small exponents, some are loud, a few read exponents above 8
Cube make_cube(const Settings& settings, std::mt19937_64& rng, int quiet_percent) {
  Cube cube;
  cube.settings = settings;
  cube.mant.resize(size_t(cube.records()) * kRecordBytes);
  cube.exp.resize(size_t(cube.records()));
  for (int record = 0; record < cube.records(); ++record) {
    uint8_t exponents = 0;
    for (int b = 0; b < 2; ++b) {
      const uint32_t draw = uint32_t(rng() % 100);
      int exponent = int(rng() % 9);
      if (draw < 3) exponent = 9 + int(rng() % 7);
      exponents |= uint8_t(exponent << (4 * b));
      const bool quiet = int(rng() % 100) < quiet_percent;
      for (int byte = 0; byte < 32; ++byte) {
        int value = int(int8_t(uint8_t(rng())));
        if (quiet) value = value / 16;
        cube.mant[size_t(record) * kRecordBytes + 32 * b + byte] = uint8_t(value);
      }
    }
    cube.exp[record] = exponents;
  }
  return cube;
}

std::vector<uint16_t> make_window(bool hann, std::mt19937_64& rng) {
  std::vector<uint16_t> window(256);
  for (int k = 0; k < 256; ++k) window[k] = uint16_t(hann ? 20000 + rng() % 12768 : rng() % 40000);
  window[3] = 65535;
  window[5] = 32768;
  return window;
}

void compare(const Expected& expected, const Bench::Outcome& outcome, const Settings& set) {
  const int nc = 1 << set.log2_chirps;
  for (const auto& [key, want] : expected.records) {
    auto found = outcome.records.find(key);
    if (found == outcome.records.end()) {
      fail("record (%d, %d, %d) missing", std::get<0>(key), std::get<1>(key), std::get<2>(key));
      continue;
    }
    const ctg::model::Record& got = found->second;
    if (got.exponents != want.exponents || got.bytes != want.bytes) {
      int byte = 0;
      while (byte < kRecordBytes && got.bytes[byte] == want.bytes[byte]) ++byte;
      fail("record (%d, %d, %d) differs: exponents 0x%02x, expected 0x%02x, first byte %d", std::get<0>(key),
           std::get<1>(key), std::get<2>(key), unsigned(got.exponents), unsigned(want.exponents), byte);
    }
  }
  if (outcome.records.size() != expected.records.size())
    fail("%zu records, expected %zu", outcome.records.size(), expected.records.size());
  if (outcome.cells.size() != expected.map.size())
    fail("%zu cells, expected %zu", outcome.cells.size(), expected.map.size());
  for (size_t n = 0; n < std::min(outcome.cells.size(), expected.map.size()); ++n) {
    const Cell& cell = outcome.cells[n];
    const int row = set.bins - 1 - int(n) / nc;
    const int d = int(n) % nc;
    const int flags = (d == 0 ? 4 : 0) | (d == nc - 1 ? 2 : 0) | (row == 0 && d == nc - 1 ? 1 : 0);
    if (cell.row != row || cell.dbin != d || cell.power != expected.map[n] || cell.flags != flags) {
      fail("cell %zu: row %d bin %d power %u flags %d, expected row %d bin %d power %u flags %d", n, cell.row,
           cell.dbin, cell.power, cell.flags, row, d, expected.map[n], flags);
    }
  }
}

bool arg_value(int argc, char** argv, const char* name, std::string& value) {
  const std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]).rfind(prefix, 0) == 0) {
      value = argv[i] + prefix.size();
      return true;
    }
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "small";
  std::string text;
  uint64_t seed = 1;
  arg_value(argc, argv, "test", test);
  if (arg_value(argc, argv, "seed", text)) seed = std::stoull(text);

  std::mt19937_64 rng(seed * 7919 + 17);
  Bench bench(seed);
  std::vector<uint16_t> window = make_window(false, rng);
  bench.load_window(window);

  struct Step {
    Settings settings;
    Traffic traffic;
    uint64_t abort_after;
    bool budget;
  };
  std::vector<Step> steps;
  Traffic random_traffic{0.7, 0.9, 0.6, 0.5, 0};
  Traffic open_traffic{};

  auto sizes = [](int slots, int log2_chirps, int bins) {
    Settings s;
    s.slots = slots;
    s.log2_chirps = log2_chirps;
    s.bins = bins;
    return s;
  };

  if (test == "small") {
    // R = 8, S = 12, Nc = 16, window off then on, shifts 0 and LOG2_CHIRPS + 1
    Settings s = sizes(12, 4, 8);
    steps.push_back({s, random_traffic, 0, false});
    s.window = true;
    s.doppler_shift = 5;
    s.nci_shift = 4;
    s.buffer = true;
    steps.push_back({s, random_traffic, 0, false});
  } else if (test == "wide") {
    Settings s = sizes(1, 8, 4);
    steps.push_back({s, random_traffic, 0, false});
    s.window = true;
    s.doppler_shift = 9;
    s.nci_shift = 12;
    steps.push_back({s, random_traffic, 0, false});
  } else if (test == "middle") {
    Settings s = sizes(3, 6, 6);
    s.window = true;
    s.doppler_shift = 2;
    s.nci_shift = 7;
    steps.push_back({s, random_traffic, 0, false});
    s = sizes(5, 5, 4);
    s.doppler_shift = 6;
    steps.push_back({s, random_traffic, 0, false});
    s = sizes(2, 7, 2);
    s.window = true;
    s.nci_shift = 20;
    steps.push_back({s, random_traffic, 0, false});
    // An odd slot count at Nc = 16 moves the shared exponent beat across bin pairs
    s = sizes(5, 4, 6);
    s.doppler_shift = 3;
    steps.push_back({s, random_traffic, 0, false});
  } else if (test == "saturate") {
    // Shift 0 with loud input saturates z and the map words
    Settings s = sizes(4, 5, 4);
    steps.push_back({s, open_traffic, 0, false});
    s = sizes(12, 4, 4);
    s.nci_shift = 1;
    steps.push_back({s, random_traffic, 0, false});
  } else if (test == "errors") {
    Traffic errors = random_traffic;
    errors.error_beats = 12;
    Settings s = sizes(3, 6, 4);
    steps.push_back({s, errors, 0, false});
    s = sizes(12, 4, 4);
    steps.push_back({s, errors, 0, false});
  } else if (test == "abort") {
    Settings s = sizes(6, 6, 8);
    steps.push_back({s, random_traffic, 3000, false});
    s.window = true;
    steps.push_back({s, random_traffic, 0, false});
    s = sizes(1, 8, 4);
    steps.push_back({s, random_traffic, 800, false});
    steps.push_back({s, random_traffic, 0, false});
    s = sizes(12, 4, 8);
    steps.push_back({s, random_traffic, 40, false});
    steps.push_back({s, random_traffic, 12000, false});
    steps.push_back({s, random_traffic, 0, false});
  } else if (test == "stall") {
    // Slow map and write-back consumers hold the feed on integration buffers and staging slots
    Traffic slow_cells{1.0, 1.0, 1.0, 0.02, 0};
    Traffic slow_records{1.0, 1.0, 0.02, 1.0, 0};
    steps.push_back({sizes(1, 4, 16), slow_cells, 0, false});
    steps.push_back({sizes(4, 8, 2), slow_records, 0, false});
    steps.push_back({sizes(12, 4, 10), slow_records, 0, false});
  } else if (test == "budget") {
    steps.push_back({sizes(1, 8, 64), open_traffic, 0, true});
    steps.push_back({sizes(12, 4, 64), open_traffic, 0, true});
    steps.push_back({sizes(1, 4, 64), open_traffic, 0, true});
    steps.push_back({sizes(12, 8, 4), open_traffic, 0, true});
  } else if (test == "budget_default") {
    steps.push_back({sizes(12, 6, 512), open_traffic, 0, true});
  } else {
    std::printf("unknown test %s\n", test.c_str());
    return 1;
  }

  int phase = 0;
  for (Step& step : steps) {
    if (step.settings.window) {
      window = make_window(phase % 2 == 0, rng);
      bench.load_window(window);
    }
    const int quiet = test == "saturate" ? 0 : 40;
    Cube cube = make_cube(step.settings, rng, quiet);
    const Settings& s = step.settings;
    const uint64_t ideal = uint64_t(s.bins) * s.slots * 16 * (1u << s.log2_chirps) / 2;
    const uint64_t limit = step.abort_after != 0 ? step.abort_after + 20000 : ideal * 4 + 40000;
    const int before = failures;
    // Error beats zero the cube as the unit sees it, so the reference runs afterwards.
    const Bench::Outcome outcome = bench.run(cube, step.traffic, step.abort_after, limit);
    Expected expected;
    if (step.abort_after == 0) {
      expected = reference(cube, window);
      compare(expected, outcome, s);
    }
    std::printf("phase %d: S=%d Nc=%d R=%d window=%d shift=%d nci=%d abort=%" PRIu64 ": %s",
                phase, s.slots, 1 << s.log2_chirps, s.bins, int(s.window), s.doppler_shift, s.nci_shift,
                step.abort_after, failures == before ? "ok" : "FAILED");
    if (step.abort_after == 0) {
      const double bound = 1.05 * double(ideal) + double(kFillAllowance);
      std::printf(", %" PRIu64 " cycles, FFT minimum %" PRIu64 ", ratio %.4f, bound %.0f", outcome.cycles, ideal,
                  double(outcome.cycles) / double(ideal), bound);
      std::printf(", feed waits %" PRIu64 " for the ring, %" PRIu64 " for staging or integration", outcome.ring_waits,
                  outcome.other_waits);
      if (step.budget && double(outcome.cycles) > bound) fail("DOPPLER took %" PRIu64 " cycles, bound %.0f", outcome.cycles, bound);
      if (step.budget && outcome.ring_waits != 0) fail("the fetch starved the FFT for %" PRIu64 " cycles", outcome.ring_waits);
    }
    if (step.abort_after == 0) {
      std::printf(", saturated z %d, saturated cells %d, exponents above 8 %d", expected.saturated_samples,
                  expected.saturated_cells, expected.clamped_exponents);
    }
    std::printf("\n");
    ++phase;
  }

  std::printf("%s: %d failures\n", test.c_str(), failures);
  return failures == 0 ? 0 : 1;
}
