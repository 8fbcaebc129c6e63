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

// One buffer's 40-bit base in a packed pair of bases
void set_base(VlWide<3>& pair, int buffer, uint64_t base) {
  for (int bit = 0; bit < 40; ++bit) {
    const int position = 40 * buffer + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((base >> bit) & 1) {
      pair[position / 32] |= mask;
    } else {
      pair[position / 32] &= ~mask;
    }
  }
}

struct TestSpec {
  std::string name;
  int slots;
  int log2_chirps;
  int bins;  // R, two bins per record
  int frames;
  std::set<uint32_t> dropped;  // planned, or expected with scheduled starts
  std::map<uint64_t, int> error_responses;  // response number to BRESP
  double ready_rate;
  uint64_t record_gap;    // 0 for random gaps of 0 to 3 cycles
  uint64_t chirp_period;  // 0 for back-to-back chirps
  bool stall_per_chirp;
  uint64_t stall_offset;  // stall start within the chirp period
  bool stall_random;      // a new random offset in every period
  bool no_backpressure;
  int abort_frame;  // -1 for none
  int reset_frame;  // -1 for none
  int list_bursts;  // detection-list bursts offered alongside the front end
  uint32_t generation;
  // Frame starts on a fixed grid, as the timing engine makes them, with each frame taking its
  // buffer or being dropped at its start. The chirps follow at their own pace and can fall
  // far behind the starts.
  uint64_t frame_period;   // 0: each frame starts with its first chirp
  uint64_t chirp_spacing;  // chirp i of a frame is available i spacings after its start
  uint64_t write_stall_begin;
  uint64_t write_stall_end;
  uint64_t source_pause_begin;  // no chirp status offered in this window
  uint64_t source_pause_end;
  uint64_t keep_until;  // a buffer whose frame is done stays held until this cycle
  bool need_late_owner_chirp;   // an owner's chirp after a later frame of its buffer was dropped
  bool need_two_dropped;        // two dropped frames of one buffer with chirps still to come
  bool need_retaken_straggler;  // a dropped frame's chirp after a later frame took its buffer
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
  void drive_list();
  void set_buffer(int buffer, uint32_t frame);
  uint64_t frame_start_cycle(uint32_t frame) const { return 100 + frame * spec_.frame_period; }
  void start_frame(uint32_t frame);
  void note_chirp_taken(const Chirp& chirp);
  void set_owner(int buffer, bool writing, uint32_t frame);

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

  // Scheduled frame starts
  uint32_t next_start_ = 0;
  int drop_pending_ = -1;  // frame whose drop goes out in the next cycle
  bool writing_[2] = {false, false};
  bool owned_[2] = {false, false};
  uint32_t owner_[2] = {0, 0};
  std::set<uint32_t> dropped_seen_;
  uint64_t late_owner_chirps_ = 0;
  uint64_t retaken_stragglers_ = 0;
  int most_dropped_pending_ = 0;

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

  // Detection-list client running alongside
  int list_sent_ = 0;
  int list_beats_left_ = 0;
  std::deque<std::vector<uint32_t>> list_pending_w_;
  std::map<uint64_t, uint8_t> list_expected_;
  std::map<uint64_t, int> list_written_;
  uint64_t list_bursts_seen_ = 0;
  uint64_t list_grants_waiting_ = 0;  // list bursts taken while a front-end burst was queued
};

constexpr uint64_t kListBase = 0x70'0000'0000ull;

void CubeBench::drive_list() {
  if (!top_->list_aw_valid && list_sent_ < spec_.list_bursts && chance(0.05)) {
    const uint64_t addr = kListBase + 256ull * list_sent_;
    const int beats = 1 + static_cast<int>(rng_() % 8);
    top_->list_aw_valid = 1;
    top_->list_aw_addr = addr;
    top_->list_aw_len = beats - 1;
    std::vector<uint32_t> words;
    for (int beat = 0; beat < beats; ++beat) {
      for (int word = 0; word < 8; ++word) {
        const uint32_t value = static_cast<uint32_t>(rng_());
        words.push_back(value);
        for (int byte = 0; byte < 4; ++byte) {
          list_expected_[addr + 32 * beat + 4 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
        }
      }
    }
    list_pending_w_.push_back(words);
    ++list_sent_;
  }
  if (!top_->list_w_valid && !list_pending_w_.empty() && chance(0.5)) {
    const std::vector<uint32_t>& words = list_pending_w_.front();
    if (list_beats_left_ == 0) list_beats_left_ = static_cast<int>(words.size() / 8);
    top_->list_w_valid = 1;
    for (int word = 0; word < 8; ++word) top_->list_w_data[word] = words[word];
    top_->list_w_last = list_beats_left_ == 1;
  }
}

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
    info.dropped = !spec_.frame_period && spec_.dropped.count(info.number) != 0;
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

// The buffer's sizes and the bases of the frame that takes it
void CubeBench::set_buffer(int buffer, uint32_t frame) {
  const Frame& info = frames_[frame];
  top_->cfg_num_slots = (top_->cfg_num_slots & ~(0xFu << (4 * buffer))) |
                        (static_cast<uint32_t>(spec_.slots) << (4 * buffer));
  top_->cfg_log2_chirps = (top_->cfg_log2_chirps & ~(0xFu << (4 * buffer))) |
                          (static_cast<uint32_t>(spec_.log2_chirps) << (4 * buffer));
  set_base(top_->cfg_mant_base, buffer, info.mant_base);
  set_base(top_->cfg_exp_base, buffer, info.exp_base);
  cfg_set_[buffer] = true;
  cfg_frame_[buffer] = frame;
}

// The frame that writes a buffer, as ctg_seq names it to the unit
void CubeBench::set_owner(int buffer, bool writing, uint32_t frame) {
  writing_[buffer] = writing;
  top_->owner_writing = (top_->owner_writing & ~(1u << buffer)) | (uint32_t{writing} << buffer);
  if (!writing) return;
  owned_[buffer] = true;
  owner_[buffer] = frame;
  const int shift = 32 * buffer;
  top_->owner_frame = (top_->owner_frame & ~(0xFFFF'FFFFull << shift)) |
                      (static_cast<uint64_t>(frame) << shift);
  top_->owner_gen =
      (top_->owner_gen & ~(0xFFu << (8 * buffer))) | (spec_.generation << (8 * buffer));
}

// A frame takes its buffer when the buffer is free, as ctg_seq decides at the first ramp
// start, and is dropped otherwise.
void CubeBench::start_frame(uint32_t frame) {
  const int buffer = frame & 1;
  const bool held = writing_[buffer] || (owned_[buffer] && cycle_ < spec_.keep_until);
  if (held) {
    frames_[frame].dropped = true;
    dropped_seen_.insert(frame);
    drop_pending_ = static_cast<int>(frame);
    // Dropped frames of this buffer whose chirps are still to come, this one included
    const uint32_t source_frame =
        chirp_index_ < chirps_.size() ? chirps_[chirp_index_].frame : frames_.size();
    int pending = 0;
    for (uint32_t earlier : dropped_seen_) {
      pending += (earlier & 1) == static_cast<uint32_t>(buffer) && earlier >= source_frame;
    }
    most_dropped_pending_ = std::max(most_dropped_pending_, pending);
    return;
  }
  set_buffer(buffer, frame);
  set_owner(buffer, true, frame);
}

void CubeBench::note_chirp_taken(const Chirp& chirp) {
  const int buffer = chirp.frame & 1;
  if (frames_[chirp.frame].dropped) {
    if (owned_[buffer] && owner_[buffer] > chirp.frame) ++retaken_stragglers_;
    return;
  }
  for (uint32_t later : dropped_seen_) {
    if ((later & 1) == static_cast<uint32_t>(buffer) && later > chirp.frame) {
      ++late_owner_chirps_;
      break;
    }
  }
}

void CubeBench::drive_source() {
  top_->chirp_valid = 0;
  top_->record_valid = 0;
  top_->seq_cube_drop = 0;
  if (drop_pending_ >= 0) {
    top_->seq_cube_drop = 1;
    top_->seq_cube_drop_frame = static_cast<uint32_t>(drop_pending_);
    top_->seq_cube_drop_gen = spec_.generation;
    drop_pending_ = -1;
  }
  if (chirp_index_ >= chirps_.size()) return;
  const Chirp& chirp = chirps_[chirp_index_];
  const int buffer = chirp.frame & 1;

  if (!status_sent_ && spec_.frame_period) {
    const uint64_t order = static_cast<uint64_t>(chirp.loop) * spec_.slots + chirp.slot;
    if (next_start_ <= chirp.frame) return;
    if (cycle_ < frame_start_cycle(chirp.frame) + 64 + order * spec_.chirp_spacing) return;
    if (cycle_ >= spec_.source_pause_begin && cycle_ < spec_.source_pause_end) return;
    top_->chirp_valid = 1;
    top_->chirp_frame = chirp.frame;
    top_->chirp_loop = chirp.loop;
    top_->chirp_slot = chirp.slot;
    top_->chirp_first_of_frame = chirp.first;
    top_->chirp_last_of_frame = chirp.last;
    return;
  }

  if (!status_sent_) {
    // Upstream units hold new chirps back while an abort flush is in progress.
    if (aborting_) return;
    if (cycle_ < chirp_available_ || !frame_may_start(chirp.frame)) return;
    if (chirp.first) {
      if (frames_[chirp.frame].dropped && !drop_sent_.count(chirp.frame)) {
        top_->seq_cube_drop = 1;
        top_->seq_cube_drop_frame = chirp.frame;
        top_->seq_cube_drop_gen = spec_.generation;
        drop_sent_.insert(chirp.frame);
        return;
      }
      if (!frames_[chirp.frame].dropped &&
          (!cfg_set_[buffer] || cfg_frame_[buffer] != chirp.frame)) {
        set_buffer(buffer, chirp.frame);
        set_owner(buffer, true, chirp.frame);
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
    stall_until_ = std::max(stall_until_, cycle_ + kStallCycles);
    ++stalls_;
    if (spec_.stall_random) {
      const uint64_t period = cycle_ / spec_.chirp_period + 1;
      next_stall_ = period * spec_.chirp_period + rng_() % spec_.chirp_period;
    } else {
      next_stall_ += spec_.chirp_period;
    }
  }
  const bool stalled = cycle_ < stall_until_ ||
                       (cycle_ >= spec_.write_stall_begin && cycle_ < spec_.write_stall_end);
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
  const auto list = list_expected_.find(addr);
  if (list != list_expected_.end()) {
    if (++list_written_[addr] > 1) fail("list byte 0x%010" PRIx64 " written twice", addr);
    if (list->second != value) fail("list byte 0x%010" PRIx64 " has a wrong value", addr);
    return;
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
  const bool list_aw_take = top_->list_aw_valid && top_->list_aw_ready;
  const bool list_w_take = top_->list_w_valid && top_->list_w_ready;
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
    if (top_->m_axi_awid == 2 && spec_.list_bursts > 0) {
      ++list_bursts_seen_;
    } else if (top_->m_axi_awid != 0) {
      fail("front-end write with ID %d", top_->m_axi_awid);
    }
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
      if (writing_[number & 1] && owner_[number & 1] == number) set_owner(number & 1, false, 0);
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

  // List client state
  if (list_aw_take) top_->list_aw_valid = 0;
  if (list_w_take) {
    top_->list_w_valid = 0;
    if (--list_beats_left_ == 0) {
      list_pending_w_.pop_front();
    } else {
      std::vector<uint32_t>& words = list_pending_w_.front();
      words.erase(words.begin(), words.begin() + 8);
    }
  }

  // Source state
  if (chirp_take) {
    note_chirp_taken(chirps_[chirp_index_]);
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
  if (list_sent_ != spec_.list_bursts || !list_pending_w_.empty()) fail("list bursts not all sent");
  for (const auto& entry : list_expected_) {
    if (!list_written_.count(entry.first)) {
      fail("list byte 0x%010" PRIx64 " never written", entry.first);
      break;
    }
  }
  if (spec_.no_backpressure && source_wait_cycles_ != 0) {
    fail("records waited %" PRIu64 " cycles for the write buffer", source_wait_cycles_);
  }
  if (spec_.abort_frame >= 0 && !abort_done_) fail("abort never completed");
  if (spec_.abort_frame >= 0 && bursts_after_abort_ > 4) {
    fail("%" PRIu64 " bursts issued after the abort began", bursts_after_abort_);
  }
  if (spec_.reset_frame >= 0 && !reset_done_) fail("reset never applied");
  if (spec_.frame_period) {
    std::string seen;
    for (uint32_t frame : dropped_seen_) seen += " " + std::to_string(frame);
    std::printf("  dropped frames:%s, %" PRIu64 " owner chirps after a later drop, at most %d"
                " dropped frames of one buffer pending, %" PRIu64 " dropped chirps after a"
                " retake\n",
                seen.c_str(), late_owner_chirps_, most_dropped_pending_, retaken_stragglers_);
    if (dropped_seen_ != spec_.dropped) fail("dropped frames differ from the plan");
    if (spec_.need_late_owner_chirp && late_owner_chirps_ == 0) {
      fail("no chirp of a buffer's owner came after a later frame of the buffer was dropped");
    }
    if (spec_.need_two_dropped && most_dropped_pending_ < 2) {
      fail("never two dropped frames of one buffer with chirps to come");
    }
    if (spec_.need_retaken_straggler && retaken_stragglers_ == 0) {
      fail("no chirp of a dropped frame came after a later frame took its buffer");
    }
  }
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
  top_->seq_be_abort = 0;
  top_->seq_cube_drop_gen = 0;
  top_->seq_cube_committed = spec_.generation;
  top_->chirp_generation = spec_.generation;
  top_->owner_writing = 0;
  top_->owner_frame = 0;
  top_->owner_gen = 0;
  top_->rd_req_valid = 0;
  top_->rd_req_angle = 0;
  top_->wb_valid = 0;
  top_->list_aw_valid = 0;
  top_->list_w_valid = 0;
  top_->m_axi_arready = 0;
  top_->m_axi_rvalid = 0;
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
    const bool source_done = chirp_index_ >= chirps_.size() && drop_pending_ < 0 &&
                             list_sent_ >= spec_.list_bursts &&
                             list_pending_w_.empty() && !top_->list_aw_valid && !top_->list_w_valid;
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
      // Frames cut by the abort end as aborted and leave their buffers.
      for (int buffer = 0; buffer < 2; ++buffer) {
        if (writing_[buffer] && frames_[owner_[buffer]].partial) set_owner(buffer, false, 0);
      }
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
      set_owner(0, false, 0);
      set_owner(1, false, 0);
      while (chirp_index_ < chirps_.size() &&
             chirps_[chirp_index_].frame == static_cast<uint32_t>(spec_.reset_frame)) {
        ++chirp_index_;
      }
      status_sent_ = false;
      chirp_available_ = cycle_;
      statuses_taken_ = done_reports_ + drop_reports_;
    }

    if (spec_.frame_period && next_start_ < frames_.size() &&
        cycle_ >= frame_start_cycle(next_start_)) {
      start_frame(next_start_++);
    }

    drive_source();
    drive_list();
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


// BACK-END CLIENTS: reads, Doppler write-back and list writes against a memory model

struct ReadRequest {
  int buffer, exponent, pair, slot, loop, half, beats;
};

struct ReadBurst {
  uint64_t addr;
  int len;
  uint64_t ready_cycle;
  int error_beat;  // -1 for none
};

struct BackendSpec {
  std::string name;
  int slots;
  int log2_chirps;
  int pairs;
  int reads;
  int write_backs;
  int list_bursts;
  double ready_rate;
  bool abort;
  bool errors;
  bool angle;  // requests on the angle-fetch port
};

class BackendBench {
 public:
  BackendBench(VerilatedContext& context, const BackendSpec& spec, uint32_t seed)
      : top_(new Vctg_cube_tb{&context}), spec_(spec), rng_(seed) {}
  int run();

 private:
  static constexpr uint64_t kMant[2] = {0x10'0000'0000ull, 0x20'0000'0000ull};
  static constexpr uint64_t kExp[2] = {0x18'0000'0000ull, 0x28'0000'0000ull};
  static constexpr uint64_t kList = 0x30'0000'0000ull;

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }
  uint64_t index(int pair, int slot, int loop) const {
    return ((static_cast<uint64_t>(pair) * spec_.slots + slot) << spec_.log2_chirps) + loop;
  }
  static uint32_t memory_word(uint64_t beat_addr, int word) {
    return static_cast<uint32_t>(mix(beat_addr * 8 + word));
  }
  void set_config();
  void drive();
  void clock();
  void store(uint64_t addr, uint8_t value);

  std::unique_ptr<Vctg_cube_tb> top_;
  BackendSpec spec_;
  std::mt19937_64 rng_;
  int errors_ = 0;
  uint64_t cycle_ = 0;

  // Reads
  std::deque<ReadRequest> read_plan_;
  std::deque<std::pair<uint64_t, bool>> expected_beats_;  // address, last of request
  std::deque<ReadBurst> read_bursts_;
  std::deque<bool> beat_errors_;  // per read beat, in return order
  uint64_t error_beats_returned_ = 0;
  int reads_outstanding_ = 0;
  int max_reads_outstanding_ = 0;
  uint64_t beats_checked_ = 0;
  uint64_t read_bursts_seen_ = 0;
  uint64_t error_beats_ = 0;
  uint64_t read_error_events_ = 0;
  bool abort_active_ = false;
  bool abort_done_ = false;
  uint64_t abort_start_ = 0;
  uint64_t ar_after_abort_ = 0;

  // Writes
  int wb_sent_ = 0;
  int list_sent_ = 0;
  int list_beats_left_ = 0;
  std::deque<std::pair<uint64_t, int>> list_pending_aw_;
  std::deque<std::vector<uint32_t>> list_pending_w_;
  std::map<uint64_t, uint8_t> expected_bytes_;
  std::map<uint64_t, int> written_bytes_;
  std::deque<AddressBurst> aw_queue_;
  std::deque<DataBeat> w_queue_;
  std::deque<Response> b_queue_;
  uint64_t write_bursts_[4] = {0, 0, 0, 0};
  uint32_t wb_data_[16];
};

constexpr uint64_t BackendBench::kMant[2];
constexpr uint64_t BackendBench::kExp[2];

void BackendBench::fail(const char* format, ...) {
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

void BackendBench::set_config() {
  top_->cfg_num_slots = static_cast<uint32_t>(spec_.slots) * 0x11u;
  top_->cfg_log2_chirps = static_cast<uint32_t>(spec_.log2_chirps) * 0x11u;
  for (int b = 0; b < 2; ++b) {
    set_base(top_->cfg_mant_base, b, kMant[b]);
    set_base(top_->cfg_exp_base, b, kExp[b]);
  }
}

void BackendBench::store(uint64_t addr, uint8_t value) {
  if (++written_bytes_[addr] > 1) fail("byte 0x%010" PRIx64 " written twice", addr);
  const auto expected = expected_bytes_.find(addr);
  if (expected == expected_bytes_.end()) {
    fail("unexpected write to 0x%010" PRIx64, addr);
  } else if (expected->second != value) {
    fail("byte 0x%010" PRIx64 " is 0x%02x, expected 0x%02x", addr, value, expected->second);
  }
}

void BackendBench::drive() {
  // Read requests, held until taken
  if (!top_->rd_req_valid && !read_plan_.empty() && !abort_active_ && chance(0.3)) {
    const ReadRequest& request = read_plan_.front();
    top_->rd_req_valid = 1;
    top_->rd_req_angle = spec_.angle;
    top_->rd_req_buffer = request.buffer;
    top_->rd_req_exponent_plane = request.exponent;
    top_->rd_req_pair = request.pair;
    top_->rd_req_slot = request.slot;
    top_->rd_req_loop = request.loop;
    top_->rd_req_half = request.half;
    top_->rd_req_beats = request.beats;
  }

  // Write-back records
  if (!top_->wb_valid && wb_sent_ < spec_.write_backs && !abort_active_ && chance(0.2)) {
    top_->wb_valid = 1;
    // Every record once, in the order the Doppler unit writes a segment
    const int loops = 1 << spec_.log2_chirps;
    top_->wb_buffer = wb_sent_ & 1;
    top_->wb_loop = (wb_sent_ / 2) % loops;
    top_->wb_slot = (wb_sent_ / 2 / loops) % spec_.slots;
    top_->wb_pair = spec_.pairs - 1 - (wb_sent_ / 2 / loops / spec_.slots) % spec_.pairs;
    top_->wb_exponents = rng_() & 0xFF;
    for (int word = 0; word < 16; ++word) top_->wb_data[word] = static_cast<uint32_t>(rng_());
  }

  // List bursts: address and data offered independently
  if (!top_->list_aw_valid && list_sent_ < spec_.list_bursts && !abort_active_ && chance(0.2)) {
    const int len = rng_() % 8;
    uint64_t addr = kList + 32 * static_cast<uint64_t>(list_sent_) * 8;
    const uint64_t page_end = (addr | 0xFFF) + 1;
    const int fits = static_cast<int>((page_end - addr) / 32);
    const int beats = std::min(len + 1, fits);
    top_->list_aw_valid = 1;
    top_->list_aw_addr = addr;
    top_->list_aw_len = beats - 1;
    std::vector<uint32_t> words;
    for (int beat = 0; beat < beats; ++beat) {
      for (int word = 0; word < 8; ++word) {
        const uint32_t value = static_cast<uint32_t>(rng_());
        words.push_back(value);
        for (int byte = 0; byte < 4; ++byte) {
          expected_bytes_[addr + 32 * beat + 4 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
        }
      }
    }
    list_pending_w_.push_back(words);
    ++list_sent_;
  }
  if (!top_->list_w_valid && !list_pending_w_.empty() && chance(0.5)) {
    std::vector<uint32_t>& words = list_pending_w_.front();
    if (list_beats_left_ == 0) list_beats_left_ = static_cast<int>(words.size() / 8);
    top_->list_w_valid = 1;
    for (int word = 0; word < 8; ++word) top_->list_w_data[word] = words[word];
    top_->list_w_last = list_beats_left_ == 1;
  }

  // Memory
  top_->m_axi_awready = chance(spec_.ready_rate);
  top_->m_axi_wready = chance(spec_.ready_rate);
  top_->m_axi_arready = chance(spec_.ready_rate);
  top_->m_axi_bvalid = 0;
  if (!b_queue_.empty() && b_queue_.front().ready_cycle <= cycle_) {
    top_->m_axi_bvalid = 1;
    top_->m_axi_bid = b_queue_.front().id;
    top_->m_axi_bresp = b_queue_.front().resp;
  }
  top_->m_axi_rvalid = 0;
  if (!read_bursts_.empty() && read_bursts_.front().ready_cycle <= cycle_ && chance(0.8)) {
    const ReadBurst& burst = read_bursts_.front();
    const uint64_t beat_addr = burst.addr;
    top_->m_axi_rvalid = 1;
    top_->m_axi_rlast = burst.len == 0;
    const bool error = burst.error_beat == 0;
    top_->m_axi_rresp = error ? 2 + (rng_() & 1) : 0;
    for (int word = 0; word < 8; ++word) top_->m_axi_rdata[word] = memory_word(beat_addr, word);
  }
}

void BackendBench::clock() {
  const bool rd_take = top_->rd_req_valid && top_->rd_req_ready;
  const bool wb_take = top_->wb_valid && top_->wb_ready;
  const bool list_aw_take = top_->list_aw_valid && top_->list_aw_ready;
  const bool list_w_take = top_->list_w_valid && top_->list_w_ready;
  const bool ar_take = top_->m_axi_arvalid && top_->m_axi_arready;
  const bool r_take = top_->m_axi_rvalid && top_->m_axi_rready;
  const bool aw_take = top_->m_axi_awvalid && top_->m_axi_awready;
  const bool w_take = top_->m_axi_wvalid && top_->m_axi_wready;
  const bool b_take = top_->m_axi_bvalid && top_->m_axi_bready;

  if (rd_take) {
    const ReadRequest request = read_plan_.front();
    read_plan_.pop_front();
    const uint64_t record = index(request.pair, request.slot, request.loop);
    const uint64_t start = request.exponent ? ((kExp[request.buffer] + record) & ~31ull)
                                            : kMant[request.buffer] + 64 * record + 32 * request.half;
    for (int beat = 0; beat < request.beats; ++beat) {
      expected_beats_.push_back({start + 32ull * beat, beat == request.beats - 1});
    }
  }
  if (wb_take) {
    const uint64_t record = index(top_->wb_pair, top_->wb_slot, top_->wb_loop);
    const int buffer = top_->wb_buffer;
    for (int byte = 0; byte < 64; ++byte) {
      expected_bytes_[kMant[buffer] + 64 * record + byte] =
          static_cast<uint8_t>(top_->wb_data[byte / 4] >> (8 * (byte % 4)));
    }
    expected_bytes_[kExp[buffer] + record] = top_->wb_exponents;
    ++wb_sent_;
  }
  if (list_w_take) {
    --list_beats_left_;
    if (list_beats_left_ == 0) {
      list_pending_w_.pop_front();
    } else {
      std::vector<uint32_t>& words = list_pending_w_.front();
      words.erase(words.begin(), words.begin() + 8);
    }
  }
  if (ar_take) {
    const uint64_t addr = top_->m_axi_araddr;
    const int len = top_->m_axi_arlen;
    if (len > 7) fail("read burst of %d beats", len + 1);
    if ((addr & 31) != 0) fail("read at 0x%010" PRIx64 " not on a beat", addr);
    if ((addr >> 12) != ((addr + 32ull * (len + 1) - 1) >> 12)) {
      fail("read at 0x%010" PRIx64 " crosses 4 KB", addr);
    }
    if (top_->m_axi_arsize != 5 || top_->m_axi_arid != 0) fail("read size or ID wrong");
    if (abort_active_ && cycle_ > abort_start_ + 1) ++ar_after_abort_;
    ++reads_outstanding_;
    max_reads_outstanding_ = std::max(max_reads_outstanding_, reads_outstanding_);
    ++read_bursts_seen_;
    int error_beat = -1;
    if (spec_.errors && chance(0.05)) error_beat = static_cast<int>(rng_() % (len + 1));
    const uint64_t ready = cycle_ + 20 + rng_() % 100;
    for (int beat = 0; beat <= len; ++beat) {
      read_bursts_.push_back({addr + 32ull * beat, len - beat, ready, error_beat == beat ? 0 : -1});
    }
  }
  if (r_take) {
    beat_errors_.push_back(top_->m_axi_rresp >= 2);
    if (top_->m_axi_rresp >= 2) ++error_beats_returned_;
    if (read_bursts_.front().len == 0) --reads_outstanding_;
    read_bursts_.pop_front();
  }
  if (top_->rd_beat_valid) {
    const bool error = !beat_errors_.empty() && beat_errors_.front();
    if (beat_errors_.empty()) fail("beat delivered without read data");
    if (!beat_errors_.empty()) beat_errors_.pop_front();
    if (abort_active_) {
      // Beats of requests cut by the abort are still delivered and are not checked.
    } else if (expected_beats_.empty()) {
      fail("read beat without a request");
    } else {
      const auto expected = expected_beats_.front();
      expected_beats_.pop_front();
      if (top_->rd_beat_angle != spec_.angle) fail("beat delivered to the wrong client");
      if (top_->rd_beat_last != expected.second) fail("last flag wrong at 0x%010" PRIx64, expected.first);
      if (top_->rd_beat_error != error) fail("error flag wrong at 0x%010" PRIx64, expected.first);
      for (int word = 0; word < 8; ++word) {
        const uint32_t want = error ? 0 : memory_word(expected.first, word);
        if (top_->rd_beat_data[word] != want) {
          fail("read data wrong at 0x%010" PRIx64 " word %d", expected.first, word);
          break;
        }
      }
      if (error) ++error_beats_;
      ++beats_checked_;
    }
  }
  if (top_->read_error) {
    ++read_error_events_;
    if (top_->read_error_angle != spec_.angle) fail("read error reported for the wrong client");
  }
  if (aw_take) {
    aw_queue_.push_back({top_->m_axi_awaddr, top_->m_axi_awlen, top_->m_axi_awsize, top_->m_axi_awid});
    if (top_->m_axi_awid < 4) ++write_bursts_[top_->m_axi_awid];
  }
  if (w_take) {
    DataBeat beat;
    for (int word = 0; word < 8; ++word) beat.words[word] = top_->m_axi_wdata[word];
    beat.strb = top_->m_axi_wstrb;
    beat.last = top_->m_axi_wlast;
    w_queue_.push_back(beat);
  }
  if (b_take) b_queue_.pop_front();

  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  ++cycle_;

  if (rd_take) top_->rd_req_valid = 0;
  if (wb_take) top_->wb_valid = 0;
  if (list_aw_take) top_->list_aw_valid = 0;
  if (list_w_take) top_->list_w_valid = 0;

  while (!aw_queue_.empty() && w_queue_.size() > static_cast<size_t>(aw_queue_.front().len)) {
    const AddressBurst burst = aw_queue_.front();
    aw_queue_.pop_front();
    for (int beat = 0; beat <= burst.len; ++beat) {
      const DataBeat& data = w_queue_[beat];
      if (data.last != (beat == burst.len)) fail("WLAST wrong on beat %d", beat);
      const uint64_t beat_addr = burst.addr + (static_cast<uint64_t>(beat) << burst.size);
      const uint64_t lane_base = beat_addr & ~31ull;
      for (int lane = 0; lane < 32; ++lane) {
        if ((data.strb >> lane) & 1) {
          store(lane_base + lane, static_cast<uint8_t>(data.words[lane / 4] >> (8 * (lane % 4))));
        }
      }
    }
    w_queue_.erase(w_queue_.begin(), w_queue_.begin() + burst.len + 1);
    b_queue_.push_back({burst.id, 0, cycle_ + 5 + rng_() % 40, false});
  }
}

int BackendBench::run() {
  top_->clk = 0;
  top_->rst_n = 1;
  top_->seq_fe_flush = 0;
  top_->seq_fe_abort = 0;
  top_->seq_be_abort = 0;
  top_->seq_cube_drop = 0;
  top_->seq_cube_drop_gen = 0;
  top_->seq_cube_committed = 0;
  top_->chirp_generation = 0;
  top_->owner_writing = 0;
  top_->chirp_valid = 0;
  top_->record_valid = 0;
  top_->rd_req_valid = 0;
  top_->rd_req_angle = 0;
  top_->wb_valid = 0;
  top_->list_aw_valid = 0;
  top_->list_w_valid = 0;
  top_->m_axi_rvalid = 0;
  top_->m_axi_bvalid = 0;
  set_config();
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

  // Requests over the whole cube, some starting just short of a 4 KB boundary
  const int loops = 1 << spec_.log2_chirps;
  for (int request = 0; request < spec_.reads; ++request) {
    ReadRequest r{};
    r.buffer = rng_() & 1;
    r.exponent = chance(0.3);
    r.pair = rng_() % spec_.pairs;
    r.slot = rng_() % spec_.slots;
    r.loop = rng_() % loops;
    r.half = r.exponent ? 0 : rng_() & 1;
    r.beats = 1 + rng_() % (request % 4 == 0 ? 512 : 24);
    read_plan_.push_back(r);
  }

  const uint64_t limit = 3'000'000;
  uint64_t abort_end = 0;
  while (errors_ == 0 && cycle_ < limit) {
    // A second batch after the abort must be read exactly. The unit registers the abort, so
    // like the back-end units the source offers nothing new in the cycle after it falls.
    if (abort_done_ && abort_end != 0 && cycle_ == abort_end + 1) {
      for (int request = 0; request < 40; ++request) {
        read_plan_.push_back({static_cast<int>(rng_() & 1), 0, static_cast<int>(rng_() % spec_.pairs),
                              static_cast<int>(rng_() % spec_.slots),
                              static_cast<int>(rng_() % (1 << spec_.log2_chirps)), 1,
                              1 + static_cast<int>(rng_() % 40)});
      }
    }
    const bool sources_done = read_plan_.empty() && wb_sent_ >= spec_.write_backs &&
                              list_sent_ >= spec_.list_bursts && list_pending_w_.empty() &&
                              !top_->rd_req_valid && !top_->wb_valid && !top_->list_aw_valid &&
                              !top_->list_w_valid;
    if (sources_done && top_->read_idle && top_->write_idle == 0xF && b_queue_.empty() &&
        read_bursts_.empty() && !abort_active_) {
      break;
    }
    // Abort with reads in flight, then a second batch of requests after it
    if (spec_.abort && !abort_active_ && !abort_done_ && reads_outstanding_ >= 8) {
      abort_active_ = true;
      abort_start_ = cycle_;
      // A request on offer stays on offer and is taken and dropped under the abort.
      read_plan_.erase(read_plan_.begin() + (top_->rd_req_valid ? 1 : 0), read_plan_.end());
    }
    if (abort_active_ && cycle_ > abort_start_ + 4 && top_->read_idle) {
      abort_active_ = false;
      abort_done_ = true;
      abort_end = cycle_;
      if (reads_outstanding_ != 0) fail("read idle with %d bursts outstanding", reads_outstanding_);
      expected_beats_.clear();
    }
    top_->seq_be_abort = abort_active_;
    drive();
    top_->eval();
    clock();
  }
  if (cycle_ >= limit) fail("time limit with %zu requests left", read_plan_.size());
  if (errors_ == 0) {
    if (!expected_beats_.empty()) fail("%zu read beats missing", expected_beats_.size());
    if (max_reads_outstanding_ > 16) fail("%d reads outstanding", max_reads_outstanding_);
    // The one burst already in the address register may still be taken.
    if (ar_after_abort_ > 1) fail("%" PRIu64 " read bursts issued during the abort", ar_after_abort_);
    if (read_error_events_ != error_beats_returned_) {
      fail("%" PRIu64 " read errors reported, %" PRIu64 " error beats", read_error_events_,
           error_beats_returned_);
    }
    for (const auto& entry : expected_bytes_) {
      if (!written_bytes_.count(entry.first)) {
        fail("byte 0x%010" PRIx64 " never written", entry.first);
        break;
      }
    }
    if (top_->write_idle != 0xF || !top_->read_idle) fail("unit not idle at the end");
  }
  std::printf("  %" PRIu64 " cycles, %" PRIu64 " read bursts (at most %d outstanding), %" PRIu64
              " beats checked, %" PRIu64 " error beats, write bursts %" PRIu64 " front end, %" PRIu64
              " write-back, %" PRIu64 " list%s\n",
              cycle_, read_bursts_seen_, max_reads_outstanding_, beats_checked_, error_beats_,
              write_bursts_[0], write_bursts_[1], write_bursts_[2],
              spec_.abort ? (abort_done_ ? ", abort drained" : ", abort not seen") : "");
  (void)abort_end;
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

  if (test == "read" || test == "read_abort" || test == "clients" || test == "angle_read") {
    BackendSpec backend{};
    backend.name = test;
    backend.slots = 3;
    backend.log2_chirps = 6;
    backend.pairs = 64;
    backend.reads = test == "clients" ? 20 : 120;
    // The abort drops write-back records it meets, so that test writes only list bursts.
    backend.write_backs = test == "clients" ? 300 : 0;
    backend.list_bursts = test == "read" ? 0 : 60;
    backend.ready_rate = 0.7;
    backend.abort = test == "read_abort";
    backend.errors = test != "clients";
    backend.angle = test == "angle_read";
    BackendBench bench(*context, backend, seed);
    const int errors = bench.run();
    std::printf("cube %s seed %u: %s\n", test.c_str(), seed, errors == 0 ? "pass" : "fail");
    return errors == 0 ? 0 : 1;
  }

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
  } else if (test == "drain") {
    // Records back to back and a port that never waits: the write rate of the unit
    spec.slots = 3;
    spec.log2_chirps = 5;
    spec.bins = 64;
    spec.frames = 1;
    spec.ready_rate = 1.0;
    spec.record_gap = 1;
  } else if (test == "priority") {
    // Front-end records and detection-list bursts at once, every burst checked
    spec.slots = 3;
    spec.log2_chirps = 5;
    spec.bins = 64;
    spec.frames = 2;
    spec.ready_rate = 0.7;
    spec.list_bursts = 200;
  } else if (test == "medium") {
    spec.slots = 3;
    spec.log2_chirps = 5;
    spec.bins = 64;
    spec.frames = 3;
    spec.ready_rate = 0.8;
    spec.dropped = {1};
  } else if (test == "default_stall" || test == "default_stall_random") {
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
    spec.stall_random = test == "default_stall_random";
  } else if (test == "drop_late_chirps" || test == "drop_two_per_buffer" ||
             test == "drop_buffer_retaken") {
    // Frames of 32 chirps of 24 records start every 2,800 cycles. A record comes every third
    // cycle, as fast as the port drains them, so a backlog of chirps shrinks only while the
    // chirps of dropped frames pass.
    spec.slots = 2;
    spec.log2_chirps = 4;
    spec.bins = 48;
    spec.ready_rate = 1.0;
    spec.record_gap = 3;
    spec.generation = 5;
    spec.frame_period = 2800;
    spec.chirp_spacing = 80;
    if (test == "drop_late_chirps") {
      // Writes stall from the middle of frame 1 until after frame 4 starts. Frames 3 and 4
      // find their buffers written by frames 1 and 2, and the last chirps of frame 2 come
      // after frame 4 was dropped.
      spec.frames = 8;
      spec.write_stall_begin = 4200;
      spec.write_stall_end = 11400;
      spec.dropped = {3, 4};
      spec.need_late_owner_chirp = true;
    } else if (test == "drop_two_per_buffer") {
      // The stall lasts past frame 6, so frames 3 and 5 of buffer B and 4 and 6 of buffer A
      // are dropped before any of their chirps comes.
      spec.frames = 9;
      spec.write_stall_begin = 4200;
      spec.write_stall_end = 17000;
      spec.dropped = {3, 4, 5, 6};
      spec.need_late_owner_chirp = true;
      spec.need_two_dropped = true;
    } else {
      // Buffer A stays held after frame 0 until shortly before frame 4 takes it, so frame 2
      // is dropped. The chirps stop from the middle of frame 1 until after frame 4 starts, so
      // those of frame 2 come while frame 4 writes the buffer.
      spec.frames = 8;
      spec.keep_until = 9800;
      spec.source_pause_begin = 4200;
      spec.source_pause_end = 11500;
      spec.dropped = {2, 3, 6, 7};
      spec.need_retaken_straggler = true;
    }
  } else {
    std::printf("unknown test %s\n", test.c_str());
    return 1;
  }

  CubeBench bench(*context, spec, seed);
  const int errors = bench.run();
  std::printf("cube %s seed %u: %s\n", test.c_str(), seed, errors == 0 ? "pass" : "fail");
  return errors == 0 ? 0 : 1;
}
