#include "fft_stimulus.h"

#include <algorithm>
#include <cmath>

namespace ctg::unit_fft {

namespace {

constexpr int64_t kSampleMax = 32767;
constexpr int64_t kSampleMin = -32768;

int64_t clamp_sample(int64_t value) { return std::clamp(value, kSampleMin, kSampleMax); }

Stimulus make(const std::string& label, unsigned log2_size, std::vector<Value> x) {
  Stimulus stimulus;
  stimulus.label = label;
  stimulus.log2_size = log2_size;
  stimulus.hint = hint_of(x);
  stimulus.x = std::move(x);
  return stimulus;
}

}  // namespace

uint64_t Random::next() {
  uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

int64_t Random::range(int64_t low, int64_t high) {
  const uint64_t span = uint64_t(high - low) + 1;
  return low + int64_t(next() % span);
}

double Random::uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

double Random::gaussian() {
  const double u1 = 1.0 - uniform();
  const double u2 = uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

int64_t round_half_up(double value) { return int64_t(std::floor(value + 0.5)); }

uint32_t random_hint(const std::vector<Value>& x, Random& random) {
  const uint32_t exact = hint_of(x);
  switch (random.range(0, 3)) {
    case 0:
      return exact;
    case 1: {
      // same length, other low bits
      const int bits = length(exact);
      if (bits == 0) return 0;
      return uint32_t((1u << (bits - 1)) | (random.next() & ((1u << (bits - 1)) - 1)));
    }
    case 2: {
      const int bits = int(random.range(length(exact), 15));
      return bits == 0 ? 0 : uint32_t((1u << (bits - 1)) | (random.next() & ((1u << (bits - 1)) - 1)));
    }
    default:
      return 0x7fff;
  }
}

Stimulus random_block(unsigned log2_size, Random& random, int kind) {
  const unsigned size = 1u << log2_size;
  std::vector<Value> x(size);
  std::string label;
  if (kind < 0) kind = int(random.range(0, 3));
  switch (kind) {
    case 0: {
      const int bits = int(random.range(1, 16));
      const int64_t top = (int64_t(1) << (bits - 1)) - 1;
      for (Value& value : x) value = {random.range(-top - 1, top), random.range(-top - 1, top)};
      label = "uniform " + std::to_string(bits) + " bits";
      break;
    }
    case 1: {
      static const double kSigma[] = {0.7, 4.0, 30.0, 300.0, 1500.0, 3000.0, 7300.0, 12000.0};
      const double sigma = kSigma[random.range(0, 7)];
      for (Value& value : x)
        value = {clamp_sample(round_half_up(sigma * random.gaussian())),
                 clamp_sample(round_half_up(sigma * random.gaussian()))};
      label = "gaussian sigma " + std::to_string(int(sigma));
      break;
    }
    case 2: {
      for (Value& value : x)
        value = {(random.next() & 1) ? kSampleMax : kSampleMin, (random.next() & 1) ? kSampleMax : kSampleMin};
      label = "full-scale signs";
      break;
    }
    default: {
      const double amplitude = 32767.0 * std::pow(10.0, -double(random.range(0, 60)) / 20.0);
      const double frequency = random.uniform() * size;
      x = tone(size, amplitude, frequency, random.uniform() * 2.0 * M_PI);
      for (Value& value : x)
        value = {clamp_sample(value.re + random.range(-2, 2)), clamp_sample(value.im + random.range(-2, 2))};
      label = "noisy tone";
      break;
    }
  }
  Stimulus stimulus = make(label, log2_size, std::move(x));
  stimulus.hint = random_hint(stimulus.x, random);
  return stimulus;
}

std::vector<Stimulus> directed_blocks(unsigned log2_size, Random& random) {
  const unsigned size = 1u << log2_size;
  std::vector<Stimulus> blocks;
  auto constant = [&](const std::string& label, Value value) {
    blocks.push_back(make(label, log2_size, std::vector<Value>(size, value)));
  };
  auto impulse = [&](const std::string& label, unsigned position, Value value) {
    std::vector<Value> x(size);
    x[position] = value;
    blocks.push_back(make(label, log2_size, std::move(x)));
  };
  auto pattern = [&](const std::string& label, Value even, Value odd) {
    std::vector<Value> x(size);
    for (unsigned n = 0; n < size; ++n) x[n] = (n % 2) ? odd : even;
    blocks.push_back(make(label, log2_size, std::move(x)));
  };

  // ZERO AND SMALLEST VALUES
  constant("all zero", {0, 0});
  blocks.push_back(blocks.back());
  blocks.back().label = "all zero, loose hint";
  blocks.back().hint = 0x7fff;
  constant("all minus one, hint 0", {-1, -1});
  constant("all plus one", {1, 1});
  impulse("impulse +1 at 0", 0, {1, 0});
  impulse("impulse -1 at N-1", size - 1, {0, -1});

  // IMPULSES
  impulse("impulse full scale at 0", 0, {kSampleMax, kSampleMax});
  impulse("impulse most negative at 0", 0, {kSampleMin, kSampleMin});
  impulse("impulse at N/2", size / 2, {kSampleMin, kSampleMax});
  impulse("impulse at N-1", size - 1, {kSampleMax, kSampleMin});
  impulse("impulse at random n", unsigned(random.range(0, size - 1)),
          {random.range(kSampleMin, kSampleMax), random.range(kSampleMin, kSampleMax)});

  // DC
  constant("DC full scale", {kSampleMax, 0});
  constant("DC most negative", {kSampleMin, kSampleMin});
  constant("DC mixed corner", {kSampleMax, kSampleMin});
  constant("DC small", {3, -2});
  constant("DC power of two", {16384, -16384});

  // ALTERNATING
  pattern("alternating full scale", {kSampleMax, kSampleMax}, {kSampleMin, kSampleMin});
  pattern("alternating quadrature", {kSampleMax, kSampleMin}, {kSampleMin, kSampleMax});
  pattern("alternating most negative and zero", {kSampleMin, kSampleMin}, {0, 0});
  {
    std::vector<Value> x(size);
    for (unsigned n = 0; n < size; ++n) x[n] = ((n / 2) % 2) ? Value{kSampleMin, kSampleMax} : Value{kSampleMax, kSampleMin};
    blocks.push_back(make("alternating in pairs", log2_size, std::move(x)));
  }

  // TONES
  const unsigned bins[] = {1, size / 4, size / 2 - 1, size / 2, size - 1, unsigned(random.range(0, size - 1))};
  for (unsigned bin : bins)
    blocks.push_back(make("tone on bin " + std::to_string(bin), log2_size, tone(size, 32767.0, bin, 0.0)));
  blocks.push_back(make("tone on bin 3, -6 dBFS", log2_size, tone(size, 16422.0, 3, 1.0)));
  blocks.push_back(make("tone off bin 2.5", log2_size, tone(size, 32767.0, 2.5, 0.3)));
  blocks.push_back(make("tone off bin N/4+0.25", log2_size, tone(size, 32767.0, size / 4 + 0.25, 2.0)));
  blocks.push_back(make("tone off bin 0.03", log2_size, tone(size, 16422.0, 0.03, 0.0)));
  blocks.push_back(make("tone off bin random, -40 dBFS", log2_size,
                        tone(size, 327.67, random.uniform() * size, random.uniform() * 6.0)));
  {
    std::vector<Value> x(size);
    for (unsigned n = 0; n < size; ++n) x[n] = {round_half_up(32767.0 * std::cos(2.0 * M_PI * 5.0 * n / size)), 0};
    blocks.push_back(make("real cosine on bin 5", log2_size, std::move(x)));
  }

  // MOST NEGATIVE
  constant("most negative I, full scale Q", {kSampleMin, kSampleMax});
  {
    std::vector<Value> x(size);
    for (unsigned n = 0; n < size; ++n) x[n] = {kSampleMin, (n < size / 2) ? kSampleMin : kSampleMax};
    blocks.push_back(make("most negative, halves", log2_size, std::move(x)));
  }
  return blocks;
}

std::vector<Value> tone(unsigned size, double amplitude, double frequency, double phase) {
  std::vector<Value> x(size);
  for (unsigned n = 0; n < size; ++n) {
    const double angle = 2.0 * M_PI * frequency * n / size + phase;
    x[n] = {clamp_sample(round_half_up(amplitude * std::cos(angle))),
            clamp_sample(round_half_up(amplitude * std::sin(angle)))};
  }
  return x;
}

}  // namespace ctg::unit_fft
