#include <algorithm>
#include <array>
#include <cmath>
#include <cstdlib>
#include <limits>
#include <map>
#include <memory>
#include <set>

#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

constexpr uint32_t kIfmMin = 0x284;  // not in the harness register list

unsigned draw(std::mt19937_64& random, unsigned low, unsigned high) {
  return low + unsigned(random() % (high - low + 1));
}

// SOURCES

// Scene samples over a fixed span from every ramp start, with chirps
// counted over the run. A muted chirp reads zero on every lane.
class RampSource : public harness::AdcSource {
 public:
  RampSource(const scene::Scene& scene, uint32_t span) : generator_(scene), span_(span) {}
  void mute(uint32_t chirp) { muted_.insert(chirp); }
  void observe(int64_t cycle, const model::MmicOutputs& mmic) override;
  model::PinSample at(int64_t cycle) override;

 private:
  scene::Generator generator_;
  uint32_t span_;
  uint32_t count_ = 0;
  std::set<uint32_t> muted_;
  std::map<int64_t, scene::Segment> segments_;
};

void RampSource::observe(int64_t cycle, const model::MmicOutputs& mmic) {
  if (!mmic.ramp_start) return;
  scene::Chirp chirp;
  chirp.index = count_;
  chirp.ramp_cycle = cycle;
  chirp.ramp_len = span_;
  chirp.window_cycle = cycle;
  chirp.window_len = 0;
  chirp.tx_enable = mmic.tx_enable;
  for (int m = 0; m < model::kTransmitters; ++m) chirp.phase[m] = mmic.tx_phase[m];
  scene::Segment segment;
  segment.start_cycle = cycle;
  if (!muted_.count(count_)) segment = generator_.chirp(chirp);
  segments_[cycle] = std::move(segment);
  ++count_;
}

model::PinSample RampSource::at(int64_t cycle) {
  model::PinSample sample;
  auto after = segments_.upper_bound(cycle);
  if (after == segments_.begin()) return sample;
  const scene::Segment& segment = std::prev(after)->second;
  if (cycle >= segment.start_cycle + int64_t(segment.length)) return sample;
  const uint32_t n = uint32_t(cycle - segment.start_cycle);
  for (int lane = 0; lane < model::kLanes; ++lane) {
    sample.i[lane] = segment.i(n, lane);
    sample.q[lane] = segment.q(n, lane);
  }
  return sample;
}

uint32_t ramp_span(const std::vector<model::Config>& configs) {
  uint32_t span = 0;
  for (const model::Config& config : configs)
    for (const model::Profile& profile : config.profile)
      span = std::max<uint32_t>(span, std::max<uint32_t>(profile.ramp_len,
                                                         profile.adc_start + config.fft_size() * config.decimation()));
  return span + 8;
}

// CONFIGURATIONS

// Slots of 16 loops at N = 2^log2_fft and D = 2^decim. Profile p opens its
// window offsets[p] cycles after the ramp start, and slot t names profile
// t mod 4. No dither, full range, 16 pairs per packet.
model::Config base_config(std::mt19937_64& random, unsigned slots, unsigned log2_fft, unsigned decim,
                          const std::array<unsigned, model::kProfiles>& offsets) {
  model::Config config;
  config.num_slots = slots;
  config.log2_chirps = 4;
  config.log2_fft = log2_fft;
  config.decim = decim;
  const unsigned window = config.fft_size() * config.decimation();
  for (unsigned p = 0; p < unsigned(model::kProfiles); ++p) {
    model::Profile& profile = config.profile[p];
    profile.idle = uint16_t(20 + 8 * p + draw(random, 0, 7));
    profile.adc_start = uint16_t(offsets[p]);
    profile.ramp_len = uint16_t(offsets[p] + window + draw(random, 0, 5));
    profile.tx_lead = uint16_t(draw(random, 0, 16));
  }
  for (unsigned t = 0; t < unsigned(model::kSlots); ++t) {
    model::Slot& slot = config.slot[t];
    slot.profile = uint8_t(t % model::kProfiles);
    slot.tx_enable = uint16_t(1u << draw(random, 0, 11));
    if (draw(random, 0, 2) == 0) slot.tx_enable |= uint16_t(1u << draw(random, 0, 11));
    for (int m = 0; m < model::kTransmitters; ++m) slot.phase[m] = uint8_t(draw(random, 0, 63));
  }
  config.dither_en = false;
  config.dither_seed = uint16_t(draw(random, 1, 0xffff));
  config.sync_out_en = true;
  config.slave = false;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  config.first_bin = 0;
  config.bin_count = config.fft_size();
  config.packet_pairs = 16;
  config.range_shift = config.log2_fft;
  config.mac_dst = uint64_t(random()) & 0xfeffffffffffull;
  config.mac_src = uint64_t(random()) & 0xfeffffffffffull;
  return config;
}

void random_bins(std::mt19937_64& random, model::Config& config) {
  const unsigned points = config.fft_size();
  config.bin_count = 2 * draw(random, 1, points / 2);
  config.first_bin = draw(random, 0, points - config.bin_count);
  config.packet_pairs = draw(random, 1, 64);
}

// Quiet targets, so that only interferers cross IFM_MIN
void quiet_targets(scene::Scene& scene) {
  if (scene.targets.size() > 2) scene.targets.resize(2);
  for (scene::Target& target : scene.targets) target.amplitude_dbfs = std::min(target.amplitude_dbfs, -26.0);
}

struct Setup {
  model::Config config;
  scene::Scene scene;
};

// The decimation-2 frame and scene that both builds run. They are drawn
// from the seed alone, so the head and full cases see the same samples.
Setup decim2_setup(uint64_t seed, unsigned slots = 4, unsigned log2_chirps = 4, unsigned log2_fft = 7) {
  std::mt19937_64 random(seed * 0x9e3779b97f4a7c15ull + 0x2d2);
  Setup setup;
  setup.config = base_config(random, slots, log2_fft, 1, {2, 9, 0, 23});
  setup.config.log2_chirps = log2_chirps;
  setup.config.dither_en = true;
  random_bins(random, setup.config);
  setup.config.frame_period = uint32_t(longest_frame(setup.config) + 40);
  setup.scene = random_scene(random, setup.config, false);
  return setup;
}

// REGISTER PROCEDURES

// Shadow registers of the build, tables untouched
void write_shadow(Device& device, const model::Config& config) {
  for (const auto& [address, value] : config.register_writes()) {
    const bool full_only = address >= 0x2C0 && address <= 0x2DC;
    const bool head_only = address >= 0x2A0 && address <= 0x2B4;
    if ((full_only && !harness::kFullBuild) || (head_only && harness::kFullBuild)) continue;
    device.host.write(address, value);
  }
}

void write_table(Device& device, unsigned table, unsigned first, const std::vector<uint16_t>& values) {
  device.host.write(reg::kTableAddr, (table << 16) | first);
  for (uint16_t value : values) device.host.write(reg::kTableData, value);
}

// Reads back the first entries of a table, up to a refused read
void check_table(TestContext& ctx, Device& device, unsigned table, const uint16_t* want, unsigned count,
                 const std::string& what) {
  device.host.write(reg::kTableAddr, table << 16);
  unsigned wrong = 0;
  for (unsigned k = 0; k < count; ++k) {
    uint32_t data = 0;
    const unsigned response = device.host.read_response(reg::kTableData, &data);
    if (response != reg::kOkay) {
      const uint32_t status = device.host.read(reg::kStatus);
      ctx.check(false, format("%s: read of table %u entry %u got response %u (STATUS 0x%02x)", what.c_str(), table, k,
                              response, status));
      return;
    }
    if (data == want[k]) continue;
    if (wrong++ < 4) ctx.note(format("table %u entry %u reads 0x%08x, 0x%04x written", table, k, data, want[k]));
  }
  ctx.check(wrong == 0, format("%s: %u of %u table %u entries read back wrong", what.c_str(), wrong, count, table));
}

// One access presented from the next core cycle with ready held high
harness::AxilHandle timed_access(Device& device, bool write, uint32_t address, uint32_t data = 0) {
  const int64_t cycle = device.sim().core_cycle() + 1;
  harness::AxilHandle access =
      write ? device.host.post_write(address, data, 0xf, cycle, true) : device.host.post_read(address, cycle, true);
  device.host.wait(access);
  return access;
}

void check_no_errors(TestContext& ctx, Device& device, const std::string& what) {
  const uint32_t overrun = read_err_count(device, reg::err::kChirpOverrun);
  const uint32_t overflow = read_err_count(device, reg::err::kFifoOverflow);
  const uint32_t aborted = read_err_count(device, reg::err::kFrameAborted);
  ctx.check(overrun == 0 && overflow == 0 && aborted == 0,
            format("%s: ERR_COUNT CHIRP_OVERRUN %u, FIFO_OVERFLOW %u, FRAME_ABORTED %u", what.c_str(), overrun,
                   overflow, aborted));
}

// RUNS

// Waits for the report of the last frame. Frame numbers restart after an
// ADC reset, so the report is told by its number and generation.
void finish_frames(Device& device, const std::vector<model::FrameSchedule>& frames) {
  Sim& sim = device.sim();
  wait_adc_cycle(sim, frames.back().last_end + 8);
  const uint32_t frame = frames.back().frame;
  const uint8_t generation = frames.back().generation;
  const int64_t limit = sim.core_cycle() + 4000000;
  for (;;) {
    const uint32_t status = device.host.read(reg::kFrameStatus);
    const uint32_t number = device.host.read(reg::kFrameNumber);
    if ((status & reg::kFrameValid) && number == frame && (status & reg::kFrameGenMask) == generation) return;
    if (sim.core_cycle() >= limit)
      throw Failure(format("frame %u of generation %u not reported within 4,000,000 core cycles (FRAME_NUMBER %u, "
                           "FRAME_STATUS 0x%04x)",
                           frame, generation, number, status));
    sim.run_core_cycles(256);
  }
}

struct Chain {
  std::vector<model::Config> configs;  // one per frame
  std::vector<uint8_t> generations;
  std::vector<model::FrameSchedule> frames;
  size_t first_packet = 0;
};

// One frame per configuration, each a generation of its own adopted at the
// boundary after the one before. The APPLY of the next configuration is
// queued behind the pending commit, so it is taken as soon as the previous
// one completes and long before the next boundary.
Chain run_chain(Device& device, std::vector<model::Config> configs, uint32_t first_frame) {
  Chain chain;
  for (size_t g = 0; g < configs.size(); ++g) configs[g].frame_limit = g + 1 == configs.size() ? 1 : 0;
  chain.configs = configs;
#if !defined(CTG_BUILD_FULL)
  chain.first_packet = device.stream.packets().size();
#endif
  const uint8_t first_generation = uint8_t((device.host.read(reg::kGeneration) & 0xff) + 1);
  const size_t before = frame_starts(device).size();

  write_shadow(device, configs[0]);
  apply(device);
  wait_frame_starts(device, before + 1, 1000);
  for (size_t g = 1; g < configs.size(); ++g) {
    const uint8_t previous = uint8_t(first_generation + g - 1);
    device.host.poll(reg::kGeneration, 0xff, previous, 4000000, format("generation %u to be taken", previous));
    write_shadow(device, configs[g]);
    apply(device);
  }

  model::MasterRun run(frame_starts(device)[before], first_frame, time_bus(device));
  for (size_t g = 0; g < configs.size(); ++g) {
    chain.generations.push_back(uint8_t(first_generation + g));
    chain.frames.push_back(run.next(configs[g], chain.generations.back()));
  }
  finish_frames(device, chain.frames);
  return chain;
}

// Frames of one generation from an APPLY with RUN, the first ones when the
// run has no FRAME_LIMIT
std::vector<model::FrameSchedule> run_frames(Device& device, model::Config config, unsigned frames,
                                             uint32_t first_frame, bool unlimited = false) {
  config.frame_limit = unlimited ? 0 : frames;
  write_shadow(device, config);
  const size_t before = frame_starts(device).size();
  apply(device);
  wait_frame_starts(device, before + 1, 1000);
  const uint8_t generation = uint8_t(device.host.read(reg::kGeneration) & 0xff);
  return master_frames(config, frame_starts(device)[before], first_frame, frames, generation, time_bus(device));
}

// Model results of frames, each under its own configuration. The sample
// blocks are dropped unless asked for, to keep long runs small.
Expected model_run(model::FrameModel& frame_model, const std::vector<model::Config>& configs,
                   const std::vector<model::FrameSchedule>& frames, Device& device, bool keep_samples = false,
                   const std::map<uint32_t, std::vector<uint32_t>>& overruns = {}) {
  Expected expected;
  const model::PinSource pins = device.adc.source().pins();
  const std::vector<uint32_t> none;
  for (size_t k = 0; k < frames.size(); ++k) {
    auto listed = overruns.find(frames[k].frame);
    expected.frames.push_back(frame_model.frame(
        configs[k], frames[k], pins,
        [&](const model::ChirpResult& result) {
          expected.chirps.push_back(result);
          if (keep_samples) return;
          model::ChirpResult& kept = expected.chirps.back();
          kept.decimated = model::LaneBlock();
          kept.blanked = model::LaneBlock();
          kept.range = model::RangeOutput();
        },
        listed == overruns.end() ? none : listed->second));
  }
  return expected;
}

Expected model_run(model::FrameModel& frame_model, const model::Config& config,
                   const std::vector<model::FrameSchedule>& frames, Device& device, bool keep_samples = false,
                   const std::map<uint32_t, std::vector<uint32_t>>& overruns = {}) {
  return model_run(frame_model, std::vector<model::Config>(frames.size(), config), frames, device, keep_samples,
                   overruns);
}

bool block_zero(const model::LaneBlock& block, uint32_t lanes) {
  for (unsigned n = 0; n < block.points; ++n)
    for (int lane = 0; lane < model::kLanes; ++lane)
      if (((lanes >> lane) & 1u) && (block.re(n, lane) != 0 || block.im(n, lane) != 0)) return false;
  return true;
}

}  // namespace

#if !defined(CTG_BUILD_FULL)

namespace {

using harness::PacketHeader;
using harness::StreamPacket;

// STREAM CHECKS

// The packets of every chirp against the configuration of its generation:
// packet index from 0, contiguous first bins, PACKET_PAIRS records in every
// packet but the last, and BIN_COUNT bins in all
void check_chirp_bins(TestContext& ctx, Device& device, size_t first_packet,
                      const std::map<uint8_t, model::Config>& configs, size_t chirps) {
  const std::vector<StreamPacket>& packets = device.stream.packets();
  size_t complete = 0;
  int problems = 0;
  auto fault = [&](const std::string& text) {
    if (problems++ < 8) ctx.note(text);
  };
  bool open = false;
  ChirpKey key{0, 0, 0};
  unsigned bins = 0;
  unsigned count = 0;
  for (size_t k = first_packet; k < packets.size(); ++k) {
    const PacketHeader header = packets[k].header();
    auto found = configs.find(header.generation);
    if (packets[k].truncated || found == configs.end()) {
      fault(format("packet %zu truncated or of an unknown generation: %s", k, header.describe().c_str()));
      continue;
    }
    const model::Config& config = found->second;
    const unsigned pairs = config.bin_count / 2;
    const unsigned want_packets = (pairs + config.packet_pairs - 1) / config.packet_pairs;
    const ChirpKey this_key{header.frame, header.loop, header.slot};
    if (header.flags & PacketHeader::kFirstPacket) {
      if (open) fault(format("a chirp ends without its last packet before %s", header.describe().c_str()));
      open = true;
      key = this_key;
      bins = 0;
      count = 0;
    } else if (!open || key < this_key || this_key < key) {
      fault(format("packet outside its chirp: %s", header.describe().c_str()));
      continue;
    }
    const unsigned left = bins / 2 < pairs ? pairs - bins / 2 : 0;
    const unsigned want_bins = 2 * std::min(config.packet_pairs, left);
    if (header.index != (count & 0xff) || header.first_bin != config.first_bin + bins || header.bins != want_bins ||
        header.bin_count != config.bin_count)
      fault(format("packet %u of its chirp: first bin %u, %u bins, BIN_COUNT %u; expected first bin %u, %u bins, "
                   "BIN_COUNT %u (%s)",
                   count, header.first_bin, header.bins, header.bin_count, config.first_bin + bins, want_bins,
                   config.bin_count, header.describe().c_str()));
    bins += header.bins;
    ++count;
    if (header.flags & PacketHeader::kLastPacket) {
      if (bins != config.bin_count || count != want_packets)
        fault(format("chirp with %u bins in %u packets, BIN_COUNT %u in %u packets expected (%s)", bins, count,
                     config.bin_count, want_packets, header.describe().c_str()));
      else
        ++complete;
      open = false;
    }
  }
  if (open) fault("the last chirp has no last packet");
  ctx.note(format("%zu chirps carry their BIN_COUNT bins, %zu expected", complete, chirps));
  ctx.check(problems == 0 && complete == chirps, "chirps without exactly BIN_COUNT bins on the stream");
}

void check_generations(TestContext& ctx, Device& device, const Chain& chain) {
  const std::map<uint32_t, uint8_t> seen = stream_generations(ctx, device);
  for (size_t k = 0; k < chain.frames.size(); ++k) {
    auto found = seen.find(chain.frames[k].frame);
    const int generation = found == seen.end() ? -1 : found->second;
    ctx.check(generation == chain.generations[k],
              format("frame %u streamed with generation %d, generation %u planned", chain.frames[k].frame,
                     generation, chain.generations[k]));
  }
}

// Packets of a chirp from first_packet on
std::vector<const StreamPacket*> chirp_packets(Device& device, size_t first_packet, const ChirpKey& key) {
  std::vector<const StreamPacket*> found;
  const std::vector<StreamPacket>& packets = device.stream.packets();
  for (size_t k = first_packet; k < packets.size(); ++k) {
    const PacketHeader header = packets[k].header();
    const ChirpKey other{header.frame, header.loop, header.slot};
    if (!(other < key) && !(key < other)) found.push_back(&packets[k]);
  }
  return found;
}

// Every exponent, padding and record byte of the chirp's packets is zero
bool records_zero(const std::vector<const StreamPacket*>& packets) {
  if (packets.empty()) return false;
  for (const StreamPacket* packet : packets)
    for (size_t b = PacketHeader::kBytes; b < packet->bytes.size(); ++b)
      if (packet->bytes[b] != 0) return false;
  return true;
}

// Packets from first on against the model's packets, for a stretch of the
// stream that does not reach its end
void compare_packets(TestContext& ctx, Device& device, const Expected& expected, size_t first,
                     const std::string& what) {
  const std::vector<StreamPacket>& packets = device.stream.packets();
  size_t count = 0;
  size_t equal = 0;
  for (const model::ChirpResult& chirp : expected.chirps) {
    for (const model::Packet& packet : chirp.packets) {
      const size_t index = first + count++;
      if (index < packets.size() && !packets[index].truncated && packets[index].bytes == packet.bytes) {
        ++equal;
      } else if (count - equal <= 4) {
        ctx.note(format("%s: packet %zu differs, expected %s", what.c_str(), index,
                        PacketHeader::parse(packet.bytes).describe().c_str()));
      }
    }
  }
  ctx.note(format("%s: %zu of %zu packets equal to the model", what.c_str(), equal, count));
  ctx.check(equal == count, format("%s differ from the model", what.c_str()));
}

ChirpKey key_of(const model::ChirpResult& chirp) {
  return ChirpKey{chirp.status.frame, chirp.status.loop, chirp.status.slot};
}

// CASES

// Decimation by 4, 1 and 2 in consecutive generations. With tight set, the
// last D = 4 window closes in its chirp's last cycle, that frame ends on its
// period and the first D = 1 window opens 16 cycles later.
void decimation_chain(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned log2_fft, bool tight) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.stream.set_ready_percent(80);

  model::Config four = base_config(random, slots, log2_fft, 2, {0, 3, 11, 7});
  four.log2_chirps = log2_chirps;
  four.frame_period = uint32_t(longest_frame(four) + 40);
  if (tight) {
    model::Profile& closing = four.profile[four.slot[slots - 1].profile];
    closing.ramp_len = uint16_t(closing.adc_start + four.fft_size() * four.decimation());
    four.frame_period = uint32_t(frame_length(four, 0));
  }

  model::Config one = base_config(random, slots, log2_fft, 0, {0, 1, 5, 30});
  one.log2_chirps = log2_chirps;
  one.profile[one.slot[0].profile].idle = 16;
  random_bins(random, one);
  one.frame_period = uint32_t(longest_frame(one) + 40);

  // D = 2, the frame and scene of the full-build case
  const Setup two = decim2_setup(ctx.seed, slots, log2_chirps, log2_fft);
  const std::vector<model::Config> configs = {four, one, two.config};
  for (const model::Config& config : configs)
    ctx.note(format("D %u, N %u, bins %u+%u, PACKET_PAIRS %u, ADC_START %u %u %u %u", config.decimation(),
                    config.fft_size(), config.first_bin, config.bin_count, config.packet_pairs,
                    config.profile[0].adc_start, config.profile[1].adc_start, config.profile[2].adc_start,
                    config.profile[3].adc_start));
  dut.adc.set_source(std::make_shared<RampSource>(two.scene, ramp_span(configs)));

  const Chain chain = run_chain(dut, configs, 0);
  check_schedule(ctx, dut, chain.frames, chain.frames.front().start - 1, chain.frames.back().last_end + 8,
                 "MMIC event schedule");
  check_generations(ctx, dut, chain);

  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_run(frame_model, chain.configs, chain.frames, dut);
  compare_stream(ctx, dut, want, chain.first_packet);
  std::map<uint8_t, model::Config> by_generation;
  for (size_t k = 0; k < chain.configs.size(); ++k) by_generation[chain.generations[k]] = chain.configs[k];
  check_chirp_bins(ctx, dut, chain.first_packet, by_generation, want.chirps.size());
  check_no_errors(ctx, dut, "decimation 4, 1 and 2");
}

}  // namespace

// Decimation by 4, 1 and 2 in consecutive generations with window offsets
// that differ per profile: every chirp carries BIN_COUNT bins and the
// stream equals the model
CTG_TEST(frontend_decimation_counts) { decimation_chain(ctx, 4, 4, 7, false); }

// The same with the D = 1 window 16 cycles after the last D = 4 window, which
// closes in its chirp's last cycle on the frame boundary
CTG_TEST(frontend_decimation_tight_switch) { decimation_chain(ctx, 4, 4, 7, true); }

// The first case over twelve slots of 64 chirps at N = 512
CTG_TEST(frontend_decimation_counts_long) { decimation_chain(ctx, 12, 6, 9, false); }

// DC removal over five generations: estimate, programmed offsets with
// saturation, the reserved mode, an estimate with DC_SHIFT 0 at D = 2 and
// a slow estimate. The estimate carries from chirp to chirp and frame to
// frame and holds while another mode runs.
CTG_TEST(frontend_dc_removal) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  const std::array<unsigned, model::kProfiles> offsets = {1, 4, 0, 2};
  model::Config estimate = base_config(random, 2, 7, 0, offsets);
  estimate.dc_mode = 2;
  estimate.dc_shift = 4;

  model::Config programmed = base_config(random, 2, 7, 0, offsets);
  programmed.dc_mode = 1;
  programmed.dc_shift = 31;

  model::Config reserved = base_config(random, 2, 7, 0, offsets);
  reserved.dc_mode = 3;
  reserved.dc_shift = 2;

  model::Config instant = base_config(random, 2, 7, 1, offsets);
  instant.dc_mode = 2;
  instant.dc_shift = 0;

  model::Config slow = base_config(random, 2, 7, 0, offsets);
  slow.dc_mode = 2;
  slow.dc_shift = 12;

  // Pin offsets per lane, and programmed offsets near them with the
  // extremes of the range on a few lanes
  scene::Scene scene = random_scene(random, estimate, false);
  for (int lane = 0; lane < model::kLanes; ++lane) {
    scene.dc_i[lane] = double(int(draw(random, 0, 2800)) - 1400);
    scene.dc_q[lane] = double(int(draw(random, 0, 2800)) - 1400);
  }
  for (model::Config* config : {&estimate, &programmed, &reserved, &instant, &slow}) {
    for (int lane = 0; lane < model::kLanes; ++lane) {
      config->dc_offset_i[lane] = int16_t(4 * scene.dc_i[lane] + int(draw(random, 0, 600)) - 300);
      config->dc_offset_q[lane] = int16_t(4 * scene.dc_q[lane] + int(draw(random, 0, 600)) - 300);
    }
  }
  programmed.dc_offset_i[0] = -32768;
  programmed.dc_offset_q[3] = 32767;
  programmed.dc_offset_i[9] = 0;
  programmed.dc_offset_q[12] = -20000;

  const std::vector<model::Config> configs = {estimate, programmed, reserved, instant, slow};
  dut.adc.set_source(std::make_shared<RampSource>(scene, ramp_span(configs)));
  const Chain chain = run_chain(dut, configs, 0);
  check_schedule(ctx, dut, chain.frames, chain.frames.front().start - 1, chain.frames.back().last_end + 8,
                 "MMIC event schedule");
  check_generations(ctx, dut, chain);

  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_run(frame_model, chain.configs, chain.frames, dut);
  compare_stream(ctx, dut, want, chain.first_packet);
  check_no_errors(ctx, dut, "DC removal");
}

// Interfering chirps on chosen chirps and lanes, one of them at the window
// start and one at its end, with a taper loaded through the table port.
// Blanking, header flags, FRAME_STATUS.IFM_HIT and IFM_HITS of two frames
// follow the model, and a taper write inside a chirp is refused.
CTG_TEST(frontend_ifm_blanking) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);
  dut.stream.set_ready_percent(90);

  model::Config config = base_config(random, 2, 7, 0, {2, 0, 3, 1});
  config.ifm_enable = true;
  config.ifm_avg_shift = 6;
  config.ifm_factor = 0x40;
  config.ifm_guard = 3;
  config.ifm_taper_len = 6;
  config.ifm_min = 8000;
  for (int k = 0; k < model::kTaperEntries; ++k) config.taper[k] = uint16_t(4096 * (k + 1) - 1 - draw(random, 0, 255));
  config.taper[4] = 40000;  // above unity, so blanked edges can saturate
  config.taper[5] = 65535;
  random_bins(random, config);

  // Bursts of about 20 samples in frame 0 only
  scene::Scene scene = random_scene(random, config, false);
  quiet_targets(scene);
  const unsigned points = config.fft_size();
  scene::Interferer middle;
  middle.amplitude_dbfs = -3.0;
  middle.relative_slope_hz_per_s = 1.0e14;
  middle.crossing_cycle = 2 + points / 2;
  middle.chirps = {3, 10, 21};
  middle.lane_mask = 0x0F3C;
  scene::Interferer start = middle;
  start.amplitude_dbfs = -6.0;
  start.crossing_cycle = 4;
  start.chirps = {10};
  start.lane_mask = 0x8001;
  scene::Interferer end = middle;
  end.amplitude_dbfs = -6.0;
  end.crossing_cycle = points;
  end.chirps = {25};
  end.lane_mask = 0x00F0;
  scene.interferers = {middle, start, end};
  dut.adc.set_source(std::make_shared<RampSource>(scene, ramp_span({config})));

  // Taper through the table port, read back, and an index past its end
  write_table(dut, 1, 0, std::vector<uint16_t>(config.taper, config.taper + model::kTaperEntries));
  check_table(ctx, dut, 1, config.taper, model::kTaperEntries, "taper");
  dut.host.write(reg::kTableAddr, (1u << 16) | 16);
  ctx.check(dut.host.write_response(reg::kTableData, 1) == reg::kSlverr, "taper entry 16 not refused with SLVERR");
  dut.host.write(reg::kErrStatus, 0x1ff);
  dut.host.write(reg::err_count(reg::err::kConfigRefused), 0);
  dut.host.write(reg::kTableAddr, (1u << 16) | 5);

  const std::vector<model::FrameSchedule> frames = run_frames(dut, config, 2, 0);

  // A taper write in the middle of chirp 12's window
  const model::ChirpEvent& busy = frames[0].chirps[12];
  wait_adc_cycle(sim, busy.window + busy.window_len / 2);
  const harness::AxilHandle refused = timed_access(dut, true, reg::kTableData, 1234);
  ctx.check(refused->response == reg::kSlverr,
            format("taper write inside a chirp got response %u, SLVERR expected", refused->response));
  const uint32_t address = dut.host.read(reg::kTableAddr);
  ctx.check(address == ((1u << 16) | 5),
            format("TABLE_ADDR 0x%06x after the refused write, 0x010005 expected", address));

  // Reports of frame 0, read before frame 1 reaches the end of ctg_ifm
  FrameReport reports[2];
  uint32_t hits[2][model::kLanes];
  reports[0] = wait_frame_report(dut, 0, 4000000);
  for (int lane = 0; lane < model::kLanes; ++lane) hits[0][lane] = dut.host.read(reg::kIfmHits + 4 * lane);
  ctx.check(sim.adc_cycle() < frames[1].last_end, "frame 0 reports read too late");
  finish_frames(dut, frames);
  reports[1] = read_frame_report(dut);
  for (int lane = 0; lane < model::kLanes; ++lane) hits[1][lane] = dut.host.read(reg::kIfmHits + 4 * lane);

  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_run(frame_model, config, frames, dut);
  compare_stream(ctx, dut, want, 0);

  // The scene gives hits exactly where the bursts are
  std::set<uint32_t> hit_chirps;
  for (const model::ChirpResult& chirp : want.chirps)
    if (chirp.status.ifm_hit) hit_chirps.insert(chirp.event.frame * config.chirps_per_frame() + chirp.event.chirp);
  ctx.check(hit_chirps == std::set<uint32_t>({3, 10, 21, 25}), "scene: the model's hits are not on the burst chirps");

  // Header flags, FRAME_STATUS and IFM_HITS
  size_t flagged = 0;
  for (const model::ChirpResult& chirp : want.chirps) {
    for (const harness::StreamPacket* packet : chirp_packets(dut, 0, key_of(chirp))) {
      const bool flag = (packet->header().flags & PacketHeader::kIfmHit) != 0;
      ctx.check(flag == chirp.status.ifm_hit, format("IFM_HIT flag %d, model %d: %s", flag, chirp.status.ifm_hit,
                                                     packet->header().describe().c_str()));
      flagged += flag;
    }
  }
  ctx.note(format("%zu packets carry IFM_HIT", flagged));
  for (int f = 0; f < 2; ++f) {
    const model::FrameResult& result = want.frames[size_t(f)];
    ctx.check(reports[f].number == uint32_t(f) && reports[f].has(reg::kFrameValid) &&
                  reports[f].has(reg::kFrameIfmHit) == result.ifm_hit && !reports[f].has(reg::kFrameChirpOverrun),
              format("frame %d: FRAME_NUMBER %u FRAME_STATUS 0x%04x, model IFM_HIT %d", f, reports[f].number,
                     reports[f].status, result.ifm_hit));
    std::string line;
    for (int lane = 0; lane < model::kLanes; ++lane) {
      line += format(" %u", hits[f][lane]);
      ctx.check(hits[f][lane] == result.ifm_hits[lane],
                format("frame %d IFM_HITS[%d] 0x%08x, model %u", f, lane, hits[f][lane], result.ifm_hits[lane]));
    }
    ctx.note(format("frame %d IFM_HITS:%s", f, line.c_str()));
  }

  // The refused write raised CONFIG_REFUSED once and left the taper, which
  // is free again now that no chirp is inside ctg_ifm
  ctx.check(err_status(dut, reg::err::kConfigRefused), "CONFIG_REFUSED not raised by the refused taper write");
  const uint32_t refusals = read_err_count(dut, reg::err::kConfigRefused);
  ctx.check(refusals == 1, format("ERR_COUNT[CONFIG_REFUSED] %u after one refused write", refusals));
  ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqError) != 0, "IRQ_STATUS.ERROR not set");
  check_no_errors(ctx, dut, "interference");
  sim.run_core_cycles(4000);
  check_table(ctx, dut, 1, config.taper, model::kTaperEntries, "taper after the run");
}

namespace {

// Chirps of a run that find both halves of the range FFT's chirp buffer
// held at their first beat, numbered f C + c. Times are ticks from chirp
// 0's first beat at ctg_rfft, which trails its window start by a fixed
// latency, and assume a free transpose half at every set-up.
struct BufferPrediction {
  std::set<uint32_t> overruns;
  int64_t margin = std::numeric_limits<int64_t>::max();  // nearest deciding release to a first beat
  uint32_t closest = 0;
};

BufferPrediction predict_overruns(const model::Config& config, const std::vector<model::FrameSchedule>& schedule) {
  const int64_t cycle = Sim::kCorePeriod;
  const int64_t points = config.fft_size();
  const int64_t sample = int64_t(config.decimation()) * Sim::kAdcPeriod;
  const int64_t transform = (8 * points + (config.window_en ? 3 : 0)) * cycle;
  const int64_t origin = schedule.front().chirps.front().window;

  BufferPrediction prediction;
  std::vector<int64_t> held;  // releases of the chirps that hold a half
  int64_t idle = std::numeric_limits<int64_t>::min();
  for (const model::FrameSchedule& frame : schedule) {
    for (const model::ChirpEvent& chirp : frame.chirps) {
      const uint32_t index = frame.frame * config.chirps_per_frame() + chirp.chirp;
      const int64_t first = (chirp.window - origin) * Sim::kAdcPeriod;

      // ctg_ifm drains its delay line one beat per cycle after beat N - 32
      const int64_t last = first + (points - 32) * sample + 31 * cycle;

      // With both halves taken, the earlier release decides
      if (held.size() == 2) {
        const int64_t margin = std::abs(std::min(held[0], held[1]) - first);
        if (margin < prediction.margin) {
          prediction.margin = margin;
          prediction.closest = index;
        }
      }

      // A half released in the first beat's own cycle is free
      held.erase(std::remove_if(held.begin(), held.end(), [&](int64_t release) { return release <= first; }),
                 held.end());
      const bool overrun = held.size() == 2;
      if (overrun) prediction.overruns.insert(index);

      // Engine steps
      const int64_t take = std::max(last + cycle, idle);
      const int64_t setup = take + cycle;
      if (overrun) {
        idle = setup + cycle;
      } else {
        held.push_back(setup + transform);
        idle = held.back() + cycle;
      }
    }
  }
  return prediction;
}

void overrun_run(TestContext& ctx, unsigned slots, unsigned log2_chirps, unsigned frames) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  // Chirps of 1,040 ADC cycles (7,987 core cycles) against 8 N = 8,192
  // core cycles of transform, every profile alike
  model::Config config = base_config(random, slots, 10, 0, {0, 0, 0, 0});
  config.log2_chirps = log2_chirps;
  for (model::Profile& profile : config.profile) {
    profile.idle = 16;
    profile.ramp_len = 1024;
    profile.tx_lead = uint16_t(draw(random, 0, 16));
  }
  config.frame_period = uint32_t(frame_length(config, 0));
  config.packet_pairs = 64;
  const Setup setup = decim2_setup(ctx.seed);
  dut.adc.set_source(std::make_shared<RampSource>(setup.scene, ramp_span({config})));

  const std::vector<model::FrameSchedule> schedule = run_frames(dut, config, frames, 0);
  finish_frames(dut, schedule);
  check_schedule(ctx, dut, schedule, schedule.front().start - 1, schedule.back().last_end + 8, "MMIC event schedule");
  const FrameReport report = read_frame_report(dut);

  // Overrun chirps as the stream flags them
  std::map<uint32_t, std::vector<uint32_t>> overruns;
  std::set<uint32_t> flagged;
  for (const harness::StreamPacket& packet : dut.stream.packets()) {
    const PacketHeader header = packet.header();
    if (!(header.flags & PacketHeader::kChirpOverrun) || !(header.flags & PacketHeader::kFirstPacket)) continue;
    const uint32_t chirp = header.loop * config.num_slots + header.slot;
    overruns[header.frame].push_back(chirp);
    flagged.insert(header.frame * config.chirps_per_frame() + chirp);
  }

  // Overrun chirps by the buffer rule. Beat times are known to within a
  // core cycle, so the prediction is trusted only where every deciding
  // release is at least two cycles away from the first beat.
  const BufferPrediction prediction = predict_overruns(config, schedule);
  ctx.note(format("nearest release %.2f cycles from the first beat of chirp %u",
                  double(prediction.margin) / Sim::kCorePeriod, prediction.closest));
  ctx.check(prediction.margin >= 2 * Sim::kCorePeriod, "a release falls too close to a first beat to predict");
  const uint32_t total = uint32_t(schedule.size()) * config.chirps_per_frame();
  std::string list;
  unsigned against_rule = 0;
  for (uint32_t c = 0; c < total; ++c) {
    const bool seen = flagged.count(c) != 0;
    const bool rule = prediction.overruns.count(c) != 0;
    if (seen && list.size() < 160) list += format(" %u", c);
    if (seen != rule && against_rule++ < 6)
      ctx.note(format("chirp %u: CHIRP_OVERRUN %d, the buffer rule gives %d", c, seen, rule));
  }
  ctx.note(format("%zu of %u chirps overran, %zu by the rule:%s%s", flagged.size(), total,
                  prediction.overruns.size(), list.c_str(), list.size() >= 160 ? " and more" : ""));
  ctx.check(!flagged.empty() && against_rule == 0, "overrun chirps do not follow the buffer rule");

  // Looser bound: the first two chirps find free halves, and an overrun
  // chirp costs no transform, so the next one always finds a half
  bool plausible = !flagged.empty() && !flagged.count(0) && !flagged.count(1);
  for (uint32_t c : flagged) plausible = plausible && !flagged.count(c + 1);
  ctx.check(plausible, "overrun chirps at the start of the run or back to back");

  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_run(frame_model, config, schedule, dut, false, overruns);
  compare_stream(ctx, dut, want, 0);
  check_chirp_bins(ctx, dut, 0, {{1, config}}, want.chirps.size());

  // Overrun chirps carry N zero samples, so every record is zero
  size_t zero = 0;
  for (const model::ChirpResult& chirp : want.chirps)
    if (chirp.status.chirp_overrun) zero += records_zero(chirp_packets(dut, 0, key_of(chirp)));
  ctx.check(zero == flagged.size(), format("%zu of %zu overrun chirps streamed all zero", zero, flagged.size()));

  // Reports
  const uint32_t count = read_err_count(dut, reg::err::kChirpOverrun);
  ctx.check(count == flagged.size(), format("ERR_COUNT[CHIRP_OVERRUN] %u, %zu chirps flagged", count, flagged.size()));
  ctx.check(err_status(dut, reg::err::kChirpOverrun), "ERR_STATUS.CHIRP_OVERRUN not set");
  ctx.check((dut.host.read(reg::kIrqStatus) & reg::kIrqError) != 0, "IRQ_STATUS.ERROR not set");
  ctx.check(report.has(reg::kFrameChirpOverrun) == (overruns.count(schedule.back().frame) != 0),
            format("FRAME_STATUS 0x%04x of the last frame", report.status));
  ctx.check(read_err_count(dut, reg::err::kFifoOverflow) == 0, "FIFO_OVERFLOW raised");
}

}  // namespace

// Chirps shorter than the range FFT needs at N = 1,024: chirps that find
// no free buffer half are streamed as zeros with CHIRP_OVERRUN, counted,
// and the other chirps are bit-exact
CTG_TEST(frontend_chirp_overrun) { overrun_run(ctx, 1, 4, 2); }

// The same over four frames of 4 slots and 64 loops
CTG_TEST(frontend_chirp_overrun_long) { overrun_run(ctx, 4, 6, 4); }

// A chirp whose every lane is blanked and chirps with all-zero pins go
// through the FFT and the encoder as records of zero mantissas and exponent
// 0, next to a chirp with half its lanes blanked
CTG_TEST(frontend_blanked_chirp_bfp) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);

  model::Config config = base_config(random, 1, 7, 0, {0, 2, 1, 3});
  config.ifm_enable = true;
  config.ifm_avg_shift = 6;
  config.ifm_factor = 0x40;
  config.ifm_guard = 15;
  config.ifm_taper_len = 16;
  config.ifm_min = 8000;
  for (int k = 0; k < model::kTaperEntries; ++k) config.taper[k] = uint16_t(2048 * (k + 1) - draw(random, 1, 64));
  random_bins(random, config);

  // A slow sweep in band over the whole window
  scene::Scene scene = random_scene(random, config, false);
  quiet_targets(scene);
  const unsigned points = config.fft_size();
  scene::Interferer whole;
  whole.amplitude_dbfs = -1.0;
  whole.relative_slope_hz_per_s = 4.0e12;
  whole.crossing_cycle = points / 2;
  whole.chirps = {5};
  whole.lane_mask = 0xffff;
  scene::Interferer half = whole;
  half.chirps = {20};
  half.lane_mask = 0x00ff;
  scene.interferers = {whole, half};
  auto source = std::make_shared<RampSource>(scene, ramp_span({config}));
  const std::vector<uint32_t> muted = {9, 16, 31};
  for (uint32_t chirp : muted) source->mute(chirp);
  dut.adc.set_source(source);

  write_tables(dut, config);
  const std::vector<model::FrameSchedule> frames = run_frames(dut, config, 2, 0);
  finish_frames(dut, frames);

  model::FrameModel frame_model(model::Build::kHead);
  const Expected want = model_run(frame_model, config, frames, dut, true);
  compare_stream(ctx, dut, want, 0);

  const model::ChirpResult& blanked = want.chirps[5];
  const model::ChirpResult& split = want.chirps[20];
  ctx.check(block_zero(blanked.blanked, 0xffff), "scene: chirp 5 is not blanked on every lane in the model");
  ctx.check(block_zero(split.blanked, 0x00ff) && !block_zero(split.blanked, 0xff00),
            "scene: chirp 20 is not blanked on lanes 0 to 7 alone in the model");
  for (uint32_t chirp : muted)
    ctx.check(block_zero(want.chirps[chirp].decimated, 0xffff), "scene: muted chirp not zero");

  std::vector<uint32_t> zero_chirps = muted;
  zero_chirps.push_back(5);
  for (uint32_t chirp : zero_chirps) {
    const auto packets = chirp_packets(dut, 0, key_of(want.chirps[chirp]));
    ctx.check(records_zero(packets),
              format("chirp %u: %zu packets, not every mantissa and exponent zero", chirp, packets.size()));
  }
  ctx.check(!records_zero(chirp_packets(dut, 0, key_of(split))), "chirp 20 streamed all zero");
  check_no_errors(ctx, dut, "blanked chirps");
}

// ADC reset while a window is open, a shadow write in the first core cycle
// after the release, then APPLY and a clean frame. The pre-reset chirps
// are delivered, the estimate restarts from zero and the interference
// averages skip the discarded chirp.
CTG_TEST(frontend_reset_adc_mid_chirp) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);

  model::Config config = base_config(random, 1, 7, 0, {1, 0, 2, 3});
  config.dc_mode = 2;
  config.dc_shift = 5;
  config.ifm_enable = true;
  config.ifm_min = 16;
  config.ifm_factor = 0x20;
  config.ifm_guard = 2;
  config.ifm_taper_len = 4;
  for (int k = 0; k < model::kTaperEntries; ++k) config.taper[k] = uint16_t(2048 * (k + 1) - 1);

  // A tone on pin offsets, and a chirp of zero pins where the reset falls
  scene::Scene scene;
  scene.seed = random();
  scene.tone_mode = true;
  scene.tone.frequency_hz = 3.1e6;
  scene.tone.level_dbfs = -12.0;
  for (int lane = 0; lane < model::kLanes; ++lane) {
    scene.dc_i[lane] = double(int(draw(random, 0, 1200)) - 600);
    scene.dc_q[lane] = double(int(draw(random, 0, 1200)) - 600);
  }
  const uint32_t cut = config.chirps_per_frame() + 6;
  auto source = std::make_shared<RampSource>(scene, ramp_span({config}));
  source->mute(cut);
  dut.adc.set_source(source);

  write_tables(dut, config);
  const std::vector<model::FrameSchedule> running = run_frames(dut, config, 2, 0, true);
  const model::ChirpEvent& event = running[1].chirps[6];
  wait_adc_cycle(sim, event.window + event.window_len / 2);
  sim.run_ticks(1 + int64_t(random() % (Sim::kAdcPeriod - 1)));
  ctx.check(dut.mmic.current().adc_window, "window not open at the ADC reset");
  dut.set_adc_reset(true);
  ctx.check(harness::inactive(dut.mmic.read_now()), "MMIC outputs not inactive at the ADC reset assertion");
  const int64_t assert_cycle = sim.adc_cycle();
  sim.run_ticks(5 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));

  // Release, then a shadow write presented in the first core cycle
  dut.set_adc_reset(false);
  const int64_t release_core = sim.core_cycle_at(sim.now());
  harness::AxilHandle first = dut.host.post_write(reg::kFrameLimit, 1, 0xf, release_core + 1, true);
  dut.host.wait(first);
  ctx.note(format("ADC reset in cycle %lld; write presented in core cycle %lld after the release, address taken in "
                  "%lld, data in %lld",
                  (long long)assert_cycle, (long long)release_core + 1, (long long)first->address_cycle,
                  (long long)first->data_cycle));
  ctx.check(first->response == reg::kOkay && first->address_cycle <= release_core + 8,
            format("first write after the ADC reset: response %u, taken in cycle %lld", first->response,
                   (long long)first->address_cycle));
  ctx.check(dut.host.read(reg::kFrameLimit) == 1, "FRAME_LIMIT write after the ADC reset lost");
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check((status & (reg::kConfigured | reg::kRunning)) == 0, format("STATUS 0x%02x after the ADC reset", status));
  const FrameReport aborted = wait_frame_report(dut, 1, 400000);
  ctx.check(aborted.has(reg::kFrameAborted), format("FRAME_STATUS 0x%04x of the interrupted frame", aborted.status));
  ctx.check(read_err_count(dut, reg::err::kFrameAborted) == 1, "ERR_COUNT[FRAME_ABORTED] not 1");
  ctx.check(!dut.mmic.active_between(assert_cycle + 1, sim.adc_cycle()), "MMIC outputs active after the ADC reset");

  // APPLY starts from frame 0 with the next generation
  config.frame_limit = 1;
  const size_t starts = frame_starts(dut).size();
  apply(dut);
  wait_frame_starts(dut, starts + 1, 1000);
  const std::vector<model::FrameSchedule> after =
      master_frames(config, frame_starts(dut)[starts], 0, 1, 2, time_bus(dut));
  finish_frames(dut, after);
  check_schedule(ctx, dut, after, after.front().start - 1, after.back().last_end + 8, "schedule after the ADC reset");
  const FrameReport clean = read_frame_report(dut);
  ctx.check(clean.number == 0 && clean.generation() == 2 &&
                !clean.has(reg::kFrameAborted | reg::kFrameChirpOverrun),
            format("frame after the ADC reset: FRAME_NUMBER %u FRAME_STATUS 0x%04x", clean.number, clean.status));

  // Stream: the chirps before the cut chirp, then the new frame, whose
  // numbers repeat those before the reset
  model::FrameSchedule partial = running[1];
  partial.chirps.resize(6);
  model::FrameModel frame_model(model::Build::kHead);
  const Expected delivered = model_run(frame_model, config, {running[0], partial}, dut);
  frame_model.adc_reset();
  const Expected want = model_run(frame_model, config, after, dut);
  size_t split = 0;
  for (const model::ChirpResult& chirp : delivered.chirps) split += chirp.packets.size();
  compare_packets(ctx, dut, delivered, 0, "packets before the ADC reset");
  compare_stream(ctx, dut, want, split);
  std::string hits;
  for (int lane = 0; lane < model::kLanes; ++lane) hits += format(" %u", want.frames[0].ifm_hits[lane]);
  ctx.note(format("model IFM_HITS of the frame after the reset:%s", hits.c_str()));
  ctx.check(read_err_count(dut, reg::err::kChirpOverrun) == 0 && read_err_count(dut, reg::err::kFifoOverflow) == 0,
            "CHIRP_OVERRUN or FIFO_OVERFLOW raised");
}

// Core reset while a chirp is inside the range FFT and no window is open,
// a write presented from the first cycle after the release, then APPLY and
// a clean frame. The DC estimate lives on and the interference averages
// and the taper restart.
CTG_TEST(frontend_reset_core_in_fft) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);

  // Idle long enough for a whole transform between windows
  model::Config config = base_config(random, 1, 7, 0, {2, 0, 1, 3});
  for (model::Profile& profile : config.profile) profile.idle = uint16_t(300 + draw(random, 0, 10));
  config.dither_en = true;
  config.frame_period = uint32_t(longest_frame(config) + 40);
  config.dc_mode = 2;
  config.dc_shift = 7;
  config.ifm_enable = true;
  config.ifm_min = 16;
  config.ifm_factor = 0x20;
  config.ifm_guard = 1;
  config.ifm_taper_len = 5;
  for (int k = 0; k < model::kTaperEntries; ++k) config.taper[k] = uint16_t(2000 * (k + 1) + draw(random, 0, 99));

  scene::Scene scene;
  scene.seed = random();
  scene.tone_mode = true;
  scene.tone.frequency_hz = 6.7e6;
  scene.tone.level_dbfs = -10.0;
  for (int lane = 0; lane < model::kLanes; ++lane) {
    scene.dc_i[lane] = double(int(draw(random, 0, 1600)) - 800);
    scene.dc_q[lane] = double(int(draw(random, 0, 1600)) - 800);
  }
  dut.adc.set_source(std::make_shared<RampSource>(scene, ramp_span({config})));

  write_tables(dut, config);
  const std::vector<model::FrameSchedule> running = run_frames(dut, config, 2, 0, true);

  // About 420 core cycles after the last sample of chirp 4 of frame 1
  const model::ChirpEvent& event = running[1].chirps[4];
  wait_adc_cycle(sim, event.window + event.window_len + 55);
  sim.run_ticks(1 + int64_t(random() % (Sim::kAdcPeriod - 1)));
  ctx.check(!dut.mmic.current().adc_window, "a window is open at the core reset");
  dut.set_core_reset(true);
  const int64_t assert_cycle = sim.adc_cycle();
  sim.run_ticks(6 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
  dut.set_core_reset(false);

  // A write presented from the first cycle after the release is taken in
  // the third
  const int64_t release_core = sim.core_cycle_at(sim.now());
  harness::AxilHandle first = dut.host.post_write(kIfmMin, 0x1234, 0xf, release_core + 1, true);
  dut.host.wait(first);
  ctx.note(format("core_rst_n rose after core edge %lld; write taken in cycles %lld (address) and %lld (data)",
                  (long long)release_core, (long long)first->address_cycle, (long long)first->data_cycle));
  ctx.check(first->response == reg::kOkay && first->address_cycle == release_core + 3 &&
                first->data_cycle == release_core + 3,
            format("first write after the core reset: response %u, taken %lld and %lld cycles after the pin rose, "
                   "3 expected",
                   first->response, (long long)(first->address_cycle - release_core),
                   (long long)(first->data_cycle - release_core)));
  ctx.check(dut.host.read(kIfmMin) == 0x1234, "IFM_MIN write after the core reset lost");
  ctx.check(dut.host.read(reg::kFrameSize) == 0x0109060C && dut.host.read(reg::kGeneration) == 0,
            "registers not at their reset values after the core reset");
  const std::vector<uint16_t> zeros(model::kTaperEntries, 0);
  check_table(ctx, dut, 1, zeros.data(), model::kTaperEntries, "taper after the core reset");
  ctx.check(!dut.mmic.active_between(assert_cycle + 4, sim.adc_cycle()), "MMIC outputs active after the core reset");

  // A fresh frame, numbered on from the frames before
  const uint32_t next_frame = numbered_frames(dut);
  const size_t first_packet = dut.stream.packets().size();
  write_tables(dut, config);
  const std::vector<model::FrameSchedule> after = run_frames(dut, config, 1, next_frame);
  finish_frames(dut, after);
  check_schedule(ctx, dut, after, after.front().start - 1, after.back().last_end + 8, "schedule after the core reset");
  const FrameReport clean = read_frame_report(dut);
  ctx.check(clean.number == next_frame && clean.generation() == 1 &&
                !clean.has(reg::kFrameAborted | reg::kFrameChirpOverrun),
            format("frame after the core reset: FRAME_NUMBER %u (%u expected) FRAME_STATUS 0x%04x", clean.number,
                   next_frame, clean.status));

  // Every window before the reset moved the estimate
  std::vector<model::FrameSchedule> seen = running;
  for (model::FrameSchedule& frame : seen) {
    auto cut = std::remove_if(frame.chirps.begin(), frame.chirps.end(), [&](const model::ChirpEvent& chirp) {
      return chirp.window + int64_t(chirp.window_len) > assert_cycle;
    });
    frame.chirps.erase(cut, frame.chirps.end());
  }
  model::FrameModel frame_model(model::Build::kHead);
  model_run(frame_model, config, seen, dut);
  frame_model.core_reset();
  const Expected want = model_run(frame_model, config, after, dut);
  compare_stream(ctx, dut, want, first_packet);
  check_no_errors(ctx, dut, "after the core reset");
}

namespace {

// Periodic Hann over N points in table format. Entries around the peak
// are written above unity, which must act as unity.
void hann_table(model::Config& config) {
  const unsigned points = config.fft_size();
  for (unsigned k = 0; k < unsigned(model::kRangeWindowEntries); ++k) {
    const double value = 32768.0 * (0.5 - 0.5 * std::cos(2.0 * M_PI * double(k) / double(points)));
    config.range_window[k] = k < points ? uint16_t(std::floor(value + 0.5)) : uint16_t(7 * k);
  }
  config.range_window[points / 2] = 65535;
  config.range_window[points / 2 + 1] = 40000;
  config.range_window[points / 2 - 1] = 32769;
}

}  // namespace

// Range window loaded with a Hann window and read back, a frame with
// WINDOW_EN set equal to the model, window accesses inside a transform
// refused with SLVERR and CONFIG_REFUSED, and accepted once WINDOW_EN is
// clear
CTG_TEST(frontend_range_window_table) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 4);

  model::Config config = base_config(random, 2, 8, 0, {1, 0, 3, 2});
  config.window_en = true;
  config.range_shift = 7;
  hann_table(config);
  random_bins(random, config);
  scene::Scene scene = random_scene(random, config, false);
  dut.adc.set_source(std::make_shared<RampSource>(scene, ramp_span({config})));

  write_tables(dut, config);
  check_table(ctx, dut, 0, config.range_window, model::kRangeWindowEntries, "range window");
  dut.host.write(reg::kTableAddr, model::kRangeWindowEntries);
  ctx.check(dut.host.write_response(reg::kTableData, 1) == reg::kSlverr, "window entry 1,024 not refused");
  dut.host.write(reg::kTableAddr, 2u << 16);
  ctx.check(dut.host.write_response(reg::kTableData, 1) == reg::kSlverr, "table 2 not refused");
  dut.host.write(reg::kErrStatus, 0x1ff);
  dut.host.write(reg::err_count(reg::err::kConfigRefused), 0);
  const unsigned index = 17;
  dut.host.write(reg::kTableAddr, index);

  // WINDOW_EN set: a write and a read, each in the middle of a transform
  std::vector<model::FrameSchedule> frames = run_frames(dut, config, 1, 0);
  for (unsigned chirp : {5u, 9u}) {
    const model::ChirpEvent& event = frames[0].chirps[chirp];
    wait_adc_cycle(sim, event.window + event.window_len);
    sim.run_core_cycles(600);
    const bool write = chirp == 5;
    const harness::AxilHandle access = timed_access(dut, write, reg::kTableData, 0);
    ctx.check(access->response == reg::kSlverr,
              format("window %s during a transform got response %u, SLVERR expected", write ? "write" : "read",
                     access->response));
  }
  ctx.check(dut.host.read(reg::kTableAddr) == index, "TABLE_ADDR moved on a refused access");
  finish_frames(dut, frames);

  model::FrameModel frame_model(model::Build::kHead);
  Expected want = model_run(frame_model, config, frames, dut);
  compare_stream(ctx, dut, want, 0);
  ctx.check(read_err_count(dut, reg::err::kConfigRefused) == 2,
            format("ERR_COUNT[CONFIG_REFUSED] %u after two refused accesses",
                   read_err_count(dut, reg::err::kConfigRefused)));
  ctx.check(err_status(dut, reg::err::kConfigRefused), "ERR_STATUS.CONFIG_REFUSED not set");

  // WINDOW_EN clear: the same write is taken during a transform
  model::Config plain = config;
  plain.window_en = false;
  random_bins(random, plain);
  const size_t first_packet = dut.stream.packets().size();
  frames = run_frames(dut, plain, 1, 1);
  const model::ChirpEvent& event = frames[0].chirps[7];
  wait_adc_cycle(sim, event.window + event.window_len);
  sim.run_core_cycles(600);
  const harness::AxilHandle taken = timed_access(dut, true, reg::kTableData, 0x0123);
  ctx.check(taken->response == reg::kOkay,
            format("window write with WINDOW_EN clear got response %u, OKAY expected", taken->response));
  ctx.check(dut.host.read(reg::kTableAddr) == index + 1, "TABLE_ADDR did not move on the accepted write");
  finish_frames(dut, frames);
  want = model_run(frame_model, plain, frames, dut);
  compare_stream(ctx, dut, want, first_packet);
  config.range_window[index] = 0x0123;
  check_table(ctx, dut, 0, config.range_window, 64, "range window after the accepted write");
  ctx.check(read_err_count(dut, reg::err::kConfigRefused) == 2, "CONFIG_REFUSED raised by an accepted access");
  check_no_errors(ctx, dut, "range window");
}

#endif

#if defined(CTG_BUILD_FULL)

namespace {

// Cube bytes against the model: each written exactly once with its value,
// nothing else written, and records and exponents in their burst shapes
void compare_cube_bytes(TestContext& ctx, Device& device, const Expected& expected) {
  const harness::SparseMemory& memory = device.memory.storage();
  model::CubeImage image;
  size_t wrong = 0;
  int printed = 0;
  for (const model::ChirpResult& chirp : expected.chirps) {
    for (const model::CubeWrite& write : chirp.writes) {
      image.apply(write);
      for (size_t b = 0; b < write.data.size(); ++b) {
        const uint64_t address = write.address + b;
        const unsigned count = memory.writes(address);
        const uint8_t value = memory.byte(address);
        if (count == 1 && value == write.data[b]) continue;
        ++wrong;
        if (printed++ < 8)
          ctx.note(format("byte 0x%010llx (frame %u loop %u slot %u): written %u times, 0x%02x, model 0x%02x",
                          (unsigned long long)address, chirp.status.frame, chirp.status.loop, chirp.status.slot,
                          count, value, write.data[b]));
      }
    }
  }
  size_t extra = 0;
  memory.for_each_written([&](uint64_t address, uint8_t, unsigned) {
    if (!image.has(address) && extra++ < 4)
      ctx.note(format("byte 0x%010llx written outside the model's cube", (unsigned long long)address));
  });
  size_t shapes = 0;
  for (const harness::WriteBurst& burst : device.memory.bursts()) {
    const bool record = burst.size == 5 && burst.length == 2 && burst.bytes.size() == 64 && burst.address % 64 == 0;
    const bool exponent = burst.size == 0 && burst.length == 1 && burst.bytes.size() == 1;
    if ((record || exponent) && burst.id == 0 && burst.response == reg::kOkay) continue;
    if (shapes++ < 4)
      ctx.note(format("burst at 0x%010llx: id %u size %u beats %u bytes %zu", (unsigned long long)burst.address,
                      burst.id, burst.size, burst.length, burst.bytes.size()));
  }
  ctx.note(format("cube: %zu model bytes, %zu wrong or not written once, %zu written elsewhere, %zu odd bursts",
                  image.size(), wrong, extra, shapes));
  ctx.check(wrong == 0 && extra == 0 && image.size() > 0, "cube bytes differ from the model");
  ctx.check(shapes == 0, "write bursts of an unexpected shape");
}

}  // namespace

// The decimation-2 frame and scene of frontend_decimation_counts through the
// cube writes, two frames into buffers A and B
CTG_TEST(frontend_full_decim2_cube) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 4);
  dut.memory.set_ready_percent(85);

  const Setup setup = decim2_setup(ctx.seed);
  dut.adc.set_source(std::make_shared<RampSource>(setup.scene, ramp_span({setup.config})));
  const std::vector<model::FrameSchedule> frames = run_frames(dut, setup.config, 2, 0);
  finish_frames(dut, frames);
  check_schedule(ctx, dut, frames, frames.front().start - 1, frames.back().last_end + 8, "MMIC event schedule");
  const FrameReport report = read_frame_report(dut);
  ctx.check(report.number == 1 && report.has(reg::kFrameBufferB) &&
                !report.has(reg::kFrameBad | reg::kFrameChirpOverrun | reg::kFrameAborted),
            format("FRAME_NUMBER %u FRAME_STATUS 0x%04x", report.number, report.status));

  model::FrameModel frame_model(model::Build::kFull);
  const Expected want = model_run(frame_model, setup.config, frames, dut);
  compare_cube_bytes(ctx, dut, want);
  check_no_errors(ctx, dut, "cube writes");
}

#endif

}  // namespace ctg::tests

