#include <algorithm>
#include <array>
#include <cmath>
#include <deque>
#include <map>
#include <memory>
#include <set>

#include "backend_check.h"

namespace ctg::tests {

#if defined(CTG_BUILD_FULL)

namespace {

namespace reg = harness::reg;

unsigned draw(std::mt19937_64& random, unsigned low, unsigned high) {
  return low + unsigned(random() % (high - low + 1));
}

// SETUP

struct PortCase {
  model::Config config;
  model::BackendConfig backend;
  scene::Scene scene;
  int64_t budget = 0;
};

// 20 us at the core clock, the write stall of the specification's promise
constexpr int64_t kPromisedStall = 7680;

// The default frame's chirp timing, D = 2 and a chirp every 1,225 ADC cycles
// (24.5 us), where the promise of a 20 us write stall per chirp holds
void default_chirp_rate(model::Config& config) {
  config.decim = 1;
  const unsigned window = config.fft_size() * config.decimation();
  for (auto& profile : config.profile) {
    profile.ramp_len = uint16_t(window + 4);
    profile.idle = uint16_t(1225 - profile.ramp_len);
  }
  config.frame_period = uint32_t(longest_frame(config) + 64);
}

// Two slots of 16 loops at N = 128 with 64 bins unless chosen otherwise,
// low CFAR scales so the lists hold a few records
PortCase port_case(std::mt19937_64& random, unsigned slots = 2, unsigned log2_chirps = 4, unsigned log2_fft = 7,
                   unsigned bins = 64, bool default_rate = false) {
  PortCase setup;
  setup.config = backend_front(random, slots, log2_chirps, log2_fft, bins);
  if (default_rate) default_chirp_rate(setup.config);
  setup.backend = backend_of(setup.config);
  setup.backend.nci_shift = 4;
  setup.backend.range_scale = 0x180;
  setup.backend.doppler_scale = 0x180;
  setup.scene = random_scene(random, setup.config, false);
  const int64_t frame_core = int64_t(setup.config.frame_period) * Sim::kAdcPeriod / Sim::kCorePeriod;
  const int64_t doppler = int64_t(bins) * slots * 16 * (int64_t(1) << log2_chirps) / 2;
  setup.budget = 8 * frame_core + 8 * doppler + 600000;
  return setup;
}

// A powered bench with a random ADC time base, then the case's set-up, drawn
// from the seed in that order
struct PortBench {
  Bench bench;
  std::mt19937_64& random;
  Device& dut;
  PortCase setup;

  explicit PortBench(TestContext& ctx, unsigned slots = 2, unsigned log2_chirps = 4, unsigned log2_fft = 7,
                     unsigned bins = 64, bool default_rate = false)
      : bench(ctx.seed),
        random(bench.sim.random()),
        dut(powered(bench)),
        setup(port_case(random, slots, log2_chirps, log2_fft, bins, default_rate)) {}

 private:
  static Device& powered(Bench& bench) {
    bench.power_on();
    Device& dut = bench.dut();
    dut.adc.set_time_start(bench.sim.random()() >> 4);
    return dut;
  }
};

// Two frames of one APPLY (buffers A and B) through the back end, with
// counts and logs cleared first. Anything else is programmed before APPLY.
FullRun run_frames(PortBench& port, uint32_t ctrl_extra = 0, const std::function<void(Device&)>& extra = {}) {
  port.dut.memory.storage().clear_counts();
  port.dut.memory.clear_log();
  harness::RdMonitor::instance().clear();
  return full_frames(port.bench, port.setup.config, port.setup.scene, 2, 0, ctrl_extra, [&](Device& device) {
    program_backend(device, port.setup.backend);
    write_backend_tables(device, port.setup.backend);
    if (extra) extra(device);
  });
}

// CHECKS

void check_order_with_angles(TestContext& ctx, Device& device, const BackendFrame& expected,
                             const model::BackendConfig& config);

// One frame compared in full once its list is reported: write-back, RD map
// from cell on, list (with the LIST_* registers when asked) and memory
// order, with the angle fetch's reads left out of the fetch order when
// angles are on. Returns the first RD cell of the next frame.
size_t compare_frame(TestContext& ctx, Device& device, const PortCase& setup, const BackendFrame& expected,
                     size_t cell, bool registers) {
  compare_write_back(ctx, device, expected);
  cell = compare_rd_map(ctx, expected, cell);
  compare_list(ctx, device, expected, registers);
  if (setup.backend.aoa_enable)
    check_order_with_angles(ctx, device, expected, setup.backend);
  else
    check_backend_order(ctx, device, expected, setup.backend);
  return cell;
}

// Both frames compared in full, frame 1 with BAD in its header when asked
void compare_frames(TestContext& ctx, Device& device, const PortCase& setup, const FullRun& run, bool bad_second) {
  size_t cell = 0;
  for (uint32_t frame = 0; frame < 2; ++frame) {
    const BackendFrame expected = backend_frame(setup.backend, run.expected, frame, frame == 1 && bad_second);
    wait_list(device, frame, setup.budget);
    cell = compare_frame(ctx, device, setup, expected, cell, frame == 1);
  }
}

void check_no_error(TestContext& ctx, Device& device) {
  for (unsigned e : {reg::err::kChirpOverrun, reg::err::kFifoOverflow, reg::err::kAxiError, reg::err::kFrameDropped,
                     reg::err::kFrameAborted}) {
    const uint32_t count = read_err_count(device, e);
    ctx.check(count == 0, format("ERR_COUNT[%u] reads %u, no error expected", e, count));
  }
}

void check_idle(TestContext& ctx, Device& device) {
  wait_backend_idle(device, 200000);
  const uint32_t cubes = device.host.read(reg::kCubeStatus);
  ctx.check(cubes == 0, format("CUBE_STATUS 0x%x once the back end is idle", cubes));
  ctx.check(device.memory.outstanding_reads() == 0 && device.memory.outstanding_writes() == 0,
            format("%lld reads and %lld writes outstanding once the back end is idle",
                   (long long)device.memory.outstanding_reads(), (long long)device.memory.outstanding_writes()));
}

// Both frames run and compared, and the back end idle afterwards
void run_compared(TestContext& ctx, PortBench& port, bool bad_second) {
  const FullRun run = run_frames(port);
  compare_frames(ctx, port.dut, port.setup, run, bad_second);
  check_idle(ctx, port.dut);
}

// The same with no error counted
void run_clean(TestContext& ctx, PortBench& port) {
  run_compared(ctx, port, false);
  check_no_error(ctx, port.dut);
}

// A repeating stimulus on the core clock, from now until the device is
// destroyed: action(cycle) in every core cycle
void every_cycle(Device& device, std::function<void(int64_t)> action) {
  Sim& sim = device.sim();
  sim.on_core_rise([&sim, action] { action(sim.core_cycle()); });
}

// BACK-TO-BACK READ DATA

// Read data held back for 2,000 cycles in every 2,600, with the read
// bandwidth above one beat a cycle, so the fetch's outstanding bursts
// return as long runs of beats in consecutive cycles
void read_bunches(TestContext& ctx) {
  PortBench port(ctx);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  dut.memory.set_bandwidth(40.0e9);
  const int64_t phase = draw(random, 0, 2599);
  every_cycle(dut, [&dut, phase](int64_t cycle) {
    if ((cycle + phase) % 2600 == 0) dut.memory.hold_read_data(2000);
  });
  run_clean(ctx, port);
  const int64_t longest = dut.memory.longest_read_run();
  ctx.note(format("%lld read beats, longest run of R beats in consecutive cycles %lld, at most %lld reads outstanding",
                  (long long)dut.memory.read_beats(), (long long)longest, (long long)dut.memory.max_outstanding_reads()));
  ctx.check(longest >= 64, format("longest run of R beats %lld, the stimulus needs at least 64", (long long)longest));
}

// BUNCHED WRITE RESPONSES

// Write responses held back for 1,500 cycles in every 2,000 over the whole
// run, with extra latency for the write-back and the list, so that tens of
// responses of all three clients leave in consecutive cycles
void response_bunches(TestContext& ctx) {
  PortBench port(ctx);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  dut.memory.set_id_response_latency(reg::kClientDoppler, draw(random, 200, 900));
  dut.memory.set_id_response_latency(reg::kClientList, draw(random, 200, 900));
  const int64_t phase = draw(random, 0, 1999);
  every_cycle(dut, [&dut, phase](int64_t cycle) {
    if ((cycle + phase) % 2000 == 0) dut.memory.hold_responses(1500);
  });
  run_clean(ctx, port);
  const int64_t longest = dut.memory.longest_response_run();
  ctx.note(format("%zu write bursts, longest run of B handshakes in consecutive cycles %lld", dut.memory.bursts().size(),
                  (long long)longest));
  ctx.check(longest >= 16, format("longest run of B handshakes %lld, the stimulus needs at least 16", (long long)longest));
}

// READIES

// awready, wready and arready high only in every other cycle for the whole
// run
void readies_toggle(TestContext& ctx) {
  PortBench port(ctx);
  Device& dut = port.dut;
  dut.memory.toggle_readies(true, true, true);
  run_clean(ctx, port);
}

// AW and W held low together, and AR alone, for 2,000 to 7,680 cycles
// (20 us) at a time with gaps of 500 to 4,000 cycles, each channel on its
// own random plan over the whole run
void readies_long_low(TestContext& ctx) {
  PortBench port(ctx);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  struct Plan {
    int64_t next = 0;
    int64_t stalls = 0;
    int64_t cycles = 0;
  };
  auto write_plan = std::make_shared<Plan>();
  auto read_plan = std::make_shared<Plan>();
  std::mt19937_64* draws = &random;
  auto step = [draws](Plan& plan, int64_t cycle, const std::function<void(int64_t)>& stall) {
    if (cycle < plan.next) return;
    const int64_t length = draw(*draws, 2000, 7680);
    stall(length);
    ++plan.stalls;
    plan.cycles += length;
    plan.next = cycle + length + draw(*draws, 500, 4000);
  };
  write_plan->next = port.bench.sim.core_cycle() + draw(random, 0, 4000);
  read_plan->next = port.bench.sim.core_cycle() + draw(random, 0, 4000);
  every_cycle(dut, [&dut, write_plan, read_plan, step](int64_t cycle) {
    step(*write_plan, cycle, [&dut](int64_t length) { dut.memory.stall_writes(length); });
    step(*read_plan, cycle, [&dut](int64_t length) { dut.memory.stall_read_addresses(length); });
  });
  run_clean(ctx, port);
  ctx.note(format("AW and W held low %lld times for %lld cycles in all, AR %lld times for %lld cycles",
                  (long long)write_plan->stalls, (long long)write_plan->cycles, (long long)read_plan->stalls,
                  (long long)read_plan->cycles));
}

// RANDOM HANDSHAKES

// With the default rate the frame runs at the default frame's data rate and
// the write channels are kept to the promised stall of 20 us per chirp
void random_handshakes(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned log2_fft, unsigned bins,
                       bool default_rate = false) {
  PortBench port(ctx, slots, log2_chirps, log2_fft, bins, default_rate);
  WriteStallBound bound;
  if (default_rate) {
    bound.longest = kPromisedStall;
    bound.config = port.setup.config;
  }
  const std::shared_ptr<HandshakeDraws> draws = vary_memory_handshakes(port.dut, port.random, bound);
  run_clean(ctx, port);
  note_handshakes(ctx, port.dut, *draws);
  if (default_rate)
    ctx.note(format("%lld write windows of %lld cycles, W refused for at most %lld cycles in a row and %lld cycles in "
                    "one chirp period",
                    (long long)draws->windows, (long long)kPromisedStall, (long long)draws->longest_refusal,
                    (long long)draws->worst_period_refusal));
}

// WRITE RESPONSES HELD TO THE LIMIT

// Bursts taken and not answered per write ID, seen at the port: addresses
// counted at the AW handshake, answers at the B handshake of the logged
// burst. Every response is held back until one ID has 64 open or no write
// address has been taken for 500 cycles with some open. The held responses
// then leave in consecutive cycles, and the next hold begins once every
// burst open at the release is answered.
struct HeldResponses {
  static constexpr unsigned kIds = 4;
  static constexpr int64_t kLimit = 64;
  static constexpr int64_t kIdle = 500;
  std::array<int64_t, kIds> taken{};
  std::array<int64_t, kIds> answered{};
  std::array<int64_t, kIds> most{};
  std::array<int64_t, kIds> released{};  // taken at the last release
  std::array<std::deque<size_t>, kIds> open;
  size_t scan = 0;
  int64_t last_address = 0;
  bool holding = true;
  int64_t at_limit = 0;
  int64_t at_idle = 0;

  int64_t outstanding(unsigned id) const { return taken[id] - answered[id]; }
  int64_t total() const {
    int64_t sum = 0;
    for (unsigned id = 0; id < kIds; ++id) sum += outstanding(id);
    return sum;
  }

  void step(harness::AxiMemory& memory, int64_t cycle) {
    const std::vector<harness::WriteBurst>& bursts = memory.bursts();
    for (; scan < bursts.size(); ++scan) open[bursts[scan].id % kIds].push_back(scan);
    for (unsigned id = 0; id < kIds; ++id)
      while (!open[id].empty() && bursts[open[id].front()].response_cycle >= 0) {
        open[id].pop_front();
        ++answered[id];
      }
    for (unsigned id = 0; id < kIds; ++id) most[id] = std::max(most[id], outstanding(id));
    if (!holding) {
      holding = true;
      for (unsigned id = 0; id < kIds; ++id) holding = holding && answered[id] >= released[id];
      if (!holding) return;
    }
    bool full = false;
    for (unsigned id = 0; id < kIds; ++id) full = full || outstanding(id) >= kLimit;
    const bool idle = total() > 0 && cycle - last_address >= kIdle;
    if (full || idle) {
      holding = false;
      released = taken;
      at_limit += full;
      at_idle += !full;
      return;
    }
    memory.hold_responses(2);
  }
};

// Two frames of one slot of 64 loops with 128 bins, noise at -35 dBFS and
// both CFAR arms off, so that every local maximum of the noise is listed and
// each list takes more than 64 bursts, with every write response held as
// above over the whole run
void responses_held_to_limit(TestContext& ctx) {
  PortBench port(ctx, 1, 6, 7, 128);
  Device& dut = port.dut;
  port.setup.scene.noise_dbfs = -35.0;
  port.setup.backend.range_mode = model::kCfarOff;
  port.setup.backend.doppler_mode = model::kCfarOff;
  port.setup.backend.list_depth = 1024;
  auto held = std::make_shared<HeldResponses>();
  dut.memory.on_write_address([held](unsigned id, uint64_t, int64_t cycle) {
    ++held->taken[id % HeldResponses::kIds];
    held->last_address = cycle;
  });
  every_cycle(dut, [&dut, held](int64_t cycle) { held->step(dut.memory, cycle); });
  run_clean(ctx, port);

  size_t list_bursts = 0;
  for (const harness::WriteBurst& burst : dut.memory.bursts()) list_bursts += burst.id == reg::kClientList;
  ctx.note(format("responses released %lld times with an ID at 64 open and %lld times after 500 cycles without a "
                  "write address; at most %lld, %lld and %lld bursts open for the front end, the write-back and "
                  "the list, %zu list bursts",
                  (long long)held->at_limit, (long long)held->at_idle, (long long)held->most[0],
                  (long long)held->most[1], (long long)held->most[2], list_bursts));
  const char* names[] = {"front end", "write-back", "list"};
  for (unsigned id = 0; id < 3; ++id)
    ctx.check(held->most[id] <= HeldResponses::kLimit,
              format("%lld bursts of the %s taken and not answered, at most 64 allowed", (long long)held->most[id],
                     names[id]));
  ctx.check(held->at_idle > 0 && held->most[1] >= 50 && held->most[2] >= 60,
            format("the stimulus must hold the write-back and the list at their grant limits (50 and 60 open): %lld "
                   "and %lld seen, %lld releases on a stopped AW",
                   (long long)held->most[1], (long long)held->most[2], (long long)held->at_idle));
  ctx.check(held->total() == 0, format("%lld write bursts unanswered at the end", (long long)held->total()));
}

// ERROR RESPONSES

// AXI_ERROR with its count, AXI_ERR_INFO naming the first error given and
// IRQ_STATUS.ERROR, for the errors the memory gave
void check_errors(TestContext& ctx, Device& device, unsigned first_client, size_t expected_errors) {
  const auto& given = device.memory.given_errors();
  for (const auto& error : given)
    ctx.note(format("%s error %u at 0x%010llx taken in cycle %lld", error.write ? "write" : "read", error.response,
                    (unsigned long long)error.address, (long long)error.cycle));
  ctx.check(given.size() == expected_errors,
            format("%zu error responses given, %zu planned", given.size(), expected_errors));
  if (given.empty()) return;

  // A write error wins over a read error of the same cycle
  const harness::AxiMemory::GivenError* first = &given.front();
  for (const auto& error : given)
    if (error.cycle == first->cycle && error.write) first = &error;
  const uint32_t expected_info = (first->response << 2) | first_client;
  const uint32_t info = device.host.read(reg::kAxiErrInfo);
  const uint32_t count = read_err_count(device, reg::err::kAxiError);
  const bool status = err_status(device, reg::err::kAxiError);
  const bool irq = (device.host.read(reg::kIrqStatus) & reg::kIrqError) != 0;
  ctx.check(info == expected_info,
            format("AXI_ERR_INFO 0x%x, 0x%x expected (client %u, response %u)", info, expected_info, first_client,
                   first->response));
  ctx.check(count == given.size(), format("ERR_COUNT[AXI_ERROR] reads %u, %zu errors given", count, given.size()));
  ctx.check(status && irq, format("ERR_STATUS.AXI_ERROR %d, IRQ_STATUS.ERROR %d", status, irq));
}

// One random beat of a segment of buffer B, of the mantissa or the exponent
// plane, as a 32-byte range
struct Beat {
  uint64_t first;
  unsigned pair;
  unsigned slot;
};
Beat random_mantissa_beat(std::mt19937_64& random, const model::BackendConfig& backend) {
  const unsigned pair = draw(random, 0, backend.pairs() - 1);
  const unsigned slot = draw(random, 0, backend.num_slots - 1);
  const unsigned loop = draw(random, 0, backend.chirps() - 1);
  return Beat{backend.record_address(1, pair, slot, loop) + 32 * draw(random, 0, 1), pair, slot};
}
Beat random_exponent_beat(std::mt19937_64& random, const model::BackendConfig& backend) {
  const unsigned pair = draw(random, 0, backend.pairs() - 1);
  const unsigned slot = draw(random, 0, backend.num_slots - 1);
  const unsigned loop = draw(random, 0, backend.chirps() - 1);
  return Beat{backend.exponent_address(1, pair, slot, loop) & ~uint64_t(31), pair, slot};
}

// Write-back bytes of frame 1 outside the segments whose input a failed
// read beat carried: equal to the model, and every byte of the frame
// written once by each of the front end and the write-back
void compare_write_back_outside(TestContext& ctx, Device& device, const BackendFrame& expected,
                                const model::BackendConfig& backend, const std::set<uint64_t>& failed_beats) {
  const harness::SparseMemory& memory = device.memory.storage();
  std::set<std::pair<unsigned, unsigned>> excluded;
  for (unsigned pair = 0; pair < backend.pairs(); ++pair)
    for (unsigned slot = 0; slot < backend.num_slots; ++slot)
      for (unsigned loop = 0; loop < backend.chirps(); ++loop) {
        const uint64_t record = backend.record_address(expected.buffer, pair, slot, loop);
        const uint64_t exponent = backend.exponent_address(expected.buffer, pair, slot, loop) & ~uint64_t(31);
        if (failed_beats.count(record) || failed_beats.count(record + 32) || failed_beats.count(exponent))
          excluded.insert({pair, slot});
      }
  size_t compared = 0;
  size_t wrong_value = 0;
  size_t wrong_count = 0;
  for (unsigned pair = 0; pair < backend.pairs(); ++pair)
    for (unsigned slot = 0; slot < backend.num_slots; ++slot)
      for (unsigned loop = 0; loop < backend.chirps(); ++loop) {
        const bool skip = excluded.count({pair, slot}) != 0;
        const uint64_t record = backend.record_address(expected.buffer, pair, slot, loop);
        const uint64_t exponent = backend.exponent_address(expected.buffer, pair, slot, loop);
        for (const model::CubeWrite& write : expected.write_back) {
          if (write.address != record && write.address != exponent) continue;
          for (size_t b = 0; b < write.data.size(); ++b) {
            const uint64_t address = write.address + b;
            wrong_count += memory.writes(address, reg::kClientFrontEnd) != 1 ||
                           memory.writes(address, reg::kClientDoppler) != 1;
            if (skip) continue;
            ++compared;
            wrong_value += memory.byte(address) != write.data[b];
          }
        }
      }
  ctx.note(format("write-back of frame %u: %zu segments left out for a failed read beat, %zu bytes compared, %zu "
                  "differ from the model, %zu not written once by each client",
                  expected.frame, excluded.size(), compared, wrong_value, wrong_count));
  ctx.check(compared > 0 && wrong_value == 0,
            format("frame %u: write-back outside the failed segments differs from the model", expected.frame));
  ctx.check(wrong_count == 0,
            format("frame %u: cube bytes not written exactly once by each of the front end and the write-back",
                   expected.frame));
}

// SLVERR on one random mantissa beat and DECERR on one random exponent-plane
// beat of frame 1's Doppler fetch. An exponent-plane beat at Nc = 16 holds
// two segments' bytes and the ports cannot tell which segment's read took
// the error, so the failed segments' write-back and frame 1's map and
// records are not compared; frame 0 is compared in full.
void fetch_errors(TestContext& ctx) {
  PortBench port(ctx);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  const PortCase& setup = port.setup;
  const Beat mantissa = random_mantissa_beat(random, setup.backend);
  const Beat exponent = random_exponent_beat(random, setup.backend);
  dut.memory.inject_read_error(mantissa.first, mantissa.first + 31, reg::kSlverr);
  dut.memory.inject_read_error(exponent.first, exponent.first + 31, reg::kDecerr);
  ctx.note(format("SLVERR on the read beat at 0x%010llx (pair %u, slot %u), DECERR on 0x%010llx (pair %u, slot %u)",
                  (unsigned long long)mantissa.first, mantissa.pair, mantissa.slot, (unsigned long long)exponent.first,
                  exponent.pair, exponent.slot));
  const FullRun run = run_frames(port);

  const BackendFrame clean = backend_frame(setup.backend, run.expected, 0);
  wait_list(dut, 0, setup.budget);
  compare_frame(ctx, dut, setup, clean, 0, false);

  const BackendFrame failed = backend_frame(setup.backend, run.expected, 1, true);
  const uint32_t count = wait_list(dut, 1, setup.budget);
  std::set<uint64_t> beats;
  for (const auto& error : dut.memory.given_errors())
    if (!error.write) beats.insert(error.address);
  compare_write_back_outside(ctx, dut, failed, setup.backend, beats);
  const harness::DetectionList list = harness::read_list(dut.memory.storage(), setup.backend.list_base[1], count);
  ctx.note("frame 1 header: " + list.header.describe());
  ctx.check(list.header.frame == 1 && list.header.count == count &&
                (list.header.status & harness::ListHeader::kBad) != 0,
            format("frame 1 header with frame %u, COUNT %u and BAD %d; frame 1, LIST_COUNT %u and BAD expected",
                   list.header.frame, list.header.count, (list.header.status & harness::ListHeader::kBad) != 0, count));
  check_idle(ctx, dut);
  check_errors(ctx, dut, reg::kClientDoppler, 2);
}

BackendFrame fetched_with_zeros(const model::BackendConfig& backend, const Expected& front, uint32_t frame,
                                const std::set<uint64_t>& failed);
void add_map_targets(std::mt19937_64& random, PortCase& setup, unsigned count);

// SLVERR on one random mantissa beat and DECERR on one random
// exponent-plane beat of frame 1's Doppler fetch at Nc = 32, where an
// exponent-plane beat holds the bytes of one segment, so each failed beat
// feeds one read of one segment. BACKEND_PAUSE holds both back ends until
// the model is known, so that each beat is one whose zeros change the
// model's write-back. Frame 1's write-back, map and list are compared with
// the model that takes both beats as zero.
void fetch_errors_zeroed(TestContext& ctx) {
  PortBench port(ctx, 2, 5, 7, 32);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  const PortCase& setup = port.setup;
  add_map_targets(random, port.setup, 4);
  const FullRun run = run_frames(port, reg::kBackendPause);

  const BackendFrame plain = backend_frame(setup.backend, run.expected, 1, true);
  auto changes = [&](const std::set<uint64_t>& beats) {
    const BackendFrame zeroed = fetched_with_zeros(setup.backend, run.expected, 1, beats);
    size_t changed = 0;
    for (size_t n = 0; n < zeroed.write_back.size(); ++n)
      changed += zeroed.write_back[n].data != plain.write_back[n].data;
    return changed;
  };
  auto telling = [&](std::vector<Beat> candidates) {
    std::shuffle(candidates.begin(), candidates.end(), random);
    for (const Beat& beat : candidates)
      if (changes({beat.first}) > 0) return beat;
    throw Failure("no beat found whose zeros change frame 1's write-back in the model");
  };
  std::vector<Beat> mantissas;
  std::vector<Beat> exponents;
  for (unsigned pair = 0; pair < setup.backend.pairs(); ++pair)
    for (unsigned slot = 0; slot < setup.backend.num_slots; ++slot) {
      const unsigned loop = draw(random, 0, setup.backend.chirps() - 1);
      mantissas.push_back(Beat{setup.backend.record_address(1, pair, slot, loop) + 32 * draw(random, 0, 1), pair, slot});
      exponents.push_back(Beat{setup.backend.exponent_address(1, pair, slot, 0) & ~uint64_t(31), pair, slot});
    }
  const Beat mantissa = telling(mantissas);
  const Beat exponent = telling(exponents);
  dut.memory.inject_read_error(mantissa.first, mantissa.first + 31, reg::kSlverr);
  dut.memory.inject_read_error(exponent.first, exponent.first + 31, reg::kDecerr);
  const BackendFrame failed = fetched_with_zeros(setup.backend, run.expected, 1, {mantissa.first, exponent.first});
  ctx.note(format("SLVERR on the read beat at 0x%010llx (pair %u, slot %u), DECERR on 0x%010llx (pair %u, slot %u); "
                  "in the model their zeros change %zu and %zu of the %zu write-back records and exponent bytes",
                  (unsigned long long)mantissa.first, mantissa.pair, mantissa.slot, (unsigned long long)exponent.first,
                  exponent.pair, exponent.slot, changes({mantissa.first}), changes({exponent.first}),
                  failed.write_back.size()));
  dut.host.write(reg::kCtrl, reg::kRun);

  wait_list(dut, 0, setup.budget);
  const size_t cell = compare_frame(ctx, dut, setup, backend_frame(setup.backend, run.expected, 0), 0, false);
  wait_list(dut, 1, setup.budget);
  compare_frame(ctx, dut, setup, failed, cell, true);

  // Each failed beat is read once, by its own segment's fetch
  for (uint64_t beat : {mantissa.first, exponent.first}) {
    size_t reads = 0;
    for (const harness::ReadBurstLog& read : dut.memory.reads())
      reads += beat >= read.address && beat < read.address + 32ull * read.length;
    ctx.check(reads == 1, format("beat 0x%010llx read %zu times, once expected", (unsigned long long)beat, reads));
  }
  check_idle(ctx, dut);
  check_errors(ctx, dut, reg::kClientDoppler, 2);
}

// SLVERR on one random record burst and DECERR on one random exponent write
// of frame 1's write-back. The data is written whatever the response, so
// both frames are compared in full, frame 1 with BAD in its header.
void write_back_errors(TestContext& ctx) {
  PortBench port(ctx);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  const PortCase& setup = port.setup;
  const Beat record = random_mantissa_beat(random, setup.backend);
  const Beat exponent = random_exponent_beat(random, setup.backend);
  const uint64_t exponent_byte =
      setup.backend.exponent_address(1, exponent.pair, exponent.slot, draw(random, 0, setup.backend.chirps() - 1));
  dut.memory.inject_error(record.first, record.first + 31, reg::kSlverr, 1, int(reg::kClientDoppler));
  dut.memory.inject_error(exponent_byte, exponent_byte, reg::kDecerr, 1, int(reg::kClientDoppler));
  ctx.note(format("SLVERR on the write-back burst touching 0x%010llx, DECERR on the exponent write at 0x%010llx",
                  (unsigned long long)record.first, (unsigned long long)exponent_byte));
  run_compared(ctx, port, true);
  check_errors(ctx, dut, reg::kClientDoppler, 2);
}

// SLVERR on the list burst holding one random record of frame 1 and DECERR
// on its header. The header carries BAD for the record, DETECTIONS still
// follows the header's response, and both lists equal the model.
void list_errors(TestContext& ctx) {
  PortBench port(ctx);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  const PortCase& setup = port.setup;
  const FullRun run = run_frames(port);

  // Frame 1 is still in its front end or DOPPLER here, so its list is known
  // before it is written
  const BackendFrame expected = backend_frame(setup.backend, run.expected, 1, true);
  const size_t records = expected.result.list.size();
  const uint64_t base = setup.backend.list_base[1];
  const uint32_t phase = dut.host.read(reg::kBeStatus);
  ctx.check(!(phase & reg::kBeBufferB) || (phase & reg::kBePhaseMask) != reg::kBePhaseList,
            format("BE_STATUS 0x%x: frame 1 already in LIST when its errors are set", phase));
  size_t planned = 1;
  if (records > 0) {
    const uint64_t chosen = base + 32 + 32 * draw(random, 0, unsigned(records) - 1);
    dut.memory.inject_error(chosen, chosen + 31, reg::kSlverr, 1, int(reg::kClientList));
    ctx.note(format("SLVERR on the list burst holding the record at 0x%010llx of %zu", (unsigned long long)chosen,
                    records));
    ++planned;
  } else {
    ctx.note("frame 1 lists no record, so only its header fails");
  }
  dut.memory.inject_error(base, base + 31, reg::kDecerr, 1, int(reg::kClientList));

  compare_frames(ctx, dut, setup, run, true);
  check_idle(ctx, dut);
  check_errors(ctx, dut, reg::kClientList, planned);
}

// ANGLE FETCH ERRORS

// Angles on over an az x el grid with random unit steering words, random
// calibration near unity and random TDM steps, and M large enough that the
// list never overflows
void angles_on(std::mt19937_64& random, model::BackendConfig& backend, unsigned az_count, unsigned el_count) {
  backend.aoa_enable = true;
  backend.az_count = az_count;
  backend.el_count = el_count;
  backend.beam_shift = 16 + unsigned(random() % 4);
  backend.list_depth = 1024;
  auto unit = [&random](double gain) {
    const double phase = 2.0 * M_PI * double(random() % 4096) / 4096.0;
    return model::complex_word(int(std::lround(gain * std::cos(phase))), int(std::lround(gain * std::sin(phase))));
  };
  for (uint32_t& word : backend.calibration) word = unit(16384.0 * (0.5 + 0.7 * double(random() % 1000) / 1000.0));
  for (unsigned a = 0; a < backend.vectors(); ++a)
    for (unsigned v = 0; v < 16 * backend.num_slots; ++v)
      backend.steering[size_t(a) * model::kVirtualChannels + v] = unit(32767.0);
  for (uint16_t& step : backend.tdm_step) step = uint16_t(random());
}

// AOA_CTRL, AOA_GRID, table 4 whole, tables 5 and 6 for the vectors and
// channels in use and table 7 whole; every table write must be taken
void program_angles(Device& device, const model::BackendConfig& backend) {
  device.host.write(reg::kAoaCtrl, (backend.aoa_enable ? 1u : 0u) | (backend.beam_shift << 8));
  device.host.write(reg::kAoaGrid, backend.az_count | (backend.el_count << 16));
  unsigned refused = 0;
  auto put = [&](uint32_t word) { refused += device.host.write_response(reg::kTableData, word) != reg::kOkay; };
  device.host.write(reg::kTableAddr, reg::kTableCalibration << 16);
  for (uint32_t word : backend.calibration) put(word);
  for (unsigned a = 0; a < backend.vectors(); ++a) {
    device.host.write(reg::kTableAddr,
                      (model::Angle::steering_table(a) << 16) | model::Angle::steering_index(a, 0));
    for (unsigned v = 0; v < 16 * backend.num_slots; ++v) put(backend.steering_word(a, v));
  }
  device.host.write(reg::kTableAddr, reg::kTableTdmStep << 16);
  for (uint16_t step : backend.tdm_step) put(step);
  if (refused) throw Failure(format("%u angle table writes refused before the run", refused));
}

// Beats that the angle fetch reads for a detection: the half record of its
// bin in every slot, and the exponent-plane beats that hold its S bytes
std::set<uint64_t> fetch_beats(const model::BackendConfig& backend, unsigned buffer,
                               const model::Detection& detection) {
  std::set<uint64_t> beats;
  for (unsigned t = 0; t < backend.num_slots; ++t) {
    beats.insert(backend.record_address(buffer, detection.row / 2, t, detection.doppler_bin) +
                 32 * (detection.row % 2));
    beats.insert(backend.exponent_address(buffer, detection.row / 2, t, detection.doppler_bin) & ~uint64_t(31));
  }
  return beats;
}

// Zeros in place of the 32 bytes of each failed beat of a cube: the
// mantissa bytes of a record half, or the exponent bytes the beat holds
void zero_beats(model::Cube& cube, const model::BackendConfig& backend, unsigned buffer,
                const std::set<uint64_t>& failed) {
  const uint64_t mant = backend.cube_mant[buffer];
  const uint64_t exp = backend.cube_exp[buffer];
  const uint64_t records = cube.records.size();
  for (uint64_t beat : failed) {
    if (beat >= mant && beat < mant + records * model::kRecordBytes) {
      model::Record& record = cube.records[(beat - mant) / model::kRecordBytes];
      std::fill_n(record.bytes.begin() + (beat - mant) % model::kRecordBytes, 32, uint8_t(0));
    } else if (beat >= exp && beat < exp + records) {
      for (uint64_t index = beat - exp; index < std::min(records, beat - exp + 32); ++index)
        cube.records[index].exponents = 0;
    } else {
      throw Failure(format("failed beat 0x%010llx outside the frame's cube", (unsigned long long)beat));
    }
  }
}

// The detection's angle fields from the Doppler cube with zeros in place
// of each failed beat of its own fetch
model::Detection zeroed_angles(const model::BackendConfig& backend, const BackendFrame& frame, size_t position,
                               const std::set<uint64_t>& failed) {
  model::Cube cube = frame.result.doppler;
  zero_beats(cube, backend, frame.buffer, failed);
  std::vector<model::Detection> one{frame.result.list.at(position)};
  model::Angle::apply(backend, cube, one);
  return one.front();
}

// The frame's back end from the range cube as its Doppler fetch took it,
// with zeros in place of each failed beat, and BAD in its header
BackendFrame fetched_with_zeros(const model::BackendConfig& backend, const Expected& front, uint32_t frame,
                                const std::set<uint64_t>& failed) {
  BackendFrame result = backend_frame(backend, front, frame, true);
  std::vector<std::vector<model::Record>> records;
  for (const model::ChirpResult& chirp : front.chirps)
    if (chirp.status.frame == frame) records.push_back(chirp.records);
  model::Cube cube = model::cube_from_chirps(backend, records);
  zero_beats(cube, backend, result.buffer, failed);
  result.result = model::Backend::frame(backend, cube);
  result.write_back = model::Backend::write_back(backend, result.buffer, result.result.doppler);
  result.list = model::Backend::list_writes(backend, result.buffer, result.result, result.facts);
  return result;
}

// A planned error of the angle fetch: the mantissa beat or the exponent
// beat of one slot of a detection, every beat of a detection's first
// exponent request, or the last beat of the last request of the frame
enum class FetchFault { kMantissaBeat, kExponentBeat, kExponentRequest, kLastBeat };
struct FetchError {
  FetchFault fault;
  size_t detection = 0;
  unsigned slot = 0;
  unsigned response = reg::kSlverr;
  bool placed = false;
};

// Follows the angle fetch of one frame in the memory's logs. The fetch
// starts once every write-back response of the frame has returned, and it
// reads the detections in list order, each detection's beats before the
// next one's. Each planned error is given to its read as the read is taken,
// so the error lands on that read whatever other reads share the address.
class AngleFetchWatch {
 public:
  struct Read {
    size_t position;   // in the memory's read log
    size_t detection;  // list position
    uint64_t address;
    unsigned length;
    bool exponent;
  };

  AngleFetchWatch(Device& device, const model::BackendConfig& backend, const BackendFrame& frame,
                  std::vector<FetchError> plan)
      : device_(device), backend_(backend), frame_(frame), plan_(std::move(plan)) {
    const size_t records = size_t(backend.pairs()) * backend.num_slots * backend.chirps();
    mant_ = {backend.cube_mant[frame.buffer], backend.cube_mant[frame.buffer] + records * model::kRecordBytes};
    exp_ = {backend.cube_exp[frame.buffer], backend.cube_exp[frame.buffer] + records};
    write_backs_ = 2 * records;
    if (!frame.result.list.empty()) due_ = fetch_beats(backend, frame.buffer, frame.result.list.front());
  }

  void step() {
    harness::AxiMemory& memory = device_.memory;
    const std::vector<harness::WriteBurst>& bursts = memory.bursts();
    if (!started_) {
      for (; burst_scan_ < bursts.size(); ++burst_scan_)
        if (bursts[burst_scan_].id == reg::kClientDoppler && in_cube(bursts[burst_scan_].address))
          pending_.push_back(burst_scan_);
      while (!pending_.empty() && bursts[pending_.front()].response_cycle >= 0) {
        last_response_ = std::max(last_response_, bursts[pending_.front()].response_cycle);
        pending_.pop_front();
        ++answered_;
      }
      if (answered_ < write_backs_) return;
      started_ = true;
    }
    const std::vector<harness::ReadBurstLog>& reads = memory.reads();
    for (; read_scan_ < reads.size(); ++read_scan_) {
      const harness::ReadBurstLog& read = reads[read_scan_];
      if (!in_cube(read.address) || read.address_cycle <= last_response_) continue;
      take(read_scan_, read);
    }
  }

  // After the frame's list: every detection fetched, every error placed
  // and given exactly on its beat
  void check(TestContext& ctx) const {
    for (const std::string& fault : faults_) ctx.check(false, fault);
    ctx.check(started_, format("the write-back of frame %u never completed in the memory log", frame_.frame));
    ctx.check(detection_ == frame_.result.list.size(),
              format("angle fetch of frame %u: %zu of %zu detections fetched whole", frame_.frame, detection_,
                     frame_.result.list.size()));
    for (const FetchError& error : plan_)
      ctx.check(error.placed, format("planned error of detection %zu not placed on a read", error.detection));
    std::multiset<uint64_t> planned;
    for (const auto& entry : failed_) planned.insert(entry.second.begin(), entry.second.end());
    std::multiset<uint64_t> given;
    for (const auto& error : device_.memory.given_errors())
      if (!error.write) given.insert(error.address);
    ctx.check(given == planned, format("%zu read errors given, %zu planned on the angle fetch of frame %u",
                                       given.size(), planned.size(), frame_.frame));
  }

  const std::map<size_t, std::set<uint64_t>>& failed() const { return failed_; }
  const std::vector<Read>& reads() const { return reads_; }
  size_t planned_beats() const {
    size_t beats = 0;
    for (const auto& entry : failed_) beats += entry.second.size();
    return beats;
  }

 private:
  bool in_cube(uint64_t address) const {
    return (address >= mant_.first && address < mant_.second) || (address >= exp_.first && address < exp_.second);
  }

  void take(size_t position, const harness::ReadBurstLog& read) {
    const std::vector<model::Detection>& list = frame_.result.list;
    if (detection_ >= list.size()) {
      faults_.push_back(format("angle read at 0x%010llx after every detection of frame %u was fetched",
                               (unsigned long long)read.address, frame_.frame));
      return;
    }
    const bool exponent = read.address >= exp_.first;
    reads_.push_back(Read{position, detection_, read.address, read.length, exponent});
    for (unsigned beat = 0; beat < read.length; ++beat)
      if (!due_.erase(read.address + 32ull * beat))
        faults_.push_back(format("angle read of beat 0x%010llx is not due for detection %zu (row %u, bin %u)",
                                 (unsigned long long)(read.address + 32ull * beat), detection_,
                                 list[detection_].row, list[detection_].doppler_bin));

    const model::Detection& detection = list[detection_];
    for (FetchError& error : plan_) {
      if (error.placed) continue;
      if (error.fault == FetchFault::kLastBeat) {
        if (detection_ + 1 == list.size() && due_.empty()) place(error, position, read, read.length - 1);
        continue;
      }
      if (error.detection != detection_) continue;
      if (error.fault == FetchFault::kMantissaBeat && !exponent &&
          read.address == backend_.record_address(frame_.buffer, detection.row / 2, error.slot, detection.doppler_bin) +
                              32 * (detection.row % 2)) {
        place(error, position, read, 0);
      } else if (error.fault == FetchFault::kExponentBeat && exponent) {
        const uint64_t beat =
            backend_.exponent_address(frame_.buffer, detection.row / 2, error.slot, detection.doppler_bin) &
            ~uint64_t(31);
        if (beat >= read.address && beat < read.address + 32ull * read.length)
          place(error, position, read, unsigned((beat - read.address) / 32));
      } else if (error.fault == FetchFault::kExponentRequest && exponent) {
        for (unsigned beat = 0; beat < read.length; ++beat) place(error, position, read, beat);
      }
    }
    if (due_.empty() && ++detection_ < list.size()) due_ = fetch_beats(backend_, frame_.buffer, list[detection_]);
  }

  void place(FetchError& error, size_t position, const harness::ReadBurstLog& read, unsigned beat) {
    device_.memory.inject_burst_read_error(position, beat, error.response);
    failed_[detection_].insert(read.address + 32ull * beat);
    error.placed = true;
  }

  Device& device_;
  model::BackendConfig backend_;
  const BackendFrame frame_;
  std::vector<FetchError> plan_;
  std::pair<uint64_t, uint64_t> mant_;
  std::pair<uint64_t, uint64_t> exp_;
  size_t write_backs_ = 0;
  size_t burst_scan_ = 0;
  std::deque<size_t> pending_;
  size_t answered_ = 0;
  int64_t last_response_ = -1;
  bool started_ = false;
  size_t read_scan_ = 0;
  size_t detection_ = 0;
  std::set<uint64_t> due_;
  std::vector<Read> reads_;
  std::map<size_t, std::set<uint64_t>> failed_;
  std::vector<std::string> faults_;
};

// Slots of a detection whose beat, zeroed, changes its angle fields in the
// model, so that a fetch that used the beat's data would be seen
std::vector<unsigned> telling_slots(const model::BackendConfig& backend, const BackendFrame& frame, size_t position,
                                    bool exponent) {
  const model::Detection& detection = frame.result.list[position];
  std::vector<unsigned> slots;
  for (unsigned t = 0; t < backend.num_slots; ++t) {
    const uint64_t beat =
        exponent ? backend.exponent_address(frame.buffer, detection.row / 2, t, detection.doppler_bin) & ~uint64_t(31)
                 : backend.record_address(frame.buffer, detection.row / 2, t, detection.doppler_bin) +
                       32 * (detection.row % 2);
    if (zeroed_angles(backend, frame, position, {beat}).bytes() != detection.bytes()) slots.push_back(t);
  }
  return slots;
}

using FetchPlanner = std::function<std::vector<FetchError>(std::mt19937_64& random, TestContext& ctx,
                                                           const model::BackendConfig& backend,
                                                           const BackendFrame& frame)>;

// Targets on range bins inside the map, so that the list holds several
// detections
void add_map_targets(std::mt19937_64& random, PortCase& setup, unsigned count) {
  const double bin_hz = 50.0e6 / setup.config.decimation() / setup.config.fft_size();
  for (unsigned k = 0; k < count; ++k) {
    scene::Target target;
    target.range_m = (2 + random() % (setup.config.bin_count - 4)) * bin_hz * scene::kLightSpeed /
                     (2.0 * setup.scene.slope_hz_per_s);
    target.velocity_mps = -20.0 + 40.0 * double(random() % 1000) / 1000.0;
    target.azimuth_deg = -40.0 + 80.0 * double(random() % 1000) / 1000.0;
    target.elevation_deg = -10.0 + 20.0 * double(random() % 1000) / 1000.0;
    target.amplitude_dbfs = -15.0 - 15.0 * double(random() % 1000) / 1000.0;
    setup.scene.targets.push_back(target);
  }
}

// The order checks of the back end with the angle fetch reading the cube
// after the write-back: reads issued up to the frame's last write-back
// response are the Doppler fetch's, each segment read before its write-back
// began and every mantissa beat read. The list follows the last write-back
// response and the header the last record response.
void check_order_with_angles(TestContext& ctx, Device& device, const BackendFrame& expected,
                             const model::BackendConfig& config) {
  const uint64_t mant = config.cube_mant[expected.buffer];
  const uint64_t exp = config.cube_exp[expected.buffer];
  const uint64_t segment_bytes = uint64_t(config.chirps()) * model::kRecordBytes;
  const size_t segments = size_t(config.pairs()) * config.num_slots;
  const uint64_t mant_end = mant + segment_bytes * segments;
  const uint64_t exp_end = exp + uint64_t(config.chirps()) * segments;

  std::vector<int64_t> first_write(segments, INT64_MAX);
  int64_t last_write_back_response = -1;
  int64_t first_list_address = INT64_MAX;
  int64_t header_address = -1;
  int64_t last_record_response = -1;
  size_t outstanding = 0;
  for (const harness::WriteBurst& burst : device.memory.bursts()) {
    const bool in_mant = burst.address >= mant && burst.address < mant_end;
    if (burst.id == reg::kClientDoppler && (in_mant || (burst.address >= exp && burst.address < exp_end))) {
      if (burst.response_cycle < 0) ++outstanding;
      last_write_back_response = std::max(last_write_back_response, burst.response_cycle);
      if (in_mant) {
        const size_t segment = size_t((burst.address - mant) / segment_bytes);
        first_write[segment] = std::min(first_write[segment], burst.address_cycle);
      }
    } else if (burst.id == reg::kClientList && burst.address >= expected.list_base &&
               burst.address < expected.list_base + 32 + 32 * 1024) {
      first_list_address = std::min(first_list_address, burst.address_cycle);
      if (burst.address == expected.list_base)
        header_address = burst.address_cycle;
      else
        last_record_response = std::max(last_record_response, burst.response_cycle);
    }
  }

  std::vector<int64_t> last_read(segments, -1);
  std::vector<uint8_t> covered(segments * config.chirps() * 2, 0);
  for (const harness::ReadBurstLog& read : device.memory.reads()) {
    if (read.address < mant || read.address >= mant_end || read.address_cycle > last_write_back_response) continue;
    for (unsigned beat = 0; beat < read.length; ++beat) {
      const uint64_t offset = read.address - mant + 32ull * beat;
      if (offset >= mant_end - mant) break;
      const size_t segment = size_t(offset / segment_bytes);
      last_read[segment] = std::max(last_read[segment], read.address_cycle);
      covered[offset / 32] = 1;
    }
  }
  size_t late_reads = 0;
  for (size_t segment = 0; segment < segments; ++segment)
    late_reads += first_write[segment] != INT64_MAX && last_read[segment] >= first_write[segment];
  const size_t unread = size_t(std::count(covered.begin(), covered.end(), 0));
  ctx.note(format("frame %u order: %zu segments, %zu read by the Doppler fetch after their write-back began, %zu "
                  "mantissa beats not read; last write-back response %lld, first list address %lld, last record "
                  "response %lld, header %lld",
                  expected.frame, segments, late_reads, unread, (long long)last_write_back_response,
                  (long long)first_list_address, (long long)last_record_response, (long long)header_address));
  ctx.check(late_reads == 0 && unread == 0 && outstanding == 0,
            format("frame %u: %zu segments read after their write-back began, %zu mantissa beats never read, %zu "
                   "write-back bursts without a response",
                   expected.frame, late_reads, unread, outstanding));
  ctx.check(first_list_address > last_write_back_response && header_address > last_record_response,
            format("frame %u: list address in cycle %lld against the last write-back response in %lld, header in "
                   "%lld against the last record response in %lld",
                   expected.frame, (long long)first_list_address, (long long)last_write_back_response,
                   (long long)header_address, (long long)last_record_response));
}

// Two frames with angles on, their back ends held by BACKEND_PAUSE until
// both front ends are done, so the model's list of frame 0 is known before
// its angle fetch. The planned errors go to frame 0's angle fetch. Frame 0
// is compared with the model that takes each failed beat as zero, with BAD
// in its header; its write-back and map are compared in full. Frame 1 must
// be exact. The errors must be counted, recorded for client 3 and raise
// IRQ_STATUS.ERROR and irq.
void angle_fetch_errors(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned az_count,
                        unsigned el_count, const FetchPlanner& planner) {
  PortBench port(ctx, slots, log2_chirps, 7, 32);
  std::mt19937_64& random = port.random;
  Device& dut = port.dut;
  PortCase& setup = port.setup;
  add_map_targets(random, setup, 4);
  angles_on(random, setup.backend, az_count, el_count);
  const std::string rule = setup.backend.check();
  if (!rule.empty()) throw Failure("setting breaks a rule of the model: " + rule);
  ctx.note(format("S %u, Nc %u, R 32, %u x %u vectors, BEAM_SHIFT %u", slots, 1u << log2_chirps, az_count, el_count,
                  setup.backend.beam_shift));

  // irq with only IRQ_ENABLE.ERROR set, from the start
  auto irq_rise = std::make_shared<int64_t>(-1);
  Sim& sim = port.bench.sim;
  sim.on_core_rise([&dut, &sim, irq_rise] {
    if (*irq_rise < 0 && dut.top().irq) *irq_rise = sim.core_cycle();
  });

  const FullRun run = run_frames(port, reg::kBackendPause, [&](Device& device) {
    program_angles(device, setup.backend);
    device.host.write(reg::kIrqEnable, reg::kIrqError);
  });
  const BackendFrame clean = backend_frame(setup.backend, run.expected, 0);
  const BackendFrame next = backend_frame(setup.backend, run.expected, 1);
  ctx.note(format("model: %zu and %zu detections in frames 0 and 1", clean.result.list.size(),
                  next.result.list.size()));
  if (clean.result.list.empty()) throw Failure("frame 0 lists no detection, the case needs one");
  const uint32_t paused = dut.host.read(reg::kBeStatus);
  ctx.check((paused & reg::kBePhaseMask) == reg::kBePhaseIdle && dut.memory.reads().empty(),
            format("BE_STATUS 0x%x and %zu reads under BACKEND_PAUSE", paused, dut.memory.reads().size()));

  auto watch = std::make_shared<AngleFetchWatch>(dut, setup.backend, clean, planner(random, ctx, setup.backend, clean));
  sim.on_core_rise([watch] { watch->step(); });
  dut.host.write(reg::kCtrl, reg::kRun);

  // Frame 0 with zeros in place of the failed beats
  const uint32_t count = wait_list(dut, 0, setup.budget);
  BackendFrame failed = clean;
  failed.facts.bad = true;
  size_t changed = 0;
  for (const auto& [position, beats] : watch->failed()) {
    model::Detection& detection = failed.result.list[position];
    detection = zeroed_angles(setup.backend, clean, position, beats);
    const bool differs = detection.bytes() != clean.result.list[position].bytes();
    changed += differs;
    std::string addresses;
    for (uint64_t beat : beats) addresses += format(" 0x%010llx", (unsigned long long)beat);
    ctx.note(format("detection %zu (row %u, bin %u): failed beats%s; model angle az %u el %u power %u, %s", position,
                    detection.row, detection.doppler_bin, addresses.c_str(), detection.azimuth, detection.elevation,
                    detection.beam_power, differs ? "changed by the zeros" : "the same as with the data"));
  }
  failed.list = model::Backend::list_writes(setup.backend, failed.buffer, failed.result, failed.facts);
  ctx.check(count == clean.result.list.size(),
            format("LIST_COUNT %u for frame 0, model %zu", count, clean.result.list.size()));
  const size_t cell = compare_frame(ctx, dut, setup, failed, 0, false);

  // The next frame exact
  wait_list(dut, 1, setup.budget);
  compare_frame(ctx, dut, setup, next, cell, true);
  check_idle(ctx, dut);

  watch->check(ctx);
  ctx.note(format("%zu angle reads of frame 0, %zu beats given an error, %zu detections whose angle fields the zeros "
                  "change",
                  watch->reads().size(), watch->planned_beats(), changed));
  check_errors(ctx, dut, reg::kClientAngle, watch->planned_beats());
  for (unsigned e : {reg::err::kChirpOverrun, reg::err::kFifoOverflow, reg::err::kFrameDropped,
                     reg::err::kFrameAborted, reg::err::kListOverflow, reg::err::kConfigRefused}) {
    const uint32_t errors = read_err_count(dut, e);
    ctx.check(errors == 0, format("ERR_COUNT[%u] reads %u, none expected", e, errors));
  }
  const FrameReport report = read_frame_report(dut);
  ctx.check(report.number == 1 && report.has(reg::kFrameValid) && !report.has(reg::kFrameBad),
            format("FRAME_STATUS 0x%x, FRAME_NUMBER %u: frame 1 valid and not BAD expected", report.status,
                   report.number));

  // irq rises after the first error beat and falls with IRQ_STATUS.ERROR
  const auto& given = dut.memory.given_errors();
  const int64_t first = given.empty() ? -1 : given.front().cycle;
  ctx.note(format("first error beat in cycle %lld, irq high from cycle %lld", (long long)first,
                  (long long)*irq_rise));
  ctx.check(first >= 0 && *irq_rise > first, "irq not raised after the first error beat, or raised before it");
  ctx.check(dut.top().irq, "irq low before IRQ_STATUS.ERROR is cleared");
  dut.host.write(reg::kIrqStatus, reg::kIrqError);
  sim.run_core_cycles(4);
  ctx.check(!dut.top().irq, "irq still high 4 cycles after the write that clears IRQ_STATUS.ERROR");
}

// Detections of frame 0 in random order
std::vector<size_t> shuffled(std::mt19937_64& random, size_t count) {
  std::vector<size_t> order(count);
  for (size_t n = 0; n < count; ++n) order[n] = n;
  std::shuffle(order.begin(), order.end(), random);
  return order;
}

// One beat: SLVERR on the mantissa beat of one slot and DECERR on the
// exponent beat of one slot, each of a random detection whose angle fields
// the zeroed beat changes
std::vector<FetchError> plan_single_beats(std::mt19937_64& random, TestContext& ctx,
                                          const model::BackendConfig& backend, const BackendFrame& frame) {
  std::vector<FetchError> plan;
  for (const auto& [exponent, response] : {std::pair<bool, unsigned>{false, reg::kSlverr}, {true, reg::kDecerr}}) {
    for (size_t position : shuffled(random, frame.result.list.size())) {
      const std::vector<unsigned> slots = telling_slots(backend, frame, position, exponent);
      if (slots.empty()) continue;
      const unsigned slot = slots[random() % slots.size()];
      plan.push_back(
          FetchError{exponent ? FetchFault::kExponentBeat : FetchFault::kMantissaBeat, position, slot, response});
      ctx.note(format("%s on the %s beat of slot %u of detection %zu", response == reg::kSlverr ? "SLVERR" : "DECERR",
                      exponent ? "exponent" : "mantissa", slot, position));
      break;
    }
  }
  if (plan.size() != 2) throw Failure("no detection whose angle fields a zeroed beat of each plane changes");
  return plan;
}

// A whole burst: SLVERR on every beat of one detection's exponent request
// and DECERR on every beat of another's
std::vector<FetchError> plan_exponent_requests(std::mt19937_64& random, TestContext& ctx,
                                               const model::BackendConfig&, const BackendFrame& frame) {
  const std::vector<size_t> order = shuffled(random, frame.result.list.size());
  if (order.size() < 2) throw Failure("frame 0 lists fewer than two detections, the case needs two");
  ctx.note(format("SLVERR on every beat of the exponent request of detection %zu, DECERR on that of detection %zu",
                  order[0], order[1]));
  return {FetchError{FetchFault::kExponentRequest, order[0], 0, reg::kSlverr},
          FetchError{FetchFault::kExponentRequest, order[1], 0, reg::kDecerr}};
}

// The last beat of the frame's last fetch request
std::vector<FetchError> plan_last_beat(std::mt19937_64&, TestContext& ctx, const model::BackendConfig&,
                                       const BackendFrame& frame) {
  ctx.note(format("SLVERR on the last beat of the last angle read of frame 0 (detection %zu)",
                  frame.result.list.size() - 1));
  return {FetchError{FetchFault::kLastBeat, 0, 0, reg::kSlverr}};
}

}  // namespace

// R beats back to back in long runs
CTG_TEST(ports_read_data_back_to_back) { read_bunches(ctx); }

// B responses bunched and delayed
CTG_TEST(ports_write_responses_bunched) { response_bunches(ctx); }

// Every write response held until an ID has 64 bursts open or AW stops
CTG_TEST(ports_write_responses_held_to_limit) { responses_held_to_limit(ctx); }

// awready, wready and arready toggling every cycle
CTG_TEST(ports_readies_toggle_every_cycle) { readies_toggle(ctx); }

// awready, wready and arready low for long stretches
CTG_TEST(ports_readies_low_long) { readies_long_low(ctx); }

// Every channel changing its behaviour at random over the run
CTG_TEST(ports_random_handshakes) { random_handshakes(ctx, 2, 4, 7, 64); }

// The same at 12 slots of 16 loops with 128 bins, and over the default frame
// at its data rate within the promised write stalls
CTG_TEST(ports_random_handshakes_s12_nc16) { random_handshakes(ctx, 12, 4, 7, 128); }
CTG_TEST(ports_random_handshakes_default) { random_handshakes(ctx, 12, 6, 9, 512, true); }

// SLVERR and DECERR on read beats of the Doppler fetch
CTG_TEST(ports_doppler_fetch_read_errors) { fetch_errors(ctx); }

// The same at Nc = 32, frame 1 compared with the failed beats as zero
CTG_TEST(ports_doppler_fetch_errors_zeroed) { fetch_errors_zeroed(ctx); }

// SLVERR and DECERR on write-back responses
CTG_TEST(ports_write_back_write_errors) { write_back_errors(ctx); }

// SLVERR on a list record and DECERR on the list header
CTG_TEST(ports_list_write_errors) { list_errors(ctx); }

// SLVERR and DECERR on single beats of the angle fetch, S = 2 and Nc = 64
CTG_TEST(ports_angle_fetch_read_errors) { angle_fetch_errors(ctx, 2, 6, 5, 3, plan_single_beats); }

// SLVERR and DECERR on every beat of exponent requests of ceil(S / 2)
// beats, S = 5 and Nc = 16
CTG_TEST(ports_angle_fetch_burst_errors) { angle_fetch_errors(ctx, 5, 4, 8, 2, plan_exponent_requests); }

// SLVERR on the last beat of the frame's last angle read, S = 4 and Nc = 32
CTG_TEST(ports_angle_fetch_last_beat_error) { angle_fetch_errors(ctx, 4, 5, 4, 4, plan_last_beat); }

#endif

}  // namespace ctg::tests
