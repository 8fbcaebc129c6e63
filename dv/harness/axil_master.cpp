#include "axil_master.h"

#include "regs.h"

namespace ctg::harness {

AxiLiteMaster::AxiLiteMaster(Sim& sim, Top* top, const std::string& name) : sim_(sim), top_(top), name_(name) {
  sim_.on_core_sample([this] { sample(); });
  sim_.on_core_rise([this] { rise(); });
  drive();
}

unsigned AxiLiteMaster::draw_delay() {
  return max_delay_ == 0 ? 0 : unsigned(sim_.random()() % (max_delay_ + 1));
}

bool AxiLiteMaster::draw_ready() { return unsigned(sim_.random()() % 100) < ready_percent_; }

AxilHandle AxiLiteMaster::post_read(uint32_t address, int64_t not_before, bool exact) {
  auto access = std::make_shared<AxilAccess>();
  access->address = address;
  access->not_before = not_before;
  access->exact = exact;
  queue_.push_back(access);
  return access;
}

AxilHandle AxiLiteMaster::post_write(uint32_t address, uint32_t data, uint8_t strobe, int64_t not_before,
                                     bool exact) {
  auto access = std::make_shared<AxilAccess>();
  access->write = true;
  access->address = address;
  access->data = data;
  access->strobe = strobe;
  access->not_before = not_before;
  access->exact = exact;
  queue_.push_back(access);
  return access;
}

void AxiLiteMaster::wait(const AxilHandle& access, int64_t max_core_cycles) {
  sim_.run_until([&] { return access->done; }, max_core_cycles,
                 format("%s %s 0x%03x", name_.c_str(), access->write ? "write" : "read", access->address));
}

uint32_t AxiLiteMaster::read(uint32_t address) {
  uint32_t data = 0;
  const unsigned response = read_response(address, &data);
  if (response != reg::kOkay)
    throw Failure(format("%s read 0x%03x got response %u", name_.c_str(), address, response));
  return data;
}

void AxiLiteMaster::write(uint32_t address, uint32_t data, uint8_t strobe) {
  const unsigned response = write_response(address, data, strobe);
  if (response != reg::kOkay)
    throw Failure(format("%s write 0x%03x = 0x%08x got response %u", name_.c_str(), address, data, response));
}

unsigned AxiLiteMaster::read_response(uint32_t address, uint32_t* data) {
  AxilHandle access = post_read(address);
  wait(access);
  if (access->dropped) throw Failure(format("%s read 0x%03x cut by a core reset", name_.c_str(), address));
  if (data) *data = access->data;
  return access->response;
}

unsigned AxiLiteMaster::write_response(uint32_t address, uint32_t data, uint8_t strobe) {
  AxilHandle access = post_write(address, data, strobe);
  wait(access);
  if (access->dropped) throw Failure(format("%s write 0x%03x cut by a core reset", name_.c_str(), address));
  return access->response;
}

uint32_t AxiLiteMaster::poll(uint32_t address, uint32_t mask, uint32_t value, int64_t max_core_cycles,
                             const std::string& what, int64_t interval) {
  const int64_t limit = sim_.core_cycle() + max_core_cycles;
  for (;;) {
    const uint32_t data = read(address);
    if ((data & mask) == value) return data;
    if (sim_.core_cycle() >= limit)
      throw Failure(format("%s: time-out after %lld core cycles waiting for %s (0x%03x reads 0x%08x)",
                           name_.c_str(), (long long)max_core_cycles, what.c_str(), address, data));
    sim_.run_core_cycles(interval);
  }
}

void AxiLiteMaster::set_passive(bool passive) {
  passive_ = passive;
  last_bvalid_ = false;
  last_rvalid_ = false;
  if (!passive_) drive();
}

void AxiLiteMaster::set_reset(bool asserted) {
  in_reset_ = asserted;
  if (asserted) {
    if (current_) {
      current_->dropped = true;
      current_->done = true;
      current_.reset();
    }
    address_valid_ = false;
    data_valid_ = false;
    response_ready_ = false;
    last_bvalid_ = false;
    last_rvalid_ = false;
    drive();
  }
}

void AxiLiteMaster::sample() {
  address_fire_ = false;
  data_fire_ = false;
  response_fire_ = false;
  const bool bvalid = top_->s_axil_bvalid;
  const bool rvalid = top_->s_axil_rvalid;
  const unsigned bresp = top_->s_axil_bresp;
  const unsigned rresp = top_->s_axil_rresp;
  const uint32_t rdata = top_->s_axil_rdata;

  // No handshake out of a port in reset
  if (in_reset_) {
    if (!sim_.checking()) return;
    if (top_->s_axil_awready || top_->s_axil_wready || top_->s_axil_arready)
      sim_.report().error(format("%s: ready high while core_rst_n is low (cycle %lld)", name_.c_str(),
                                 (long long)sim_.core_cycle()));
    if (bvalid || rvalid)
      sim_.report().error(format("%s: bvalid or rvalid high while core_rst_n is low (cycle %lld)",
                                 name_.c_str(), (long long)sim_.core_cycle()));
    return;
  }
  if (passive_) return;

  // Response channels hold until taken
  if (last_bvalid_ && !last_response_ready_ && (!bvalid || bresp != last_bresp_))
    sim_.report().error(format("%s: bvalid or bresp changed before bready (cycle %lld)", name_.c_str(),
                               (long long)sim_.core_cycle()));
  if (last_rvalid_ && !last_response_ready_ && (!rvalid || rresp != last_rresp_ || rdata != last_rdata_))
    sim_.report().error(format("%s: rvalid or rdata changed before rready (cycle %lld)", name_.c_str(),
                               (long long)sim_.core_cycle()));

  const bool write_open = current_ && current_->write && address_done_ && data_done_;
  const bool read_open = current_ && !current_->write && address_done_;
  if (bvalid && !write_open)
    sim_.report().error(format("%s: bvalid with no write outstanding (cycle %lld)", name_.c_str(),
                               (long long)sim_.core_cycle()));
  if (rvalid && !read_open)
    sim_.report().error(format("%s: rvalid with no read outstanding (cycle %lld)", name_.c_str(),
                               (long long)sim_.core_cycle()));

  if (current_) {
    if (current_->write) {
      address_fire_ = address_valid_ && top_->s_axil_awready;
      data_fire_ = data_valid_ && top_->s_axil_wready;
      response_fire_ = write_open && bvalid && response_ready_;
      response_code_ = bresp;
    } else {
      address_fire_ = address_valid_ && top_->s_axil_arready;
      response_fire_ = read_open && rvalid && response_ready_;
      response_code_ = rresp;
      response_data_ = rdata;
    }
  }
  last_bvalid_ = bvalid;
  last_rvalid_ = rvalid;
  last_bresp_ = bresp;
  last_rresp_ = rresp;
  last_rdata_ = rdata;
  last_response_ready_ = response_ready_;
}

void AxiLiteMaster::rise() {
  if (passive_) return;
  if (in_reset_) {
    drive();
    return;
  }
  const int64_t finished = sim_.core_cycle() - 1;  // cycle of the handshakes just sampled

  if (current_) {
    if (address_fire_) {
      address_valid_ = false;
      address_done_ = true;
      current_->address_cycle = finished;
    }
    if (data_fire_) {
      data_valid_ = false;
      data_done_ = true;
      current_->data_cycle = finished;
    }
    if (response_fire_) {
      current_->response = response_code_;
      if (!current_->write) current_->data = response_data_;
      current_->response_cycle = finished;
      current_->done = true;
      current_.reset();
      response_ready_ = false;
    }
  }

  // Next access
  if (!current_ && !queue_.empty() && sim_.core_cycle() >= queue_.front()->not_before) {
    current_ = queue_.front();
    queue_.pop_front();
    current_->start_cycle = sim_.core_cycle();
    address_done_ = false;
    data_done_ = !current_->write;
    address_delay_ = current_->exact ? 0 : draw_delay();
    data_delay_ = current_->exact ? 0 : draw_delay();
  }

  if (current_) {
    if (!address_done_ && !address_valid_) {
      if (address_delay_ == 0) {
        address_valid_ = true;
      } else {
        --address_delay_;
      }
    }
    if (!data_done_ && !data_valid_) {
      if (data_delay_ == 0) {
        data_valid_ = true;
      } else {
        --data_delay_;
      }
    }
    // Ready is drawn every cycle; it may fall again before a response
    response_ready_ = current_->exact ? true : draw_ready();
  } else {
    response_ready_ = false;
  }
  drive();
}

void AxiLiteMaster::drive() {
  if (passive_) return;
  const bool write = current_ && current_->write;
  const uint32_t address = current_ ? current_->address : 0;
  top_->s_axil_awaddr = address & 0xfff;
  top_->s_axil_awprot = 0;
  top_->s_axil_awvalid = write && address_valid_;
  top_->s_axil_wdata = current_ ? current_->data : 0;
  top_->s_axil_wstrb = current_ ? current_->strobe : 0;
  top_->s_axil_wvalid = write && data_valid_;
  top_->s_axil_bready = write && response_ready_;
  top_->s_axil_araddr = address & 0xfff;
  top_->s_axil_arprot = 0;
  top_->s_axil_arvalid = current_ && !write && address_valid_;
  top_->s_axil_rready = current_ && !write && response_ready_;
  sim_.touch();
}

}  // namespace ctg::harness
