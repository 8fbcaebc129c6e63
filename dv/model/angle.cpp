#include "angle.h"

#include <algorithm>
#include <stdexcept>

#include "backend.h"

namespace ctg::model {

namespace {

constexpr unsigned kMaxDecodeExponent = 8;
constexpr unsigned kCalibrationFraction = 14;
constexpr unsigned kTwiddleFraction = 16;

Complex64 multiply(const Complex64& a, const Complex64& b) {
  return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}

Complex64 round_saturate(const Complex64& value, unsigned shift) {
  return {StreamingFft::sat(StreamingFft::rnd(value.re, shift), 16),
          StreamingFft::sat(StreamingFft::rnd(value.im, shift), 16)};
}

}  // namespace

// PHASE CORRECTION

Complex64 Angle::twiddle(unsigned q) {
  if (q >= kPhaseTurn) throw std::runtime_error("angle: phase at or above one turn");
  const auto& t = StreamingFft::table();
  const unsigned quadrant = q / 256;
  const unsigned r = q % 256;
  switch (quadrant) {
    case 0: return {t[r], -t[256 - r]};
    case 1: return {-t[256 - r], -t[r]};
    case 2: return {-t[r], t[256 - r]};
    default: return {t[256 - r], t[r]};
  }
}

int Angle::signed_bin(unsigned bin, unsigned chirps) {
  return bin < chirps / 2 ? int(bin) : int(bin) - int(chirps);
}

unsigned Angle::phase(int signed_bin, uint16_t step) {
  const int64_t product = int64_t(signed_bin) * step;
  const uint64_t wrapped = uint64_t(product) & 0xffffu;
  return unsigned(wrapped >> 6);
}

Complex64 Angle::calibrate(const Complex64& sample, uint32_t calibration) {
  return round_saturate(multiply(sample, table_complex(calibration)), kCalibrationFraction);
}

Complex64 Angle::correct(const Complex64& calibrated, unsigned phase) {
  return round_saturate(multiply(calibrated, twiddle(phase)), kTwiddleFraction);
}

// SAMPLES

std::vector<Complex64> Angle::samples(const BackendConfig& config, const Cube& doppler, unsigned row, unsigned bin) {
  const unsigned pair = row / 2;
  const unsigned half = row % 2;
  std::vector<Complex64> x;
  x.reserve(16 * config.num_slots);
  for (unsigned t = 0; t < config.num_slots; ++t) {
    const Record& record = doppler.at(pair, t, bin);
    const unsigned exponent = std::min(half == 0 ? record.exponents & 0xfu : unsigned(record.exponents) >> 4,
                                       kMaxDecodeExponent);
    for (unsigned r = 0; r < unsigned(kLanes); ++r) {
      const unsigned offset = 32 * half + 2 * r;
      x.push_back({int64_t(int8_t(record.bytes[offset])) << exponent,
                   int64_t(int8_t(record.bytes[offset + 1])) << exponent});
    }
  }
  return x;
}

// BEAMFORMER

AngleTrace Angle::estimate(const BackendConfig& config, const Cube& doppler, unsigned row, unsigned bin) {
  if (config.steering.size() != kSteeringEntries) throw std::runtime_error("angle: steering table not sized");
  const unsigned channels = 16 * config.num_slots;
  const unsigned vectors = config.vectors();
  if (vectors < 1 || vectors > kSteeringVectors) throw std::runtime_error("angle: grid outside 1 to 512 vectors");

  AngleTrace trace;
  trace.row = row;
  trace.bin = bin;
  trace.signed_bin = signed_bin(bin, config.chirps());
  for (unsigned t = 0; t < config.num_slots; ++t) trace.phase.push_back(phase(trace.signed_bin, config.tdm_step[t]));

  // Calibration and TDM correction
  trace.samples = samples(config, doppler, row, bin);
  for (unsigned v = 0; v < channels; ++v) {
    trace.calibrated.push_back(calibrate(trace.samples[v], config.calibration[v]));
    trace.corrected.push_back(correct(trace.calibrated[v], trace.phase[v / 16]));
  }

  // Beams
  for (unsigned a = 0; a < vectors; ++a) {
    Complex64 sum;
    for (unsigned v = 0; v < channels; ++v) {
      const Complex64 term = multiply(table_complex(config.steering_word(a, v)), trace.corrected[v]);
      sum.re += term.re;
      sum.im += term.im;
    }
    const Complex64 beam = round_saturate(sum, config.beam_shift);
    trace.sums.push_back(sum);
    trace.beams.push_back(beam);
    trace.powers.push_back(uint32_t(beam.re * beam.re + beam.im * beam.im));
  }

  // Peak, the smallest a among equals
  for (unsigned a = 1; a < vectors; ++a)
    if (trace.powers[a] > trace.powers[trace.peak]) trace.peak = a;
  trace.azimuth = trace.peak % config.az_count;
  trace.elevation = trace.peak / config.az_count;
  trace.peak_power = trace.powers[trace.peak];

  auto power_at = [&](int az, int el) -> uint32_t {
    if (az < 0 || el < 0 || az >= int(config.az_count) || el >= int(config.el_count)) return 0;
    return trace.powers[size_t(el) * config.az_count + az] >> 8;
  };
  const int az = int(trace.azimuth);
  const int el = int(trace.elevation);
  trace.neighbours[kAzimuthBelow] = power_at(az - 1, el);
  trace.neighbours[kAzimuthAbove] = power_at(az + 1, el);
  trace.neighbours[kElevationBelow] = power_at(az, el - 1);
  trace.neighbours[kElevationAbove] = power_at(az, el + 1);
  return trace;
}

void Angle::apply(const BackendConfig& config, const Cube& doppler, std::vector<Detection>& list) {
  for (Detection& detection : list) {
    detection.azimuth = 0;
    detection.elevation = 0;
    detection.beam_power = 0;
    detection.neighbours.fill(0);
    if (!config.aoa_enable) continue;
    const AngleTrace trace = estimate(config, doppler, detection.row, detection.doppler_bin);
    detection.azimuth = trace.azimuth;
    detection.elevation = trace.elevation;
    detection.beam_power = trace.peak_power;
    detection.neighbours = trace.neighbours;
  }
}

}  // namespace ctg::model
