// DDC reference model

#pragma once

#include <cmath>
#include <cstdint>
#include <vector>

#include "ddc_tables.h"

namespace ddc {

constexpr int kStages = 7;
constexpr int kSearchStage = 4;
constexpr int kSampleMax = 32767;
constexpr int kSampleMin = -32768;

// Channel states as carried by the token
enum State { kOff = 0, kSearch = 1, kTiming = 2, kTrack = 3, kFrame = 4, kDrain = 5 };

// Stage whose output is the tracking tap: 7 - r, with rates above 5 taken as 5
inline int TrackStage(int rate) { return 7 - (rate > 5 ? 5 : rate); }

// Last stage that runs for a rate: the tracking stage or the search stage, whichever is later
inline int LastStage(int rate) {
  int track = TrackStage(rate);
  return track > kSearchStage ? track : kSearchStage;
}

inline int Clamp16(int64_t value) {
  if (value > kSampleMax) return kSampleMax;
  if (value < kSampleMin) return kSampleMin;
  return static_cast<int>(value);
}

// Floor division by a power of two, as an arithmetic shift does
inline int64_t ShiftDown(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

struct Sample {
  int i = 0;
  int q = 0;
};

struct SlotResult {
  bool search_valid = false;
  bool track_valid = false;
  Sample search;
  Sample track;
};

// One halfband decimator in direct form, holding its last N inputs
class Halfband {
 public:
  explicit Halfband(int stage) : stage_(stage) {
    length_ = kDdcLength[stage - 1];
    int pairs = (length_ - 3) / 4;
    taps_.assign(length_, 0);
    for (int m = 0; m <= pairs; ++m) {
      taps_[2 * m] = kDdcTerms[stage - 1][m];
      taps_[length_ - 1 - 2 * m] = kDdcTerms[stage - 1][m];
    }
    taps_[length_ / 2] = 1 << 15;
    Clear();
  }

  void Clear() {
    history_.assign(length_, Sample());
    inputs_ = 0;
  }

  // Take one input; return true with the output on every second input
  bool Push(const Sample& in, Sample* out) {
    for (int k = length_ - 1; k > 0; --k) history_[k] = history_[k - 1];
    history_[0] = in;
    bool computes = (inputs_ % 2) == 1;
    ++inputs_;
    if (!computes) return false;

    // Sum every tap but the newest, round to the stored partial, then add the newest
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int k = 1; k < length_; ++k) {
      sum_i += int64_t(taps_[k]) * history_[k].i;
      sum_q += int64_t(taps_[k]) * history_[k].q;
    }
    int64_t partial_i = ShiftDown(sum_i + 256, 9);
    int64_t partial_q = ShiftDown(sum_q + 256, 9);
    out->i = Clamp16(ShiftDown(partial_i * 512 + int64_t(taps_[0]) * in.i + 32768, 16));
    out->q = Clamp16(ShiftDown(partial_q * 512 + int64_t(taps_[0]) * in.q + 32768, 16));
    return true;
  }

 private:
  int stage_;
  int length_ = 0;
  std::vector<int> taps_;
  std::vector<Sample> history_;
  uint64_t inputs_ = 0;
};

// NCO quarter-wave table: 32767 sin(2 pi (k + 1/2) / 1024)
inline int QuarterSine(int index) {
  return static_cast<int>(std::lround(32767.0 * std::sin(2.0 * M_PI * (index + 0.5) / 1024.0)));
}

// One channel's context: the NCO phase and two lanes of halfband stages. Lane 1 runs only in
// the slots that ask for it, with lane 0's phase.
class Channel {
 public:
  Channel() {
    for (int s = 1; s <= kStages; ++s) {
      stages_.emplace_back(s);
      lane1_stages_.emplace_back(s);
    }
  }

  void Clear() {
    phase_ = 0;
    for (auto& stage : stages_) stage.Clear();
    for (auto& stage : lane1_stages_) stage.Clear();
  }

  // Process one slot: in is the channelizer sample (18-bit I and Q)
  SlotResult Slot(int in_i, int in_q, uint32_t word, int rate, int state, bool first) {
    return Slot(Sample{in_i, in_q}, word, rate, state, first, nullptr, nullptr);
  }

  // Process one slot of lane 0 and, with lane1_in given, of lane 1
  SlotResult Slot(const Sample& in, uint32_t word, int rate, int state, bool first,
                  const Sample* lane1_in, SlotResult* lane1_result) {
    if (first && (state == kSearch || state == kTiming)) Clear();
    SlotResult result = Run(stages_, Mix(in), rate);
    if (lane1_in && lane1_result) *lane1_result = Run(lane1_stages_, Mix(*lane1_in), rate);
    phase_ += word;
    return result;
  }

 private:
  // Mix by exp(-j phase) with the top 10 phase bits
  Sample Mix(const Sample& in) const {
    int top = static_cast<int>(phase_ >> 22);
    int quadrant = top >> 8;
    int index = top & 255;
    int direct = QuarterSine(index);
    int mirror = QuarterSine(255 - index);
    int sine = 0;
    int cosine = 0;
    switch (quadrant) {
      case 0: sine = direct; cosine = mirror; break;
      case 1: sine = mirror; cosine = -direct; break;
      case 2: sine = -direct; cosine = -mirror; break;
      default: sine = -mirror; cosine = direct; break;
    }
    Sample value;
    value.i = Clamp16(ShiftDown(int64_t(in.i) * cosine + int64_t(in.q) * sine + 65536, 17));
    value.q = Clamp16(ShiftDown(int64_t(in.q) * cosine - int64_t(in.i) * sine + 65536, 17));
    return value;
  }

  // Run the stages the rate needs while each produces an output
  static SlotResult Run(std::vector<Halfband>& stages, Sample value, int rate) {
    SlotResult result;
    int last = LastStage(rate);
    int track = TrackStage(rate);
    for (int s = 1; s <= last; ++s) {
      Sample out;
      if (!stages[s - 1].Push(value, &out)) break;
      value = out;
      if (s == kSearchStage) {
        result.search_valid = true;
        result.search = out;
      }
      if (s == track) {
        result.track_valid = true;
        result.track = out;
      }
    }
    return result;
  }

  uint32_t phase_ = 0;
  std::vector<Halfband> stages_;
  std::vector<Halfband> lane1_stages_;
};

}  // namespace ddc
