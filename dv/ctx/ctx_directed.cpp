// Directed cases of wr_ctx

#include <cstdarg>
#include <cstdio>

#include <algorithm>
#include <string>
#include <vector>

#include "ctx_bench.h"

using namespace ctx;

namespace {

class Directed {
 public:
  Directed(Bench& bench, tb::Bench& run) : bench_(bench), run_(run) {}

  Bench& bench() { return bench_; }

  void check(bool condition, const char* format, ...) {
    if (condition) {
      return;
    }
    char text[400];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    run_.error("%s", text);
  }

  void step(const char* name) {
    bench_.drain();
    run_.progress("case: %s", name);
  }

  // Full-rate frames with every channel served, or short frames for long waits
  void full_rate() {
    bench_.frame_period = 1250;
    bench_.slot_min = 20;
    bench_.slot_max = 34;
  }

  // Turn every other channel off at once, then shorten the frames
  void short_frames(uint32_t keep, int period = 48) {
    Cfg off;
    uint32_t others = ~keep;
    for (int channel = 0; channel < kChannels; ++channel) {
      if (((others >> channel) & 1) && bench_.model().channel(channel).state != OFF) {
        bench_.write_shadow(channel, off);
      }
    }
    uint32_t on = 0;
    for (int channel = 0; channel < kChannels; ++channel) {
      if (bench_.model().channel(channel).state != OFF) {
        on |= 1u << channel;
      }
    }
    if (on & others) {
      bench_.commit(on & others, true);
    }
    bench_.drain();
    bench_.frame_period = period;
    bench_.slot_min = 1;
    bench_.slot_max = 2;
    bench_.run(2 * 1250);
  }

  uint16_t epoch(int channel) { return bench_.model().channel(channel).epoch; }
  int state(int channel) { return bench_.model().channel(channel).state; }
  uint16_t frame(int channel) { return bench_.last_token_frame(channel); }

  // Give channels new settings at once, and wait for their first tokens: a plain commit for OFF channels, an abort for the others
  void set(uint32_t mask, const Cfg& cfg) {
    uint32_t off = 0;
    for (int channel = 0; channel < kChannels; ++channel) {
      if ((mask >> channel) & 1) {
        bench_.write_shadow(channel, cfg);
        if (bench_.model().channel(channel).state == OFF) {
          off |= 1u << channel;
        }
      }
    }
    if (off) {
      bench_.commit(off, false);
    }
    if (mask & ~off) {
      bench_.commit(mask & ~off, true);
    }
    bench_.run(200);
    if (cfg.enable) {
      for (int channel = 0; channel < kChannels; ++channel) {
        if ((mask >> channel) & 1) {
          token(channel);
        }
      }
    }
  }

  // Wait for the channel's next token
  Token token(int channel, int frames = 8) {
    Token found;
    check(bench_.next_token(channel, found, frames), "no token on channel %d", channel);
    return found;
  }

  // Wait for a token of the channel in a given state
  Token until_state(int channel, int state, int frames) {
    Token found;
    for (int index = 0; index < frames + 2 && run_.running(); ++index) {
      found = token(channel);
      if (found.state == state) {
        return found;
      }
    }
    check(false, "channel %d never reached %s", channel, state_name(state));
    return found;
  }

  // Send an event in the channel's current slot
  void send(Source source, int code, int channel, uint64_t data = 0, uint32_t aux = 0,
            uint64_t delay = 8) {
    bench_.event(source, make(code, channel, epoch(channel), frame(channel), data, aux), delay);
  }

  static Event make(int code, int channel, uint16_t epoch, uint16_t frame, uint64_t data = 0,
                    uint32_t aux = 0) {
    Event event;
    event.code = code;
    event.channel = channel;
    event.epoch = epoch;
    event.frame = frame;
    event.data = data;
    event.aux = aux;
    return event;
  }

  Detection hit(int channel, uint16_t window_frame) {
    Detection detection;
    detection.channel = channel;
    detection.epoch = epoch(channel);
    detection.hit = 1;
    detection.nco_word = 0x01234567u + channel;
    detection.peak = 0x1000 + channel;
    detection.floor_level = 0x20 + channel;
    detection.exponent = 3;
    detection.window_frame = window_frame;
    return detection;
  }

  // Bring a channel from SEARCH into TIMING with a hit in its current window
  uint16_t detect(int channel) {
    uint16_t window = frame(channel);
    bench_.detection(hit(channel, window), 8);
    Token reached = until_state(channel, TIMING, HIT_APPLY_FRAMES + 4);
    check(reached.frame == static_cast<uint16_t>(window + HIT_APPLY_FRAMES) && reached.first,
          "channel %d entered TIMING at frame %u, expected %u", channel, reached.frame,
          static_cast<uint16_t>(window + HIT_APPLY_FRAMES));
    return window;
  }

  // Walk a detected burst up to FRAME with a good header of a given length
  uint16_t to_frame(int channel, int length) {
    detect(channel);
    send(SRC_TSRCH, EV_TIMING_DONE, channel, 0, 9);
    Token track = until_state(channel, TRACK, 4);
    check(track.timing_offset == 9, "timing offset %d", track.timing_offset);
    send(SRC_FSYNC, EV_SYNC, channel, 0x1122334455667788ull + channel, 1);
    until_state(channel, FRAME, 4);
    uint16_t job = frame(channel);
    send(SRC_VIT, EV_HEADER, channel, (0x5Au << 8) | static_cast<uint32_t>(length));
    return job;
  }

  Record last_record(int channel) {
    auto& log = bench_.record_log[channel];
    return log.empty() ? Record() : log.back();
  }

  size_t records(int channel) { return bench_.record_log[channel].size(); }

 private:
  Bench& bench_;
  tb::Bench& run_;
};

// Tokens only for channels that are on, in ascending order, with first flags
void scheduler(Directed& d) {
  Bench& bench = d.bench();
  d.step("scheduler order, OFF channels skipped, first flags");
  uint32_t on = (1u << 0) | (1u << 3) | (1u << 7) | (1u << 31);
  d.set(on, Bench::enabled(5));
  size_t before[kChannels];
  for (int channel = 0; channel < kChannels; ++channel) {
    before[channel] = bench.token_log[channel].size();
  }
  bench.run_frames(3);
  for (int channel = 0; channel < kChannels; ++channel) {
    size_t count = bench.token_log[channel].size() - before[channel];
    if ((on >> channel) & 1) {
      d.check(count >= 2, "channel %d got %zu tokens in three frames", channel, count);
    } else {
      d.check(count == 0, "channel %d is OFF but got %zu tokens", channel, count);
    }
  }
  const auto& log = bench.token_log[3];
  d.check(log.size() >= 3 && log.front().first && !log.back().first,
          "first flag only on the first token of channel 3");

  // Turning a channel off stops its tokens
  Cfg off;
  d.set(1u << 3, off);
  size_t count = bench.token_log[3].size();
  bench.run_frames(3);
  d.check(bench.token_log[3].size() == count, "channel 3 still gets tokens after turning off");
  d.check(d.state(3) == OFF, "channel 3 not OFF");
}

// A whole burst, with the hit, the header and DRAIN applied at their fixed frames
void lifecycle(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 3;
  d.step("burst through every state with fixed-count application");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5));
  d.token(channel);
  uint16_t job = d.to_frame(channel, 20);
  int coded = coded_symbols(20);
  Token token;
  do {
    token = d.token(channel);
  } while (token.frame != static_cast<uint16_t>(job + HEADER_APPLY_FRAMES - 1) && token.state == FRAME);
  d.check(token.coded_length == 0, "coded length shown before the header is applied");
  token = d.token(channel);
  d.check(token.frame == static_cast<uint16_t>(job + HEADER_APPLY_FRAMES) && token.coded_length == coded,
          "header applied at frame %u with coded length %d, expected %u and %d", token.frame,
          token.coded_length, static_cast<uint16_t>(job + HEADER_APPLY_FRAMES), coded);
  d.send(SRC_FSYNC, EV_FRAME_COMPLETE, channel, 0x00ABCDEF, 0x0345);
  uint16_t complete = d.frame(channel);
  Token drain = d.until_state(channel, DRAIN, 4);
  d.check(drain.first && drain.coded_length == coded, "DRAIN token");
  bench.run_frames(10);
  d.send(SRC_VIT, EV_DECODE_DONE, channel, (0x5Au << 8) | 20, 0x3);
  Token search = d.until_state(channel, SEARCH, DRAIN_FRAMES + 4);
  d.check(search.frame == static_cast<uint16_t>(complete + DRAIN_FRAMES) && search.first,
          "DRAIN ended at frame %u, expected %u", search.frame,
          static_cast<uint16_t>(complete + DRAIN_FRAMES));
  Record record = d.last_record(channel);
  d.check(record.status == RS_DECODED && record.node == 0x5A && record.length == 20 &&
              record.frequency == 0x00ABCDEF && record.esn0 == 0x0345 && record.has_payload &&
              record.stamp == 0x1122334455667788ull + channel && (record.flags & 1),
          "decoded record fields: %s", record.text().c_str());
}

// Every way a burst can end, with per-channel sequence numbers
void endings(Directed& d) {
  Bench& bench = d.bench();
  d.step("burst endings and their records");
  uint32_t mask = 0;
  for (int channel = 4; channel <= 10; ++channel) {
    mask |= 1u << channel;
  }
  d.short_frames(mask);
  d.set(mask, Bench::enabled(5, 64));
  bench.run_frames(2);
  size_t base[kChannels];
  for (int channel = 0; channel < kChannels; ++channel) {
    base[channel] = d.records(channel);
  }

  // No timing, twice on one channel
  for (int round = 0; round < 2; ++round) {
    d.detect(4);
    d.send(SRC_TSRCH, EV_NO_TIMING, 4);
    d.until_state(4, SEARCH, 4);
  }
  bench.run(300);
  d.check(d.records(4) == base[4] + 2 && d.last_record(4).status == RS_NO_TIMING &&
              d.last_record(4).sequence_number == base[4] + 1,
          "no-timing records of channel 4");

  // No sync
  d.detect(5);
  d.send(SRC_TSRCH, EV_TIMING_DONE, 5, 0, 2);
  d.until_state(5, TRACK, 4);
  d.send(SRC_FSYNC, EV_NO_SYNC, 5);
  d.until_state(5, SEARCH, 4);

  // Lost lock in FRAME after the header, which names the node
  d.to_frame(6, 16);
  d.until_state(6, FRAME, 2);
  bench.run_frames(HEADER_APPLY_FRAMES + 2);
  d.send(SRC_TRK, EV_LOSS_OF_LOCK, 6);
  d.until_state(6, SEARCH, 4);

  // Busy at the sync word
  d.detect(7);
  d.send(SRC_TSRCH, EV_TIMING_DONE, 7, 0, 1);
  d.until_state(7, TRACK, 4);
  d.send(SRC_FSYNC, EV_BUSY, 7);
  d.until_state(7, SEARCH, 4);

  // Header with an invalid length
  d.to_frame(8, 200);
  d.until_state(8, SEARCH, HEADER_APPLY_FRAMES + 4);

  // CRC error with and without a payload
  for (int round = 0; round < 2; ++round) {
    d.to_frame(10, 12);
    bench.run_frames(HEADER_APPLY_FRAMES + 2);
    d.send(SRC_FSYNC, EV_FRAME_COMPLETE, 10, 0x777, 0x100);
    d.until_state(10, DRAIN, 4);
    d.send(SRC_VIT, EV_DECODE_DONE, 10, (0x33u << 8) | 12, round ? 0x6 : 0x0);
    d.until_state(10, SEARCH, DRAIN_FRAMES + 4);
  }
  bench.run(300);
  d.check(d.records(5) == base[5] + 1 && d.last_record(5).status == RS_NO_SYNC, "no-sync record");
  d.check(d.records(6) == base[6] + 1 && d.last_record(6).status == RS_LOST_LOCK &&
              d.last_record(6).node == 0x5A && d.last_record(6).length == 16,
          "lost-lock record %s", d.last_record(6).text().c_str());
  d.check(d.records(7) == base[7] + 1 && d.last_record(7).status == RS_BUSY, "busy record");
  d.check(d.records(8) == base[8] + 1 && d.last_record(8).status == RS_HEADER &&
              d.last_record(8).length == 200,
          "header record");
  d.check(d.records(10) == base[10] + 2 && d.last_record(10).status == RS_CRC_ERROR &&
              d.last_record(10).has_payload && d.last_record(10).buffer == 1 &&
              d.last_record(10).sequence_number == base[10] + 1,
          "CRC error records");
}

// Events of an old epoch change nothing, and a stale decode frees its buffer
void stale(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 11;
  d.step("stale events and detections");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(2);
  uint16_t old_epoch = d.epoch(channel);
  uint16_t window = d.frame(channel);
  bench.commit(1u << channel, true);
  bench.run(300);
  d.check(d.epoch(channel) != old_epoch, "abort did not change the epoch");
  Detection stale_hit = d.hit(channel, window);
  stale_hit.epoch = old_epoch;
  bench.detection(stale_hit, 10);
  for (int code = EV_TIMING_DONE; code <= EV_DECODE_DONE; ++code) {
    bench.event(SRC_VIT, Directed::make(code, channel, old_epoch, d.frame(channel), 0, 0x1), 20);
  }
  bench.event(SRC_VIT, Directed::make(EV_DECODE_DONE, channel, old_epoch, d.frame(channel), 0x0808, 0x7), 30);
  bench.run_frames(HIT_APPLY_FRAMES + 3);
  d.check(d.state(channel) == SEARCH, "stale input moved channel %d to %s", channel,
          state_name(d.state(channel)));
  Record discard = d.last_record(channel);
  d.check(discard.discard && discard.buffer == 1 && discard.epoch == old_epoch,
          "stale decode not discarded: %s", discard.text().c_str());
}

// R7 (a): an abort adopts in the cycle a hit of the old epoch arrives
void collision_hit(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 12;
  d.step("R7 (a): abort and an old-epoch hit in the same cycle");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(4);
  int same_cycle = 0;
  for (int offset = -3; offset <= 3; ++offset) {
    uint16_t window = d.frame(channel);
    uint64_t at = bench.now() + 20;
    bench.detection(d.hit(channel, window), at - bench.now() + offset);
    bench.commit(1u << channel, true, at);
    bench.run(60);
    same_cycle += bench.detection_cycle == bench.commit_cycle;
    bench.run_frames(HIT_APPLY_FRAMES + 8);
    d.check(d.state(channel) == SEARCH, "old-epoch hit started a burst at offset %d", offset);
    Record aborted = d.last_record(channel);
    d.check(aborted.status == RS_ABORTED && !(aborted.flags & 2), "aborted record at offset %d",
            offset);
  }
  d.check(same_cycle > 0, "no hit arrived in the cycle of the abort");
}

// A plain commit keeps a burst detected in a window that ended before it
void commit_hit(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 12;
  d.step("R7 (a): plain commit and an old-epoch hit in the same cycle");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(4);
  for (int offset = -1; offset <= 1; ++offset) {
    uint16_t old_epoch = d.epoch(channel);
    uint16_t window = d.frame(channel);
    uint64_t at = bench.now() + 20;
    bench.detection(d.hit(channel, window), at - bench.now() + offset);
    bench.commit(1u << channel, false, at);
    Token timing = d.until_state(channel, TIMING, HIT_APPLY_FRAMES + 8);
    d.check(timing.epoch == old_epoch, "burst lost its epoch at offset %d", offset);
    d.send(SRC_TSRCH, EV_NO_TIMING, channel);
    Token after = d.until_state(channel, SEARCH, 4);
    d.check(after.epoch != old_epoch && after.first, "no adoption at the end of the burst");
    bench.run(100);
    d.check(d.last_record(channel).status == RS_NO_TIMING && d.last_record(channel).epoch == old_epoch,
            "record of the burst has a new epoch");
  }
}

// R7 (b): COMMIT {5} then COMMIT {5} with abort a few cycles later
void collision_commits(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 5;
  d.step("R7 (b): commit then commit with abort, and the reverse");
  d.short_frames(1u << channel);
  for (int start = 0; start < 6; ++start) {
    bool abort_first = start >= 3;
    for (int gap = 0; gap <= 4; ++gap) {
      Cfg cfg = Bench::enabled(5);
      cfg.enable = start % 3 == 2 ? 0 : 1;
      d.set(1u << channel, cfg);
      bench.run_frames(2);
      if (start % 3 == 1) {
        d.detect(channel);
      }
      size_t count = d.records(channel);
      uint64_t at = bench.now() + 10;
      bench.commit(1u << channel, abort_first, at);
      bench.commit(1u << channel, !abort_first, at + gap);
      bench.run(400);
      uint16_t final_epoch = bench.epoch_counter();
      bool pending = bench.model().channel(channel).pending;
      if (abort_first) {
        // The abort adopts at once; a later plain commit may still wait for the channel's idle point
        d.check((d.epoch(channel) == final_epoch && !pending) ||
                    (d.epoch(channel) == final_epoch - 1 && pending && bench.locked(channel)),
                "start %d gap %d: epoch %u pending %d", start, gap, d.epoch(channel), pending);
      } else {
        d.check(d.epoch(channel) == final_epoch && !pending && !bench.locked(channel),
                "start %d gap %d: epoch %u, expected %u, pending %d", start, gap, d.epoch(channel),
                final_epoch, pending);
      }
      d.check(d.records(channel) == count + 1 && d.last_record(channel).status == RS_ABORTED &&
                  ((d.last_record(channel).flags & 2) != 0) == (start % 3 == 1),
              "start %d gap %d: one aborted record expected", start, gap);
      if (pending) {
        bench.commit(1u << channel, true);
        bench.run(200);
      }
    }
  }
}

// R7 (c): two aborts while the record port is stalled
void collision_aborts(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 9;
  d.step("R7 (c): two aborts while the record port holds ready low");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(2);
  uint16_t first_epoch = d.epoch(channel);
  size_t count = d.records(channel);
  bench.hold_records = true;
  bench.run(10);
  bench.commit(1u << channel, true);
  bench.run(10);
  bench.commit(1u << channel, true);
  bench.run(400);
  d.check(d.epoch(channel) == static_cast<uint16_t>(bench.epoch_counter() - 1) &&
              bench.model().channel(channel).pending,
          "second abort should wait for the first record");
  d.check(d.records(channel) == count, "records went out while the port was stalled");
  bench.hold_records = false;
  bench.run(200);
  d.check(d.records(channel) == count + 2, "two aborted records expected");
  const auto& log = bench.record_log[channel];
  d.check(log[count].epoch == first_epoch &&
              log[count + 1].epoch == static_cast<uint16_t>(bench.epoch_counter() - 1) &&
              log[count + 1].sequence_number == log[count].sequence_number + 1,
          "aborted records out of order");
  d.check(d.epoch(channel) == bench.epoch_counter(), "second abort not adopted");

  // A plain commit to a channel whose abort waits keeps the abort
  d.step("abort waiting for its record, then a plain commit");
  count = d.records(channel);
  bench.hold_records = true;
  bench.run(10);
  bench.commit(1u << channel, true);
  bench.run(10);
  bench.commit(1u << channel, true);
  bench.run(10);
  bench.commit(1u << channel, false);
  bench.run(400);
  bench.hold_records = false;
  bench.run(200);
  d.check(d.records(channel) == count + 2 && d.last_record(channel).status == RS_ABORTED,
          "the waiting abort was lost");

  // The plain commit either joined the waiting abort or, held by the commit handshake until the
  // abort took effect, found a searching channel that adopts at its idle point
  bool pending = bench.model().channel(channel).pending;
  d.check((d.epoch(channel) == bench.epoch_counter() && !pending) ||
              (d.epoch(channel) == static_cast<uint16_t>(bench.epoch_counter() - 1) && pending &&
               bench.locked(channel)),
          "last commit neither adopted nor pending: epoch %u, pending %d", d.epoch(channel),
          pending);
  if (pending) {
    bench.commit(1u << channel, true);
    bench.run(200);
  }
}

// Two COMMITs to OFF channels a given number of cycles apart, from reset, with the record port
// always ready; returns the spacing that the commit handshake allowed
uint64_t commit_pair(Directed& d, uint32_t mask, bool first_abort, bool second_abort, int gap) {
  Bench& bench = d.bench();
  bench.reset(20);
  bench.stall_percent = 0;
  size_t first = bench.commit_log.size();
  uint64_t at = bench.now() + 8;
  bench.commit(mask, first_abort, at);
  bench.commit(mask, second_abort, at + gap);
  bench.run(600);
  bench.drain();
  size_t reads = bench.status_log.size();
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.status(channel);
  }
  bench.run_until([&] { return bench.status_log.size() >= reads + kChannels; }, 2000);
  bench.drain();
  bench.stall_percent = 2;
  d.check(bench.commit_log.size() == first + 2, "gap %d: %zu commits went out, expected 2", gap,
          bench.commit_log.size() - first);
  return bench.commit_log.size() == first + 2
             ? bench.commit_log[first + 1].cycle - bench.commit_log[first].cycle
             : 0;
}

// Status of every channel as the last 32 reads saw it
void check_status(Directed& d, int gap, uint32_t mask, uint16_t named, uint16_t other) {
  Bench& bench = d.bench();
  const auto& log = bench.status_log;
  d.check(log.size() >= static_cast<size_t>(kChannels), "gap %d: status reads missing", gap);
  for (size_t index = log.size() - std::min(log.size(), static_cast<size_t>(kChannels));
       index < log.size(); ++index) {
    const auto& seen = log[index];
    uint16_t want = ((mask >> seen.channel) & 1) ? named : other;
    d.check(seen.state == OFF && seen.epoch == want,
            "gap %d: channel %d status state %d epoch %u, expected OFF at epoch %u", gap,
            seen.channel, seen.state, seen.epoch, want);
  }
}

// Two aborts of the OFF channels of rings 0 and 1: two ABORTED records each, epochs 0 and 1
void spacing_aborts(Directed& d) {
  Bench& bench = d.bench();
  const uint32_t mask = 0x0000FFFFu;
  d.step("two aborts of OFF channels 0 to 15, 2 to 24 cycles apart");
  for (int gap : {2, 3, 4, 5, 6, 8, 12, 16, 24}) {
    std::vector<size_t> before(kChannels);
    for (int channel = 0; channel < kChannels; ++channel) {
      before[channel] = d.records(channel);
    }
    uint64_t spacing = commit_pair(d, mask, true, true, gap);
    bench.coverage().add("pair spacing " + std::to_string(spacing));
    int wrong = 0;
    for (int channel = 0; channel < kChannels; ++channel) {
      const auto& log = bench.record_log[channel];
      size_t count = log.size() - before[channel];
      if (!((mask >> channel) & 1)) {
        d.check(count == 0, "gap %d: channel %d wrote %zu records, expected none", gap, channel,
                count);
        continue;
      }
      bool good = count == 2;
      for (size_t index = 0; good && index < 2; ++index) {
        const Record& record = log[before[channel] + index];
        good = record.valid && !record.discard && record.status == RS_ABORTED &&
               record.channel == channel && record.epoch == index &&
               record.sequence_number == index && (record.flags & 2) == 0;
      }
      if (!good) {
        ++wrong;
        std::string seen;
        for (size_t index = before[channel]; index < log.size(); ++index) {
          seen += " [" + log[index].text() + "]";
        }
        d.check(false, "gap %d: channel %d wrote%s, expected ABORTED epoch 0 sequence 0, ABORTED "
                "epoch 1 sequence 1", gap, channel, seen.empty() ? " nothing" : seen.c_str());
      }
    }
    check_status(d, gap, mask, 2, 0);
    std::printf("gap %d (spacing %llu cycles): %d of 16 channels wrong\n", gap,
                static_cast<unsigned long long>(spacing), wrong);
  }
}

// A plain commit, then an abort, of the OFF channels of rings 2 and 3: one ABORTED record each,
// with epoch 1
void spacing_commit_abort(Directed& d) {
  Bench& bench = d.bench();
  const uint32_t mask = 0xFFFF0000u;
  d.step("plain commit then abort of OFF channels 16 to 31, 2 to 24 cycles apart");
  for (int gap : {2, 3, 4, 5, 6, 8, 12, 16, 24}) {
    std::vector<size_t> before(kChannels);
    for (int channel = 0; channel < kChannels; ++channel) {
      before[channel] = d.records(channel);
    }
    uint64_t spacing = commit_pair(d, mask, false, true, gap);
    int wrong = 0;
    for (int channel = 0; channel < kChannels; ++channel) {
      const auto& log = bench.record_log[channel];
      size_t count = log.size() - before[channel];
      if (!((mask >> channel) & 1)) {
        d.check(count == 0, "gap %d: channel %d wrote %zu records, expected none", gap, channel,
                count);
        continue;
      }
      const Record* record = count == 1 ? &log[before[channel]] : nullptr;
      bool good = record && record->valid && !record->discard && record->status == RS_ABORTED &&
                  record->channel == channel && record->epoch == 1 &&
                  record->sequence_number == 0 && (record->flags & 2) == 0;
      if (!good) {
        ++wrong;
        std::string seen;
        for (size_t index = before[channel]; index < log.size(); ++index) {
          seen += " [" + log[index].text() + "]";
        }
        d.check(false, "gap %d: channel %d wrote%s, expected one ABORTED record, epoch 1 sequence 0",
                gap, channel, seen.empty() ? " nothing" : seen.c_str());
      }
    }
    check_status(d, gap, mask, 2, 0);
    std::printf("gap %d (spacing %llu cycles): %d of 16 channels wrong\n", gap,
                static_cast<unsigned long long>(spacing), wrong);
  }
}

// Rule (a): a plain commit to a searching channel waits 512 of its tokens
void commit_to_search(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 13;
  d.step("plain commit to SEARCH: adoption after 512 tokens");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(4);
  uint16_t old_epoch = d.epoch(channel);
  d.token(channel);
  bench.commit(1u << channel, false);
  size_t start = bench.token_log[channel].size();
  d.token(channel);
  for (int index = 0; index < HIT_APPLY_FRAMES + 8 && bench.token_log[channel].back().epoch == old_epoch;
       ++index) {
    d.token(channel);
  }
  size_t tokens = bench.token_log[channel].size() - start;
  d.check(tokens == HIT_APPLY_FRAMES, "adopted at token %zu after the commit, expected %d", tokens,
          HIT_APPLY_FRAMES);

  // A hit from a window after the commit is dropped by the adoption
  d.step("plain commit to SEARCH: hit of a later window dropped");
  old_epoch = d.epoch(channel);
  d.token(channel);
  bench.commit(1u << channel, false);
  bench.run(4);
  uint16_t later = static_cast<uint16_t>(d.frame(channel) + 2);
  bench.run_frames(3);
  Detection detection = d.hit(channel, later);
  detection.epoch = old_epoch;
  bench.detection(detection, 10);
  bench.run_frames(HIT_APPLY_FRAMES + 8);
  d.check(d.state(channel) == SEARCH && d.epoch(channel) != old_epoch,
          "hit of a window after the commit was not dropped");
}

// Rule (b): a header over the length limit waits for the burst's end in DRAIN
void over_limit(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 20;
  d.step("header above the length limit holds DRAIN until the burst ends");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5, 8));
  bench.run_frames(3);
  uint16_t job = d.to_frame(channel, 9);
  Token drain = d.until_state(channel, DRAIN, HEADER_APPLY_FRAMES + 4);
  d.check(drain.frame == static_cast<uint16_t>(job + HEADER_APPLY_FRAMES) && drain.coded_length == 0,
          "DRAIN hold started at frame %u", drain.frame);
  int span = (coded_symbols(9) - 128) << symbol_shift(5);
  Token search = d.until_state(channel, SEARCH, span + 4);
  d.check(search.frame == static_cast<uint16_t>(job + span),
          "DRAIN hold ended at frame %u, expected %u", search.frame, static_cast<uint16_t>(job + span));
  d.check(d.last_record(channel).status == RS_HEADER && d.last_record(channel).length == 9,
          "header record of the hold");
}

// Rule (b): failed detections write no record for the longest burst after an early end
void quiet_after_loss(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 14;
  d.step("no records for failed detections after a lost lock");
  d.short_frames(1u << channel, 8);
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(3);
  d.detect(channel);
  d.send(SRC_TSRCH, EV_TIMING_DONE, channel, 0, 4);
  d.until_state(channel, TRACK, 4);
  d.send(SRC_TRK, EV_LOSS_OF_LOCK, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(200);
  size_t count = d.records(channel);
  d.detect(channel);
  d.send(SRC_TSRCH, EV_NO_TIMING, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(200);
  d.check(d.records(channel) == count, "no-timing record written inside the quiet time");
  int64_t quiet = quiet_tokens(5);
  bench.run_until([&] { return bench.model().channel(channel).quiet == 0; },
                  static_cast<uint64_t>(quiet + 10) * bench.frame_period);
  d.detect(channel);
  d.send(SRC_TSRCH, EV_NO_TIMING, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(200);
  d.check(d.records(channel) == count + 1 && d.last_record(channel).status == RS_NO_TIMING,
          "no-timing record missing after the quiet time");

  // A busy sync word starts a quiet time, because the rest of its burst is still on the air
  d.detect(channel);
  d.send(SRC_TSRCH, EV_TIMING_DONE, channel, 0, 4);
  d.until_state(channel, TRACK, 4);
  d.send(SRC_FSYNC, EV_BUSY, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(200);
  count = d.records(channel);
  d.detect(channel);
  d.send(SRC_TSRCH, EV_NO_TIMING, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(200);
  d.check(d.records(channel) == count, "no-timing record written in the quiet time after busy");
  bench.run_until([&] { return bench.model().channel(channel).quiet == 0; },
                  static_cast<uint64_t>(quiet + 10) * bench.frame_period);

  // An abort inside a burst starts one
  d.detect(channel);
  bench.commit(1u << channel, true);
  bench.run(200);
  count = d.records(channel);
  d.token(channel);
  d.detect(channel);
  d.send(SRC_TSRCH, EV_NO_TIMING, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(200);
  d.check(d.records(channel) == count, "no-timing record written after an abort inside a burst");
}

// Aided quiet time after a failed aided burst: its exact end by count, its end by adoption,
// the Aided bit in records and node memory updates under stalls
void aided_quiet(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 9;
  d.step("aided quiet time ends by count at the window frame plus Q");
  d.short_frames(1u << channel, 8);
  bench.update_stall_percent = 50;
  Cfg cfg = Bench::enabled(5, 0);
  cfg.aid_enable = 1;
  cfg.aid_frequency = 0x00123456u;
  d.set(1u << channel, cfg);
  bench.run_frames(3);
  Token before = d.token(channel);
  d.check(before.aid_active == 1, "aid_active clear in SEARCH with AID_ENABLE set");

  // Fail an aided burst in TRACK
  const uint16_t window = d.frame(channel);
  Detection detection = d.hit(channel, window);
  detection.aided = 1;
  bench.detection(detection, 8);
  d.until_state(channel, TIMING, HIT_APPLY_FRAMES + 4);
  d.send(SRC_TSRCH, EV_TIMING_DONE, channel, 0, 2);
  d.until_state(channel, TRACK, 4);
  bench.run_frames(40);
  d.send(SRC_FSYNC, EV_NO_SYNC, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(100);
  d.check(d.last_record(channel).status == RS_NO_SYNC && d.last_record(channel).aided == 1,
          "NO_SYNC record of an aided hit without the Aided bit");

  // The token of frame window + Q is the first with aid_active set again
  const int64_t frames = aid_quiet_frames(cfg);
  const size_t start = bench.token_log[channel].size();
  bench.run_until([&] { return bench.model().channel(channel).aid_quiet == 0; },
                  static_cast<uint64_t>(frames + 10) * bench.frame_period);
  bench.run_frames(4);
  const auto& log = bench.token_log[channel];
  bool found = false;
  for (size_t index = start; index < log.size(); ++index) {
    if (log[index].aid_active) {
      const uint16_t want = static_cast<uint16_t>(window + frames);
      d.check(log[index].frame == want, "quiet time ended at frame %u, expected %u",
              log[index].frame, want);
      d.check(index > start, "no token inside the quiet time");
      found = true;
      break;
    }
  }
  d.check(found, "aid_active never set again after the quiet time");

  d.step("aided quiet time ends when the channel adopts settings");
  const uint16_t second = d.frame(channel);
  detection = d.hit(channel, second);
  detection.aided = 0;
  bench.detection(detection, 8);
  d.until_state(channel, TIMING, HIT_APPLY_FRAMES + 4);
  d.send(SRC_TSRCH, EV_NO_TIMING, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(100);
  d.check(d.last_record(channel).status == RS_NO_TIMING && d.last_record(channel).aided == 0,
          "NO_TIMING record of a plain hit with the Aided bit");
  Token quiet = d.token(channel);
  d.check(quiet.aid_active == 0, "aid_active set inside the quiet time");
  cfg.aid_frequency = 0x00654321u;
  bench.write_shadow(channel, cfg);
  bench.commit(1u << channel, false);
  Token adopted = d.until_state(channel, SEARCH, 4);
  for (int index = 0; index < HIT_APPLY_FRAMES + 8 && !adopted.first; ++index) {
    adopted = d.token(channel);
  }
  d.check(adopted.first && adopted.aid_active == 1 && adopted.cfg.aid_frequency == 0x00654321u,
          "first token after the adoption: first %d aid_active %d", adopted.first,
          adopted.aid_active);
  d.check(bench.model().aid_quiet_adopted >= 1, "no quiet time ended by adoption");

  d.step("no quiet time with AID_ENABLE clear, and decodes update the node memory in order");
  cfg.aid_enable = 0;
  d.set(1u << channel, cfg);
  detection = d.hit(channel, d.frame(channel));
  detection.aided = 1;
  bench.detection(detection, 8);
  d.until_state(channel, TIMING, HIT_APPLY_FRAMES + 4);
  d.send(SRC_TSRCH, EV_NO_TIMING, channel);
  d.until_state(channel, SEARCH, 4);
  d.check(bench.model().channel(channel).aid_quiet == 0, "quiet time with AID_ENABLE clear");
  const uint64_t updates = bench.updates_seen;
  for (int burst = 0; burst < 3; ++burst) {
    cfg.aid_enable = 1;
    cfg.length_limit = 128;
    d.set(1u << channel, cfg);
    detection = d.hit(channel, d.frame(channel));
    detection.aided = burst >= 1 ? 1 : 0;
    bench.detection(detection, 8);
    d.until_state(channel, TIMING, HIT_APPLY_FRAMES + 4);
    d.send(SRC_TSRCH, EV_TIMING_DONE, channel, 0, 2);
    d.until_state(channel, TRACK, 4);
    d.send(SRC_FSYNC, EV_SYNC, channel, 0x0000001234567890ull * (burst + 1), 0);
    d.until_state(channel, FRAME, 4);
    d.send(SRC_VIT, EV_HEADER, channel, (static_cast<uint32_t>(0x40 + burst) << 8) | 8u);
    bench.run_frames(HEADER_APPLY_FRAMES + 4);
    d.send(SRC_TRK, EV_FRAME_COMPLETE, channel, 0x0ABC0000u + burst, 100);
    d.until_state(channel, DRAIN, 4);
    // The second burst is aborted before its decode, whose result is then discarded
    if (burst == 1) {
      bench.commit(1u << channel, true);
      bench.run(200);
      d.send(SRC_VIT, EV_DECODE_DONE, channel, (static_cast<uint32_t>(0x40 + burst) << 8) | 8u,
             1 | 2);
    } else {
      d.send(SRC_VIT, EV_DECODE_DONE, channel, (static_cast<uint32_t>(0x40 + burst) << 8) | 8u, 1);
      d.until_state(channel, SEARCH, DRAIN_FRAMES + 8);
    }
    bench.drain();
    const Record last = d.last_record(channel);
    d.check(last.status == (burst == 1 ? RS_ABORTED : RS_DECODED) &&
                last.aided == (burst == 2 ? 1 : 0),
            "burst %d's last record: status %d, Aided %d", burst, last.status, last.aided);
  }
  d.check(bench.updates_seen == updates + 2, "%llu node memory updates for 2 decodes",
          static_cast<unsigned long long>(bench.updates_seen - updates));
  bench.update_stall_percent = 0;
}

// An abort while the frame is decoded, and a burst result in the cycle of an abort
void abort_cases(Directed& d) {
  Bench& bench = d.bench();
  d.step("abort while the frame is decoded");
  const int channel = 15;
  const int other = 16;
  d.short_frames((1u << channel) | (1u << other));
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(2);
  d.to_frame(channel, 10);
  bench.run_frames(HEADER_APPLY_FRAMES + 2);
  d.send(SRC_FSYNC, EV_FRAME_COMPLETE, channel, 0x1, 0x1);
  d.until_state(channel, DRAIN, 4);
  uint16_t old_epoch = d.epoch(channel);

  // The stale decode waits behind the channel's aborted record while the record port is stalled
  // with another channel's record
  bench.hold_records = true;
  bench.commit(1u << other, true);
  bench.run(20);
  bench.commit(1u << channel, true);
  bench.run(100);
  bench.event(SRC_VIT, Directed::make(EV_DECODE_DONE, channel, old_epoch, d.frame(channel), 0x0A0A, 0x7));
  bench.run(300);
  bench.hold_records = false;
  bench.run(300);
  const auto& log = bench.record_log[channel];
  d.check(log.size() >= 2 && log[log.size() - 2].status == RS_ABORTED &&
              (log[log.size() - 2].flags & 2) && log.back().discard,
          "abort in DRAIN: aborted record then discard");

  d.step("burst result and abort in the same cycle");
  d.set(1u << other, Bench::enabled(5));
  bench.run_frames(2);
  int same_cycle = 0;
  for (int offset = -1; offset <= 1; ++offset) {
    d.detect(other);
    uint64_t at = bench.now() + 20;
    size_t count = d.records(other);
    bench.event(SRC_TSRCH, Directed::make(EV_NO_TIMING, other, d.epoch(other), d.frame(other)),
                at - bench.now() + offset);
    bench.commit(1u << other, true, at);
    bench.run(300);
    bool same = bench.event_cycle[SRC_TSRCH] == bench.commit_cycle;
    same_cycle += same;
    if (offset >= 0) {
      d.check(d.records(other) == count + 1 && d.last_record(other).status == RS_ABORTED &&
                  (d.last_record(other).flags & 2),
              "offset %d: the abort should win", offset);
    }
    bench.run_frames(2);
  }
  d.check(same_cycle > 0, "no result arrived in the cycle of the abort");
}

// Reset in the middle of a burst with records waiting, then inputs in the first cycle after it
void reset_case(Directed& d) {
  Bench& bench = d.bench();
  d.step("reset in mid-burst with records held");
  d.short_frames(0xFFu);
  d.set(0xFFu, Bench::enabled(5));
  bench.run_frames(2);
  d.detect(2);
  bench.hold_records = true;
  bench.commit(0xF0u, true);
  bench.run(100);
  bench.reset(16);
  bench.hold_records = false;
  bench.write_shadow(1, Bench::enabled(5));
  bench.commit(1u << 1, false);
  bench.status(1);
  bench.event(SRC_TRK, Directed::make(EV_LOSS_OF_LOCK, 1, 0, 0));
  bench.run(3);
  d.check(bench.event_cycle[SRC_TRK] + 3 == bench.now(), "event not taken in the first cycle after reset");
  bench.run(100);
  d.check(d.state(1) == SEARCH && d.epoch(1) == 1, "commit after reset");
}

// Register words of a channel's settings: CFG, SEARCH, SYNC and LOOP
void settings_words(const Cfg& cfg, uint32_t words[4]) {
  words[0] = static_cast<uint32_t>(cfg.enable | (cfg.rate << 1) | (cfg.timing_block << 4) |
                                   (cfg.tolerance << 8) | (cfg.length_limit << 16) |
                                   (cfg.antenna << 24));
  words[1] = static_cast<uint32_t>(cfg.search_range | (cfg.threshold << 16));
  words[2] = cfg.sync_word;
  words[3] = static_cast<uint32_t>(cfg.loop_kp | (cfg.loop_ki << 4) | (cfg.timing_gain << 8) |
                                   (cfg.lock_windows << 12) | (cfg.combine_span << 16));
}

// Read every channel's status and compare its active words with the given ones
void check_active(Directed& d, const char* when, uint64_t reset_end, const uint32_t want[4]) {
  Bench& bench = d.bench();
  size_t first = bench.status_log.size();
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.status(channel);
  }
  bench.run_until([&] { return bench.status_log.size() >= first + kChannels; }, 40 * kChannels);
  d.check(bench.status_log.size() == first + kChannels, "%s: %zu of %d status answers", when,
          bench.status_log.size() - first, kChannels);
  if (bench.status_log.size() > first && reset_end != 0) {
    d.check(bench.status_log[first].cycle <= reset_end + 3,
            "%s: first status answer %llu cycles after reset", when,
            static_cast<unsigned long long>(bench.status_log[first].cycle - reset_end));
  }
  int wrong = 0;
  for (size_t index = first; index < bench.status_log.size(); ++index) {
    const Bench::StatusSeen& seen = bench.status_log[index];
    uint32_t words[4];
    settings_words(seen.cfg, words);
    bool match = seen.state == OFF && seen.epoch == 0;
    for (int word = 0; word < 4; ++word) {
      match = match && words[word] == want[word];
    }
    if (!match && wrong++ < 4) {
      d.check(false,
              "%s: channel %d state %d epoch %u active %08x %08x %08x %08x, expected state 0 "
              "epoch 0 active %08x %08x %08x %08x",
              when, seen.channel, seen.state, seen.epoch, words[0], words[1], words[2], words[3],
              want[0], want[1], want[2], want[3]);
    }
  }
  d.check(wrong == 0, "%s: %d channels with wrong status", when, wrong);
}

// Active words after reset and after a reset in traffic, then a channel's first adoption
void active_after_reset(Directed& d) {
  Bench& bench = d.bench();
  const uint32_t reset_words[4] = {0x0080021Au, 0x18000300u, 0x1ACFFC1Du, 0x00004495u};

  d.step("active words after reset");
  bench.reset(16);
  uint64_t reset_end = bench.now();
  check_active(d, "after reset", reset_end, reset_words);

  d.step("active words after a reset in traffic");
  Cfg other = Bench::enabled(3, 64);
  other.timing_block = 2;
  other.tolerance = 4;
  other.search_range = 0x155;
  other.threshold = 0x0A80;
  other.sync_word = 0x0123ABCDu;
  other.loop_kp = 3;
  other.loop_ki = 7;
  other.timing_gain = 2;
  other.lock_windows = 9;
  other.antenna = 2;
  other.combine_span = 6;
  d.full_rate();
  d.set(0xFFFFFFFFu, other);
  bench.run_frames(2);
  d.detect(4);
  bench.commit(0x0000FF00u, false);
  bench.hold_records = true;
  bench.commit(0x000000F0u, true);
  bench.run(50);
  bench.reset(16);
  bench.hold_records = false;
  reset_end = bench.now();
  check_active(d, "after a reset in traffic", reset_end, reset_words);

  d.step("first adoption after reset");
  bench.write_shadow(2, other);
  bench.commit(1u << 2, false);
  d.token(2);
  size_t first = bench.status_log.size();
  bench.status(2);
  bench.status(3);
  bench.run(40);
  uint32_t other_words[4];
  settings_words(other, other_words);
  d.check(bench.status_log.size() == first + 2, "status answers after the first adoption");
  if (bench.status_log.size() == first + 2) {
    uint32_t adopted[4];
    uint32_t untouched[4];
    settings_words(bench.status_log[first].cfg, adopted);
    settings_words(bench.status_log[first + 1].cfg, untouched);
    for (int word = 0; word < 4; ++word) {
      d.check(adopted[word] == other_words[word], "adopted word %d reads %08x, expected %08x",
              word, adopted[word], other_words[word]);
      d.check(untouched[word] == reset_words[word], "untouched word %d reads %08x, expected %08x",
              word, untouched[word], reset_words[word]);
    }
  }
}

// Status of one channel as the host reads it
Cfg read_status(Directed& d, int channel) {
  Bench& bench = d.bench();
  size_t first = bench.status_log.size();
  bench.status(channel);
  bench.run_until([&] { return bench.status_log.size() > first; }, 200);
  d.check(bench.status_log.size() > first, "no status answer for channel %d", channel);
  return bench.status_log.size() > first ? bench.status_log[first].cfg : Cfg();
}

// ANTENNA and COMBINE_SPAN through commit and abort, and the hit's lane fields in the tokens
void antenna_settings(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 21;
  d.step("ANTENNA and COMBINE_SPAN adopted by a commit, in tokens and status");
  d.short_frames(1u << channel);
  Cfg combined = Bench::enabled(5);
  combined.antenna = 2;
  combined.combine_span = 5;
  d.set(1u << channel, combined);
  Token token = d.token(channel);
  d.check(token.cfg.antenna == 2 && token.cfg.combine_span == 5 && token.lane_weighted == 0,
          "token after the commit: %s", token.text().c_str());
  Cfg status = read_status(d, channel);
  d.check(status.antenna == 2 && status.combine_span == 5, "status ANTENNA %d COMBINE_SPAN %d",
          status.antenna, status.combine_span);

  d.step("lane fields of the hit in every later token of the burst");
  Detection detection = d.hit(channel, d.frame(channel));
  detection.lane_weighted = 3;
  detection.lane_shift[0] = 0;
  detection.lane_shift[1] = 17;
  bench.detection(detection, 8);
  Token timing = d.until_state(channel, TIMING, HIT_APPLY_FRAMES + 4);
  const auto& log = bench.token_log[channel];
  Token before = log[log.size() - 2];
  d.check(before.state == SEARCH && before.lane_weighted == 0 && before.lane_shift[1] == 0,
          "SEARCH token after the hit: %s", before.text().c_str());
  d.check(timing.lane_weighted == 3 && timing.lane_shift[0] == 0 && timing.lane_shift[1] == 17,
          "TIMING token: %s", timing.text().c_str());
  d.send(SRC_TSRCH, EV_TIMING_DONE, channel, 0, 5);
  Token track = d.until_state(channel, TRACK, 4);
  d.send(SRC_FSYNC, EV_SYNC, channel, 0x0102030405060708ull, 0);
  Token frame = d.until_state(channel, FRAME, 4);
  d.send(SRC_VIT, EV_HEADER, channel, (0x44u << 8) | 20);
  bench.run_frames(HEADER_APPLY_FRAMES + 2);
  d.send(SRC_FSYNC, EV_FRAME_COMPLETE, channel, 0x00FEDCBA, 0xC3A70456u);
  Token drain = d.until_state(channel, DRAIN, 4);
  for (const Token& seen : {track, frame, drain}) {
    d.check(seen.lane_weighted == 3 && seen.lane_shift[1] == 17, "%s token: %s",
            state_name(seen.state), seen.text().c_str());
  }

  d.step("plain commit inside the burst, whose record keeps the old ANTENNA");
  Cfg single_b = Bench::enabled(5);
  single_b.antenna = 1;
  single_b.combine_span = 2;
  bench.write_shadow(channel, single_b);
  bench.commit(1u << channel, false);
  bench.run(100);
  d.check(bench.model().channel(channel).pending, "commit should wait for the burst's end");
  d.send(SRC_VIT, EV_DECODE_DONE, channel, (0x44u << 8) | 20, 0x1);
  Token search = d.until_state(channel, SEARCH, DRAIN_FRAMES + 4);
  d.check(search.cfg.antenna == 1 && search.cfg.combine_span == 2 && search.lane_weighted == 0,
          "token after the adoption: %s", search.text().c_str());
  bench.run(100);
  Record decoded = d.last_record(channel);
  d.check(decoded.status == RS_DECODED && decoded.antenna == 2 && decoded.b_share == 0xA7 &&
              decoded.esn0 == 0x0456,
          "decoded record: %s", decoded.text().c_str());
  status = read_status(d, channel);
  d.check(status.antenna == 1 && status.combine_span == 2, "status after the adoption");

  d.step("abort inside a burst to ANTENNA 3, which the records carry as written");
  d.detect(channel);
  Cfg reserved = Bench::enabled(5);
  reserved.antenna = 3;
  reserved.combine_span = 7;
  bench.write_shadow(channel, reserved);
  bench.commit(1u << channel, true);
  bench.run(200);
  Record aborted = d.last_record(channel);
  d.check(aborted.status == RS_ABORTED && (aborted.flags & 2) && aborted.antenna == 1 &&
              aborted.b_share == 0,
          "aborted record: %s", aborted.text().c_str());
  token = d.token(channel);
  d.check(token.state == SEARCH && token.cfg.antenna == 3 && token.cfg.combine_span == 7,
          "token after the abort: %s", token.text().c_str());

  d.step("header-only records carry ANTENNA and no B share");
  d.detect(channel);
  d.send(SRC_TSRCH, EV_TIMING_DONE, channel, 0, 2);
  d.until_state(channel, TRACK, 4);
  d.send(SRC_TRK, EV_LOSS_OF_LOCK, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(100);
  Record lost = d.last_record(channel);
  d.check(lost.status == RS_LOST_LOCK && lost.antenna == 3 && lost.b_share == 0,
          "lost-lock record: %s", lost.text().c_str());
}

}  // namespace

int run_directed(Bench& bench, tb::Bench& run, const std::string& only) {
  Directed d(bench, run);
  bench.reset(20);
  d.full_rate();
  struct Case {
    const char* name;
    void (*body)(Directed&);
  };
  const Case cases[] = {
      {"scheduler", scheduler},
      {"lifecycle", lifecycle},
      {"endings", endings},
      {"stale", stale},
      {"commits", collision_commits},
      {"aborts", collision_aborts},
      {"abort", abort_cases},
      {"hit", collision_hit},
      {"reset", reset_case},
      {"active", active_after_reset},
      {"commit_hit", commit_hit},
      {"search", commit_to_search},
      {"limit", over_limit},
      {"quiet", quiet_after_loss},
      {"antenna", antenna_settings},
      {"aided", aided_quiet},
      {"spacing_aborts", spacing_aborts},
      {"spacing_commit_abort", spacing_commit_abort},
  };
  std::string list = "," + only + ",";
  int ran = 0;
  for (const Case& item : cases) {
    if (only.empty() || list.find("," + std::string(item.name) + ",") != std::string::npos) {
      item.body(d);
      ++ran;
    }
  }
  d.check(ran > 0, "no case named %s", only.c_str());
  bench.drain();
  std::printf("late results %llu, adoptions %llu\n", static_cast<unsigned long long>(bench.late_seen),
              static_cast<unsigned long long>(bench.model().adoptions));
  d.check(bench.late_seen == 0, "late results in the directed cases");
  return 0;
}

// Results after their application frame: counted, flagged and applied at the next token
int run_late(Bench& bench, tb::Bench& run) {
  Directed d(bench, run);
  bench.reset(20);
  const int channel = 6;
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5));
  bench.run_frames(3);

  run.progress("case: late hit");
  uint16_t window = static_cast<uint16_t>(d.frame(channel) - HIT_APPLY_FRAMES - 2);
  bench.detection(d.hit(channel, window), 10);
  Token timing = d.until_state(channel, TIMING, 4);
  d.check(timing.first, "late hit not applied at the next token");

  run.progress("case: late header");
  d.send(SRC_TSRCH, EV_TIMING_DONE, channel);
  d.until_state(channel, TRACK, 4);
  d.send(SRC_FSYNC, EV_SYNC, channel, 5);
  d.until_state(channel, FRAME, 4);
  bench.event(SRC_VIT, Directed::make(EV_HEADER, channel, d.epoch(channel),
                                        static_cast<uint16_t>(d.frame(channel) - 40), 20));
  Token header = d.token(channel);
  header = d.token(channel);
  d.check(header.coded_length == coded_symbols(20), "late header not applied");

  run.progress("case: late decode");
  d.send(SRC_FSYNC, EV_FRAME_COMPLETE, channel);
  d.until_state(channel, DRAIN, 4);
  bench.run_frames(DRAIN_FRAMES + 20);
  d.check(d.state(channel) == DRAIN, "DRAIN ended without its decode");
  d.send(SRC_VIT, EV_DECODE_DONE, channel, 20, 1);
  d.until_state(channel, SEARCH, 4);
  bench.drain();
  d.check(bench.late_seen == 3, "late results flagged %llu times, expected 3",
          static_cast<unsigned long long>(bench.late_seen));
  return 0;
}
