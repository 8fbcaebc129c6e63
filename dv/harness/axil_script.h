#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "axil_master.h"
#include "dut.h"
#include "sim.h"

namespace ctg::harness {

// AXI4-Lite stimulus timed to the core cycle, channel by channel. Each of
// AW, W and AR presents its own queue of transfers, each from a chosen
// cycle on, and holds valid until ready. bready and rready follow patterns.
// The master of the device stays passive while a script runs.
class AxilScript {
 public:
  struct Transfer {
    uint32_t value = 0;  // address, or write data
    uint8_t strobe = 0xf;
    int64_t from = 0;        // first cycle with valid high
    int64_t handshake = -1;  // cycle of the handshake
  };
  using TransferHandle = std::shared_ptr<Transfer>;
  struct Response {
    unsigned code = 0;
    uint32_t data = 0;
    int64_t valid_cycle = -1;  // first cycle with valid high
    int64_t cycle = -1;        // cycle of the handshake
  };
  using Pattern = std::function<bool(int64_t cycle)>;

  AxilScript(Sim& sim, Top* top, AxiLiteMaster& master);
  ~AxilScript();

  TransferHandle write_address(uint32_t address, int64_t from);
  TransferHandle write_data(uint32_t data, int64_t from, uint8_t strobe = 0xf);
  TransferHandle read_address(uint32_t address, int64_t from);
  void set_bready(Pattern pattern) { bready_ = std::move(pattern); }
  void set_rready(Pattern pattern) { rready_ = std::move(pattern); }

  // No valid is driven while this returns true
  void set_reset_view(std::function<bool()> in_reset) { in_reset_ = std::move(in_reset); }

  const std::vector<Response>& write_responses() const { return write_responses_; }
  const std::vector<Response>& read_responses() const { return read_responses_; }
  bool idle() const { return aw_.empty() && w_.empty() && ar_.empty(); }
  int errors() const { return errors_; }

 private:
  void sample();
  void rise();
  void drive();

  Sim& sim_;
  Top* top_;
  AxiLiteMaster& master_;
  std::shared_ptr<AxilScript*> self_;
  std::function<bool()> in_reset_;
  Pattern bready_;
  Pattern rready_;
  std::deque<TransferHandle> aw_;
  std::deque<TransferHandle> w_;
  std::deque<TransferHandle> ar_;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool ar_fire_ = false;
  bool bready_now_ = false;
  bool rready_now_ = false;

  // Response channels as last sampled, for the hold rule
  bool b_waiting_ = false;
  unsigned b_code_ = 0;
  int64_t b_since_ = -1;
  bool r_waiting_ = false;
  unsigned r_code_ = 0;
  uint32_t r_data_ = 0;
  int64_t r_since_ = -1;
  std::vector<Response> write_responses_;
  std::vector<Response> read_responses_;
  int errors_ = 0;
};

}  // namespace ctg::harness
