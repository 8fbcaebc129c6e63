#include <algorithm>
#include <map>

#include "axil_script.h"
#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;
using harness::AxilScript;

constexpr uint32_t kSyncTimeoutBit = 1u << reg::err::kSyncTimeout;

// Rises and falls of irq by core cycle
struct IrqEdges {
  std::vector<int64_t> rises;
  std::vector<int64_t> falls;
};

void track_irq(Sim& sim, Device& dut, IrqEdges& edges) {
  auto level = std::make_shared<bool>(false);
  sim.on_core_rise([&sim, &dut, &edges, level] {
    const bool irq = dut.top().irq;
    if (irq && !*level) edges.rises.push_back(sim.core_cycle());
    if (!irq && *level) edges.falls.push_back(sim.core_cycle());
    *level = irq;
  });
}

// A waiting slave that raises SYNC_TIMEOUT every timeout ADC cycles, with
// only IRQ_ENABLE.ERROR set
void start_timeouts(Device& dut, std::mt19937_64& random, uint32_t timeout) {
  model::Config config = small_config(random);
  config.slave = true;
  config.sync_timeout = timeout;
  program(dut, config);
  dut.host.write(reg::kIrqStatus, 0x1f);
  dut.host.write(reg::kIrqEnable, reg::kIrqError);
  apply(dut);
}

// One write through a script with AW and W from the same cycle; returns
// the cycle in which the later of the two was taken
int64_t scripted_write(Sim& sim, Device& dut, uint32_t address, uint32_t data, int64_t from) {
  AxilScript script(sim, &dut.top(), dut.host);
  AxilScript::TransferHandle aw = script.write_address(address, from);
  AxilScript::TransferHandle w = script.write_data(data, from);
  sim.run_until([&] { return script.idle() && !script.write_responses().empty(); }, 2000, "the scripted write");
  if (script.write_responses().front().code != reg::kOkay)
    throw Failure(format("write to 0x%03x answered %u", address, script.write_responses().front().code));
  return std::max(aw->handshake, w->handshake);
}

void wait_rises(Sim& sim, const IrqEdges& edges, size_t count, int64_t max_core_cycles, const std::string& what) {
  sim.run_until([&] { return edges.rises.size() >= count; }, max_core_cycles, what);
}

// IRQ_STATUS.ERROR cleared and irq low, again when the clear met an event
void clear_error_irq(Sim& sim, Device& dut) {
  for (int attempt = 0; attempt < 4; ++attempt) {
    dut.host.write(reg::kIrqStatus, reg::kIrqError);
    sim.run_core_cycles(12);
    if (!dut.top().irq) return;
  }
  throw Failure("irq stays high after four clears of IRQ_STATUS.ERROR");
}

// ERROR CLEARS AGAINST EVENTS

// A W1C write of ERR_STATUS.SYNC_TIMEOUT or a write of its ERR_COUNT swept
// across a SYNC_TIMEOUT event. The event is placed by the rise of irq, with
// IRQ_STATUS.ERROR cleared before it. The cycle in which a write acts is
// placed by a W1C of IRQ_STATUS.ERROR with no event near, whose fall of irq
// comes `lag` cycles after the write is taken. The event then meets the
// write when irq rises `lag` cycles after it is taken, and this reading
// holds while the event sets IRQ_STATUS.ERROR with ERR_STATUS and ERR_COUNT,
// and a write to any of the three acts in the same cycle from its
// handshake. A write at or before the event leaves the bit set and the
// count at 1, a later one leaves them clear.
void err_clears_meet_events(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  IrqEdges edges;
  track_irq(sim, dut, edges);
  const uint32_t timeout = 64;
  start_timeouts(dut, random, timeout);

  // Lag of a W1C write to the fall of irq
  wait_rises(sim, edges, 1, 20000, "the first SYNC_TIMEOUT event");
  int64_t lag = -1;
  {
    const size_t falls = edges.falls.size();
    const int64_t taken = scripted_write(sim, dut, reg::kIrqStatus, reg::kIrqError, edges.rises.back() + 100);
    sim.run_until([&] { return edges.falls.size() > falls; }, 100, "irq to fall after the clear");
    lag = edges.falls.back() - taken;
  }
  ctx.note(format("irq falls %lld cycles after a W1C of IRQ_STATUS.ERROR is taken", (long long)lag));

  // Sweep
  const uint32_t count_address = reg::err_count(reg::err::kSyncTimeout);
  std::map<int64_t, std::pair<int, int>> table[2];  // distance from meeting: trials, set outcomes
  int mismatches = 0;
  for (int kind = 0; kind < 2; ++kind) {
    for (int pass = 0; pass < 2; ++pass) {
      for (int offset = -6; offset <= 6; ++offset) {
        clear_error_irq(sim, dut);
        const size_t before = edges.rises.size();
        wait_rises(sim, edges, before + 1, 2000, "a SYNC_TIMEOUT event");
        const int64_t previous = edges.rises.back();
        dut.host.write(reg::kIrqStatus, reg::kIrqError);
        if (kind == 1) dut.host.write(count_address, 5);  // count from the next event on
        const int64_t predicted = previous + (int64_t(timeout) * Sim::kAdcPeriod + Sim::kCorePeriod / 2) /
                                                 Sim::kCorePeriod;
        const int64_t from = predicted - lag - offset;
        if (from <= sim.core_cycle() + 2) throw Failure("the swept write cannot be placed before the event");
        const int64_t taken = kind == 0 ? scripted_write(sim, dut, reg::kErrStatus, kSyncTimeoutBit, from)
                                        : scripted_write(sim, dut, count_address, uint32_t(random()) | 1, from);
        wait_rises(sim, edges, before + 2, 2000, "the swept SYNC_TIMEOUT event");
        const int64_t event = edges.rises.back();
        const uint32_t value = kind == 0 ? dut.host.read(reg::kErrStatus) & kSyncTimeoutBit : dut.host.read(count_address);
        if (edges.rises.size() != before + 2 || sim.core_cycle() >= event + 300)
          throw Failure("the read after the swept event was late");
        const int64_t distance = event - taken - lag;  // 0 when the write meets the event
        const bool expect_set = distance >= 0;
        const bool set = kind == 0 ? value != 0 : value == 1;
        const bool clear = value == 0;
        auto& row = table[kind][distance];
        ++row.first;
        row.second += set;
        if (!(expect_set ? set : clear)) {
          ++mismatches;
          ctx.check(false, format("%s written %lld cycles %s the SYNC_TIMEOUT event reached the registers: reads 0x%x, "
                                  "%s expected",
                                  kind == 0 ? "W1C of ERR_STATUS.SYNC_TIMEOUT" : "ERR_COUNT[SYNC_TIMEOUT]",
                                  (long long)std::abs(distance),
                                  distance > 0 ? "before" : distance < 0 ? "after" : "in the cycle",
                                  value, kind == 0 ? (expect_set ? "bit set" : "bit clear") : (expect_set ? "1" : "0")));
        }
      }
    }
  }
  for (int kind = 0; kind < 2; ++kind) {
    for (const auto& [distance, row] : table[kind])
      ctx.note(format("%s, event %+lld cycles after the write acts: %d trials, %d left set",
                      kind == 0 ? "ERR_STATUS" : "ERR_COUNT ", (long long)distance, row.first, row.second));
    ctx.check(table[kind].count(0) != 0,
              format("no %s write met the event in its cycle", kind == 0 ? "ERR_STATUS" : "ERR_COUNT"));
  }
  ctx.note(format("%d outcomes against the rule", mismatches));
}

// COUNT AT SATURATION

// SYNC_TIMEOUT every two ADC cycles takes ERR_COUNT[SYNC_TIMEOUT] past
// 65,535 in about 1.0 million core cycles. The count follows the events
// until it reaches 0xFFFF and stays there, and a write clears it there
// and it counts again from 0.
void err_count_saturates(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  const uint32_t timeout = 2;
  const uint32_t count_address = reg::err_count(reg::err::kSyncTimeout);
  start_timeouts(dut, random, timeout);
  const int64_t run_start = sim.adc_cycle();

  // Count against the ADC cycles since RUN, within the wait's start (at
  // most eight cycles) and the read's own latency
  uint32_t last = 0;
  bool saturated = false;
  int reads = 0;
  while (!saturated) {
    sim.run_adc_cycles(12288);
    const int64_t from = sim.adc_cycle();
    const uint32_t value = dut.host.read(count_address);
    const int64_t upto = sim.adc_cycle();
    ++reads;
    const int64_t low = std::min<int64_t>((from - run_start - 16) / timeout, 0xffff);
    const int64_t high = std::min<int64_t>((upto - run_start) / timeout + 1, 0xffff);
    ctx.check(int64_t(value) >= low && int64_t(value) <= high && value >= last,
              format("ERR_COUNT[SYNC_TIMEOUT] reads 0x%08x %lld ADC cycles after RUN, %lld to %lld expected", value,
                     (long long)(from - run_start), (long long)low, (long long)high));
    saturated = value == 0xffff || reads > 20;
    last = value;
  }
  ctx.check(last == 0xffff, format("ERR_COUNT[SYNC_TIMEOUT] at 0x%08x after %d reads", last, reads));
  ctx.note(format("ERR_COUNT[SYNC_TIMEOUT] reached 0xFFFF %lld ADC cycles after RUN",
                  (long long)(sim.adc_cycle() - run_start)));

  // Held at the limit
  for (int k = 0; k < 4; ++k) {
    sim.run_adc_cycles(1000);
    const uint32_t value = dut.host.read(count_address);
    ctx.check(value == 0xffff, format("ERR_COUNT[SYNC_TIMEOUT] reads 0x%08x at the limit", value));
  }
  const uint32_t status = dut.host.read(reg::kErrStatus);
  ctx.check(status == kSyncTimeoutBit, format("ERR_STATUS 0x%03x at the limit", status));

  // Cleared at the limit, then counting again
  const int64_t cleared = sim.adc_cycle();
  dut.host.write(count_address, uint32_t(random()) | 1);
  const int64_t after_write = sim.adc_cycle();
  sim.run_adc_cycles(400);
  const uint32_t value = dut.host.read(count_address);
  const int64_t read_done = sim.adc_cycle();
  const int64_t low = (read_done - after_write - 24) / timeout;
  const int64_t high = (read_done - cleared) / timeout + 1;
  ctx.note(format("ERR_COUNT[SYNC_TIMEOUT] reads %u %lld ADC cycles after the clearing write", value,
                  (long long)(read_done - after_write)));
  ctx.check(int64_t(value) >= low && int64_t(value) <= high,
            format("ERR_COUNT[SYNC_TIMEOUT] reads %u after the clear at the limit, %lld to %lld expected", value,
                   (long long)low, (long long)high));
}

// ABORT BEFORE THE FIRST RAMP

// ABORT written after a frame's start cycle F (seen on sync_out) and early
// enough that the engine has stopped before the frame's first ramp start.
// The frame is not reported: no ramp start, no FRAME_START, START_NUMBER
// unchanged, no FRAME_ABORTED and FRAME_STATUS still that of the frame
// before. Its number and dither go to the first frame of the next run.
void abort_before_first_ramp(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  model::Config config = small_config(random);
  const uint16_t idle = 600;
  for (model::Profile& profile : config.profile) profile.idle = idle;
  config.dither_en = true;
  config.frame_period = uint32_t(frame_length(config, 255) + 4000);
  const int64_t stop_limit = 4;  // ADC cycles from ABORT to the stopped engine
  program(dut, config);
  dut.host.write(reg::kIrqStatus, 0x1f);
  apply(dut);

  const auto& starts = frame_starts(dut);
  const auto& ramps = dut.mmic.ramp_cycles();
  wait_frame_starts(dut, 1, 1000);
  wait_first_ramp(dut, starts.back());
  uint32_t next_number = 1;
  const int64_t offsets[] = {1, 2, 5, 97, 300, idle - stop_limit - 2};
  for (int64_t offset : offsets) {
    // Abort the next frame of the run, posted ahead of its start
    const size_t seen = starts.size();
    const int64_t start = starts.back() + int64_t(config.frame_period);
    wait_adc_cycle(sim, start - 300);
    const FrameReport report_before = read_frame_report(dut);
    const uint32_t aborted_before = read_err_count(dut, reg::err::kFrameAborted);
    dut.host.write(reg::kIrqStatus, reg::kIrqFrameStart);
    const int64_t at = sim.core_cycle_at(sim.adc_edge(start + offset));
    if (at <= sim.core_cycle() + 1) throw Failure(format("offset %lld passed before ABORT could be posted", (long long)offset));
    harness::AxilHandle abort = dut.host.post_write(reg::kCtrl, reg::kAbort, 0xf, at, true);
    dut.host.wait(abort);
    ctx.check(starts.size() == seen + 1 && starts.back() == start,
              format("offset %lld: frame start expected in ADC cycle %lld, last seen in %lld", (long long)offset,
                     (long long)start, (long long)starts.back()));
    const int64_t abort_adc = sim.adc_cycle_at(sim.core_edge(std::max(abort->address_cycle, abort->data_cycle)));
    dut.host.poll(reg::kStatus, reg::kAbortBusy, 0, 200000, "ABORT_BUSY to fall");
    sim.run_adc_cycles(int64_t(idle) + 300);
    const bool ramp_seen = !ramps.empty() && ramps.back() >= start;
    const uint32_t irq_status = dut.host.read(reg::kIrqStatus);
    const uint32_t start_number = dut.host.read(reg::kStartNumber);
    const FrameReport report_after = read_frame_report(dut);
    const uint32_t aborted_after = read_err_count(dut, reg::err::kFrameAborted);
    ctx.note(format("frame start in ADC cycle %lld, ABORT taken %lld ADC cycles after it", (long long)start,
                    (long long)(abort_adc - start)));
    ctx.check(abort_adc + stop_limit < start + idle,
              format("offset %lld: ABORT taken %lld cycles after F, not %lld before the first ramp", (long long)offset,
                     (long long)(abort_adc - start), (long long)stop_limit));
    ctx.check(!ramp_seen, format("offset %lld: ramp start in ADC cycle %lld after ABORT", (long long)offset,
                                 (long long)(ramps.empty() ? -1 : ramps.back())));
    ctx.check(!(irq_status & reg::kIrqFrameStart), format("offset %lld: IRQ_STATUS 0x%02x, FRAME_START raised",
                                                          (long long)offset, irq_status));
    ctx.check(start_number == next_number - 1,
              format("offset %lld: START_NUMBER %u, %u expected", (long long)offset, start_number, next_number - 1));
    ctx.check(aborted_after == aborted_before,
              format("offset %lld: ERR_COUNT[FRAME_ABORTED] %u, %u before", (long long)offset, aborted_after,
                     aborted_before));
    ctx.check(report_after.status == report_before.status && report_after.number == report_before.number,
              format("offset %lld: FRAME_STATUS 0x%04x number %u, 0x%04x number %u before", (long long)offset,
                     report_after.status, report_after.number, report_before.status, report_before.number));

    // Next run takes the number and the dither
    dut.host.write(reg::kCtrl, reg::kRun);
    wait_frame_starts(dut, seen + 2, 1000);
    const int64_t restart = starts.back();
    wait_first_ramp(dut, restart);
    const int64_t ramp = ramps.back();
    const unsigned dither = model::TimingEngine::dither(config.dither_seed, next_number);
    const uint32_t restarted = dut.host.read(reg::kStartNumber);
    ctx.check(restarted == next_number && ramp - restart == int64_t(idle) + dither,
              format("offset %lld: next run's frame START_NUMBER %u, first ramp %lld cycles after F; frame %u with "
                     "%u expected",
                     (long long)offset, restarted, (long long)(ramp - restart), next_number, idle + dither));
    ++next_number;
  }
  wait_frame_starts(dut, starts.size() + 1, config.frame_period + 100);
  const uint32_t errors = dut.host.read(reg::kErrStatus);
  ctx.check(errors == 0, format("ERR_STATUS 0x%03x after the run", errors));
}


#if !defined(CTG_BUILD_FULL)

// SKIPPED CHIRPS AGAINST A CLEAR

// The stream port is held from each frame's start to its last chirp's end,
// so the descriptor FIFO fills and the frame skips its later chirps. Only
// the first skipped chirp raises an error (FIFO_OVERFLOW) that can be seen
// on irq, so IRQ_STATUS.ERROR is cleared in each idle gap and the first
// frame finds which chirp that is and how far its rise lies from the core
// edge of its ramp start. Each later frame presents a write to
// SKIPPED_CHIRPS 6 cycles before to 6 cycles after the place that meets
// that count, with the write's own lag placed as in the ERR_COUNT case and
// the same reading of the event: SKIPPED_CHIRPS counts the chirp in the
// cycle FIFO_OVERFLOW sets IRQ_STATUS.ERROR. A write at or before the count
// leaves 1, a later one 0.
void skipped_clears_meet_chirps(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  IrqEdges edges;
  track_irq(sim, dut, edges);
  model::Config config = small_config(random);
  config.log2_chirps = 6;
  for (model::Profile& profile : config.profile) profile.idle = 120;
  config.dither_en = false;
  config.frame_period = uint32_t(frame_length(config, 0) + 8000);
  const unsigned frames = 16;
  config.frame_limit = frames;
  program(dut, config);
  dut.host.write(reg::kIrqStatus, 0x1f);
  dut.host.write(reg::kIrqEnable, reg::kIrqFrameStart);
  apply(dut);
  wait_frame_starts(dut, 1, 1000);
  const auto schedule = master_frames(config, frame_starts(dut)[0], 0, frames, 1, time_bus(dut));
  wait_first_ramp(dut, schedule[0].start);

  // Lag of a W1C write to the fall of irq
  int64_t lag = -1;
  {
    const size_t falls = edges.falls.size();
    const int64_t taken = scripted_write(sim, dut, reg::kIrqStatus, reg::kIrqFrameStart, sim.core_cycle() + 4);
    sim.run_until([&] { return edges.falls.size() > falls; }, 100, "irq to fall after the clear");
    lag = edges.falls.back() - taken;
  }
  dut.host.write(reg::kIrqEnable, reg::kIrqError);
  ctx.note(format("irq falls %lld cycles after a W1C of IRQ_STATUS.FRAME_START is taken", (long long)lag));

  auto hold_stream = [&](const model::FrameSchedule& frame) {
    wait_adc_cycle(sim, frame.start - 20);
    const int64_t until = sim.core_cycle_at(sim.adc_edge(frame.last_end));
    dut.stream.stall(until - sim.core_cycle());
  };
  auto ramp_core = [&](const model::ChirpEvent& chirp) { return sim.core_cycle_at(sim.adc_edge(chirp.ramp)); };

  // First skipped chirp of frame 1
  int first = -1;
  int64_t reach = 0;
  hold_stream(schedule[1]);
  for (size_t c = 1; c < schedule[1].chirps.size() && first < 0; ++c) {
    const model::ChirpEvent& chirp = schedule[1].chirps[c];
    wait_adc_cycle(sim, chirp.start + 40);
    clear_error_irq(sim, dut);
    const size_t rises = edges.rises.size();
    const uint32_t before = dut.host.read(reg::kSkippedChirps);
    wait_adc_cycle(sim, chirp.ramp + 60);
    const uint32_t after = dut.host.read(reg::kSkippedChirps);
    if (after != before) {
      ctx.check(after == before + 1 && edges.rises.size() > rises,
                format("chirp %zu: SKIPPED_CHIRPS %u to %u, %zu rises of irq", c, before, after,
                       edges.rises.size() - rises));
      if (edges.rises.size() > rises) {
        first = int(c);
        reach = edges.rises[rises] - ramp_core(chirp);
      }
    }
  }
  if (first < 0)
    throw Failure(format("frame 1 skipped no chirp under the held stream port (SKIPPED_CHIRPS %u)",
                         dut.host.read(reg::kSkippedChirps)));
  ctx.note(format("chirp %d is the first skipped, irq rises %lld core cycles after its ramp start", first,
                  (long long)reach));

  // Sweep over the later frames
  std::map<int64_t, std::pair<int, int>> table;  // distance from meeting: trials, 1 read
  int trials = 0;
  for (unsigned f = 2; f < frames; ++f) {
    const int offset = int(f) - 2 - 6;
    const model::FrameSchedule& frame = schedule[f];
    const model::ChirpEvent& chirp = frame.chirps[size_t(first)];
    hold_stream(frame);
    wait_adc_cycle(sim, chirp.start + 40);
    clear_error_irq(sim, dut);
    const size_t rises = edges.rises.size();
    const int64_t predicted = ramp_core(chirp) + reach;
    const int64_t taken = scripted_write(sim, dut, reg::kSkippedChirps, uint32_t(random()) | 1, predicted - lag - offset);
    sim.run_until([&] { return edges.rises.size() > rises || sim.adc_cycle() > chirp.ramp + 60; }, 4000,
                  "the skipped chirp");
    if (edges.rises.size() == rises) {
      ctx.check(false, format("frame %u: no error raised at chirp %d", f, first));
      continue;
    }
    const int64_t event = edges.rises[rises];
    const uint32_t value = dut.host.read(reg::kSkippedChirps);
    const int64_t distance = event - taken - lag;
    if (std::abs(event - predicted) > 2) {
      ctx.note(format("frame %u: irq rose %lld cycles from the prediction, trial not counted", f,
                      (long long)(event - predicted)));
      continue;
    }
    ++trials;
    auto& row = table[distance];
    ++row.first;
    row.second += value == 1;
    const uint32_t expected = distance >= 0 ? 1 : 0;
    ctx.check(value == expected,
              format("frame %u: SKIPPED_CHIRPS written %lld cycles %s its first skipped chirp was counted reads %u, "
                     "%u expected",
                     f, (long long)std::abs(distance), distance > 0 ? "before" : distance < 0 ? "after" : "in the cycle",
                     value, expected));
  }
  for (const auto& [distance, row] : table)
    ctx.note(format("SKIPPED_CHIRPS, count %+lld cycles after the write acts: %d trials, %d read 1", (long long)distance,
                    row.first, row.second));
  ctx.check(table.count(0) != 0, "no write met the count in its cycle");
  ctx.check(trials >= 10, format("%d of %u frames placed the count as predicted", trials, frames - 2));
}

#endif

}  // namespace

// ERR_STATUS and ERR_COUNT writes swept across a SYNC_TIMEOUT event
CTG_TEST(registers_err_clears_meet_events) { err_clears_meet_events(ctx); }

// ERR_COUNT driven to its limit, held and cleared there
CTG_TEST(registers_err_count_saturates) { err_count_saturates(ctx); }

// ABORT between a frame's start cycle and its first ramp start
CTG_TEST(registers_abort_before_first_ramp) { abort_before_first_ramp(ctx); }

#if !defined(CTG_BUILD_FULL)
// SKIPPED_CHIRPS writes swept across a chirp skipped at the descriptor FIFO
CTG_TEST(stream_skipped_clears_meet_chirps) { skipped_clears_meet_chirps(ctx); }
#endif

}  // namespace ctg::tests
