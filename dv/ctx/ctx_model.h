// Reference model of the wr_ctx channel state machines

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "ctx_types.h"

namespace ctx {

// Frames a symbol lasts, as a shift: 64 x 2^(5 - r)
inline int symbol_shift(int rate) { return rate > 5 ? 6 : 11 - rate; }

// Tokens during which failed detections write no record
inline int64_t quiet_tokens(int rate) { return static_cast<int64_t>(LONGEST_CODED) << symbol_shift(rate); }

inline bool length_valid(int length) { return length >= 8 && length <= 128; }

inline int coded_symbols(int length) { return 2 * (16 + 8 * length + 32 + 6); }

// Frames of the aided quiet time: the longest burst that LENGTH_LIMIT allows
inline int64_t aid_quiet_frames(const Cfg& cfg) {
  const int64_t bytes = cfg.length_limit < 128 ? cfg.length_limit : 128;
  return (236 + 16 * bytes) << symbol_shift(cfg.rate);
}

class Model {
 public:
  struct Commit {
    uint16_t epoch = 0;
    bool abort = false;
  };

  struct Channel {
    int state = OFF;
    uint16_t epoch = 0;
    bool changed = false;

    // Commit taken by the pipeline, and those still waiting for it in COMMIT order
    bool pending = false;
    uint16_t pending_epoch = 0;
    bool pending_abort = false;
    std::deque<Commit> waiting;

    // Adoption of a plain commit to a searching channel
    bool adopt_wait = false;
    int adopt_tokens = 0;

    uint16_t sequence = 0;
    bool burst_open = false;
    bool hit_held = false;
    int64_t hit_due = 0;
    bool header_held = false;
    bool header_applied = false;
    int64_t header_job = 0;
    int64_t header_due = 0;
    int length = 0;
    bool drain_hold = false;
    bool decoded = false;
    bool drain_late = false;
    int64_t drain_exit = 0;
    int64_t quiet = 0;
    Cfg active;
    bool cfg_valid = false;
    int64_t last_token = -1;
    bool aborted_out = false;

    // Burst information for records and tokens
    uint32_t coarse_word = 0;
    uint32_t peak = 0;
    uint32_t floor_level = 0;
    int exponent = 0;
    int timing_offset = 0;
    uint64_t sync_stamp = 0;
    int inverted = 0;
    int node = 0;
    uint32_t loop_word = 0;
    int esn0 = 0;
    int b_share = 0;
    int lane_weighted = 0;
    int lane_shift[2] = {0, 0};

    // Aided search: the adopted AID_ENABLE, the quiet time and the burst's count towards it
    bool aid_enable = false;
    int64_t aid_quiet = 0;
    int64_t aid_count = 0;
    bool token_quiet = false;
    int aided = 0;
    uint16_t hit_window = 0;
  };

  struct Status {
    int state = 0;
    uint16_t epoch = 0;
    int pending = 0;
    Cfg cfg;
  };

  explicit Model(int channels) : channels_(channels) { reset(); }

  // Shadow bank as the testbench holds it
  void set_shadow(const std::vector<Cfg>* shadow) { shadow_ = shadow; }

  void reset() {
    channel_.assign(channels_, Channel());
    tokens.clear();
    records.assign(channels_, std::deque<Record>());
    current_abs_ = -1;
    current_frame_ = 0xFFFF;
    late = false;
    unlock_now_ = -1;
    unlock_expected = -1;
    adoptions = 0;
    late_count = 0;
  }

  int channels() const { return channels_; }
  const Channel& channel(int index) const { return channel_[index]; }

  // Frame numbers as the channelizer announces them
  void frame_done(uint16_t frame) {
    if (current_abs_ < 0) {
      current_abs_ = frame;
    } else {
      current_abs_ += static_cast<uint16_t>(frame - current_frame_);
    }
    current_frame_ = frame;
  }

  int64_t unwrap(uint16_t frame) const {
    int16_t offset = static_cast<int16_t>(static_cast<uint16_t>(frame - current_frame_));
    return current_abs_ + offset;
  }

  // Start of a cycle's write-stage work
  void begin_cycle() {
    late = false;
    unlock_now_ = -1;
  }

  // COMMIT pulse, after the write stage of the same cycle
  void commit(uint32_t mask, bool abort, uint16_t epoch) {
    for (int index = 0; index < channels_; ++index) {
      if (!((mask >> index) & 1)) {
        continue;
      }
      Channel& c = channel_[index];

      // A plain commit to a channel whose abort has not taken effect joins the abort
      if (!abort && !c.waiting.empty() && c.waiting.back().abort) {
        c.waiting.back().epoch = epoch;
      } else if (!abort && c.waiting.empty() && c.pending && c.pending_abort) {
        c.pending_epoch = epoch;
      } else {
        c.waiting.push_back(Commit{epoch, abort});
      }
      if (unlock_now_ == index) {
        unlock_now_ = -1;
      }
    }
  }

  // End of a cycle: the unlock that the next cycle must show
  void end_cycle() { unlock_expected = unlock_now_; }

  // Operations in write-stage order
  void op_commit(int index) {
    Channel& c = channel_[index];
    take_commit(index, c);
    plain_adoption(index, c, false, false);
  }

  void op_detection(const Detection& d) {
    if (d.channel >= channels_) {
      return;
    }
    Channel& c = channel_[d.channel];
    take_commit(d.channel, c);
    if (d.epoch == c.epoch && d.hit && c.state == SEARCH && !c.hit_held) {
      c.hit_held = true;
      c.hit_due = unwrap(d.window_frame) + HIT_APPLY_FRAMES;
      flag_late(c.hit_due < next_token(c));
      c.coarse_word = d.nco_word;
      c.peak = d.peak;
      c.floor_level = d.floor_level;
      c.exponent = d.exponent;
      c.timing_offset = 0;
      c.sync_stamp = 0;
      c.inverted = 0;
      c.node = 0;
      c.loop_word = 0;
      c.esn0 = 0;
      c.b_share = 0;
      c.lane_weighted = d.lane_weighted;
      c.lane_shift[0] = d.lane_shift[0];
      c.lane_shift[1] = d.lane_shift[1];
      c.aided = d.aided;
      c.hit_window = d.window_frame;
    }
    plain_adoption(d.channel, c, false, false);
  }

  void op_event(const Event& e) {
    if (e.channel >= channels_) {
      return;
    }
    Channel& c = channel_[e.channel];
    take_commit(e.channel, c);
    bool current = (e.epoch == c.epoch);
    bool ended = false;
    switch (e.code) {
      case EV_TIMING_DONE:
        if (current && c.state == TIMING) {
          move(c, TRACK);
          c.timing_offset = static_cast<int>(e.aux & 15);
        }
        break;
      case EV_NO_TIMING:
      case EV_NO_SYNC:
        if (current && c.state == (e.code == EV_NO_TIMING ? TIMING : TRACK)) {
          ended = true;
          if (c.quiet == 0) {
            burst_record(e.channel, c, e.code == EV_NO_TIMING ? RS_NO_TIMING : RS_NO_SYNC, 0, 0,
                         false, false, 0);
            if (c.aid_enable) {
              c.aid_quiet = c.aid_count;
              ++aid_quiet_starts;
            }
          }
        }
        break;
      case EV_LOSS_OF_LOCK:
      case EV_BUSY:
        if (current && (c.state == TRACK || c.state == FRAME)) {
          ended = true;
          burst_record(e.channel, c, e.code == EV_BUSY ? RS_BUSY : RS_LOST_LOCK,
                       c.header_applied ? c.node : 0, c.header_applied ? c.length : 0, false,
                       false, 0);
          c.quiet = quiet_tokens(c.active.rate);
        }
        break;
      case EV_SYNC:
        if (current && c.state == TRACK) {
          move(c, FRAME);
          c.sync_stamp = e.data;
          c.inverted = static_cast<int>(e.aux & 1);
        }
        break;
      case EV_FRAME_COMPLETE:
        if (current && c.state == FRAME) {
          move(c, DRAIN);
          c.header_held = false;
          c.drain_hold = false;
          c.decoded = false;
          c.drain_late = false;
          c.drain_exit = unwrap(e.frame) + DRAIN_FRAMES;
          c.loop_word = static_cast<uint32_t>(e.data);
          c.esn0 = static_cast<int>(e.aux & 0xFFFF);
          c.b_share = static_cast<int>((e.aux >> 16) & 0xFF);
        }
        break;
      case EV_HEADER:
        if (current && c.state == FRAME && !c.header_held && !c.header_applied) {
          c.header_held = true;
          c.header_job = unwrap(e.frame);
          c.header_due = c.header_job + HEADER_APPLY_FRAMES;
          flag_late(c.header_due < next_token(c));
          c.length = static_cast<int>(e.data & 0xFF);
          c.node = static_cast<int>((e.data >> 8) & 0xFF);
        }
        break;
      case EV_DECODE_DONE:
        if (current && c.state == DRAIN && !c.drain_hold && !c.decoded) {
          c.decoded = true;
          burst_record(e.channel, c, (e.aux & 1) ? RS_DECODED : RS_CRC_ERROR,
                       static_cast<int>((e.data >> 8) & 0xFF), static_cast<int>(e.data & 0xFF),
                       true, (e.aux >> 1) & 1, (e.aux >> 2) & 1);
        } else if ((e.aux >> 1) & 1) {
          Record discard;
          discard.channel = e.channel;
          discard.epoch = e.epoch;
          discard.discard = 1;
          discard.buffer = (e.aux >> 2) & 1;
          records[e.channel].push_back(discard);
        }
        break;
      default:
        break;
    }
    if (ended) {
      end_burst(c);
    }
    plain_adoption(e.channel, c, ended, false);
  }

  void op_token(int index, uint16_t frame, int bank) {
    Channel& c = channel_[index];
    take_commit(index, c);
    int64_t now = unwrap(frame);
    c.last_token = now;
    bool ended = false;
    bool due = false;
    if (c.state != OFF && c.quiet > 0) {
      --c.quiet;
    }
    c.token_quiet = c.aid_quiet > 0;
    if (c.aid_quiet > 0 && --c.aid_quiet == 0) {
      ++aid_quiet_counted;
    }
    if ((c.state == TIMING || c.state == TRACK) && c.aid_count > 0) {
      --c.aid_count;
    }
    switch (c.state) {
      case SEARCH:
        if (c.hit_held && now >= c.hit_due) {
          move(c, TIMING);
          c.hit_held = false;
          c.burst_open = true;
          const int64_t left = aid_quiet_frames(c.active) - 1 -
                               static_cast<uint16_t>(frame - c.hit_window);
          c.aid_count = left > 0 ? left : 0;
        } else if (c.adopt_wait) {
          due = (++c.adopt_tokens == HIT_APPLY_FRAMES);
        }
        break;
      case FRAME:
        if (c.header_held && now >= c.header_due) {
          c.header_held = false;
          if (length_valid(c.length) && c.length <= c.active.length_limit) {
            c.header_applied = true;
          } else {
            burst_record(index, c, RS_HEADER, c.node, c.length, false, false, 0);
            if (length_valid(c.length)) {
              // The rest of the coded block is still on the air
              move(c, DRAIN);
              c.drain_hold = true;
              c.drain_exit = c.header_job +
                  (static_cast<int64_t>(coded_symbols(c.length) - 128) << symbol_shift(c.active.rate));
            } else {
              ended = true;
              c.quiet = quiet_tokens(c.active.rate);
            }
          }
        }
        break;
      case DRAIN:
        if (now >= c.drain_exit) {
          if (c.drain_hold || c.decoded) {
            ended = true;
          } else if (!c.drain_late) {
            c.drain_late = true;
            flag_late(true);
          }
        }
        break;
      default:
        break;
    }
    if (ended) {
      end_burst(c);
    }
    plain_adoption(index, c, ended, due);
    if (c.state == OFF) {
      return;
    }
    Token token;
    token.channel = index;
    token.epoch = c.epoch;
    token.state = c.state;
    token.first = c.changed ? 1 : 0;
    token.frame = frame;
    token.bank = bank;
    token.cfg = c.active;
    token.nco_word = (c.state == SEARCH) ? 0 : c.coarse_word;
    token.lane_weighted = (c.state == SEARCH) ? 0 : c.lane_weighted;
    token.lane_shift[0] = (c.state == SEARCH) ? 0 : c.lane_shift[0];
    token.lane_shift[1] = (c.state == SEARCH) ? 0 : c.lane_shift[1];
    token.timing_offset =
        (c.state == TRACK || c.state == FRAME || c.state == DRAIN) ? c.timing_offset : 0;
    token.coded_length =
        (c.header_applied && (c.state == FRAME || c.state == DRAIN)) ? coded_symbols(c.length) : 0;
    token.aid_active = c.aid_enable && !c.token_quiet ? 1 : 0;
    tokens.push_back(token);
    c.changed = false;
  }

  // An abort waits for its channel's aborted-record slot
  bool abort_blocked() const {
    for (const Channel& c : channel_) {
      bool abort = (c.pending && c.pending_abort) || (!c.waiting.empty() && c.waiting.front().abort);
      if (abort && c.aborted_out) {
        return true;
      }
    }
    return false;
  }

  // The record port took an aborted record
  void aborted_taken(int index) { channel_[index].aborted_out = false; }

  Status status(int index) const {
    Status answer;
    if (index >= channels_) {
      return answer;
    }
    const Channel& c = channel_[index];
    answer.state = c.state;
    answer.epoch = c.epoch;
    answer.pending = (c.pending || !c.waiting.empty()) ? 1 : 0;
    // Before its first adoption a channel shows the shadow words' reset values
    answer.cfg = c.cfg_valid ? c.active : Cfg();
    return answer;
  }

  // Expected outputs
  std::deque<Token> tokens;
  std::vector<std::deque<Record>> records;
  bool late = false;
  int unlock_expected = -1;
  uint64_t adoptions = 0;
  uint64_t late_count = 0;
  uint64_t aid_quiet_starts = 0;
  uint64_t aid_quiet_counted = 0;
  uint64_t aid_quiet_adopted = 0;

 private:
  void move(Channel& c, int state) {
    if (c.state != state) {
      c.changed = true;
    }
    c.state = state;
  }

  // Frame of the channel's next token: this frame's, unless the channel already had it
  int64_t next_token(const Channel& c) const {
    return c.last_token == current_abs_ ? current_abs_ + 1 : current_abs_;
  }

  void flag_late(bool is_late) {
    if (is_late) {
      late = true;
      ++late_count;
    }
  }

  // A commit the pipeline has not taken yet is older than the operation taking it. Each abort is
  // taken on its own and writes its own ABORTED record, and an OFF channel adopts each plain
  // commit before it takes the next one.
  void take_commit(int index, Channel& c) {
    for (;;) {
      if (c.pending && c.pending_abort) {
        if (c.aborted_out) {
          return;
        }
        abort_now(index, c);
        continue;
      }
      if (c.waiting.empty()) {
        return;
      }
      const Commit next = c.waiting.front();
      c.waiting.pop_front();
      c.pending = true;
      c.pending_epoch = next.epoch;
      c.pending_abort = next.abort;
      if (!c.pending_abort && c.state == SEARCH && !c.adopt_wait) {
        c.adopt_wait = true;
        c.adopt_tokens = 0;
      }

      // An OFF channel adopts at once, before the commit behind it is taken
      if (!c.pending_abort && c.state == OFF && !c.waiting.empty()) {
        adopt(index, c);
      }
    }
  }

  void abort_now(int index, Channel& c) {
    Record record;
    record.valid = 1;
    record.status = RS_ABORTED;
    record.channel = index;
    record.epoch = c.epoch;
    record.sequence_number = c.sequence++;
    record.flags = c.burst_open ? 2 : 0;
    record.antenna = c.active.antenna;
    records[index].push_back(record);
    c.aborted_out = true;
    if (c.state == TIMING || c.state == TRACK || c.state == FRAME) {
      c.quiet = quiet_tokens(c.active.rate);
    } else if (c.state == DRAIN && c.drain_hold) {
      c.quiet = c.drain_exit - next_token(c);
      if (c.quiet < 0) {
        c.quiet = 0;
      }
    }
    adopt(index, c);
  }

  void plain_adoption(int index, Channel& c, bool ended, bool due) {
    if (c.pending && !c.pending_abort && (c.state == OFF || ended || due)) {
      adopt(index, c);
    }
  }

  void adopt(int index, Channel& c) {
    const Cfg& settings = (*shadow_)[index];
    c.epoch = c.pending_epoch;
    c.pending = false;
    c.pending_abort = false;
    c.adopt_wait = false;
    c.active = settings;
    c.cfg_valid = true;
    if (c.aid_quiet > 0) {
      ++aid_quiet_adopted;
    }
    c.aid_enable = settings.aid_enable != 0;
    c.aid_quiet = 0;
    c.token_quiet = false;
    c.state = settings.enable ? SEARCH : OFF;
    c.changed = true;
    c.burst_open = false;
    c.hit_held = false;
    c.header_held = false;
    c.header_applied = false;
    c.drain_hold = false;
    c.decoded = false;
    c.drain_late = false;
    c.length = 0;
    if (!settings.enable) {
      c.quiet = 0;
    }
    unlock_now_ = c.waiting.empty() ? index : -1;
    ++adoptions;
  }

  void end_burst(Channel& c) {
    move(c, SEARCH);
    c.hit_held = false;
    c.header_held = false;
    c.header_applied = false;
    c.drain_hold = false;
    c.decoded = false;
    c.drain_late = false;
    c.burst_open = false;
    c.length = 0;
  }

  void burst_record(int index, Channel& c, int status, int node, int length, bool decoded,
                    int payload, int buffer) {
    Record record;
    record.valid = 1;
    record.status = status;
    record.channel = index;
    record.epoch = c.epoch;
    record.sequence_number = c.sequence++;
    record.node = node;
    record.length = length;
    record.stamp = c.sync_stamp;
    record.frequency = decoded ? c.loop_word : c.coarse_word;
    record.esn0 = decoded ? c.esn0 : 0;
    record.b_share = decoded ? c.b_share : 0;
    record.antenna = c.active.antenna;
    record.flags = c.inverted | (payload ? 4 : 0);
    record.exponent = c.exponent;
    record.peak = c.peak;
    record.floor_level = c.floor_level;
    record.has_payload = payload;
    record.buffer = buffer;
    record.aided = c.aided;
    records[index].push_back(record);
    c.burst_open = false;
  }

  int channels_;
  std::vector<Channel> channel_;
  const std::vector<Cfg>* shadow_ = nullptr;
  int64_t current_abs_ = -1;
  uint16_t current_frame_ = 0xFFFF;
  int unlock_now_ = -1;
};

}  // namespace ctx
