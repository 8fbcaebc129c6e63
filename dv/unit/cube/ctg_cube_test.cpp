// Front-end cube writes through ctg_cube against an AXI memory model.
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vctg_cube_tb.h"

namespace {

constexpr uint64_t kStallCycles = 7680;  // 20 us of core_clk
constexpr uint64_t kChirpPeriod = 9408;  // default chirp period in core cycles
constexpr int kBeatBytes = 32;
constexpr int kRecordBytes = 64;

uint64_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

struct TestSpec {
  std::string name;
  int slots;
  int log2_chirps;
  int bins;  // R, two bins per record
  int frames;
  std::set<uint32_t> dropped;
  std::map<uint64_t, int> error_responses;  // response number to BRESP
  double ready_rate;
  uint64_t record_gap;    // 0 for random gaps of 0 to 3 cycles
  uint64_t chirp_period;  // 0 for back-to-back chirps
  bool stall_per_chirp;
  uint64_t stall_offset;  // stall start within the chirp period
  bool no_backpressure;
  int abort_frame;  // -1 for none
  int reset_frame;  // -1 for none
};

struct Chirp {
  uint32_t frame;
  int slot;
  int loop;
  bool first;
  bool last;
};

// Everything one frame writes, with a count per byte
struct Frame {
  uint32_t number = 0;
  bool dropped = false;
  bool partial = false;  // cut by an abort or a reset, so bytes may be missing
  int done_events = 0;
  uint64_t mant_base = 0;
  uint64_t exp_base = 0;
  std::vector<uint8_t> mant_count;
  std::vector<uint8_t> exp_count;
};

struct AddressBurst {
  uint64_t addr;
  int len;
  int size;
  int id;
};

struct DataBeat {
  uint32_t words[8];
  uint32_t strb;
  bool last;
};

struct Response {
  int id;
  int resp;
  uint64_t ready_cycle;
  bool buffer;
};

class CubeBench {
 public:
  CubeBench(VerilatedContext& context, const TestSpec& spec, uint32_t seed)
      : context_(context), top_(new Vctg_cube_tb{&context}), spec_(spec), rng_(seed) {}

  int run();

 private:
  int chirps_per_frame() const { return spec_.slots << spec_.log2_chirps; }
  int records_per_chirp() const { return spec_.bins / 2; }
  uint64_t records_per_frame() const {
    return static_cast<uint64_t>(records_per_chirp()) * chirps_per_frame();
  }
  uint64_t record_index(int pair, int slot, int loop) const {
    return ((static_cast<uint64_t>(pair) * spec_.slots + slot) << spec_.log2_chirps) + loop;
  }
  uint8_t data_byte(uint32_t frame, uint64_t index, int byte) const {
    return static_cast<uint8_t>(mix((static_cast<uint64_t>(frame) << 40) ^ (index << 8) ^ byte));
  }
  uint8_t exponent_byte(uint32_t frame, uint64_t index) const {
    return static_cast<uint8_t>(mix((static_cast<uint64_t>(frame) << 40) ^ (index << 8) ^ 0xEE));
  }
  bool chance(double probability) { return std::bernoulli_distribution(probability)(rng_); }

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void build_plan();
  bool frame_may_start(uint32_t frame) const;
  void drive_source();
  void drive_memory();
  void sample_and_clock();
  void apply_burst(const AddressBurst& burst, const std::vector<DataBeat>& beats);
  void write_byte(uint64_t addr, uint8_t value);
  void reset_dut();
  void final_checks();

  VerilatedContext& context_;
  std::unique_ptr<Vctg_cube_tb> top_;
  TestSpec spec_;
  std::mt19937_64 rng_;
  int errors_ = 0;
  uint64_t cycle_ = 0;

  std::vector<Frame> frames_;
  std::vector<Chirp> chirps_;
  size_t chirp_index_ = 0;
  bool status_sent_ = false;
  int record_index_in_chirp_ = 0;
  uint64_t chirp_available_ = 0;
  uint64_t next_record_cycle_ = 0;
  uint64_t source_wait_cycles_ = 0;
  uint64_t current_wait_ = 0;
  uint64_t longest_wait_ = 0;
  uint64_t statuses_taken_ = 0;
  uint64_t done_reports_ = 0;
  uint64_t drop_reports_ = 0;
  std::set<uint32_t> drop_sent_;
  bool cfg_set_[2] = {false, false};
  uint32_t cfg_frame_[2] = {0, 0};

  bool aborting_ = false;
  uint64_t abort_cycle_ = 0;
  uint64_t bursts_after_abort_ = 0;
  bool abort_done_ = false;
  bool reset_done_ = false;

  std::deque<AddressBurst> aw_queue_;
  std::deque<DataBeat> w_queue_;
  std::deque<Response> b_queue_;
  std::deque<bool> issued_buffers_;
  uint64_t responses_made_ = 0;
  uint64_t last_response_cycle_ = 0;
  uint64_t stall_until_ = 0;
  uint64_t next_stall_ = 0;
  uint64_t stalls_ = 0;
  uint64_t bursts_ = 0;
  std::vector<std::pair<int, bool>> expected_errors_;  // resp, buffer
  std::vector<std::pair<int, bool>> seen_errors_;
};

void CubeBench::fail(const char* format, ...) {
  if (errors_ < 10) {
    std::printf("ERROR cycle %" PRIu64 ": ", cycle_);
    va_list args;
    va_start(args, format);
    std::vprintf(format, args);
    va_end(args);
    std::printf("\n");
  }
  ++errors_;
}

void CubeBench::build_plan() {
  const uint64_t mant_bytes = records_per_frame() * kRecordBytes;
  for (int frame = 0; frame < spec_.frames; ++frame) {
    Frame info;
    info.number = static_cast<uint32_t>(frame);
    info.dropped = spec_.dropped.count(info.number) != 0;
    // Every frame gets planes of its own, so a byte written twice is always caught.
    info.mant_base = 0x10'0000'0000ull * static_cast<uint64_t>(frame + 1);
    info.exp_base = info.mant_base + 0x8'0000'0000ull;
    info.mant_count.assign(mant_bytes, 0);
    info.exp_count.assign(records_per_frame(), 0);
    frames_.push_back(info);
    for (int loop = 0; loop < (1 << spec_.log2_chirps); ++loop) {
      for (int slot = 0; slot < spec_.slots; ++slot) {
        const bool first = loop == 0 && slot == 0;
        const bool last = loop == (1 << spec_.log2_chirps) - 1 && slot == spec_.slots - 1;
        chirps_.push_back({info.number, slot, loop, first, last});
      }
    }
  }
}

// A frame may take its buffer once the previous frame of that buffer has finished.
bool CubeBench::frame_may_start(uint32_t frame) const {
  if (frames_[frame].dropped) return true;
  for (int earlier = static_cast<int>(frame) - 2; earlier >= 0; earlier -= 2) {
    const Frame& info = frames_[earlier];
    if (info.dropped) continue;
    return info.done_events > 0 || info.partial;
  }
  return true;
}

void CubeBench::drive_source() {
  top_->chirp_valid = 0;
  top_->record_valid = 0;
  top_->seq_cube_drop = 0;
  if (chirp_index_ >= chirps_.size()) return;
  const Chirp& chirp = chirps_[chirp_index_];
  const int buffer = chirp.frame & 1;

  if (!status_sent_) {
    // Upstream units hold new chirps back while an abort flush is in progress.
    if (aborting_) return;
    if (cycle_ < chirp_available_ || !frame_may_start(chirp.frame)) return;
    if (chirp.first) {
      if (frames_[chirp.frame].dropped && !drop_sent_.count(chirp.frame)) {
        top_->seq_cube_drop = 1;
        top_->seq_cube_drop_frame = chirp.frame;
        drop_sent_.insert(chirp.frame);
        return;
      }
      if (!frames_[chirp.frame].dropped &&
          (!cfg_set_[buffer] || cfg_frame_[buffer] != chirp.frame)) {
        const Frame& info = frames_[chirp.frame];
        top_->cfg_num_slots = (top_->cfg_num_slots & ~(0xFu << (4 * buffer))) |
                              (static_cast<uint32_t>(spec_.slots) << (4 * buffer));
        top_->cfg_log2_chirps = (top_->cfg_log2_chirps & ~(0xFu << (4 * buffer))) |
                                (static_cast<uint32_t>(spec_.log2_chirps) << (4 * buffer));
        // Two 40-bit bases per packed pair
        auto set_base = [&](VlWide<3>& pair, uint64_t base) {
          for (int bit = 0; bit < 40; ++bit) {
            const int position = 40 * buffer + bit;
            const uint32_t mask = 1u << (position % 32);
            if ((base >> bit) & 1) {
              pair[position / 32] |= mask;
            } else {
              pair[position / 32] &= ~mask;
            }
          }
        };
        set_base(top_->cfg_mant_base, info.mant_base);
        set_base(top_->cfg_exp_base, info.exp_base);
        cfg_set_[buffer] = true;
        cfg_frame_[buffer] = chirp.frame;
        return;
      }
    }
    top_->chirp_valid = 1;
    top_->chirp_frame = chirp.frame;
    top_->chirp_loop = chirp.loop;
    top_->chirp_slot = chirp.slot;
    top_->chirp_first_of_frame = chirp.first;
    top_->chirp_last_of_frame = chirp.last;
    return;
  }

  if (cycle_ < next_record_cycle_) return;
  const int pair = record_index_in_chirp_;
  const uint64_t index = record_index(pair, chirp.slot, chirp.loop);
  top_->record_valid = 1;
  top_->record_first = pair == 0;
  top_->record_last = pair == records_per_chirp() - 1;
  top_->record_pair = pair;
  top_->record_exponents = exponent_byte(chirp.frame, index);
  for (int word = 0; word < 16; ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) {
      value |= static_cast<uint32_t>(data_byte(chirp.frame, index, 4 * word + byte)) << (8 * byte);
    }
    top_->record_data[word] = value;
  }
}

void CubeBench::drive_memory() {
  // One 20 us stall of both write channels in every chirp period, at a fixed offset
  if (spec_.stall_per_chirp && cycle_ >= next_stall_) {
    stall_until_ = cycle_ + kStallCycles;
    ++stalls_;
    next_stall_ += spec_.chirp_period;
  }
  const bool stalled = cycle_ < stall_until_;
  top_->m_axi_awready = !stalled && chance(spec_.ready_rate);
  top_->m_axi_wready = !stalled && chance(spec_.ready_rate);

  top_->m_axi_bvalid = 0;
  if (!b_queue_.empty() && b_queue_.front().ready_cycle <= cycle_) {
    top_->m_axi_bvalid = 1;
    top_->m_axi_bid = b_queue_.front().id;
    top_->m_axi_bresp = b_queue_.front().resp;
  }
}

void CubeBench::write_byte(uint64_t addr, uint8_t value) {
  for (Frame& info : frames_) {
    const uint64_t mant_size = info.mant_count.size();
    if (addr >= info.mant_base && addr < info.mant_base + mant_size) {
      const uint64_t offset = addr - info.mant_base;
      const uint64_t index = offset / kRecordBytes;
      if (info.dropped) fail("write to dropped frame %u", info.number);
      if (++info.mant_count[offset] > 1) {
        fail("byte 0x%010" PRIx64 " of frame %u written twice", addr, info.number);
      }
      if (value != data_byte(info.number, index, static_cast<int>(offset % kRecordBytes))) {
        fail("byte 0x%010" PRIx64 " of frame %u has a wrong value", addr, info.number);
      }
      return;
    }
    if (addr >= info.exp_base && addr < info.exp_base + info.exp_count.size()) {
      const uint64_t index = addr - info.exp_base;
      if (info.dropped) fail("exponent write to dropped frame %u", info.number);
      if (++info.exp_count[index] > 1) {
        fail("exponent 0x%010" PRIx64 " of frame %u written twice", addr, info.number);
      }
      if (value != exponent_byte(info.number, index)) {
        fail("exponent 0x%010" PRIx64 " of frame %u has a wrong value", addr, info.number);
      }
      return;
    }
  }
  fail("write to 0x%010" PRIx64 " outside every plane", addr);
}

void CubeBench::apply_burst(const AddressBurst& burst, const std::vector<DataBeat>& beats) {
  const uint64_t bytes = (static_cast<uint64_t>(burst.len) + 1) << burst.size;
  if ((burst.addr & ~0xFFFull) != ((burst.addr + bytes - 1) & ~0xFFFull)) {
    fail("burst at 0x%010" PRIx64 " crosses 4 KB", burst.addr);
  }
  for (int beat = 0; beat <= burst.len; ++beat) {
    const DataBeat& data = beats[beat];
    if (data.last != (beat == burst.len)) fail("WLAST wrong on beat %d", beat);
    const uint64_t beat_addr = burst.addr + (static_cast<uint64_t>(beat) << burst.size);
    const uint64_t lane_base = beat_addr & ~static_cast<uint64_t>(kBeatBytes - 1);
    const uint64_t first_lane = beat_addr & (kBeatBytes - 1) & ~((1ull << burst.size) - 1);
    for (int lane = 0; lane < kBeatBytes; ++lane) {
      if (!((data.strb >> lane) & 1)) continue;
      if (lane < static_cast<int>(first_lane) || lane >= static_cast<int>(first_lane + (1 << burst.size))) {
        fail("strobe on lane %d outside a %d-byte transfer at 0x%010" PRIx64, lane,
             1 << burst.size, beat_addr);
        continue;
      }
      write_byte(lane_base + lane, static_cast<uint8_t>(data.words[lane / 4] >> (8 * (lane % 4))));
    }
  }
}

void CubeBench::reset_dut() {
  // The interconnect and memory share the core reset and drop what is in flight.
  top_->rst_n = 0;
  top_->eval();
  if (top_->m_axi_awvalid || top_->m_axi_wvalid || top_->chirp_ready || top_->record_ready) {
    fail("port active during reset");
  }
  for (int count = 0; count < 4; ++count) {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  issued_buffers_.clear();
  top_->rst_n = 1;
  top_->eval();
}

void CubeBench::sample_and_clock() {
  const bool chirp_take = top_->chirp_valid && top_->chirp_ready;
  const bool record_take = top_->record_valid && top_->record_ready;
  const bool aw_take = top_->m_axi_awvalid && top_->m_axi_awready;
  const bool w_take = top_->m_axi_wvalid && top_->m_axi_wready;
  const bool b_take = top_->m_axi_bvalid && top_->m_axi_bready;
  if (top_->record_valid && !top_->record_ready) {
    ++source_wait_cycles_;
    longest_wait_ = std::max(longest_wait_, ++current_wait_);
  } else {
    current_wait_ = 0;
  }

  if (aw_take) {
    if (top_->m_axi_awburst != 1) fail("burst type %d", top_->m_axi_awburst);
    if (top_->m_axi_awid != 0) fail("front-end write with ID %d", top_->m_axi_awid);
    // Fixed write attributes of the interface specification
    if (top_->m_axi_awlock != 0) fail("locked write");
    if (top_->m_axi_awcache != 0x3) fail("write cache attribute %d", top_->m_axi_awcache);
    if (top_->m_axi_awprot != 0) fail("write protection attribute %d", top_->m_axi_awprot);
    if (top_->m_axi_awqos != 0) fail("write QoS %d", top_->m_axi_awqos);
    aw_queue_.push_back({top_->m_axi_awaddr, top_->m_axi_awlen, top_->m_axi_awsize,
                         top_->m_axi_awid});
    ++bursts_;
    if (aborting_) ++bursts_after_abort_;
  }
  if (w_take) {
    DataBeat beat;
    for (int word = 0; word < 8; ++word) beat.words[word] = top_->m_axi_wdata[word];
    beat.strb = top_->m_axi_wstrb;
    beat.last = top_->m_axi_wlast;
    w_queue_.push_back(beat);
  }
  if (b_take) b_queue_.pop_front();

  // Events from the unit
  if (top_->done_valid) ++done_reports_;
  if (top_->drop_valid) ++drop_reports_;
  if (top_->frame_done) {
    const uint32_t number = top_->frame_number;
    if (number >= frames_.size() || frames_[number].dropped) {
      fail("frame done for frame %u that wrote nothing", number);
    } else {
      Frame& info = frames_[number];
      ++info.done_events;
      if (info.done_events > 1) fail("frame %u done twice", number);
      if (!info.partial) {
        const bool mant_complete = std::all_of(info.mant_count.begin(), info.mant_count.end(),
                                               [](uint8_t count) { return count == 1; });
        const bool exp_complete = std::all_of(info.exp_count.begin(), info.exp_count.end(),
                                              [](uint8_t count) { return count == 1; });
        if (!mant_complete || !exp_complete) {
          fail("frame %u done before all its writes were made", number);
        }
      }
    }
  }
  if (top_->axi_error) {
    if (top_->axi_error_client != 0) fail("AXI error from client %d", top_->axi_error_client);
    seen_errors_.push_back({top_->axi_error_resp, top_->axi_error_buffer != 0});
  }

  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  ++cycle_;

  // Source state
  if (chirp_take) {
    status_sent_ = true;
    record_index_in_chirp_ = 0;
    ++statuses_taken_;
    next_record_cycle_ = cycle_ + (spec_.record_gap ? spec_.record_gap : rng_() % 4);
  }
  if (record_take) {
    ++record_index_in_chirp_;
    next_record_cycle_ = std::max(next_record_cycle_, cycle_) +
                         (spec_.record_gap ? spec_.record_gap - 1 : rng_() % 4);
    if (record_index_in_chirp_ == records_per_chirp()) {
      status_sent_ = false;
      ++chirp_index_;
      chirp_available_ = spec_.chirp_period ? chirp_index_ * spec_.chirp_period : cycle_;
    }
  }

  // Memory: a burst is written once its address and all its beats are in
  while (!aw_queue_.empty() && w_queue_.size() > static_cast<size_t>(aw_queue_.front().len)) {
    const AddressBurst burst = aw_queue_.front();
    aw_queue_.pop_front();
    std::vector<DataBeat> beats(w_queue_.begin(), w_queue_.begin() + burst.len + 1);
    w_queue_.erase(w_queue_.begin(), w_queue_.begin() + burst.len + 1);
    apply_burst(burst, beats);

    bool buffer = false;
    for (const Frame& info : frames_) {
      if (burst.addr >= info.mant_base && burst.addr < info.exp_base + 0x8'0000'0000ull) {
        buffer = info.number & 1;
      }
    }
    const auto error = spec_.error_responses.find(responses_made_);
    const int resp = error == spec_.error_responses.end() ? 0 : error->second;
    if (resp >= 2) expected_errors_.push_back({resp, buffer});
    ++responses_made_;
    last_response_cycle_ = std::max(last_response_cycle_ + 1, cycle_ + 8 + rng_() % 40);
    b_queue_.push_back({burst.id, resp, last_response_cycle_, buffer});
  }
}

void CubeBench::final_checks() {
  if (chirp_index_ != chirps_.size()) {
    fail("source stopped at chirp %zu of %zu", chirp_index_, chirps_.size());
  }
  for (const Frame& info : frames_) {
    if (info.dropped || info.partial) continue;
    uint64_t missing = 0;
    for (uint8_t count : info.mant_count) missing += count == 0;
    for (uint8_t count : info.exp_count) missing += count == 0;
    if (missing) fail("frame %u misses %" PRIu64 " bytes", info.number, missing);
    if (info.done_events != 1) fail("frame %u done %d times", info.number, info.done_events);
  }
  if (done_reports_ + drop_reports_ != statuses_taken_) {
    fail("%" PRIu64 " chirps taken but %" PRIu64 " done and %" PRIu64 " dropped", statuses_taken_,
         done_reports_, drop_reports_);
  }
  if (spec_.abort_frame < 0 && drop_reports_ != 0) fail("chirps dropped without an abort");
  if (seen_errors_ != expected_errors_) {
    fail("%zu AXI errors reported, %zu expected", seen_errors_.size(), expected_errors_.size());
  }
  if (!top_->idle || top_->write_idle != 0xF) fail("unit not idle at the end");
  if (spec_.no_backpressure && source_wait_cycles_ != 0) {
    fail("records waited %" PRIu64 " cycles for the write buffer", source_wait_cycles_);
  }
  if (spec_.abort_frame >= 0 && !abort_done_) fail("abort never completed");
  if (spec_.abort_frame >= 0 && bursts_after_abort_ > 4) {
    fail("%" PRIu64 " bursts issued after the abort began", bursts_after_abort_);
  }
  if (spec_.reset_frame >= 0 && !reset_done_) fail("reset never applied");
  std::printf("  %" PRIu64 " cycles, %" PRIu64 " bursts, %" PRIu64 " stalls, %" PRIu64
              " chirps done, %" PRIu64 " dropped, %zu AXI errors, source waited %" PRIu64
              " cycles (longest %" PRIu64 ")\n",
              cycle_, bursts_, stalls_, done_reports_, drop_reports_, seen_errors_.size(),
              source_wait_cycles_, longest_wait_);
}

int CubeBench::run() {
  build_plan();
  // Start with reset released so that its assertion is an edge the flops see.
  top_->clk = 0;
  top_->rst_n = 1;
  top_->seq_fe_flush = 0;
  top_->seq_fe_abort = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  for (int count = 0; count < 4; ++count) {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }
  top_->rst_n = 1;
  top_->eval();
  next_stall_ = spec_.stall_offset;

  const uint64_t limit = spec_.chirp_period ? 50'000'000 : 2'000'000;
  while (errors_ == 0 && cycle_ < limit) {
    const bool source_done = chirp_index_ >= chirps_.size();
    if (source_done && top_->idle && b_queue_.empty() && aw_queue_.empty()) break;

    // Abort: flush held until the unit reports idle, as ctg_seq does
    if (spec_.abort_frame >= 0 && !abort_done_ && !aborting_ && chirp_index_ < chirps_.size() &&
        chirps_[chirp_index_].frame == static_cast<uint32_t>(spec_.abort_frame) &&
        chirps_[chirp_index_].loop == 1 && status_sent_ && record_index_in_chirp_ == 1) {
      aborting_ = true;
      abort_cycle_ = cycle_;
      // Records still in the write buffer are discarded with the frame in progress.
      for (Frame& info : frames_) {
        if (info.done_events == 0 && !info.dropped &&
            info.number <= static_cast<uint32_t>(spec_.abort_frame)) {
          info.partial = true;
        }
      }
    }
    if (aborting_ && !status_sent_) {
      // The record source finishes the chirp it has begun and sends nothing more of the frame.
      while (chirp_index_ < chirps_.size() &&
             chirps_[chirp_index_].frame == static_cast<uint32_t>(spec_.abort_frame)) {
        ++chirp_index_;
      }
      chirp_available_ = cycle_;
    }
    if (aborting_ && !status_sent_ && cycle_ > abort_cycle_ + 8 && top_->idle) {
      aborting_ = false;
      abort_done_ = true;
    }
    top_->seq_fe_flush = aborting_;
    top_->seq_fe_abort = aborting_;

    // Core reset while bursts are in flight
    if (spec_.reset_frame >= 0 && !reset_done_ && chirp_index_ < chirps_.size() &&
        chirps_[chirp_index_].frame == static_cast<uint32_t>(spec_.reset_frame) &&
        chirps_[chirp_index_].loop == 1 && !b_queue_.empty()) {
      for (Frame& info : frames_) {
        if (info.done_events == 0 && !info.dropped && info.number <= chirps_[chirp_index_].frame) {
          info.partial = true;
        }
      }
      reset_dut();
      reset_done_ = true;
      while (chirp_index_ < chirps_.size() &&
             chirps_[chirp_index_].frame == static_cast<uint32_t>(spec_.reset_frame)) {
        ++chirp_index_;
      }
      status_sent_ = false;
      chirp_available_ = cycle_;
      statuses_taken_ = done_reports_ + drop_reports_;
    }

    drive_source();
    drive_memory();
    top_->eval();
    sample_and_clock();
  }
  if (cycle_ >= limit) {
    fail("time limit reached at chirp %zu of %zu (status sent %d, aborting %d, idle %d)",
         chirp_index_, chirps_.size(), status_sent_, aborting_, top_->idle);
  }
  if (errors_ == 0) final_checks();
  top_->final();
  return errors_;
}

std::string plus_arg(VerilatedContext& context, const char* name, const char* fallback) {
  const std::string key = std::string(name) + "=";
  const std::string match = context.commandArgsPlusMatch(key.c_str());
  if (match.empty()) return fallback;
  return match.substr(key.size() + 1);
}

}  // namespace

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const std::string test = plus_arg(*context, "test", "small");
  const uint32_t seed = static_cast<uint32_t>(std::stoul(plus_arg(*context, "seed", "1")));

  TestSpec spec{};
  spec.name = test;
  spec.abort_frame = -1;
  spec.reset_frame = -1;
  if (test == "small" || test == "abort" || test == "reset") {
    spec.slots = 2;
    spec.log2_chirps = 4;
    spec.bins = 8;
    spec.frames = 8;
    spec.ready_rate = 0.6;
    if (test == "small") {
      spec.dropped = {3};
      spec.error_responses = {{50, 2}, {333, 3}};
    }
    if (test == "abort") spec.abort_frame = 2;
    if (test == "reset") spec.reset_frame = 2;
  } else if (test == "medium") {
    spec.slots = 3;
    spec.log2_chirps = 5;
    spec.bins = 64;
    spec.frames = 3;
    spec.ready_rate = 0.8;
    spec.dropped = {1};
  } else if (test == "default_stall") {
    // Default sizes: 12 slots, 64 loops, 512 bins, one 20 us write stall per chirp
    spec.slots = 12;
    spec.log2_chirps = 6;
    spec.bins = 512;
    spec.frames = 1;
    spec.ready_rate = 1.0;
    spec.record_gap = 16;
    spec.chirp_period = kChirpPeriod;
    spec.stall_per_chirp = true;
    spec.no_backpressure = true;
    spec.stall_offset = std::stoull(plus_arg(*context, "stall_offset", "0")) % kChirpPeriod;
  } else {
    std::printf("unknown test %s\n", test.c_str());
    return 1;
  }

  CubeBench bench(*context, spec, seed);
  const int errors = bench.run();
  std::printf("cube %s seed %u: %s\n", test.c_str(), seed, errors == 0 ? "pass" : "fail");
  return errors == 0 ? 0 : 1;
}
