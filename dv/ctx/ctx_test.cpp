// Unit tests of wr_ctx: random traffic, directed cases and late results

#include <cstdio>
#include <cstring>
#include <string>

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
  if (token.state == SEARCH && !lane.window_waiting && chance(4)) {
    Scheduled item;
    item.fire = now_frame + 1 + static_cast<int64_t>(draw(440));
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
