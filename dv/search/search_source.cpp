// Search-tap signal at 4 kS/s

#include "search_source.h"

#include <algorithm>
#include <cmath>

namespace search {

namespace {

constexpr double kTwoPi = 6.283185307179586476925;

int16_t limit(double value, uint64_t& clipped) {
  double rounded = std::nearbyint(value);
  if (rounded > kTapMax) {
    rounded = kTapMax;
    ++clipped;
  } else if (rounded < -kTapMax) {
    rounded = -kTapMax;
    ++clipped;
  }
  return static_cast<int16_t>(rounded);
}

}  // namespace

TapSource::TapSource(uint64_t seed, double noise_rms)
    : rng_(seed ^ 0x7365617263680000ULL), noise_rms_(noise_rms) {}

double TapSource::amplitude(double esn0_db, double symbol_rate, double noise_rms) {
  // Es/N0 = A^2 Ts / N0, with N0 = 2 sigma^2 / fs for complex noise of sigma per rail
  const double ratio = std::pow(10.0, esn0_db / 10.0);
  return std::sqrt(ratio * 2.0 * noise_rms * noise_rms * symbol_rate / kTapRate);
}

void TapSource::add_burst(const TapBurst& burst) {
  Active active;
  active.burst = burst;
  active.amplitude = amplitude(burst.esn0_db, burst.symbol_rate, noise_rms_);
  active.end = burst.start + static_cast<double>(burst.bits.size()) * kTapRate / burst.symbol_rate;
  bursts_.push_back(active);
}

void TapSource::next(int16_t& i, int16_t& q) {
  const double n = static_cast<double>(index_);
  double re = noise_rms_ * rng_.normal();
  double im = noise_rms_ * rng_.normal();
  for (const Active& active : bursts_) {
    if (n < active.burst.start || n >= active.end) continue;
    const size_t symbol = static_cast<size_t>(
        std::floor((n - active.burst.start) * active.burst.symbol_rate / kTapRate));
    if (symbol >= active.burst.bits.size()) continue;
    const double sign = active.burst.bits[symbol] ? -1.0 : 1.0;
    const double angle = kTwoPi * active.burst.carrier_hz * n / kTapRate + active.burst.phase;
    re += sign * active.amplitude * std::cos(angle);
    im += sign * active.amplitude * std::sin(angle);
  }
  // Forget bursts that have ended
  bursts_.erase(std::remove_if(bursts_.begin(), bursts_.end(),
                               [n](const Active& active) { return n >= active.end; }),
                bursts_.end());
  i = limit(re, clipped_);
  q = limit(im, clipped_);
  ++index_;
}

std::vector<uint8_t> burst_symbols(wr::Rng& rng, int payload_bytes) {
  wr::Frame frame;
  frame.node = static_cast<uint8_t>(rng.range(0, 255));
  frame.payload.resize(payload_bytes);
  for (auto& byte : frame.payload) byte = static_cast<uint8_t>(rng.range(0, 255));
  const uint32_t sync_word = static_cast<uint32_t>(rng.next());
  return wr::burst_bits(sync_word, frame);
}

}  // namespace search
