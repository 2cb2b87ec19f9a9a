// Reference model of frame sync for the wr_fsync tests

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace fsyncref {

constexpr int kChannels = 32;
constexpr int kSyncSymbols = 32;
constexpr int kNoSyncSymbols = 128;
constexpr int kHeaderSymbols = 128;
constexpr int kHeaderSteps = 64;
constexpr int kBufferSymbols = 2304;
constexpr int kWordSymbols = 8;

// Channel states and event codes, as numbered in the package
enum State { kOff = 0, kSearch = 1, kTiming = 2, kTrack = 3, kFrame = 4, kDrain = 5 };
enum Code { kEvSync = 4, kEvNoSync = 5, kEvBusy = 6, kEvFrameComplete = 7 };

struct Event {
  int code = 0;
  int channel = 0;
  int epoch = 0;
  int frame = 0;
  uint64_t data = 0;
  uint32_t aux = 0;
};

struct Job {
  int channel = 0;
  int epoch = 0;
  bool is_frame = false;
  int steps = 0;
  int frame = 0;
};

struct Token {
  int channel = 0;
  int epoch = 0;
  int state = kOff;
  bool first = false;
  uint32_t sync_word = 0;
  int tolerance = 0;
  int rate = 0;
  int coded_length = 0;
};

struct Symbol {
  int channel = 0;
  int epoch = 0;
  int soft = 0;
  int frame = 0;
  uint64_t stamp = 0;
  uint32_t loop_word = 0;
  uint16_t esn0 = 0;
  uint8_t b_share = 0;
};

class Model {
 public:
  Model() { reset(); }

  void reset() {
    for (auto& lane : lanes_) lane = Lane{};
    owner_.fill(false);
    events.clear();
    jobs.clear();
  }

  // Take a slot token: settings always, and a restart on the first slot of a state
  void token(const Token& token) {
    Lane& lane = lanes_[static_cast<size_t>(token.channel)];
    lane.epoch = token.epoch;
    lane.sync_word = token.sync_word;
    lane.tolerance = token.tolerance;
    lane.rate = token.rate;
    lane.coded_length = token.coded_length;
    if (token.first && token.state != kFrame) {
      lane.phase = token.state == kTrack ? Phase::kHunt : Phase::kIdle;
      lane.history = 0;
      lane.count = 0;
    }
  }

  // Take one soft symbol; chain_delay is the group delay for the lane's rate
  void symbol(const Symbol& symbol, uint64_t chain_delay) {
    Lane& lane = lanes_[static_cast<size_t>(symbol.channel)];
    if (symbol.epoch != lane.epoch) return;
    Event event;
    event.channel = symbol.channel;
    event.epoch = symbol.epoch;
    event.frame = symbol.frame;

    if (lane.phase == Phase::kHunt) {
      lane.history = (lane.history << 1) | (symbol.soft < 0 ? 1u : 0u);
      ++lane.count;
      bool sync = false;
      bool inverted = false;
      if (lane.count >= kSyncSymbols) {
        const int distance = __builtin_popcount(lane.history ^ lane.sync_word);
        sync = distance <= lane.tolerance;
        inverted = distance >= kSyncSymbols - lane.tolerance;
      }
      if (sync || inverted) {
        if (owner_[static_cast<size_t>(symbol.channel)]) {
          event.code = kEvBusy;
          lane.phase = Phase::kIdle;
        } else {
          event.code = kEvSync;
          event.data = symbol.stamp - chain_delay;
          event.aux = inverted ? 1u : 0u;
          lane.phase = Phase::kStore;
          lane.inverted = inverted;
          lane.stored.clear();
        }
        events.push_back(event);
      } else if (lane.count == kNoSyncSymbols) {
        event.code = kEvNoSync;
        events.push_back(event);
        lane.phase = Phase::kIdle;
      }
      return;
    }

    if (lane.phase == Phase::kStore) {
      // Negation saturates, so -8 is stored as +7
      int value = symbol.soft;
      if (lane.inverted) value = value == -8 ? 7 : -value;
      lane.stored.push_back(value);
      const int count = static_cast<int>(lane.stored.size());
      if (count == kHeaderSymbols) {
        jobs.push_back({symbol.channel, symbol.epoch, false, kHeaderSteps, symbol.frame});
      }
      if (lane.coded_length != 0 && count >= lane.coded_length) {
        event.code = kEvFrameComplete;
        event.data = symbol.loop_word;
        event.aux = symbol.esn0 | uint32_t(symbol.b_share) << 16;
        events.push_back(event);
        jobs.push_back({symbol.channel, symbol.epoch, true, lane.coded_length / 2, symbol.frame});
        owner_[static_cast<size_t>(symbol.channel)] = true;
        lane.phase = Phase::kDone;
      } else if (count == kBufferSymbols) {
        lane.phase = Phase::kDone;
      }
    }
  }

  void release(int channel) { owner_[static_cast<size_t>(channel)] = false; }

  bool owned(int channel) const { return owner_[static_cast<size_t>(channel)]; }

  // Stored symbols of the channel's current frame
  const std::vector<int>& stored(int channel) const { return lanes_[static_cast<size_t>(channel)].stored; }

  // Buffer word w as stored, with a mask of the nibbles written
  bool word(int channel, int w, uint32_t& value, uint32_t& mask) const {
    const std::vector<int>& symbols = stored(channel);
    value = 0;
    mask = 0;
    for (int j = 0; j < kWordSymbols; ++j) {
      const size_t index = static_cast<size_t>(w * kWordSymbols + j);
      if (index >= symbols.size()) break;
      value |= (static_cast<uint32_t>(symbols[index]) & 0xFu) << (4 * j);
      mask |= 0xFu << (4 * j);
    }
    return mask != 0;
  }

  std::deque<Event> events;
  std::deque<Job> jobs;

 private:
  enum class Phase { kIdle, kHunt, kStore, kDone };

  struct Lane {
    int epoch = 0;
    uint32_t sync_word = 0;
    int tolerance = 0;
    int rate = 0;
    int coded_length = 0;
    Phase phase = Phase::kIdle;
    uint32_t history = 0;
    int count = 0;
    bool inverted = false;
    std::vector<int> stored;
  };

  std::array<Lane, kChannels> lanes_{};
  std::array<bool, kChannels> owner_{};
};

}  // namespace fsyncref
