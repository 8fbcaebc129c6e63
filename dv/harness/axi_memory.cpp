#include "axi_memory.h"

#include <algorithm>
#include <cstring>

namespace ctg::harness {

namespace {

constexpr int64_t kBeatCost = 32 * 384;  // credit of one 32-byte beat
constexpr size_t kAddressDepth = 16;
constexpr size_t kReadDepth = 32;  // deeper than the 16 the master may have outstanding, so excess shows
constexpr size_t kReadLimit = 16;
constexpr size_t kBeatDepth = 64;

}  // namespace

// STORAGE

void SparseMemory::write(uint64_t address, uint8_t value, unsigned client) {
  std::unique_ptr<Page>& page = pages_[address >> 12];
  if (!page) page = std::make_unique<Page>();
  const unsigned offset = unsigned(address & 0xfff);
  page->data[offset] = value;
  if (page->count[offset] < 0xffff) ++page->count[offset];
  uint8_t& count = page->client_count[client % kClients][offset];
  if (count < 0xff) ++count;
}

void SparseMemory::preset(uint64_t address, uint8_t value) {
  std::unique_ptr<Page>& page = pages_[address >> 12];
  if (!page) page = std::make_unique<Page>();
  page->data[address & 0xfff] = value;
}

unsigned SparseMemory::writes(uint64_t address, unsigned client) const {
  auto it = pages_.find(address >> 12);
  return it == pages_.end() ? 0 : it->second->client_count[client % kClients][address & 0xfff];
}

uint8_t SparseMemory::byte(uint64_t address) const {
  auto it = pages_.find(address >> 12);
  return it == pages_.end() ? 0 : it->second->data[address & 0xfff];
}

unsigned SparseMemory::writes(uint64_t address) const {
  auto it = pages_.find(address >> 12);
  return it == pages_.end() ? 0 : it->second->count[address & 0xfff];
}

void SparseMemory::clear_counts() {
  for (auto& [number, page] : pages_) {
    std::memset(page->count, 0, sizeof(page->count));
    std::memset(page->client_count, 0, sizeof(page->client_count));
  }
}

void SparseMemory::for_each_written(
    const std::function<void(uint64_t address, uint8_t value, unsigned count)>& visit) const {
  for (const auto& [number, page] : pages_)
    for (unsigned offset = 0; offset < 4096; ++offset)
      if (page->count[offset]) visit((number << 12) | offset, page->data[offset], page->count[offset]);
}

#if defined(CTG_BUILD_FULL)

// PORT

AxiMemory::AxiMemory(Sim& sim, Top* top) : sim_(sim), top_(top) {
  sim_.on_core_sample([this] { sample(); });
  sim_.on_core_rise([this] { rise(); });
  top_->m_axi_awready = 0;
  top_->m_axi_wready = 0;
  top_->m_axi_bvalid = 0;
  top_->m_axi_arready = 0;
  top_->m_axi_rvalid = 0;
}

void AxiMemory::stall_writes(int64_t core_cycles) {
  stall_until_ = std::max(stall_until_, sim_.core_cycle() + core_cycles);
  ++stalls_;
}

void AxiMemory::stall_addresses(int64_t core_cycles) {
  address_stall_until_ = std::max(address_stall_until_, sim_.core_cycle() + core_cycles);
}

void AxiMemory::stall_read_addresses(int64_t core_cycles) {
  read_address_stall_until_ = std::max(read_address_stall_until_, sim_.core_cycle() + core_cycles);
}

void AxiMemory::hold_responses(int64_t core_cycles) {
  response_hold_until_ = std::max(response_hold_until_, sim_.core_cycle() + core_cycles);
}

void AxiMemory::hold_read_data(int64_t core_cycles) {
  read_hold_until_ = std::max(read_hold_until_, sim_.core_cycle() + core_cycles);
}

void AxiMemory::inject_error(uint64_t first, uint64_t last, unsigned response, int count, int id) {
  errors_.push_back(ErrorRule{first, last, response, count, id});
}

void AxiMemory::inject_read_error(uint64_t first, uint64_t last, unsigned response, int count) {
  read_errors_.push_back(ErrorRule{first, last, response, count});
}

void AxiMemory::inject_burst_read_error(size_t position, unsigned beat, unsigned response) {
  burst_read_errors_.push_back(BurstErrorRule{read_base_ + position, beat, response});
}

void AxiMemory::hold_response(unsigned id, uint64_t first, uint64_t last, int64_t core_cycles) {
  holds_.push_back(HoldRule{id, first, last, core_cycles});
}

void AxiMemory::set_reset(bool asserted) {
  in_reset_ = asserted;
  if (!asserted) {
    release_cycle_ = sim_.core_cycle();
    return;
  }

  // The memory controller shares core_rst_n and drops what is in flight
  addresses_.clear();
  beats_.clear();
  responses_.clear();
  reads_.clear();
  b_valid_ = false;
  r_valid_ = false;
  beats_taken_ = 0;
  open_burst_ = WriteBurst{};
  aw_waiting_ = false;
  w_waiting_ = false;
  ar_waiting_ = false;
  awready_ = wready_ = arready_ = false;
  top_->m_axi_awready = 0;
  top_->m_axi_wready = 0;
  top_->m_axi_bvalid = 0;
  top_->m_axi_arready = 0;
  top_->m_axi_rvalid = 0;
  sim_.touch();
}

void AxiMemory::check_address(const Address& address, bool write) {
  const char* channel = write ? "AW" : "AR";
  const uint64_t bytes = uint64_t(address.length) << address.size;
  const int64_t cycle = sim_.core_cycle();
  if (address.size > 5)
    sim_.report().error(format("axi %s: size %u wider than the bus (cycle %lld)", channel, address.size, (long long)cycle));
  if (address.address & ((uint64_t(1) << address.size) - 1))
    sim_.report().error(format("axi %s: address 0x%llx not aligned to size %u", channel,
                               (unsigned long long)address.address, address.size));
  if ((address.address & 0xfff) + bytes > 4096)
    sim_.report().error(format("axi %s: burst at 0x%llx of %llu bytes crosses 4 KB", channel,
                               (unsigned long long)address.address, (unsigned long long)bytes));
  if (!write && (address.size != 5 || address.length > 8 || address.id != 0))
    sim_.report().error(format("axi AR: id %u, size %u, %u beats at 0x%llx; ID 0, size 5 and at most 8 beats expected",
                               address.id, address.size, address.length, (unsigned long long)address.address));
}

void AxiMemory::sample() {
  aw_fire_ = w_fire_ = b_fire_ = ar_fire_ = r_fire_ = false;
  const int64_t cycle = sim_.core_cycle();
  if (in_reset_) {
    if (sim_.checking() && (top_->m_axi_awvalid || top_->m_axi_wvalid || top_->m_axi_arvalid))
      sim_.report().error(format("axi: valid high while core_rst_n is low (cycle %lld)", (long long)cycle));
    return;
  }

  // Write address
  Address aw{};
  aw.id = top_->m_axi_awid;
  aw.address = top_->m_axi_awaddr;
  aw.length = unsigned(top_->m_axi_awlen) + 1;
  aw.size = top_->m_axi_awsize;
  aw.cycle = cycle;
  const bool awvalid = top_->m_axi_awvalid;
  if (aw_waiting_ && (!awvalid || aw.id != aw_waiting_value_.id || aw.address != aw_waiting_value_.address ||
                      aw.length != aw_waiting_value_.length || aw.size != aw_waiting_value_.size))
    sim_.report().error(format("axi AW: valid or payload changed before ready (cycle %lld)", (long long)cycle));
  if (awvalid) {
    if (top_->m_axi_awburst != 1) sim_.report().error(format("axi AW: burst type %u, INCR expected", unsigned(top_->m_axi_awburst)));
    if (top_->m_axi_awcache != 3) sim_.report().error(format("axi AW: awcache %u, 0011 expected", unsigned(top_->m_axi_awcache)));
    if (top_->m_axi_awprot != 0 || top_->m_axi_awlock != 0 || top_->m_axi_awqos != 0)
      sim_.report().error("axi AW: awprot, awlock and awqos must be zero");
  }
  aw_fire_ = awvalid && awready_;
  aw_waiting_ = awvalid && !awready_;
  aw_waiting_value_ = aw;
  aw_sampled_ = aw;

  // Write data
  Beat w{};
  for (int b = 0; b < 32; ++b) w.data[b] = uint8_t(get_field(top_->m_axi_wdata, 8 * b, 8));
  w.strobe = top_->m_axi_wstrb;
  w.last = top_->m_axi_wlast;
  w.cycle = cycle;
  const bool wvalid = top_->m_axi_wvalid;
  if (w_waiting_ && (!wvalid || std::memcmp(w.data, w_waiting_value_.data, 32) != 0 ||
                     w.strobe != w_waiting_value_.strobe || w.last != w_waiting_value_.last))
    sim_.report().error(format("axi W: valid or payload changed before ready (cycle %lld)", (long long)cycle));
  w_fire_ = wvalid && wready_;
  w_waiting_ = wvalid && !wready_;
  w_waiting_value_ = w;
  w_sampled_ = w;

  // Write response
  b_fire_ = b_valid_ && top_->m_axi_bready;

  // Read address and data
  Address ar{};
  ar.id = top_->m_axi_arid;
  ar.address = top_->m_axi_araddr;
  ar.length = unsigned(top_->m_axi_arlen) + 1;
  ar.size = top_->m_axi_arsize;
  ar.cycle = cycle;
  const bool arvalid = top_->m_axi_arvalid;
  if (ar_waiting_ && (!arvalid || ar.id != ar_waiting_value_.id || ar.address != ar_waiting_value_.address ||
                      ar.length != ar_waiting_value_.length || ar.size != ar_waiting_value_.size))
    sim_.report().error(format("axi AR: valid or payload changed before ready (cycle %lld)", (long long)cycle));
  if (arvalid) {
    if (top_->m_axi_arburst != 1) sim_.report().error(format("axi AR: burst type %u, INCR expected", unsigned(top_->m_axi_arburst)));
    if (top_->m_axi_arcache != 3) sim_.report().error(format("axi AR: arcache %u, 0011 expected", unsigned(top_->m_axi_arcache)));
    if (top_->m_axi_arprot != 0 || top_->m_axi_arlock != 0 || top_->m_axi_arqos != 0)
      sim_.report().error("axi AR: arprot, arlock and arqos must be zero");
  }
  ar_fire_ = arvalid && arready_;
  ar_waiting_ = arvalid && !arready_;
  ar_waiting_value_ = ar;
  ar_sampled_ = ar;
  if (!top_->m_axi_rready && sim_.checking() && release_cycle_ >= 0 && cycle > release_cycle_ + 4)
    sim_.report().error(format("axi R: rready low outside reset (cycle %lld)", (long long)cycle));
  r_fire_ = r_valid_ && top_->m_axi_rready;
}

bool AxiMemory::read_error_ahead() const {
  if (reads_.empty()) return false;
  const ReadBurst& burst = reads_.front();
  const uint64_t step = uint64_t(1) << burst.size;
  const uint64_t lane_base = ((burst.address & ~(step - 1)) + step * burst.sent) & ~uint64_t(31);
  for (const ErrorRule& rule : read_errors_)
    if (rule.remaining != 0 && lane_base + 31 >= rule.first && lane_base <= rule.last) return true;
  for (const BurstErrorRule& rule : burst_read_errors_)
    if (!rule.used && rule.log_index == burst.log_index && rule.beat == burst.sent) return true;
  return false;
}

bool AxiMemory::take_credit() {
  if (credit_ < kBeatCost) return false;
  credit_ -= kBeatCost;
  return true;
}

void AxiMemory::commit_writes() {
  while (!addresses_.empty() && !beats_.empty()) {
    const Address& address = addresses_.front();
    const Beat beat = beats_.front();
    beats_.pop_front();
    if (beats_taken_ == 0) {
      open_burst_ = WriteBurst{};
      open_burst_.id = address.id;
      open_burst_.address = address.address;
      open_burst_.length = address.length;
      open_burst_.size = address.size;
      open_burst_.address_cycle = address.cycle;
    }

    // Byte lanes of this beat
    const uint64_t step = uint64_t(1) << address.size;
    const uint64_t beat_address = (address.address & ~(step - 1)) + step * beats_taken_;
    const uint64_t lane_base = beat_address & ~uint64_t(31);
    const unsigned first_lane = unsigned(beat_address & 31);
    for (unsigned lane = 0; lane < 32; ++lane) {
      if (((beat.strobe >> lane) & 1u) == 0) continue;
      if (lane < first_lane || lane >= first_lane + step)
        sim_.report().error(format("axi W: strobe on byte lane %u outside the transfer at 0x%llx size %u", lane,
                                   (unsigned long long)beat_address, address.size));
      storage_.write(lane_base + lane, beat.data[lane], address.id);
      open_burst_.bytes.push_back(lane_base + lane);
      open_burst_.data.push_back(beat.data[lane]);
    }
    ++beats_taken_;
    const bool should_end = beats_taken_ == address.length;
    if (beat.last != should_end)
      sim_.report().error(format("axi W: wlast %d on beat %u of a %u-beat burst at 0x%llx", beat.last, beats_taken_,
                                 address.length, (unsigned long long)address.address));
    if (!should_end) continue;

    // Burst complete
    unsigned response = 0;
    const uint64_t last_byte = address.address + (uint64_t(address.length) << address.size) - 1;
    for (ErrorRule& rule : errors_) {
      if (rule.remaining == 0 || last_byte < rule.first || address.address > rule.last) continue;
      if (rule.id >= 0 && unsigned(rule.id) != address.id) continue;
      response = rule.response;
      --rule.remaining;
      ++error_responses_;
      break;
    }
    int64_t latency = response_latency_ + id_response_latency_[address.id & 15];
    for (const HoldRule& hold : holds_)
      if (hold.id == address.id && last_byte >= hold.first && address.address <= hold.last) latency += hold.cycles;
    open_burst_.response = response;
    open_burst_.last_data_cycle = beat.cycle;
    bursts_.push_back(open_burst_);
    responses_.push_back(Response{address.id, response, sim_.core_cycle() + latency, log_base_ + bursts_.size() - 1});
    addresses_.pop_front();
    beats_taken_ = 0;
  }
}

void AxiMemory::rise() {
  const int64_t cycle = sim_.core_cycle();
  if (in_reset_) return;

  credit_ += credit_per_cycle_;
  if (credit_ > 2 * kBeatCost) credit_ = 2 * kBeatCost;

  // Handshakes of the cycle just ended
  if (aw_fire_) {
    check_address(aw_sampled_, true);
    addresses_.push_back(aw_sampled_);
    for (const AddressHook& hook : address_hooks_) hook(aw_sampled_.id, aw_sampled_.address, cycle - 1);
  }
  if (w_fire_) {
    beats_.push_back(w_sampled_);
    credit_ -= kBeatCost;
  }
  if (b_fire_) {
    const Response& taken = responses_.front();
    const size_t index = taken.log_index;
    const bool logged = index >= log_base_ && index - log_base_ < bursts_.size();
    if (logged) bursts_[index - log_base_].response_cycle = cycle - 1;
    if (taken.response != 0)
      given_errors_.push_back(
          GivenError{cycle - 1, true, taken.id, taken.response, logged ? bursts_[index - log_base_].address : 0});
    b_run_ = b_last_cycle_ == cycle - 2 ? b_run_ + 1 : 1;
    b_last_cycle_ = cycle - 1;
    b_run_longest_ = std::max(b_run_longest_, b_run_);
    responses_.pop_front();
    b_valid_ = false;
  }
  if (ar_fire_) {
    check_address(ar_sampled_, false);
    ReadBurstLog entry;
    entry.address = ar_sampled_.address;
    entry.length = ar_sampled_.length;
    entry.address_cycle = cycle - 1;
    read_log_.push_back(entry);
    reads_.push_back(ReadBurst{ar_sampled_.id, ar_sampled_.address, ar_sampled_.length, ar_sampled_.size, 0,
                               cycle + read_latency_, read_base_ + read_log_.size() - 1});
    max_outstanding_reads_ = std::max(max_outstanding_reads_, int64_t(reads_.size()));
    if (reads_.size() > kReadLimit)
      sim_.report().error(format("axi AR: %zu reads outstanding, at most %zu allowed (cycle %lld)", reads_.size(),
                                 kReadLimit, (long long)cycle));
  }
  if (r_fire_) {
    ReadBurst& burst = reads_.front();
    ++read_beats_;
    if (rresp_ != 0) {
      const uint64_t step = uint64_t(1) << burst.size;
      const uint64_t beat_address = (burst.address & ~(step - 1)) + step * burst.sent;
      given_errors_.push_back(GivenError{cycle - 1, false, burst.id, rresp_, beat_address & ~uint64_t(31)});
    }
    r_run_ = r_last_cycle_ == cycle - 2 ? r_run_ + 1 : 1;
    r_last_cycle_ = cycle - 1;
    r_run_longest_ = std::max(r_run_longest_, r_run_);
    const size_t index = burst.log_index;
    if (index >= read_base_ && index - read_base_ < read_log_.size()) {
      ReadBurstLog& entry = read_log_[index - read_base_];
      entry.response = std::max(entry.response, rresp_);
      if (burst.sent + 1 == burst.length) entry.last_data_cycle = cycle - 1;
    }
    if (++burst.sent == burst.length) reads_.pop_front();
    r_valid_ = false;
  }
  commit_writes();

  // An error response and an error read beat wait for each other
  bool b_due = !b_valid_ && !responses_.empty() && responses_.front().ready_cycle <= cycle &&
               cycle >= response_hold_until_;
  const int64_t write_reserve = write_first_ && top_->m_axi_wvalid && cycle >= stall_until_ ? kBeatCost : 0;
  bool r_due = !r_valid_ && !reads_.empty() && reads_.front().ready_cycle <= cycle && cycle >= read_hold_until_ &&
               credit_ >= kBeatCost + write_reserve;
  if (meet_) {
    const bool b_error = b_due && responses_.front().response != 0;
    const bool r_error = r_due && read_error_ahead();
    const bool b_error_waiting = !b_valid_ && !responses_.empty() && responses_.front().response != 0;
    const bool r_error_waiting = !r_valid_ && read_error_ahead();
    if (b_error && r_error) {
      meet_ = false;
      met_cycle_ = cycle;
    } else {
      if (b_error_waiting) b_due = false;
      if (r_error_waiting) r_due = false;
    }
  }

  // Write response
  if (b_due) b_valid_ = true;
  top_->m_axi_bvalid = b_valid_;
  top_->m_axi_bid = b_valid_ ? responses_.front().id : 0;
  top_->m_axi_bresp = b_valid_ ? responses_.front().response : 0;

  // Read data, in order, one beat when credit allows
  bool r_fresh = false;
  if (r_due && take_credit()) {
    r_valid_ = true;
    r_fresh = true;
  }
  if (r_valid_) {
    const ReadBurst& burst = reads_.front();
    const uint64_t step = uint64_t(1) << burst.size;
    const uint64_t beat_address = (burst.address & ~(step - 1)) + step * burst.sent;
    const uint64_t lane_base = beat_address & ~uint64_t(31);
    for (unsigned lane = 0; lane < 32; ++lane)
      set_field(top_->m_axi_rdata, 8 * lane, 8, storage_.byte(lane_base + lane));
    if (r_fresh) {
      rresp_ = 0;
      for (ErrorRule& rule : read_errors_) {
        if (rule.remaining == 0 || lane_base + 31 < rule.first || lane_base > rule.last) continue;
        rresp_ = rule.response;
        --rule.remaining;
        ++read_error_responses_;
        break;
      }
      for (BurstErrorRule& rule : burst_read_errors_) {
        if (rresp_ != 0 || rule.used || rule.log_index != burst.log_index || rule.beat != burst.sent) continue;
        rresp_ = rule.response;
        rule.used = true;
        ++read_error_responses_;
      }
    }
    top_->m_axi_rid = burst.id;
    top_->m_axi_rresp = rresp_;
    top_->m_axi_rlast = burst.sent + 1 == burst.length;
  }
  top_->m_axi_rvalid = r_valid_;

  // Ready for the next cycle
  const bool stalled = cycle < stall_until_;
  const bool lucky = ready_percent_ >= 100 || unsigned(sim_.random()() % 100) < ready_percent_;
  const bool odd = (cycle & 1) != 0;
  awready_ = !stalled && cycle >= address_stall_until_ && lucky && addresses_.size() < kAddressDepth &&
             !(toggle_aw_ && odd);
  wready_ = !stalled && lucky && beats_.size() < kBeatDepth && credit_ >= kBeatCost && !(toggle_w_ && odd);
  arready_ = reads_.size() < kReadDepth && cycle >= read_address_stall_until_ && !(toggle_ar_ && odd);
  top_->m_axi_awready = awready_;
  top_->m_axi_wready = wready_;
  top_->m_axi_arready = arready_;
  sim_.touch();
}

#endif

}  // namespace ctg::harness
