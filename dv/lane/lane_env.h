// Tracking-tap generator and sync correlator

#pragma once

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "lane_model.h"

namespace lane {

// Reproducible random numbers (xoshiro256** seeded through splitmix64)
class Random {
 public:
  explicit Random(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) {
    uint64_t x = seed;
    for (auto& word : state_) {
      x += 0x9e3779b97f4a7c15ULL;
      uint64_t z = x;
      z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
      z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
      word = z ^ (z >> 31);
    }
    spare_valid_ = false;
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t t = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= t;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  double uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }
  double uniform(double low, double high) { return low + (high - low) * uniform(); }
  int range(int low, int high) { return low + int(next() % uint64_t(high - low + 1)); }
  bool coin() { return (next() >> 63) != 0; }

  double gauss() {
    if (spare_valid_) {
      spare_valid_ = false;
      return spare_;
    }
    double u = 0.0;
    double v = 0.0;
    double s = 0.0;
    do {
      u = uniform(-1.0, 1.0);
      v = uniform(-1.0, 1.0);
      s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    const double scale = std::sqrt(-2.0 * std::log(s) / s);
    spare_ = v * scale;
    spare_valid_ = true;
    return u * scale;
  }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
  uint64_t state_[4] = {};
  double spare_ = 0.0;
  bool spare_valid_ = false;
};

// Air format of a burst, as bits
constexpr int kCarrierSymbols = 64;
constexpr int kAlternatingSymbols = 32;
constexpr int kSyncSymbols = 32;
constexpr int kSyncStart = kCarrierSymbols + kAlternatingSymbols;
constexpr int kSyncEnd = kSyncStart + kSyncSymbols;

inline int coded_symbols(int payload_bytes) { return 2 * (16 + 8 * payload_bytes + 32 + 6); }

inline std::vector<uint8_t> burst_bits(uint32_t sync_word, const std::vector<uint8_t>& coded) {
  std::vector<uint8_t> bits(kCarrierSymbols, 0);
  for (int i = 0; i < kAlternatingSymbols; ++i) {
    bits.push_back((i & 1) == 0 ? 1 : 0);
  }
  for (int i = 31; i >= 0; --i) {
    bits.push_back((sync_word >> i) & 1);
  }
  bits.insert(bits.end(), coded.begin(), coded.end());
  return bits;
}

// Tracking tap of one channel: a burst at 16 samples per symbol with a residual
// carrier offset, a symbol clock offset, a random phase and AWGN
struct Link {
  double esn0_db = 7.8;
  double noise_rms = 600.0;      // per rail
  double freq_cycles = 0.0;      // residual carrier, cycles per tap sample
  double phase = 0.0;            // carrier phase at the burst start, cycles
  double clock_ppm = 0.0;        // symbol clock offset
  double timing_phase = 0.0;     // burst start inside the first sample, in samples
  double gain = 1.0;             // signal gain, on top of the Es/N0
  bool fade_enable = false;
  double fade_symbol = 0.0;      // burst symbol at which the signal disappears
};

class Generator {
 public:
  Generator() = default;

  void start(const Link& link, const std::vector<uint8_t>& bits, uint64_t burst_sample,
             uint64_t seed) {
    link_ = link;
    bits_ = bits;
    burst_sample_ = burst_sample;
    noise_.reseed(seed);
    const double noise_power = 2.0 * link.noise_rms * link.noise_rms;
    const double esn0 = std::pow(10.0, link.esn0_db / 10.0);
    amplitude_ = link.gain * std::sqrt(esn0 * noise_power / kSamplesPerSymbol);
  }

  // Burst time of sample n, in symbols (negative before the burst)
  double burst_time(uint64_t n) const {
    return (double(int64_t(n) - int64_t(burst_sample_)) + link_.timing_phase) *
           (1.0 + link_.clock_ppm * 1e-6) / kSamplesPerSymbol;
  }

  int symbol_at(uint64_t n) const { return int(std::floor(burst_time(n))); }

  // Sample n of the stream as 16-bit I and Q
  void sample(uint64_t n, int& xi, int& xq) {
    double i = link_.noise_rms * noise_.gauss();
    double q = link_.noise_rms * noise_.gauss();
    const double t = burst_time(n);
    const int symbol = int(std::floor(t));
    bool on = symbol >= 0 && symbol < int(bits_.size());
    if (link_.fade_enable && t >= link_.fade_symbol) {
      on = false;
    }
    if (on) {
      const double value = bits_[symbol] ? -amplitude_ : amplitude_;
      const double theta =
          2.0 * M_PI * (link_.phase + link_.freq_cycles * double(int64_t(n) - int64_t(burst_sample_)));
      i += value * std::cos(theta);
      q += value * std::sin(theta);
    }
    xi = clamp16(i);
    xq = clamp16(q);
  }

  int length() const { return int(bits_.size()); }

 private:
  static int clamp16(double v) {
    const long r = std::lround(v);
    return int(std::min(32767L, std::max(-32768L, r)));
  }

  Link link_;
  std::vector<uint8_t> bits_;
  uint64_t burst_sample_ = 0;
  double amplitude_ = 0.0;
  Random noise_;
};

// Sliding sync-word correlator in both polarities
class Correlator {
 public:
  void reset() {
    history_ = 0;
    count_ = 0;
  }

  // Push a hard decision (true for bit 1); returns +1 on sync, -1 on inverted sync
  int push(bool bit, uint32_t sync_word, int tolerance) {
    history_ = (history_ << 1) | (bit ? 1u : 0u);
    if (count_ < 32) {
      ++count_;
    }
    if (count_ < 32) {
      return 0;
    }
    const int distance = __builtin_popcount(history_ ^ sync_word);
    if (distance <= tolerance) {
      return 1;
    }
    if (distance >= 32 - tolerance) {
      return -1;
    }
    return 0;
  }

 private:
  uint32_t history_ = 0;
  int count_ = 0;
};

// Offset range of the residual carrier for a symbol rate: 0.25 bin RMS of the
// search, bin = 4,000 / N Hz, as cycles per tap sample
inline double window_points(int rate) {
  static const int points[6] = {2048, 2048, 1024, 512, 256, 128};
  return points[std::min(rate, 5)];
}

inline double symbol_rate(int rate) { return 31.25 * double(1 << std::min(rate, 5)); }

inline double bin_cycles(int rate) {
  return (4000.0 / window_points(rate)) / (kSamplesPerSymbol * symbol_rate(rate));
}

// Symbols from the end of the detecting window to the first TIMING slot:
// the hit is applied 512 frames (8 ms) after the window's last frame
inline double apply_symbols(int rate) { return 0.008 * symbol_rate(rate); }

}  // namespace lane
