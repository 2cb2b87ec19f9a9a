// Node memory model

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

extern "C" {
#include "../../sw/wr_regs.h"
}

namespace wr {

constexpr int kNodeEntries = static_cast<int>(WR_NODE_ENTRIES);
constexpr uint32_t kNodeTimeMask = WR_NODE_TIME_MASK;
constexpr uint32_t kMaxAgeMask = WR_MAX_AGE_MASK;

inline uint32_t node_time(uint64_t stamp_ns) {
  return static_cast<uint32_t>(stamp_ns >> WR_NODE_TIME_LSB) & kNodeTimeMask;
}

inline uint32_t node_age(uint32_t now, uint32_t time) { return (now - time) & kNodeTimeMask; }

// An age of 2^23 or more is a TIME in the future, which no MAX_AGE below 2^23 lets pass
inline bool node_fresh(bool valid, uint32_t time, uint32_t now, uint32_t max_age) {
  return valid && (max_age == 0 || node_age(now, time) <= max_age);
}

// A value that an entry can hold. One learned from the stimulus instead of a record has a
// frequency tolerance, and its TIME can be a unit off.
struct NodeValue {
  bool valid = false;
  uint32_t frequency = 0;
  uint32_t time = 0;
  double tolerance_hz = 0.0;
  uint32_t time_slack = 0;
  std::string source = "reset";

  std::string describe() const;
};

// What the host saw of an entry: a window read has every field, a load only the
// valid and fresh bits and the frequency
struct NodeReading {
  bool valid = false;
  uint32_t frequency = 0;
  bool has_time = false;
  uint32_t time = 0;
  bool has_fresh = false;
  bool fresh = false;
  uint32_t now = 0;
  bool now_settled = true;  // the timebase was not about to cross a unit
  uint32_t max_age = 0;

  std::string describe() const;
};

class NodeMemory {
 public:
  NodeMemory() { reset(-1.0); }

  // A block update took place somewhere in [from, to] of air time, host actions at one time
  void update(double from, double to, int node, const NodeValue& value);
  void write(double time, int node, const NodeValue& value) { write(time, time, node, value); }
  void write(double from, double to, int node, const NodeValue& value);
  void clear(double time);
  void set_update_enable(double time, bool enable);
  void reset(double time);

  // Every value that the entry can hold at some time in [from, to], given the events known so far
  std::vector<NodeValue> values(int node, double from, double to) const;
  std::vector<NodeValue> values(int node, double time) const { return values(node, time, time); }

  // Empty when the reading matches one of the values
  std::string check(int node, double from, double to, const NodeReading& reading) const;
  std::string check(int node, double time, const NodeReading& reading) const {
    return check(node, time, time, reading);
  }

  // Keep a reading for the end of the run, when every record before it is known
  void defer(int node, double time, const NodeReading& reading, const std::string& what);
  int check_deferred(const std::function<void(const std::string&)>& fail) const;

  int updates() const { return updates_; }
  int updates(int node) const { return node_updates_[node & (kNodeEntries - 1)]; }
  int deferred() const { return static_cast<int>(deferred_.size()); }

 private:
  enum class Kind { kUpdate, kWrite, kClear, kEnable, kReset };
  struct Event {
    Kind kind = Kind::kUpdate;
    double from = 0.0;
    double to = 0.0;
    int node = -1;
    NodeValue value;
    bool enable = true;
  };
  struct State {
    NodeValue value;
    bool enable = true;
  };
  struct Deferred {
    int node = 0;
    double time = 0.0;
    NodeReading reading;
    std::string what;
  };

  static bool relevant(const Event& event, int node) {
    return event.kind != Kind::kUpdate && event.kind != Kind::kWrite ? true : event.node == node;
  }
  static void apply(const Event& event, State& state);
  static void add_state(std::vector<State>& states, const State& state);
  std::vector<State> replay(const std::vector<const Event*>& events, size_t keep_from) const;

  std::vector<Event> events_;
  std::vector<Deferred> deferred_;
  int updates_ = 0;
  int node_updates_[kNodeEntries] = {};
};

// Whether a reading matches a value; empty when it does
std::string node_mismatch(const NodeValue& value, const NodeReading& reading);

}  // namespace wr
