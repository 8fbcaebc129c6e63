#include <algorithm>
#include <map>
#include <set>

#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;

// HELPERS

// CTRL written from a chosen core cycle with valid at once and bready high
harness::AxilHandle post_ctrl(Device& device, uint32_t value, int64_t from) {
  return device.host.post_write(reg::kCtrl, value, 0xf, from, true);
}

int64_t response_adc(Sim& sim, const harness::AxilHandle& access) {
  return sim.adc_cycle_at(sim.core_edge(access->response_cycle));
}

// MMIC outputs against the schedule over [first, last), deviations noted
int64_t schedule_deviations(TestContext& ctx, Device& device, const std::vector<model::FrameSchedule>& frames,
                            int64_t first, int64_t last) {
  return device.mmic.compare(timeline(frames), first, last, ctx.report(), 4).total_deviations();
}

// Cycles of a sorted list after an ADC cycle
size_t count_after(const std::vector<int64_t>& cycles, int64_t cycle) {
  return size_t(cycles.end() - std::upper_bound(cycles.begin(), cycles.end(), cycle));
}

void clear_front_end_log(Device& device) {
#if defined(CTG_BUILD_FULL)
  device.memory.storage().clear_counts();
  device.memory.clear_log();
#else
  (void)device;
#endif
}

size_t packets_seen(Device& device) {
#if defined(CTG_BUILD_FULL)
  (void)device;
  return 0;
#else
  return device.stream.packets().size();
#endif
}

// Packets from first_packet on (head), or every front-end write since the
// log was last cleared (full), against the expected chirps
void compare_front_end(TestContext& ctx, Device& device, const Expected& expected, size_t first_packet) {
#if defined(CTG_BUILD_FULL)
  (void)first_packet;
  compare_cube(ctx, device, expected, true);
  check_bursts(ctx, device);
#else
  compare_stream(ctx, device, expected, first_packet);
#endif
}

// RUN CLEARED AND SET AGAIN

constexpr int kMinimumGap = 5;  // core cycles between the two responses, as the port gives them back to back
constexpr int kLongestGap = 40;
constexpr unsigned kRestartLimit = 3;

// One round of the sweep
struct Restart {
  int64_t gap = 0;
  int64_t latency = -1;  // frame start after the RUN write response, ADC cycles
  bool started = false;
};

// FRAME_LIMIT 1 runs of the small frame. Once a run has stopped, CTRL = 0
// and CTRL = RUN go out back to back, the second answered 5 to 40 core
// cycles after the first, one gap a round. Each round must start a new
// run whose frame starts within eight ADC cycles of the RUN write
// response, with its schedule exact, FRAME_START raised with the next
// number, and its packets or cube equal to the model. A round that starts
// nothing is reported and restarted with RUN low for 16 ADC cycles, so the
// sweep goes on.
void restart_sweep(TestContext& ctx, Bench& bench, const model::Config& config, uint32_t& number) {
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  const auto& starts = frame_starts(dut);
  const int64_t report_limit = 8 * int64_t(config.frame_period) + 200000;
  model::FrameModel frame_model(harness::kFullBuild ? model::Build::kFull : model::Build::kHead);
  const uint8_t generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);

  // Gaps under one ADC period (7.68 core cycles) come back eight more
  // times each, because only there can the engine miss a low RUN
  std::vector<int> targets;
  for (int gap = kMinimumGap; gap <= kLongestGap; ++gap) targets.push_back(gap);
  for (int pass = 0; pass < 8; ++pass)
    for (int gap = kMinimumGap; gap < 8; ++gap) targets.push_back(gap);

  std::vector<Restart> rounds;
  for (int target : targets) {
    dut.host.poll(reg::kStatus, reg::kRunning, 0, report_limit, "STATUS.RUNNING to fall after the frame");
    ctx.check(starts.size() == number, format("%zu frame starts before frame %u", starts.size(), number));
    clear_front_end_log(dut);
    const size_t first_packet = packets_seen(dut);
    dut.host.write(reg::kIrqStatus, reg::kIrqFrameStart);
    const size_t before = starts.size();

    // Clear and set
    Restart round;
    const int64_t from = sim.core_cycle() + 4;
    harness::AxilHandle clear = post_ctrl(dut, 0, from);
    harness::AxilHandle set = post_ctrl(dut, reg::kRun, from + target);
    dut.host.wait(set);
    round.gap = set->response_cycle - clear->response_cycle;
    const int64_t run_adc = response_adc(sim, set);
    sim.run_until([&] { return starts.size() > before || sim.adc_cycle() > run_adc + 200; }, 4000,
                  "a frame start or 200 ADC cycles");
    round.started = starts.size() > before;
    if (round.started) {
      round.latency = starts[before] - run_adc;
      ctx.check(round.latency <= 8, format("gap %lld: frame started %lld ADC cycles after the RUN write response",
                                           (long long)round.gap, (long long)round.latency));
    } else {
      const uint32_t ctrl = dut.host.read(reg::kCtrl);
      const uint32_t status = dut.host.read(reg::kStatus);
      ctx.check(false, format("gap %lld: no frame start within 200 ADC cycles of the RUN write response (CTRL 0x%02x, "
                              "STATUS 0x%02x, %zu ramp starts since)",
                              (long long)round.gap, ctrl, status, count_after(dut.mmic.ramp_cycles(), run_adc)));
      dut.host.write(reg::kCtrl, 0);
      sim.run_adc_cycles(16);
      dut.host.write(reg::kCtrl, reg::kRun);
      wait_frame_starts(dut, before + 1, 200);
    }
    rounds.push_back(round);

    // The frame of the new run
    const int64_t start = starts[before];
    const auto frames = master_frames(config, start, number, 1, generation, time_bus(dut));
    wait_first_ramp(dut, start);
    const uint32_t irq_status = dut.host.read(reg::kIrqStatus);
    const StartReport report = read_start_report(dut);
    ctx.check((irq_status & reg::kIrqFrameStart) && report.number == number && report.generation == generation,
              format("gap %lld: IRQ_STATUS 0x%02x, START_NUMBER %u, START_GEN %u; FRAME_START of frame %u expected",
                     (long long)round.gap, irq_status, report.number, report.generation, number));
    wait_adc_cycle(sim, frames.back().last_end + 8);
    const int64_t deviations = schedule_deviations(ctx, dut, frames, start - 1, frames.back().last_end + 8);
    ctx.check(deviations == 0 && starts.size() == before + 1,
              format("gap %lld: %lld deviations from the schedule of frame %u, %zu frame starts", (long long)round.gap,
                     (long long)deviations, number, starts.size() - before));
    const FrameReport end = wait_frame_report(dut, number, report_limit);
    ctx.check(end.generation() == generation && !end.has(reg::kFrameAborted | reg::kFrameDropped),
              format("gap %lld: FRAME_STATUS 0x%04x for frame %u", (long long)round.gap, end.status, number));
    compare_front_end(ctx, dut, model_frames(frame_model, config, frames, dut), first_packet);
    ++number;
  }

  // Gaps and latencies
  std::map<int64_t, std::pair<int, int>> table;  // gap: rounds, rounds started
  int64_t low = INT64_MAX;
  int64_t high = INT64_MIN;
  for (const Restart& round : rounds) {
    ++table[round.gap].first;
    table[round.gap].second += round.started;
    if (round.started) {
      low = std::min(low, round.latency);
      high = std::max(high, round.latency);
    }
  }
  for (const auto& [gap, row] : table)
    ctx.note(format("responses %lld core cycles apart: %d rounds, %d started a run", (long long)gap, row.first,
                    row.second));
  ctx.note(format("frame start %lld to %lld ADC cycles after the RUN write response", (long long)low, (long long)high));
  ctx.check(table.begin()->first == kMinimumGap && table.rbegin()->first >= kLongestGap && rounds.size() >= 16,
            format("gaps %lld to %lld over %zu rounds, %d to %d expected", (long long)table.begin()->first,
                   (long long)table.rbegin()->first, rounds.size(), kMinimumGap, kLongestGap));
}

// A run restarted in mid-frame by CTRL = 0 and CTRL = RUN back to back.
// The frame in progress completes, and the frame count starts again, so
// exactly FRAME_LIMIT frames follow it before the engine stops. In the
// open variant the run has no limit, and FRAME_LIMIT N is applied in the
// same frame well ahead of its boundary, where the new generation starts
// in the cycle the old grid gives it. Otherwise the run already has
// FRAME_LIMIT N and is restarted in its second frame, where the
// specification gives no start cycle, which is noted.
void restart_mid_frame(TestContext& ctx, Bench& bench, const model::Config& small, uint32_t& number, bool open) {
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  const auto& starts = frame_starts(dut);
  model::Config limited = small;
  limited.frame_limit = kRestartLimit;
  limited.frame_period = uint32_t(frame_length(limited, 0) + 2000);
  model::Config first = limited;
  if (open) first.frame_limit = 0;
  const int64_t period = first.frame_period;
  const unsigned before_toggle = open ? 2 : 1;  // frames that end before the restarted one

  dut.host.write(reg::kCtrl, 0);
  dut.host.write(reg::kFramePeriod, first.frame_period);
  dut.host.write(reg::kFrameLimit, first.frame_limit);
  apply(dut, false);
  const uint8_t generation = uint8_t(wait_commit(dut) & 0xff);
  const uint8_t last_generation = open ? uint8_t(generation + 1) : generation;
  const size_t first_packet = packets_seen(dut);
  const size_t before = starts.size();
  dut.host.write(reg::kCtrl, reg::kRun);
  wait_frame_starts(dut, before + before_toggle + 1, (before_toggle + 1) * period + 100);

  // Clear and set in the middle of a frame, then the limit
  const size_t toggled = before + before_toggle;
  const uint32_t toggled_number = number + before_toggle;
  const auto first_frames = master_frames(first, starts[before], number, before_toggle + 1, generation, time_bus(dut));
  wait_adc_cycle(sim, mid_frame(first, toggled_number, starts[toggled]));
  const int64_t from = sim.core_cycle() + 4;
  harness::AxilHandle clear = post_ctrl(dut, 0, from);
  harness::AxilHandle set = post_ctrl(dut, reg::kRun, from + 1);
  dut.host.wait(set);
  const int64_t end = first_frames.back().last_end;
  const int64_t grid = first_frames.back().next_start;
  ctx.note(format("%s run: RUN cleared and set with responses %lld core cycles apart in ADC cycle %lld of frame %u "
                  "(start %lld, last chirp ends %lld, next grid start %lld)",
                  open ? "open" : "limited", (long long)(set->response_cycle - clear->response_cycle),
                  (long long)response_adc(sim, set), toggled_number, (long long)starts[toggled], (long long)end,
                  (long long)grid));
  if (open) {
    dut.host.write(reg::kFrameLimit, limited.frame_limit);
    harness::AxilHandle commit = post_apply(dut);
    dut.host.wait(commit);
    ctx.check(sim.core_cycle_at(sim.adc_edge(end)) - commit->response_cycle >= 96,
              "the APPLY was answered less than 96 core cycles before the frame in progress ended");
  }

  // Frames after the restart, and the stop
  dut.host.poll(reg::kStatus, reg::kRunning, 0, 8 * (kRestartLimit + 3) * period + 200000,
                "STATUS.RUNNING to fall after the restarted run");
  sim.run_adc_cycles(2 * period);
  const size_t after = starts.size() - toggled - 1;
  ctx.check(after == kRestartLimit, format("%s run: %zu frames started after the restarted frame, FRAME_LIMIT %u",
                                           open ? "open" : "limited", after, kRestartLimit));
  if (after == 0) {
    number += before_toggle + 1;
    return;
  }
  const int64_t restart = starts[toggled + 1];
  ctx.note(format("%s run: the first frame after the restart starts in ADC cycle %lld, %lld after the frame in "
                  "progress ended and %lld from its grid start",
                  open ? "open" : "limited", (long long)restart, (long long)(restart - end),
                  (long long)(restart - grid)));
  if (open)
    ctx.check(restart == grid, format("open run: the new generation's first frame starts in ADC cycle %lld, the old "
                                      "grid gives %lld",
                                      (long long)restart, (long long)grid));

  // Schedules, reports and the stop
  const auto new_frames =
      master_frames(limited, restart, toggled_number + 1, unsigned(after), last_generation, time_bus(dut));
  std::vector<model::FrameSchedule> frames = first_frames;
  frames.insert(frames.end(), new_frames.begin(), new_frames.end());
  const int64_t deviations = schedule_deviations(ctx, dut, frames, starts[before] - 1, sim.adc_cycle());
  ctx.check(deviations == 0, format("%s run: %lld deviations from the schedule", open ? "open" : "limited",
                                    (long long)deviations));
  const uint32_t final_number = toggled_number + uint32_t(after);
  const FrameReport report = wait_frame_report(dut, final_number, 400000);
  ctx.check(report.generation() == last_generation && !report.has(reg::kFrameAborted | reg::kFrameDropped),
            format("FRAME_STATUS 0x%04x for frame %u", report.status, final_number));
  const StartReport start = read_start_report(dut);
  ctx.check(start.number == final_number && start.generation == last_generation,
            format("START_NUMBER %u, START_GEN %u after the run, frame %u of generation %u expected", start.number,
                   start.generation, final_number, last_generation));
  const uint32_t status = dut.host.read(reg::kStatus);
  ctx.check(!(status & reg::kRunning) && !dut.mmic.active_between(frames.back().last_end, sim.adc_cycle()),
            format("STATUS 0x%02x after the run, or outputs active after its last chirp", status));

#if !defined(CTG_BUILD_FULL)
  model::FrameModel frame_model(model::Build::kHead);
  Expected expected;
  for (const model::FrameSchedule& frame : frames) {
    const Expected one = model_frames(frame_model, frame.generation == generation ? first : limited, {frame}, dut);
    expected.chirps.insert(expected.chirps.end(), one.chirps.begin(), one.chirps.end());
  }
  compare_stream(ctx, dut, expected, first_packet);
#else
  (void)first_packet;
#endif
  number = final_number + 1;
}

void run_clear_set(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 1.7e6, -10.0));

  model::Config config = small_config(random);
  config.frame_limit = 1;
  program(dut, config);
  apply(dut, false);
  wait_commit(dut);
  dut.host.write(reg::kCtrl, reg::kRun);
  wait_frame_starts(dut, 1, 1000);
  wait_frame_report(dut, 0, 8 * int64_t(config.frame_period) + 200000);

  uint32_t number = 1;
  restart_sweep(ctx, bench, config, number);
  restart_mid_frame(ctx, bench, config, number, true);
  restart_mid_frame(ctx, bench, config, number, false);
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == 0, format("ERR_STATUS 0x%03x at the end", errors));
}

// ABORT AT A WINDOW OPENING

constexpr int64_t kFirstOffset = -8;  // stop cycle less the opening cycle of chirp 1's window
constexpr int64_t kLastOffset = 3;
constexpr unsigned kSettings = 6;  // decimation code s % 3, profile s / 3
constexpr int64_t kOffsets = kLastOffset - kFirstOffset + 1;
constexpr int kRoundLimit = 2 * int(kSettings * kOffsets);

// Stop cycle of an aborted frame: the first cycle from its start in which
// every output is inactive, because TX_LEAD equal to IDLE keeps the
// enables on from the frame start to the last chirp's end
int64_t stop_cycle(Device& device, int64_t start) {
  for (const harness::MmicEdge& edge : device.mmic.edges())
    if (edge.cycle > start && harness::inactive(edge.value)) return edge.cycle;
  return -1;
}

// Bounds of the ticks from the core edge of the cycle in which the ABORT
// write is presented to the ADC edge of the stop, less the one ADC period
// over which the crossing rounds up
struct StopLag {
  int64_t low = 0;
  int64_t high = 5 * Sim::kAdcPeriod;
  bool measured = false;
  void add(int64_t ticks) {
    const int64_t new_low = measured ? std::max(low, ticks - Sim::kAdcPeriod) : ticks - Sim::kAdcPeriod;
    const int64_t new_high = measured ? std::min(high, ticks) : ticks;
    if (new_low < new_high) {
      low = new_low;
      high = new_high;
    } else {
      low = ticks - Sim::kAdcPeriod;
      high = ticks;
    }
    measured = true;
  }
  int64_t middle() const { return (low + high) / 2; }
};

// One slot of 16 chirps at N = 128 with IDLE near 500, long enough for
// chirp 0 to be delivered before chirp 1's window opens. Profiles 0 and 1
// have ADC_START 3 and 4, every profile has TX_LEAD equal to IDLE, and
// the slot drives two transmitters.
model::Config window_config(std::mt19937_64& random) {
  model::Config config = small_config(random);
  for (unsigned p = 0; p < unsigned(model::kProfiles); ++p) {
    model::Profile& profile = config.profile[p];
    profile.idle = uint16_t(480 + random() % 32);
    profile.tx_lead = profile.idle;
    profile.adc_start = uint16_t(3 + (p & 1));
  }
  config.slot[0].tx_enable = uint16_t(0x801 | (1u << (1 + random() % 10)));
  config.frame_limit = 1;
  return config;
}

void set_round(model::Config& config, unsigned decim, unsigned profile, std::mt19937_64& random) {
  config.decim = decim;
  config.slot[0].profile = uint8_t(profile);
  model::Profile& used = config.profile[profile];
  used.ramp_len = uint16_t(used.adc_start + config.fft_size() * config.decimation() + random() % 3);
  config.frame_period = uint32_t(frame_length(config, 0) + 24);
}

void write_round(Device& device, const model::Config& config) {
  const unsigned profile = config.slot[0].profile;
  for (uint32_t address : {reg::kFrameSize, reg::kFramePeriod, reg::profile(profile, 1), reg::slot(0, 0)})
    device.host.write(address, config.read_register(address));
}

// One slot of 16 chirps at N = 128, decimation 1, 2 or 4, ADC_START 3 or
// 4. Each round runs one frame and writes ABORT so that the engine stops
// from 8 ADC cycles before to 3 after the opening of chirp 1's window,
// waits for ABORT_BUSY to fall, and runs again. The stop is seen on the
// MMIC outputs and the lag from the write to it is learnt round by round,
// until every offset has been met with every decimation and ADC_START.
// Each aborted frame must deliver chirp 0 equal to the model and nothing
// of chirp 1, and a run of one whole frame at the end must equal the
// model. The bound checkers run throughout.
void abort_at_window(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 1.1e6, -9.0));
  const auto& starts = frame_starts(dut);
  model::FrameModel frame_model(harness::kFullBuild ? model::Build::kFull : model::Build::kHead);

  model::Config config = window_config(random);
  set_round(config, 0, 0, random);
  program(dut, config);
  dut.host.write(reg::kIrqStatus, 0x1f);

  std::set<std::pair<unsigned, int64_t>> met;  // setting, offset
  std::map<int64_t, int> offsets;
  StopLag lag;
  int64_t stop_low = INT64_MAX;
  int64_t stop_high = INT64_MIN;
  int64_t margin = INT64_MAX;  // core cycles from chirp 0's last packet or write to the ABORT write
  uint32_t number = 0;
  int rounds = 0;
  unsigned setting = 0;
  auto next_target = [&](unsigned code) {
    for (int64_t offset = kFirstOffset; offset <= kLastOffset; ++offset)
      if (!met.count({code, offset})) return offset;
    return kLastOffset + 1;
  };

  while (met.size() < size_t(kSettings * kOffsets) && rounds < kRoundLimit) {
    while (next_target(setting) > kLastOffset) setting = (setting + 1) % kSettings;
    const int64_t target = next_target(setting);
    const unsigned decim = setting % 3;
    set_round(config, decim, setting / 3, random);
    write_round(dut, config);
    apply(dut, false);
    const uint8_t generation = uint8_t(wait_commit(dut) & 0xff);
    clear_front_end_log(dut);
    const size_t first_packet = packets_seen(dut);
    const size_t before = starts.size();
    dut.host.write(reg::kCtrl, reg::kRun);
    wait_frame_starts(dut, before + 1, 100);
    const int64_t start = starts[before];
    const auto frames = master_frames(config, start, number, 1, generation, time_bus(dut));
    const int64_t opening = frames[0].chirps[1].window;

    // ABORT aimed at the stop cycle
    const int64_t aim = sim.adc_edge(opening + target) - Sim::kAdcPeriod / 2 - lag.middle();
    const int64_t from = sim.core_cycle_at(aim + Sim::kCorePeriod / 2);
    if (from <= sim.core_cycle() + 2) throw Failure("the ABORT write cannot be placed ahead of its cycle");
    harness::AxilHandle abort = post_ctrl(dut, reg::kAbort, from);
    ctx.note(format("round %d: D %u, ADC_START %u, chirp 1's window opens in ADC cycle %lld, ABORT presented in core "
                    "cycle %lld for offset %+lld",
                    rounds, 1u << decim, config.profile_of_slot(0).adc_start, (long long)opening, (long long)from,
                    (long long)target));
    dut.host.wait(abort);
    dut.host.poll(reg::kStatus, reg::kAbortBusy, 0, 400000, "ABORT_BUSY to fall");
    sim.run_adc_cycles(8);
    const int64_t stop = stop_cycle(dut, start);
    if (stop < 0) throw Failure(format("round %d: the outputs never went inactive after ABORT", rounds));
    const int64_t offset = stop - opening;
    lag.add(sim.adc_edge(stop) - sim.core_edge(from));
    const int64_t arrival = std::max(abort->address_cycle, abort->data_cycle);
    const int64_t after_write = stop - sim.adc_cycle_at(sim.core_edge(arrival));
    stop_low = std::min(stop_low, stop - response_adc(sim, abort));
    stop_high = std::max(stop_high, stop - response_adc(sim, abort));
    ctx.note(format("round %d: stop in ADC cycle %lld, offset %+lld", rounds, (long long)stop, (long long)offset));
    ++offsets[offset];
    if (offset >= kFirstOffset && offset <= kLastOffset) met.insert({setting, offset});
    ctx.check(after_write <= 4, format("round %d: engine stopped %lld ADC cycles after the ABORT write was taken",
                                       rounds, (long long)after_write));

    // Outputs up to the stop and after it
    const int64_t deviations = schedule_deviations(ctx, dut, frames, start - 1, stop);
    ctx.check(deviations == 0 && !dut.mmic.active_between(stop, sim.adc_cycle()) && starts.size() == before + 1,
              format("round %d (D %u, offset %lld): %lld deviations before the stop in ADC cycle %lld, or outputs "
                     "active after it",
                     rounds, 1u << decim, (long long)offset, (long long)deviations, (long long)stop));

    // Chirp 0 delivered, nothing of chirp 1
    Expected expected;
    frame_model.start_frame();
    expected.chirps.push_back(frame_model.chirp(config, frames[0].chirps[0], dut.adc.source().pins()));
    compare_front_end(ctx, dut, expected, first_packet);
#if defined(CTG_BUILD_FULL)
    int64_t delivered = -1;
    for (const harness::WriteBurst& burst : dut.memory.bursts())
      delivered = std::max(delivered, burst.response_cycle);
#else
    const int64_t delivered =
        packets_seen(dut) > first_packet ? dut.stream.packets().back().last_cycle : int64_t(-1);
#endif
    margin = std::min(margin, arrival - delivered);
    const FrameReport report = read_frame_report(dut);
    ctx.check(report.number == number && report.has(reg::kFrameAborted),
              format("round %d: FRAME_NUMBER %u FRAME_STATUS 0x%04x, frame %u aborted expected", rounds, report.number,
                     report.status, number));
    ++number;
    ++rounds;
    setting = (setting + 1) % kSettings;
  }

  std::string seen;
  for (const auto& [offset, count] : offsets) seen += format(" %+lld:%d", (long long)offset, count);
  ctx.note(format("%d rounds, stop offsets from the window opening (offset:rounds):%s", rounds, seen.c_str()));
  ctx.note(format("stop %lld to %lld ADC cycles after the ABORT write response, lag %lld to %lld ticks from the "
                  "write's first cycle",
                  (long long)stop_low, (long long)stop_high, (long long)lag.low, (long long)lag.high));
  ctx.note(format("chirp 0 delivered at least %lld core cycles before the ABORT write", (long long)margin));
  ctx.check(margin > 0, "chirp 0 of an aborted frame was still on its way at the ABORT write");
  for (unsigned code = 0; code < kSettings; ++code)
    for (int64_t offset = kFirstOffset; offset <= kLastOffset; ++offset)
      ctx.check(met.count({code, offset}) != 0,
                format("offset %lld at D %u with ADC_START %u never met in %d rounds", (long long)offset,
                       1u << (code % 3), config.profile[code / 3].adc_start, rounds));

  // One whole frame
  clear_front_end_log(dut);
  const size_t first_packet = packets_seen(dut);
  const size_t before = starts.size();
  const uint8_t generation = uint8_t(dut.host.read(reg::kGeneration) & 0xff);
  dut.host.write(reg::kCtrl, reg::kRun);
  wait_frame_starts(dut, before + 1, 100);
  const auto frames = master_frames(config, starts[before], number, 1, generation, time_bus(dut));
  wait_adc_cycle(sim, frames.back().last_end + 8);
  check_schedule(ctx, dut, frames, frames.front().start - 1, frames.back().last_end + 8, "MMIC event schedule");
  const FrameReport report = wait_frame_report(dut, number, 400000);
  ctx.check(report.generation() == generation && !report.has(reg::kFrameAborted | reg::kFrameDropped),
            format("FRAME_STATUS 0x%04x for the whole frame %u", report.status, number));
  compare_front_end(ctx, dut, model_frames(frame_model, config, frames, dut), first_packet);

  const uint32_t errors = dut.host.read(reg::kErrStatus);
  const uint32_t aborted = read_err_count(dut, reg::err::kFrameAborted);
  ctx.check(errors == (1u << reg::err::kFrameAborted) && aborted == uint32_t(rounds),
            format("ERR_STATUS 0x%03x, ERR_COUNT[FRAME_ABORTED] %u after %d aborts", errors, aborted, rounds));
}

// RUNNING THROUGH A RUN

// STATUS read back to back over a run of short chirps, about one read in
// every ADC cycle. FRAME_PERIOD is the length of a frame with the middle
// dither value, so some frames wait for their start and others are
// delayed by their predecessor, and a generation with FRAME_LIMIT 3 is
// adopted at the third boundary. Every read taken from the first ramp
// start to the last cycle of the last chirp must show RUNNING.
void running_steady(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  dut.adc.set_time_start(random() >> 8);
  dut.adc.set_source(std::make_shared<harness::ToneSource>(random(), 2.3e6, -10.0));
  const auto& starts = frame_starts(dut);

  model::Config config = reduced_config(random);
  config.num_slots = 2;
  for (model::Profile& profile : config.profile) profile.idle = uint16_t(16 + random() % 8);
  std::vector<unsigned> dithers;
  for (uint32_t f = 0; f < 5; ++f) dithers.push_back(model::TimingEngine::dither(config.dither_seed, f));
  std::sort(dithers.begin(), dithers.end());
  config.frame_period = uint32_t(frame_length(config, dithers[2]));
  config.frame_limit = 0;
  model::Config limited = config;
  limited.frame_limit = 3;
  program(dut, config);
  apply(dut, false);
  wait_commit(dut);

  struct Read {
    int64_t first = 0;  // ADC cycles of the address and response handshakes
    int64_t last = 0;
    bool running = false;
  };
  std::vector<Read> reads;
  auto read_status = [&] {
    harness::AxilHandle access = dut.host.post_read(reg::kStatus, -1, true);
    dut.host.wait(access);
    reads.push_back(Read{sim.adc_cycle_at(sim.core_edge(access->address_cycle)),
                         response_adc(sim, access), (access->data & reg::kRunning) != 0});
  };
  dut.host.write(reg::kCtrl, reg::kRun);
  bool applied = false;
  while (!(starts.size() >= 6 && !reads.empty() && !reads.back().running) && sim.adc_cycle() < 12 * int64_t(config.frame_period)) {
    read_status();
    if (!applied && starts.size() == 3) {
      dut.host.write(reg::kFrameLimit, limited.frame_limit);
      apply(dut);
      applied = true;
    }
  }
  ctx.check(starts.size() == 6, format("%zu frame starts, 6 expected", starts.size()));
  if (starts.size() < 6) return;

  // Schedule of the run
  const auto first = master_frames(config, starts[0], 0, 3, 1, time_bus(dut));
  const auto second = master_frames(limited, starts[3], 3, 3, 2, time_bus(dut));
  const int64_t begin = first.front().first_ramp;
  const int64_t end = second.back().last_end;
  std::vector<model::FrameSchedule> frames = first;
  frames.insert(frames.end(), second.begin(), second.end());
  const int64_t deviations = schedule_deviations(ctx, dut, frames, starts[0] - 1, end + 8);
  unsigned overruns = first.back().next_overrun;
  for (const model::FrameSchedule& frame : frames) overruns += frame.overrun;
  ctx.check(deviations == 0, format("%lld deviations from the schedule", (long long)deviations));

  size_t inside = 0;
  size_t low = 0;
  for (const Read& read : reads) {
    if (read.first < begin || read.last >= end) continue;
    ++inside;
    if (!read.running && low++ < 8)
      ctx.check(false, format("STATUS.RUNNING read 0 between ADC cycles %lld and %lld, inside the run (%lld to %lld)",
                              (long long)read.first, (long long)read.last, (long long)begin, (long long)end - 1));
  }
  ctx.note(format("%zu STATUS reads in %lld ADC cycles from the first ramp start to the last chirp's end, %zu read "
                  "RUNNING 0; %u frames delayed by their predecessor",
                  inside, (long long)(end - begin), low, overruns));
  ctx.check(low == 0, format("%zu reads of RUNNING 0 inside the run", low));
  ctx.check(inside * 2 > size_t(end - begin), "fewer than one STATUS read in two ADC cycles");
  ctx.check(overruns > 0 && overruns < 5, format("%u delayed frames of 5, some delayed and some not expected",
                                                 overruns));
}

}  // namespace

// CTRL = 0 and CTRL = RUN back to back after a limited run has stopped,
// and in mid-frame of an open and of a limited run
CTG_TEST(run_clear_set_back_to_back) { run_clear_set(ctx); }

// ABORT stopping the engine around the opening of a sample window
CTG_TEST(abort_at_window_opening) { abort_at_window(ctx); }

// STATUS.RUNNING read back to back through a run
CTG_TEST(status_running_steady_in_run) { running_steady(ctx); }

}  // namespace ctg::tests
