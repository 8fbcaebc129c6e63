#pragma once

#include <cstdint>
#include <memory>
#include <random>
#include <vector>

#include "backend.h"
#include "common.h"

#if defined(CTG_BUILD_FULL)

#include "detection_list.h"
#include "rd_monitor.h"

namespace ctg::tests {

// SETUP

// Front end for back-end runs: one profile in every slot, no dither, the
// whole spectrum kept
model::Config backend_front(std::mt19937_64& random, unsigned slots, unsigned log2_chirps, unsigned log2_fft,
                            unsigned bin_count);

// REGISTER PROCEDURES

// Back-end shadow registers (BACKEND to LIST_B_BASE) of a configuration
void program_backend(Device& device, const model::BackendConfig& config);
// Tables 2 (Doppler window) and 3 (CFAR range weights); SLVERR is a failure
void write_backend_tables(Device& device, const model::BackendConfig& config);
// TABLE_DATA write response for one table word at an index
unsigned table_write_response(Device& device, unsigned table, unsigned index, uint16_t value);

// Back-end part of a front-end configuration with the given fields, list
// bases and cube bases taken from the configuration
model::BackendConfig backend_of(const model::Config& config);

// Mean weights over both sides of Tr cells, 65536 / (2 Tr) rounded
void mean_weights(model::BackendConfig& config);
// Periodic Hann over Nc entries, unity beyond
void doppler_hann(model::BackendConfig& config);

// EXPECTED RESULTS

struct BackendFrame {
  uint32_t frame = 0;
  unsigned buffer = 0;
  model::FrameFacts facts;
  model::BackendResult result;
  std::vector<model::CubeWrite> write_back;
  std::vector<model::CubeWrite> list;
  uint64_t list_base = 0;
};

// The model's back end of one frame, from the front-end model's chirps
BackendFrame backend_frame(const model::BackendConfig& config, const Expected& front, uint32_t frame,
                           bool bad = false);

// WAITS

// Polls IRQ_STATUS.DETECTIONS until the list of the frame is reported
// (LIST_FRAME), clearing DETECTIONS on the way, and returns LIST_COUNT
uint32_t wait_list(Device& device, uint32_t frame, int64_t max_core_cycles);
// Polls BE_STATUS until the back end is idle with nothing queued
void wait_backend_idle(Device& device, int64_t max_core_cycles);

// CHECKS

// Every byte of the frame's cube written once by the front end and once by
// the write-back, equal to the model's Doppler cube
void compare_write_back(TestContext& ctx, Device& device, const BackendFrame& expected);
// RD cells at the CFAR input against the model's map in scan order, from
// cell first of the monitor's log
size_t compare_rd_map(TestContext& ctx, const BackendFrame& expected, size_t first = 0);
// Header and records in memory equal to the model, each written once by
// client 2, and LIST_* registers
void compare_list(TestContext& ctx, Device& device, const BackendFrame& expected, bool registers = true);
// Memory order of one frame's back end: reads of a segment before its
// write-back, list writes after every write-back response, the header after
// every record response
void check_backend_order(TestContext& ctx, Device& device, const BackendFrame& expected,
                         const model::BackendConfig& config);

// MEMORY HANDSHAKES

// Write channels kept to the stall promise of the cube writes: the drawn
// AW, W and B behaviour takes effect only inside one window of at most
// `longest` core cycles at a random point inside each chirp period, and
// those channels are left alone outside it, before the first ramp start
// too. From two chirp periods after the last ramp start the draws act in
// full again.
struct WriteStallBound {
  int64_t longest = 0;  // core cycles, 0 for no bound
  model::Config config;
};

struct HandshakeDraws {
  double bandwidth = 0;
  int64_t next = 0;
  int64_t draws = 0;

  // Bounded runs only
  int64_t windows = 0;
  int64_t longest_refusal = 0;  // core cycles with wvalid high and wready low in a row, under the bound
  int64_t worst_period_refusal = 0;  // most such cycles within one chirp period
};
// Every 1,000 to 3,000 cycles from now on each channel of the memory draws
// a new behaviour: readies toggling or not, AW and W ready in 30 to 100 %
// of cycles, AW and W or AR stalls, B responses or R data held back. The
// bandwidth is drawn once from 8 to 40 GB/s.
std::shared_ptr<HandshakeDraws> vary_memory_handshakes(Device& device, std::mt19937_64& random,
                                                       const WriteStallBound& bound = {});
void note_handshakes(TestContext& ctx, Device& device, const HandshakeDraws& draws);

}  // namespace ctg::tests

#endif
