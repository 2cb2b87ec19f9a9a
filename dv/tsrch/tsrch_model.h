// Two-lane timing search model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

namespace tsrchref {

constexpr int kChannels = 32;
constexpr int kOffsets = 16;
constexpr int kSettleSamples = 16;
constexpr int kBlockSamples = 64;
constexpr int kRingBlocks = 8;
constexpr int kNoTimingSamples = 96 * 16;
constexpr int kEnergyShift = 6;
constexpr int kContrastShift = 8;
constexpr int kContrastFactor = 21;
constexpr int kMinBlocks = 3;

enum State : int { kOff = 0, kSearch = 1, kTiming = 2, kTrack = 3, kFrame = 4, kDrain = 5 };
enum Code : int { kTimingDone = 1, kNoTiming = 2 };

// One slot as the timing search sees it
struct Slot {
  int channel = 0;
  uint32_t epoch = 0;
  int state = kOff;
  bool first = false;
  uint32_t frame = 0;
  int timing_block = 0;
  int lane_weighted = 1;
  std::array<int, 2> lane_shift{};
  bool track_valid = false;
  bool lane1_valid = false;
  std::array<int, 2> xi{};
  std::array<int, 2> xq{};
};

struct Event {
  int code = 0;
  int channel = 0;
  uint32_t epoch = 0;
  uint32_t frame = 0;
  uint32_t aux = 0;
};

// Largest values formed, to show what a run reached
struct Peaks {
  int64_t energy = 0;
  int64_t partial = 0;
  int64_t total = 0;
  int64_t sum = 0;
};

// Floor division by 2^shift, as an arithmetic right shift
inline int64_t shift_down(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

class Model {
 public:
  void reset() {
    for (auto& channel : channels_) {
      channel.searching = false;
      channel.fresh = false;
    }
  }

  const Peaks& peaks() const { return peaks_; }

  // Take one slot and append the events it completes
  void slot(const Slot& slot, std::vector<Event>& events) {
    Channel& ch = channels_[size_t(slot.channel)];
    if (slot.first) {
      ch.searching = slot.state == kTiming;
      ch.fresh = slot.state == kTiming;
    }
    if (!(slot.track_valid && slot.state == kTiming && ch.searching)) {
      return;
    }
    if (ch.fresh) {
      ch.fresh = false;
      ch.n = 0;
      ch.lanes[0].yi = ch.lanes[0].yq = 0;
      ch.lanes[1].yi = ch.lanes[1].yq = 0;
      ch.best = 0;
      ch.best_offset = 0;
      ch.sum = 0;
    }
    sample(ch, slot, events);
  }

 private:
  struct Lane {
    int64_t yi = 0;
    int64_t yq = 0;
    std::array<int, kOffsets> history_i{};
    std::array<int, kOffsets> history_q{};
  };
  struct Offset {
    int64_t partial = 0;
    int64_t total = 0;
    std::array<int64_t, kRingBlocks> ring{};
  };
  struct Channel {
    bool searching = false;
    bool fresh = false;
    int n = 0;
    std::array<Lane, 2> lanes{};
    int64_t best = 0;
    int best_offset = 0;
    int64_t sum = 0;
    std::array<Offset, kOffsets> offsets{};
  };

  // Slide a lane's 16-sample sum and return its energy
  static int64_t slide(Lane& lane, int n, int xi, int xq) {
    const int k = n % kOffsets;
    const int old_i = n >= kSettleSamples ? lane.history_i[size_t(k)] : 0;
    const int old_q = n >= kSettleSamples ? lane.history_q[size_t(k)] : 0;
    lane.yi += xi - old_i;
    lane.yq += xq - old_q;
    lane.history_i[size_t(k)] = xi;
    lane.history_q[size_t(k)] = xq;
    const int64_t ri = shift_down(lane.yi, 4);
    const int64_t rq = shift_down(lane.yq, 4);
    return (ri * ri + rq * rq) >> kEnergyShift;
  }

  void sample(Channel& ch, const Slot& slot, std::vector<Event>& events) {
    const int k = ch.n % kOffsets;
    Offset& off = ch.offsets[size_t(k)];

    // Lane 1 runs only for a channel whose hit weighted it, with an absent sample as zero
    const bool lane1_used = (slot.lane_weighted & 2) != 0;
    const int64_t energy0 = slide(ch.lanes[0], ch.n, slot.xi[0], slot.xq[0]);
    int64_t energy1 = 0;
    if (lane1_used) {
      energy1 = slide(ch.lanes[1], ch.n, slot.lane1_valid ? slot.xi[1] : 0,
                      slot.lane1_valid ? slot.xq[1] : 0);
    }
    const bool take0 = (slot.lane_weighted & 1) != 0;
    const bool take1 = lane1_used && slot.lane1_valid;
    const int64_t energy = (take0 ? energy0 >> slot.lane_shift[0] : 0) +
                           (take1 ? energy1 >> slot.lane_shift[1] : 0);

    bool done = false;
    if (ch.n >= kSettleSamples) {
      peaks_.energy = std::max(peaks_.energy, energy);
      const int position = (ch.n - kSettleSamples) % kBlockSamples;
      const int block = (ch.n - kSettleSamples) / kBlockSamples;
      off.partial = position < kOffsets ? energy : off.partial + energy;
      peaks_.partial = std::max(peaks_.partial, off.partial);
      if (position >= kBlockSamples - kOffsets) {
        const int blocks_in_sum = 2 * (slot.timing_block + 1);
        const int64_t oldest =
            block >= blocks_in_sum ? off.ring[size_t((block - blocks_in_sum) % kRingBlocks)] : 0;
        off.total = (block == 0 ? 0 : off.total) + off.partial - oldest;
        off.ring[size_t(block % kRingBlocks)] = off.partial;
        peaks_.total = std::max(peaks_.total, off.total);
        if (k == 0) {
          ch.best = off.total;
          ch.best_offset = 0;
          ch.sum = off.total;
        } else {
          if (off.total > ch.best) {
            ch.best = off.total;
            ch.best_offset = k;
          }
          ch.sum += off.total;
        }
        peaks_.sum = std::max(peaks_.sum, ch.sum);
        if (k == kOffsets - 1 && block + 1 >= kMinBlocks &&
            (ch.best << kContrastShift) > int64_t(kContrastFactor) * ch.sum) {
          events.push_back(make_event(slot, kTimingDone, uint32_t(ch.best_offset)));
          done = true;
        }
      }
    }
    if (!done && ch.n == kNoTimingSamples - 1) {
      events.push_back(make_event(slot, kNoTiming, 0));
      done = true;
    }
    if (done) {
      ch.searching = false;
    }
    ++ch.n;
  }

  static Event make_event(const Slot& slot, int code, uint32_t aux) {
    Event event;
    event.code = code;
    event.channel = slot.channel;
    event.epoch = slot.epoch;
    event.frame = slot.frame;
    event.aux = aux;
    return event;
  }

  std::array<Channel, kChannels> channels_{};
  Peaks peaks_;
};

}  // namespace tsrchref
