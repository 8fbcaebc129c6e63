#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "../../model/fft.h"
#include "float_fft.h"

using namespace ctg::model;
using namespace ctg::unit;

namespace {

constexpr unsigned kPoints = 1024;
constexpr unsigned kLog2Points = 10;
constexpr int kTonesPerCell = 400;
constexpr double kTarget = 72.0;

enum class Placement { kCentred, kNearCentre, kRandom };

struct Cell {
  std::vector<double> figures;
  std::vector<double> aligned;  // the same tones aligned to E, for comparison
  std::vector<std::string> misses;
};

double percentile(std::vector<double> values, double fraction) {
  std::sort(values.begin(), values.end());
  const size_t index = std::min(values.size() - 1, size_t(fraction * double(values.size() - 1) + 0.5));
  return values[index];
}

double minimum(const std::vector<double>& values) { return *std::min_element(values.begin(), values.end()); }

double draw_bins(Placement placement, ctg::scene::SplitMix64& random) {
  const double centre = std::floor(kPoints * random.uniform());
  switch (placement) {
    case Placement::kCentred: return centre;
    case Placement::kNearCentre: return centre + 0.1 * random.uniform() - 0.05;
    default: return kPoints * random.uniform();
  }
}

Cell run_cell(double level, Placement placement, bool hann, int tones, ctg::scene::SplitMix64& random) {
  static const auto table = hann_table(kPoints);
  Cell cell;
  for (int trial = 0; trial < tones; ++trial) {
    const double bins = draw_bins(placement, random);
    auto x = tone(kPoints, bins, level, random);
    if (hann) x = apply_window(x, table);
    const auto result = StreamingFft::transform(x, kLog2Points, hint_of(x));
    const double figure = sqnr_db(x, result);
    const double aligned = aligned_sqnr_db(x, result);
    cell.figures.push_back(figure);
    cell.aligned.push_back(aligned);
    if (figure < kTarget) {
      char line[160];
      std::snprintf(line, sizeof(line), "  tone at %.4f bins: %.2f dB, %.2f dB aligned to E", bins, figure, aligned);
      cell.misses.push_back(line);
    }
  }
  return cell;
}

}  // namespace

int main() {
  ctg::scene::SplitMix64 random(20240);
  const double levels[] = {0.0, -6.0, -10.0, -20.0, -30.0, -40.0};
  const Placement placements[] = {Placement::kCentred, Placement::kNearCentre, Placement::kRandom};
  std::vector<double> target_figures;  // every rectangular tone at -6 dBFS
  std::vector<std::string> target_misses;

  for (int hann = 0; hann < 2; ++hann) {
    std::printf("Range FFT SQNR of X_k 2^e_k against float64, N = %u, %s window, %d tones per cell, "
                "minimum / median in dB\n\n",
                kPoints, hann ? "Hann" : "rectangular", kTonesPerCell);
    std::printf("%8s  %15s  %15s  %15s  %12s\n", "level", "bin-centred", "within 0.05", "random f", "aligned min");
    for (double level : levels) {
      std::printf("%5.0f dB", level);
      double aligned = 1e9;
      for (Placement placement : placements) {
        const Cell cell = run_cell(level, placement, hann, kTonesPerCell, random);
        aligned = std::min(aligned, minimum(cell.aligned));
        std::printf("  %6.1f / %6.1f", minimum(cell.figures), percentile(cell.figures, 0.5));
        if (!hann && level == -6.0) {
          target_figures.insert(target_figures.end(), cell.figures.begin(), cell.figures.end());
          target_misses.insert(target_misses.end(), cell.misses.begin(), cell.misses.end());
        }
      }
      std::printf("  %12.1f\n", aligned);
    }
    std::printf("\n");
  }

  // A larger draw at the target level, a third of each placement
  std::vector<double> figures, aligned;
  std::vector<std::string> misses;
  for (Placement placement : placements) {
    const Cell cell = run_cell(-6.0, placement, false, 1000, random);
    figures.insert(figures.end(), cell.figures.begin(), cell.figures.end());
    aligned.insert(aligned.end(), cell.aligned.begin(), cell.aligned.end());
    misses.insert(misses.end(), cell.misses.begin(), cell.misses.end());
  }
  auto count_below = [](const std::vector<double>& values) {
    return std::count_if(values.begin(), values.end(), [](double f) { return f < kTarget; });
  };
  std::printf("-6 dBFS, rectangular, %zu more tones: minimum %.2f dB, 1st percentile %.2f dB, median %.2f dB, "
              "%ld below %.0f dB\n",
              figures.size(), minimum(figures), percentile(figures, 0.01), percentile(figures, 0.5),
              long(count_below(figures)), kTarget);
  std::printf("The same tones aligned to E: minimum %.2f dB, median %.2f dB, %ld below %.0f dB\n", minimum(aligned),
              percentile(aligned, 0.5), long(count_below(aligned)), kTarget);
  target_figures.insert(target_figures.end(), figures.begin(), figures.end());
  target_misses.insert(target_misses.end(), misses.begin(), misses.end());
  if (!target_misses.empty()) std::printf("\nTones below %.0f dB at -6 dBFS, rectangular\n", kTarget);
  for (const std::string& line : target_misses) std::printf("%s\n", line.c_str());

  const long below = long(count_below(target_figures));
  std::printf("\n");
  if (below == 0) {
    std::printf("SQNR at -6 dBFS, rectangular: minimum %.2f dB, median %.2f dB over %zu tones, meets the %.0f dB target\n",
                minimum(target_figures), percentile(target_figures, 0.5), target_figures.size(), kTarget);
    return 0;
  }
  std::printf("SQNR at -6 dBFS, rectangular: minimum %.2f dB, median %.2f dB over %zu tones, %ld below the %.0f dB "
              "target, so the target is missed and the sweep exits with status 1\n",
              minimum(target_figures), percentile(target_figures, 0.5), target_figures.size(), below, kTarget);
  return 1;
}
