// Random traffic, clears and resets through ctg_fifo_sync against a queue model.
#include <verilated.h>

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>

#include "Vctg_fifo_sync.h"

namespace {

std::string plus_arg(VerilatedContext& context, const char* name, const char* fallback) {
  const std::string key = std::string(name) + "=";
  const std::string match = context.commandArgsPlusMatch(key.c_str());
  if (match.empty()) return fallback;
  return match.substr(key.size() + 1);
}

// A FIFO wider than 32 bits carries the word in its low half and its complement above, so
// every group of data bits sees its own values.
uint64_t spread(uint32_t word) { return (static_cast<uint64_t>(~word) << 32) | word; }

}  // namespace

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const uint32_t seed = static_cast<uint32_t>(std::stoul(plus_arg(*context, "seed", "1")));
  const unsigned depth = static_cast<unsigned>(std::stoul(plus_arg(*context, "depth", "4")));
  const uint64_t cycles = std::stoull(plus_arg(*context, "cycles", "200000"));

  Vctg_fifo_sync top{context.get()};
  std::mt19937_64 rng(seed);
  auto chance = [&](double probability) { return std::bernoulli_distribution(probability)(rng); };

  std::deque<uint32_t> model;
  uint32_t next_word = 0;
  uint64_t front_age = 0;
  uint64_t errors = 0;
  uint64_t pushes = 0;
  uint64_t pops = 0;
  uint64_t full_cycles = 0;
  double valid_rate = 0.5;
  double ready_rate = 0.5;

  auto fail = [&](uint64_t cycle, const char* what) {
    if (errors < 10) std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle, what);
    ++errors;
  };

  // Start with reset released so that its assertion is an edge the flops see.
  top.clk = 0;
  top.rst_n = 1;
  top.clear = 0;
  top.in_valid = 0;
  top.out_ready = 0;
  top.in_data = 0;
  top.eval();
  top.rst_n = 0;
  top.eval();
  for (int cycle = 0; cycle < 3; ++cycle) {
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
  }
  top.rst_n = 1;
  top.eval();

  for (uint64_t cycle = 0; cycle < cycles && errors == 0; ++cycle) {
    if (cycle % 2000 == 0) {
      static const double kRates[] = {0.1, 0.5, 0.9, 1.0};
      valid_rate = kRates[rng() % 4];
      ready_rate = kRates[rng() % 4];
    }

    // Inputs for this cycle
    top.clear = chance(0.002);
    top.in_valid = chance(valid_rate);
    top.in_data = spread(next_word);
    top.out_ready = chance(ready_rate);
    top.eval();

    // Outputs against the model
    if (top.level != model.size()) fail(cycle, "level differs from the model");
    if (top.in_ready != (!top.clear && model.size() < depth)) fail(cycle, "in_ready wrong");
    using Word = std::remove_reference_t<decltype(top.out_data)>;
    const bool front_differs =
        model.empty() || top.out_data != static_cast<Word>(spread(model.front()));
    if (top.out_valid && front_differs) {
      fail(cycle, "out_data is not the oldest word");
    }
    if (!top.out_valid && !model.empty() && front_age >= 3) {
      fail(cycle, "oldest word not offered within three cycles");
    }
    if (model.size() == depth) ++full_cycles;

    // Clock edge
    const bool push = top.in_valid && top.in_ready;
    const bool pop = top.out_valid && top.out_ready;
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();

    if (top.clear) {
      model.clear();
    } else {
      if (pop) {
        model.pop_front();
        ++pops;
        front_age = 0;
      }
      if (push) {
        model.push_back(next_word++);
        ++pushes;
      }
    }
    front_age = model.empty() ? 0 : front_age + 1;

    // Asynchronous reset in mid-traffic
    if (chance(0.0005)) {
      top.rst_n = 0;
      top.eval();
      if (top.out_valid || top.level != 0) fail(cycle, "reset did not empty the FIFO");
      top.clk = 1;
      top.eval();
      top.clk = 0;
      top.eval();
      top.rst_n = 1;
      top.eval();
      model.clear();
      front_age = 0;
    }
  }
  top.final();

  std::printf("  depth %u: %" PRIu64 " pushes, %" PRIu64 " pops, %" PRIu64 " cycles full\n", depth,
              pushes, pops, full_cycles);
  if (full_cycles == 0) fail(cycles, "never full");
  std::printf("fifo_sync depth %u seed %u: %s\n", depth, seed, errors == 0 ? "pass" : "fail");
  return errors == 0 ? 0 : 1;
}
