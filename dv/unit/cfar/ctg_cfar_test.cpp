// ctg_cfar and the detection-list writer against the back-end model.
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vctg_cfar_tb.h"
#include "backend.h"

namespace {

using ctg::model::Backend;
using ctg::model::BackendConfig;
using ctg::model::BackendResult;
using ctg::model::FrameFacts;

constexpr uint32_t kPowerMax = (1u << 24) - 1;
constexpr int kBeatBytes = 32;
constexpr uint64_t kFrameTimeout = 4000000;

// Map contents of one frame
enum class Scene {
  kNoise,    // exponential noise with a few spread targets
  kPoints,   // isolated single cells on a zero floor, one detection each
  kEdges,    // wrap, saturation, range edges and plateaus on noise
};

struct Case {
  std::string name;
  unsigned rows = 32;
  unsigned log2_chirps = 5;
  unsigned first_bin = 0;
  unsigned range_mode = ctg::model::kCfarCa;
  unsigned doppler_mode = ctg::model::kCfarCa;
  unsigned range_guard = 2;
  unsigned range_train = 8;
  unsigned doppler_guard = 2;
  unsigned doppler_train = 4;
  std::vector<unsigned> os_ranks = {1};  // one frame per rank
  uint16_t range_scale = 0x0800;
  uint16_t doppler_scale = 0x0800;
  unsigned list_depth = 1024;
  bool uniform_weights = true;
  Scene scene = Scene::kNoise;
  unsigned points = 0;  // kPoints: number of detections
  double gap_rate = 0.3;  // chance of a valid gap before a cell
  double ready_rate = 0.7;  // write sink readiness
  int frames = 1;
  bool abort_first = false;  // abort a frame before the checked frames
  bool abort_in_flush = false;  // that abort after the last cell, else with cells still coming
  bool abort_list = false;  // abort the writer of that frame instead, mid-records
  bool record_error = false;  // one record burst answered with SLVERR
  bool throughput = false;
  bool expect_wrap_pair = false;  // kEdges: the saturated pair must pass in at least one frame
  bool aoa = true;  // AOA_CTRL.ENABLE, angle fields from the stand-in for ctg_aoa
};

struct Burst {
  uint64_t addr;
  unsigned beats;
  unsigned sent;
  bool header;
  unsigned index;  // record bursts in address order
};

struct Response {
  uint64_t due;
  bool error;
  bool header;
};

class Bench {
 public:
  Bench(VerilatedContext& context, const Case& spec, uint32_t seed)
      : top_(new Vctg_cfar_tb{&context}), spec_(spec), rng_(seed) {}
  ~Bench() { top_->final(); }

  int run();

 private:
  void tick();
  void reset();
  void idle_inputs();
  void fail(const char* format, ...);
  void load_weights(BackendConfig& config);
  std::vector<uint32_t> make_map(const BackendConfig& config);
  void set_config(const BackendConfig& config, const FrameFacts& facts);
  bool run_map(const BackendConfig& config, const std::vector<uint32_t>& map, bool abort_midway);
  void abort_now();
  void check_list_port(const BackendResult& result);
  void run_writer(const BackendConfig& config, const BackendResult& result, const FrameFacts& facts,
                  bool abort_midway = false);
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint32_t below(uint32_t n) { return std::uniform_int_distribution<uint32_t>(0, n - 1)(rng_); }

  std::unique_ptr<Vctg_cfar_tb> top_;
  Case spec_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::array<uint16_t, 32> weights_{};
  unsigned wrap_pair_row_ = 0;  // kEdges: row of the two saturated cells at bins Nc - 1 and 0
  int wrap_pair_found_ = 0;     // frames where that pair gave its detection at bin 0
  int edge_rows_found_ = 0;     // frames with detections on both the first and the last row
};

void Bench::fail(const char* format, ...) {
  if (errors_ < 20) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, text);
  }
  ++errors_;
}

void Bench::tick() {
  top_->contextp()->timeInc(1);
  top_->clk = 1;
  top_->eval();
  top_->contextp()->timeInc(1);
  top_->clk = 0;
  top_->eval();
  ++cycle_;
  if (cycle_ > 50000000) {
    std::printf("ERROR: cycle limit\n");
    std::exit(1);
  }
}

void Bench::idle_inputs() {
  top_->seq_cfar_start = 0;
  top_->seq_out_start = 0;
  top_->seq_be_abort = 0;
  top_->table_req = 0;
  top_->cell_valid = 0;
  top_->probe_rd_valid = 0;
  top_->aw_ready = 0;
  top_->w_ready = 0;
  top_->write_idle = 0xF;
  top_->angle_valid = 0;
}

// Angle fields that the stand-in for ctg_aoa returns for list position n
std::array<uint8_t, 20> angle_bytes(uint32_t frame, unsigned n) {
  std::array<uint8_t, 20> bytes{};
  uint64_t state = (uint64_t(frame) << 20) ^ n ^ 0xA0A0A0A05A5A5A5Aull;
  for (auto& byte : bytes) {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    byte = uint8_t(state >> 56);
  }
  return bytes;
}

void Bench::reset() {
  idle_inputs();
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  for (int n = 0; n < 4; ++n) tick();
  top_->rst_n = 1;
  top_->eval();
  for (int n = 0; n < 4; ++n) tick();
}

// Table 3 through its port, then read back
void Bench::load_weights(BackendConfig& config) {
  const unsigned train = std::max(1u, config.range_train);
  for (unsigned n = 0; n < 32; ++n) {
    uint16_t weight = uint16_t(std::lround(65536.0 / (2.0 * train)));
    if (!spec_.uniform_weights) weight = uint16_t(below(65536));
    if (n == 31 && !spec_.uniform_weights) weight = 0xFFFF;
    weights_[n] = weight;
    config.cfar_weight[n] = weight;
    top_->table_req = 1;
    top_->table_write = 1;
    top_->table_index = n;
    top_->table_wdata = weight;
    top_->eval();
    tick();
  }
  top_->table_req = 0;
  for (unsigned n = 0; n < 32; ++n) {
    top_->table_req = 1;
    top_->table_write = 0;
    top_->table_index = n;
    top_->eval();
    tick();
    top_->table_req = 0;
    top_->eval();
    bool seen = false;
    for (int wait = 0; wait < 6 && !seen; ++wait) {
      if (top_->table_rvalid) {
        seen = true;
        if (top_->table_rdata != weights_[n]) fail("table 3 entry %u reads %04x, wrote %04x", n, top_->table_rdata, weights_[n]);
      }
      tick();
    }
    if (!seen) fail("table 3 read of entry %u not answered", n);
  }
}

std::vector<uint32_t> Bench::make_map(const BackendConfig& config) {
  const unsigned rows = config.bin_count;
  const unsigned bins = config.chirps();
  std::vector<uint32_t> map(size_t(rows) * bins, 0);
  auto put = [&](unsigned row, unsigned bin, uint64_t value) {
    map[size_t(row) * bins + (bin % bins)] = uint32_t(std::min<uint64_t>(value, kPowerMax));
  };

  if (spec_.scene == Scene::kPoints) {
    // Isolated cells on even rows and bins, so each is its own local maximum
    std::vector<std::pair<unsigned, unsigned>> grid;
    for (unsigned r = 0; r < rows; r += 2)
      for (unsigned b = 0; b < bins; b += 2) grid.push_back({r, b});
    std::shuffle(grid.begin(), grid.end(), rng_);
    for (unsigned n = 0; n < spec_.points && n < grid.size(); ++n) put(grid[n].first, grid[n].second, 1 + below(kPowerMax));
    return map;
  }

  const double level = 2000.0 + below(20000);
  for (auto& cell : map) cell = uint32_t(std::min<double>(-level * std::log(1.0 - uniform() * 0.999999), kPowerMax));

  // Targets spread over a few cells
  const unsigned targets = 3 + below(std::max(4u, rows * bins / 64));
  for (unsigned n = 0; n < targets; ++n) {
    const unsigned r = below(rows), b = below(bins);
    const uint64_t peak = uint64_t(level * (20.0 + 2000.0 * uniform()));
    put(r, b, peak);
    if (r + 1 < rows) put(r + 1, b, peak / 3);
    if (r > 0) put(r - 1, b, peak / 4);
    put(r, b + 1, peak / 5);
    put(r, b + bins - 1, peak / 2);
  }

  if (spec_.scene == Scene::kEdges) {
    const unsigned last = bins - 1;
    // Target straddling the Doppler wrap
    const unsigned rw = 1 + below(rows - 2);
    put(rw, last, uint64_t(level * 900));
    put(rw, 0, uint64_t(level * 700));
    put(rw, 1, uint64_t(level * 200));
    // Two equal saturated cells at bins Nc - 1 and 0, one detection at 0
    const unsigned rs = (rw + rows / 2) % rows;
    put(rs, last, kPowerMax);
    put(rs, 0, kPowerMax);
    wrap_pair_row_ = rs;
    // Range edges
    put(0, below(bins), uint64_t(level * 800));
    put(rows - 1, below(bins), uint64_t(level * 800));
    put(0, 0, uint64_t(level * 600));
    put(rows - 1, last, uint64_t(level * 600));
    // Plateau of equal cells, and a saturated plateau across the wrap
    const unsigned rp = below(rows - 1), bp = below(bins);
    for (unsigned dr = 0; dr < 2; ++dr)
      for (unsigned db = 0; db < 3; ++db) put(rp + dr, bp + db, uint64_t(level * 500));
    const unsigned rq = below(rows);
    for (unsigned db = 0; db < 4; ++db) put(rq, last - 1 + db, kPowerMax);
  }
  return map;
}

void Bench::set_config(const BackendConfig& config, const FrameFacts& facts) {
  top_->cfg_num_slots = config.num_slots;
  top_->cfg_log2_chirps = config.log2_chirps;
  top_->cfg_first_bin = config.first_bin;
  top_->cfg_bin_count = config.bin_count;
  top_->cfg_range_mode = config.range_mode;
  top_->cfg_doppler_mode = config.doppler_mode;
  top_->cfg_range_guard = config.range_guard;
  top_->cfg_range_train = config.range_train;
  top_->cfg_doppler_guard = config.doppler_guard;
  top_->cfg_doppler_train = config.doppler_train;
  top_->cfg_os_rank = config.os_rank;
  top_->cfg_range_scale = config.range_scale;
  top_->cfg_doppler_scale = config.doppler_scale;
  top_->cfg_list_depth = config.list_depth;
  top_->cfg_list_base = config.list_base[0];
  top_->cfg_aoa_enable = spec_.aoa;
  top_->frame_number = facts.frame;
  top_->frame_timestamp = facts.timestamp;
  top_->frame_generation = facts.generation;
  top_->frame_bad = facts.bad;
  top_->frame_chirp_overrun = facts.chirp_overrun;
  top_->frame_frame_overrun = facts.frame_overrun;
}

// Abort with the unit busy, then check that it goes idle
void Bench::abort_now() {
  top_->cell_valid = 0;
  top_->seq_be_abort = 1;
  for (int n = 0; n < 8; ++n) {
    top_->eval();
    tick();
  }
  top_->seq_be_abort = 0;
  top_->eval();
  tick();
  if (!top_->cfar_seq_idle || top_->cfar_seq_busy) fail("not idle after an abort");
}

// Cells in scan order with random gaps; returns false on a time-out
bool Bench::run_map(const BackendConfig& config, const std::vector<uint32_t>& map, bool abort_midway) {
  const unsigned rows = config.bin_count;
  const unsigned bins = config.chirps();
  const size_t cells = map.size();
  const double gap = spec_.throughput ? 0.0 : spec_.gap_rate;
  const size_t abort_at =
      !abort_midway ? cells + 1 : spec_.abort_in_flush ? cells : cells / 2 + below(unsigned(cells / 4));
  uint64_t abort_wait = spec_.abort_in_flush ? 1 + below(unsigned(bins * 2)) : 0;

  top_->seq_cfar_start = 1;
  top_->eval();
  tick();
  top_->seq_cfar_start = 0;
  top_->eval();
  if (!top_->cfar_seq_busy) fail("busy not raised after the start");

  size_t next = 0;
  uint64_t first_cycle = 0, last_cycle = 0, stalls = 0;
  bool offered = false;
  const uint64_t limit = cycle_ + kFrameTimeout;
  while (cycle_ < limit) {
    if (next == abort_at && abort_wait-- == 0) {
      abort_now();
      for (int n = 0; n < 40; ++n) {
        tick();
        if (top_->cfar_seq_done) fail("done after an abort");
      }
      return true;
    }
    if (next < cells) {
      if (!offered && gap > 0.0 && uniform() < gap) {
        top_->cell_valid = 0;
      } else {
        offered = true;
        const unsigned row = rows - 1 - unsigned(next / bins);
        const unsigned bin = unsigned(next % bins);
        top_->cell_valid = 1;
        top_->cell_power = map[size_t(row) * bins + bin];
        top_->cell_row = row;
        top_->cell_dbin = bin;
        top_->cell_row_first = bin == 0;
        top_->cell_row_last = bin == bins - 1;
        top_->cell_map_last = row == 0 && bin == bins - 1;
      }
    } else {
      top_->cell_valid = 0;
    }
    top_->eval();
    if (top_->cell_valid && top_->cell_ready) {
      if (next == 0) first_cycle = cycle_;
      if (next == cells - 1) last_cycle = cycle_;
      ++next;
      offered = false;
    } else if (top_->cell_valid && next > 0) {
      ++stalls;
    }
    const bool done = top_->cfar_seq_done;
    tick();
    if (done) {
      if (next != cells) fail("done before the last cell (%zu of %zu)", next, cells);
      const uint64_t span = cycle_ - 1 - first_cycle;
      if (spec_.throughput) {
        std::printf("throughput R %u Nc %u: %zu cells in %" PRIu64 " cycles from first to last cell, "
                    "%" PRIu64 " cycles first cell to done, %" PRIu64 " input stalls\n",
                    rows, bins, cells, last_cycle - first_cycle + 1, span, stalls);
        if (stalls != 0 || last_cycle - first_cycle + 1 != cells) fail("input not taken at one cell per cycle");
      }
      top_->eval();
      if (top_->cfar_seq_busy) fail("busy after done");
      return true;
    }
  }
  fail("time-out: %zu of %zu cells taken, no done", next, cells);
  return false;
}

void Bench::check_list_port(const BackendResult& result) {
  const size_t count = result.list.size();
  if (top_->list_count != count) fail("COUNT %u, model %zu", top_->list_count, count);
  if (top_->list_overwrites != result.overwritten)
    fail("overwrite count %u, model %u", top_->list_overwrites, result.overwritten);

  // Every position, in a random order, answered two cycles on
  std::vector<unsigned> order(count);
  for (unsigned n = 0; n < count; ++n) order[n] = n;
  std::shuffle(order.begin(), order.end(), rng_);
  std::deque<long> asked;
  int reported = 0;
  for (size_t step = 0; step < count + 2; ++step) {
    const long ask = step < count ? long(order[step]) : -1;
    top_->probe_rd_valid = ask >= 0;
    top_->probe_rd_index = ask >= 0 ? unsigned(ask) : 0;
    top_->eval();
    tick();
    top_->probe_rd_valid = 0;
    top_->eval();
    asked.push_back(ask);
    if (asked.size() < 2) continue;
    const long n = asked.front();
    asked.pop_front();
    if (n < 0) {
      if (top_->entry_valid) fail("list answer without a read");
      continue;
    }
    const auto& want = result.list[size_t(n)];
    if (!top_->entry_valid) fail("list read of position %ld not answered", n);
    const bool same = top_->entry_row == want.row && top_->entry_dbin == want.doppler_bin &&
                      top_->entry_power == want.power && top_->entry_estimate == want.estimate &&
                      top_->entry_lead_dropped == bool(want.flags & 1) && top_->entry_lag_dropped == bool(want.flags & 2);
    if (!same && reported++ < 5)
      fail("list position %ld: row %u bin %u power %u est %u lag/lead %u%u, model row %u bin %u power %u est %u flags %u",
           n, top_->entry_row, top_->entry_dbin, top_->entry_power, top_->entry_estimate, top_->entry_lag_dropped,
           top_->entry_lead_dropped, want.row, want.doppler_bin, want.power, want.estimate, want.flags);
    else if (!same)
      ++errors_;
  }
  for (int n = 0; n < 3; ++n) tick();
}

// Writer against a write sink that plays ctg_cube's client 2
void Bench::run_writer(const BackendConfig& config, const BackendResult& result, const FrameFacts& facts,
                       bool abort_midway) {
  std::map<uint64_t, std::vector<uint8_t>> memory;
  std::deque<Burst> bursts;  // addressed, data not complete
  std::deque<Response> responses;
  unsigned outstanding = 0, record_bursts = 0, records_answered = 0;
  const unsigned error_burst = spec_.record_error && !result.list.empty() ? below(unsigned((result.list.size() + 7) / 8)) : ~0u;
  bool header_addressed = false, header_answered = false, done_seen = false;
  uint64_t bad_at = ~0ull;
  bool frame_bad = facts.bad;
  uint64_t abort_from = ~0ull, abort_until = ~0ull;
  std::deque<long> angle_asks = {-1, -1};  // stand-in for ctg_aoa, answers two cycles on

  top_->seq_out_start = 1;
  top_->eval();
  tick();
  top_->seq_out_start = 0;

  const uint64_t limit = cycle_ + 200000;
  uint64_t after_done = 0;
  while (cycle_ < limit) {
    // An abort held until the writer is idle, once the first burst is addressed
    if (abort_midway && abort_from == ~0ull && record_bursts > 0) abort_from = cycle_ + below(20);
    top_->seq_be_abort = cycle_ >= abort_from && cycle_ < abort_until;
    if (top_->seq_be_abort && top_->out_seq_idle && abort_until == ~0ull) abort_until = cycle_ + 4;
    if (abort_midway && abort_until != ~0ull && cycle_ > abort_until + 100 && responses.empty()) break;
    // ctg_seq marks the frame bad two cycles after the error response
    if (cycle_ >= bad_at) frame_bad = true;
    top_->frame_bad = frame_bad;
    top_->aw_ready = uniform() < spec_.ready_rate;
    top_->w_ready = uniform() < spec_.ready_rate;
    top_->write_idle = outstanding == 0 ? 0xF : 0xB;
    const long answer = angle_asks.front();
    angle_asks.pop_front();
    top_->angle_valid = answer >= 0;
    const auto fields = angle_bytes(facts.frame, answer >= 0 ? unsigned(answer) : 0);
    for (int word = 0; word < 5; ++word) {
      uint32_t value = 0;
      for (int b = 0; b < 4; ++b) value |= uint32_t(fields[4 * word + b]) << (8 * b);
      top_->angle_fields[word] = answer >= 0 ? value : 0xDEADBEEFu;
    }
    top_->eval();
    angle_asks.push_back(top_->angle_rd_valid ? long(top_->angle_rd_index) : -1);

    if (top_->aw_valid && top_->aw_ready) {
      Burst burst{top_->aw_addr, unsigned(top_->aw_len) + 1, 0, top_->aw_addr == config.list_base[0], record_bursts};
      if (burst.addr % kBeatBytes) fail("burst address %" PRIx64 " not on a beat", burst.addr);
      if ((burst.addr & 0xFFF) + burst.beats * kBeatBytes > 0x1000) fail("burst at %" PRIx64 " crosses 4 KB", burst.addr);
      if (burst.header) {
        if (burst.beats != 1) fail("header burst of %u beats", burst.beats);
        if (records_answered != record_bursts || outstanding != 0) fail("header addressed with record writes outstanding");
        header_addressed = true;
      } else {
        if (header_addressed) fail("record burst after the header");
        ++record_bursts;
      }
      bursts.push_back(burst);
      ++outstanding;
    }
    if (top_->w_valid && top_->w_ready) {
      if (bursts.empty()) {
        fail("write beat without an address");
      } else {
        Burst& burst = bursts.front();
        const uint64_t addr = burst.addr + uint64_t(burst.sent) * kBeatBytes;
        std::vector<uint8_t> bytes(kBeatBytes);
        for (int b = 0; b < kBeatBytes; ++b) bytes[b] = uint8_t(top_->w_data[b / 4] >> (8 * (b % 4)));
        if (memory.count(addr)) fail("address %" PRIx64 " written twice", addr);
        memory[addr] = bytes;
        ++burst.sent;
        if (bool(top_->w_last) != (burst.sent == burst.beats)) fail("last flag wrong at beat %u of %u", burst.sent, burst.beats);
        if (burst.sent == burst.beats) {
          const bool error = !burst.header && burst.index == error_burst;
          responses.push_back({cycle_ + 10 + below(50), error, burst.header});
          bursts.pop_front();
        }
      }
    }
    const bool done = top_->out_seq_done;
    tick();

    if (!responses.empty() && cycle_ >= responses.front().due) {
      const Response response = responses.front();
      responses.pop_front();
      --outstanding;
      if (response.header) header_answered = true;
      else ++records_answered;
      if (response.error) bad_at = cycle_ + 2;
    }
    if (done) {
      if (!header_answered) fail("DETECTIONS before the header response");
      done_seen = true;
    }
    if (done_seen && ++after_done > 4) break;
  }
  top_->seq_be_abort = 0;
  if (abort_midway) {
    top_->eval();
    if (done_seen) fail("DETECTIONS after an abort");
    if (!top_->out_seq_idle) fail("writer not idle after an abort");
    if (!bursts.empty()) fail("%zu addressed bursts left without their beats", bursts.size());
    if (header_addressed) fail("header written after an abort");
    if (abort_until == ~0ull) fail("abort never reached the writer");
    return;
  }
  if (!done_seen) fail("writer never finished");
  if (!top_->out_seq_idle) fail("writer not idle after done");

  // Expected bytes from the model, with BAD as the sink made it
  FrameFacts final_facts = facts;
  final_facts.bad = frame_bad;
  if (spec_.record_error && !result.list.empty() && !frame_bad) fail("error response never reached BAD");
  auto writes = Backend::list_writes(config, 0, result, final_facts);
  // The model's records leave bytes 12 to 31 zero, which holds with AOA_CTRL.ENABLE clear.
  if (spec_.aoa) {
    for (size_t n = 0; n < result.list.size(); ++n) {
      const auto fields = angle_bytes(facts.frame, unsigned(n));
      std::copy(fields.begin(), fields.end(), writes[n].data.begin() + 12);
    }
  }
  if (memory.size() != writes.size()) fail("%zu beats written, model %zu", memory.size(), writes.size());
  int reported = 0;
  for (const auto& write : writes) {
    auto it = memory.find(write.address);
    if (it == memory.end()) {
      if (reported++ < 5) fail("nothing written at %" PRIx64, write.address);
      continue;
    }
    if (it->second != write.data && reported++ < 5) {
      std::string got, want;
      for (int b = 0; b < kBeatBytes; ++b) {
        char text[4];
        std::snprintf(text, sizeof(text), "%02x", it->second[b]);
        got += text;
        std::snprintf(text, sizeof(text), "%02x", write.data[b]);
        want += text;
      }
      fail("beat at %" PRIx64 ":\n  got   %s\n  model %s", write.address, got.c_str(), want.c_str());
    }
  }
  top_->frame_bad = facts.bad;
  top_->angle_valid = 0;
}

int Bench::run() {
  reset();
  BackendConfig config;
  config.bin_count = spec_.rows;
  config.log2_chirps = spec_.log2_chirps;
  config.first_bin = spec_.first_bin;
  config.num_slots = 1 + below(12);
  config.range_mode = spec_.range_mode;
  config.doppler_mode = spec_.doppler_mode;
  config.range_guard = spec_.range_guard;
  config.range_train = spec_.range_train;
  config.doppler_guard = spec_.doppler_guard;
  config.doppler_train = spec_.doppler_train;
  config.range_scale = spec_.range_scale;
  config.doppler_scale = spec_.doppler_scale;
  config.list_depth = spec_.list_depth;
  config.list_base[0] = 0x0020000000ull + uint64_t(below(4096)) * 32;
  load_weights(config);

  FrameFacts facts;
  facts.frame = uint32_t(rng_());
  facts.timestamp = rng_();
  facts.generation = uint8_t(rng_());
  facts.chirp_overrun = below(2);
  facts.frame_overrun = below(2);

  if (spec_.abort_first) {
    config.os_rank = spec_.os_ranks.front();
    set_config(config, facts);
    BackendResult result;
    result.map = make_map(config);
    Backend::detect(config, result);
    run_map(config, result.map, !spec_.abort_list);
    if (spec_.abort_list) {
      check_list_port(result);
      run_writer(config, result, facts, true);
    }
  }

  size_t detections = 0;
  for (int frame = 0; frame < spec_.frames; ++frame) {
    for (unsigned rank : spec_.os_ranks) {
      config.os_rank = rank;
      const std::string refused = config.check();
      if (!refused.empty()) {
        fail("case settings refused by the model: %s", refused.c_str());
        return errors_;
      }
      facts.frame += 1;
      set_config(config, facts);
      BackendResult result;
      result.map = make_map(config);
      Backend::detect(config, result);
      detections += result.found.size();
      if (spec_.scene == Scene::kEdges) {
        // Bin 0 comes first in scan order, so bin Nc - 1 can never be reported beside it
        const auto& at_zero = result.cell(wrap_pair_row_, 0);
        const auto& at_last = result.cell(wrap_pair_row_, config.chirps() - 1);
        if (at_last.detection && at_zero.power == at_last.power) fail("model reports bin Nc - 1 of the saturated pair");
        if (at_zero.detection) ++wrap_pair_found_;
        bool near = false, far = false;
        for (const auto& found : result.found) {
          near |= found.row == 0;
          far |= found.row == config.bin_count - 1;
        }
        if (near && far) ++edge_rows_found_;
      }
      if (!run_map(config, result.map, false)) return errors_;
      check_list_port(result);
      run_writer(config, result, facts);
      std::printf("frame %u: R %u Nc %u modes %u/%u k %u: %zu found, %zu kept, %u overwritten\n", facts.frame,
                  config.bin_count, config.chirps(), config.range_mode, config.doppler_mode, rank,
                  result.found.size(), result.list.size(), result.overwritten);
      if (errors_) return errors_;
    }
  }
  if (spec_.scene == Scene::kPoints && spec_.points > 0 && detections == 0) fail("no detections to check");
  if (spec_.scene == Scene::kPoints && spec_.points == 0 && detections != 0) fail("detections on an empty map");
  if (spec_.scene == Scene::kEdges) {
    std::printf("saturated pair across the wrap detected at bin 0 in %d of %d frames\n", wrap_pair_found_,
                spec_.frames * int(spec_.os_ranks.size()));
    std::printf("detections on both range edges in %d frames\n", edge_rows_found_);
    if (spec_.expect_wrap_pair && wrap_pair_found_ == 0) fail("the saturated pair never gave a detection");
    if (spec_.expect_wrap_pair && edge_rows_found_ == 0) fail("no frame with detections on both range edges");
  }
  return errors_;
}

std::string plus_arg(VerilatedContext& context, const std::string& key, const std::string& fallback) {
  const std::string match = context.commandArgsPlusMatch(key.c_str());
  if (match.empty()) return fallback;
  return match.substr(key.size() + 2);
}

Case make_case(const std::string& name) {
  using namespace ctg::model;
  Case c;
  c.name = name;
  if (name == "ca_ca") {
    c.frames = 2;
  } else if (name == "go_so") {
    c.rows = 40, c.log2_chirps = 4, c.range_mode = kCfarGo, c.doppler_mode = kCfarSo;
    c.range_guard = 1, c.range_train = 5, c.doppler_guard = 1, c.doppler_train = 3;
    c.uniform_weights = false, c.frames = 2;
  } else if (name == "so_go") {
    c.rows = 36, c.log2_chirps = 5, c.range_mode = kCfarSo, c.doppler_mode = kCfarGo;
    c.range_guard = 3, c.range_train = 4, c.doppler_guard = 0, c.doppler_train = 6;
    c.uniform_weights = false, c.frames = 2;
  } else if (name == "os_ranks") {
    c.rows = 24, c.log2_chirps = 6, c.range_mode = kCfarOff, c.doppler_mode = kCfarOs;
    c.doppler_guard = 3, c.doppler_train = 8, c.os_ranks = {1, 5, 12, 16};
  } else if (name == "os_range_go") {
    c.rows = 30, c.log2_chirps = 4, c.range_mode = kCfarGo, c.doppler_mode = kCfarOs;
    c.range_guard = 0, c.range_train = 3, c.doppler_guard = 1, c.doppler_train = 6, c.os_ranks = {3, 9};
    c.uniform_weights = false;
  } else if (name == "limits") {
    // Gr + Tr = 16 at the smallest R, Gd + Td = 16 at Nc = 64
    c.rows = 34, c.log2_chirps = 6, c.range_guard = 4, c.range_train = 12;
    c.doppler_guard = 4, c.doppler_train = 12, c.doppler_mode = kCfarOs, c.os_ranks = {13, 24};
    c.uniform_weights = false;
  } else if (name == "limits_ca") {
    c.rows = 52, c.log2_chirps = 6, c.range_guard = 0, c.range_train = 16;
    c.doppler_guard = 0, c.doppler_train = 16;
  } else if (name == "small_doppler") {
    // Gd + Td small at Nc = 16, and the widest arm Nc = 16 allows
    c.rows = 20, c.log2_chirps = 4, c.range_guard = 1, c.range_train = 2;
    c.doppler_guard = 0, c.doppler_train = 1, c.frames = 1;
  } else if (name == "widest_nc16") {
    c.rows = 20, c.log2_chirps = 4, c.range_guard = 0, c.range_train = 1;
    c.doppler_guard = 2, c.doppler_train = 5, c.doppler_mode = kCfarOs, c.os_ranks = {1, 10};
  } else if (name == "min_rows") {
    // R at its smallest with the range arm on, Gr + Tr = 1
    c.rows = 4, c.log2_chirps = 4, c.range_guard = 0, c.range_train = 1, c.doppler_guard = 1, c.doppler_train = 2;
    c.frames = 3, c.scene = Scene::kEdges;
  } else if (name == "min_rows_off") {
    c.rows = 2, c.log2_chirps = 4, c.range_mode = kCfarOff, c.doppler_guard = 1, c.doppler_train = 2, c.frames = 3;
  } else if (name == "edges") {
    c.rows = 32, c.log2_chirps = 5, c.range_mode = kCfarCa, c.doppler_mode = kCfarCa, c.scene = Scene::kEdges;
    c.range_scale = 0x0100, c.doppler_scale = 0x0100, c.frames = 3, c.first_bin = 100, c.expect_wrap_pair = true;
  } else if (name == "edges_off") {
    c.rows = 16, c.log2_chirps = 4, c.range_mode = kCfarOff, c.doppler_mode = kCfarOff, c.scene = Scene::kEdges;
    c.list_depth = 100, c.frames = 2, c.expect_wrap_pair = true;
  } else if (name == "range_only") {
    c.rows = 48, c.log2_chirps = 4, c.doppler_mode = kCfarOff, c.range_guard = 2, c.range_train = 6;
    c.uniform_weights = false, c.scene = Scene::kEdges;
  } else if (name == "list_one") {
    c.rows = 16, c.log2_chirps = 4, c.range_guard = 1, c.range_train = 3, c.scene = Scene::kPoints, c.points = 5, c.list_depth = 1;
    c.range_scale = 0, c.doppler_scale = 0;
  } else if (name == "list_exact") {
    c.rows = 16, c.log2_chirps = 4, c.range_guard = 1, c.range_train = 3, c.scene = Scene::kPoints, c.points = 20, c.list_depth = 20;
    c.range_scale = 0, c.doppler_scale = 0;
  } else if (name == "list_over") {
    c.rows = 16, c.log2_chirps = 4, c.range_guard = 1, c.range_train = 3, c.scene = Scene::kPoints, c.points = 21, c.list_depth = 20;
    c.range_scale = 0, c.doppler_scale = 0;
  } else if (name == "list_no_angles") {
    c.rows = 16, c.log2_chirps = 4, c.range_guard = 1, c.range_train = 3, c.scene = Scene::kPoints, c.points = 30;
    c.range_scale = 0, c.doppler_scale = 0, c.aoa = false;
  } else if (name == "list_empty") {
    c.rows = 16, c.log2_chirps = 4, c.range_guard = 1, c.range_train = 3, c.scene = Scene::kPoints, c.points = 0;
    c.frames = 2;
  } else if (name == "list_full") {
    c.rows = 96, c.log2_chirps = 6, c.scene = Scene::kPoints, c.points = 1500, c.list_depth = 1024;
    c.range_scale = 0, c.doppler_scale = 0, c.gap_rate = 0.05, c.ready_rate = 0.9;
  } else if (name == "abort") {
    c.rows = 24, c.log2_chirps = 5, c.abort_first = true;
  } else if (name == "abort_flush") {
    c.rows = 24, c.log2_chirps = 4, c.abort_first = true, c.abort_in_flush = true;
  } else if (name == "abort_list") {
    c.rows = 32, c.log2_chirps = 5, c.abort_first = true, c.abort_list = true, c.scene = Scene::kPoints;
    c.points = 60, c.range_guard = 1, c.range_train = 3, c.range_scale = 0, c.doppler_scale = 0;
  } else if (name == "bad_header") {
    c.rows = 16, c.log2_chirps = 4, c.range_guard = 1, c.range_train = 3, c.scene = Scene::kPoints, c.points = 40, c.list_depth = 64;
    c.range_scale = 0, c.doppler_scale = 0, c.record_error = true;
  } else if (name == "throughput") {
    c.rows = 64, c.log2_chirps = 6, c.throughput = true;
  } else if (name == "throughput_default") {
    // Register reset values: R = 512, Nc = 64, CA on both arms
    c.rows = 512, c.log2_chirps = 6, c.throughput = true;
  } else if (name == "throughput_long") {
    c.rows = 1024, c.log2_chirps = 8, c.throughput = true, c.range_guard = 4, c.range_train = 12;
    c.doppler_guard = 4, c.doppler_train = 12, c.doppler_mode = kCfarOs, c.os_ranks = {20};
  } else {
    c.name.clear();
  }
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const std::string test = plus_arg(*context, "test", "ca_ca");
  const uint32_t seed = static_cast<uint32_t>(std::stoul(plus_arg(*context, "seed", "1")));
  const Case spec = make_case(test);
  if (spec.name.empty()) {
    std::printf("unknown test %s\n", test.c_str());
    return 1;
  }
  Bench bench(*context, spec, seed);
  const int errors = bench.run();
  std::printf("cfar %s seed %u: %s\n", test.c_str(), seed, errors == 0 ? "pass" : "fail");
  return errors == 0 ? 0 : 1;
}
