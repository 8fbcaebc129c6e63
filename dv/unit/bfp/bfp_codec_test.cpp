#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vctg_bfp_codec_tb.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 16;
constexpr int kValues = 2 * kLanes;
constexpr int kMaxExponent = 8;

// Value k of a group is I of lane k / 2 for even k and Q for odd k, the record byte order.
struct Group {
  std::array<int32_t, kValues> value{};
};

struct Encoded {
  std::array<int32_t, kValues> mantissa{};
  int exponent = 0;
};

// REFERENCE
// Taken from the Block floating point section of the Front-end datapath note.

int64_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t(1) << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) --quotient;
  return quotient;
}

int64_t bfp_round(int64_t value, int exponent) {
  if (exponent == 0) return value;
  return floor_shift(value + (int64_t(1) << (exponent - 1)), exponent);
}

int32_t saturate8(int64_t value) {
  if (value > 127) return 127;
  if (value < -128) return -128;
  return int32_t(value);
}

Encoded reference_encode(const Group& group) {
  Encoded encoded;
  encoded.exponent = kMaxExponent;
  for (int e = 0; e <= kMaxExponent; ++e) {
    bool fits = true;
    for (int32_t v : group.value) {
      const int64_t r = bfp_round(v, e);
      if (r < -128 || r > 127) fits = false;
    }
    if (fits) {
      encoded.exponent = e;
      break;
    }
  }
  for (int k = 0; k < kValues; ++k)
    encoded.mantissa[k] = saturate8(bfp_round(group.value[k], encoded.exponent));
  return encoded;
}

// Exponents above 8 never come from the encoder and decode as 8.
Group reference_decode(const Encoded& encoded) {
  Group group;
  const int shift = encoded.exponent > kMaxExponent ? kMaxExponent : encoded.exponent;
  for (int k = 0; k < kValues; ++k) group.value[k] = encoded.mantissa[k] * (1 << shift);
  return group;
}

// PORT ACCESS

template <std::size_t N>
void put_field(VlWide<N>& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

template <std::size_t N>
uint32_t get_field(const VlWide<N>& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= ((wide[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  return int32_t((value ^ sign)) - int32_t(sign);
}

// STIMULUS

int16_t clamp16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return int16_t(value);
}

// The values nearest each exponent boundary, on both sides: e = 0 fits -128 to 127, and
// e >= 1 fits -257 * 2^(e-1) to 255 * 2^(e-1) - 1.
std::vector<int32_t> boundary_values() {
  std::vector<int32_t> values = {127, 128, -128, -129, 32767, -32768, 0, 1, -1};
  for (int e = 1; e <= kMaxExponent; ++e) {
    const int64_t upper = 255 * (int64_t(1) << (e - 1)) - 1;
    const int64_t lower = -257 * (int64_t(1) << (e - 1));
    for (int64_t v : {upper, upper + 1, lower, lower - 1}) values.push_back(clamp16(v));
  }
  return values;
}

std::vector<Group> make_encoder_groups(std::mt19937& rng) {
  std::vector<Group> groups;
  std::uniform_int_distribution<int> position(0, kValues - 1);
  std::uniform_int_distribution<int> small(-100, 100);

  // All-zero groups
  groups.push_back(Group{});
  groups.push_back(Group{});

  // Every boundary value alone in a group, in every position, and filling a group
  for (int32_t b : boundary_values()) {
    Group full;
    full.value.fill(b);
    groups.push_back(full);
    for (int k = 0; k < kValues; ++k) {
      Group single;
      single.value[k] = b;
      groups.push_back(single);
    }
    Group noisy;
    for (auto& v : noisy.value) v = small(rng);
    noisy.value[position(rng)] = b;
    groups.push_back(noisy);
  }

  // Full-scale extremes mixed
  Group extremes;
  for (int k = 0; k < kValues; ++k) extremes.value[k] = (k % 2) ? 32767 : -32768;
  groups.push_back(extremes);

  // Halfway points at every exponent, with one value setting the exponent
  for (int e = 1; e <= kMaxExponent; ++e) {
    for (int repeat = 0; repeat < 8; ++repeat) {
      Group halfway;
      const int64_t step = int64_t(1) << (e - 1);
      std::uniform_int_distribution<int64_t> odd(-127, 127);
      for (auto& v : halfway.value) v = clamp16((2 * odd(rng) + 1) * step);
      halfway.value[position(rng)] = clamp16(255 * step - 1);
      groups.push_back(halfway);
    }
  }

  // Random groups at random scales
  std::uniform_int_distribution<int> scale(0, 15);
  for (int n = 0; n < 20000; ++n) {
    Group random;
    const int s = scale(rng);
    std::uniform_int_distribution<int32_t> value(-(1 << s), (1 << s) - 1);
    for (auto& v : random.value) v = value(rng);
    groups.push_back(random);
  }
  return groups;
}

std::vector<Encoded> make_decoder_records(std::mt19937& rng, const std::vector<Group>& groups) {
  std::vector<Encoded> records;

  // Every mantissa at every exponent code, including the codes above 8
  for (int e = 0; e < 16; ++e) {
    for (int block = 0; block < 256 / kValues; ++block) {
      Encoded record;
      record.exponent = e;
      for (int k = 0; k < kValues; ++k) record.mantissa[k] = sign_extend(block * kValues + k, 8);
      records.push_back(record);
    }
  }

  // Whatever the encoder makes of the stimulus groups
  std::uniform_int_distribution<size_t> pick(0, groups.size() - 1);
  for (int n = 0; n < 4000; ++n) records.push_back(reference_encode(groups[pick(rng)]));
  return records;
}

// BENCH

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), top_(std::make_unique<Vctg_bfp_codec_tb>()) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->encoder_in_valid = 0;
    top_->encoder_out_ready = 0;
    top_->decoder_in_valid = 0;
    top_->decoder_out_ready = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  // A failure line names the test first, as the suite runner expects.
  void check(bool ok, const std::string& what) {
    if (ok) {
      ++passed_;
    } else {
      ++failed_;
      if (failed_ <= 20) std::printf("FAIL %s %s\n", test_.c_str(), what.c_str());
    }
  }

  void set_test(const std::string& name) { test_ = name; }

  void reset(int cycles) {
    top_->rst_n = 0;
    top_->encoder_in_valid = 0;
    top_->decoder_in_valid = 0;
    for (int c = 0; c < cycles; ++c) {
      tick();
      check(!top_->encoder_out_valid && !top_->decoder_out_valid, "valid low in reset");
    }
    top_->rst_n = 1;
    top_->eval();
    check(!top_->encoder_out_valid && !top_->decoder_out_valid, "valid low after reset");
  }

  // Streams the groups through the encoder with random gaps and back-pressure. With a
  // reset_at index the reset is pulsed once that many groups have gone in, and the check
  // restarts on the groups still to send.
  void run_encoder(const std::vector<Group>& groups, double gap, double stall, long reset_at) {
    std::bernoulli_distribution skip(gap);
    std::bernoulli_distribution hold(stall);
    std::deque<size_t> expected;
    size_t next = 0;
    bool presenting = false;
    long guard = 0;
    while ((next < groups.size() || !expected.empty()) && guard++ < 10'000'000) {
      if (reset_at >= 0 && long(next) == reset_at && !presenting) {
        reset(3);
        expected.clear();
        reset_at = -1;
      }
      if (!presenting && next < groups.size() && !skip(rng_)) {
        presenting = true;
        drive_group(groups[next], uint32_t(next));
      }
      top_->encoder_in_valid = presenting;
      top_->encoder_out_ready = !hold(rng_);
      top_->clk = 0;
      top_->eval();

      const bool in_fire = presenting && top_->encoder_in_ready;
      if (top_->encoder_out_valid && top_->encoder_out_ready) {
        const uint32_t tag = top_->encoder_out_tag;
        if (expected.empty() || expected.front() != tag) {
          check(false, "encoder output out of order, tag " + std::to_string(tag));
        } else {
          expected.pop_front();
          compare_encoded(groups[tag], tag);
        }
      }
      top_->clk = 1;
      top_->eval();
      if (in_fire) {
        expected.push_back(next++);
        presenting = false;
      }
    }
    top_->encoder_in_valid = 0;
    check(expected.empty(), "encoder drained");
  }

  void run_decoder(const std::vector<Encoded>& records, double gap, double stall) {
    std::bernoulli_distribution skip(gap);
    std::bernoulli_distribution hold(stall);
    std::deque<size_t> expected;
    size_t next = 0;
    bool presenting = false;
    long guard = 0;
    while ((next < records.size() || !expected.empty()) && guard++ < 10'000'000) {
      if (!presenting && next < records.size() && !skip(rng_)) {
        presenting = true;
        for (int k = 0; k < kValues; ++k)
          put_field(top_->decoder_in_mantissa, 8 * k, 8, uint32_t(records[next].mantissa[k]) & 0xff);
        top_->decoder_in_exponent = records[next].exponent;
        top_->decoder_in_tag = uint32_t(next);
      }
      top_->decoder_in_valid = presenting;
      top_->decoder_out_ready = !hold(rng_);
      top_->clk = 0;
      top_->eval();

      const bool in_fire = presenting && top_->decoder_in_ready;
      if (top_->decoder_out_valid && top_->decoder_out_ready) {
        const uint32_t tag = top_->decoder_out_tag;
        if (expected.empty() || expected.front() != tag) {
          check(false, "decoder output out of order, tag " + std::to_string(tag));
        } else {
          expected.pop_front();
          compare_decoded(records[tag], tag);
        }
      }
      top_->clk = 1;
      top_->eval();
      if (in_fire) {
        expected.push_back(next++);
        presenting = false;
      }
    }
    top_->decoder_in_valid = 0;
    check(expected.empty(), "decoder drained");
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }

  void drive_group(const Group& group, uint32_t tag) {
    for (int r = 0; r < kLanes; ++r) {
      put_field(top_->encoder_in_i, 16 * r, 16, uint32_t(group.value[2 * r]) & 0xffff);
      put_field(top_->encoder_in_q, 16 * r, 16, uint32_t(group.value[2 * r + 1]) & 0xffff);
    }
    top_->encoder_in_tag = tag;
  }

  void compare_encoded(const Group& group, uint32_t tag) {
    const Encoded expected = reference_encode(group);
    bool ok = int(top_->encoder_out_exponent) == expected.exponent;
    for (int k = 0; k < kValues; ++k)
      ok = ok && sign_extend(get_field(top_->encoder_out_mantissa, 8 * k, 8), 8) == expected.mantissa[k];
    if (!ok) {
      std::string detail = "encoder group " + std::to_string(tag) + " exponent " +
                           std::to_string(top_->encoder_out_exponent) + " expected " +
                           std::to_string(expected.exponent);
      for (int k = 0; k < kValues; ++k) {
        const int32_t got = sign_extend(get_field(top_->encoder_out_mantissa, 8 * k, 8), 8);
        if (got != expected.mantissa[k]) {
          detail += ", value " + std::to_string(group.value[k]) + " gave " + std::to_string(got) +
                    " expected " + std::to_string(expected.mantissa[k]);
          break;
        }
      }
      check(false, detail);
      return;
    }
    check(true, "");
  }

  void compare_decoded(const Encoded& record, uint32_t tag) {
    const Group expected = reference_decode(record);
    bool ok = true;
    for (int r = 0; r < kLanes; ++r) {
      ok = ok && sign_extend(get_field(top_->decoder_out_i, 16 * r, 16), 16) == expected.value[2 * r];
      ok = ok && sign_extend(get_field(top_->decoder_out_q, 16 * r, 16), 16) == expected.value[2 * r + 1];
    }
    check(ok, "decoder record " + std::to_string(tag) + " exponent " + std::to_string(record.exponent));
  }

  std::mt19937 rng_;
  std::unique_ptr<Vctg_bfp_codec_tb> top_;
  std::string test_ = "bfp_reset";
  int passed_ = 0;
  int failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (const char* text = std::getenv("SEED")) seed = uint32_t(std::strtoul(text, nullptr, 0));

  std::mt19937 rng(seed);
  const std::vector<Group> groups = make_encoder_groups(rng);
  const std::vector<Encoded> records = make_decoder_records(rng, groups);

  Bench bench(seed);
  bench.reset(4);

  // CASE names the one case a mutant run needs
  const char* only = std::getenv("CASE");
  auto wanted = [&](const char* name) {
    if (only && *only && std::string(only) != name) return false;
    bench.set_test(name);
    return true;
  };

  // Full rate, then gaps and back-pressure, then a reset in mid-traffic
  if (wanted("bfp_encoder_full_rate")) bench.run_encoder(groups, 0.0, 0.0, -1);
  if (wanted("bfp_encoder_backpressure")) bench.run_encoder(groups, 0.3, 0.4, -1);
  if (wanted("bfp_encoder_reset"))
    bench.run_encoder(std::vector<Group>(groups.begin(), groups.begin() + 2000), 0.1, 0.3, 700);
  if (wanted("bfp_decoder_full_rate")) bench.run_decoder(records, 0.0, 0.0);
  if (wanted("bfp_decoder_backpressure")) bench.run_decoder(records, 0.3, 0.4);

  std::printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
