// Burst generator

#include "wr_burst.h"

#include <algorithm>
#include <cmath>

namespace wr {

namespace {

constexpr double kTwoPi = 6.283185307179586476925;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

double symbol_phase(const BurstSpec& burst, double elapsed) {
  const double drifted = burst.clock_ppm * elapsed + 0.5 * burst.clock_drift * elapsed * elapsed;
  return symbol_rate(burst.rate) * (elapsed + 1.0e-6 * drifted);
}

int16_t quantise(double value, bool& clipped) {
  double rounded = std::nearbyint(value);
  if (rounded > kAdcMax) {
    rounded = kAdcMax;
    clipped = true;
  } else if (rounded < -kAdcMax - 1) {
    rounded = -kAdcMax - 1;
    clipped = true;
  }
  return static_cast<int16_t>(rounded);
}

}  // namespace

uint32_t nco_word(double hz) {
  const double word = std::nearbyint(hz / kChannelRate * 4294967296.0);
  return static_cast<uint32_t>(static_cast<int64_t>(word));
}

double nco_hz(uint32_t word) {
  return static_cast<double>(static_cast<int32_t>(word)) * kChannelRate / 4294967296.0;
}

double esn0_b_at(const BurstSpec& burst, double time) {
  const double length = BurstGenerator::end_time(burst) - burst.start;
  const double fraction = length > 0.0 ? std::clamp((time - burst.start) / length, 0.0, 1.0) : 0.0;
  return burst.esn0_b_db + burst.fade_db * fraction;
}

double in_band_ratio(double level_db, int rate, bool modulated, double offset_hz, int burst_rate) {
  const double ratio = std::pow(10.0, level_db / 10.0);
  const double length = kSampleRate / symbol_rate(rate);
  const double band = symbol_rate(burst_rate);
  auto wrap = [](double hz) { return hz - kSampleRate * std::floor(hz / kSampleRate + 0.5); };

  // A carrier's power spread over the band, with A^2 = ratio x 2 sigma^2 / length
  if (!modulated) return std::fabs(wrap(offset_hz)) <= band / 2.0 ? ratio * kSampleRate / (length * band) : 0.0;

  // Average sin^2(pi L f / fs) / sin^2(pi f / fs) of the square pulse over the band, a few points to
  // each of its nulls
  const int points = 16 * static_cast<int>(std::ceil(band / symbol_rate(rate))) + 64;
  double sum = 0.0;
  for (int point = 0; point < points; ++point) {
    const double frequency = wrap(offset_hz - band / 2.0 + band * (point + 0.5) / points);
    const double below = std::sin(kTwoPi * 0.5 * frequency / kSampleRate);
    const double above = std::sin(kTwoPi * 0.5 * length * frequency / kSampleRate);
    sum += std::fabs(below) < 1.0e-12 ? length * length : above * above / (below * below);
  }
  return ratio * sum / (points * length * length);
}

double esn0_b_mean_db(const BurstSpec& burst, double time) {
  // Average the linear Es/N0 of a fading antenna from the burst's start to the time
  constexpr int kPoints = 64;
  if (time <= burst.start || burst.fade_db == 0.0) return esn0_b_at(burst, time);
  double sum = 0.0;
  for (int point = 0; point < kPoints; ++point) {
    const double at = burst.start + (time - burst.start) * (point + 0.5) / kPoints;
    sum += std::pow(10.0, esn0_b_at(burst, at) / 10.0);
  }
  return 10.0 * std::log10(sum / kPoints);
}

BurstGenerator::BurstGenerator(uint64_t seed, double noise_rms, int antenna)
    : noise_rng_(seed ^ 0x6e6f697365ULL), seed_(seed), antenna_(antenna), noise_rms_(noise_rms) {}

double BurstGenerator::amplitude_for(double esn0_db, int rate) const {
  // Es/N0 = A^2 Ts / N0, with N0 = 2 sigma^2 / fs for complex noise of sigma per rail
  const double ratio = std::pow(10.0, esn0_db / 10.0);
  const double rms = noise_rms_ > 0.0 ? noise_rms_ : std::sqrt(1.0 / 12.0);
  return std::sqrt(ratio * 2.0 * rms * rms * symbol_rate(rate) / kSampleRate);
}

void BurstGenerator::add_burst(BurstSpec burst) {
  if (burst.amplitude <= 0.0) burst.amplitude = amplitude_for(burst.esn0_db, burst.rate);
  if (burst.amplitude_b <= 0.0) burst.amplitude_b = amplitude_for(burst.esn0_b_db, burst.rate);
  bursts_.push_back(burst);
  Active active;
  active.spec = burst;
  active.bits = burst_bits(burst.sync_word, burst.frame);
  active.end = end_time(burst);
  pending_.push_back(std::move(active));
  sorted_ = false;
}

void BurstGenerator::add_interferer(const InterfererSpec& interferer) {
  interferers_.push_back(interferer);
}

double BurstGenerator::boundary_time(const BurstSpec& burst, double symbol) {
  // Newton on the drifting symbol clock
  double elapsed = symbol / symbol_rate(burst.rate);
  for (int iteration = 0; iteration < 8; ++iteration) {
    const double error = symbol_phase(burst, elapsed) - symbol;
    const double slope =
        symbol_rate(burst.rate) *
        (1.0 + 1.0e-6 * (burst.clock_ppm + burst.clock_drift * elapsed));
    elapsed -= error / slope;
  }
  return burst.start + elapsed;
}

void BurstGenerator::add_component(double time, const Active& burst, double& i, double& q) const {
  const BurstSpec& spec = burst.spec;
  const double elapsed = time - spec.start;
  if (elapsed < 0.0 || time >= burst.end) return;
  const auto symbol = static_cast<size_t>(std::floor(symbol_phase(spec, elapsed)));
  if (symbol >= burst.bits.size()) return;
  const double sign = burst.bits[symbol] ? -1.0 : 1.0;
  const double frequency = channel_centre(spec.channel) + spec.carrier_hz;
  double angle = kTwoPi * (frequency * elapsed + 0.5 * spec.carrier_drift * elapsed * elapsed);
  double amplitude = spec.amplitude;

  // Antenna B: own phase, a turning relative phase and a fade in dB over the burst
  if (antenna_ == 1) {
    if (!spec.on_b) return;
    angle += spec.phase_b + kTwoPi * spec.rotation_hz * elapsed;
    amplitude = spec.amplitude_b * std::pow(10.0, spec.fade_db * elapsed / (burst.end - spec.start) / 20.0);
  } else {
    if (!spec.on_a) return;
    angle += spec.phase;
  }
  i += sign * amplitude * std::cos(angle);
  q += sign * amplitude * std::sin(angle);
}

void BurstGenerator::add_interference(double time, double& i, double& q) const {
  for (size_t n = 0; n < interferers_.size(); ++n) {
    const InterfererSpec& spec = interferers_[n];
    if (time < spec.start || time >= spec.stop) continue;
    if (spec.antenna != 2 && spec.antenna != antenna_) continue;
    const double amplitude = amplitude_for(spec.esn0_db, spec.rate);
    double sign = 1.0;
    if (spec.modulated) {
      const auto symbol = static_cast<uint64_t>(std::floor((time - spec.start) * symbol_rate(spec.rate)));
      sign = (mix(seed_ * 131 + n * 0x10001 + symbol) & 1u) ? -1.0 : 1.0;
    }
    const double angle = kTwoPi * (channel_centre(spec.channel) + spec.offset_hz) * time +
                         static_cast<double>(n);
    i += sign * amplitude * std::cos(angle);
    q += sign * amplitude * std::sin(angle);
  }
}

void BurstGenerator::ideal(double time, double& i, double& q) const {
  i = 0.0;
  q = 0.0;
  for (const Active& burst : pending_) add_component(time, burst, i, q);
  for (const Active& burst : active_) add_component(time, burst, i, q);
  add_interference(time, i, q);
}

Sample BurstGenerator::next() {
  if (!sorted_) {
    std::sort(pending_.begin(), pending_.end(),
              [](const Active& a, const Active& b) { return a.spec.start > b.spec.start; });
    std::stable_sort(dc_steps_.begin(), dc_steps_.end(),
                     [](const DcStep& a, const DcStep& b) { return a.time < b.time; });
    sorted_ = true;
  }
  const double now = time();

  // Move started bursts to the active list and retire finished ones
  while (!pending_.empty() && pending_.back().spec.start <= now) {
    active_.push_back(std::move(pending_.back()));
    pending_.pop_back();
  }
  active_.erase(std::remove_if(active_.begin(), active_.end(),
                               [now](const Active& burst) { return now >= burst.end; }),
                active_.end());

  // Sum the signals, DC and noise
  double i = 0.0;
  double q = 0.0;
  for (const Active& burst : active_) add_component(now, burst, i, q);
  add_interference(now, i, q);
  double dc_i = 0.0;
  double dc_q = 0.0;
  for (const DcStep& step : dc_steps_) {
    if (step.time > now) break;
    dc_i = step.i;
    dc_q = step.q;
  }
  i += dc_i;
  q += dc_q;
  if (noise_rms_ > 0.0) {
    i += noise_rms_ * noise_rng_.normal();
    q += noise_rms_ * noise_rng_.normal();
  }

  // Count a sample once when either rail clips
  ++index_;
  bool clipped = false;
  const Sample sample = {quantise(i, clipped), quantise(q, clipped)};
  if (clipped) ++clipped_;
  return sample;
}

}  // namespace wr
