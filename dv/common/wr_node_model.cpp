// Node memory model

#include "wr_node_model.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>

#include "wr_burst.h"

namespace wr {

namespace {

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

bool same(const NodeValue& a, const NodeValue& b) {
  if (a.valid != b.valid) return false;
  if (!a.valid) return true;
  return a.frequency == b.frequency && a.time == b.time && a.tolerance_hz == b.tolerance_hz &&
         a.time_slack == b.time_slack;
}

}  // namespace

std::string NodeValue::describe() const {
  if (!valid) return "invalid (" + source + ")";
  std::string text = format("valid, frequency %.2f Hz (0x%08x", nco_hz(frequency), frequency);
  if (tolerance_hz > 0.0) text += format(" within %.2f Hz", tolerance_hz);
  text += format("), TIME 0x%06x", time);
  if (time_slack > 0) text += format(" within %u", time_slack);
  return text + " (" + source + ")";
}

std::string NodeReading::describe() const {
  std::string text = format("valid %d, frequency %.2f Hz (0x%08x)", valid ? 1 : 0, nco_hz(frequency), frequency);
  if (has_time) text += format(", TIME 0x%06x", time);
  if (has_fresh) text += format(", fresh %d at NOW 0x%06x and MAX_AGE %u", fresh ? 1 : 0, now, max_age);
  return text;
}

std::string node_mismatch(const NodeValue& value, const NodeReading& reading) {
  if (!value.valid) {
    if (reading.valid) return "valid, expected invalid";
    if (reading.has_time && (reading.frequency != 0 || reading.time != 0))
      return "an invalid entry with a frequency or TIME other than 0";
    if (reading.has_fresh && reading.fresh) return "an invalid entry that reads fresh";
    return "";
  }
  if (!reading.valid) return "invalid, expected valid";
  if (value.tolerance_hz == 0.0 ? reading.frequency != value.frequency
                                : std::fabs(nco_hz(reading.frequency) - nco_hz(value.frequency)) > value.tolerance_hz)
    return "frequency";
  if (reading.has_time) {
    const uint32_t distance = std::min(node_age(reading.time, value.time), node_age(value.time, reading.time));
    if (distance > value.time_slack) return "TIME";
  }
  if (reading.has_fresh && reading.now_settled) {
    // A TIME known only to within its slack decides the fresh bit only if every candidate agrees
    bool any_fresh = false;
    bool any_stale = false;
    if (reading.has_time) {
      (node_fresh(true, reading.time, reading.now, reading.max_age) ? any_fresh : any_stale) = true;
    } else {
      for (int64_t offset = -static_cast<int64_t>(value.time_slack); offset <= value.time_slack; ++offset) {
        const uint32_t time = static_cast<uint32_t>(value.time + offset) & kNodeTimeMask;
        (node_fresh(true, time, reading.now, reading.max_age) ? any_fresh : any_stale) = true;
      }
    }
    if (reading.fresh && !any_fresh) return "fresh, expected stale";
    if (!reading.fresh && !any_stale) return "stale, expected fresh";
  }
  return "";
}

void NodeMemory::update(double from, double to, int node, const NodeValue& value) {
  Event event;
  event.kind = Kind::kUpdate;
  event.from = from;
  event.to = to;
  event.node = node;
  event.value = value;
  event.value.valid = true;
  events_.push_back(event);
  ++updates_;
  ++node_updates_[node & (kNodeEntries - 1)];
}

void NodeMemory::write(double from, double to, int node, const NodeValue& value) {
  Event event;
  event.kind = Kind::kWrite;
  event.from = from;
  event.to = to;
  event.node = node;
  event.value = value;
  events_.push_back(event);
}

void NodeMemory::clear(double time) {
  Event event;
  event.kind = Kind::kClear;
  event.from = event.to = time;
  events_.push_back(event);
}

void NodeMemory::set_update_enable(double time, bool enable) {
  Event event;
  event.kind = Kind::kEnable;
  event.from = event.to = time;
  event.enable = enable;
  events_.push_back(event);
}

void NodeMemory::reset(double time) {
  Event event;
  event.kind = Kind::kReset;
  event.from = event.to = time;
  events_.push_back(event);
}

void NodeMemory::apply(const Event& event, State& state) {
  switch (event.kind) {
    case Kind::kUpdate:
      if (state.enable) state.value = event.value;
      break;
    case Kind::kWrite:
      state.value = event.value;
      break;
    case Kind::kClear:
      state.value = NodeValue{};
      state.value.source = format("CLEAR at %.6f s", event.to);
      break;
    case Kind::kEnable:
      state.enable = event.enable;
      break;
    case Kind::kReset:
      state.value = NodeValue{};
      state.value.source = format("reset at %.6f s", event.to);
      state.enable = true;
      break;
  }
}

void NodeMemory::add_state(std::vector<State>& states, const State& state) {
  for (const State& other : states)
    if (other.enable == state.enable && same(other.value, state.value)) return;
  states.push_back(state);
}

// Events in the order of their latest time. An update or write whose span reaches back over
// earlier events may also have come before them, so it adds the states of that order too. The
// states after every prefix from keep_from events on are kept.
std::vector<NodeMemory::State> NodeMemory::replay(const std::vector<const Event*>& events, size_t keep_from) const {
  std::vector<State> states(1);
  std::vector<State> kept;
  if (keep_from == 0) kept = states;
  std::vector<std::vector<State>> before;
  for (size_t index = 0; index < events.size(); ++index) {
    const Event& event = *events[index];
    before.push_back(states);
    size_t first = index;
    if (event.from < event.to)
      for (size_t earlier = 0; earlier < index; ++earlier)
        if (events[earlier]->to >= event.from) {
          first = earlier;
          break;
        }

    std::vector<State> next;
    for (State state : states) {
      apply(event, state);
      add_state(next, state);
    }
    if (first < index) {
      std::vector<State> reordered;
      for (State state : before[first]) {
        apply(event, state);
        add_state(reordered, state);
      }
      for (size_t later = first; later < index; ++later) {
        std::vector<State> stepped;
        for (State state : reordered) {
          apply(*events[later], state);
          add_state(stepped, state);
        }
        reordered = stepped;
      }
      for (const State& state : reordered) add_state(next, state);
    }
    states = next;
    if (index + 1 >= keep_from)
      for (const State& state : states) add_state(kept, state);
  }
  return kept;
}

std::vector<NodeValue> NodeMemory::values(int node, double from, double to) const {
  std::vector<const Event*> relevant_events;
  for (const Event& event : events_)
    if (relevant(event, node)) relevant_events.push_back(&event);
  std::stable_sort(relevant_events.begin(), relevant_events.end(),
                   [](const Event* a, const Event* b) { return a->to < b->to; });

  // Events that surely came before the span, and those that may have come before its end. The
  // first are a prefix of the second, because both are in the order of their latest time.
  size_t certain = 0;
  std::vector<const Event*> possible;
  for (const Event* event : relevant_events) {
    if (event->from >= to) continue;
    if (event->to < from && certain == possible.size()) ++certain;
    possible.push_back(event);
  }
  const std::vector<State> states = replay(possible, certain);

  std::vector<NodeValue> result;
  for (const State& state : states) {
    bool known = false;
    for (const NodeValue& value : result) known = known || same(value, state.value);
    if (!known) result.push_back(state.value);
  }
  return result;
}

std::string NodeMemory::check(int node, double from, double to, const NodeReading& reading) const {
  const std::vector<NodeValue> candidates = values(node, from, to);
  std::string expected;
  for (const NodeValue& value : candidates) {
    const std::string problem = node_mismatch(value, reading);
    if (problem.empty()) return "";
    expected += (expected.empty() ? "" : " or ") + value.describe() + " [" + problem + "]";
  }
  return format("node %d at %.6f: read ", node, from) + reading.describe() + ", expected " + expected;
}

void NodeMemory::defer(int node, double time, const NodeReading& reading, const std::string& what) {
  deferred_.push_back({node, time, reading, what});
}

int NodeMemory::check_deferred(const std::function<void(const std::string&)>& fail) const {
  int wrong = 0;
  for (const Deferred& item : deferred_) {
    const std::string problem = check(item.node, item.time, item.reading);
    if (problem.empty()) continue;
    ++wrong;
    fail(item.what + ": " + problem);
  }
  return wrong;
}

}  // namespace wr
