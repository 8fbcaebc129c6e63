#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>

#include "dut.h"
#include "sim.h"

namespace ctg::harness {

struct AxilAccess {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;  // read data once done
  uint8_t strobe = 0xf;
  bool exact = false;      // valid from not_before on, ready always high
  int64_t not_before = -1; // core cycle

  // Outcome, cycles in the interface convention (handshake in cycle n is
  // sampled at edge n + 1)
  bool done = false;
  bool dropped = false;  // cut by a core reset
  unsigned response = 0;
  int64_t start_cycle = -1;
  int64_t address_cycle = -1;
  int64_t data_cycle = -1;
  int64_t response_cycle = -1;
};
using AxilHandle = std::shared_ptr<AxilAccess>;

// AXI4-Lite master on the s_axil port, one access at a time in order
class AxiLiteMaster {
 public:
  AxiLiteMaster(Sim& sim, Top* top, const std::string& name);

  // Random delays: valid after 0 to max_delay cycles, ready high with
  // the given percentage
  void set_delays(unsigned max_delay, unsigned ready_percent) {
    max_delay_ = max_delay;
    ready_percent_ = ready_percent;
  }

  AxilHandle post_read(uint32_t address, int64_t not_before = -1, bool exact = false);
  AxilHandle post_write(uint32_t address, uint32_t data, uint8_t strobe = 0xf, int64_t not_before = -1,
                        bool exact = false);
  void wait(const AxilHandle& access, int64_t max_core_cycles = 200000);
  bool idle() const { return current_ == nullptr && queue_.empty(); }
  // A passive master drives nothing and leaves the port to a script
  void set_passive(bool passive);

  // Blocking accesses that expect OKAY
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data, uint8_t strobe = 0xf);
  unsigned read_response(uint32_t address, uint32_t* data = nullptr);
  unsigned write_response(uint32_t address, uint32_t data, uint8_t strobe = 0xf);
  uint32_t poll(uint32_t address, uint32_t mask, uint32_t value, int64_t max_core_cycles,
                const std::string& what, int64_t interval = 16);

  // Core reset as seen at the port, from the device
  void set_reset(bool asserted);

 private:
  void sample();
  void rise();
  void drive();
  unsigned draw_delay();
  bool draw_ready();

  Sim& sim_;
  Top* top_;
  std::string name_;
  unsigned max_delay_ = 3;
  unsigned ready_percent_ = 70;
  bool in_reset_ = true;
  bool passive_ = false;

  std::deque<AxilHandle> queue_;
  AxilHandle current_;
  unsigned address_delay_ = 0;
  unsigned data_delay_ = 0;
  bool address_valid_ = false;
  bool data_valid_ = false;
  bool address_done_ = false;
  bool data_done_ = false;
  bool response_ready_ = false;

  // Sampled before the edge
  bool address_fire_ = false;
  bool data_fire_ = false;
  bool response_fire_ = false;
  uint32_t response_data_ = 0;
  unsigned response_code_ = 0;

  // Previous cycle of the slave outputs, for stability checks
  bool last_bvalid_ = false;
  bool last_rvalid_ = false;
  bool last_response_ready_ = false;
  unsigned last_bresp_ = 0;
  unsigned last_rresp_ = 0;
  uint32_t last_rdata_ = 0;
};

}  // namespace ctg::harness
