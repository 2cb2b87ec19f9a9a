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
constexpr int64_t kPowerLimit = (int64_t(1) << 32) - 1;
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

// A lane's detecting window from a restart at scale 2: window `index` (0 for the first) of
// `points` samples, with the search tap's 16-bit samples from tap(sample), sample 1 being the
// restart's own
template <class Tap>
LaneWindow search_window(int points, int index, Tap tap) {
  const int hop = points / 2;
  const int last = kSettleSamples + points + index * hop;
  const int first_of_window = last - points + 1;
  Quantizer quantizer(hop);
  LaneWindow window;
  for (int sample = 1; sample <= last; ++sample) {
    if (sample == first_of_window) {
      window.scale_first = quantizer.scale();
    } else if (sample == first_of_window + hop) {
      window.scale_second = quantizer.scale();
    }
    const std::complex<int> x = tap(sample, last);
    const std::complex<int> q = quantizer.take(x.real(), x.imag());
    if (sample >= first_of_window) {
      window.samples.push_back(q);
    }
  }
  return window;
}

inline int clamp16(double value) {
  return int(std::min(32767L, std::max(-32768L, std::lround(value))));
}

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

// Twiddle table entry j (0 to 256): round(32,768 cos) and round(32,768 sin) of 2 pi j / 2,048,
// rounded half up and limited to 32,767
inline std::array<int64_t, 2> twiddle_entry(int j) {
  const double angle = 2.0 * M_PI * j / 2048.0;
  const auto entry = [](double value) {
    return std::min<int64_t>(32767, int64_t(std::floor(32768.0 * value + 0.5)));
  };
  return {entry(std::cos(angle)), entry(std::sin(angle))};
}

// W = exp(-j 2 pi k / 2,048) for k = 0 to 1,023, folded from the table's eighth of the circle.
// The fold carries the limit of 32,767 to -32,767 as well.
inline std::complex<int64_t> twiddle(int k) {
  int64_t c = 0;
  int64_t s = 0;
  if (k <= 256) {
    const auto t = twiddle_entry(k);
    c = t[0];
    s = t[1];
  } else if (k <= 512) {
    const auto t = twiddle_entry(512 - k);
    c = t[1];
    s = t[0];
  } else if (k <= 768) {
    const auto t = twiddle_entry(k - 512);
    c = -t[1];
    s = t[0];
  } else {
    const auto t = twiddle_entry(1024 - k);
    c = -t[0];
    s = t[1];
  }
  return {c, -s};
}

inline int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

// Shift right by sh, rounding half to even
inline int64_t round_even(int64_t value, int shift) {
  if (shift == 0) {
    return value;
  }
  int64_t quotient = floor_shift(value, shift);
  const int64_t rest = value - (quotient << shift);
  const int64_t half = int64_t(1) << (shift - 1);
  if (rest > half || (rest == half && (quotient & 1))) {
    ++quotient;
  }
  return quotient;
}

// Bins of one lane and its block exponent, by the butterflies of wr_fft: decimation in
// frequency, a stage shift of 0 to 2 from the largest |re| + |im| before each stage, sums
// rounded half to even and rotated differences rounded half up, bins in natural order
inline std::vector<std::complex<int64_t>> lane_bins(const LaneWindow& window, int& exponent) {
  const size_t points = window.samples.size();
  const int stages = leading_one(points);
  const int low = std::min(window.scale_first, window.scale_second);
  std::vector<std::complex<int64_t>> data(points);
  for (size_t n = 0; n < points; ++n) {
    const int scale = n < points / 2 ? window.scale_first : window.scale_second;
    const int shift = kLoadShift + scale - low;
    data[n] = {int64_t(window.samples[n].real()) << shift, int64_t(window.samples[n].imag()) << shift};
  }
  exponent = low;
  for (int stage = 0; stage < stages; ++stage) {
    int64_t level = 0;
    for (const auto& value : data) {
      level = std::max<int64_t>(level, std::llabs(value.real()) + std::llabs(value.imag()));
    }
    const int shift = level < (1 << 14) ? 0 : (level < (1 << 15) ? 1 : 2);
    exponent += shift;
    const size_t half = points >> (stage + 1);
    const int64_t round = int64_t(1) << (14 + shift);
    for (size_t a = 0; a < points; ++a) {
      if ((a / half) & 1) {
        continue;
      }
      const size_t b = a + half;
      const std::complex<int64_t> x = data[a];
      const std::complex<int64_t> y = data[b];
      const int64_t e = int64_t(a % half) << stage;
      const std::complex<int64_t> w = twiddle(int(e << (11 - stages)));
      const int64_t dr = x.real() - y.real();
      const int64_t di = x.imag() - y.imag();
      data[a] = {round_even(x.real() + y.real(), shift), round_even(x.imag() + y.imag(), shift)};
      data[b] = {floor_shift(dr * w.real() - di * w.imag() + round, 15 + shift),
                 floor_shift(dr * w.imag() + di * w.real() + round, 15 + shift)};
    }
  }
  std::vector<std::complex<int64_t>> bins(points);
  for (size_t k = 0; k < points; ++k) {
    size_t reversed = 0;
    for (int bit = 0; bit < stages; ++bit) {
      reversed |= ((k >> bit) & 1) << (stages - 1 - bit);
    }
    bins[k] = data[reversed];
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

// Weight of a lane's power in P: G, the top 24 bits of floor(C x 2^56 / D), and its shift,
// so that |X|^2 x G / 2^shift stands for 4,096 |X|^2 / (S / C)
inline void floor_weight(int64_t total, int count, int64_t& weight, int& shift) {
  const int m = leading_one(uint64_t(total));
  const uint64_t divisor = m <= 31 ? uint64_t(total) << (31 - m) : uint64_t(total) >> (m - 31);
  const unsigned __int128 quotient = (unsigned __int128)(uint64_t(count)) << 56;
  const uint64_t q = uint64_t(quotient / divisor);
  const int cut = leading_one(q) + 1 - 24;
  weight = int64_t(q >> cut);
  shift = 13 + m - cut;
}

// Shifts of a window, for a search range in units of 4,000 / 2,048 Hz. Lane 1 takes part only
// when it is active (a combined job with lane 1 present).
inline Result window_shifts(const std::array<LaneWindow, 2>& windows, int search_range,
                            bool lane1_active = true) {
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
    if (out.total > 0 && (lane == 0 || lane1_active)) {
      result.weighted |= 1 << lane;
    }
  }

  // Peak of the weighted power P, the lowest bin on a tie
  std::array<int64_t, 2> weight{};
  std::array<int, 2> weight_shift{};
  for (int lane = 0; lane < 2; ++lane) {
    if (result.weighted & (1 << lane)) {
      floor_weight(result.lanes[size_t(lane)].total, count, weight[size_t(lane)],
                   weight_shift[size_t(lane)]);
    }
  }
  int64_t best = -1;
  for (size_t k = 0; k < points; ++k) {
    if (!in_range[k]) {
      continue;
    }
    int64_t p = 0;
    for (int lane = 0; lane < 2; ++lane) {
      if (result.weighted & (1 << lane)) {
        p += (power[size_t(lane)][k] * weight[size_t(lane)]) >> weight_shift[size_t(lane)];
      }
    }
    p = std::min(p, kPowerLimit);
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
