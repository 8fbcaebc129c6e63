#include "axi_memory.h"

#include <cstring>

namespace ctg::harness {

namespace {

constexpr int64_t kBeatCost = 32 * 384;  // credit of one 32-byte beat
constexpr size_t kAddressDepth = 16;
constexpr size_t kBeatDepth = 64;

}  // namespace

// STORAGE

void SparseMemory::write(uint64_t address, uint8_t value) {
  std::unique_ptr<Page>& page = pages_[address >> 12];
  if (!page) page = std::make_unique<Page>();
  page->data[address & 0xfff] = value;
  if (page->count[address & 0xfff] < 0xffff) ++page->count[address & 0xfff];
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
  for (auto& [number, page] : pages_) std::memset(page->count, 0, sizeof(page->count));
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
  stall_until_ = sim_.core_cycle() + core_cycles;
  ++stalls_;
}

void AxiMemory::inject_error(uint64_t first, uint64_t last, unsigned response, int count) {
  errors_.push_back(ErrorRule{first, last, response, count});
}

void AxiMemory::set_reset(bool asserted) {
  in_reset_ = asserted;
  if (!asserted) return;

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
  ar_fire_ = top_->m_axi_arvalid && arready_;
  ar_sampled_ = ar;
  r_fire_ = r_valid_ && top_->m_axi_rready;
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
      storage_.write(lane_base + lane, beat.data[lane]);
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
      response = rule.response;
      --rule.remaining;
      ++error_responses_;
      break;
    }
    open_burst_.response = response;
    open_burst_.last_data_cycle = beat.cycle;
    bursts_.push_back(open_burst_);
    responses_.push_back(Response{address.id, response, sim_.core_cycle() + response_latency_});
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
  }
  if (w_fire_) {
    beats_.push_back(w_sampled_);
    credit_ -= kBeatCost;
  }
  if (b_fire_) {
    responses_.pop_front();
    b_valid_ = false;
  }
  if (ar_fire_) {
    check_address(ar_sampled_, false);
    reads_.push_back(ReadBurst{ar_sampled_.id, ar_sampled_.address, ar_sampled_.length, ar_sampled_.size, 0,
                               cycle + read_latency_});
  }
  if (r_fire_) {
    ReadBurst& burst = reads_.front();
    if (++burst.sent == burst.length) reads_.pop_front();
    r_valid_ = false;
  }
  commit_writes();

  // Write response
  if (!b_valid_ && !responses_.empty() && responses_.front().ready_cycle <= cycle) b_valid_ = true;
  top_->m_axi_bvalid = b_valid_;
  top_->m_axi_bid = b_valid_ ? responses_.front().id : 0;
  top_->m_axi_bresp = b_valid_ ? responses_.front().response : 0;

  // Read data, in order, one beat when credit allows
  if (!r_valid_ && !reads_.empty() && reads_.front().ready_cycle <= cycle && take_credit()) r_valid_ = true;
  if (r_valid_) {
    const ReadBurst& burst = reads_.front();
    const uint64_t step = uint64_t(1) << burst.size;
    const uint64_t beat_address = (burst.address & ~(step - 1)) + step * burst.sent;
    const uint64_t lane_base = beat_address & ~uint64_t(31);
    for (unsigned lane = 0; lane < 32; ++lane)
      set_field(top_->m_axi_rdata, 8 * lane, 8, storage_.byte(lane_base + lane));
    top_->m_axi_rid = burst.id;
    top_->m_axi_rresp = 0;
    top_->m_axi_rlast = burst.sent + 1 == burst.length;
  }
  top_->m_axi_rvalid = r_valid_;

  // Ready for the next cycle
  const bool stalled = cycle < stall_until_;
  const bool lucky = ready_percent_ >= 100 || unsigned(sim_.random()() % 100) < ready_percent_;
  awready_ = !stalled && lucky && addresses_.size() < kAddressDepth;
  wready_ = !stalled && lucky && beats_.size() < kBeatDepth && credit_ >= kBeatCost;
  arready_ = reads_.size() < kAddressDepth;
  top_->m_axi_awready = awready_;
  top_->m_axi_wready = wready_;
  top_->m_axi_arready = arready_;
  sim_.touch();
}

#endif

}  // namespace ctg::harness
