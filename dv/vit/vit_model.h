// Reference Viterbi decoder for the wr_vit tests

#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "wr_air.h"
#include "wr_rng.h"

namespace vitref {

constexpr int kStates = 64;
constexpr int kWordSymbols = 8;
constexpr int kBufferWords = 288;
constexpr int kHeaderSteps = 64;
constexpr int kFrameOverheadSteps = 16 + 32 + 6;

inline int parity(unsigned value) { return __builtin_parity(value); }

// Correlation loss of a received soft value y against an expected bit
inline int64_t loss(int expected_bit, int soft) { return expected_bit ? soft : -soft; }

// Decode `steps` trellis steps. The state is the last six info bits, newest in
// bit 5; a step from state s with bit u goes to (u << 5) | (s >> 1). On equal
// metrics the predecessor with oldest bit 0 wins. With end_in_zero the
// traceback starts in state 0, otherwise in the state of smallest metric,
// the lowest state number on equal metrics.
inline std::vector<uint8_t> decode(const std::vector<int>& soft, int steps, bool end_in_zero) {
  std::vector<int64_t> metric(kStates, 0);
  std::vector<bool> reached(kStates, false);
  reached[0] = true;
  std::vector<std::vector<uint8_t>> decision(static_cast<size_t>(steps),
                                             std::vector<uint8_t>(kStates, 0));
  for (int step = 0; step < steps; ++step) {
    const int y1 = soft[static_cast<size_t>(2 * step)];
    const int y2 = soft[static_cast<size_t>(2 * step + 1)];
    std::vector<int64_t> next(kStates, 0);
    std::vector<bool> next_reached(kStates, false);
    for (int target = 0; target < kStates; ++target) {
      const int bit = target >> 5;
      bool have = false;
      int64_t best = 0;
      int chosen = 0;
      for (int oldest = 0; oldest < 2; ++oldest) {
        const int from = ((target & 31) << 1) | oldest;
        if (!reached[static_cast<size_t>(from)]) continue;
        const unsigned reg = (static_cast<unsigned>(bit) << 6) | static_cast<unsigned>(from);
        const int64_t candidate = metric[static_cast<size_t>(from)] +
                                  loss(parity(reg & wr::kG1), y1) + loss(parity(reg & wr::kG2), y2);
        if (!have || candidate < best) {
          have = true;
          best = candidate;
          chosen = oldest;
        }
      }
      next[static_cast<size_t>(target)] = best;
      next_reached[static_cast<size_t>(target)] = have;
      decision[static_cast<size_t>(step)][static_cast<size_t>(target)] = static_cast<uint8_t>(chosen);
    }
    metric.swap(next);
    reached.swap(next_reached);
  }

  int state = 0;
  if (!end_in_zero) {
    bool have = false;
    for (int s = 0; s < kStates; ++s) {
      if (!reached[static_cast<size_t>(s)]) continue;
      if (!have || metric[static_cast<size_t>(s)] < metric[static_cast<size_t>(state)]) {
        state = s;
        have = true;
      }
    }
  }
  std::vector<uint8_t> bits(static_cast<size_t>(steps));
  for (int step = steps - 1; step >= 0; --step) {
    bits[static_cast<size_t>(step)] = static_cast<uint8_t>(state >> 5);
    state = ((state & 31) << 1) | decision[static_cast<size_t>(step)][static_cast<size_t>(state)];
  }
  return bits;
}

// Soft symbol for a coded bit: +/-4 at the mean amplitude, AWGN at es_n0_db,
// rounded and limited to the 4-bit range; infinite es_n0_db gives clean symbols
inline int soft_symbol(int bit, double es_n0_db, wr::Rng& rng) {
  const double amplitude = 4.0;
  double value = bit ? -amplitude : amplitude;
  if (std::isfinite(es_n0_db)) {
    const double es_n0 = std::pow(10.0, es_n0_db / 10.0);
    const double sigma = std::sqrt(amplitude * amplitude / (2.0 * es_n0));
    value += sigma * rng.normal();
  }
  const int rounded = static_cast<int>(std::lround(value));
  return std::clamp(rounded, -8, 7);
}

// Pack soft symbols into buffer words, symbol j of a word in bits 4j+3:4j
inline std::vector<uint32_t> pack_words(const std::vector<int>& soft) {
  std::vector<uint32_t> words(kBufferWords, 0);
  for (size_t i = 0; i < soft.size(); ++i) {
    words[i / kWordSymbols] |= (static_cast<uint32_t>(soft[i]) & 0xFu) << (4 * (i % kWordSymbols));
  }
  return words;
}

// Read an MSB-first field of decoded bits
inline uint32_t field(const std::vector<uint8_t>& bits, size_t start, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) value = (value << 1) | bits[start + static_cast<size_t>(i)];
  return value;
}

}  // namespace vitref
