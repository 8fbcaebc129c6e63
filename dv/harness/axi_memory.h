#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <unordered_map>
#include <vector>

#include "dut.h"
#include "sim.h"

namespace ctg::harness {

// One write burst as the memory took it
struct WriteBurst {
  unsigned id = 0;
  uint64_t address = 0;
  unsigned length = 0;  // beats
  unsigned size = 0;    // awsize
  int64_t address_cycle = 0;
  int64_t last_data_cycle = 0;
  int64_t response_cycle = -1;  // B handshake, -1 while outstanding
  unsigned response = 0;
  std::vector<uint8_t> data;   // bytes with their strobes, in address order
  std::vector<uint64_t> bytes; // addresses of the strobed bytes
};

// One read burst as the memory took it
struct ReadBurstLog {
  uint64_t address = 0;
  unsigned length = 0;  // beats
  int64_t address_cycle = 0;
  int64_t last_data_cycle = -1;
  unsigned response = 0;  // worst response of its beats
};

// Sparse byte memory with a write count per byte, in total and per client
// (AWID 0 to 3). Pages are 4 KB.
class SparseMemory {
 public:
  static constexpr unsigned kClients = 4;
  void write(uint64_t address, uint8_t value, unsigned client = 0);
  void preset(uint64_t address, uint8_t value);  // contents without a count
  bool written(uint64_t address) const { return writes(address) != 0; }
  uint8_t byte(uint64_t address) const;
  unsigned writes(uint64_t address) const;
  unsigned writes(uint64_t address, unsigned client) const;
  void clear_counts();
  void for_each_written(const std::function<void(uint64_t address, uint8_t value, unsigned count)>& visit) const;

 private:
  struct Page {
    uint8_t data[4096] = {};
    uint16_t count[4096] = {};
    uint8_t client_count[kClients][4096] = {};
  };
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

// AXI4 slave on m_axi for the full build: 8 GB/s shared by reads and
// writes, 150 ns read latency, programmable write stalls and error responses
class AxiMemory {
 public:
  AxiMemory(Sim& sim, Top* top);

  void set_bandwidth(double bytes_per_second) { credit_per_cycle_ = int64_t(bytes_per_second / 1.0e6); }
  void set_read_latency(int64_t core_cycles) { read_latency_ = core_cycles; }
  void set_response_latency(int64_t core_cycles) { response_latency_ = core_cycles; }
  void set_ready_percent(unsigned percent) { ready_percent_ = percent; }

  // Write channels (AW and W) held off for a time
  void stall_writes(int64_t core_cycles);
  int64_t stalls() const { return stalls_; }
  // Write address channel alone held off for a time
  void stall_addresses(int64_t core_cycles);
  // Read address channel held off for a time
  void stall_read_addresses(int64_t core_cycles);
  // Readies of the chosen channels high only in even core cycles
  void toggle_readies(bool address, bool data, bool read) {
    toggle_aw_ = address;
    toggle_w_ = data;
    toggle_ar_ = read;
  }

  // Write responses and read data held back for a time, so that those
  // coming due meanwhile leave in consecutive cycles once it ends
  void hold_responses(int64_t core_cycles);
  void hold_read_data(int64_t core_cycles);
  // Longest runs of B and R handshakes in consecutive cycles
  int64_t longest_response_run() const { return b_run_longest_; }
  int64_t longest_read_run() const { return r_run_longest_; }

  // Called for every write address taken, with its ID, address and cycle
  using AddressHook = std::function<void(unsigned id, uint64_t address, int64_t cycle)>;
  void on_write_address(AddressHook hook) { address_hooks_.push_back(std::move(hook)); }

  // Read beats leave one beat of bandwidth to a write beat on offer
  void set_write_first(bool on) { write_first_ = on; }

  // Holds the next write error response and the next read error beat until
  // both are ready, then presents them in one cycle (once)
  void meet_error_responses() { meet_ = true; }
  int64_t met_cycle() const { return met_cycle_; }

  // The next count write bursts that touch [first, last] get this
  // response, only bursts of one write ID when id is not negative
  void inject_error(uint64_t first, uint64_t last, unsigned response, int count = 1, int id = -1);
  // The next count read beats whose 32 bytes touch [first, last] get this
  // response; a beat index of a burst can be chosen by its address
  void inject_read_error(uint64_t first, uint64_t last, unsigned response, int count = 1);
  // Beat `beat` of the read burst at `position` in reads() gets this
  // response, whatever other bursts read the same address
  void inject_burst_read_error(size_t position, unsigned beat, unsigned response);
  int64_t read_error_responses() const { return read_error_responses_; }

  // Error responses as the master took them, in handshake order
  struct GivenError {
    int64_t cycle;
    bool write;
    unsigned id;
    unsigned response;
    uint64_t address;  // burst address of a write, beat address of a read
  };
  const std::vector<GivenError>& given_errors() const { return given_errors_; }

  // Extra write-response latency for bursts of one ID from now on
  void set_id_response_latency(unsigned id, int64_t core_cycles) { id_response_latency_[id & 15] = core_cycles; }
  // Holds the response of every write burst of one ID that touches
  // [first, last] for this many extra cycles
  void hold_response(unsigned id, uint64_t first, uint64_t last, int64_t core_cycles);

  const std::vector<ReadBurstLog>& reads() const { return read_log_; }
  int64_t max_outstanding_reads() const { return max_outstanding_reads_; }
  int64_t outstanding_reads() const { return int64_t(reads_.size()); }
  int64_t read_beats() const { return read_beats_; }

  SparseMemory& storage() { return storage_; }
  const std::vector<WriteBurst>& bursts() const { return bursts_; }
  void clear_log() {
    log_base_ += bursts_.size();
    bursts_.clear();
    read_base_ += read_log_.size();
    read_log_.clear();
  }
  int64_t outstanding_writes() const { return int64_t(addresses_.size() + responses_.size()); }
  int64_t error_responses() const { return error_responses_; }

  void set_reset(bool asserted);

 private:
  struct Address {
    unsigned id;
    uint64_t address;
    unsigned length;
    unsigned size;
    int64_t cycle;
  };
  struct Beat {
    uint8_t data[32];
    uint32_t strobe;
    bool last;
    int64_t cycle;
  };
  struct Response {
    unsigned id;
    unsigned response;
    int64_t ready_cycle;
    size_t log_index;
  };
  struct ReadBurst {
    unsigned id;
    uint64_t address;
    unsigned length;
    unsigned size;
    unsigned sent;
    int64_t ready_cycle;
    size_t log_index;
  };
  struct HoldRule {
    unsigned id;
    uint64_t first;
    uint64_t last;
    int64_t cycles;
  };
  struct ErrorRule {
    uint64_t first;
    uint64_t last;
    unsigned response;
    int remaining;
    int id = -1;
  };

  void sample();
  void rise();
  void commit_writes();
  void check_address(const Address& address, bool write);
  bool take_credit();
  bool read_error_ahead() const;

  Sim& sim_;
  Top* top_;
  SparseMemory storage_;
  int64_t credit_per_cycle_ = 8000;  // bytes per microsecond
  int64_t credit_ = 0;               // bytes x 384 per core cycle scale
  int64_t read_latency_ = 58;
  int64_t response_latency_ = 16;
  unsigned ready_percent_ = 100;
  int64_t stall_until_ = -1;
  int64_t address_stall_until_ = -1;
  int64_t read_address_stall_until_ = -1;
  int64_t response_hold_until_ = -1;
  int64_t read_hold_until_ = -1;
  bool toggle_aw_ = false;
  bool toggle_w_ = false;
  bool toggle_ar_ = false;
  int64_t b_last_cycle_ = -2;
  int64_t b_run_ = 0;
  int64_t b_run_longest_ = 0;
  int64_t r_last_cycle_ = -2;
  int64_t r_run_ = 0;
  int64_t r_run_longest_ = 0;
  std::vector<GivenError> given_errors_;
  int64_t stalls_ = 0;
  std::vector<AddressHook> address_hooks_;
  bool meet_ = false;
  bool write_first_ = false;
  int64_t met_cycle_ = -1;
  bool in_reset_ = true;

  // Driven values
  bool awready_ = false;
  bool wready_ = false;
  bool arready_ = false;

  // Sampled handshakes
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  Address aw_sampled_{};
  Beat w_sampled_{};
  Address ar_sampled_{};

  // Stability of the master's payloads
  bool aw_waiting_ = false;
  Address aw_waiting_value_{};
  bool w_waiting_ = false;
  Beat w_waiting_value_{};

  std::deque<Address> addresses_;
  std::deque<Beat> beats_;
  std::deque<Response> responses_;
  std::deque<ReadBurst> reads_;
  bool b_valid_ = false;
  bool r_valid_ = false;
  unsigned beats_taken_ = 0;  // beats of the front address already committed
  WriteBurst open_burst_;

  std::vector<ErrorRule> errors_;
  std::vector<ErrorRule> read_errors_;
  struct BurstErrorRule {
    size_t log_index;
    unsigned beat;
    unsigned response;
    bool used = false;
  };
  std::vector<BurstErrorRule> burst_read_errors_;
  std::vector<HoldRule> holds_;
  int64_t id_response_latency_[16] = {};
  std::vector<WriteBurst> bursts_;
  size_t log_base_ = 0;
  std::vector<ReadBurstLog> read_log_;
  size_t read_base_ = 0;
  int64_t error_responses_ = 0;
  int64_t read_error_responses_ = 0;
  int64_t max_outstanding_reads_ = 0;
  int64_t read_beats_ = 0;
  int64_t release_cycle_ = -1;
  bool ar_waiting_ = false;
  Address ar_waiting_value_{};
  unsigned rresp_ = 0;
};

}  // namespace ctg::harness
