#include <algorithm>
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

// Two slots of 16 loops at N = 128 with 64 bins unless chosen otherwise,
// low CFAR scales so the lists hold a few records
PortCase port_case(std::mt19937_64& random, unsigned slots = 2, unsigned log2_chirps = 4, unsigned log2_fft = 7,
                   unsigned bins = 64) {
  PortCase setup;
  setup.config = backend_front(random, slots, log2_chirps, log2_fft, bins);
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

// Two frames of one APPLY (buffers A and B) through the back end, with
// counts and logs cleared first
FullRun run_frames(Bench& bench, const PortCase& setup) {
  Device& dut = bench.dut();
  dut.memory.storage().clear_counts();
  dut.memory.clear_log();
  harness::RdMonitor::instance().clear();
  return full_frames(bench, setup.config, setup.scene, 2, 0, 0, [&](Device& device) {
    program_backend(device, setup.backend);
    write_backend_tables(device, setup.backend);
  });
}

// CHECKS

// Both frames compared in full: write-back, RD map, list and memory order
void compare_frames(TestContext& ctx, Device& device, const PortCase& setup, const FullRun& run, bool bad_second) {
  size_t cell = 0;
  for (uint32_t frame = 0; frame < 2; ++frame) {
    const BackendFrame expected = backend_frame(setup.backend, run.expected, frame, frame == 1 && bad_second);
    wait_list(device, frame, setup.budget);
    compare_write_back(ctx, device, expected);
    cell = compare_rd_map(ctx, expected, cell);
    compare_list(ctx, device, expected, frame == 1);
    check_backend_order(ctx, device, expected, setup.backend);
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
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random);
  dut.memory.set_bandwidth(40.0e9);
  const int64_t phase = draw(random, 0, 2599);
  every_cycle(dut, [&dut, phase](int64_t cycle) {
    if ((cycle + phase) % 2600 == 0) dut.memory.hold_read_data(2000);
  });
  const FullRun run = run_frames(bench, setup);
  compare_frames(ctx, dut, setup, run, false);
  check_idle(ctx, dut);
  check_no_error(ctx, dut);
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
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random);
  dut.memory.set_id_response_latency(reg::kClientDoppler, draw(random, 200, 900));
  dut.memory.set_id_response_latency(reg::kClientList, draw(random, 200, 900));
  const int64_t phase = draw(random, 0, 1999);
  every_cycle(dut, [&dut, phase](int64_t cycle) {
    if ((cycle + phase) % 2000 == 0) dut.memory.hold_responses(1500);
  });
  const FullRun run = run_frames(bench, setup);
  compare_frames(ctx, dut, setup, run, false);
  check_idle(ctx, dut);
  check_no_error(ctx, dut);
  const int64_t longest = dut.memory.longest_response_run();
  ctx.note(format("%zu write bursts, longest run of B handshakes in consecutive cycles %lld", dut.memory.bursts().size(),
                  (long long)longest));
  ctx.check(longest >= 16, format("longest run of B handshakes %lld, the stimulus needs at least 16", (long long)longest));
}

// READIES

// awready, wready and arready high only in every other cycle for the whole
// run
void readies_toggle(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random);
  dut.memory.toggle_readies(true, true, true);
  const FullRun run = run_frames(bench, setup);
  compare_frames(ctx, dut, setup, run, false);
  check_idle(ctx, dut);
  check_no_error(ctx, dut);
}

// AW and W held low together, and AR alone, for 2,000 to 7,680 cycles
// (20 us) at a time with gaps of 500 to 4,000 cycles, each channel on its
// own random plan over the whole run
void readies_long_low(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random);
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
  write_plan->next = bench.sim.core_cycle() + draw(random, 0, 4000);
  read_plan->next = bench.sim.core_cycle() + draw(random, 0, 4000);
  every_cycle(dut, [&dut, write_plan, read_plan, step](int64_t cycle) {
    step(*write_plan, cycle, [&dut](int64_t length) { dut.memory.stall_writes(length); });
    step(*read_plan, cycle, [&dut](int64_t length) { dut.memory.stall_read_addresses(length); });
  });
  const FullRun run = run_frames(bench, setup);
  compare_frames(ctx, dut, setup, run, false);
  check_idle(ctx, dut);
  check_no_error(ctx, dut);
  ctx.note(format("AW and W held low %lld times for %lld cycles in all, AR %lld times for %lld cycles",
                  (long long)write_plan->stalls, (long long)write_plan->cycles, (long long)read_plan->stalls,
                  (long long)read_plan->cycles));
}

// RANDOM HANDSHAKES

void random_handshakes(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned log2_fft, unsigned bins) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random, slots, log2_chirps, log2_fft, bins);
  const std::shared_ptr<HandshakeDraws> draws = vary_memory_handshakes(dut, random);
  const FullRun run = run_frames(bench, setup);
  compare_frames(ctx, dut, setup, run, false);
  check_idle(ctx, dut);
  check_no_error(ctx, dut);
  note_handshakes(ctx, dut, *draws);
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
// beat of frame 1's Doppler fetch. The data of a failed beat is not
// specified, so its segments' write-back and frame 1's map and records are
// not compared; frame 0 is compared in full.
void fetch_errors(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random);
  const Beat mantissa = random_mantissa_beat(random, setup.backend);
  const Beat exponent = random_exponent_beat(random, setup.backend);
  dut.memory.inject_read_error(mantissa.first, mantissa.first + 31, reg::kSlverr);
  dut.memory.inject_read_error(exponent.first, exponent.first + 31, reg::kDecerr);
  ctx.note(format("SLVERR on the read beat at 0x%010llx (pair %u, slot %u), DECERR on 0x%010llx (pair %u, slot %u)",
                  (unsigned long long)mantissa.first, mantissa.pair, mantissa.slot, (unsigned long long)exponent.first,
                  exponent.pair, exponent.slot));
  const FullRun run = run_frames(bench, setup);

  const BackendFrame clean = backend_frame(setup.backend, run.expected, 0);
  wait_list(dut, 0, setup.budget);
  compare_write_back(ctx, dut, clean);
  compare_rd_map(ctx, clean, 0);
  compare_list(ctx, dut, clean, false);
  check_backend_order(ctx, dut, clean, setup.backend);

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

// SLVERR on one random record burst and DECERR on one random exponent write
// of frame 1's write-back. The data is written whatever the response, so
// both frames are compared in full, frame 1 with BAD in its header.
void write_back_errors(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random);
  const Beat record = random_mantissa_beat(random, setup.backend);
  const Beat exponent = random_exponent_beat(random, setup.backend);
  const uint64_t exponent_byte =
      setup.backend.exponent_address(1, exponent.pair, exponent.slot, draw(random, 0, setup.backend.chirps() - 1));
  dut.memory.inject_error(record.first, record.first + 31, reg::kSlverr, 1, int(reg::kClientDoppler));
  dut.memory.inject_error(exponent_byte, exponent_byte, reg::kDecerr, 1, int(reg::kClientDoppler));
  ctx.note(format("SLVERR on the write-back burst touching 0x%010llx, DECERR on the exponent write at 0x%010llx",
                  (unsigned long long)record.first, (unsigned long long)exponent_byte));
  const FullRun run = run_frames(bench, setup);
  compare_frames(ctx, dut, setup, run, true);
  check_idle(ctx, dut);
  check_errors(ctx, dut, reg::kClientDoppler, 2);
}

// SLVERR on the list burst holding one random record of frame 1 and DECERR
// on its header. The header carries BAD for the record, DETECTIONS still
// follows the header's response, and both lists equal the model.
void list_errors(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  const PortCase setup = port_case(random);
  const FullRun run = run_frames(bench, setup);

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

  size_t cell = 0;
  for (uint32_t frame = 0; frame < 2; ++frame) {
    const BackendFrame target = frame == 0 ? backend_frame(setup.backend, run.expected, 0) : expected;
    wait_list(dut, frame, setup.budget);
    compare_write_back(ctx, dut, target);
    cell = compare_rd_map(ctx, target, cell);
    compare_list(ctx, dut, target, frame == 1);
    check_backend_order(ctx, dut, target, setup.backend);
  }
  check_idle(ctx, dut);
  check_errors(ctx, dut, reg::kClientList, planned);
}

}  // namespace

// R beats back to back in long runs
CTG_TEST(ports_read_data_back_to_back) { read_bunches(ctx); }

// B responses bunched and delayed
CTG_TEST(ports_write_responses_bunched) { response_bunches(ctx); }

// awready, wready and arready toggling every cycle
CTG_TEST(ports_readies_toggle_every_cycle) { readies_toggle(ctx); }

// awready, wready and arready low for long stretches
CTG_TEST(ports_readies_low_long) { readies_long_low(ctx); }

// Every channel changing its behaviour at random over the run
CTG_TEST(ports_random_handshakes) { random_handshakes(ctx, 2, 4, 7, 64); }

// The same at 12 slots of 16 loops with 128 bins, and at the default frame
CTG_TEST(ports_random_handshakes_s12_nc16) { random_handshakes(ctx, 12, 4, 7, 128); }
CTG_TEST(ports_random_handshakes_default) { random_handshakes(ctx, 12, 6, 9, 512); }

// SLVERR and DECERR on read beats of the Doppler fetch
CTG_TEST(ports_doppler_fetch_read_errors) { fetch_errors(ctx); }

// SLVERR and DECERR on write-back responses
CTG_TEST(ports_write_back_write_errors) { write_back_errors(ctx); }

// SLVERR on a list record and DECERR on the list header
CTG_TEST(ports_list_write_errors) { list_errors(ctx); }

#endif

}  // namespace ctg::tests
