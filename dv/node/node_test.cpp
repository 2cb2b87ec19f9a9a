// Node memory unit test

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_node.h"
#include "tb_util.h"
#include "verilated.h"
#include "wr_node_model.h"

namespace {

constexpr int kResetCycles = 8;
constexpr uint64_t kUpdateWaitLimit = 2;
constexpr uint64_t kDoneLimit = 4;

// Event times within a cycle, so that the model orders what happens in one cycle: a taken
// update, then a host write, then a clear at the end of the cycle
constexpr double kUpdateAt = 0.1;
constexpr double kHostAt = 0.2;
constexpr double kClearAt = 0.5;

struct Update {
  uint64_t due = 0;
  int node = 0;
  uint32_t frequency = 0;
  uint32_t time = 0;
};

struct HostAccess {
  uint64_t due = 0;
  bool write = false;
  int node = 0;
  wr::NodeValue value;
  std::string what;
};

// A read's answer as seen in its cycle of done
struct Answer {
  bool done = false;
  wr::NodeReading reading;
  uint64_t start = 0;
  uint64_t cycle = 0;
};

class NodeTest {
 public:
  NodeTest(VerilatedContext* context, const std::string& scenario)
      : context_(context), dut_(new Vtb_node(context)), bench_(context, scenario.c_str(), 2000000),
        scenario_(scenario) {}

  int run() {
    clear_inputs();
    reset(kResetCycles, false);
    if (scenario_ == "node_arbiter") {
      arbiter();
    } else if (scenario_ == "node_order") {
      order();
    } else if (scenario_ == "node_aging") {
      aging();
    } else if (scenario_ == "node_random") {
      random_traffic();
    } else {
      bench_.error("unknown scenario %s", scenario_.c_str());
    }
    read_all("at the end");
    bench_.progress("summary: %" PRIu64 " updates taken (%" PRIu64 " dropped with UPDATE clear), %" PRIu64
                    " reads and %" PRIu64 " writes checked, %" PRIu64 " clears, %" PRIu64
                    " resets; worst update wait %" PRIu64 " cycles, worst done %" PRIu64 " cycles after request",
                    updates_taken_, updates_dropped_, reads_, writes_, clears_, resets_, worst_update_wait_,
                    worst_done_);
    for (const auto& [name, count] : covers_) bench_.progress("cover %s %" PRIu64, name.c_str(), count);
    dut_->final();
    return bench_.finish();
  }

 private:
  double at(uint64_t cycle, double offset) const { return static_cast<double>(cycle) + offset; }

  void clear_inputs() {
    dut_->update_valid = 0;
    dut_->update_node = 0;
    dut_->update_frequency = 0;
    dut_->update_time = 0;
    dut_->update_enable = 1;
    dut_->clear = 0;
    dut_->max_age = 0;
    dut_->now_time = 0;
    dut_->request = 0;
    dut_->write = 0;
    dut_->node = 0;
    dut_->write_valid = 0;
    dut_->write_frequency = 0;
    dut_->write_time = 0;
  }

  // Reset, with whatever was in flight dropped as a reset would drop it
  void reset(int cycles, bool in_traffic) {
    dut_->rst_n = 0;
    has_update_ = false;
    has_access_ = false;
    updates_.clear();
    accesses_.clear();
    dut_->update_valid = 0;
    dut_->request = 0;
    dut_->clear = 0;
    for (int index = 0; index < cycles && bench_.running(); ++index) {
      dut_->eval();
      if (index > 0 && (dut_->update_ready || dut_->done))
        bench_.error("update_ready %d or done %d high in reset", dut_->update_ready, dut_->done);
      tb::tick(context_, dut_.get());
      bench_.step();
      ++cycle_;
    }
    model_.reset(at(cycle_, 0.0));
    dut_->rst_n = 1;
    if (in_traffic) {
      ++resets_;
      covers_["reset_in_traffic"]++;
    }
  }

  // One clock: drive the inputs for this cycle, see the outputs before the edge, then clock
  void cycle() {
    if (!has_update_ && !updates_.empty() && updates_.front().due <= cycle_) {
      update_ = updates_.front();
      updates_.pop_front();
      has_update_ = true;
      update_offered_ = cycle_;
    }
    if (!has_access_ && !accesses_.empty() && accesses_.front().due <= cycle_) {
      access_ = accesses_.front();
      accesses_.pop_front();
      has_access_ = true;
      access_start_ = cycle_;

      // Updates offered before or with the request go first
      access_floor_ = at(cycle_, kHostAt);
      waiting_before_access_ = has_update_;
      if (has_update_ && update_offered_ < cycle_) covers_["update_waits_at_request"]++;
    }
    dut_->update_valid = has_update_;
    dut_->update_node = static_cast<uint8_t>(update_.node);
    dut_->update_frequency = update_.frequency;
    dut_->update_time = update_.time & wr::kNodeTimeMask;
    dut_->request = has_access_;
    dut_->write = access_.write;
    dut_->node = static_cast<uint8_t>(access_.node);
    dut_->write_valid = access_.value.valid;
    dut_->write_frequency = access_.value.frequency;
    dut_->write_time = access_.value.time & wr::kNodeTimeMask;
    dut_->eval();

    // Update handshake
    if (has_update_ && dut_->update_ready) {
      const uint64_t wait = cycle_ - update_offered_;
      worst_update_wait_ = std::max(worst_update_wait_, wait);
      if (dut_->update_enable) {
        wr::NodeValue value;
        value.valid = true;
        value.frequency = update_.frequency;
        value.time = update_.time & wr::kNodeTimeMask;
        value.source = "update taken at cycle " + std::to_string(cycle_);
        model_.update(at(cycle_, kUpdateAt), at(cycle_, kUpdateAt), update_.node, value);
        ++updates_taken_;
      } else {
        ++updates_dropped_;
      }
      if (has_access_ && waiting_before_access_) access_floor_ = std::max(access_floor_, at(cycle_, kHostAt));
      if (has_access_ && cycle_ == access_start_) covers_["update_with_request"]++;
      has_update_ = false;
      waiting_before_access_ = false;
    } else if (has_update_ && cycle_ - update_offered_ >= kUpdateWaitLimit) {
      bench_.error("update of node %d offered at cycle %" PRIu64 " not taken within %" PRIu64 " cycles", update_.node,
                   update_offered_, kUpdateWaitLimit);
      has_update_ = false;
    }

    // Host handshake
    answer_ = Answer{};
    if (dut_->done && !has_access_) bench_.error("done high without a request");
    if (dut_->done && done_last_) bench_.error("done high in two cycles in a row");
    if (has_access_ && dut_->done) {
      const uint64_t latency = cycle_ - access_start_;
      worst_done_ = std::max(worst_done_, latency);
      if (latency > kDoneLimit)
        bench_.error("done %" PRIu64 " cycles after the request, at most %" PRIu64 " allowed", latency, kDoneLimit);
      if (access_.write) {
        wr::NodeValue value = access_.value;
        if (!value.valid) value = wr::NodeValue{};
        value.source = access_.what;
        model_.write(access_floor_, at(cycle_, kHostAt), access_.node, value);
        ++writes_;
      } else {
        check_read();
      }
      has_access_ = false;
    } else if (has_access_ && cycle_ - access_start_ > kDoneLimit) {
      bench_.error("%s: no done within %" PRIu64 " cycles of the request", access_.what.c_str(), kDoneLimit);
      has_access_ = false;
    }
    done_last_ = dut_->done;

    if (dut_->clear) {
      model_.clear(at(cycle_, kClearAt));
      ++clears_;
      if (has_access_ || has_update_) covers_["clear_with_access"]++;
    }

    tb::tick(context_, dut_.get());
    bench_.step();
    ++cycle_;
    dut_->clear = 0;
  }

  void check_read() {
    wr::NodeReading reading;
    reading.valid = dut_->read_valid;
    reading.frequency = dut_->read_frequency;
    reading.has_time = true;
    reading.time = dut_->read_time;
    reading.has_fresh = true;
    reading.fresh = dut_->read_fresh;
    reading.now = dut_->now_time;
    reading.max_age = dut_->max_age;
    ++reads_;
    const bool expected_fresh = wr::node_fresh(reading.valid, reading.time, reading.now, reading.max_age);
    if (reading.fresh != expected_fresh)
      bench_.error("%s: read_fresh %d with TIME 0x%06x, now_time 0x%06x and max_age %u, expected %d",
                   access_.what.c_str(), reading.fresh ? 1 : 0, reading.time, reading.now, reading.max_age,
                   expected_fresh ? 1 : 0);
    const std::string problem = model_.check(access_.node, access_floor_, at(cycle_, kHostAt), reading);
    if (!problem.empty()) bench_.error("%s: %s", access_.what.c_str(), problem.c_str());
    if (!reading.valid) covers_["read_invalid"]++;
    if (reading.valid && !reading.fresh && wr::node_age(reading.now, reading.time) < (1u << 23))
      covers_["read_stale"]++;
    if (reading.valid && wr::node_age(reading.now, reading.time) >= (1u << 23)) covers_["read_future"]++;
    answer_.done = true;
    answer_.reading = reading;
    answer_.start = access_start_;
    answer_.cycle = cycle_;
  }

  void idle(uint64_t cycles) {
    for (uint64_t index = 0; index < cycles && bench_.running(); ++index) cycle();
  }

  // Run until everything queued has been offered and answered
  void settle() {
    uint64_t guard = 0;
    while ((has_update_ || has_access_ || !updates_.empty() || !accesses_.empty()) && bench_.running() &&
           guard++ < 100000)
      cycle();
    idle(2);
  }

  void offer(uint64_t due, int node, uint32_t frequency, uint32_t time) {
    updates_.push_back({due, node, frequency, time});
  }

  void host_write(uint64_t due, int node, bool valid, uint32_t frequency, uint32_t time, const std::string& what) {
    HostAccess access;
    access.due = due;
    access.write = true;
    access.node = node;
    access.value.valid = valid;
    access.value.frequency = frequency;
    access.value.time = time & wr::kNodeTimeMask;
    access.what = what;
    accesses_.push_back(access);
  }

  void host_read(uint64_t due, int node, const std::string& what) {
    HostAccess access;
    access.due = due;
    access.node = node;
    access.what = what;
    accesses_.push_back(access);
  }

  // Read one entry on its own and return the answer
  Answer read_now(int node, const std::string& what) {
    settle();
    host_read(cycle_, node, what);
    Answer answer;
    uint64_t guard = 0;
    while (bench_.running() && guard++ < 20) {
      cycle();
      if (answer_.done) {
        answer = answer_;
        break;
      }
    }
    return answer;
  }

  void read_all(const char* when) {
    settle();
    for (int node = 0; node < wr::kNodeEntries && bench_.running(); ++node)
      host_read(cycle_ + static_cast<uint64_t>(node), node, "read of node " + std::to_string(node) + " " + when);
    settle();
    bench_.progress("every entry read back %s", when);
  }

  // Every offset of an update's first cycle against a host access's, both kinds, same and other node
  void arbiter() {
    bench_.progress("update against host access at every offset");
    for (int write = 0; write < 2 && bench_.running(); ++write) {
      for (int same = 0; same < 2; ++same) {
        for (int offset = -3; offset <= 4; ++offset) {
          const int node = 10 + (offset + 3);
          const int other = same ? node : 100 + (offset + 3);
          host_write(cycle_, node, true, 0x01000000u + static_cast<uint32_t>(node), 0x100, "preload");
          settle();
          const uint64_t base = cycle_ + 6;
          const uint32_t update_frequency = 0x0A000000u + static_cast<uint32_t>(offset + 16);
          offer(base + static_cast<uint64_t>(offset + 3), other, update_frequency, 0x200);
          const std::string what = std::string(write ? "write" : "read") + " of node " + std::to_string(node) +
                                   " with an update of node " + std::to_string(other) + " at offset " +
                                   std::to_string(offset);
          if (write) {
            host_write(base + 3, node, true, 0x0B000000u + static_cast<uint32_t>(offset + 16), 0x300, what);
          } else {
            host_read(base + 3, node, what);
          }
          settle();

          // Same entry: an update offered with or before the request goes first, so a read sees it
          // and a write overwrites it
          if (same && offset <= 0) {
            const Answer answer = read_now(node, what + ", read back");
            const uint32_t expected = write ? 0x0B000000u + static_cast<uint32_t>(offset + 16) : update_frequency;
            if (answer.done && answer.reading.frequency != expected)
              bench_.error("%s: entry holds 0x%08x, expected 0x%08x", what.c_str(), answer.reading.frequency,
                           expected);
            covers_[write ? "write_after_same_cycle_update" : "read_sees_same_cycle_update"]++;
          }
        }
      }
    }

    // Updates in every cycle with back-to-back host accesses
    bench_.progress("updates in every cycle against back-to-back host accesses");
    for (int index = 0; index < 64; ++index) offer(cycle_ + static_cast<uint64_t>(index), index % 8, 0x100u * index, 0x400u + index);
    for (int index = 0; index < 24; ++index) {
      if (index % 3 == 2) {
        host_write(cycle_ + static_cast<uint64_t>(index), index % 8, true, 0xC0000000u + index, 0x500, "back-to-back write");
      } else {
        host_read(cycle_ + static_cast<uint64_t>(index), index % 8, "back-to-back read");
      }
    }
    settle();

    // A host access in the first cycle after reset
    bench_.progress("reset in traffic, then a read in the first cycle after it");
    for (int index = 0; index < 16; ++index) offer(cycle_ + static_cast<uint64_t>(index), 200 + index, 0x77u, 0x10);
    host_write(cycle_ + 3, 201, true, 0x55u, 0x20, "write cut by reset");
    idle(6);
    reset(4, true);
    host_read(cycle_, 201, "read in the first cycle after reset");
    host_read(cycle_ + 1, 0, "read in the second cycle after reset");
    settle();
    for (int node : {200, 201, 202, 215})
      if (read_now(node, "read after reset").reading.valid) bench_.error("node %d valid after reset", node);

    // Update offered in the first cycle after reset, with a write waiting
    reset(4, true);
    offer(cycle_, 9, 0x99u, 0x9);
    host_write(cycle_, 9, true, 0x98u, 0x8, "write with an update in the first cycle after reset");
    settle();
    const Answer answer = read_now(9, "read after the first-cycle race");
    if (answer.reading.frequency != 0x98u) bench_.error("node 9 holds 0x%08x, the host write must stand", answer.reading.frequency);
  }

  // Updates of one node in a row land in order, UPDATE clear drops them, and clear meets writes
  void order() {
    bench_.progress("updates of one node in a row");
    for (int index = 0; index < 12; ++index) offer(cycle_ + static_cast<uint64_t>(index), 3, 0x1000u + index, 0x10u + index);
    settle();
    Answer answer = read_now(3, "read after twelve updates");
    if (answer.reading.frequency != 0x100Bu || answer.reading.time != 0x1Bu)
      bench_.error("node 3 holds 0x%08x at 0x%06x, expected the last update", answer.reading.frequency,
                   answer.reading.time);

    // Read right after an update, in the next cycle
    offer(cycle_, 4, 0x2222u, 0x22);
    host_read(cycle_ + 1, 4, "read in the cycle after an update");
    settle();

    bench_.progress("UPDATE clear");
    dut_->update_enable = 0;
    for (int index = 0; index < 6; ++index) offer(cycle_ + 2 * static_cast<uint64_t>(index), 5, 0x3333u, 0x33);
    settle();
    dut_->update_enable = 1;
    answer = read_now(5, "read after updates with UPDATE clear");
    if (answer.reading.valid) bench_.error("node 5 valid after updates with UPDATE clear");
    if (updates_dropped_ == 0) bench_.error("no update taken and dropped with UPDATE clear");

    bench_.progress("clear against writes and updates in every cycle");
    for (int offset = -2; offset <= 4 && bench_.running(); ++offset) {
      host_write(cycle_, 40, true, 0x4000u, 0x40, "preload before clear");
      settle();
      const uint64_t base = cycle_ + 4;
      host_write(base, 41, true, 0x4100u + static_cast<uint32_t>(offset + 2), 0x41, "write against clear");
      offer(base, 42, 0x4200u, 0x42);
      const uint64_t clear_at = base + static_cast<uint64_t>(offset + 2);
      while (cycle_ < clear_at && bench_.running()) cycle();
      dut_->clear = 1;
      cycle();
      settle();
      if (read_now(40, "read after clear").reading.valid) bench_.error("node 40 valid after clear");
      read_now(41, "read of the write against clear");
      read_now(42, "read of the update against clear");
      covers_["clear_near_write"]++;
    }

    // Clear in the same cycle as a write's request and in the cycle of its done
    bench_.progress("clear with a write in one cycle");
    host_write(cycle_ + 1, 43, true, 0x4300u, 0x43, "write with clear");
    idle(1);
    dut_->clear = 1;
    cycle();
    settle();
    read_now(43, "read after a write with clear");
  }

  // Fresh and stale by max_age, time jumping backwards, and max_age 0
  void aging() {
    bench_.progress("aging");
    struct Case {
      uint32_t time;
      uint32_t now;
      uint32_t max_age;
    };
    const Case cases[] = {
        {100, 100, 0},          {100, 100, 1},        {100, 101, 1},      {100, 102, 1},
        {100, 90, 1},           {100, 90, 0},         {100, 90, 0x7FFFFF}, {0xFFFFF0, 5, 21},
        {0xFFFFF0, 5, 20},      {5, 0xFFFFF0, 0x7FFFFF}, {0, 0x7FFFFF, 0x7FFFFF}, {0, 0x800000, 0x7FFFFF},
        {0x123456, 0x123456 + 0x7FFFFF, 0x7FFFFF}, {0x123456, 0x123456 - 1, 0x7FFFFF}, {7, 7, 0x7FFFFF},
    };
    int node = 60;
    for (const Case& item : cases) {
      host_write(cycle_, node, true, 0x600u + node, item.time, "write for aging");
      settle();
      dut_->now_time = item.now & wr::kNodeTimeMask;
      dut_->max_age = item.max_age;
      const Answer answer = read_now(node, "aging read");
      const bool expected = wr::node_fresh(true, item.time & wr::kNodeTimeMask, item.now & wr::kNodeTimeMask, item.max_age);
      if (answer.done && answer.reading.fresh != expected)
        bench_.error("TIME 0x%06x at now 0x%06x and max_age %u: fresh %d, expected %d", item.time, item.now,
                     item.max_age, answer.reading.fresh ? 1 : 0, expected ? 1 : 0);
      ++node;
    }

    // The fresh bit follows now_time and max_age of the cycle of done, so a change during the access counts
    bench_.progress("time moving backwards during reads");
    host_write(cycle_, 80, true, 0x800u, 1000, "write for the moving time");
    settle();
    dut_->max_age = 10;
    for (int step = 0; step < 40 && bench_.running(); ++step) {
      host_read(cycle_, 80, "read while the time moves");
      for (int index = 0; index < 4; ++index) {
        dut_->now_time = static_cast<uint32_t>(1000 + 12 - step + index * ((step % 3) - 1)) & wr::kNodeTimeMask;
        cycle();
      }
      settle();
    }
    dut_->max_age = 0;
    dut_->now_time = 0;
  }

  // Random updates, host accesses, clears, UPDATE changes, time jumps and resets
  void random_traffic() {
    bench_.progress("random traffic");
    auto& random = bench_.random();
    uint32_t now = 0x000100;
    for (int block = 0; block < 400 && bench_.running(); ++block) {
      const uint64_t base = cycle_;
      const int span = 64;
      for (int index = 0; index < span; ++index) {
        const uint64_t due = base + static_cast<uint64_t>(index);
        const int node = random() % 4 == 0 ? static_cast<int>(random() % 256) : static_cast<int>(random() % 6);
        if (random() % 3 == 0)
          offer(due, node, static_cast<uint32_t>(random()), (now + static_cast<uint32_t>(random() % 9) - 4) & wr::kNodeTimeMask);
        if (random() % 4 == 0) {
          if (random() % 3 == 0) {
            host_write(due, node, random() % 8 != 0, static_cast<uint32_t>(random()),
                       (now + static_cast<uint32_t>(random() % 9) - 4) & wr::kNodeTimeMask, "random write");
          } else {
            host_read(due, node, "random read");
          }
        }
      }
      for (int index = 0; index < span && bench_.running(); ++index) {
        if (random() % 200 == 0) dut_->clear = 1;
        if (dut_->update_enable ? random() % 1000 == 0 : random() % 40 == 0) dut_->update_enable = !dut_->update_enable;
        if (random() % 50 == 0) now = (now + static_cast<uint32_t>(random() % 5)) & wr::kNodeTimeMask;
        if (random() % 400 == 0) now = (now - static_cast<uint32_t>(random() % 20)) & wr::kNodeTimeMask;
        if (random() % 100 == 0) {
          static const uint32_t ages[] = {0, 1, 3, 0x7FFFFF};
          dut_->max_age = ages[random() % 4];
        }
        dut_->now_time = now;
        cycle();
      }
      if (block % 100 == 99) {
        reset(3 + static_cast<int>(random() % 5), true);
        dut_->update_enable = 1;
      }
      settle();
    }
    dut_->update_enable = 1;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_node> dut_;
  tb::Bench bench_;
  std::string scenario_;
  wr::NodeMemory model_;
  uint64_t cycle_ = 0;

  std::deque<Update> updates_;
  std::deque<HostAccess> accesses_;
  bool has_update_ = false;
  Update update_;
  uint64_t update_offered_ = 0;
  bool has_access_ = false;
  HostAccess access_;
  uint64_t access_start_ = 0;
  double access_floor_ = 0.0;
  bool waiting_before_access_ = false;
  bool done_last_ = false;
  Answer answer_;

  uint64_t updates_taken_ = 0;
  uint64_t updates_dropped_ = 0;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
  uint64_t clears_ = 0;
  uint64_t resets_ = 0;
  uint64_t worst_update_wait_ = 0;
  uint64_t worst_done_ = 0;
  std::map<std::string, uint64_t> covers_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  std::string scenario = "node_arbiter";
  for (int index = 1; index < argc; ++index) {
    const std::string argument = argv[index];
    if (argument.rfind("+scenario=", 0) == 0) scenario = argument.substr(10);
  }
  NodeTest test(context.get(), scenario);
  return test.run();
}
