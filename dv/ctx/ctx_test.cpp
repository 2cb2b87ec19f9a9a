// Unit tests of wr_ctx: random traffic, directed cases and late results

#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ctx_bench.h"

using namespace ctx;

namespace {

// Random 64-bit value
uint64_t wide(Bench& bench) { return bench.random()(); }

}  // namespace

// Lane units: plan the events of each state as the channel's tokens arrive
void Bench::lane_token(const Token& token) {
  Lane& lane = lanes_[token.channel];
  int64_t now_frame = model_.unwrap(token.frame);

  // A new state or epoch replaces the plan, though some old events may still be on their way
  if (token.first || token.epoch != lane.epoch || token.state != lane.state) {
    if (token.epoch != lane.epoch) {
      std::vector<Scheduled> kept;
      for (const Scheduled& item : lane.scheduled) {
        bool decode = !item.is_detection && item.event.code == EV_DECODE_DONE;
        if (chance(decode ? 90 : 30)) {
          kept.push_back(item);
        }
      }
      lane.scheduled = kept;
      lane.window_waiting = false;
    }
    lane.epoch = token.epoch;
    lane.state = token.state;
    lane.frame_posted = false;
    int64_t at = now_frame + 1 + static_cast<int64_t>(draw(20));
    switch (token.state) {
      case SEARCH:
        lane.window_waiting = false;
        break;
      case TIMING:
        if (chance(80)) {
          lane_event(lane, at, SRC_TSRCH, EV_TIMING_DONE, token, 0, static_cast<uint32_t>(draw(16)));
        } else {
          lane_event(lane, at, SRC_TSRCH, EV_NO_TIMING, token);
        }
        break;
      case TRACK: {
        int pick = static_cast<int>(draw(100));
        if (pick < 76) {
          lane_event(lane, at, SRC_FSYNC, EV_SYNC, token, wide(*this), static_cast<uint32_t>(draw(2)));
        } else if (pick < 84) {
          lane_event(lane, at, SRC_FSYNC, EV_NO_SYNC, token);
        } else if (pick < 92) {
          lane_event(lane, at, SRC_TRK, EV_LOSS_OF_LOCK, token);
        } else {
          lane_event(lane, at, SRC_FSYNC, EV_BUSY, token);
        }
        break;
      }
      case FRAME: {
        int pick = static_cast<int>(draw(100));
        if (pick < 92) {
          int limit = token.cfg.length_limit;
          int length = 8 + static_cast<int>(draw(std::max(1, std::min(limit, 128) - 7)));
          int kind = static_cast<int>(draw(100));
          if (kind < 2) {
            length = limit + 1 + static_cast<int>(draw(3));
          } else if (kind < 6) {
            length = chance(50) ? static_cast<int>(draw(8)) : 129 + static_cast<int>(draw(100));
          }
          uint64_t header = (draw(256) << 8) | static_cast<uint64_t>(length & 0xFF);
          lane_event(lane, at, SRC_VIT, EV_HEADER, token, header);
        } else if (pick < 96) {
          lane_event(lane, at, SRC_TRK, EV_LOSS_OF_LOCK, token);
        } else {
          lane_event(lane, at, SRC_FSYNC, EV_BUSY, token);
        }
        break;
      }
      case DRAIN:
        if (token.coded_length > 0) {
          uint32_t aux = (chance(85) ? 1u : 0u) | (chance(80) ? 2u : 0u) | (chance(50) ? 4u : 0u);
          uint64_t header = (draw(256) << 8) | (8 + draw(121));
          lane_event(lane, now_frame + 1 + static_cast<int64_t>(draw(200)), SRC_VIT, EV_DECODE_DONE,
                     token, header, aux);
        }
        break;
      default:
        break;
    }
  }

  // The frame ends once the header has been applied
  if (token.state == FRAME && token.coded_length > 0 && !lane.frame_posted) {
    lane.frame_posted = true;
    int64_t at = now_frame + 1 + static_cast<int64_t>(draw(30));
    if (chance(95)) {
      lane_event(lane, at, SRC_FSYNC, EV_FRAME_COMPLETE, token, random_() & 0xFFFFFFFFu,
                 static_cast<uint32_t>(draw(65536)) | static_cast<uint32_t>(draw_field(1u << 16) << 16));
    } else {
      lane_event(lane, at, SRC_TRK, EV_LOSS_OF_LOCK, token);
    }
  }

  // Search windows: a result for a window ending now, delivered before it is due
  if (token.state == SEARCH && !lane.window_waiting && chance(window_percent)) {
    Scheduled item;
    item.fire = now_frame + 1 + static_cast<int64_t>(draw(window_delay));
    item.is_detection = true;
    item.source = SRC_VIT;
    item.detection.channel = token.channel;
    item.detection.epoch = token.epoch;
    item.detection.hit = chance(70) ? 1 : 0;
    item.detection.nco_word = static_cast<uint32_t>(random_());
    item.detection.peak = static_cast<uint32_t>(random_());
    item.detection.floor_level = static_cast<uint32_t>(random_());
    item.detection.exponent = static_cast<int>(draw(32));
    item.detection.window_frame = token.frame;
    item.detection.window_stamp = random_();
    item.detection.lane_weighted = static_cast<int>(draw_field(4));
    item.detection.lane_shift[0] = static_cast<int>(draw_field(32));
    item.detection.lane_shift[1] = static_cast<int>(draw_field(32));
    item.detection.aided = static_cast<int>(draw_field(2));
    lane.scheduled.push_back(item);
    lane.window_waiting = true;
  }

  // Send what is due in this slot
  std::vector<Scheduled> later;
  for (Scheduled& item : lane.scheduled) {
    if (item.fire > now_frame) {
      later.push_back(item);
      continue;
    }
    uint64_t delay = 20 + draw(700);
    if (item.is_detection) {
      detection(item.detection, delay);
      if (item.detection.epoch == lane.epoch) {
        lane.window_waiting = false;
      }
    } else {
      item.event.frame = token.frame;
      event(item.source, item.event, delay);
    }
  }
  lane.scheduled = later;
}

namespace {

// Random settings of an enabled channel
Cfg random_cfg(Bench& bench, int enable_percent) {
  Cfg cfg;
  cfg.enable = bench.chance(enable_percent) ? 1 : 0;
  cfg.rate = static_cast<int>(bench.draw(6));
  cfg.timing_block = static_cast<int>(bench.draw(4));
  cfg.tolerance = static_cast<int>(bench.draw(8));
  cfg.length_limit = bench.chance(80) ? 128 : 8 + static_cast<int>(bench.draw(121));
  cfg.search_range = static_cast<int>(bench.draw(1024));
  cfg.threshold = static_cast<int>(bench.draw(65536));
  cfg.sync_word = static_cast<uint32_t>(bench.random()());
  cfg.loop_kp = static_cast<int>(bench.draw(16));
  cfg.loop_ki = static_cast<int>(bench.draw(16));
  cfg.timing_gain = static_cast<int>(bench.draw(16));
  cfg.lock_windows = static_cast<int>(bench.draw(16));
  cfg.antenna = static_cast<int>(bench.draw_field(4));
  cfg.combine_span = static_cast<int>(bench.draw_field(8));
  cfg.aid_enable = static_cast<int>(bench.draw_field(2));
  cfg.aid_range = static_cast<int>(bench.draw_field(64));
  cfg.aid_threshold = static_cast<int>(bench.draw_field(65536));
  cfg.aid_frequency = static_cast<uint32_t>(bench.draw_field(1ull << 32));
  return cfg;
}

uint32_t all_channels() { return 0xFFFFFFFFu; }

// Enable every channel with random settings
void start_all(Bench& bench) {
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.write_shadow(channel, random_cfg(bench, 90));
  }
  bench.commit(all_channels(), false);
}

// Random host activity and record stalls over a number of frames
void random_traffic(Bench& bench, tb::Bench& run, int frames) {
  for (int frame = 0; frame < frames && run.running(); ++frame) {
    if (bench.chance(3) && bench.host_idle()) {
      uint32_t mask = 0;
      int count = 1 + static_cast<int>(bench.draw(4));
      for (int index = 0; index < count; ++index) {
        int channel = static_cast<int>(bench.draw(kChannels));
        mask |= 1u << channel;
        if (!bench.locked(channel)) {
          bench.write_shadow(channel, random_cfg(bench, 85));
        }
      }
      bench.commit(mask, bench.chance(25));
      if (bench.chance(20)) {
        // A second COMMIT to the same channels a few cycles later
        bench.commit(mask, bench.chance(50));
      }
    }
    for (int read = 0; read < 3; ++read) {
      bench.status(static_cast<int>(bench.draw(kChannels)));
    }
    bench.run_frames(1);
    if (frame % 500 == 0) {
      run.progress("frame %d: %llu tokens, %llu records", frame,
                   static_cast<unsigned long long>(bench.tokens_seen),
                   static_cast<unsigned long long>(bench.records_seen));
    }
  }
}

// Minimum counts a run must reach
bool require(tb::Bench& run, Coverage& coverage, const char* name, uint64_t minimum) {
  uint64_t count = coverage.get(name);
  if (count < minimum) {
    run.error("coverage: %s reached %llu, needs %llu", name, static_cast<unsigned long long>(count),
              static_cast<unsigned long long>(minimum));
    return false;
  }
  return true;
}

void print_coverage(Coverage& coverage) {
  std::printf("coverage:");
  for (const auto& entry : coverage.counts) {
    std::printf(" [%s %llu]", entry.first.c_str(), static_cast<unsigned long long>(entry.second));
  }
  std::printf("\n");
}

// Random traffic on all channels at full rate, with a reset in the middle
void test_random(Bench& bench, tb::Bench& run) {
  bench.lane_on = true;
  bench.update_stall_percent = 30;
  bench.reset(20);
  start_all(bench);
  random_traffic(bench, run, 2500);

  // Reset in mid-traffic, then use every input in the first cycle after it
  bench.reset(16);
  Detection detection;
  detection.channel = 1;
  bench.detection(detection);
  Event event;
  event.code = EV_SYNC;
  event.channel = 2;
  for (int source = 0; source < 4; ++source) {
    bench.event(static_cast<Source>(source), event);
  }
  bench.status(3);
  bench.commit(1u << 4, true);
  bench.run(8);
  start_all(bench);
  random_traffic(bench, run, 2500);
  bench.drain();

  Coverage& coverage = bench.coverage();
  print_coverage(coverage);
  require(run, coverage, "record DECODED", 20);
  require(run, coverage, "record CRC_ERROR", 2);
  require(run, coverage, "record HEADER", 2);
  require(run, coverage, "record NO_TIMING", 2);
  require(run, coverage, "record NO_SYNC", 2);
  require(run, coverage, "record LOST_LOCK", 2);
  require(run, coverage, "record BUSY", 2);
  require(run, coverage, "record ABORTED", 10);
  require(run, coverage, "aborted in burst", 3);
  require(run, coverage, "discard", 1);
  require(run, coverage, "token TIMING", 20);
  require(run, coverage, "token DRAIN", 20);
  require(run, coverage, "status", 100);
  for (int antenna = 0; antenna < 4; ++antenna) {
    require(run, coverage, ("record antenna " + std::to_string(antenna)).c_str(), 5);
  }
  require(run, coverage, "record b_share", 10);
  require(run, coverage, "token two lanes", 20);
  require(run, coverage, "record aided", 5);
  require(run, coverage, "node update", 20);
  require(run, coverage, "token aid_active", 20);
  require(run, coverage, "token in the aided quiet time", 1);
  std::printf("aided quiet time: %llu started, %llu ended by adoption, %llu node updates\n",
              static_cast<unsigned long long>(bench.model().aid_quiet_starts),
              static_cast<unsigned long long>(bench.model().aid_quiet_adopted),
              static_cast<unsigned long long>(bench.updates_seen));
}

// What the channel settings rules alone say of each channel named by a COMMIT: the epoch it is
// in, or the few it can be in while a plain commit waits for its idle point, and the ABORTED
// record that each abort owes
class CommitScore {
 public:
  CommitScore(Bench& bench, tb::Bench& run) : bench_(bench), run_(run), channel_(kChannels) {}

  // Check when OFF and aborted channels adopt
  bool adoption_bound = true;
  bool verbose = false;

  bool enabled(int channel) const { return channel_[channel].enabled; }
  bool exact(int channel) const { return channel_[channel].candidates.size() == 1; }
  uint16_t epoch(int channel) const { return channel_[channel].candidates.front(); }
  bool aborts_owed(int channel) const { return !channel_[channel].owed.empty(); }

  bool quiet() const {
    for (const Channel& c : channel_) {
      if (!c.owed.empty()) {
        return false;
      }
    }
    return true;
  }

  // Take what the ports showed since the last call: commits first, then tokens and records
  void update() {
    for (; commits_ < bench_.commit_log.size(); ++commits_) {
      take_commit(bench_.commit_log[commits_]);
    }
    for (; reads_ < bench_.status_log.size(); ++reads_) {
      const auto& seen = bench_.status_log[reads_];
      if (timed_.active && seen.cycle == timed_.request + 2 && seen.channel == timed_.channel) {
        timed_.active = false;
        ++timed_checked;
        if (older(seen.epoch, timed_.epoch)) {
          run_.error("channel %d: status %llu cycles after the %s of epoch %u (cycle %llu) shows "
                     "epoch %u", seen.channel,
                     static_cast<unsigned long long>(timed_.request - timed_.commit_cycle),
                     timed_.abort ? "abort" : "plain commit to OFF", timed_.epoch,
                     static_cast<unsigned long long>(timed_.commit_cycle), seen.epoch);
        }
      }
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      Channel& c = channel_[channel];
      const auto& tokens = bench_.token_log[channel];
      for (; c.tokens < tokens.size(); ++c.tokens) {
        narrow(c, tokens[c.tokens].epoch);
      }
      const auto& records = bench_.record_log[channel];
      for (; c.records < records.size(); ++c.records) {
        take_record(channel, c, records[c.records]);
      }
    }
  }

  // Every abort gave its record
  void finish() {
    for (int channel = 0; channel < kChannels; ++channel) {
      for (const Owed& owed : channel_[channel].owed) {
        run_.error("channel %d: the abort of epoch %u (cycle %llu) gave no ABORTED record", channel,
                   owed.commit_epoch, static_cast<unsigned long long>(owed.cycle));
      }
    }
  }

  uint64_t aborted_checked = 0;
  uint64_t off_adoptions = 0;
  uint64_t timed_checked = 0;

 private:
  struct Timed {
    bool active = false;
    int channel = 0;
    uint16_t epoch = 0;
    bool abort = false;
    uint64_t commit_cycle = 0;
    uint64_t request = 0;
  };

  // Read one channel that the COMMIT names exactly when its bound runs out. The write completes
  // in cycle t, the cycle before commit_valid, and a channel with r channels of the mask below it
  // has adopted by t + 3 + 2 r (design of wr_ctx, Commit handshake).
  void time_adoption(const Bench::CommitSeen& commit, const std::vector<int>& eligible) {
    if (!adoption_bound || eligible.empty() || timed_.active || bench_.timed_waiting()) {
      return;
    }
    int channel = eligible[bench_.draw_field(eligible.size())];
    uint32_t below = commit.mask & ((1u << channel) - 1u);
    uint64_t request = commit.cycle - 1 + 3 + 2 * static_cast<uint64_t>(__builtin_popcount(below));
    if (bench_.status_at(channel, request)) {
      timed_ = Timed{true, channel, commit.epoch, commit.abort, commit.cycle, request};
    }
  }

  struct Owed {
    uint16_t commit_epoch;
    uint64_t cycle;
    std::vector<uint16_t> ended;
    bool was_off;
  };

  struct Channel {
    bool enabled = false;
    std::vector<uint16_t> candidates = {0};
    std::deque<Owed> owed;
    uint16_t sequence = 0;
    bool aborted_seen = false;
    uint16_t last_aborted = 0;
    size_t tokens = 0;
    size_t records = 0;
  };

  static bool older(uint16_t a, uint16_t b) { return static_cast<int16_t>(a - b) < 0; }

  void take_commit(const Bench::CommitSeen& commit) {
    if (verbose) {
      run_.progress("COMMIT epoch %u mask 0x%08x abort %d at cycle %llu", commit.epoch, commit.mask,
                    commit.abort ? 1 : 0, static_cast<unsigned long long>(commit.cycle));
    }
    std::vector<int> eligible;
    for (int channel = 0; channel < kChannels; ++channel) {
      if (!((commit.mask >> channel) & 1)) {
        continue;
      }
      Channel& c = channel_[channel];
      bool enable = bench_.shadow()[channel].enable != 0;

      // An abort still owed its record can hold the channel behind the record port
      if (c.owed.empty() && (commit.abort || !c.enabled)) {
        eligible.push_back(channel);
      }
      if (commit.abort) {
        c.owed.push_back(Owed{commit.epoch, commit.cycle, c.candidates, !c.enabled});
        c.candidates = {commit.epoch};
        c.enabled = enable;
      } else if (!c.enabled) {
        c.candidates = {commit.epoch};
        c.enabled = enable;
        ++off_adoptions;
      } else {
        if (!enable) {
          run_.error("stimulus: channel %d got a plain commit to OFF while it was on", channel);
        }
        c.candidates.push_back(commit.epoch);
      }
    }
    time_adoption(commit, eligible);
  }

  // A token shows the epoch the channel has adopted, so older candidates are gone
  void narrow(Channel& c, uint16_t seen) {
    std::vector<uint16_t> kept;
    for (uint16_t epoch : c.candidates) {
      if (!older(epoch, seen)) {
        kept.push_back(epoch);
      }
    }
    if (!kept.empty()) {
      c.candidates = kept;
    }
  }

  void take_record(int channel, Channel& c, const Record& record) {
    if (record.discard) {
      return;
    }
    if (record.sequence_number != c.sequence) {
      run_.error("channel %d: record sequence number %u, expected %u (%s)", channel,
                 record.sequence_number, c.sequence, record.text().c_str());
    }
    c.sequence = static_cast<uint16_t>(record.sequence_number + 1);
    if (record.status != RS_ABORTED) {
      return;
    }
    ++aborted_checked;
    if (c.owed.empty()) {
      run_.error("channel %d: ABORTED record that no abort asked for (%s)", channel,
                 record.text().c_str());
      return;
    }
    Owed owed = c.owed.front();
    c.owed.pop_front();
    bool known = std::find(owed.ended.begin(), owed.ended.end(), record.epoch) != owed.ended.end();
    if (!known) {
      std::string list;
      for (uint16_t epoch : owed.ended) {
        list += " " + std::to_string(epoch);
      }
      run_.error("channel %d: the abort of epoch %u (cycle %llu) wrote epoch %u, but the epoch it "
                 "ended was one of%s", channel, owed.commit_epoch,
                 static_cast<unsigned long long>(owed.cycle), record.epoch, list.c_str());
    }
    if (c.aborted_seen && !older(c.last_aborted, record.epoch)) {
      run_.error("channel %d: ABORTED record of epoch %u after one of epoch %u", channel,
                 record.epoch, c.last_aborted);
    }
    if (owed.was_off && (record.flags & 2)) {
      run_.error("channel %d: ABORTED record of an OFF channel has In progress set", channel);
    }
    c.aborted_seen = true;
    c.last_aborted = record.epoch;
  }

  Bench& bench_;
  tb::Bench& run_;
  std::vector<Channel> channel_;
  size_t commits_ = 0;
  size_t reads_ = 0;
  Timed timed_;
};

// Settings for a channel that the next commits will name
Cfg spacing_cfg(Bench& bench, const CommitScore& score, int channel, bool first_plain) {
  Cfg cfg = random_cfg(bench, 60);

  // A plain commit that a channel takes at its idle point must not switch it off, because the
  // score could no longer tell when it became OFF
  if (score.enabled(channel) && first_plain) {
    cfg.enable = 1;
  }
  return cfg;
}

// Run and score cycle by cycle
bool spacing_run_until(Bench& bench, CommitScore& score, const std::function<bool()>& done,
                       uint64_t limit) {
  return bench.run_until(
      [&] {
        score.update();
        return done();
      },
      limit);
}

// Random groups of COMMITs as tight as the handshake allows, with and without abort, over OFF,
// searching and bursting channels, with the record port stalled in several ways
void test_spacing(Bench& bench, tb::Bench& run, int rounds, int least_gap, bool holds,
                  bool verbose) {
  bench.lane_on = true;
  bench.window_percent = 40;
  bench.window_delay = 40;
  bench.frame_period = 300;
  bench.slot_min = 1;
  bench.slot_max = 4;
  bench.reset(20);
  CommitScore score(bench, run);
  score.verbose = verbose;

  // Half of the channels are named seldom, so that they reach bursts
  uint32_t seldom = static_cast<uint32_t>(bench.random()());
  for (int channel = 0; channel < kChannels; ++channel) {
    if (bench.chance(70)) {
      bench.write_shadow(channel, random_cfg(bench, 100));
    }
  }
  bench.commit(0xFFFFFFFFu, false);
  bench.run_frames(600);

  uint64_t exact_reads = 0;
  for (int round = 0; round < rounds && run.running(); ++round) {
    score.update();

    // Masks: narrow over the busy channels, wide now and then
    bool wide = bench.chance(8);
    uint32_t base = static_cast<uint32_t>(bench.random()() & bench.random()());
    if (bench.chance(20)) {
      base = bench.chance(50) ? 0x0000FFFFu : 0xFFFF0000u;
    }
    if (!wide) {
      base &= ~seldom;
    }
    int count = 1 + static_cast<int>(bench.draw(4));
    std::vector<uint32_t> masks;
    std::vector<bool> aborts;
    for (int index = 0; index < count; ++index) {
      uint32_t mask = base;
      if (bench.chance(30)) {
        mask ^= static_cast<uint32_t>(bench.random()() & bench.random()() & bench.random()());
        if (!wide) {
          mask &= ~seldom;
        }
      }
      masks.push_back(mask);
      aborts.push_back(bench.chance(50));
    }

    // Shadow words of the unlocked channels, then the commits
    for (int channel = 0; channel < kChannels; ++channel) {
      int first = -1;
      for (int index = 0; index < count && first < 0; ++index) {
        if ((masks[index] >> channel) & 1) {
          first = index;
        }
      }
      if (first >= 0 && !bench.locked(channel)) {
        bench.write_shadow(channel, spacing_cfg(bench, score, channel, !aborts[first]));
      }
    }
    int mode = static_cast<int>(bench.draw(holds ? 4 : 3));
    bench.stall_percent = mode == 0 ? 0 : mode == 1 ? 2 : 40;
    bench.stall_max = mode == 1 ? 16 : 40;
    bench.hold_records = mode == 3;
    uint64_t at = bench.now();
    for (int index = 0; index < count; ++index) {
      if (bench.chance(30)) {
        at += 2 + bench.draw(14);
      }
      at += least_gap;
      bench.commit(masks[index], aborts[index], at);
    }
    // A held record port also holds every COMMIT behind an abort that waits for its slot, so the
    // hold ends on its own clock
    if (bench.hold_records) {
      uint64_t hold_end = bench.now() + 10 + bench.draw(150);
      spacing_run_until(bench, score, [&] { return bench.now() >= hold_end; }, 200);
      bench.hold_records = false;
    }
    spacing_run_until(bench, score, [&] { return bench.host_idle(); }, 20000);

    // Once the aborts are written, every channel whose epoch is certain shows it
    bool quiet = spacing_run_until(
        bench, score, [&] { return bench.host_idle() && score.quiet(); }, 40000);
    if (!quiet) {
      run.error("round %d: ABORTED records still owed after 40,000 cycles", round);
    }
    bench.run(64);
    score.update();
    size_t first_read = bench.status_log.size();
    std::map<int, uint16_t> want;
    uint32_t named = 0;
    for (uint32_t mask : masks) {
      named |= mask;
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      if (((named >> channel) & 1) && score.exact(channel)) {
        want[channel] = score.epoch(channel);
        bench.status(channel);
      }
    }

    // Pair the answers by channel, because a timed read can come between them
    size_t answered = 0;
    size_t scanned = first_read;
    spacing_run_until(
        bench, score,
        [&] {
          for (; scanned < bench.status_log.size(); ++scanned) {
            const auto& seen = bench.status_log[scanned];
            auto found = want.find(seen.channel);
            if (seen.timed || found == want.end()) {
              continue;
            }
            ++answered;
            ++exact_reads;
            if (seen.epoch != found->second) {
              run.error("round %d: channel %d shows epoch %u, expected %u (state %d)", round,
                        seen.channel, seen.epoch, found->second, seen.state);
            }
          }
          return answered >= want.size();
        },
        20000);
    if (answered < want.size()) {
      run.error("round %d: %zu of %zu status reads answered", round, answered, want.size());
    }

    // Let the channels run between rounds
    bench.stall_percent = 2;
    bench.stall_max = 16;
    spacing_run_until(bench, score, [] { return false; },
                      static_cast<uint64_t>(bench.frame_period) * (5 + bench.draw(40)));
    if (round % 50 == 0) {
      run.progress("round %d: %llu commits, %llu ABORTED records checked, %llu status reads",
                   round, static_cast<unsigned long long>(bench.commit_log.size()),
                   static_cast<unsigned long long>(score.aborted_checked),
                   static_cast<unsigned long long>(exact_reads));
    }
  }
  bench.drain();
  score.update();
  score.finish();

  Coverage& coverage = bench.coverage();
  print_coverage(coverage);
  std::printf("commits %zu, ABORTED records checked %llu, OFF adoptions %llu, exact status reads "
              "%llu, adoptions read at their bound %llu, longest commit_ready low %llu cycles, "
              "%llu cycles of it behind an aborted-record slot\n", bench.commit_log.size(),
              static_cast<unsigned long long>(score.aborted_checked),
              static_cast<unsigned long long>(score.off_adoptions),
              static_cast<unsigned long long>(exact_reads),
              static_cast<unsigned long long>(score.timed_checked),
              static_cast<unsigned long long>(bench.ready_low_longest),
              static_cast<unsigned long long>(bench.ready_held_by_slot));
  if (score.timed_checked < 100) {
    run.error("adoption bound read on %llu commits, needs 100",
              static_cast<unsigned long long>(score.timed_checked));
  }
  require(run, coverage, "commit as soon as allowed", 200);
  require(run, coverage, "commit held by ready", 1000);
  require(run, coverage, "record ABORTED", 200);
  require(run, coverage, "aborted in burst", 5);
  require(run, coverage, "token DRAIN", 20);
}

}  // namespace

int run_directed(Bench& bench, tb::Bench& run, const std::string& only);
int run_late(Bench& bench, tb::Bench& run);

int main(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("test=");
  std::string test = (match && std::strlen(match) > 6) ? std::string(match + 6) : "random";
  uint64_t watchdog = test == "random" ? 8000000 : 40000000;
  const char* named = context->commandArgsPlusMatch("name=");
  std::string name = (named && std::strlen(named) > 6) ? std::string(named + 6) : "ctx_" + test;
  int status;
  {
    tb::Bench run(context, name.c_str(), watchdog);
    Bench bench(context, run);
    if (test == "random") {
      test_random(bench, run);
    } else if (test == "directed") {
      const char* only = context->commandArgsPlusMatch("cases=");
      run_directed(bench, run, (only && std::strlen(only) > 7) ? std::string(only + 7) : "");
    } else if (test == "spacing") {
      test_spacing(bench, run, static_cast<int>(tb::plusarg(context, "rounds", 300)),
                   static_cast<int>(tb::plusarg(context, "gap", 0)),
                   tb::plusarg(context, "hold", 1) != 0, tb::plusarg(context, "verbose", 0) != 0);
    } else if (test == "late") {
      run_late(bench, run);
    } else {
      run.error("unknown test %s", test.c_str());
    }
    status = run.finish();
  }
  delete context;
  return status;
}
