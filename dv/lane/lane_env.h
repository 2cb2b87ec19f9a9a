// Tracking-tap generator and sync correlator

#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <vector>

#include "../ddc/ddc_tables.h"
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

// AGC step as the tap sees it: from burst symbol `symbol` on, the stream carries
// `steps` more 0.5 dB gain steps than at the burst start
struct GainStep {
  double symbol = 0.0;
  int steps = 0;
};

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
  bool tap_filter = false;       // pass the signal through the DDC's halfbands
  int rate = 5;                  // symbol rate code, which picks the halfbands
  int gain_code = 64;            // AGC gain at the burst start, in 0.5 dB steps
  std::vector<GainStep> gain_steps;  // in time order
  double fall_db = 0.0;          // signal falls by this much, linear in dB, over the burst
};

// Amplitude ratio of a number of 0.5 dB steps
inline double step_amplitude(int steps) { return std::pow(10.0, steps / 40.0); }

// Step response of the DDC's halfband cascade for a symbol rate, at 64 kS/s.
// The rate-r tap takes stages 1 to 7 - r, each halving the rate, so a tap sample
// spans 2^(7 - r) input samples.
class TapResponse {
 public:
  explicit TapResponse(int rate) {
    stages_ = kDdcStages - std::min(rate, 5);
    std::vector<double> response(1, 1.0);
    for (int stage = 0; stage < stages_; ++stage) {
      const int length = kDdcLength[stage];
      const int pairs = (length - 3) / 4 + 1;
      std::vector<double> taps(length, 0.0);
      for (int k = 0; k < pairs; ++k) {
        taps[2 * k] = taps[length - 1 - 2 * k] = kDdcTerms[stage][k] / 65536.0;
      }
      taps[(length - 1) / 2] = 0.5;
      // Spread the stage's taps to the input rate and add it to the cascade
      const int spacing = 1 << stage;
      std::vector<double> next(response.size() + (length - 1) * spacing, 0.0);
      for (size_t i = 0; i < response.size(); ++i) {
        for (int k = 0; k < length; ++k) {
          next[i + size_t(k) * spacing] += response[i] * taps[k];
        }
      }
      response.swap(next);
    }
    // Keep the cumulative sum at unit gain
    double total = 0.0;
    for (double value : response) {
      total += value;
    }
    cumulative_.resize(response.size());
    double sum = 0.0;
    for (size_t i = 0; i < response.size(); ++i) {
      sum += response[i] / total;
      cumulative_[i] = sum;
    }
    centre_ = int(response.size() - 1) / 2;
  }

  int decimation() const { return 1 << stages_; }
  int centre() const { return centre_; }

  // Share of the response on taps 0 to index
  double below(int index) const {
    if (index < 0) {
      return 0.0;
    }
    return cumulative_[std::min<size_t>(size_t(index), cumulative_.size() - 1)];
  }

 private:
  int stages_ = 0;
  int centre_ = 0;
  std::vector<double> cumulative_;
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
    response_ = link.tap_filter ? std::make_shared<TapResponse>(link.rate) : nullptr;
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
    if (response_ && !(link_.fade_enable && t >= link_.fade_symbol)) {
      on = true;
    }
    if (on) {
      double value = response_ ? filtered(n, symbol) : (bits_[symbol] ? -amplitude_ : amplitude_);
      if (link_.fall_db != 0.0) {
        value *= fall_amplitude(t);
      }
      const double theta =
          2.0 * M_PI * (link_.phase + link_.freq_cycles * double(int64_t(n) - int64_t(burst_sample_)));
      i += value * std::cos(theta);
      q += value * std::sin(theta);
    }
    if (!link_.gain_steps.empty()) {
      const double gain = stream_gain(n);
      i *= gain;
      q *= gain;
    }
    xi = clamp16(i);
    xq = clamp16(q);
  }

  int length() const { return int(bits_.size()); }

  // Signal amplitude against its start at burst time t, in symbols
  double fall_amplitude(double t) const {
    const double share = std::min(1.0, std::max(0.0, t / std::max(1.0, double(bits_.size()))));
    return std::pow(10.0, -link_.fall_db * share / 20.0);
  }

  // AGC gain code in force at sample n, switching at the step's own sample
  int gain_code(uint64_t n) const { return gain_code_at(double(n)); }

  // The same at any point of the stream, in samples
  int gain_code_at(double position) const {
    int steps = 0;
    for (const auto& step : link_.gain_steps) {
      if (position >= sample_of(step.symbol)) {
        steps = step.steps;
      }
    }
    return link_.gain_code + steps;
  }

 private:
  // Tap sample of a burst time, as a real number
  double sample_of(double time) const {
    return time * kSamplesPerSymbol / (1.0 + link_.clock_ppm * 1e-6) - link_.timing_phase +
           double(burst_sample_);
  }

  // Amplitude gain of the stream at sample n against the burst start. Through the
  // halfbands each step spreads over the filter's step response.
  double stream_gain(uint64_t n) const {
    double gain = 1.0;
    int steps = 0;
    for (const auto& step : link_.gain_steps) {
      const double offset = sample_of(step.symbol) - double(n);
      double share = offset <= 0.0 ? 1.0 : 0.0;
      if (response_) {
        const int decimation = response_->decimation();
        share = response_->below(response_->centre() - int(std::ceil(offset * decimation)));
      }
      gain += (step_amplitude(step.steps) - step_amplitude(steps)) * share;
      steps = step.steps;
    }
    return gain;
  }

  double level(int symbol) const {
    if (symbol < 0 || symbol >= int(bits_.size())) {
      return 0.0;
    }
    return bits_[symbol] ? -amplitude_ : amplitude_;
  }

  // The symbol stream through the halfbands, centred on sample n. The response spans
  // under a symbol, so it reaches at most the symbols on either side. The carrier is
  // applied afterwards, which the symmetric response makes exact to first order.
  double filtered(uint64_t n, int symbol) const {
    const double here = double(n);
    const int decimation = response_->decimation();
    const int centre = response_->centre();
    const double before = (sample_of(symbol) - here) * decimation;
    const double after = (sample_of(symbol + 1) - here) * decimation;
    const double next_share = response_->below(centre - int(std::ceil(after)));
    const double last_share = 1.0 - response_->below(centre - int(std::ceil(before)));
    return level(symbol) * (1.0 - next_share - last_share) + level(symbol + 1) * next_share +
           level(symbol - 1) * last_share;
  }

  static int clamp16(double v) {
    const long r = std::lround(v);
    return int(std::min(32767L, std::max(-32768L, r)));
  }

  Link link_;
  std::vector<uint8_t> bits_;
  uint64_t burst_sample_ = 0;
  double amplitude_ = 0.0;
  std::shared_ptr<TapResponse> response_;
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
