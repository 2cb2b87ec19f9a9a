// Testbench of wr_ctx: stimulus, lane emulator and scoreboard

#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_ctx.h"
#include "ctx_model.h"
#include "ctx_types.h"
#include "tb_util.h"
#include "verilated.h"

#ifdef CTX_TRACE
#include "verilated_vcd_c.h"
#endif

namespace ctx {

constexpr int kChannels = 32;

// Item released to a port from a given cycle on
template <typename Item>
struct Timed {
  uint64_t release;
  uint64_t order;
  Item item;
};

// Input port with a queue, presenting the oldest released item until it is taken
template <typename Item>
class InputQueue {
 public:
  void push(const Item& item, uint64_t release) {
    queue_.push_back(Timed<Item>{release, order_++, item});
    std::stable_sort(queue_.begin(), queue_.end(), [](const Timed<Item>& a, const Timed<Item>& b) {
      return a.release != b.release ? a.release < b.release : a.order < b.order;
    });
  }
  bool ready(uint64_t now) const { return !queue_.empty() && queue_.front().release <= now; }
  const Item& front() const { return queue_.front().item; }
  void pop() { queue_.erase(queue_.begin()); }
  void clear() { queue_.clear(); }
  size_t size() const { return queue_.size(); }

 private:
  std::vector<Timed<Item>> queue_;
  uint64_t order_ = 0;
};

// Host operations, one a cycle
struct HostOp {
  enum Kind { COMMIT, SHADOW } kind = COMMIT;
  uint32_t mask = 0;
  bool abort = false;
  int channel = 0;
  Cfg cfg;
  uint64_t release = 0;
};

// Counts of what a run exercised
struct Coverage {
  std::map<std::string, uint64_t> counts;
  void add(const std::string& name, uint64_t amount = 1) { counts[name] += amount; }
  uint64_t get(const std::string& name) const {
    auto found = counts.find(name);
    return found == counts.end() ? 0 : found->second;
  }
};

class Bench {
 public:
  Bench(VerilatedContext* context, tb::Bench& run)
      : context_(context), run_(run), top_(new Vtb_ctx{context}), model_(kChannels) {
    shadow_.assign(kChannels, Cfg());
    model_.set_shadow(&shadow_);
    random_.seed(run.seed() * 7919 + 17);
    field_random_.seed(run.seed() * 104729 + 3);
    locked_.assign(kChannels, false);
    lanes_.assign(kChannels, Lane());
    top_->clk = 0;
    top_->rst_n = 0;
    clear_inputs();
#ifdef CTX_TRACE
    context->traceEverOn(true);
    trace_ = new VerilatedVcdC;
    top_->trace(trace_, 99);
    trace_->open("ctx.vcd");
#endif
    top_->eval();
  }

  ~Bench() {
#ifdef CTX_TRACE
    trace_->close();
#endif
    top_->final();
    delete top_;
  }

  // Settings of the traffic
  int frame_period = 1250;
  bool frames_on = true;
  bool lane_on = false;
  int slot_min = 20;
  int slot_max = 34;
  int stall_percent = 2;
  int stall_max = 16;
  bool hold_records = false;
  bool status_on = false;
  int update_stall_percent = 0;
  int window_percent = 4;
  uint64_t ready_low_longest = 0;
  uint64_t ready_held_by_slot = 0;
  int window_delay = 440;
  uint64_t updates_seen = 0;

  uint64_t now() const { return run_.cycles(); }
  Model& model() { return model_; }
  Coverage& coverage() { return coverage_; }
  std::vector<Cfg>& shadow() { return shadow_; }
  std::mt19937_64& random() { return random_; }
  uint64_t draw(uint64_t bound) { return bound ? random_() % bound : 0; }

  // Antenna settings and lane fields come from their own stream, which leaves the traffic's draws
  // as they were before those fields existed
  uint64_t draw_field(uint64_t bound) { return bound ? field_random_() % bound : 0; }
  bool chance(int percent) { return static_cast<int>(draw(100)) < percent; }
  uint16_t frame() const { return frame_; }
  uint16_t epoch_counter() const { return epoch_; }
  bool locked(int channel) const { return locked_[channel]; }

  // Observed outputs
  std::vector<std::vector<Token>> token_log = std::vector<std::vector<Token>>(kChannels);
  std::vector<std::vector<Record>> record_log = std::vector<std::vector<Record>>(kChannels);
  std::vector<std::pair<uint64_t, int>> unlock_log;
  struct StatusSeen {
    uint64_t cycle;
    int channel;
    int state;
    uint16_t epoch;
    Cfg cfg;
    bool timed;
  };
  std::vector<StatusSeen> status_log;
  uint64_t tokens_seen = 0;
  uint64_t records_seen = 0;
  uint64_t late_seen = 0;
  uint64_t detection_cycle = 0;
  uint64_t event_cycle[4] = {0, 0, 0, 0};
  uint64_t commit_cycle = 0;
  struct CommitSeen {
    uint64_t cycle;
    uint32_t mask;
    bool abort;
    uint16_t epoch;
  };
  std::vector<CommitSeen> commit_log;

  // Stimulus
  void detection(const Detection& item, uint64_t delay = 0) { detections_.push(item, now() + delay); }
  void event(Source source, const Event& item, uint64_t delay = 0) {
    events_[source].push(item, now() + delay);
  }
  void host(const HostOp& op) { host_ops_.push_back(op); }
  void commit(uint32_t mask, bool abort, uint64_t at = 0) {
    HostOp op;
    op.kind = HostOp::COMMIT;
    op.mask = mask;
    op.abort = abort;
    op.release = at;
    host(op);
  }
  void write_shadow(int channel, const Cfg& cfg) {
    HostOp op;
    op.kind = HostOp::SHADOW;
    op.channel = channel;
    op.cfg = cfg;
    host(op);
  }
  void status(int channel) { status_queue_.push_back(channel); }

  // A status read whose request starts in a given cycle; false while another is waiting
  bool status_at(int channel, uint64_t cycle) {
    if (timed_channel_ >= 0 || cycle < now() + 1) {
      return false;
    }
    timed_channel_ = channel;
    timed_cycle_ = cycle;
    return true;
  }
  bool timed_waiting() const { return timed_channel_ >= 0; }
  uint64_t timed_request() const { return timed_request_; }
  bool host_idle() const { return host_ops_.empty(); }

  // Reset for a number of cycles, dropping everything in flight
  void reset(int cycles) {
    run_.progress("reset for %d cycles", cycles);
    in_reset_ = true;
    for (int index = 0; index < cycles && run_.running(); ++index) {
      cycle();
    }
    in_reset_ = false;
    model_.reset();
    shadow_.assign(kChannels, Cfg());
    locked_.assign(kChannels, false);
    lanes_.assign(kChannels, Lane());
    detections_.clear();
    for (auto& source : events_) {
      source.clear();
    }
    host_ops_.clear();
    commit_allowed_ = false;
    commit_waited_ = false;
    commit_count_ = 0;
    ready_low_ = 0;
    ready_limit_ = 0;
    blocked_seen_ = false;
    ready_late_ = false;
    status_queue_.clear();
    status_pending_ = -1;
    timed_channel_ = -1;
    status_expected_cycle_ = 0;
    status_idle_ = true;
    unlock_expected_ = -1;
    accepted_.clear();
    frame_ = 0xFFFF;
    next_done_ = now() + 40;
    epoch_ = 0;
    pass_expected_.clear();
    pass_served_.clear();
    pass_frame_valid_ = false;
    token_busy_until_ = 0;
    record_stall_until_ = 0;
    update_waiting_.clear();
    took_token_ = false;
    took_detection_ = false;
    took_events_ = 0;
    unlocked_ = -1;
    answered_ = false;
  }

  void run(uint64_t cycles) {
    for (uint64_t index = 0; index < cycles && run_.running(); ++index) {
      cycle();
    }
  }

  void run_frames(int frames) { run(static_cast<uint64_t>(frames) * frame_period); }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t index = 0; index < limit && run_.running(); ++index) {
      if (done()) {
        return true;
      }
      cycle();
    }
    return done();
  }

  // Token of a channel as it leaves, waiting at most a number of frames
  bool next_token(int channel, Token& token, int frames = 4) {
    size_t seen = token_log[channel].size();
    bool found = run_until([&] { return token_log[channel].size() > seen; },
                           static_cast<uint64_t>(frames) * frame_period + 200);
    if (found) {
      token = token_log[channel][seen];
    }
    return found;
  }

  int last_state(int channel) const {
    return token_log[channel].empty() ? -1 : token_log[channel].back().state;
  }

  uint16_t last_token_frame(int channel) const {
    return token_log[channel].empty() ? 0 : token_log[channel].back().frame;
  }

  // Empty every queue and check that the model expects nothing more
  void drain(uint64_t limit = 20000) {
    bool lane = lane_on;
    lane_on = false;
    run_until(
        [&] {
          bool empty = host_ops_.empty() && detections_.size() == 0 && status_pending_ < 0;
          for (auto& source : events_) {
            empty = empty && source.size() == 0;
          }
          for (auto& queue : model_.records) {
            empty = empty && queue.empty();
          }
          return empty && update_waiting_.empty() &&
                 model_.tokens.size() <= static_cast<size_t>(kChannels);
        },
        limit);
    if (!update_waiting_.empty()) {
      run_.error("node memory update of %s never came", update_waiting_.front().text().c_str());
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      if (!model_.records[channel].empty()) {
        run_.error("channel %d: %zu expected records never came, first %s", channel,
                   model_.records[channel].size(), model_.records[channel].front().text().c_str());
      }
    }
    lane_on = lane;
  }

  // Settings that enable a channel
  static Cfg enabled(int rate, int length_limit = 128) {
    Cfg cfg;
    cfg.enable = 1;
    cfg.rate = rate;
    cfg.length_limit = length_limit;
    return cfg;
  }

  // One clock
  void cycle() {
    drive();
    top_->clk = 0;
    top_->eval();
    dump();
    context_->timeInc(1);
    if (!in_reset_) {
      check();
    }
    top_->clk = 1;
    top_->eval();
    dump();
    context_->timeInc(1);
    advance();
    run_.step();
  }

 private:
  struct Scheduled {
    int64_t fire;
    bool is_detection;
    Source source;
    Event event;
    Detection detection;
  };

  // What the emulated lane units know of a channel
  struct Lane {
    uint16_t epoch = 0;
    int state = -1;
    int64_t window_due = -1;
    bool window_waiting = false;
    bool frame_posted = false;
    std::vector<Scheduled> scheduled;
  };

  void dump() {
#ifdef CTX_TRACE
    trace_->dump(context_->time());
    trace_->flush();
#endif
  }

  void clear_inputs() {
    top_->frame_done = 0;
    top_->frame_bank = 0;
    top_->frame_number = 0;
    top_->token_ready = 0;
    top_->detection_valid = 0;
    top_->event_valid = 0;
    top_->record_ready = 0;
    top_->update_ready = 0;
    top_->commit_valid = 0;
    top_->commit_mask = 0;
    top_->commit_abort = 0;
    top_->commit_epoch = 0;
    top_->shadow_write = 0;
    top_->shadow_write_channel = 0;
    top_->status_req = 0;
    top_->status_channel = 0;
  }

  // Inputs for this cycle
  void drive() {
    top_->rst_n = in_reset_ ? 0 : 1;

    // Frames
    done_now_ = frames_on && !in_reset_ && now() >= next_done_;
    top_->frame_done = done_now_;
    if (done_now_) {
      top_->frame_number = static_cast<uint16_t>(frame_ + 1);
      top_->frame_bank = static_cast<uint16_t>(frame_ + 1) & 1;
    }

    // Token sink: a slot of the mixer per token
    top_->token_ready = !in_reset_ && now() >= token_busy_until_;

    // Record sink with short stalls
    if (!hold_records && now() >= record_stall_until_ && chance(stall_percent)) {
      record_stall_until_ = now() + 1 + draw(stall_max);
    }
    top_->record_ready = !in_reset_ && !hold_records && now() >= record_stall_until_;

    // Node memory update sink, stalled from its own stream so the traffic draws stay as they were
    top_->update_ready = !in_reset_ &&
        !(update_stall_percent > 0 &&
          static_cast<int>(draw_field(100)) < update_stall_percent);

    // Detections and events
    top_->detection_valid = detections_.ready(now());
    if (detections_.ready(now())) {
      write_port(top_->detection, detections_.front().pack());
    }
    uint8_t valid = 0;
    for (int source = 0; source < 4; ++source) {
      if (events_[source].ready(now())) {
        valid |= 1 << source;
        auto words = events_[source].front().pack();
        switch (source) {
          case SRC_VIT: write_port(top_->vit_event, words); break;
          case SRC_FSYNC: write_port(top_->fsync_event, words); break;
          case SRC_TRK: write_port(top_->trk_event, words); break;
          default: write_port(top_->tsrch_event, words); break;
        }
      }
    }
    top_->event_valid = valid;

    // Host: one commit or shadow write a cycle, never a write to a locked shadow
    top_->commit_valid = 0;
    top_->shadow_write = 0;
    host_now_ = -1;
    if (!in_reset_ && !host_ops_.empty() && host_ops_.front().release <= now()) {
      const HostOp& op = host_ops_.front();
      if (op.kind == HostOp::COMMIT) {
        if (commit_allowed_) {
          top_->commit_valid = 1;
          top_->commit_mask = op.mask;
          top_->commit_abort = op.abort;
          top_->commit_epoch = static_cast<uint16_t>(epoch_ + 1);
          host_now_ = 0;
        }
      } else if (!locked_[op.channel]) {
        top_->shadow_write = 1;
        top_->shadow_write_channel = op.channel;
        write_port(top_->shadow_write_cfg, op.cfg.pack());
        host_now_ = 1;
      }
    }

    // Status reads, holding the request until the answer. A timed read keeps the port free for a
    // few cycles before its cycle, so that it starts exactly then.
    bool timed_near = timed_channel_ >= 0 && now() + 8 >= timed_cycle_;
    if (!in_reset_ && status_pending_ < 0 && timed_channel_ >= 0 && now() >= timed_cycle_) {
      if (now() > timed_cycle_) {
        run_.error("timed status read of channel %d started %llu cycles late", timed_channel_,
                   static_cast<unsigned long long>(now() - timed_cycle_));
      }
      status_pending_ = timed_channel_;
      timed_channel_ = -1;
      timed_request_ = now();
      status_timed_ = true;
    } else if (!in_reset_ && status_pending_ < 0 && !status_queue_.empty() &&
               now() >= status_gap_until_ && !timed_near) {
      status_pending_ = status_queue_.front();
      status_timed_ = false;
      status_queue_.pop_front();
    }
    top_->status_req = status_pending_ >= 0;
    top_->status_channel = status_pending_ >= 0 ? status_pending_ : 0;
  }

  // Observe the cycle and run the model
  void check() {
    model_.begin_cycle();
    took_token_ = top_->token_valid && top_->token_ready;
    took_detection_ = top_->detection_valid && top_->detection_ready;
    took_events_ = top_->event_valid & top_->event_ready;
    unlocked_ = top_->unlock_valid ? static_cast<int>(top_->unlock_channel) : -1;
    answered_ = top_->status_valid;

    // Write-stage operation
    bool op_valid = top_->op_valid;
    int op_kind = top_->op_kind;
    int op_channel = top_->op_channel;
    if (!accepted_.empty()) {
      const Accepted& taken = accepted_.front();
      if (!op_valid || op_kind != taken.kind || op_channel != taken.channel) {
        run_.error("input taken in the previous cycle (kind %d channel %d) not applied: op %d kind %d "
                   "channel %d",
                   taken.kind, taken.channel, op_valid, op_kind, op_channel);
      }
    }
    if (op_valid) {
      switch (op_kind) {
        case OP_COMMIT:
          model_.op_commit(op_channel);
          coverage_.add("op commit");
          break;
        case OP_TOKEN:
          if (pass_frame_valid_ && top_->op_frame == pass_frame_) {
            if (!pass_served_.empty() && op_channel <= pass_served_.back()) {
              run_.error("token operations out of order: %d after %d", op_channel, pass_served_.back());
            }
            pass_served_.push_back(op_channel);
          }
          model_.op_token(op_channel, top_->op_frame, top_->op_frame & 1);
          break;
        case OP_DETECT:
        case OP_VIT:
        case OP_FSYNC:
        case OP_TRK:
        case OP_TSRCH:
          if (accepted_.empty()) {
            run_.error("write stage applies an input that was never taken");
          } else {
            const Accepted& taken = accepted_.front();
            if (taken.kind == OP_DETECT) {
              model_.op_detection(taken.detection);
            } else {
              model_.op_event(taken.event);
            }
          }
          break;
        default:
          run_.error("write stage shows operation kind %d", op_kind);
          break;
      }
    }
    accepted_.clear();
    if (static_cast<bool>(top_->op_late) != model_.late) {
      const Model::Channel& c = model_.channel(op_channel % kChannels);
      run_.error("late result flag %d, model %d (op kind %d channel %d, last token %lld, hit due %lld, "
                 "header due %lld)",
                 top_->op_late, model_.late, op_kind, op_channel, static_cast<long long>(c.last_token),
                 static_cast<long long>(c.hit_due), static_cast<long long>(c.header_due));
    }
    if (top_->op_late) {
      ++late_seen;
    }

    // Commit pulse
    if (host_now_ == 0) {
      const HostOp& op = host_ops_.front();
      model_.commit(op.mask, op.abort, static_cast<uint16_t>(epoch_ + 1));
      if (commit_count_ > 0) {
        uint64_t gap = now() - commit_cycle;
        coverage_.add(gap > 8 ? "commit gap over 8" : "commit gap " + std::to_string(gap));
      }
      ++commit_count_;
      commit_cycle = now();
      commit_log.push_back({now(), op.mask, op.abort, static_cast<uint16_t>(epoch_ + 1)});
      coverage_.add(op.abort ? "abort" : "commit");
      if (commit_waited_) {
        coverage_.add("commit as soon as allowed");
      }
      commit_waited_ = false;
    } else if (!host_ops_.empty() && host_ops_.front().kind == HostOp::COMMIT &&
               host_ops_.front().release <= now()) {
      commit_waited_ = true;
      if (!commit_ready_seen_) {
        coverage_.add("commit held by ready");
      }
    }

    // A COMMIT write completes only in a cycle with commit_ready high and commit_valid low, and
    // commit_valid follows in the next cycle
    commit_allowed_ = top_->commit_ready && !top_->commit_valid;
    commit_ready_seen_ = top_->commit_ready;

    // Wait states of a COMMIT write: at most 2 M after a COMMIT of M channels, or until an abort
    // that waits for its aborted-record slot has adopted, 2 x CHANNELS + 2 cycles after the slot
    // frees (design of wr_ctx, Commit handshake)
    if (host_now_ == 0) {
      ready_limit_ = now() + 2 * static_cast<uint64_t>(__builtin_popcount(host_ops_.front().mask));
    }
    if (model_.abort_blocked()) {
      blocked_last_ = now();
      blocked_seen_ = true;
    }
    ready_low_ = top_->commit_ready ? 0 : ready_low_ + 1;
    ready_low_longest = std::max(ready_low_longest, ready_low_);
    uint64_t allowed = ready_limit_;
    if (blocked_seen_) {
      allowed = std::max(allowed, blocked_last_ + 2 * kChannels + 2);
    }
    if (!top_->commit_ready && now() > allowed) {
      if (!ready_late_) {
        run_.error("commit_ready low %llu cycles after the last COMMIT's walk may end (cycle %llu)",
                   static_cast<unsigned long long>(now() - allowed),
                   static_cast<unsigned long long>(allowed));
      }
      ready_late_ = true;
    } else {
      ready_late_ = false;
    }
    if (!top_->commit_ready && now() > ready_limit_) {
      ++ready_held_by_slot;
    }

    // Shadow unlock, one cycle after the adoption
    int expected_unlock = unlock_expected_;
    model_.end_cycle();
    unlock_expected_ = model_.unlock_expected;
    if (top_->unlock_valid) {
      unlock_log.push_back({now(), top_->unlock_channel});
      if (expected_unlock != static_cast<int>(top_->unlock_channel)) {
        run_.error("unlock of channel %d, expected %d", top_->unlock_channel, expected_unlock);
      }
    } else if (expected_unlock >= 0) {
      run_.error("no unlock for channel %d", expected_unlock);
    }

    // Inputs taken this cycle
    if (top_->detection_valid && top_->detection_ready) {
      Accepted taken;
      taken.kind = OP_DETECT;
      taken.detection = detections_.front();
      taken.channel = taken.detection.channel;
      accepted_.push_back(taken);
      detection_cycle = now();

    }
    for (int source = 0; source < 4; ++source) {
      if (((top_->event_valid >> source) & 1) && ((top_->event_ready >> source) & 1)) {
        Accepted taken;
        taken.kind = OP_VIT + source;
        taken.event = events_[source].front();
        taken.channel = taken.event.channel;
        accepted_.push_back(taken);
        event_cycle[source] = now();
      }
    }
    if (accepted_.size() > 1) {
      run_.error("%zu inputs taken in one cycle", accepted_.size());
    }

    // Tokens
    if (top_->token_valid && top_->token_ready) {
      Token token = Token::unpack(read_port(top_->token, TOKEN_W));
      if (model_.tokens.empty()) {
        run_.error("unexpected token %s", token.text().c_str());
      } else {
        const Token& expected = model_.tokens.front();
        if (!(token == expected)) {
          run_.error("token %s, expected %s", token.text().c_str(), expected.text().c_str());
        }
        model_.tokens.pop_front();
      }
      if (token.channel < kChannels) {
        token_log[token.channel].push_back(token);
        if (lane_on) {
          lane_token(token);
        }
      }
      ++tokens_seen;
      coverage_.add(std::string("token ") + state_name(token.state));
      if (token.first) {
        coverage_.add("first token");
      }
      if (token.aid_active) {
        coverage_.add("token aid_active");
      } else if (token.cfg.aid_enable) {
        coverage_.add("token in the aided quiet time");
      }
      if (token.lane_weighted == 3 && token.lane_shift[0] != token.lane_shift[1]) {
        coverage_.add("token two lanes");
      }
    }

    // Node memory updates, in the order of their DECODED records
    if (top_->update_valid && top_->update_ready) {
      const uint64_t bits = static_cast<uint64_t>(top_->update);
      const int node = static_cast<int>((bits >> 56) & 0xFF);
      const uint32_t frequency = static_cast<uint32_t>(bits >> 24);
      const uint32_t time = static_cast<uint32_t>(bits & 0xFFFFFF);
      if (update_waiting_.empty()) {
        run_.error("node memory update (node %d) without a DECODED record", node);
      } else {
        const Record& source = update_waiting_.front();
        const uint32_t want_time = static_cast<uint32_t>((source.stamp >> 30) & 0xFFFFFF);
        if (node != source.node || frequency != source.frequency || time != want_time) {
          run_.error("node memory update node %d freq 0x%08x time 0x%06x, expected %d 0x%08x "
                     "0x%06x", node, frequency, time, source.node, source.frequency, want_time);
        }
        update_waiting_.pop_front();
      }
      ++updates_seen;
      coverage_.add("node update");
    }

    // Records
    if (top_->record_valid && top_->record_ready) {
      Record record = Record::unpack(read_port(top_->record, RECORD_W));
      int channel = record.channel;
      if (record.valid && record.status == RS_DECODED && !record.discard) {
        if (!update_waiting_.empty()) {
          run_.error("DECODED record passed with the update of an earlier one still waiting");
        }
        update_waiting_.push_back(record);
      }
      if (record.aided) {
        coverage_.add("record aided");
      }
      if (channel >= kChannels || model_.records[channel].empty()) {
        run_.error("unexpected record %s", record.text().c_str());
      } else {
        const Record& expected = model_.records[channel].front();
        if (!(record == expected)) {
          run_.error("record %s\n    expected %s", record.text().c_str(), expected.text().c_str());
        }
        if (expected.status == RS_ABORTED && expected.valid) {
          model_.aborted_taken(channel);
        }
        model_.records[channel].pop_front();
      }
      if (channel < kChannels) {
        record_log[channel].push_back(record);
      }
      ++records_seen;
      if (record.discard) {
        coverage_.add("discard");
      } else {
        static const char* names[] = {"DECODED", "CRC_ERROR", "HEADER", "NO_TIMING",
                                      "NO_SYNC", "LOST_LOCK", "BUSY",   "ABORTED"};
        coverage_.add(std::string("record ") + names[record.status & 7]);
        if (record.status == RS_ABORTED && (record.flags & 2)) {
          coverage_.add("aborted in burst");
        }
        coverage_.add("record antenna " + std::to_string(record.antenna));
        if (record.b_share != 0) {
          coverage_.add("record b_share");
        }
      }
    }

    // Status answers exactly two cycles after the request is first seen
    if (top_->status_valid) {
      if (status_expected_cycle_ != now()) {
        run_.error("status answer at an unexpected cycle");
      } else {
        Model::Status& want = status_answer_;
        Cfg got;
        auto words = read_port(top_->status_cfg, CFG_W);
        BitReader reader(words, CFG_W);
        got.get(reader);
        status_log.push_back({now(), status_channel_, static_cast<int>(top_->status_state),
                              static_cast<uint16_t>(top_->status_epoch), got, status_timed_});
        if (top_->status_state != want.state || top_->status_epoch != want.epoch ||
            top_->status_pending != want.pending || got != want.cfg) {
          run_.error("status of channel %d: state %d epoch %u pending %d rate %d enable %d, expected "
                     "state %d epoch %u pending %d rate %d enable %d",
                     status_channel_, top_->status_state, top_->status_epoch, top_->status_pending,
                     got.rate, got.enable, want.state, want.epoch, want.pending, want.cfg.rate,
                     want.cfg.enable);
        }
        coverage_.add("status");
      }
    } else if (status_expected_cycle_ == now() && status_expected_cycle_ != 0) {
      run_.error("status answer missing");
    }
    if (top_->status_req && status_idle_) {
      status_channel_ = top_->status_channel;
      status_answer_ = model_.status(status_channel_);
      status_expected_cycle_ = now() + 2;
      status_idle_ = false;
    }

    // Frame passes: every channel that stayed on got its token operation
    if (done_now_) {
      close_pass();
      model_.frame_done(static_cast<uint16_t>(frame_ + 1));
      pass_frame_ = static_cast<uint16_t>(frame_ + 1);
      pass_frame_valid_ = true;
      pass_expected_.clear();
      pass_served_.clear();
      for (int channel = 0; channel < kChannels; ++channel) {
        pass_expected_.push_back(model_.channel(channel).state != OFF);
      }
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      if (!pass_expected_.empty() && model_.channel(channel).state == OFF) {
        pass_expected_[channel] = false;
      }
    }
  }

  void close_pass() {
    if (!pass_frame_valid_) {
      return;
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      if (pass_expected_[channel] &&
          std::find(pass_served_.begin(), pass_served_.end(), channel) == pass_served_.end()) {
        run_.error("channel %d got no token operation in frame %u", channel, pass_frame_);
      }
    }
  }

  // After the clock edge: take what the ports accepted in the cycle
  void advance() {
    if (in_reset_) {
      return;
    }
    if (done_now_) {
      frame_ = static_cast<uint16_t>(frame_ + 1);
      next_done_ = now() + frame_period;
    }
    if (took_token_) {
      token_busy_until_ = now() + slot_min + draw(slot_max - slot_min + 1);
    }
    if (took_detection_) {
      detections_.pop();
    }
    for (int source = 0; source < 4; ++source) {
      if ((took_events_ >> source) & 1) {
        events_[source].pop();
      }
    }

    // Unlock first, so that a COMMIT in the same cycle keeps its lock
    if (unlocked_ >= 0 && unlocked_ < kChannels) {
      locked_[unlocked_] = false;
    }
    if (host_now_ == 0) {
      const HostOp& op = host_ops_.front();
      epoch_ = static_cast<uint16_t>(epoch_ + 1);
      for (int channel = 0; channel < kChannels; ++channel) {
        if ((op.mask >> channel) & 1) {
          locked_[channel] = true;
        }
      }
      host_ops_.pop_front();
    } else if (host_now_ == 1) {
      shadow_[host_ops_.front().channel] = host_ops_.front().cfg;
      host_ops_.pop_front();
    }
    if (answered_) {
      status_pending_ = -1;
      status_gap_until_ = now() + 2;
    }
    if (!status_idle_ && status_expected_cycle_ <= now()) {
      status_idle_ = true;
    }
  }

  // Lane units react to the channel's tokens
  void lane_token(const Token& token);
  void lane_event(Lane& lane, int64_t at, Source source, int code, const Token& token,
                  uint64_t data = 0, uint32_t aux = 0) {
    Scheduled item;
    item.fire = at;
    item.is_detection = false;
    item.source = source;
    item.event.code = code;
    item.event.channel = token.channel;
    item.event.epoch = token.epoch;
    item.event.data = data;
    item.event.aux = aux;
    lane.scheduled.push_back(item);
  }

  struct Accepted {
    int kind = 0;
    int channel = 0;
    Detection detection;
    Event event;
  };

#ifdef CTX_TRACE
  VerilatedVcdC* trace_ = nullptr;
#endif
  VerilatedContext* context_;
  tb::Bench& run_;
  Vtb_ctx* top_;
  Model model_;
  std::vector<Cfg> shadow_;
  std::vector<bool> locked_;
  std::vector<Lane> lanes_;
  std::mt19937_64 random_;
  std::mt19937_64 field_random_;
  Coverage coverage_;

  bool in_reset_ = false;
  bool done_now_ = false;
  uint64_t next_done_ = 40;
  uint16_t frame_ = 0xFFFF;
  uint16_t epoch_ = 0;
  uint64_t token_busy_until_ = 0;
  uint64_t record_stall_until_ = 0;
  std::deque<Record> update_waiting_;

  InputQueue<Detection> detections_;
  InputQueue<Event> events_[4];
  std::deque<HostOp> host_ops_;
  int host_now_ = -1;
  bool commit_allowed_ = false;
  bool commit_ready_seen_ = true;
  bool commit_waited_ = false;
  uint64_t ready_low_ = 0;
  uint64_t ready_limit_ = 0;
  uint64_t blocked_last_ = 0;
  bool blocked_seen_ = false;
  bool ready_late_ = false;
  uint64_t commit_count_ = 0;
  std::vector<Accepted> accepted_;
  int unlock_expected_ = -1;
  bool took_token_ = false;
  bool took_detection_ = false;
  uint8_t took_events_ = 0;
  int unlocked_ = -1;
  bool answered_ = false;

  std::deque<int> status_queue_;
  int status_pending_ = -1;
  int timed_channel_ = -1;
  bool status_timed_ = false;
  uint64_t timed_cycle_ = 0;
  uint64_t timed_request_ = 0;
  uint64_t status_gap_until_ = 0;
  bool status_idle_ = true;
  uint64_t status_expected_cycle_ = 0;
  int status_channel_ = 0;
  Model::Status status_answer_;

  bool pass_frame_valid_ = false;
  uint16_t pass_frame_ = 0;
  std::vector<bool> pass_expected_;
  std::vector<int> pass_served_;
};

}  // namespace ctx
