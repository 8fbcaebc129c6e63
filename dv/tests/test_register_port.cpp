#include <algorithm>

#include "axil_script.h"
#include "common.h"

namespace ctg::tests {

namespace {

namespace reg = harness::reg;
using harness::AxilScript;

// Full-width read-write registers of both builds, and an address in
// neither map
constexpr uint32_t kTargets[] = {reg::kFramePeriod, reg::kFrameLimit, reg::kSyncTimeout};
constexpr uint32_t kUnmapped = 0xFF0;

uint32_t draw_word(std::mt19937_64& random) { return uint32_t(random()); }

// One write through the script, its transfers and its response
struct Write {
  uint32_t address = 0;
  uint32_t data = 0;
  unsigned expected = reg::kOkay;
  AxilScript::TransferHandle aw;
  AxilScript::TransferHandle w;
};

struct Read {
  uint32_t address = 0;
  AxilScript::TransferHandle ar;
};

// Runs until every transfer is taken and the responses are in, or fails
void finish(Sim& sim, AxilScript& script, size_t writes, size_t reads, int64_t max_core_cycles) {
  sim.run_until(
      [&] {
        return script.idle() && script.write_responses().size() >= writes && script.read_responses().size() >= reads;
      },
      max_core_cycles, "the scripted register accesses");
  sim.run_core_cycles(8);
}

// Response k in order against write k: its code, and both handshakes of the
// write before the response
void check_writes(TestContext& ctx, AxilScript& script, const std::vector<Write>& writes, const std::string& what) {
  const auto& responses = script.write_responses();
  ctx.check(responses.size() == writes.size(),
            format("%s: %zu write responses for %zu writes", what.c_str(), responses.size(), writes.size()));
  for (size_t k = 0; k < std::min(responses.size(), writes.size()); ++k) {
    const Write& write = writes[k];
    const int64_t last = std::max(write.aw->handshake, write.w->handshake);
    ctx.check(responses[k].code == write.expected,
              format("%s: write %zu to 0x%03x answered %u, %u expected", what.c_str(), k, write.address,
                     responses[k].code, write.expected));
    ctx.check(write.aw->handshake >= 0 && write.w->handshake >= 0 && responses[k].valid_cycle > last,
              format("%s: write %zu response valid in cycle %lld, AW taken in %lld and W in %lld", what.c_str(), k,
                     (long long)responses[k].valid_cycle, (long long)write.aw->handshake,
                     (long long)write.w->handshake));
  }
}

Write post_write(AxilScript& script, uint32_t address, uint32_t data, int64_t address_from, int64_t data_from,
                 unsigned expected = reg::kOkay) {
  Write write;
  write.address = address;
  write.data = data;
  write.expected = expected;
  write.aw = script.write_address(address, address_from);
  write.w = script.write_data(data, data_from);
  return write;
}

// AW AND W APART

// Writes with AW and W apart by gap cycles in either order, to the three
// registers and to an unmapped address, one at a time. Each is performed
// once with its own data and answered after both handshakes.
void split_writes(TestContext& ctx, bool address_first) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  const int64_t gaps[] = {1, 2, 7, 64, 500, 3000};
  for (int64_t gap : gaps) {
    std::vector<Write> writes;
    std::vector<uint32_t> values;
    {
      AxilScript script(sim, &dut.top(), dut.host);
      int64_t start = sim.core_cycle() + 2;
      for (uint32_t address : kTargets) {
        const uint32_t value = draw_word(random);
        values.push_back(value);
        const int64_t aw_from = address_first ? start : start + gap;
        const int64_t w_from = address_first ? start + gap : start;
        writes.push_back(post_write(script, address, value, aw_from, w_from));
        finish(sim, script, writes.size(), 0, gap + 2000);
        start = sim.core_cycle() + 1;
      }
      const int64_t aw_from = address_first ? start : start + gap;
      const int64_t w_from = address_first ? start + gap : start;
      writes.push_back(post_write(script, kUnmapped, draw_word(random), aw_from, w_from, reg::kDecerr));
      finish(sim, script, writes.size(), 0, gap + 2000);
      check_writes(ctx, script, writes, format("%s by %lld cycles", address_first ? "AW before W" : "W before AW",
                                               (long long)gap));
      const Write& first = writes.front();
      const int64_t origin = std::min(first.aw->from, first.w->from);
      ctx.note(format("gap %4lld: first write AW taken in cycle %lld, W in %lld, response in %lld", (long long)gap,
                      (long long)(first.aw->handshake - origin), (long long)(first.w->handshake - origin),
                      (long long)(script.write_responses().front().cycle - origin)));
    }
    for (size_t k = 0; k < std::size(kTargets); ++k) {
      const uint32_t seen = dut.host.read(kTargets[k]);
      ctx.check(seen == values[k], format("gap %lld: 0x%03x reads 0x%08x, 0x%08x written", (long long)gap, kTargets[k],
                                          seen, values[k]));
    }
  }
}

// AW AND W TOGETHER

// AW and W in one cycle, each write presented in the cycle after the
// previous response, then eight writes all presented at once so that the
// next AW and W wait while a response is on offer
void joined_writes(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  for (int pass = 0; pass < 2; ++pass) {
    std::vector<Write> writes;
    uint32_t last[std::size(kTargets)] = {};
    {
      AxilScript script(sim, &dut.top(), dut.host);
      const int64_t start = sim.core_cycle() + 2;
      for (unsigned k = 0; k < 8; ++k) {
        const unsigned target = unsigned(random() % std::size(kTargets));
        const uint32_t value = draw_word(random);
        last[target] = value;
        if (pass == 0) {
          const int64_t from = sim.core_cycle() + 1;
          writes.push_back(post_write(script, kTargets[target], value, from, from));
          finish(sim, script, writes.size(), 0, 2000);
        } else {
          writes.push_back(post_write(script, kTargets[target], value, start, start));
        }
      }
      finish(sim, script, writes.size(), 0, 4000);
      check_writes(ctx, script, writes, pass == 0 ? "one write at a time" : "eight writes presented at once");
      int apart = 0;
      for (const Write& write : writes) apart += write.aw->handshake != write.w->handshake;
      ctx.note(format("pass %d: %d of 8 writes with AW and W taken in different cycles", pass, apart));
    }
    for (size_t k = 0; k < std::size(kTargets); ++k) {
      if (!last[k]) continue;
      const uint32_t seen = dut.host.read(kTargets[k]);
      ctx.check(seen == last[k], format("pass %d: 0x%03x reads 0x%08x, 0x%08x written last", pass, kTargets[k], seen,
                                        last[k]));
    }
  }
}

// BREADY LOW

// Eight writes presented at once with bready low for 3,000 cycles, OKAY and
// DECERR interleaved so that a response given to the wrong write shows,
// then the same with bready toggling every cycle
void writes_bready_low(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  for (int pass = 0; pass < 2; ++pass) {
    std::vector<Write> writes;
    uint32_t last[std::size(kTargets)] = {};
    {
      AxilScript script(sim, &dut.top(), dut.host);
      const int64_t start = sim.core_cycle() + 2;
      const int64_t release = start + 3000;
      if (pass == 0) {
        script.set_bready([release](int64_t cycle) { return cycle >= release; });
      } else {
        script.set_bready([](int64_t cycle) { return (cycle & 1) == 0; });
      }
      for (unsigned k = 0; k < 8; ++k) {
        const bool mapped = (random() & 1) != 0 || k == 0;
        const unsigned target = unsigned(random() % std::size(kTargets));
        const uint32_t value = draw_word(random);
        if (mapped) last[target] = value;
        writes.push_back(post_write(script, mapped ? kTargets[target] : kUnmapped, value, start, start,
                                    mapped ? reg::kOkay : reg::kDecerr));
      }
      finish(sim, script, writes.size(), 0, 8000);
      check_writes(ctx, script, writes, pass == 0 ? "bready low for 3,000 cycles" : "bready every other cycle");
      const auto& responses = script.write_responses();
      if (pass == 0 && !responses.empty()) {
        ctx.check(responses.front().cycle == release,
                  format("first response taken in cycle %lld, bready rose in %lld", (long long)responses.front().cycle,
                         (long long)release));
        int64_t taken = 0;
        for (const Write& write : writes) taken += write.aw->handshake >= 0 && write.aw->handshake < release;
        ctx.note(format("AW handshakes before bready rose: %lld of 8", (long long)taken));
      }
    }
    for (size_t k = 0; k < std::size(kTargets); ++k) {
      if (!last[k]) continue;
      const uint32_t seen = dut.host.read(kTargets[k]);
      ctx.check(seen == last[k], format("pass %d: 0x%03x reads 0x%08x, 0x%08x written last", pass, kTargets[k], seen,
                                        last[k]));
    }
  }
}

// READS MEETING WRITES

// A read of the register a write changes, presented at offsets from the
// cycle in which AW and W are presented together. Arrival is taken as the
// handshake, and a write as arrived once both AW and W are taken. A read
// arriving with the write or after it returns the new value, one arriving
// before it the old one. A read held behind a write whose response waits
// for bready returns the new value too.
void reads_meet_writes(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  const int offsets[] = {-3, -1, 0, 1, 3};
  for (int offset : offsets) {
    for (uint32_t address : kTargets) {
      const uint32_t old_value = draw_word(random);
      const uint32_t new_value = draw_word(random);
      dut.host.write(address, old_value);
      std::vector<Write> writes;
      uint32_t seen = 0;
      unsigned code = 0;
      int64_t read_taken = -1;
      int64_t write_taken = -1;
      {
        AxilScript script(sim, &dut.top(), dut.host);
        const int64_t start = sim.core_cycle() + 4;
        writes.push_back(post_write(script, address, new_value, start, start));
        AxilScript::TransferHandle read = script.read_address(address, start + offset);
        finish(sim, script, 1, 1, 2000);
        check_writes(ctx, script, writes, format("write meeting a read at offset %d", offset));
        seen = script.read_responses().front().data;
        code = script.read_responses().front().code;
        read_taken = read->handshake - start;
        write_taken = std::max(writes[0].aw->handshake, writes[0].w->handshake) - start;
      }
      const bool before = read_taken < write_taken;
      const uint32_t expected = before ? old_value : new_value;
      ctx.check(code == reg::kOkay && seen == expected,
                format("read of 0x%03x presented %d cycles from the write, taken in cycle %lld against the write's "
                       "%lld, returned 0x%08x (response %u), %s value 0x%08x expected",
                       address, offset, (long long)read_taken, (long long)write_taken, seen, code,
                       before ? "old" : "new", expected));
      if (address == kTargets[0])
        ctx.note(format("offset %2d: AR taken in cycle %lld, write in %lld, the %s value returned", offset,
                        (long long)read_taken, (long long)write_taken,
                        seen == new_value ? "new" : seen == old_value ? "old" : "wrong"));
    }
  }

  // AR is not taken while half of a write is held, so a read presented
  // between the AW and W of a write returns the new value
  for (bool address_first : {true, false}) {
    const uint32_t address = kTargets[0];
    const uint32_t old_value = draw_word(random);
    const uint32_t new_value = draw_word(random);
    dut.host.write(address, old_value);
    uint32_t seen = 0;
    int64_t taken[3] = {};
    {
      AxilScript script(sim, &dut.top(), dut.host);
      const int64_t start = sim.core_cycle() + 4;
      std::vector<Write> writes{post_write(script, address, new_value, address_first ? start : start + 6,
                                           address_first ? start + 6 : start)};
      AxilScript::TransferHandle read = script.read_address(address, start + 2);
      finish(sim, script, 1, 1, 2000);
      check_writes(ctx, script, writes, "write split around a read");
      seen = script.read_responses().front().data;
      taken[0] = writes[0].aw->handshake - start;
      taken[1] = writes[0].w->handshake - start;
      taken[2] = read->handshake - start;
    }
    ctx.note(format("%s 6 cycles apart with a read between them: AW taken in cycle %lld, W in %lld, AR in %lld, "
                    "the %s value returned",
                    address_first ? "AW before W" : "W before AW", (long long)taken[0], (long long)taken[1],
                    (long long)taken[2], seen == new_value ? "new" : seen == old_value ? "old" : "wrong"));
    ctx.check(seen == new_value && taken[2] > std::max(taken[0], taken[1]),
              format("read presented between AW and W taken in cycle %lld, returned 0x%08x, new value 0x%08x "
                     "expected after the write",
                     (long long)taken[2], seen, new_value));
  }

  // A read behind a write whose response is held
  for (uint32_t address : kTargets) {
    const uint32_t new_value = draw_word(random);
    dut.host.write(address, draw_word(random));
    uint32_t seen = 0;
    {
      AxilScript script(sim, &dut.top(), dut.host);
      const int64_t start = sim.core_cycle() + 4;
      script.set_bready([start](int64_t cycle) { return cycle >= start + 1000; });
      std::vector<Write> writes{post_write(script, address, new_value, start, start)};
      script.read_address(address, start + 2);
      finish(sim, script, 1, 1, 4000);
      check_writes(ctx, script, writes, "write with its response held");
      seen = script.read_responses().front().data;
    }
    ctx.check(seen == new_value, format("read of 0x%03x behind a held write response returned 0x%08x, 0x%08x expected",
                                        address, seen, new_value));
  }
}

// Registers whose access has a side effect, read in the cycle a write to
// them is presented: TABLE_DATA, whose INDEX moves on by one at each
// access, and ERR_COUNT, which a write clears. Each access takes effect in
// the order the port took it, the write first when both arrive together.
void side_effects_meet(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  auto meet = [&](uint32_t address, uint32_t data, int offset, int64_t* read_taken, int64_t* write_taken) {
    AxilScript script(sim, &dut.top(), dut.host);
    const int64_t start = sim.core_cycle() + 4;
    std::vector<Write> writes{post_write(script, address, data, start, start)};
    AxilScript::TransferHandle read = script.read_address(address, start + offset);
    finish(sim, script, 1, 1, 2000);
    check_writes(ctx, script, writes, format("write to 0x%03x meeting a read at offset %d", address, offset));
    *read_taken = read->handshake;
    *write_taken = std::max(writes[0].aw->handshake, writes[0].w->handshake);
    return script.read_responses().front();
  };

  // Interference taper, 16 entries of 16 bits
  const uint32_t taper = uint32_t(reg::kTableTaper) << 16;
  for (int offset : {-1, 0, 1}) {
    uint16_t entries[16];
    dut.host.write(reg::kTableAddr, taper);
    for (uint16_t& entry : entries) {
      entry = uint16_t(random());
      dut.host.write(reg::kTableData, entry);
    }
    const unsigned index = 2 + unsigned(random() % 10);
    const uint16_t value = uint16_t(random());
    dut.host.write(reg::kTableAddr, taper | index);
    int64_t read_taken = -1;
    int64_t write_taken = -1;
    const AxilScript::Response response = meet(reg::kTableData, value, offset, &read_taken, &write_taken);
    const bool read_first = read_taken < write_taken;
    const unsigned written = read_first ? index + 1 : index;
    const uint16_t expected = read_first ? entries[index] : entries[index + 1];
    const uint32_t after = dut.host.read(reg::kTableAddr);
    dut.host.write(reg::kTableAddr, taper | index);
    const uint16_t first = uint16_t(dut.host.read(reg::kTableData));
    const uint16_t second = uint16_t(dut.host.read(reg::kTableData));
    const uint16_t at_written = written == index ? first : second;
    const uint16_t other = written == index ? second : first;
    ctx.note(format("TABLE_DATA at INDEX %u, read presented at offset %d: AR taken %lld cycles from the write", index,
                    offset, (long long)(read_taken - write_taken)));
    ctx.check(response.code == reg::kOkay && (response.data & 0xffff) == expected,
              format("TABLE_DATA read %s the write returned 0x%04x, entry %u (0x%04x) expected",
                     read_first ? "before" : "with or after", response.data & 0xffff, read_first ? index : index + 1,
                     expected));
    ctx.check(at_written == value && other == entries[written == index ? index + 1 : index],
              format("taper entries %u and %u read 0x%04x and 0x%04x after the write of 0x%04x to entry %u", index,
                     index + 1, first, second, value, written));
    ctx.check((after & 0xffff) == index + 2, format("INDEX %u after two accesses from %u", after & 0xffff, index));
  }

  // ERR_COUNT[CONFIG_REFUSED] at 2 from two refused APPLY writes
  const uint32_t count_address = reg::err_count(reg::err::kConfigRefused);
  for (int offset : {-1, 0, 1}) {
    dut.host.write(count_address, 1);
    dut.host.write(reg::kFrameSize, 0x0109060D);  // 13 slots
    for (int k = 0; k < 2; ++k) {
      dut.host.write(reg::kCtrl, reg::kApply);
      dut.host.poll(reg::kCtrl, reg::kApply, 0, 20000, "the refused APPLY to clear");
    }
    dut.host.write(reg::kFrameSize, 0x0109060C);
    const uint32_t before = dut.host.read(count_address);
    int64_t read_taken = -1;
    int64_t write_taken = -1;
    const AxilScript::Response response = meet(count_address, draw_word(random) | 1, offset, &read_taken, &write_taken);
    const bool read_first = read_taken < write_taken;
    const uint32_t after = dut.host.read(count_address);
    ctx.check(before == 2, format("ERR_COUNT[CONFIG_REFUSED] reads %u after two refused APPLY writes", before));
    ctx.check(response.code == reg::kOkay && (response.data & 0xffff) == (read_first ? 2u : 0u),
              format("ERR_COUNT read %s its clearing write returned %u, %u expected",
                     read_first ? "before" : "with or after", response.data & 0xffff, read_first ? 2u : 0u));
    ctx.check(after == 0, format("ERR_COUNT reads %u after the clearing write", after));
  }
}

// FIRST CYCLE AFTER A RESET

// A write and a read of one register presented together from the first
// core cycle after each kind of reset ends. After a core reset (alone or
// with the ADC reset) nothing is taken before the third cycle after the pin
// rises, the write goes first, so the read returns its value. After an ADC
// reset alone the port works at once.
void after_resets(TestContext& ctx) {
  Bench bench(ctx.seed);
  std::mt19937_64& random = bench.sim.random();
  bench.power_on();
  Device& dut = bench.dut();
  Sim& sim = bench.sim;
  enum Kind { kCore, kAdc, kBoth };
  const char* names[] = {"core reset", "ADC reset", "both resets"};
  for (Kind kind : {kCore, kAdc, kBoth}) {
    for (int trial = 0; trial < 3; ++trial) {
      const uint32_t address = kTargets[random() % std::size(kTargets)];
      const uint32_t value = draw_word(random);
      sim.run_ticks(1 + int64_t(random() % Sim::kAdcPeriod));
      if (kind != kAdc) dut.set_core_reset(true);
      if (kind != kCore) dut.set_adc_reset(true);
      sim.run_ticks(8 * Sim::kAdcPeriod + int64_t(random() % Sim::kAdcPeriod));
      if (kind != kAdc) dut.set_core_reset(false);
      if (kind != kCore) dut.set_adc_reset(false);
      const int64_t release = sim.core_cycle_at(sim.now());
      std::vector<Write> writes;
      uint32_t seen = 0;
      int64_t first_taken = -1;
      {
        AxilScript script(sim, &dut.top(), dut.host);
        script.set_reset_view([&dut] { return dut.core_in_reset(); });
        writes.push_back(post_write(script, address, value, release + 1, release + 1));
        AxilScript::TransferHandle read = script.read_address(address, release + 1);
        finish(sim, script, 1, 1, 2000);
        check_writes(ctx, script, writes, format("write after the %s", names[kind]));
        seen = script.read_responses().front().data;
        first_taken = std::min({writes[0].aw->handshake, writes[0].w->handshake, read->handshake}) - release;
      }
      ctx.note(format("%s, trial %d: pin rose after core edge %lld, first handshake in cycle %lld after it",
                      names[kind], trial, (long long)release, (long long)first_taken));
      ctx.check(seen == value, format("%s: read presented with the write returned 0x%08x, 0x%08x written", names[kind],
                                      seen, value));
      if (kind == kAdc) {
        ctx.check(first_taken >= 1 && first_taken <= 64,
                  format("ADC reset: first handshake in cycle %lld after the release", (long long)first_taken));
      } else {
        ctx.check(first_taken == 3,
                  format("%s: first handshake in cycle %lld after the pin rose, cycle 3 expected", names[kind],
                         (long long)first_taken));
      }
      sim.run_adc_cycles(8);
    }
  }
}

}  // namespace

// AW ahead of W by 1 to 3,000 cycles
CTG_TEST(registers_port_aw_before_w) { split_writes(ctx, true); }

// W ahead of AW by 1 to 3,000 cycles
CTG_TEST(registers_port_w_before_aw) { split_writes(ctx, false); }

// AW and W in one cycle, alone and queued
CTG_TEST(registers_port_aw_w_same_cycle) { joined_writes(ctx); }

// Queued writes with bready held low, then toggling
CTG_TEST(registers_port_writes_bready_low) { writes_bready_low(ctx); }

// Reads of a register meeting a write to it
CTG_TEST(registers_port_reads_meet_writes) { reads_meet_writes(ctx); }

// TABLE_DATA and ERR_COUNT read as a write reaches them
CTG_TEST(registers_port_side_effects_meet) { side_effects_meet(ctx); }

// An access in the first cycle after each kind of reset
CTG_TEST(registers_port_first_cycle_after_reset) { after_resets(ctx); }

}  // namespace ctg::tests
