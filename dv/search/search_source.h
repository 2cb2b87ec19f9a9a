// Search-tap signal at 4 kS/s

#pragma once

#include <cstdint>
#include <vector>

#include "wr_air.h"
#include "wr_rng.h"

namespace search {

constexpr double kTapRate = 4000.0;
constexpr int kTapMax = 32767;

// One BPSK burst as the search tap sees it: rectangular symbols at a carrier offset
struct TapBurst {
  double start = 0.0;          // sample index of the first symbol's start
  double symbol_rate = 62.5;   // symbols/s
  double esn0_db = 3.0;
  double carrier_hz = 0.0;     // offset from the channel centre
  double phase = 0.0;          // rad at sample 0
  std::vector<uint8_t> bits;   // one per symbol, bit 1 sent as phase 180 degrees
};

class TapSource {
 public:
  TapSource(uint64_t seed = 1, double noise_rms = 0.0);

  void set_noise(double rms) { noise_rms_ = rms; }
  double noise() const { return noise_rms_; }

  // Amplitude of a burst of this Es/N0 against noise of the given rms per rail
  static double amplitude(double esn0_db, double symbol_rate, double noise_rms);

  void add_burst(const TapBurst& burst);

  // Next sample, rounded and limited to 16 bits
  void next(int16_t& i, int16_t& q);

  uint64_t index() const { return index_; }
  uint64_t clipped() const { return clipped_; }

 private:
  struct Active {
    TapBurst burst;
    double amplitude = 0.0;
    double end = 0.0;
  };

  wr::Rng rng_;
  double noise_rms_ = 0.0;
  std::vector<Active> bursts_;
  uint64_t index_ = 0;
  uint64_t clipped_ = 0;
};

// Preamble and frame of a burst with random payload, one bit per symbol
std::vector<uint8_t> burst_symbols(wr::Rng& rng, int payload_bytes);

}  // namespace search
