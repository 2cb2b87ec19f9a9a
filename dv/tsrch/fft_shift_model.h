// Lane shifts of a combined search hit

#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <vector>

namespace fftshift {

constexpr int kSettleSamples = 24;
constexpr int kScaleReset = 2;
constexpr int kScaleMax = 7;
constexpr int kQuantLimit = 7;
constexpr int kLoadShift = 10;
constexpr int kBinLimit = 1 << 15;
constexpr int kShiftLimit = 31;

inline int leading_one(uint64_t value) {
  int position = 0;
  while (value >> (position + 1)) {
    ++position;
  }
  return position;
}

// Search buffer quantizer of one lane: 4-bit I and Q with a scale that moves at hop ends
class Quantizer {
 public:
  explicit Quantizer(int hop) : hop_(hop) {}

  // Quantize one 16-bit search sample, and move the scale at the end of its hop
  std::complex<int> take(int xi, int xq) {
    const std::complex<int> q(quantize(xi), quantize(xq));
    const bool settling = count_ < kSettleSamples;
    ++count_;
    if (settling) {
      return q;
    }
    level_ += std::abs(q.real()) + std::abs(q.imag());
    if (++in_hop_ == hop_) {
      if (level_ > 5 * hop_) {
        scale_ = std::min(kScaleMax, scale_ + 1);
      } else if (level_ < 2 * hop_) {
        scale_ = std::max(0, scale_ - 1);
      }
      level_ = 0;
      in_hop_ = 0;
    }
    return q;
  }

  int scale() const { return scale_; }
  bool settled() const { return count_ >= kSettleSamples; }

 private:
  // Round half up after the shift, limited to +/-7
  int quantize(int x) const {
    const int shift = scale_ + 3;
    const int value = int(std::floor((double(x) + std::ldexp(0.5, shift)) / std::ldexp(1.0, shift)));
    return std::max(-kQuantLimit, std::min(kQuantLimit, value));
  }

  int hop_;
  int scale_ = kScaleReset;
  int count_ = 0;
  int in_hop_ = 0;
  int level_ = 0;
};

// One lane's window as the transform takes it: N quantized samples and the scales of its hops
struct LaneWindow {
  std::vector<std::complex<int>> samples;
  int scale_first = kScaleReset;
  int scale_second = kScaleReset;
};

struct LaneResult {
  int exponent = 0;
  int64_t total = 0;        // S, the power over the bins in range
  int64_t floor_total = 0;  // S', without the peak of P and its neighbours in range
  int level = 0;            // L
  double floor_tap = 0.0;   // S' / C' in tap LSBs squared
};

struct Result {
  int weighted = 0;
  std::array<int, 2> shift{};
  std::array<LaneResult, 2> lanes{};
  int peak = 0;
  int floor_count = 0;
};

// Bins of one lane at a block exponent that keeps every rail inside 16 bits. The transform
// itself is in floating point, so a bin can differ from the unit's by its rounding.
inline std::vector<std::complex<int64_t>> lane_bins(const LaneWindow& window, int& exponent) {
  const size_t points = window.samples.size();
  const int low = std::min(window.scale_first, window.scale_second);
  std::vector<std::complex<double>> spectrum(points);
  for (size_t k = 0; k < points; ++k) {
    std::complex<double> sum = 0.0;
    for (size_t n = 0; n < points; ++n) {
      const int scale = n < points / 2 ? window.scale_first : window.scale_second;
      const std::complex<double> value(window.samples[n].real(), window.samples[n].imag());
      const double angle = -2.0 * M_PI * double((k * n) % points) / double(points);
      sum += value * std::ldexp(1.0, scale - low) * std::polar(1.0, angle);
    }
    spectrum[k] = sum;
  }
  double largest = 0.0;
  for (const auto& bin : spectrum) {
    largest = std::max({largest, std::fabs(bin.real()), std::fabs(bin.imag())});
  }
  int stages = 0;
  while (std::ldexp(largest, kLoadShift - stages) >= kBinLimit - 1) {
    ++stages;
  }
  exponent = low + stages;
  std::vector<std::complex<int64_t>> bins(points);
  for (size_t k = 0; k < points; ++k) {
    bins[k] = {std::llround(std::ldexp(spectrum[k].real(), kLoadShift - stages)),
               std::llround(std::ldexp(spectrum[k].imag(), kLoadShift - stages))};
  }
  return bins;
}

// L = 2 e + m - [D' < C' x 2^(31 - c)], with S' taken as 1 when it is 0
inline int lane_level(int exponent, int64_t floor_total, int floor_count) {
  const uint64_t total = uint64_t(std::max<int64_t>(floor_total, 1));
  const int m = leading_one(total);
  const uint64_t aligned = m <= 31 ? total << (31 - m) : total >> (m - 31);
  int below = 0;
  if (floor_count > 0) {
    const int c = leading_one(uint64_t(floor_count));
    below = aligned < (uint64_t(floor_count) << (31 - c)) ? 1 : 0;
  }
  return 2 * exponent + m - below;
}

// Shifts of a combined window with both lanes present, for a search range in units of
// 4,000 / 2,048 Hz
inline Result window_shifts(const std::array<LaneWindow, 2>& windows, int search_range) {
  Result result;
  const size_t points = windows[0].samples.size();
  const int log2_points = leading_one(points);
  const int reach = search_range >> (11 - log2_points);
  std::vector<bool> in_range(points);
  int count = 0;
  for (size_t k = 0; k < points; ++k) {
    const int index = k < points / 2 ? int(k) : int(k) - int(points);
    in_range[k] = std::abs(index) <= reach;
    count += in_range[k];
  }

  // Lane powers and their sums over the range
  std::array<std::vector<int64_t>, 2> power;
  for (int lane = 0; lane < 2; ++lane) {
    LaneResult& out = result.lanes[size_t(lane)];
    const auto bins = lane_bins(windows[size_t(lane)], out.exponent);
    power[size_t(lane)].resize(points);
    for (size_t k = 0; k < points; ++k) {
      const int64_t p = bins[k].real() * bins[k].real() + bins[k].imag() * bins[k].imag();
      power[size_t(lane)][k] = p;
      if (in_range[k]) {
        out.total += p;
      }
    }
    if (out.total > 0) {
      result.weighted |= 1 << lane;
    }
  }

  // Peak of the weighted power P, the lowest bin on a tie
  double best = -1.0;
  for (size_t k = 0; k < points; ++k) {
    if (!in_range[k]) {
      continue;
    }
    double p = 0.0;
    for (int lane = 0; lane < 2; ++lane) {
      if (result.weighted & (1 << lane)) {
        p += double(power[size_t(lane)][k]) * count / double(result.lanes[size_t(lane)].total);
      }
    }
    if (p > best) {
      best = p;
      result.peak = int(k);
    }
  }
  std::vector<size_t> excluded = {size_t(result.peak)};
  for (const size_t k : {(size_t(result.peak) + points - 1) % points, (size_t(result.peak) + 1) % points}) {
    if (in_range[k]) {
      excluded.push_back(k);
    }
  }
  result.floor_count = count - int(excluded.size());

  // Levels from the floors without those bins
  int lowest = 1 << 20;
  for (int lane = 0; lane < 2; ++lane) {
    LaneResult& out = result.lanes[size_t(lane)];
    if (!(result.weighted & (1 << lane))) {
      continue;
    }
    out.floor_total = out.total;
    for (const size_t k : excluded) {
      out.floor_total -= power[size_t(lane)][k];
    }
    out.level = lane_level(out.exponent, out.floor_total, result.floor_count);
    out.floor_tap = std::ldexp(double(out.floor_total) / std::max(1, result.floor_count),
                               2 * (out.exponent - 7));
    lowest = std::min(lowest, out.level);
  }
  for (int lane = 0; lane < 2; ++lane) {
    if (result.weighted == 3) {
      result.shift[size_t(lane)] = std::min(kShiftLimit, result.lanes[size_t(lane)].level - lowest);
    }
  }
  return result;
}

}  // namespace fftshift
