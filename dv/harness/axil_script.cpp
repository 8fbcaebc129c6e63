#include "axil_script.h"

namespace ctg::harness {

AxilScript::AxilScript(Sim& sim, Top* top, AxiLiteMaster& master) : sim_(sim), top_(top), master_(master) {
  if (!master_.idle()) throw Failure("register script started while the master has accesses queued");
  master_.set_passive(true);
  bready_ = [](int64_t) { return true; };
  rready_ = [](int64_t) { return true; };
  in_reset_ = [] { return false; };
  // The hooks outlive the script in the simulation, so they reach it
  // through a pointer that the destructor clears
  self_ = std::make_shared<AxilScript*>(this);
  std::shared_ptr<AxilScript*> self = self_;
  sim_.on_core_sample([self] {
    if (*self) (*self)->sample();
  });
  sim_.on_core_rise([self] {
    if (*self) (*self)->rise();
  });
}

AxilScript::~AxilScript() {
  *self_ = nullptr;
  master_.set_passive(false);
}

AxilScript::TransferHandle AxilScript::write_address(uint32_t address, int64_t from) {
  auto transfer = std::make_shared<Transfer>();
  transfer->value = address;
  transfer->from = from;
  aw_.push_back(transfer);
  return transfer;
}

AxilScript::TransferHandle AxilScript::write_data(uint32_t data, int64_t from, uint8_t strobe) {
  auto transfer = std::make_shared<Transfer>();
  transfer->value = data;
  transfer->strobe = strobe;
  transfer->from = from;
  w_.push_back(transfer);
  return transfer;
}

AxilScript::TransferHandle AxilScript::read_address(uint32_t address, int64_t from) {
  auto transfer = std::make_shared<Transfer>();
  transfer->value = address;
  transfer->from = from;
  ar_.push_back(transfer);
  return transfer;
}

void AxilScript::sample() {
  aw_fire_ = w_fire_ = ar_fire_ = false;
  const int64_t cycle = sim_.core_cycle();
  aw_fire_ = top_->s_axil_awvalid && top_->s_axil_awready;
  w_fire_ = top_->s_axil_wvalid && top_->s_axil_wready;
  ar_fire_ = top_->s_axil_arvalid && top_->s_axil_arready;
  if (in_reset_()) {
    b_waiting_ = r_waiting_ = false;
    return;
  }

  // Write response, held with its code until bready
  const bool bvalid = top_->s_axil_bvalid;
  const unsigned bresp = top_->s_axil_bresp;
  if (b_waiting_ && (!bvalid || bresp != b_code_)) {
    ++errors_;
    sim_.report().error(format("axil script: bvalid or bresp changed before bready (cycle %lld)", (long long)cycle));
  }
  if (bvalid && !b_waiting_) b_since_ = cycle;
  if (bvalid && bready_now_) {
    write_responses_.push_back(Response{bresp, 0, b_since_, cycle});
    b_waiting_ = false;
  } else {
    b_waiting_ = bvalid;
    b_code_ = bresp;
  }

  // Read data, held with its code and data until rready
  const bool rvalid = top_->s_axil_rvalid;
  const unsigned rresp = top_->s_axil_rresp;
  const uint32_t rdata = top_->s_axil_rdata;
  if (r_waiting_ && (!rvalid || rresp != r_code_ || rdata != r_data_)) {
    ++errors_;
    sim_.report().error(format("axil script: rvalid, rresp or rdata changed before rready (cycle %lld)",
                               (long long)cycle));
  }
  if (rvalid && !r_waiting_) r_since_ = cycle;
  if (rvalid && rready_now_) {
    read_responses_.push_back(Response{rresp, rdata, r_since_, cycle});
    r_waiting_ = false;
  } else {
    r_waiting_ = rvalid;
    r_code_ = rresp;
    r_data_ = rdata;
  }
}

void AxilScript::rise() {
  const int64_t finished = sim_.core_cycle() - 1;
  if (aw_fire_ && !aw_.empty()) {
    aw_.front()->handshake = finished;
    aw_.pop_front();
  }
  if (w_fire_ && !w_.empty()) {
    w_.front()->handshake = finished;
    w_.pop_front();
  }
  if (ar_fire_ && !ar_.empty()) {
    ar_.front()->handshake = finished;
    ar_.pop_front();
  }
  const int64_t cycle = sim_.core_cycle();
  bready_now_ = bready_(cycle);
  rready_now_ = rready_(cycle);
  drive();
}

void AxilScript::drive() {
  const int64_t cycle = sim_.core_cycle();
  const bool run = !in_reset_();
  const bool aw = run && !aw_.empty() && aw_.front()->from <= cycle;
  const bool w = run && !w_.empty() && w_.front()->from <= cycle;
  const bool ar = run && !ar_.empty() && ar_.front()->from <= cycle;
  top_->s_axil_awvalid = aw;
  top_->s_axil_awaddr = aw ? aw_.front()->value & 0xfff : 0;
  top_->s_axil_awprot = 0;
  top_->s_axil_wvalid = w;
  top_->s_axil_wdata = w ? w_.front()->value : 0;
  top_->s_axil_wstrb = w ? w_.front()->strobe : 0;
  top_->s_axil_bready = run && bready_now_;
  top_->s_axil_arvalid = ar;
  top_->s_axil_araddr = ar ? ar_.front()->value & 0xfff : 0;
  top_->s_axil_arprot = 0;
  top_->s_axil_rready = run && rready_now_;
  sim_.touch();
}

}  // namespace ctg::harness
