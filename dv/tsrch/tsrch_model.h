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
constexpr int kCrossShift = 6;
constexpr int kRootHalf = 181;  // 2^-1/2 in 1/256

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
  int64_t cross = 0;
  int64_t metric = 0;
  int64_t sum = 0;
};

// Magnitude of (a, b) within -3.0 % and +0.8 %: max(h, h - h/8 + l/2)
inline int64_t magnitude(int64_t a, int64_t b) {
  const int64_t high = std::max(a, b);
  const int64_t low = std::min(a, b);
  return std::max(high, high - (high >> 3) + (low >> 1));
}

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
  // One summed quantity of an offset: E, D, Z_I or Z_Q
  struct Sums {
    int64_t partial = 0;
    int64_t total = 0;
    std::array<int64_t, kRingBlocks> ring{};
  };
  enum Quantity { kEnergy, kDifference, kCrossI, kCrossQ, kQuantities };
  struct Offset {
    std::array<Sums, kQuantities> sums{};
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

  // Slide a lane's 16-sample sum, reduce it and return its energy
  static int64_t slide(Lane& lane, int n, int xi, int xq, int64_t& ri, int64_t& rq) {
    const int k = n % kOffsets;
    const int old_i = n >= kSettleSamples ? lane.history_i[size_t(k)] : 0;
    const int old_q = n >= kSettleSamples ? lane.history_q[size_t(k)] : 0;
    lane.yi += xi - old_i;
    lane.yq += xq - old_q;
    lane.history_i[size_t(k)] = xi;
    lane.history_q[size_t(k)] = xq;
    ri = shift_down(lane.yi, 4);
    rq = shift_down(lane.yq, 4);
    return (ri * ri + rq * rq) >> kEnergyShift;
  }

  void sample(Channel& ch, const Slot& slot, std::vector<Event>& events) {
    const int k = ch.n % kOffsets;
    Offset& off = ch.offsets[size_t(k)];

    // Lane 1 runs only for a channel whose hit weighted it, with an absent sample as zero
    const bool lane1_used = (slot.lane_weighted & 2) != 0;
    int64_t r0i = 0;
    int64_t r0q = 0;
    int64_t r1i = 0;
    int64_t r1q = 0;
    const int64_t energy0 = slide(ch.lanes[0], ch.n, slot.xi[0], slot.xq[0], r0i, r0q);
    int64_t energy1 = 0;
    if (lane1_used) {
      energy1 = slide(ch.lanes[1], ch.n, slot.lane1_valid ? slot.xi[1] : 0,
                      slot.lane1_valid ? slot.xq[1] : 0, r1i, r1q);
    }
    const bool take0 = (slot.lane_weighted & 1) != 0;
    const bool take1 = lane1_used && slot.lane1_valid;
    const int64_t weighted0 = take0 ? energy0 >> slot.lane_shift[0] : 0;
    const int64_t weighted1 = take1 ? energy1 >> slot.lane_shift[1] : 0;

    // Energy, difference and cross product of the sample; the cross product only with both lanes
    std::array<int64_t, kQuantities> value{};
    value[kEnergy] = weighted0 + weighted1;
    value[kDifference] = weighted0 - weighted1;
    if (take0 && take1) {
      value[kCrossI] = shift_down(r0i * r1i + r0q * r1q + 32, kCrossShift);
      value[kCrossQ] = shift_down(r0q * r1i - r0i * r1q + 32, kCrossShift);
    }

    bool done = false;
    if (ch.n >= kSettleSamples) {
      peaks_.energy = std::max(peaks_.energy, value[kEnergy]);
      const int position = (ch.n - kSettleSamples) % kBlockSamples;
      const int block = (ch.n - kSettleSamples) / kBlockSamples;
      for (int q = 0; q < kQuantities; ++q) {
        Sums& sums = off.sums[size_t(q)];
        sums.partial = position < kOffsets ? value[size_t(q)] : sums.partial + value[size_t(q)];
      }
      peaks_.partial = std::max(peaks_.partial, off.sums[kEnergy].partial);
      if (position >= kBlockSamples - kOffsets) {
        const int blocks_in_sum = 2 * (slot.timing_block + 1);
        for (int q = 0; q < kQuantities; ++q) {
          Sums& sums = off.sums[size_t(q)];
          const int64_t oldest =
              block >= blocks_in_sum ? sums.ring[size_t((block - blocks_in_sum) % kRingBlocks)] : 0;
          sums.total = (block == 0 ? 0 : sums.total) + sums.partial - oldest;
          sums.ring[size_t(block % kRingBlocks)] = sums.partial;
        }
        const int64_t total = off.sums[kEnergy].total;
        int64_t metric = total;
        if (lane1_used) {
          // T + sqrt(T_D^2 + 4 |C|^2), with the cross total scaled by 2^(-s/2)
          const int s = slot.lane_shift[0] + slot.lane_shift[1];
          const int64_t m = magnitude(std::llabs(off.sums[kCrossI].total),
                                      std::llabs(off.sums[kCrossQ].total));
          const int64_t c = (m * ((s & 1) ? kRootHalf : 256)) >> (7 + (s >> 1));
          metric = total + magnitude(std::llabs(off.sums[kDifference].total), c);
          peaks_.cross = std::max<int64_t>({peaks_.cross, std::llabs(off.sums[kCrossI].total),
                                   std::llabs(off.sums[kCrossQ].total)});
        }
        peaks_.total = std::max(peaks_.total, total);
        peaks_.metric = std::max(peaks_.metric, metric);
        if (k == 0) {
          ch.best = metric;
          ch.best_offset = 0;
          ch.sum = metric;
        } else {
          if (metric > ch.best) {
            ch.best = metric;
            ch.best_offset = k;
          }
          ch.sum += metric;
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
