// Burst generator

#pragma once

#include <cmath>
#include <cstdint>
#include <vector>

#include "wr_air.h"
#include "wr_rng.h"

namespace wr {

constexpr double kSampleRate = 1.024e6;
constexpr double kChannelSpacing = 32.0e3;
constexpr double kChannelRate = 64.0e3;
constexpr int kChannels = 32;
constexpr int kRates = 6;
constexpr int kAdcMax = 2047;

inline double symbol_rate(int rate) { return 31.25 * static_cast<double>(1 << rate); }

// Odd-stacked channel grid
inline double channel_centre(int channel) {
  const int k = channel < kChannels / 2 ? channel : channel - kChannels;
  return (static_cast<double>(k) + 0.5) * kChannelSpacing;
}

// NCO word at the channel rate for a frequency in Hz, two's complement
uint32_t nco_word(double hz);
double nco_hz(uint32_t word);

struct BurstSpec {
  int channel = 0;
  int rate = 5;
  double start = 0.0;  // air time of the first symbol, s
  uint32_t sync_word = 0;
  Frame frame;
  double esn0_db = 20.0;
  double amplitude = 0.0;  // LSB; taken from esn0_db and the noise when zero
  double carrier_hz = 0.0;  // offset from the channel centre
  double carrier_drift = 0.0;  // Hz/s
  double clock_ppm = 0.0;
  double clock_drift = 0.0;  // ppm/s
  double phase = 0.0;  // rad

  // Antenna B sees the same node, carrier and symbol clock with its own level and phase
  bool on_a = true;
  bool on_b = false;
  double esn0_b_db = 20.0;  // at the start of the burst, against B's own noise
  double amplitude_b = 0.0;  // LSB; taken from esn0_b_db and B's noise when zero
  double phase_b = 0.0;  // rad, at the start of the burst
  double rotation_hz = 0.0;  // B's phase turns against A's at this rate
  double fade_db = 0.0;  // change of B's level from the start to the end of the burst
};

// B's Es/N0 at an air time inside the burst, fade included
double esn0_b_at(const BurstSpec& burst, double time);
// B's Es/N0 as the linear mean over the burst up to a time, in dB
double esn0_b_mean_db(const BurstSpec& burst, double time);

// Es/N0 of two antennas combined by maximal ratio, as linear ratios added
inline double combined_esn0_db(double a_db, double b_db) {
  return 10.0 * std::log10(std::pow(10.0, a_db / 10.0) + std::pow(10.0, b_db / 10.0));
}

// Density that another signal puts within half a burst's symbol rate of the burst's carrier, over the
// noise density of the same antenna. Square-pulse BPSK spreads over the whole sample rate, while a
// carrier counts only inside the band.
double in_band_ratio(double level_db, int rate, bool modulated, double offset_hz, int burst_rate);

struct InterfererSpec {
  int channel = 0;
  double offset_hz = 0.0;
  int rate = 0;
  bool modulated = true;
  double esn0_db = 40.0;  // level, as for a burst at this rate
  double start = 0.0;
  double stop = 1.0e9;
  int antenna = 0;  // 0 A, 1 B, 2 both
};

struct DcStep {
  double time = 0.0;
  double i = 0.0;
  double q = 0.0;
};

struct Sample {
  int16_t i = 0;
  int16_t q = 0;
};

class BurstGenerator {
 public:
  explicit BurstGenerator(uint64_t seed = 1, double noise_rms = 0.0, int antenna = 0);

  void reseed(uint64_t seed) {
    seed_ = seed;
    noise_rng_.reseed(seed ^ 0x6e6f697365ULL);
  }
  void set_noise(double rms) { noise_rms_ = rms; }
  double noise() const { return noise_rms_; }
  void set_dc(double i, double q) { dc_steps_.push_back({0.0, i, q}); }
  void add_dc_step(const DcStep& step) { dc_steps_.push_back(step); }
  void add_burst(BurstSpec burst);
  void add_interferer(const InterfererSpec& interferer);

  // Amplitude of a burst at this Es/N0 against the configured noise
  double amplitude_for(double esn0_db, int rate) const;

  // Next IQ sample at 1.024 MS/s, quantised to 12 bits
  Sample next();

  // Ideal complex value before noise and quantisation, for self checks
  void ideal(double time, double& i, double& q) const;

  uint64_t sample_index() const { return index_; }
  double time() const { return static_cast<double>(index_) / kSampleRate; }
  uint64_t clipped() const { return clipped_; }  // samples with I or Q at the 12-bit limit
  int antenna() const { return antenna_; }
  const std::vector<BurstSpec>& bursts() const { return bursts_; }

  // Air time at which a symbol boundary of the burst falls (symbol 0 starts at 0)
  static double boundary_time(const BurstSpec& burst, double symbol);
  static double sync_end_time(const BurstSpec& burst) {
    return boundary_time(burst, kPreambleSymbols);
  }
  static double end_time(const BurstSpec& burst) {
    return boundary_time(burst, burst_symbols(static_cast<int>(burst.frame.payload.size())));
  }

  // Carrier offset from the channel centre at an air time
  static double carrier_at(const BurstSpec& burst, double time) {
    return burst.carrier_hz + burst.carrier_drift * (time - burst.start);
  }

 private:
  struct Active {
    BurstSpec spec;
    std::vector<uint8_t> bits;
    double end = 0.0;
  };

  void add_component(double time, const Active& burst, double& i, double& q) const;
  void add_interference(double time, double& i, double& q) const;

  Rng noise_rng_;
  uint64_t seed_ = 1;
  int antenna_ = 0;
  double noise_rms_ = 0.0;
  std::vector<DcStep> dc_steps_;
  std::vector<BurstSpec> bursts_;
  std::vector<Active> pending_;
  std::vector<Active> active_;
  std::vector<InterfererSpec> interferers_;
  uint64_t index_ = 0;
  uint64_t clipped_ = 0;
  bool sorted_ = true;
};

}  // namespace wr
