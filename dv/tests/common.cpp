#include "common.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>

namespace ctg::tests {

using harness::PacketHeader;
using harness::StreamPacket;

namespace {

unsigned draw(std::mt19937_64& random, unsigned low, unsigned high) {
  return low + unsigned(random() % (high - low + 1));
}

void random_slots(std::mt19937_64& random, model::Config& config) {
  for (unsigned t = 0; t < unsigned(model::kSlots); ++t) {
    model::Slot& slot = config.slot[t];
    slot.tx_enable = uint16_t(1u << draw(random, 0, 11));
    if (draw(random, 0, 3) == 0) slot.tx_enable |= uint16_t(draw(random, 1, 0xfff));
    slot.profile = uint8_t((t + draw(random, 0, 1) * 2) % model::kProfiles);
    for (int m = 0; m < model::kTransmitters; ++m) slot.phase[m] = uint8_t(draw(random, 0, 63));
  }
  // Neighbouring slots name different profiles
  for (unsigned t = 1; t < unsigned(model::kSlots); ++t)
    if (config.slot[t].profile == config.slot[t - 1].profile)
      config.slot[t].profile = uint8_t((config.slot[t].profile + 1) % model::kProfiles);
}

}  // namespace

// CONFIGURATIONS

model::Config reduced_config(std::mt19937_64& random) {
  model::Config config;
  config.num_slots = 4;
  config.log2_chirps = 4;
  config.log2_fft = 7;
  config.decim = 0;
  const unsigned window = config.fft_size() * config.decimation();
  for (unsigned p = 0; p < unsigned(model::kProfiles); ++p) {
    model::Profile& profile = config.profile[p];
    profile.idle = uint16_t(40 + 9 * p + draw(random, 0, 7));
    profile.adc_start = uint16_t(draw(random, 0, 3));
    profile.ramp_len = uint16_t(profile.adc_start + window + draw(random, 0, 9));
    profile.tx_lead = uint16_t(draw(random, 0, 20));
  }
  random_slots(random, config);
  config.dither_en = true;
  config.dither_seed = uint16_t(draw(random, 1, 0xffff));
  config.sync_out_en = true;
  config.slave = false;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  config.first_bin = 0;
  config.bin_count = config.fft_size();
  config.packet_pairs = 16;
  config.mac_dst = (uint64_t(random()) & 0xfeffffffffffull);
  config.mac_src = (uint64_t(random()) & 0xfeffffffffffull);
  return config;
}

model::Config default_frame_config(std::mt19937_64& random) {
  model::Config config;  // FRAME_SIZE reset value: 12 slots, 64 loops, N = 512, D = 2
  const unsigned window = config.fft_size() * config.decimation();
  for (unsigned p = 0; p < unsigned(model::kProfiles); ++p) {
    model::Profile& profile = config.profile[p];
    profile.idle = uint16_t(180 + 13 * p + draw(random, 0, 7));
    profile.adc_start = uint16_t(draw(random, 0, 4));
    profile.ramp_len = uint16_t(profile.adc_start + window + draw(random, 0, 6));
    profile.tx_lead = uint16_t(draw(random, 4, 30));
  }
  random_slots(random, config);
  config.dither_en = true;
  config.dither_seed = uint16_t(draw(random, 1, 0xffff));
  config.sync_out_en = true;
  config.mac_dst = (uint64_t(random()) & 0xfeffffffffffull);
  config.mac_src = (uint64_t(random()) & 0xfeffffffffffull);
  return config;
}

model::Config small_config(std::mt19937_64& random) {
  model::Config config;
  config.num_slots = 1;
  config.log2_chirps = 4;
  config.log2_fft = 7;
  config.decim = 0;
  const unsigned window = config.fft_size() * config.decimation();
  for (unsigned p = 0; p < unsigned(model::kProfiles); ++p) {
    model::Profile& profile = config.profile[p];
    profile.idle = uint16_t(24 + 7 * p + draw(random, 0, 3));
    profile.adc_start = uint16_t(p);
    profile.ramp_len = uint16_t(profile.adc_start + window + 3 * p + draw(random, 0, 2));
    profile.tx_lead = uint16_t(2 + 5 * p);
  }
  random_slots(random, config);
  config.dither_en = false;
  config.dither_seed = uint16_t(draw(random, 1, 0xffff));
  config.sync_out_en = true;
  config.bin_count = config.fft_size();
  config.packet_pairs = 64;
  config = small_variant(config, 0);
  int64_t longest = 0;
  for (unsigned v = 0; v < unsigned(model::kProfiles); ++v)
    longest = std::max(longest, frame_length(small_variant(config, v), 0));
  config.frame_period = uint32_t(longest + 24);
  return config;
}

model::Config small_variant(const model::Config& config, unsigned variant) {
  model::Config result = config;
  result.slot[0].profile = uint8_t(variant % model::kProfiles);
  result.slot[0].tx_enable = uint16_t(1u << (variant % model::kTransmitters));
  return result;
}

int64_t frame_length(const model::Config& config, unsigned dither) {
  int64_t length = 0;
  for (unsigned c = 0; c < config.chirps_per_frame(); ++c) {
    const model::Profile& profile = config.profile_of_slot(c % config.num_slots);
    length += int64_t(profile.idle) + dither + profile.ramp_len;
  }
  return length;
}

int64_t longest_frame(const model::Config& config) { return frame_length(config, 255); }

int64_t mid_frame(const model::Config& config, uint32_t frame, int64_t start) {
  const unsigned dither = config.dither_en ? model::TimingEngine::dither(config.dither_seed, frame) : 0;
  return start + frame_length(config, dither) / 2;
}

// REGISTER PROCEDURES

void write_tables(Device& device, const model::Config& config) {
  if (config.window_en) {
    device.host.write(harness::reg::kTableAddr, 0u << 16);
    for (unsigned index = 0; index < unsigned(model::kRangeWindowEntries); ++index)
      device.host.write(harness::reg::kTableData, config.range_window[index]);
  }
  if (config.ifm_enable) {
    device.host.write(harness::reg::kTableAddr, 1u << 16);
    for (unsigned index = 0; index < unsigned(model::kTaperEntries); ++index)
      device.host.write(harness::reg::kTableData, config.taper[index]);
  }
}

void program(Device& device, const model::Config& config) {
  for (const auto& [address, value] : config.register_writes()) {
    const bool full_only = (address >= 0x2C0 && address <= 0x2DC) || (address >= 0x300 && address <= 0x3FC);
    const bool head_only = address >= 0x2A0 && address <= 0x2B4;
    if ((full_only && !harness::kFullBuild) || (head_only && harness::kFullBuild)) continue;
    device.host.write(address, value);
  }
  write_tables(device, config);
}

harness::AxilHandle post_apply(Device& device, bool run, int64_t not_before, bool exact) {
  return device.host.post_write(harness::reg::kCtrl, (run ? harness::reg::kRun : 0) | harness::reg::kApply, 0xf,
                                not_before, exact);
}

void apply(Device& device, bool run) {
  harness::AxilHandle access = post_apply(device, run);
  device.host.wait(access);
  if (access->response != harness::reg::kOkay)
    throw Failure(format("CTRL APPLY write got response %u", access->response));
}

uint32_t wait_commit(Device& device, int64_t max_core_cycles) {
  device.host.poll(harness::reg::kCtrl, harness::reg::kApply, 0, max_core_cycles, "CTRL.APPLY to clear");
  return device.host.read(harness::reg::kGeneration);
}

uint32_t read_err_count(Device& device, unsigned error) {
  return device.host.read(harness::reg::err_count(error)) & 0xffff;
}

bool err_status(Device& device, unsigned error) {
  return (device.host.read(harness::reg::kErrStatus) >> error) & 1u;
}

FrameReport read_frame_report(Device& device) {
  FrameReport report;
  report.status = device.host.read(harness::reg::kFrameStatus);
  report.number = device.host.read(harness::reg::kFrameNumber);
  report.time = device.host.read(harness::reg::kFrameTimeLo);
  report.time |= uint64_t(device.host.read(harness::reg::kFrameTimeHi)) << 32;
  return report;
}

FrameReport wait_frame_report(Device& device, uint32_t frame, int64_t max_core_cycles) {
  Sim& sim = device.sim();
  const int64_t limit = sim.core_cycle() + max_core_cycles;
  for (;;) {
    const uint32_t status = device.host.read(harness::reg::kFrameStatus);
    const uint32_t number = device.host.read(harness::reg::kFrameNumber);
    if ((status & harness::reg::kFrameValid) && number == frame) return read_frame_report(device);
    if ((status & harness::reg::kFrameValid) && int32_t(number - frame) > 0)
      throw Failure(format("%s: frame %u was not seen in FRAME_NUMBER, which reads %u already", device.name().c_str(),
                           frame, number));
    if (sim.core_cycle() >= limit)
      throw Failure(format("%s: frame %u not reported finished within %lld core cycles (FRAME_NUMBER %u, "
                           "FRAME_STATUS 0x%08x)",
                           device.name().c_str(), frame, (long long)max_core_cycles, number, status));
    sim.run_core_cycles(256);
  }
}

StartReport read_start_report(Device& device) {
  StartReport report;
  report.number = device.host.read(harness::reg::kStartNumber);
  report.generation = uint8_t(device.host.read(harness::reg::kStartGen) & 0xff);
  return report;
}

// EXPECTED SCHEDULE

model::TimeBus time_bus(Device& device) { return model::linear_time_bus(device.adc.time_start(), 20); }

const std::vector<int64_t>& frame_starts(Device& device) { return device.mmic.sync_cycles(); }

void wait_frame_starts(Device& device, size_t count, int64_t max_adc_cycles) {
  Sim& sim = device.sim();
  const int64_t limit = sim.adc_cycle() + max_adc_cycles;
  while (frame_starts(device).size() < count) {
    if (sim.adc_cycle() >= limit) {
      std::string seen;
      for (int64_t start : frame_starts(device)) seen += format(" %lld", (long long)start);
      const auto& ramps = device.mmic.ramp_cycles();
      throw Failure(format("%s: %zu frame starts seen, %zu expected within %lld ADC cycles (now %lld; starts%s; "
                           "%zu ramps, last %lld)",
                           device.name().c_str(), frame_starts(device).size(), count, (long long)max_adc_cycles,
                           (long long)sim.adc_cycle(), seen.c_str(), ramps.size(),
                           (long long)(ramps.empty() ? -1 : ramps.back())));
    }
    sim.step();
  }
}

void wait_adc_cycle(Sim& sim, int64_t cycle) {
  while (sim.adc_cycle() < cycle) sim.step();
}

void wait_first_ramp(Device& device, int64_t frame_start, int64_t margin) {
  const auto& ramps = device.mmic.ramp_cycles();
  device.sim().run_until([&] { return !ramps.empty() && ramps.back() >= frame_start; }, 8 * 70000,
                         format("the first ramp after cycle %lld", (long long)frame_start));
  device.sim().run_adc_cycles(margin);
}

uint32_t numbered_frames(Device& device) {
  const auto& starts = frame_starts(device);
  const auto& ramps = device.mmic.ramp_cycles();
  uint32_t count = 0;
  for (size_t k = 0; k < starts.size(); ++k) {
    const int64_t end = k + 1 < starts.size() ? starts[k + 1] : INT64_MAX;
    auto ramp = std::lower_bound(ramps.begin(), ramps.end(), starts[k]);
    if (ramp != ramps.end() && *ramp < end) ++count;
  }
  return count;
}

std::vector<model::FrameSchedule> master_frames(const model::Config& config, int64_t first_start,
                                               uint32_t first_frame, unsigned frames, uint8_t generation,
                                               const model::TimeBus& bus) {
  return model::TimingEngine::master_run(config, first_start, first_frame, frames, generation, bus);
}

model::MmicTimeline timeline(const std::vector<model::FrameSchedule>& frames) {
  model::MmicTimeline line;
  for (const model::FrameSchedule& frame : frames) line.add(frame);
  return line;
}

int64_t check_schedule(TestContext& ctx, Device& device, const std::vector<model::FrameSchedule>& frames,
                       int64_t first, int64_t last, const std::string& title) {
  const harness::MmicComparison result = device.mmic.compare(timeline(frames), first, last, ctx.report());
  result.print(format("%s, ADC cycles %lld to %lld", title.c_str(), (long long)first, (long long)last - 1));
  const int64_t deviations = result.total_deviations();
  ctx.check(deviations == 0, format("%s: %lld deviations from the event schedule", title.c_str(), (long long)deviations));
  return deviations;
}

FrameTracker::FrameTracker(Device& device, int64_t start_delay) {
  Device* target = &device;
  device.mmic.on_cycle([this, target, start_delay](int64_t cycle, const model::MmicOutputs& value) {
    if (!value.sync_out) return;
    const size_t index = starts_.size();
    starts_.push_back(Start{});
    starts_[index].start = cycle;
    Sim& sim = target->sim();
    sim.at(sim.adc_edge(cycle + start_delay) + 1, [this, target, index] {
      starts_[index].number = target->host.post_read(harness::reg::kStartNumber);
      starts_[index].generation = target->host.post_read(harness::reg::kStartGen);
    });
  });
  device.sim().on_core_rise([this, target] {
    const bool irq = target->top().irq;
    if (irq && !irq_ && !target->core_in_reset()) {
      Report report;
      report.status = target->host.post_read(harness::reg::kFrameStatus);
      report.number = target->host.post_read(harness::reg::kFrameNumber);
      report.time_lo = target->host.post_read(harness::reg::kFrameTimeLo);
      report.time_hi = target->host.post_read(harness::reg::kFrameTimeHi);
      target->host.post_write(harness::reg::kIrqStatus, harness::reg::kIrqFrameDone);
      reports_.push_back(report);
    }
    irq_ = irq;
  });
}

const FrameTracker::Report* FrameTracker::report(uint32_t frame) const {
  for (const Report& entry : reports_)
    if (entry.read() && entry.number->data == frame) return &entry;
  return nullptr;
}

int classify_frame(Device& device, const std::vector<model::Config>& candidates, uint32_t frame, int64_t start,
                   int64_t end, bool overrun) {
  harness::Report quiet;
  int match = -1;
  for (size_t k = 0; k < candidates.size(); ++k) {
    const model::FrameSchedule schedule =
        model::TimingEngine::frame(candidates[k], frame, start, overrun, 0, time_bus(device));
    model::MmicTimeline line;
    line.add(schedule);
    const harness::MmicComparison result = device.mmic.compare(line, start, end, quiet, 0);
    if (result.total_deviations() == 0 && match < 0) match = int(k);
  }
  return match;
}

// FRONT END RESULTS

uint64_t checksum(const std::vector<uint8_t>& bytes, uint64_t start) {
  uint64_t hash = start;
  for (uint8_t byte : bytes) {
    hash ^= byte;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

Expected model_frames(model::FrameModel& frame_model, const model::Config& config,
                      const std::vector<model::FrameSchedule>& frames, Device& device) {
  Expected expected;
  const model::PinSource pins = device.adc.source().pins();
  for (const model::FrameSchedule& frame : frames) {
    expected.frames.push_back(frame_model.frame(config, frame, pins, [&](const model::ChirpResult& result) {
      expected.chirps.push_back(result);
    }));
  }
  return expected;
}

void compare_stream(TestContext& ctx, Device& device, const Expected& expected, size_t first_packet) {
#if defined(CTG_BUILD_FULL)
  (void)device;
  (void)expected;
  (void)first_packet;
  ctx.check(false, "compare_stream called in the full build");
#else
  const std::vector<StreamPacket>& seen = device.stream.packets();
  std::vector<const model::Packet*> want;
  std::map<ChirpKey, uint64_t> want_sums;
  for (const model::ChirpResult& chirp : expected.chirps) {
    uint64_t sum = checksum({});
    for (const model::Packet& packet : chirp.packets) {
      want.push_back(&packet);
      sum = checksum(packet.bytes, sum);
    }
    want_sums[ChirpKey{chirp.status.frame, chirp.status.loop, chirp.status.slot, chirp.status.timestamp}] = sum;
  }

  // Packet by packet
  const size_t available = seen.size() > first_packet ? seen.size() - first_packet : 0;
  ctx.check(available == want.size(), format("stream: %zu packets seen, the model gives %zu", available, want.size()));
  int printed = 0;
  size_t equal = 0;
  for (size_t k = 0; k < std::min(available, want.size()); ++k) {
    const StreamPacket& packet = seen[first_packet + k];
    const std::vector<uint8_t>& model_bytes = want[k]->bytes;
    if (!packet.truncated && packet.bytes == model_bytes) {
      ++equal;
      continue;
    }
    size_t offset = 0;
    while (offset < packet.bytes.size() && offset < model_bytes.size() && packet.bytes[offset] == model_bytes[offset])
      ++offset;
    if (printed++ < 8) {
      ctx.note(format("packet %zu differs from byte %zu (%zu bytes seen, %zu expected)%s", k, offset,
                      packet.bytes.size(), model_bytes.size(), packet.truncated ? ", truncated" : ""));
      ctx.note(format("  seen:     %s", packet.header().describe().c_str()));
      ctx.note(format("  expected: %s", PacketHeader::parse(model_bytes).describe().c_str()));
    }
  }
  ctx.check(equal == want.size(), format("stream: %zu of %zu packets equal to the model", equal, want.size()));

  // Per-chirp checksums
  std::map<ChirpKey, uint64_t> seen_sums;
  for (size_t k = first_packet; k < seen.size(); ++k) {
    const PacketHeader header = seen[k].header();
    const ChirpKey key{header.frame, header.loop, header.slot, header.timestamp};
    auto it = seen_sums.find(key);
    seen_sums[key] = checksum(seen[k].bytes, it == seen_sums.end() ? checksum({}) : it->second);
  }
  size_t matched = 0;
  for (const auto& [key, sum] : want_sums) {
    auto it = seen_sums.find(key);
    if (it != seen_sums.end() && it->second == sum) ++matched;
  }
  ctx.note(format("per-chirp checksums: %zu of %zu chirps match, %zu chirps seen", matched, want_sums.size(),
                  seen_sums.size()));
  ctx.check(matched == want_sums.size() && seen_sums.size() == want_sums.size(),
            "per-chirp checksums differ from the model");
#endif
}

std::map<uint32_t, uint8_t> stream_generations(TestContext& ctx, Device& device) {
  std::map<uint32_t, uint8_t> generations;
#if !defined(CTG_BUILD_FULL)
  for (const StreamPacket& packet : device.stream.packets()) {
    if (packet.truncated) continue;
    const PacketHeader header = packet.header();
    auto it = generations.find(header.frame);
    if (it == generations.end()) {
      generations[header.frame] = header.generation;
    } else if (it->second != header.generation) {
      ctx.check(false, format("stream: frame %u carries generations %u and %u", header.frame, it->second,
                              header.generation));
    }
  }
#else
  (void)ctx;
  (void)device;
#endif
  return generations;
}

void hann_window(model::Config& config, unsigned points) {
  for (unsigned k = 0; k < unsigned(model::kRangeWindowEntries); ++k) {
    if (k < points) {
      const double value = 32768.0 * (0.5 - 0.5 * std::cos(2.0 * M_PI * k / points));
      config.range_window[k] = uint16_t(std::floor(value + 0.5));
    } else {
      config.range_window[k] = 32768;
    }
  }
}

#if !defined(CTG_BUILD_FULL)

void check_clean(TestContext& ctx, Device& device) {
  namespace reg = harness::reg;
  const uint32_t errors = device.host.read(reg::kErrStatus);
  const uint32_t watched = (1u << reg::err::kChirpOverrun) | (1u << reg::err::kFifoOverflow) |
                           (1u << reg::err::kFrameAborted) | (1u << reg::err::kConfigRefused);
  ctx.check((errors & watched) == 0, format("ERR_STATUS 0x%03x", errors));
  for (const harness::StreamPacket& packet : device.stream.packets())
    if (packet.header().flags & harness::PacketHeader::kChirpOverrun) {
      ctx.check(false, "a packet carries CHIRP_OVERRUN: " + packet.header().describe());
      break;
    }
}

void stream_run(TestContext& ctx, Bench& bench, const model::Config& config, const scene::Scene& scene,
                unsigned frames) {
  namespace reg = harness::reg;
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_source(std::make_shared<harness::SceneSource>(scene, config));
  model::Config run = config;
  run.frame_limit = frames;
  program(dut, run);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto expected = master_frames(run, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));
  wait_adc_cycle(sim, expected.back().last_end + 8);
  const FrameReport report = wait_frame_report(dut, frames - 1, 40 * int64_t(config.fft_size()) * 16 + 400000);
  check_schedule(ctx, dut, expected, expected.front().start - 1, expected.back().last_end + 8, "MMIC event schedule");

  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_frames(frame_model, run, expected, dut);
  compare_stream(ctx, dut, want, 0);

  // Frame report and interference hit counts of the last frame
  const model::FrameResult& last = want.frames.back();
  ctx.check(report.generation() == 1 && report.has(reg::kFrameIfmHit) == last.ifm_hit &&
                report.has(reg::kFrameChirpOverrun) == last.chirp_overrun,
            format("FRAME_STATUS 0x%04x, model IFM_HIT %d", report.status, last.ifm_hit));
  for (int lane = 0; lane < model::kLanes; ++lane) {
    const uint32_t hits = dut.host.read(reg::kIfmHits + 4 * lane) & 0xffff;
    ctx.check(hits == last.ifm_hits[lane], format("IFM_HITS[%d] %u, model %u", lane, hits, last.ifm_hits[lane]));
  }
}

#else

void compare_cube(TestContext& ctx, Device& device, const Expected& expected, bool nothing_else) {
  const harness::SparseMemory& memory = device.memory.storage();
  model::CubeImage image;
  size_t chirps_matched = 0;
  int printed = 0;
  size_t wrong = 0;
  size_t counted = 0;
  for (const model::ChirpResult& chirp : expected.chirps) {
    uint64_t want = checksum({});
    uint64_t seen = checksum({});
    for (const model::CubeWrite& write : chirp.writes) {
      image.apply(write);
      std::vector<uint8_t> bytes;
      for (size_t b = 0; b < write.data.size(); ++b) {
        const uint64_t address = write.address + b;
        const unsigned count = memory.writes(address);
        const uint8_t value = memory.byte(address);
        bytes.push_back(value);
        if (count != 1) ++counted;
        if (count != 1 || value != write.data[b]) {
          ++wrong;
          if (printed++ < 10)
            ctx.note(format("byte 0x%010llx (frame %u loop %u slot %u): written %u times, 0x%02x, model 0x%02x",
                            (unsigned long long)address, chirp.status.frame, chirp.status.loop, chirp.status.slot,
                            count, value, write.data[b]));
        }
      }
      want = checksum(write.data, want);
      seen = checksum(bytes, seen);
    }
    chirps_matched += want == seen;
  }
  ctx.note(format("cube: %zu model bytes, %zu differ or not written once (%zu with a count other than 1); "
                  "per-chirp checksums %zu of %zu match",
                  image.size(), wrong, counted, chirps_matched, expected.chirps.size()));
  ctx.check(wrong == 0, "cube bytes differ from the model");
  ctx.check(chirps_matched == expected.chirps.size(), "per-chirp checksums differ");
  if (!nothing_else) return;
  size_t extra = 0;
  memory.for_each_written([&](uint64_t address, uint8_t, unsigned) {
    if (!image.has(address) && extra++ < 5)
      ctx.note(format("byte 0x%010llx written outside the model's cube", (unsigned long long)address));
  });
  ctx.check(extra == 0, format("%zu bytes written outside the model's cube", extra));
}

void check_bursts(TestContext& ctx, Device& device) {
  size_t bad = 0;
  for (const harness::WriteBurst& burst : device.memory.bursts()) {
    const bool record = burst.size == 5 && burst.length == 2 && burst.bytes.size() == 64 && (burst.address % 64) == 0;
    const bool exponent = burst.size == 0 && burst.length == 1 && burst.bytes.size() == 1 &&
                          burst.bytes[0] == burst.address;
    const bool list = burst.size == 5 && burst.length <= 8 && burst.bytes.size() == 32u * burst.length &&
                      (burst.address % 32) == 0;
    if ((record || exponent) && burst.id <= 1) continue;
    if (list && burst.id == 2) continue;
    if (bad++ < 5)
      ctx.note(format("write burst at 0x%010llx: id %u size %u beats %u bytes %zu", (unsigned long long)burst.address,
                      burst.id, burst.size, burst.length, burst.bytes.size()));
  }
  ctx.check(bad == 0, format("%zu front-end write bursts of an unexpected shape", bad));
}

FullRun full_frames(Bench& bench, const model::Config& config, const scene::Scene& scene, unsigned frames,
                    uint32_t first_frame, uint32_t ctrl_extra, const std::function<void(Device&)>& before_apply) {
  namespace reg = harness::reg;
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  auto source = std::make_shared<harness::SceneSource>(scene, config);
  dut.adc.set_source(source);
  model::Config run = config;
  run.frame_limit = frames;
  program(dut, run);
  if (before_apply) before_apply(dut);
  const size_t before = frame_starts(dut).size();

  // An idle engine that holds a generation may start one frame with it when
  // RUN and APPLY come together, so RUN follows the commit there
  harness::AxilHandle commit;
  if (dut.host.read(reg::kStatus) & reg::kConfigured) {
    dut.host.write(reg::kCtrl, reg::kApply | ctrl_extra);
    wait_commit(dut);
    commit = dut.host.post_write(reg::kCtrl, reg::kRun | ctrl_extra);
  } else {
    commit = dut.host.post_write(reg::kCtrl, reg::kRun | reg::kApply | ctrl_extra);
  }
  dut.host.wait(commit);
  wait_frame_starts(dut, before + 1, 1000);
  FullRun result;
  result.generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  result.frames = master_frames(run, frame_starts(dut)[before], first_frame, frames, result.generation, time_bus(dut));
  wait_adc_cycle(sim, result.frames.back().last_end + 8);
  model::FrameModel frame_model(model::Build::kFull);
  result.expected = model_frames(frame_model, run, result.frames, dut);
  return result;
}

#endif

// WRITE STALLS

ChirpStallPlan::ChirpStallPlan(Device& device, const model::Config& config, int64_t core_cycles,
                               std::function<void(int64_t)> stall)
    : device_(device), config_(config), length_(core_cycles), stall_(std::move(stall)) {
  device.mmic.on_cycle([this](int64_t cycle, const model::MmicOutputs& value) {
    if (value.ramp_start) ramp(cycle);
  });
}

void ChirpStallPlan::ramp(int64_t cycle) {
  Sim& sim = device_.sim();
  const unsigned per_frame = config_.chirps_per_frame();
  const uint32_t frame = uint32_t(chirps_ / per_frame);
  const unsigned chirp = unsigned(chirps_ % per_frame);
  const unsigned slot = chirp % config_.num_slots;
  const unsigned next_slot = (chirp + 1) % config_.num_slots;
  const unsigned dither = config_.dither_en ? model::TimingEngine::dither(config_.dither_seed, frame) : 0;
  const int64_t period = int64_t(config_.profile_of_slot(slot).ramp_len) +
                         config_.profile_of_slot(next_slot).idle + dither;

  const int64_t ramp_tick = sim.adc_edge(cycle);
  const int64_t period_ticks = period * Sim::kAdcPeriod;
  const int64_t length_ticks = length_ * Sim::kCorePeriod;
  int64_t start;
  if (join_after_tick_ >= 0) {
    start = std::max(ramp_tick, join_after_tick_) + Sim::kCorePeriod * int64_t(1 + sim.random()() % 64);
    join_after_tick_ = -1;
    ++joined_;
  } else if (chirps_ % 4 == 0) {
    start = ramp_tick + period_ticks - Sim::kAdcPeriod * int64_t(1 + sim.random()() % 16);
    join_after_tick_ = start + length_ticks;
  } else {
    start = ramp_tick + int64_t(sim.random()() % uint64_t(period_ticks));
  }
  start = std::max(start, sim.now() + 1);
  ++chirps_;
  ++planned_;
  intervals_.push_back({start, start + length_ticks});
  const int64_t length = length_;
  auto stall = stall_;
  sim.at(start, [stall, length] { stall(length); });
}

int64_t ChirpStallPlan::longest_ticks() const {
  std::vector<std::pair<int64_t, int64_t>> sorted = intervals_;
  std::sort(sorted.begin(), sorted.end());
  int64_t longest = 0;
  int64_t first = -1;
  int64_t last = -1;
  for (const auto& [start, end] : sorted) {
    if (first < 0 || start > last + Sim::kCorePeriod * 64) {
      first = start;
      last = end;
    } else {
      last = std::max(last, end);
    }
    longest = std::max(longest, last - first);
  }
  return longest;
}

// SCENES

scene::Scene random_scene(std::mt19937_64& random, const model::Config& config, bool interferer) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  scene::Scene scene;
  scene.seed = random();
  scene.slope_hz_per_s = 30.0e12;
  scene.noise_on = true;
  scene.noise_dbfs = -55.0 - 10.0 * uniform(random);

  // Beat frequencies inside the decimated band
  const double band = 0.4 * 50.0e6 / config.decimation();
  const double max_range = band * scene::kLightSpeed / (2.0 * scene.slope_hz_per_s);
  const int targets = 1 + int(random() % 4);
  for (int k = 0; k < targets; ++k) {
    scene::Target target;
    target.range_m = 1.0 + (max_range - 1.0) * uniform(random);
    target.velocity_mps = -30.0 + 60.0 * uniform(random);
    target.azimuth_deg = -40.0 + 80.0 * uniform(random);
    target.elevation_deg = -10.0 + 20.0 * uniform(random);
    target.amplitude_dbfs = -12.0 - 28.0 * uniform(random);
    scene.targets.push_back(target);
  }
  if (interferer) {
    scene::Interferer sweep;
    sweep.amplitude_dbfs = -3.0 - 6.0 * uniform(random);
    sweep.relative_slope_hz_per_s = 0.5e13 + 1.0e13 * uniform(random);
    const model::Profile& profile = config.profile[0];
    sweep.crossing_cycle = profile.adc_start + config.fft_size() * config.decimation() * (0.2 + 0.6 * uniform(random));
    const unsigned chirps = config.chirps_per_frame();
    for (int hit = 0; hit < 3; ++hit) sweep.chirps.push_back(uint32_t(random() % chirps));
    scene.interferers.push_back(sweep);
  }
  return scene;
}

}  // namespace ctg::tests
