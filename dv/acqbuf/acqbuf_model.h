// Search buffer reference model

#pragma once

#include <cstdint>
#include <cstdlib>
#include <vector>

namespace acqbuf {

constexpr int kChannels = 32;
constexpr int kLanes = 2;
constexpr int kRingWords = 768;
constexpr int kScaleReset = 2;
constexpr int kScaleMax = 7;
constexpr int kShiftBase = 3;
constexpr int kQuantLimit = 7;
constexpr int kSettleSamples = 24;
constexpr int kStateSearch = 1;
constexpr int kAntennaB = 1;
constexpr int kCombined = 2;

inline int WindowLog2(int rate) {
  static const int table[6] = {11, 11, 10, 9, 8, 7};
  return table[rate > 5 ? 5 : rate];
}

// q stands for q x 2^(scale + 3) tap LSBs, rounded half up and limited to +/-7
inline int Quantize(int value, int scale) {
  int shift = kShiftBase + scale;
  int shifted = (value + (1 << (shift - 1))) >> shift;
  if (shifted > kQuantLimit) return kQuantLimit;
  if (shifted < -kQuantLimit) return -kQuantLimit;
  return shifted;
}

struct Sample {
  int i = 0;
  int q = 0;
};

// One tap pulse as the search buffer sees it
struct Slot {
  int channel = 0;
  int epoch = 0;
  int state = kStateSearch;
  bool first = false;
  int frame = 0;
  int rate = 5;
  int search_range = 0;
  int threshold = 0;
  bool aid_active = false;
  uint32_t aid_frequency = 0;
  int aid_range = 0;
  int aid_threshold = 0;
  int antenna = 0;
  uint64_t stamp = 0;
  bool sample = false;
  Sample lane0;
  bool lane1_valid = false;
  Sample lane1;
};

struct Request {
  int channel = 0;
  int epoch = 0;
  int log2_points = 0;
  int end_word = 0;
  int scale_first = 0;
  int scale_second = 0;
  int end_frame = 0;
  uint64_t end_stamp = 0;
  int search_range = 0;
  int threshold = 0;
  bool aid_active = false;
  uint32_t aid_frequency = 0;
  int aid_range = 0;
  int aid_threshold = 0;
  bool combined = false;
  bool lane1_present = false;
  int lane1_scale_first = 0;
  int lane1_scale_second = 0;
  std::vector<uint32_t> words[kLanes];  // the window, oldest word first
};

class Model {
 public:
  Model() { Reset(); }

  void Reset() {
    for (auto& context : contexts_) context = Context();
  }

  // Current scale of a lane, for the tests' own checks
  int scale(int channel, int lane) const { return contexts_[channel].lanes[lane].scale; }

  // Samples accepted since the channel's last restart
  uint64_t accepted(int channel) const { return contexts_[channel].accepted; }

  // Take one slot; return true if it restarts the ring, and add a completed window to requests
  bool Take(const Slot& slot, std::vector<Request>* requests) {
    if (slot.state != kStateSearch) return false;
    Context& context = contexts_[slot.channel];
    const bool combined = slot.antenna == kCombined;

    // Restart: lane 0 keeps its scale unless it moves between antenna B and antenna A, and lane 1
    // starts again from the reset scale
    if (slot.first) {
      Lane kept = context.lanes[0];
      const bool was_b = context.antenna_b;
      context = Context();
      context.antenna_b = slot.antenna == kAntennaB;
      if (context.antenna_b == was_b) {
        context.lanes[0].scale = kept.scale;
        context.lanes[0].previous = kept.scale;
      }
      context.settle = slot.sample ? kSettleSamples - 1 : kSettleSamples;
      return true;
    }

    // A slot without a sample belongs to the hop of the next sample once settling is over
    if (!slot.sample) {
      if (combined && context.settle == 0 && !slot.lane1_valid) context.absent = true;
      return false;
    }
    if (context.settle > 0) {
      --context.settle;
      return false;
    }

    // Quantise and store each lane's sample
    const int hop_length = 1 << (WindowLog2(slot.rate) - 1);
    const Sample* samples[kLanes] = {&slot.lane0, &slot.lane1};
    int levels[kLanes] = {0, 0};
    for (int lane = 0; lane < (combined ? 2 : 1); ++lane) {
      Lane& state = context.lanes[lane];
      int i = Quantize(samples[lane]->i, state.scale);
      int q = Quantize(samples[lane]->q, state.scale);
      uint32_t byte = uint32_t(((q & 15) << 4) | (i & 15));
      uint32_t& word = rings_[lane][slot.channel][context.word];
      word = (word & ~(0xFFu << (8 * context.byte))) | (byte << (8 * context.byte));
      levels[lane] = state.level + std::abs(i) + std::abs(q);
    }
    const bool absent = context.absent || !slot.lane1_valid;
    const bool hop_end = context.hop_count == hop_length - 1;
    ++context.accepted;

    // Post the window that this sample completes
    if (hop_end && context.hop_full) {
      Request request;
      request.channel = slot.channel;
      request.epoch = slot.epoch;
      request.log2_points = WindowLog2(slot.rate);
      request.end_word = context.word;
      request.scale_first = context.lanes[0].previous;
      request.scale_second = context.lanes[0].scale;
      request.end_frame = slot.frame;
      request.end_stamp = slot.stamp;
      request.search_range = slot.search_range;
      request.threshold = slot.threshold;
      request.aid_active = slot.aid_active;
      request.aid_frequency = slot.aid_frequency;
      request.aid_range = slot.aid_range;
      request.aid_threshold = slot.aid_threshold;
      if (combined) {
        request.combined = true;
        request.lane1_present = !(absent || context.absent_previous);
        request.lane1_scale_first = context.lanes[1].previous;
        request.lane1_scale_second = context.lanes[1].scale;
      }
      const int count = (1 << request.log2_points) / 4;
      for (int lane = 0; lane < kLanes; ++lane) {
        for (int n = count - 1; n >= 0; --n) {
          int word = (context.word - n + kRingWords) % kRingWords;
          request.words[lane].push_back(rings_[lane][slot.channel][word]);
        }
      }
      requests->push_back(request);
    }

    // Move on a byte, and at a hop end step each lane's scale by its level
    if (++context.byte == 4) {
      context.byte = 0;
      context.word = (context.word + 1) % kRingWords;
    }
    for (int lane = 0; lane < (combined ? 2 : 1); ++lane) {
      Lane& state = context.lanes[lane];
      if (hop_end) {
        state.previous = state.scale;
        if (levels[lane] > 5 * hop_length && state.scale != kScaleMax) {
          ++state.scale;
        } else if (levels[lane] < 2 * hop_length && state.scale != 0) {
          --state.scale;
        }
        state.level = 0;
      } else {
        state.level = levels[lane];
      }
    }
    if (combined) {
      context.absent_previous = hop_end ? absent : context.absent_previous;
      context.absent = hop_end ? false : absent;
    }
    if (hop_end) {
      context.hop_count = 0;
      context.hop_full = true;
    } else {
      ++context.hop_count;
    }
    return false;
  }

 private:
  struct Lane {
    int scale = kScaleReset;
    int previous = kScaleReset;
    int level = 0;
  };

  struct Context {
    Lane lanes[kLanes];
    int settle = kSettleSamples;
    int word = 0;
    int byte = 0;
    bool antenna_b = false;
    int hop_count = 0;
    bool hop_full = false;
    bool absent = false;
    bool absent_previous = false;
    uint64_t accepted = 0;
  };

  Context contexts_[kChannels];
  uint32_t rings_[kLanes][kChannels][kRingWords] = {};
};

}  // namespace acqbuf
