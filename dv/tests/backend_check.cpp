#include "backend_check.h"

#include <algorithm>
#include <cmath>
#include <set>

#if defined(CTG_BUILD_FULL)

namespace ctg::tests {

namespace reg = harness::reg;

// SETUP

model::Config backend_front(std::mt19937_64& random, unsigned slots, unsigned log2_chirps, unsigned log2_fft,
                            unsigned bin_count) {
  model::Config config = reduced_config(random);
  config.num_slots = slots;
  config.log2_chirps = log2_chirps;
  config.log2_fft = log2_fft;
  config.decim = 0;
  const unsigned window = config.fft_size() * config.decimation();
  for (auto& profile : config.profile) {
    profile.adc_start = 1;
    profile.ramp_len = uint16_t(window + 4);
    profile.idle = 40;
    profile.tx_lead = 8;
  }
  config.dither_en = false;
  config.range_shift = config.log2_fft;
  config.first_bin = 0;
  config.bin_count = bin_count;
  config.frame_period = uint32_t(longest_frame(config) + 64);
  return config;
}

// REGISTER PROCEDURES

void program_backend(Device& device, const model::BackendConfig& config) {
  device.host.write(reg::kBackend, config.enable ? 1u : 0u);
  device.host.write(reg::kDopplerCtrl,
                    (config.window_en ? 1u : 0u) | (config.doppler_shift << 8) | (config.nci_shift << 16));
  device.host.write(reg::kCfarCtrl, config.range_mode | (config.doppler_mode << 4) | (config.os_rank << 8));
  device.host.write(reg::kCfarRange, config.range_guard | (config.range_train << 8));
  device.host.write(reg::kCfarDoppler, config.doppler_guard | (config.doppler_train << 8));
  device.host.write(reg::kCfarScale, uint32_t(config.range_scale) | (uint32_t(config.doppler_scale) << 16));
  device.host.write(reg::kListDepth, config.list_depth);
  device.host.write(reg::kListABase, uint32_t(config.list_base[0]));
  device.host.write(reg::kListABase + 4, uint32_t(config.list_base[0] >> 32) & 0xff);
  device.host.write(reg::kListBBase, uint32_t(config.list_base[1]));
  device.host.write(reg::kListBBase + 4, uint32_t(config.list_base[1] >> 32) & 0xff);
}

void write_backend_tables(Device& device, const model::BackendConfig& config) {
  device.host.write(reg::kTableAddr, reg::kTableDopplerWindow << 16);
  for (uint16_t value : config.doppler_window) device.host.write(reg::kTableData, value);
  device.host.write(reg::kTableAddr, reg::kTableCfarWeights << 16);
  for (uint16_t value : config.cfar_weight) device.host.write(reg::kTableData, value);
}

unsigned table_write_response(Device& device, unsigned table, unsigned index, uint16_t value) {
  device.host.write(reg::kTableAddr, (table << 16) | index);
  return device.host.write_response(reg::kTableData, value);
}

model::BackendConfig backend_of(const model::Config& config) {
  model::BackendConfig backend;
  backend.num_slots = config.num_slots;
  backend.log2_chirps = config.log2_chirps;
  backend.first_bin = config.first_bin;
  backend.bin_count = config.bin_count;
  for (int b = 0; b < 2; ++b) {
    backend.cube_mant[b] = config.cube_mant[b];
    backend.cube_exp[b] = config.cube_exp[b];
  }
  backend.enable = true;
  mean_weights(backend);
  return backend;
}

void mean_weights(model::BackendConfig& config) {
  config.cfar_weight.fill(0);
  if (config.range_train == 0) return;
  const uint16_t weight = uint16_t(std::floor(65536.0 / (2.0 * config.range_train) + 0.5));
  for (unsigned j = 0; j < config.range_train; ++j) {
    config.cfar_weight[j] = weight;
    config.cfar_weight[16 + j] = weight;
  }
}

void doppler_hann(model::BackendConfig& config) {
  const unsigned points = config.chirps();
  for (unsigned k = 0; k < unsigned(model::kDopplerWindowEntries); ++k)
    config.doppler_window[k] =
        k < points ? uint16_t(std::floor(32768.0 * (0.5 - 0.5 * std::cos(2.0 * M_PI * k / points)) + 0.5)) : 32768;
}

// EXPECTED RESULTS

BackendFrame backend_frame(const model::BackendConfig& config, const Expected& front, uint32_t frame, bool bad) {
  BackendFrame result;
  result.frame = frame;
  std::vector<std::vector<model::Record>> records;
  for (const model::ChirpResult& chirp : front.chirps)
    if (chirp.status.frame == frame) records.push_back(chirp.records);
  const model::FrameResult* facts = nullptr;
  for (const model::FrameResult& entry : front.frames)
    if (entry.frame == frame) facts = &entry;
  if (!facts || records.empty()) throw Failure(format("no model chirps for frame %u", frame));
  result.buffer = facts->buffer;
  result.facts.frame = frame;
  result.facts.timestamp = facts->timestamp;
  result.facts.generation = facts->generation;
  result.facts.bad = bad;
  result.facts.chirp_overrun = facts->chirp_overrun;
  result.facts.frame_overrun = facts->frame_overrun;
  const model::Cube cube = model::cube_from_chirps(config, records);
  result.result = model::Backend::frame(config, cube);
  result.write_back = model::Backend::write_back(config, result.buffer, result.result.doppler);
  result.list = model::Backend::list_writes(config, result.buffer, result.result, result.facts);
  result.list_base = config.list_base[result.buffer];
  return result;
}

// WAITS

uint32_t wait_list(Device& device, uint32_t frame, int64_t max_core_cycles) {
  Sim& sim = device.sim();
  const int64_t limit = sim.core_cycle() + max_core_cycles;
  for (;;) {
    if (device.host.read(reg::kIrqStatus) & reg::kIrqDetections) {
      const uint32_t listed = device.host.read(reg::kListFrame);
      const uint32_t count = device.host.read(reg::kListCount) & 0x7ff;
      device.host.write(reg::kIrqStatus, reg::kIrqDetections);
      if (listed == frame) return count;
      if (int32_t(listed - frame) > 0)
        throw Failure(format("list of frame %u not seen, LIST_FRAME reads %u already", frame, listed));
    }
    if (sim.core_cycle() >= limit)
      throw Failure(format("no DETECTIONS for frame %u within %lld core cycles (BE_STATUS 0x%x, LIST_FRAME %u)", frame,
                           (long long)max_core_cycles, device.host.read(reg::kBeStatus),
                           device.host.read(reg::kListFrame)));
    sim.run_core_cycles(512);
  }
}

void wait_backend_idle(Device& device, int64_t max_core_cycles) {
  device.host.poll(reg::kBeStatus, reg::kBePhaseMask | reg::kBeQueuedA | reg::kBeQueuedB, 0, max_core_cycles,
                   "the back end to go idle", 256);
}

// CHECKS

void compare_write_back(TestContext& ctx, Device& device, const BackendFrame& expected) {
  const harness::SparseMemory& memory = device.memory.storage();
  size_t bytes = 0;
  size_t wrong_value = 0;
  size_t wrong_front = 0;
  size_t wrong_back = 0;
  int printed = 0;
  for (const model::CubeWrite& write : expected.write_back) {
    for (size_t b = 0; b < write.data.size(); ++b) {
      const uint64_t address = write.address + b;
      const uint8_t value = memory.byte(address);
      const unsigned front = memory.writes(address, reg::kClientFrontEnd);
      const unsigned back = memory.writes(address, reg::kClientDoppler);
      ++bytes;
      wrong_value += value != write.data[b];
      wrong_front += front != 1;
      wrong_back += back != 1;
      if ((value != write.data[b] || front != 1 || back != 1) && printed++ < 10)
        ctx.note(format("cube byte 0x%010llx (%s): 0x%02x, model 0x%02x, written %u times by the front end and %u "
                        "by the write-back",
                        (unsigned long long)address, write.exponent ? "exponent" : "record", value, write.data[b],
                        front, back));
    }
  }
  ctx.note(format("write-back of frame %u: %zu bytes, %zu differ from the model, %zu not written once by the front "
                  "end, %zu not written once by the write-back",
                  expected.frame, bytes, wrong_value, wrong_front, wrong_back));
  ctx.check(bytes > 0 && wrong_value == 0, format("frame %u: Doppler cube differs from the model", expected.frame));
  ctx.check(wrong_front == 0 && wrong_back == 0,
            format("frame %u: cube bytes not written exactly once by each of the front end and the write-back",
                   expected.frame));
}

size_t compare_rd_map(TestContext& ctx, const BackendFrame& expected, size_t first) {
  if (!harness::RdMonitor::built()) {
    ctx.check(false, "the RD-map monitor is not in this build (no ctg_cfar in rtl/full.f)");
    return first;
  }
  const std::vector<harness::RdCell>& cells = harness::RdMonitor::instance().cells();
  const model::BackendResult& result = expected.result;
  const size_t total = size_t(result.rows) * result.bins;
  size_t wrong = 0;
  int printed = 0;
  for (size_t n = 0; n < total; ++n) {
    const unsigned row = result.rows - 1 - unsigned(n / result.bins);
    const unsigned bin = unsigned(n % result.bins);
    if (first + n >= cells.size()) {
      wrong += total - n;
      break;
    }
    const harness::RdCell& cell = cells[first + n];
    const bool flags_ok = cell.row_first == (bin == 0) && cell.row_last == (bin + 1 == result.bins) &&
                          cell.map_last == (n + 1 == total);
    if (cell.row == row && cell.dbin == bin && cell.power == result.power(row, bin) && flags_ok) continue;
    if (printed++ < 10)
      ctx.note(format("RD cell %zu: row %u bin %u power %u flags %d%d%d, model row %u bin %u power %u", n, cell.row,
                      cell.dbin, cell.power, cell.row_first, cell.row_last, cell.map_last, row, bin,
                      result.power(row, bin)));
    ++wrong;
  }
  const size_t seen = cells.size() > first ? std::min(cells.size() - first, total) : 0;
  ctx.note(format("RD map of frame %u at the CFAR input: %zu of %zu cells seen, %zu differ from the model",
                  expected.frame, seen, total, wrong));
  ctx.check(wrong == 0, format("frame %u: RD map at the CFAR input differs from the model", expected.frame));
  return first + total;
}

void compare_list(TestContext& ctx, Device& device, const BackendFrame& expected, bool registers) {
  const harness::SparseMemory& memory = device.memory.storage();
  const model::BackendResult& result = expected.result;
  size_t wrong = 0;
  size_t counted = 0;
  int printed = 0;
  std::set<uint64_t> listed;
  for (const model::CubeWrite& write : expected.list) {
    for (size_t b = 0; b < write.data.size(); ++b) {
      const uint64_t address = write.address + b;
      listed.insert(address);
      const uint8_t value = memory.byte(address);
      const unsigned count = memory.writes(address, reg::kClientList);
      if (value != write.data[b]) ++wrong;
      if (count != 1) ++counted;
      if ((value != write.data[b] || count != 1) && printed++ < 8)
        ctx.note(format("list byte 0x%010llx (offset %llu): 0x%02x written %u times, model 0x%02x",
                        (unsigned long long)address, (unsigned long long)(address - expected.list_base), value, count,
                        write.data[b]));
    }
  }
  size_t stray = 0;
  memory.for_each_written([&](uint64_t address, uint8_t, unsigned) {
    if (memory.writes(address, reg::kClientList) && !listed.count(address) && address >= expected.list_base &&
        address < expected.list_base + 32 + 32 * 1024)
      ++stray;
  });

  const harness::DetectionList seen = harness::read_list(memory, expected.list_base, unsigned(result.list.size()));
  ctx.note(format("list of frame %u: %zu records and %u overwritten in the model; header seen: %s", expected.frame,
                  result.list.size(), result.overwritten, seen.header.describe().c_str()));
  for (size_t n = 0; n < std::min<size_t>(seen.records.size(), 4); ++n)
    ctx.note(format("  record %zu: %s", n, seen.records[n].describe().c_str()));
  ctx.check(wrong == 0 && counted == 0,
            format("frame %u: list bytes differ from the model (%zu) or are not written once (%zu)", expected.frame,
                   wrong, counted));
  ctx.check(stray == 0, format("frame %u: %zu list bytes written beyond the model's list", expected.frame, stray));

  if (!registers) return;
  const uint32_t count = device.host.read(reg::kListCount) & 0x7ff;
  const uint32_t overwrites = device.host.read(reg::kListOverwrites) & 0x7ffff;
  const uint32_t frame = device.host.read(reg::kListFrame);
  ctx.check(count == result.list.size() && overwrites == result.overwritten && frame == expected.frame,
            format("LIST_FRAME %u, LIST_COUNT %u, LIST_OVERWRITES %u; model frame %u, %zu records, %u overwritten",
                   frame, count, overwrites, expected.frame, result.list.size(), result.overwritten));
}

void check_backend_order(TestContext& ctx, Device& device, const BackendFrame& expected,
                         const model::BackendConfig& config) {
  const unsigned buffer = expected.buffer;
  const uint64_t mant = config.cube_mant[buffer];
  const uint64_t segment_bytes = uint64_t(config.chirps()) * model::kRecordBytes;
  const size_t segments = size_t(config.pairs()) * config.num_slots;
  const uint64_t mant_end = mant + segment_bytes * segments;

  // Last read and first write-back of every segment of the mantissa plane
  std::vector<int64_t> last_read(segments, -1);
  std::vector<int64_t> first_write(segments, INT64_MAX);
  std::vector<uint8_t> covered(segments * config.chirps() * 2, 0);
  for (const harness::ReadBurstLog& read : device.memory.reads()) {
    if (read.address < mant || read.address >= mant_end) continue;
    for (unsigned beat = 0; beat < read.length; ++beat) {
      const uint64_t offset = read.address - mant + 32ull * beat;
      if (offset >= mant_end - mant) break;
      const size_t segment = size_t(offset / segment_bytes);
      last_read[segment] = std::max(last_read[segment], read.address_cycle);
      covered[offset / 32] = 1;
    }
  }
  int64_t last_write_back_response = -1;
  int64_t first_list_address = INT64_MAX;
  int64_t header_address = -1;
  int64_t last_record_response = -1;
  size_t outstanding = 0;
  const uint64_t exp = config.cube_exp[buffer];
  const uint64_t exp_end = exp + uint64_t(config.chirps()) * segments;
  for (const harness::WriteBurst& burst : device.memory.bursts()) {
    const bool in_cube = (burst.address >= mant && burst.address < mant_end) ||
                         (burst.address >= exp && burst.address < exp_end);
    if (burst.id == reg::kClientDoppler && in_cube) {
      if (burst.response_cycle < 0) ++outstanding;
      last_write_back_response = std::max(last_write_back_response, burst.response_cycle);
      if (burst.address >= mant && burst.address < mant_end) {
        const size_t segment = size_t((burst.address - mant) / segment_bytes);
        first_write[segment] = std::min(first_write[segment], burst.address_cycle);
      }
    } else if (burst.id == reg::kClientList) {
      const bool in_list = burst.address >= expected.list_base && burst.address < expected.list_base + 32 + 32 * 1024;
      if (!in_list) continue;
      first_list_address = std::min(first_list_address, burst.address_cycle);
      if (burst.address == expected.list_base) {
        header_address = burst.address_cycle;
      } else {
        last_record_response = std::max(last_record_response, burst.response_cycle);
      }
    }
  }
  size_t late_reads = 0;
  for (size_t segment = 0; segment < segments; ++segment)
    if (first_write[segment] != INT64_MAX && last_read[segment] >= first_write[segment]) ++late_reads;
  const size_t unread = size_t(std::count(covered.begin(), covered.end(), 0));
  ctx.note(format("frame %u order: %zu segments, %zu read after their write-back began, %zu mantissa beats not read; "
                  "last write-back response %lld, first list address %lld, last record response %lld, header %lld",
                  expected.frame, segments, late_reads, unread, (long long)last_write_back_response,
                  (long long)first_list_address, (long long)last_record_response, (long long)header_address));
  ctx.check(late_reads == 0, format("frame %u: %zu segments read after their write-back began", expected.frame,
                                    late_reads));
  ctx.check(unread == 0, format("frame %u: %zu mantissa beats never read", expected.frame, unread));
  ctx.check(outstanding == 0, format("frame %u: %zu write-back bursts without a response", expected.frame, outstanding));
  ctx.check(first_list_address > last_write_back_response,
            format("frame %u: a list write was issued in cycle %lld before the last write-back response in cycle %lld",
                   expected.frame, (long long)first_list_address, (long long)last_write_back_response));
  ctx.check(header_address >= 0 && header_address > last_record_response,
            format("frame %u: list header issued in cycle %lld, last record response in cycle %lld", expected.frame,
                   (long long)header_address, (long long)last_record_response));
}

// MEMORY HANDSHAKES

namespace {

// Write side of a bounded run, times in ticks
struct BoundedWrites {
  int64_t window_ticks = 0;
  int64_t period_ticks = 0;  // shortest chirp period
  int64_t open = -1;
  int64_t close = -1;
  int64_t bounded_until = INT64_MAX;
  bool chirps_seen = false;
  bool applied = true;  // drawn AW and W readies in force

  // Last draw of the readies
  bool toggle_address = false;
  bool toggle_data = false;
  bool toggle_read = false;
  unsigned percent = 100;

  int64_t refusal = 0;
  int64_t period_refusal = 0;
};

void apply_readies(harness::AxiMemory& memory, const BoundedWrites& writes, bool free) {
  memory.toggle_readies(free && writes.toggle_address, free && writes.toggle_data, writes.toggle_read);
  memory.set_ready_percent(free ? writes.percent : 100);
}

std::shared_ptr<HandshakeDraws> bounded_handshakes(Device& device, std::mt19937_64& random,
                                                   const WriteStallBound& bound,
                                                   std::shared_ptr<HandshakeDraws> state) {
  auto writes = std::make_shared<BoundedWrites>();
  int64_t period = INT64_MAX;
  for (const model::Profile& ramp : bound.config.profile)
    for (const model::Profile& idle : bound.config.profile)
      period = std::min(period, int64_t(ramp.ramp_len) + idle.idle);
  writes->period_ticks = period * Sim::kAdcPeriod;
  writes->window_ticks = std::min(bound.longest * Sim::kCorePeriod, writes->period_ticks);

  // One window at a random point of each chirp period, inside that period
  Device* target = &device;
  std::mt19937_64* source = &random;
  device.mmic.on_cycle([target, source, writes, state](int64_t cycle, const model::MmicOutputs& value) {
    if (!value.ramp_start) return;
    const int64_t ramp = target->sim().adc_edge(cycle);
    const uint64_t slots = uint64_t((writes->period_ticks - writes->window_ticks) / Sim::kCorePeriod) + 1;
    writes->open = ramp + Sim::kCorePeriod * int64_t((*source)() % slots);
    writes->close = writes->open + writes->window_ticks;
    writes->bounded_until = ramp + 2 * writes->period_ticks;
    writes->chirps_seen = true;
    writes->period_refusal = 0;
    ++state->windows;
  });

  device.sim().on_core_rise([target, source, writes, state] {
    Sim& sim = target->sim();
    harness::AxiMemory& memory = target->memory;
    const int64_t now = sim.now();
    const bool bounded = now < writes->bounded_until;
    const bool inside = now >= writes->open && now < writes->close;
    const bool free = !bounded || inside;
    if (free != writes->applied) {
      apply_readies(memory, *writes, free);
      writes->applied = free;
    }

    // W refused under the bound
    if (bounded && writes->chirps_seen) {
      const auto& top = target->top();
      if (top.m_axi_wvalid && !top.m_axi_wready) {
        ++writes->refusal;
        ++writes->period_refusal;
      } else {
        writes->refusal = 0;
      }
      state->longest_refusal = std::max(state->longest_refusal, writes->refusal);
      state->worst_period_refusal = std::max(state->worst_period_refusal, writes->period_refusal);
    }

    // The draws of the unbounded run, in the same order, with the write
    // channels' stalls and response holds cut at the window's close
    const int64_t cycle = sim.core_cycle();
    if (cycle < state->next) return;
    std::mt19937_64& pick = *source;
    auto span = [&pick](int64_t low, int64_t high) { return low + int64_t(pick() % uint64_t(high - low + 1)); };
    auto cut = [&](int64_t cycles) {
      return bounded ? std::min(cycles, (writes->close - now + Sim::kCorePeriod - 1) / Sim::kCorePeriod) : cycles;
    };
    const unsigned percents[] = {100, 100, 70, 30};
    writes->toggle_address = pick() % 3 == 0;
    writes->toggle_data = pick() % 3 == 0;
    writes->toggle_read = pick() % 3 == 0;
    writes->percent = percents[pick() % 4];
    apply_readies(memory, *writes, free);
    writes->applied = free;
    if (pick() % 5 == 0) {
      const int64_t length = span(500, 5000);
      if (free) memory.stall_writes(cut(length));
    }
    if (pick() % 5 == 0) memory.stall_read_addresses(span(500, 5000));
    if (pick() % 3 == 0) {
      const int64_t length = span(200, 2000);
      if (free) memory.hold_responses(cut(length));
    }
    if (pick() % 3 == 0) memory.hold_read_data(span(200, 2000));
    ++state->draws;
    state->next = cycle + span(1000, 3000);
  });
  return state;
}

}  // namespace

std::shared_ptr<HandshakeDraws> vary_memory_handshakes(Device& device, std::mt19937_64& random,
                                                       const WriteStallBound& bound) {
  auto state = std::make_shared<HandshakeDraws>();
  state->bandwidth = 8.0e9 + 32.0e9 * double(random() % 1000) / 1000.0;
  state->next = device.sim().core_cycle();
  device.memory.set_bandwidth(state->bandwidth);
  if (bound.longest > 0) return bounded_handshakes(device, random, bound, state);
  Device* target = &device;
  std::mt19937_64* source = &random;
  device.sim().on_core_rise([target, source, state] {
    const int64_t cycle = target->sim().core_cycle();
    if (cycle < state->next) return;
    std::mt19937_64& pick = *source;
    auto span = [&pick](int64_t low, int64_t high) { return low + int64_t(pick() % uint64_t(high - low + 1)); };
    const unsigned percents[] = {100, 100, 70, 30};
    harness::AxiMemory& memory = target->memory;
    memory.toggle_readies(pick() % 3 == 0, pick() % 3 == 0, pick() % 3 == 0);
    memory.set_ready_percent(percents[pick() % 4]);
    if (pick() % 5 == 0) memory.stall_writes(span(500, 5000));
    if (pick() % 5 == 0) memory.stall_read_addresses(span(500, 5000));
    if (pick() % 3 == 0) memory.hold_responses(span(200, 2000));
    if (pick() % 3 == 0) memory.hold_read_data(span(200, 2000));
    ++state->draws;
    state->next = cycle + span(1000, 3000);
  });
  return state;
}

void note_handshakes(TestContext& ctx, Device& device, const HandshakeDraws& draws) {
  ctx.note(format("%.1f GB/s, %lld draws of the channel behaviour, longest runs of %lld R beats and %lld B handshakes",
                  draws.bandwidth / 1.0e9, (long long)draws.draws, (long long)device.memory.longest_read_run(),
                  (long long)device.memory.longest_response_run()));
}

}  // namespace ctg::tests

#endif
