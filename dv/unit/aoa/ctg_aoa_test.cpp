// Unit tests of ctg_aoa against the angle arithmetic, computed here from the back-end note.
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vctg_aoa_tb.h"
#include "angle.h"
#include "verilated.h"

namespace {

// CASES

struct Case {
  const char* name;
  int slots;
  int log2_chirps;
  int bins;
  int az;
  int el;
  int count;
  int latency_min;
  int latency_max;
  int ready_permille;  // cube request ready
  int error_permille;  // error beats
  int shift_adjust;    // added to the shift that just avoids saturation
  bool ties;           // steering vectors repeat every three
  bool measure;        // print the cycle figures
  int abort_at;        // cycles after the start, 0 for none
  bool disabled_after; // a frame with ENABLE clear follows
  // Phases run in place of the above, separated by spaces: work (angles checked), empty
  // (COUNT 0), off:N (ENABLE clear with COUNT N, fields read zero) and abort:K (abort K
  // cycles after the start)
  const char* steps;
};

const Case kCases[] = {
    {"s1_grid16", 1, 4, 64, 16, 1, 40, 20, 60, 900, 0, 0, false, true, 0, false},
    {"s3_grid32x8", 3, 5, 128, 32, 8, 12, 30, 90, 800, 0, 0, false, true, 0, false},
    {"s12_grid512", 12, 6, 256, 512, 1, 3, 10, 40, 1000, 0, 0, false, true, 0, false},
    {"s2_grid1x512", 2, 8, 32, 1, 512, 3, 10, 40, 1000, 0, 0, false, true, 0, false},
    {"s12_grid4x4", 12, 4, 64, 4, 4, 24, 40, 150, 700, 0, 0, false, true, 0, false},
    {"s5_edges", 5, 7, 100, 3, 3, 60, 5, 30, 900, 0, 0, false, true, 0, false},
    {"ties", 2, 4, 64, 8, 4, 30, 5, 30, 1000, 0, 0, true, false, 0, false},
    {"saturate", 4, 5, 64, 8, 2, 20, 5, 30, 1000, 0, -3, false, false, 0, false},
    {"errors", 3, 4, 64, 8, 2, 30, 5, 60, 800, 60, 0, false, false, 0, false},
    {"abort", 3, 5, 64, 16, 2, 50, 20, 80, 800, 0, 0, false, false, 400, false},
    {"disabled", 1, 4, 32, 4, 2, 10, 5, 20, 1000, 0, 0, false, false, 0, true},
    {"tiny_grid", 1, 4, 32, 1, 1, 40, 5, 20, 1000, 0, 0, false, true, 0, false},
    {"dr5", 1, 4, 1024, 16, 1, 1024, 40, 100, 1000, 0, 0, false, true, 0, false},
    {"fetch_bound", 12, 4, 64, 4, 4, 40, 64, 64, 1000, 0, 0, false, true, 0, false},
    {"mac_bound", 12, 4, 64, 8, 4, 20, 64, 64, 1000, 0, 0, false, true, 0, false},
    {"s12_burst_errors", 12, 5, 64, 4, 2, 30, 20, 80, 800, 40, 0, false, true, 0, false},
    {"idle_phases", 1, 4, 64, 2, 2, 24, 20, 60, 900, 0, 0, false, false, 0, false,
     "work empty off:10 work off:24 empty off:40 work abort:100 empty off:7 work"},
    {"abort_offsets", 2, 4, 64, 2, 2, 30, 58, 58, 900, 0, 0, false, false, 0, false,
     "abort:1 work abort:2 work abort:3 work abort:4 work abort:5 work abort:6 work abort:7 work "
     "abort:8 work abort:12 work abort:20 work abort:33 work abort:64 work abort:97 work "
     "abort:131 work abort:170 work abort:205 work"},
};

// ARITHMETIC OF THE BACK-END NOTE

int64_t rnd(int64_t x, int k) { return k == 0 ? x : ((x + (int64_t(1) << (k - 1))) >> k); }
int32_t sat16(int64_t x) { return int32_t(std::min<int64_t>(32767, std::max<int64_t>(-32768, x))); }

int32_t table_t(int i) { return int32_t(std::floor(65536.0 * std::cos(2.0 * M_PI * i / 1024.0) + 0.5)); }

void twiddle(int q, int64_t& wr, int64_t& wi) {
  int quadrant = q / 256, r = q % 256;
  switch (quadrant) {
    case 0: wr = table_t(r); wi = -table_t(256 - r); break;
    case 1: wr = -table_t(256 - r); wi = -table_t(r); break;
    case 2: wr = -table_t(r); wi = table_t(256 - r); break;
    default: wr = table_t(256 - r); wi = table_t(r); break;
  }
}

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

int16_t lo16(uint32_t w) { return int16_t(w & 0xffff); }
int16_t hi16(uint32_t w) { return int16_t(w >> 16); }

struct Angle {
  uint32_t az, el, peak, left, right, down, up;
  bool operator==(const Angle& o) const {
    return az == o.az && el == o.el && peak == o.peak && left == o.left && right == o.right &&
           down == o.down && up == o.up;
  }
};

// BENCH

class Bench {
 public:
  Bench(VerilatedContext& context, const Case& spec, uint32_t seed)
      : spec_(spec), seed_(seed), rng_(seed), top_(new Vctg_aoa_tb{&context}) {}
  ~Bench() { top_->final(); }
  int run();

 private:
  struct Beat {
    uint64_t time;
    uint64_t taken;  // cycle of its request
    bool error;
    bool last;
    uint32_t data[8];
  };

  int nc() const { return 1 << spec_.log2_chirps; }
  // A reduced build keeps receivers 0 to RECEIVERS - 1, and the others read as zero
  bool kept(int v) const { return v % 16 < int(top_->receivers); }
  uint32_t cal_word(int v) const { return kept(v) ? cal_[v] : 0; }
  int vectors() const { return spec_.az * spec_.el; }
  uint8_t mant_byte(int index, int byte) const { return uint8_t(mix(seed_ * 1000003ull + index * 64ull + byte)); }
  uint8_t exp_byte(int index) const {
    uint64_t h = mix(seed_ * 7919ull + 0x5555ull * index + 17);
    return uint8_t((h % 11) | ((((h >> 8) % 11)) << 4));
  }
  bool error_unit(int plane, int unit) const {
    if (spec_.error_permille == 0) return false;
    return mix(seed_ * 31ull + plane * 0x10000000ull + unit) % 1000 < uint64_t(spec_.error_permille);
  }
  int64_t sample(int det, int v, bool imag) const;
  void expected_y(int det, int a, int64_t& yi, int64_t& yq) const;

  void tables();
  void cycle();
  void table_access(int select, int index, bool write, uint32_t data, uint32_t* read);
  bool frame(bool enable, int count, int abort_at, int& cycles);
  bool check_angles(const std::vector<Angle>& expect);
  void quiet(int cycles);
  void check_requests();
  void run_steps(const std::vector<Angle>& expect);
  void fail(const std::string& what) {
    if (failures_ < 20) std::printf("FAIL %s: %s\n", spec_.name, what.c_str());
    ++failures_;
  }

  const Case& spec_;
  uint32_t seed_;
  std::mt19937 rng_;
  std::unique_ptr<Vctg_aoa_tb> top_;
  uint64_t now_ = 0;
  int failures_ = 0;

  // Detections and tables
  std::vector<int> rows_, dbins_;
  std::vector<uint32_t> cal_, steer_;
  std::vector<uint16_t> step_;
  int shift_ = 0;

  // Ports
  std::deque<Beat> beats_;
  std::deque<std::pair<uint64_t, int>> entries_;
  size_t request_count_ = 0;
  int outstanding_ = 0;
  int outstanding_max_ = 0;
  int list_count_ = 0;
  bool abort_ = false;
  bool cube_abort_ = false;  // the abort as ctg_cube registers it
  mutable int model_mismatches_ = 0;
};

// Channel v = 16 t + r of a detection, decoded as the cube holds it
int64_t Bench::sample(int det, int v, bool imag) const {
  int row = rows_[det], d = dbins_[det], t = v / 16, r = v % 16;
  int p = row / 2, b = row % 2;
  int index = (p * spec_.slots + t) * nc() + d;
  int mant = 0;
  if (!error_unit(0, index * 2 + b)) mant = int8_t(mant_byte(index, 32 * b + 2 * r + (imag ? 1 : 0)));
  int e = 0;
  if (!error_unit(1, index >> 5)) {
    uint8_t byte = exp_byte(index);
    e = b ? (byte >> 4) : (byte & 15);
  }
  e = std::min(e, 8);
  return int64_t(mant) * (int64_t(1) << e);
}

void Bench::expected_y(int det, int a, int64_t& yi, int64_t& yq) const {
  int d = dbins_[det];
  int ds = d < nc() / 2 ? d : d - nc();
  yi = yq = 0;
  for (int v = 0; v < 16 * spec_.slots; ++v) {
    int64_t xi = sample(det, v, false), xq = sample(det, v, true);
    int64_t ci = lo16(cal_word(v)), cq = hi16(cal_word(v));
    int64_t c_i = sat16(rnd(xi * ci - xq * cq, 14)), c_q = sat16(rnd(xi * cq + xq * ci, 14));
    int t = v / 16;
    int q = int((uint32_t(int64_t(ds) * step_[t]) & 0xffff) >> 6);
    int64_t wr, wi;
    twiddle(q, wr, wi);
    int64_t z_i = sat16(rnd(c_i * wr - c_q * wi, 16)), z_q = sat16(rnd(c_i * wi + c_q * wr, 16));

    // The project model's steps, as a second reading of the same note
    ctg::model::Complex64 calibrated = ctg::model::Angle::calibrate({xi, xq}, cal_word(v));
    unsigned model_phase = ctg::model::Angle::phase(ctg::model::Angle::signed_bin(d, nc()), step_[t]);
    ctg::model::Complex64 corrected = ctg::model::Angle::correct(calibrated, model_phase);
    if (calibrated.re != c_i || calibrated.im != c_q || model_phase != unsigned(q) || corrected.re != z_i ||
        corrected.im != z_q)
      ++model_mismatches_;
    uint32_t w = steer_[size_t(a) * 192 + v];
    int64_t w_i = lo16(w), w_q = hi16(w);
    yi += w_i * z_i - w_q * z_q;
    yq += w_i * z_q + w_q * z_i;
  }
}

void Bench::cycle() {
  top_->clk = 0;
  top_->eval();

  // Observe the cycle's handshakes before the edge
  bool in_reset = !top_->rst_n;
  if (!in_reset && top_->list_rd_valid && !top_->aoa_seq_busy)
    fail("list read outside the phase at cycle " + std::to_string(now_));
  if (!in_reset && top_->req_valid && top_->req_ready && !top_->aoa_seq_busy && !cube_abort_)
    fail("cube read outside the phase at cycle " + std::to_string(now_));
  if (top_->req_valid && top_->req_ready && !in_reset) {
    if (cube_abort_) {
      // Taken and dropped, as ctg_cube does under its registered abort
    } else {
      ++request_count_;
      // At Nc = 32 and 16 the exponents of every slot come in one burst from slot 0, S beats
      // at Nc = 32 and ceil(S / 2) at Nc = 16, where a beat holds two segments
      const bool burst = top_->req_exponent_plane && nc() <= 32;
      const unsigned beats = !burst ? 1u : nc() == 32 ? unsigned(spec_.slots) : unsigned(spec_.slots + 1) / 2;
      if (top_->req_beats != beats || (burst && top_->req_slot != 0) || top_->req_buffer != (seed_ & 1)) {
        char text[200];
        std::snprintf(text, sizeof text, "request at cycle %llu: beats %u buffer %u plane %u pair %u slot %u loop %u",
                      (unsigned long long)now_, unsigned(top_->req_beats), unsigned(top_->req_buffer),
                      unsigned(top_->req_exponent_plane), unsigned(top_->req_pair), unsigned(top_->req_slot),
                      unsigned(top_->req_loop));
        fail(text);
      }
      int index = (top_->req_pair * spec_.slots + top_->req_slot) * nc() + top_->req_loop;
      uint64_t latency = spec_.latency_min + rng_() % (spec_.latency_max - spec_.latency_min + 1);
      for (unsigned k = 0; k < top_->req_beats && k < 16; ++k) {
        Beat beat{};
        beat.last = k + 1 == top_->req_beats;
        if (top_->req_exponent_plane) {
          int unit = (index >> 5) + int(k);
          beat.error = error_unit(1, unit);
          for (int byte = 0; byte < 32 && !beat.error; ++byte)
            beat.data[byte / 4] |= uint32_t(exp_byte(unit * 32 + byte)) << (8 * (byte % 4));
        } else {
          beat.error = error_unit(0, index * 2 + top_->req_half);
          for (int byte = 0; byte < 32 && !beat.error; ++byte)
            beat.data[byte / 4] |= uint32_t(mant_byte(index, 32 * top_->req_half + byte)) << (8 * (byte % 4));
        }
        beat.time = std::max(now_ + latency, beats_.empty() ? 0 : beats_.back().time + 1);
        beat.taken = now_;
        beats_.push_back(beat);
        ++outstanding_;
      }
      outstanding_max_ = std::max(outstanding_max_, outstanding_);
    }
  }
  if (top_->list_rd_valid && !in_reset) entries_.push_back({now_ + 2, top_->list_rd_index});
  const bool abort_next = top_->seq_be_abort && !in_reset;

  top_->contextp()->timeInc(1);
  top_->clk = 1;
  top_->eval();
  top_->contextp()->timeInc(1);
  ++now_;

  // ctg_cube acts on the abort a cycle after the port. It drops the requests still in its
  // four request stages, whose bursts have not left, and takes every request under the abort.
  if (abort_next && !cube_abort_) {
    for (auto beat = beats_.begin(); beat != beats_.end();) {
      if (beat->taken + 4 >= now_) {
        beat = beats_.erase(beat);
        --outstanding_;
      } else {
        ++beat;
      }
    }
  }
  cube_abort_ = abort_next;

  // Drive the next cycle
  top_->seq_aoa_start = 0;
  top_->table_req = 0;
  top_->angle_rd_valid = 0;
  top_->req_ready = (cube_abort_ || int(rng_() % 1000) < spec_.ready_permille) ? 1 : 0;
  top_->beat_valid = 0;
  top_->beat_error = 0;
  if (!beats_.empty() && beats_.front().time <= now_) {
    const Beat& beat = beats_.front();
    top_->beat_valid = 1;
    top_->beat_last = beat.last;
    top_->beat_error = beat.error;
    for (int w = 0; w < 8; ++w) top_->beat_data[w] = beat.data[w];
    beats_.pop_front();
    --outstanding_;
  }
  top_->entry_valid = 0;
  if (!entries_.empty() && entries_.front().first == now_) {
    int n = entries_.front().second;
    entries_.pop_front();
    top_->entry_valid = 1;
    top_->entry_row = n < int(rows_.size()) ? rows_[n] : 0;
    top_->entry_dbin = n < int(dbins_.size()) ? dbins_[n] : 0;
    if (n >= list_count_) fail("list read past COUNT at cycle " + std::to_string(now_) + ", index " + std::to_string(n));
  }
}

void Bench::table_access(int select, int index, bool write, uint32_t data, uint32_t* read) {
  top_->table_req = 1;
  top_->table_write = write;
  top_->table_select = select;
  top_->table_index = index;
  top_->table_wdata = data;
  cycle();
  if (write) return;
  for (int wait = 0; wait < 10; ++wait) {
    top_->eval();
    if (top_->table_rvalid) {
      *read = top_->table_rdata;
      cycle();
      return;
    }
    cycle();
  }
  fail("table read without an answer");
}

void Bench::tables() {
  std::uniform_int_distribution<int> part(-20000, 20000);
  cal_.assign(192, 0);
  for (auto& word : cal_) word = uint16_t(part(rng_)) | (uint32_t(uint16_t(part(rng_))) << 16);
  step_.assign(12, 0);
  for (auto& word : step_) word = uint16_t(rng_());
  steer_.assign(size_t(vectors()) * 192, 0);
  for (int a = 0; a < vectors(); ++a)
    for (int v = 0; v < 192; ++v) {
      int source = spec_.ties ? a % 3 : a;
      steer_[size_t(a) * 192 + v] = uint32_t(mix(seed_ * 0x1234567ull + source * 192 + v));
    }

  for (int v = 0; v < 192; ++v) table_access(0, v, true, cal_[v], nullptr);
  for (int t = 0; t < 12; ++t) table_access(3, t, true, step_[t] | 0xabcd0000u, nullptr);
  for (int a = 0; a < vectors(); ++a)
    for (int v = 0; v < 16 * spec_.slots; ++v) {
      int select = a < 256 ? 1 : 2;
      table_access(select, 192 * (a % 256) + v, true, steer_[size_t(a) * 192 + v], nullptr);
    }

  // Read back a few words of each table
  for (int k = 0; k < 8; ++k) {
    uint32_t word = 0;
    int v = rng_() % 192;
    table_access(0, v, false, 0, &word);
    if (word != cal_word(v)) fail("calibration read back");
    int t = rng_() % 12;
    table_access(3, t, false, 0, &word);
    if (word != step_[t]) fail("phase step read back");
    int a = rng_() % vectors();
    v = rng_() % (16 * spec_.slots);
    table_access(a < 256 ? 1 : 2, 192 * (a % 256) + v, false, 0, &word);
    if (word != (kept(v) ? steer_[size_t(a) * 192 + v] : 0)) fail("steering read back");
  }
}

// One AOA phase of COUNT detections, aborted ABORT_AT cycles after the start unless that is
// 0. Returns false when the phase did not end with done.
bool Bench::frame(bool enable, int count, int abort_at, int& cycles) {
  top_->eval();
  if (!top_->aoa_seq_idle) fail("not idle before the start");
  top_->cfg_aoa_enable = enable;
  top_->list_count = count;
  list_count_ = count;
  top_->seq_aoa_start = 1;
  cycle();
  uint64_t started = now_;
  int limit = 200000 + count * (vectors() * 6 + 64);
  bool aborted = false;
  while (int(now_ - started) < limit) {
    top_->eval();
    uint64_t elapsed = now_ - started;
    if (abort_at != 0 && elapsed == uint64_t(abort_at)) {
      abort_ = true;
      aborted = true;
    }
    if (abort_ && elapsed == uint64_t(abort_at) + 24) abort_ = false;
    top_->seq_be_abort = abort_;
    top_->eval();
    if (top_->aoa_seq_done) {
      if (aborted) {
        fail("done after an abort");
        return false;
      }
      cycles = int(elapsed);
      if ((!enable || count == 0) && elapsed != 0) fail("start without work not answered in the next cycle");
      for (int k = 0; k < 4 && !top_->aoa_seq_idle; ++k) {
        cycle();
        top_->eval();
      }
      if (!top_->aoa_seq_idle) fail("not idle after done");
      return true;
    }
    if (!aborted && !top_->aoa_seq_busy && enable && count != 0) fail("busy low inside the phase");
    if (aborted && !abort_ && top_->aoa_seq_idle && beats_.empty()) {
      cycles = int(elapsed);
      return false;
    }
    cycle();
  }
  fail("phase did not end");
  return false;
}

// Cycles without a phase, in which cycle() reports any list or cube read
void Bench::quiet(int cycles) {
  for (int k = 0; k < cycles; ++k) cycle();
  top_->eval();
  if (!top_->aoa_seq_idle) fail("not idle between phases");
}

void Bench::check_requests() {
  size_t expected_requests = size_t(spec_.count) * (spec_.slots + (nc() <= 32 ? 1 : spec_.slots));
  if (request_count_ != expected_requests)
    fail("cube requests " + std::to_string(request_count_) + ", expected " + std::to_string(expected_requests));
  // This memory has no read limit of its own (ctg_cube keeps 16), so the fetch may have a
  // beat outstanding here for every entry of both beat queues.
  const int outstanding_limit = int(top_->beat_queue_depth) + int(top_->exponent_queue_depth);
  if (outstanding_max_ > outstanding_limit)
    fail("more than " + std::to_string(outstanding_limit) + " beats outstanding");
}

void Bench::run_steps(const std::vector<Angle>& expect) {
  std::string steps = spec_.steps;
  size_t place = 0;
  while (place < steps.size() && failures_ == 0) {
    size_t end = steps.find(' ', place);
    if (end == std::string::npos) end = steps.size();
    const std::string step = steps.substr(place, end - place);
    place = end + 1;
    if (step.empty()) continue;
    const size_t colon = step.find(':');
    const std::string kind = step.substr(0, colon);
    const int value = colon == std::string::npos ? 0 : std::atoi(step.c_str() + colon + 1);
    int cycles = 0;
    if (kind == "work") {
      request_count_ = 0;
      if (!frame(true, spec_.count, 0, cycles)) {
        fail("phase with work did not end");
        continue;
      }
      std::printf("%s: %s, %d cycles\n", spec_.name, step.c_str(), cycles);
      for (int k = 0; k < 4; ++k) cycle();
      check_angles(expect);
      check_requests();
      quiet(200);
    } else if (kind == "empty" || kind == "off") {
      const int count = kind == "empty" ? 0 : value;
      if (!frame(kind == "empty", count, 0, cycles)) fail(step + ": phase did not end");
      if (kind == "off") {
        for (int k = 0; k < 4; ++k) cycle();
        check_angles(std::vector<Angle>(count, Angle{0, 0, 0, 0, 0, 0, 0}));
      }
      quiet(2000);
    } else if (kind == "abort") {
      if (frame(true, spec_.count, value, cycles)) {
        fail(step + ": phase ended before the abort");
      } else {
        std::printf("%s: %s, idle %d cycles after the start\n", spec_.name, step.c_str(), cycles);
      }
      quiet(300);
      if (!beats_.empty()) fail(step + ": beats still queued after the abort");
    } else {
      fail("unknown step " + step);
    }
  }
}

bool Bench::check_angles(const std::vector<Angle>& expect) {
  int n = int(expect.size());
  int got_count = 0;
  for (int k = 0; k < n + 2; ++k) {
    top_->eval();
    if (top_->angle_valid) {
      int index = got_count++;
      Angle got{top_->angle_azimuth, top_->angle_elevation, top_->angle_peak_power, top_->angle_az_left,
                top_->angle_az_right, top_->angle_el_down, top_->angle_el_up};
      if (!(got == expect[index])) {
        char text[400];
        std::snprintf(text, sizeof text,
                      "detection %d: got az %u el %u B %u (%u %u %u %u), expected az %u el %u B %u (%u %u %u %u)",
                      index, got.az, got.el, got.peak, got.left, got.right, got.down, got.up, expect[index].az,
                      expect[index].el, expect[index].peak, expect[index].left, expect[index].right,
                      expect[index].down, expect[index].up);
        fail(text);
      }
    }
    if (k < n) {
      top_->angle_rd_valid = 1;
      top_->angle_rd_index = k;
      cycle();
      // The read strobe falls again unless the next one is driven.
    } else {
      cycle();
    }
  }
  if (got_count != n) fail("angle reads answered " + std::to_string(got_count) + " of " + std::to_string(n));
  return failures_ == 0;
}

int Bench::run() {
  // Reset, with a falling edge so the asynchronous reset acts before the first clock
  top_->clk = 0;
  top_->rst_n = 1;
  top_->table_req = 0;
  top_->seq_aoa_start = 0;
  top_->seq_be_abort = 0;
  top_->angle_rd_valid = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  for (int k = 0; k < 4; ++k) cycle();
  top_->rst_n = 1;
  top_->cfg_num_slots = spec_.slots;
  top_->cfg_log2_chirps = spec_.log2_chirps;
  top_->cfg_az_count = spec_.az;
  top_->cfg_el_count = spec_.el;
  top_->frame_buffer = seed_ & 1;
  for (int k = 0; k < 4; ++k) cycle();

  // Detections, with repeats and the map edges
  for (int n = 0; n < spec_.count; ++n) {
    int row = rng_() % spec_.bins, d = rng_() % nc();
    if (n % 7 == 3 && n > 0) {
      row = rows_[n - 1];
      d = dbins_[n - 1];
    }
    if (n % 11 == 5) row = spec_.bins - 1;
    if (n % 13 == 6) d = nc() - 1;
    rows_.push_back(row);
    dbins_.push_back(d);
  }
  tables();

  // Expected values, with the shift that just avoids saturation moved by the case
  int64_t largest = 1;
  std::vector<std::vector<std::pair<int64_t, int64_t>>> y(spec_.count);
  for (int n = 0; n < spec_.count; ++n)
    for (int a = 0; a < vectors(); ++a) {
      int64_t yi, yq;
      expected_y(n, a, yi, yq);
      y[n].push_back({yi, yq});
      largest = std::max({largest, int64_t(std::llabs(yi)), int64_t(std::llabs(yq))});
    }
  int bits = 0;
  while ((int64_t(1) << bits) <= largest) ++bits;
  shift_ = std::max(0, std::min(31, bits - 15 + spec_.shift_adjust));
  top_->cfg_beam_shift = shift_;

  if (model_mismatches_ != 0) fail(std::to_string(model_mismatches_) + " channels differ from the project model");

  std::vector<Angle> expect;
  int edges = 0, ties = 0, saturated = 0;
  for (int n = 0; n < spec_.count; ++n) {
    std::vector<uint32_t> power(vectors());
    int best = 0;
    for (int a = 0; a < vectors(); ++a) {
      int64_t ui = sat16(rnd(y[n][a].first, shift_)), uq = sat16(rnd(y[n][a].second, shift_));
      if (ui == 32767 || ui == -32768 || uq == 32767 || uq == -32768) ++saturated;
      power[a] = uint32_t(ui * ui + uq * uq);
      if (power[a] > power[best]) best = a;
    }
    for (int a = best + 1; a < vectors(); ++a) ties += power[a] == power[best];
    uint32_t az = best % spec_.az, el = best / spec_.az;
    Angle angle{az, el, power[best], 0, 0, 0, 0};
    if (az > 0) angle.left = power[best - 1] >> 8;
    if (az + 1 < uint32_t(spec_.az)) angle.right = power[best + 1] >> 8;
    if (el > 0) angle.down = power[best - spec_.az] >> 8;
    if (el + 1 < uint32_t(spec_.el)) angle.up = power[best + spec_.az] >> 8;
    edges += (az == 0 || az + 1 == uint32_t(spec_.az) || el == 0 || el + 1 == uint32_t(spec_.el));
    expect.push_back(angle);
  }
  std::printf("%s: S %d Nc %d grid %d x %d, %d detections, shift %d, %d peaks on a grid edge, "
              "%d later ties of a peak, %d saturated beams\n",
              spec_.name, spec_.slots, nc(), spec_.az, spec_.el, spec_.count, shift_, edges, ties, saturated);

  if (spec_.steps != nullptr) {
    run_steps(expect);
    return failures_ == 0 ? 0 : 1;
  }

  int cycles = 0;
  if (spec_.abort_at != 0) {
    if (frame(true, spec_.count, spec_.abort_at, cycles)) {
      fail("phase ended although aborted");
    } else {
      std::printf("%s: idle %d cycles after the start, abort at %d\n", spec_.name, cycles, spec_.abort_at);
    }
    for (int k = 0; k < 300; ++k) cycle();
    if (!beats_.empty()) fail("beats still queued after the abort");
  }
  request_count_ = 0;
  if (!frame(true, spec_.count, 0, cycles)) return 1;
  for (int k = 0; k < 4; ++k) cycle();
  check_angles(expect);
  check_requests();

  if (spec_.measure) {
    int mac = ((16 * spec_.slots + 31) / 32) * vectors();
    // The fetch needs a cycle per request, S + 1 at Nc = 32 and 16, and at a fixed latency L
    // 16 outstanding reads bring them every (requests) L / 16 cycles.
    int fetch = nc() <= 32 ? spec_.slots + 1 : 2 * spec_.slots;
    if (spec_.latency_min == spec_.latency_max)
      fetch = std::max(fetch, (fetch * spec_.latency_min + 15) / 16);
    int bound = std::max(mac, fetch);
    std::printf("%s: %d cycles for %d detections, %.2f per detection, bound max(MAC %d, fetch %d) = %d, "
                "ratio %.3f, at most %d reads outstanding\n",
                spec_.name, cycles, spec_.count, double(cycles) / spec_.count, mac, fetch, bound,
                double(cycles) / (double(bound) * spec_.count), outstanding_max_);
  }

  if (spec_.disabled_after) {
    if (!frame(false, spec_.count, 0, cycles)) fail("frame with ENABLE clear did not end");
    for (int k = 0; k < 4; ++k) cycle();
    std::vector<Angle> zero(spec_.count, Angle{0, 0, 0, 0, 0, 0, 0});
    check_angles(zero);
  }
  return failures_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string test = "s1_grid16";
  uint32_t seed = 1;
  const char* arg = context->commandArgsPlusMatch("test=");
  if (arg && *arg) test = std::string(arg).substr(6);
  arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = uint32_t(std::atoi(arg + 6));
  for (const Case& spec : kCases) {
    if (test != spec.name) continue;
    Bench bench(*context, spec, seed);
    int result = bench.run();
    std::printf("%s %s\n", result == 0 ? "PASS" : "FAIL", spec.name);
    return result;
  }
  std::printf("FAIL unknown test %s\n", test.c_str());
  return 1;
}
