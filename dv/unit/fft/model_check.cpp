#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "../../model/fft.h"
#include "fft_reference.h"
#include "fft_stimulus.h"

using namespace ctg::unit_fft;

namespace {

// The reference itself against float64 and the table's fixed points
int check_reference(Random& random) {
  int failures = 0;
  const auto& table = twiddle_table();
  if (table[0] != 65536 || table[256] != 0) {
    std::printf("twiddle table ends are %lld and %lld\n", (long long)table[0], (long long)table[256]);
    ++failures;
  }
  for (unsigned log2_size = 4; log2_size <= 10; ++log2_size) {
    double worst = INFINITY;
    for (int trial = 0; trial < 20; ++trial) {
      const unsigned size = 1u << log2_size;
      const auto x = tone(size, 32767.0 * std::pow(10.0, -double(random.range(0, 40)) / 20.0),
                          random.uniform() * size, random.uniform() * 6.0);
      const Transform result = transform(x, log2_size, hint_of(x));
      std::vector<Value> bins(size);
      std::vector<int> exponents(size);
      for (unsigned r = 0; r < size; ++r) {
        bins[reverse(r, log2_size)] = result.raw[r];
        exponents[reverse(r, log2_size)] = result.raw_exponent[r];
      }
      worst = std::min(worst, sqnr_db(x, bins, exponents));
    }
    std::printf("reference N=%u worst tone SQNR %.1f dB\n", 1u << log2_size, worst);
    if (worst < 65.0) ++failures;
  }
  return failures;
}

// The model's transform against the reference, bit for bit
int check_model(Random& random) {
  using ctg::model::Complex64;
  using ctg::model::StreamingFft;
  int failures = 0;
  int blocks = 0;
  for (unsigned log2_size = 4; log2_size <= 10; ++log2_size) {
    std::vector<Stimulus> stimuli = directed_blocks(log2_size, random);
    for (int i = 0; i < 40; ++i) stimuli.push_back(random_block(log2_size, random));
    for (const Stimulus& stimulus : stimuli) {
      const Transform expected = transform(stimulus.x, stimulus.log2_size, stimulus.hint);
      std::vector<Complex64> input(stimulus.x.size());
      for (size_t n = 0; n < input.size(); ++n) input[n] = {stimulus.x[n].re, stimulus.x[n].im};
      StreamingFft::Result seen;
      try {
        seen = StreamingFft::transform(input, stimulus.log2_size, stimulus.hint);
      } catch (const std::exception& error) {
        std::printf("N=%u %s: model threw %s\n", 1u << log2_size, stimulus.label.c_str(), error.what());
        ++failures;
        continue;
      }
      ++blocks;
      std::string difference;
      if (seen.raw.size() != expected.raw.size() || seen.aligned.size() != expected.aligned.size()) {
        difference = "result length";
      } else if (seen.exponent != expected.exponent) {
        difference = "E expected " + std::to_string(expected.exponent) + " seen " + std::to_string(seen.exponent);
      } else {
        for (size_t r = 0; r < expected.raw.size() && difference.empty(); ++r) {
          if (seen.raw[r].re != expected.raw[r].re || seen.raw[r].im != expected.raw[r].im ||
              seen.raw_exponent[r] != expected.raw_exponent[r])
            difference = "sub-block " + std::to_string(r) + " expected (" + std::to_string(expected.raw[r].re) + ", " +
                         std::to_string(expected.raw[r].im) + ") e " + std::to_string(expected.raw_exponent[r]) +
                         " seen (" + std::to_string(seen.raw[r].re) + ", " + std::to_string(seen.raw[r].im) + ") e " +
                         std::to_string(seen.raw_exponent[r]);
          if (seen.aligned[r].re != expected.aligned[r].re || seen.aligned[r].im != expected.aligned[r].im)
            difference = "aligned bin " + std::to_string(r);
          const unsigned k = reverse(unsigned(r), log2_size);
          if (seen.bins.size() != expected.raw.size() || seen.bin_exponent.size() != expected.raw.size())
            difference = "natural-order bins missing";
          else if (seen.bins[k].re != expected.raw[r].re || seen.bins[k].im != expected.raw[r].im ||
                   seen.bin_exponent[k] != expected.raw_exponent[r])
            difference = "natural-order bin " + std::to_string(k);
        }
      }
      if (!difference.empty()) {
        if (failures < 10)
          std::printf("N=%u %s, hint %u: %s\n", 1u << log2_size, stimulus.label.c_str(), stimulus.hint,
                      difference.c_str());
        ++failures;
      }
    }
  }
  std::printf("model compared on %d blocks, %d differ\n", blocks, failures);
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  const std::string which = argc > 1 ? argv[1] : "model";
  Random random(argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1);
  const int failures = which == "reference" ? check_reference(random) : check_model(random);
  return failures == 0 ? 0 : 1;
}
