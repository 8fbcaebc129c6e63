#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "Vctg_fft_core_tb.h"
#include "fft_reference.h"
#include "fft_stimulus.h"
#include "verilated.h"

#ifndef CTG_LOG2_MAX
#define CTG_LOG2_MAX 10
#endif

using namespace ctg::unit_fft;

namespace {

constexpr unsigned kLog2Min = 4;
constexpr unsigned kLog2Max = CTG_LOG2_MAX;
constexpr int kMessageLimit = 20;

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t mask = (uint64_t(1) << bits) - 1;
  value &= mask;
  return (value >> (bits - 1)) ? int64_t(value) - int64_t(mask) - 1 : int64_t(value);
}

struct Drive {
  bool valid = false;
  bool first = false;
  unsigned log2_size = 0;
  uint32_t magnitude = 0;
  Value element0;
  Value element1;
};

struct Block {
  Stimulus stimulus;
  Transform expected;
  uint64_t start = 0;
  bool aborted = false;
  bool checked = false;
  bool exact = true;
  // Design outputs by sub-block, and the block exponent
  std::vector<Value> raw;
  std::vector<int> raw_exponent;
  int block_exponent = 0;
};

class Bench {
 public:
  Bench(VerilatedContext& context, uint64_t seed)
      : context_(context), top_(new Vctg_fft_core_tb(&context)), random_(seed) {}
  ~Bench() { top_->final(); }

  unsigned latency() const { return latency_; }
  int errors() const { return errors_; }
  std::vector<Block>& blocks() { return blocks_; }
  Random& random() { return random_; }

  void error(const std::string& message) {
    if (errors_ < kMessageLimit) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, message.c_str());
    ++errors_;
  }

  void reset(unsigned cycles) {
    in_reset_ = true;
    reset_cycles_ = 0;
    for (unsigned i = 0; i < cycles; ++i) step(idle_drive(false));
    in_reset_ = false;
    for (size_t i = head_; i < blocks_.size(); ++i) blocks_[i].aborted = true;
    head_ = blocks_.size();
    latency_ = top_->latency;
  }

  // Give rst_n a falling edge so the asynchronous reset acts before the first clock
  void power_up() {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    context_.timeInc(1);
    top_->rst_n = 0;
    top_->eval();
    context_.timeInc(1);
  }

  void idle(unsigned cycles, bool noise) {
    for (unsigned i = 0; i < cycles; ++i) step(idle_drive(noise));
  }

  // A block cut short by a reset stops after the given number of pairs
  void send(const Stimulus& stimulus, unsigned pair_limit = ~0u) {
    Block block;
    block.stimulus = stimulus;
    block.expected = transform(stimulus.x, stimulus.log2_size, stimulus.hint);
    block.start = cycle_;
    blocks_.push_back(std::move(block));
    const unsigned half = 1u << (stimulus.log2_size - 1);
    for (unsigned n = 0; n < half && n < pair_limit; ++n) {
      Drive drive;
      drive.valid = true;
      drive.first = n == 0;
      drive.log2_size = drive.first ? stimulus.log2_size : unsigned(random_.range(0, 15));
      drive.magnitude = drive.first ? stimulus.hint : uint32_t(random_.range(0, 0x7fff));
      drive.element0 = stimulus.x[n];
      drive.element1 = stimulus.x[n + half];
      step(drive);
    }
  }

  // Run until every accepted block has left, then a little longer
  void drain() {
    const uint64_t limit = cycle_ + latency_ + 1024 + 16;
    while (head_ < blocks_.size() && cycle_ < limit) step(idle_drive(false));
    idle(16, false);
    if (head_ < blocks_.size()) error("blocks still pending after the drain");
  }

 private:
  Drive idle_drive(bool noise) {
    Drive drive;
    drive.first = noise && (random_.next() & 1);
    drive.log2_size = unsigned(random_.range(0, 15));
    drive.magnitude = uint32_t(random_.range(0, 0x7fff));
    drive.element0 = {random_.range(-32768, 32767), random_.range(-32768, 32767)};
    drive.element1 = {random_.range(-32768, 32767), random_.range(-32768, 32767)};
    return drive;
  }

  void step(const Drive& drive) {
    top_->clk = 0;
    top_->rst_n = in_reset_ ? 0 : 1;
    top_->in_valid = drive.valid;
    top_->in_first = drive.first;
    top_->in_log2_size = drive.log2_size;
    top_->in_magnitude = drive.magnitude;
    top_->in_data0_re = uint16_t(drive.element0.re);
    top_->in_data0_im = uint16_t(drive.element0.im);
    top_->in_data1_re = uint16_t(drive.element1.re);
    top_->in_data1_im = uint16_t(drive.element1.im);
    top_->eval();
    monitor();
    context_.timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_.timeInc(1);
    ++cycle_;
    if (in_reset_) ++reset_cycles_;
  }

  void monitor() {
    const bool valid = top_->out_valid;
    if (in_reset_) {
      if (reset_cycles_ >= 1 && valid) error("out_valid high during reset");
      return;
    }

    Block* block = head_ < blocks_.size() ? &blocks_[head_] : nullptr;
    bool expect_valid = false;
    unsigned pair = 0;
    unsigned pairs = 0;
    if (block != nullptr) {
      pairs = 1u << (block->stimulus.log2_size - 1);
      if (cycle_ >= block->start + latency_) {
        pair = unsigned(cycle_ - block->start - latency_);
        expect_valid = pair < pairs;
      }
    }
    if (valid != expect_valid) {
      if (block == nullptr)
        error("out_valid high with no block outstanding");
      else
        error("out_valid " + std::to_string(valid) + ", expected " + std::to_string(expect_valid) + " (block " +
              std::to_string(head_) + " N=" + std::to_string(2 * pairs) + " input at cycle " +
              std::to_string(block->start) + ", LATENCY " + std::to_string(latency_) + ")");
    }
    if (!expect_valid) return;

    if (pair == 0) {
      block->raw.assign(2 * pairs, Value{});
      block->raw_exponent.assign(2 * pairs, 0);
    }
    const unsigned log2_size = block->stimulus.log2_size;
    const Value seen0{sign_extend(top_->out_data0_re, kWord), sign_extend(top_->out_data0_im, kWord)};
    const Value seen1{sign_extend(top_->out_data1_re, kWord), sign_extend(top_->out_data1_im, kWord)};
    const int exponent = int(sign_extend(top_->out_exponent, 6));
    block->raw[2 * pair] = seen0;
    block->raw[2 * pair + 1] = seen1;
    block->raw_exponent[2 * pair] = exponent;
    block->raw_exponent[2 * pair + 1] = exponent;

    const std::string where = "block " + std::to_string(head_) + " (" + block->stimulus.label +
                              ", N=" + std::to_string(2 * pairs) + ", hint " + std::to_string(block->stimulus.hint) +
                              ") pair " + std::to_string(pair);
    auto mismatch = [&](const std::string& field, const std::string& expected, const std::string& seen) {
      block->exact = false;
      error(where + ": " + field + " expected " + expected + ", seen " + seen);
    };
    auto text = [](const Value& value) {
      return "(" + std::to_string(value.re) + ", " + std::to_string(value.im) + ")";
    };

    if (bool(top_->out_first) != (pair == 0)) mismatch("out_first", std::to_string(pair == 0), std::to_string(top_->out_first));
    if (bool(top_->out_last) != (pair + 1 == pairs))
      mismatch("out_last", std::to_string(pair + 1 == pairs), std::to_string(top_->out_last));
    if (top_->out_log2_size != log2_size)
      mismatch("out_log2_size", std::to_string(log2_size), std::to_string(top_->out_log2_size));
    const Transform& expected = block->expected;
    if (seen0 != expected.raw[2 * pair])
      mismatch("element 0 (bin " + std::to_string(reverse(2 * pair, log2_size)) + ")", text(expected.raw[2 * pair]), text(seen0));
    if (seen1 != expected.raw[2 * pair + 1])
      mismatch("element 1 (bin " + std::to_string(reverse(2 * pair + 1, log2_size)) + ")", text(expected.raw[2 * pair + 1]),
               text(seen1));
    if (exponent != expected.raw_exponent[2 * pair])
      mismatch("out_exponent", std::to_string(expected.raw_exponent[2 * pair]), std::to_string(exponent));

    if (pair + 1 == pairs) {
      block->block_exponent = int(sign_extend(top_->out_block_exponent, 5));
      if (block->block_exponent != expected.exponent)
        mismatch("out_block_exponent", std::to_string(expected.exponent), std::to_string(block->block_exponent));
      block->checked = true;
      ++head_;
    }
  }

  VerilatedContext& context_;
  std::unique_ptr<Vctg_fft_core_tb> top_;
  Random random_;
  std::vector<Block> blocks_;
  size_t head_ = 0;
  uint64_t cycle_ = 0;
  unsigned latency_ = 0;
  bool in_reset_ = false;
  unsigned reset_cycles_ = 0;
  int errors_ = 0;
};

unsigned random_size(Random& random) { return unsigned(random.range(kLog2Min, kLog2Max)); }

unsigned random_gap(Bench& bench) {
  Random& random = bench.random();
  const unsigned latency = bench.latency();
  switch (random.range(0, 5)) {
    case 0:
      return 1;
    case 1:
      return unsigned(random.range(2, 8));
    case 2:
      return latency > 1 ? latency - 1 : 1;
    case 3:
      return latency;
    case 4:
      return latency + 1;
    default:
      return unsigned(random.range(1, 2 * latency + 600));
  }
}

// CASES

void run_directed(Bench& bench, unsigned log2_size) {
  for (const Stimulus& stimulus : directed_blocks(log2_size, bench.random())) bench.send(stimulus);
  bench.drain();
}

void run_random(Bench& bench, unsigned log2_size, int count) {
  for (int i = 0; i < count; ++i) bench.send(random_block(log2_size, bench.random(), i % 4));
  bench.drain();
}

void run_mixed(Bench& bench, int count) {
  Random& random = bench.random();
  for (int i = 0; i < count; ++i) {
    if (random.range(0, 9) == 0) bench.idle(unsigned(random.range(1, 5)), false);
    bench.send(random_block(random_size(random), random));
  }
  bench.drain();
}

void run_gaps(Bench& bench, int count, bool noise) {
  Random& random = bench.random();
  for (int i = 0; i < count; ++i) {
    if (random.range(0, 2) != 0) bench.idle(random_gap(bench), noise);
    bench.send(random_block(random_size(random), random));
  }
  bench.drain();
}

void run_reset(Bench& bench) {
  Random& random = bench.random();
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 3; ++i) bench.send(random_block(random_size(random), random));
    if (round % 2) {
      const Stimulus cut = random_block(random_size(random), random);
      bench.send(cut, unsigned(random.range(1, (1u << (cut.log2_size - 1)) - 1)));
    } else {
      bench.idle(unsigned(random.range(0, bench.latency() + 40)), false);
    }
    bench.reset(unsigned(random.range(2, 6)));
    bench.idle(unsigned(random.range(1, 4)), false);
    for (int i = 0; i < 5; ++i) bench.send(random_block(random_size(random), random));
    bench.drain();
  }
}

struct Figures {
  double minimum = 0.0;
  double median = 0.0;
};

Figures summarize(std::vector<double> values) {
  std::sort(values.begin(), values.end());
  Figures figures;
  if (values.empty()) return figures;
  figures.minimum = values.front();
  const size_t middle = values.size() / 2;
  figures.median = values.size() % 2 ? values[middle] : 0.5 * (values[middle - 1] + values[middle]);
  return figures;
}

// SQNR of the design's output X_k 2^e_k against float64 at N = 1,024, -6 dBFS
bool run_target3(Bench& bench, int tones) {
  constexpr unsigned kLog2Size = 10;
  constexpr unsigned kSize = 1u << kLog2Size;
  constexpr double kTarget = 72.0;
  const double amplitude = double(round_half_up(32767.0 * std::pow(10.0, -6.0 / 20.0)));
  static const char* const kSets[] = {"bin-centred", "within 0.05 bin", "random f"};
  Random& random = bench.random();
  const std::vector<int64_t> hann = hann_window(kSize);

  struct Tone {
    int set;
    double frequency;
    std::vector<Value> input;
    bool windowed;
  };
  std::vector<Tone> plan;
  for (int i = 0; i < tones; ++i) {
    const int set = i % 3;
    double frequency = double(random.range(0, kSize - 1));
    if (set == 1) frequency += 0.1 * random.uniform() - 0.05;
    if (set == 2) frequency = random.uniform() * kSize;
    const double phase = random.uniform() * 2.0 * M_PI;
    plan.push_back({set, frequency, tone(kSize, amplitude, frequency, phase), false});
  }
  const size_t unity_count = plan.size();
  for (size_t i = 0; i < unity_count; ++i) plan.push_back({plan[i].set, plan[i].frequency, plan[i].input, true});

  const size_t first = bench.blocks().size();
  for (const Tone& entry : plan) {
    Stimulus stimulus;
    stimulus.log2_size = kLog2Size;
    stimulus.hint = hint_of(entry.input);
    stimulus.x = entry.windowed ? apply_window(entry.input, hann) : entry.input;
    stimulus.label = std::string(entry.windowed ? "hann " : "") + "tone f=" + std::to_string(entry.frequency);
    bench.send(stimulus);
  }
  bench.drain();

  std::vector<double> figures[2][3];
  std::vector<double> all[2];
  size_t worst[2] = {0, 0};
  int exact = 0;
  for (size_t i = 0; i < plan.size(); ++i) {
    const Block& block = bench.blocks()[first + i];
    if (!block.checked) continue;
    if (block.exact) ++exact;
    std::vector<Value> bins(kSize);
    std::vector<int> exponents(kSize);
    for (unsigned r = 0; r < kSize; ++r) {
      bins[reverse(r, kLog2Size)] = block.raw[r];
      exponents[reverse(r, kLog2Size)] = block.raw_exponent[r];
    }
    const double sqnr = sqnr_db(block.stimulus.x, bins, exponents);
    const int window = plan[i].windowed ? 1 : 0;
    if (all[window].empty() || sqnr < *std::min_element(all[window].begin(), all[window].end()))
      worst[window] = i;
    figures[window][plan[i].set].push_back(sqnr);
    all[window].push_back(sqnr);
  }

  std::printf("Target 3: N = 1024, tone amplitude %.0f (-6 dBFS), design output X_k 2^e_k against float64\n",
              amplitude);
  std::printf("%-7s %-16s %6s %9s %9s\n", "window", "tones", "count", "min dB", "median dB");
  bool pass = exact == int(plan.size());
  for (int window = 0; window < 2; ++window) {
    const char* name = window ? "hann" : "unity";
    for (int set = 0; set < 3; ++set) {
      const Figures result = summarize(figures[window][set]);
      std::printf("%-7s %-16s %6zu %9.2f %9.2f\n", name, kSets[set], figures[window][set].size(), result.minimum,
                  result.median);
    }
    const Figures result = summarize(all[window]);
    const bool met = all[window].size() == unity_count && result.minimum >= kTarget;
    pass = pass && met;
    std::printf("%-7s %-16s %6zu %9.2f %9.2f  %s against %.0f dB\n", name, "all", all[window].size(), result.minimum,
                result.median, met ? "PASS" : "FAIL", kTarget);
    if (!all[window].empty()) {
      const Block& block = bench.blocks()[first + worst[window]];
      const auto span = std::minmax_element(block.raw_exponent.begin(), block.raw_exponent.end());
      std::printf("%-7s worst tone f = %.4f, e_k from %d to %d, E = %d\n", name, plan[worst[window]].frequency,
                  *span.first, *span.second, block.block_exponent);
    }
  }
  std::printf("bit-exact blocks %d of %zu\n", exact, plan.size());
  return pass;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Keep running past a failed assertion so the data checks still report
  context->errorLimit(1000);
  auto argument = [&](const char* name, const char* fallback) {
    const char* match = context->commandArgsPlusMatch(name);
    const std::string prefix = std::string("+") + name + "=";
    const std::string text = match;
    return text.rfind(prefix, 0) == 0 ? text.substr(prefix.size()) : std::string(fallback);
  };
  const std::string name = argument("case", "mixed_sizes");
  const uint64_t seed = std::strtoull(argument("seed", "1").c_str(), nullptr, 0);
  const int tones = std::atoi(argument("tones", "50").c_str());
  const int count = std::atoi(argument("blocks", "30").c_str());

  Bench bench(*context, seed);
  bench.power_up();
  bench.reset(4);
  std::printf("LOG2_MAX %u, LATENCY %u, case %s, seed %llu\n", kLog2Max, bench.latency(), name.c_str(),
              (unsigned long long)seed);
  if (bench.latency() == 0 || bench.latency() > 100000) {
    std::printf("ERROR: LATENCY %u is not usable\n", bench.latency());
    return 1;
  }

  bool known = true;
  bool figure_met = true;
  unsigned log2_size = 0;
  if (std::sscanf(name.c_str(), "directed_n%u", &log2_size) == 1 || std::sscanf(name.c_str(), "random_n%u", &log2_size) == 1) {
    const unsigned size = log2_size;
    log2_size = 0;
    while ((1u << log2_size) < size) ++log2_size;
    if ((1u << log2_size) != size || log2_size < kLog2Min || log2_size > kLog2Max) {
      known = false;
    } else if (name[0] == 'd') {
      run_directed(bench, log2_size);
    } else {
      run_random(bench, log2_size, count);
    }
  } else if (name == "mixed_sizes") {
    run_mixed(bench, count);
  } else if (name == "gaps") {
    run_gaps(bench, count, false);
  } else if (name == "idle_noise") {
    run_gaps(bench, count, true);
  } else if (name == "reset") {
    run_reset(bench);
  } else if (name == "target3" && kLog2Max == 10) {
    figure_met = run_target3(bench, tones);
  } else {
    known = false;
  }
  if (!known) {
    std::printf("ERROR: unknown case %s\n", name.c_str());
    return 1;
  }

  Saturations saturations;
  size_t checked = 0;
  for (const Block& block : bench.blocks()) {
    if (block.aborted) continue;
    if (block.checked) ++checked;
    saturations.butterfly += block.expected.saturations.butterfly;
    saturations.twiddle += block.expected.saturations.twiddle;
    saturations.alignment += block.expected.saturations.alignment;
  }
  const int assertions = context->errorCount();
  std::printf("%zu blocks checked, %d errors, %d assertion failures, reference saturations: butterfly %llu, twiddle %llu, alignment %llu\n",
              checked, bench.errors(), assertions, (unsigned long long)saturations.butterfly,
              (unsigned long long)saturations.twiddle, (unsigned long long)saturations.alignment);
  return bench.errors() == 0 && assertions == 0 && figure_met ? 0 : 1;
}
