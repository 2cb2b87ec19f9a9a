// wr_fsync unit test

#include <algorithm>
#include <array>
#include <cinttypes>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_fsync.h"
#include "fsync_model.h"
#include "tb_util.h"
#include "verilated.h"
#include "wr_rng.h"

namespace {

using fsyncref::kChannels;

constexpr int kSlotCycles = 12;
constexpr int kHeaderApplyFrames = 32;
constexpr int kRates = 6;

// What a burst sends once its channel is in TRACK
enum class SyncKind { kClean, kAtTolerance, kPastTolerance, kAbsent };

struct Burst {
  std::vector<int> symbols;
  int payload_bytes = 0;
  int coded_length = 0;
  uint32_t sync_word = 0;
  int tolerance = 0;
  int rate = 0;
  SyncKind kind = SyncKind::kClean;
  bool inverted = false;
  int abort_at = -1;
};

// The wr_ctx side of one channel, reduced to what wr_fsync sees
struct Lane {
  int state = fsyncref::kOff;
  int epoch = 0;
  bool first = false;
  int coded_length = 0;
  int header_apply_frame = -1;
  int wait_frames = 0;
  Burst burst;
  size_t cursor = 0;
  uint64_t stamp = 0;
  bool hold_release = false;
  bool release_pending = false;
  int bursts = 0;
};

// A check read of the soft buffer, as wr_vit would make it
struct CheckRead {
  int channel = 0;
  int word = 0;
  uint32_t value = 0;
  uint32_t mask = 0;
};

struct Counts {
  int syncs = 0;
  int inverted = 0;
  int no_syncs = 0;
  int busy = 0;
  int frames = 0;
  int header_jobs = 0;
  int words_checked = 0;
  int at_tolerance = 0;
  int past_tolerance = 0;
  int epoch_changes = 0;
};

class FsyncBench {
 public:
  FsyncBench(VerilatedContext* context, tb::Bench& bench)
      : context_(context), bench_(bench), rng_(bench.seed()) {
    top_ = std::make_unique<Vtb_fsync>(context);
    lanes_.resize(kChannels);
    for (int c = 0; c < kChannels; ++c) lanes_[static_cast<size_t>(c)].epoch = static_cast<int>(rng_.range(0, 0xFFFF));

    // Read the package's group delay per rate
    for (int rate = 0; rate < kRates; ++rate) {
      top_->tap_rate = static_cast<uint8_t>(rate);
      top_->eval();
      chain_delay_[static_cast<size_t>(rate)] = top_->chain_delay;
    }
  }

  ~FsyncBench() { top_->final(); }

  // Knobs
  double event_ready_chance = 1.0;
  double job_ready_chance = 1.0;
  double noise_read_chance = 0.1;
  double abort_chance = 0.0;
  double hold_release_chance = 0.0;
  bool share_values = false;
  int max_payload = 32;
  int active_channels = kChannels;
  int bursts_per_channel = 2;
  std::vector<SyncKind> kinds = {SyncKind::kClean};

  Counts counts;
  wr::Rng& rng() { return rng_; }
  Vtb_fsync* top() { return top_.get(); }

  // Hold reset, checking that no output is active
  void reset(int cycles) {
    top_->rst_n = 0;
    top_->tap_valid = 0;
    top_->symbol_valid = 0;
    top_->symbol_b_share = 0;
    top_->rd_en = 0;
    top_->release_valid = 0;
    for (int i = 0; i < cycles; ++i) {
      clock();
      if (top_->event_valid) bench_.error("event_valid high in reset");
      if (top_->job_valid) bench_.error("job_valid high in reset");
      if (top_->rd_valid) bench_.error("rd_valid high in reset");
    }
    top_->rst_n = 1;
    model_.reset();
    check_reads_.clear();
    returns_ = {};
    for (Lane& lane : lanes_) {
      lane.state = fsyncref::kOff;
      lane.release_pending = false;
      lane.hold_release = false;
      lane.coded_length = 0;
      lane.header_apply_frame = -1;
      lane.epoch = (lane.epoch + 1) & 0xFFFF;
    }
  }

  // Run frames until every active channel has finished its bursts, then drain unless cut short
  void run(int max_frames, bool finish = true) {
    for (int f = 0; f < max_frames && bench_.running(); ++f) {
      plan_frame();
      bool busy = false;
      for (int c = 0; c < active_channels; ++c) {
        const Lane& lane = lanes_[static_cast<size_t>(c)];
        if (lane.bursts < bursts_per_channel || lane.state != fsyncref::kOff) busy = true;
      }
      if (!busy) break;
      for (int c = 0; c < kChannels && bench_.running(); ++c) {
        if (lanes_[static_cast<size_t>(c)].state != fsyncref::kOff) slot(c);
      }
      frame_ = (frame_ + 1) & 0xFFFF;
    }
    if (finish) drain();
  }

  // Let every queue empty and every check read return
  void drain() {
    for (int i = 0; i < 3000 && bench_.running(); ++i) {
      clock();
      if (model_.events.empty() && model_.jobs.empty() && check_reads_.empty() && i > 100) break;
    }
    if (!model_.events.empty()) bench_.error("%zu expected events never came", model_.events.size());
    if (!model_.jobs.empty()) bench_.error("%zu expected jobs never came", model_.jobs.size());
  }

  void report() {
    bench_.progress(
        "%d syncs (%d inverted, %d at the tolerance), %d past the tolerance, %d no-sync, %d busy, "
        "%d header jobs, %d frames, %d buffer words checked, %d epoch changes",
        counts.syncs, counts.inverted, counts.at_tolerance, counts.past_tolerance, counts.no_syncs,
        counts.busy, counts.header_jobs, counts.frames, counts.words_checked, counts.epoch_changes);
  }

  // Drive a token and a read in the first cycle after reset, and check the read's latency
  void first_cycle_after_reset(int channel) {
    Lane& lane = lanes_[static_cast<size_t>(channel)];
    lane.state = fsyncref::kTrack;
    lane.first = true;
    lane.burst = make_burst();
    lane.cursor = 0;
    drive_token(channel);
    top_->rd_en = 1;
    top_->rd_channel = static_cast<uint8_t>(channel);
    top_->rd_word = 3;
    clock_raw();
    top_->tap_valid = 0;
    top_->rd_en = 0;
    if (top_->rd_valid) bench_.error("read returned after one cycle");
    clock_raw();
    if (!top_->rd_valid) bench_.error("read in the first cycle after reset not returned after two cycles");
  }

 private:
  // Start, end and time out the channel states at the frame boundary
  void plan_frame() {
    for (int c = 0; c < active_channels; ++c) {
      Lane& lane = lanes_[static_cast<size_t>(c)];
      if (lane.header_apply_frame == frame_) lane.coded_length = lane.burst.coded_length;
      switch (lane.state) {
        case fsyncref::kOff:
          if (lane.bursts < bursts_per_channel) change(lane, fsyncref::kSearch);
          break;
        case fsyncref::kSearch:
          if (lane.wait_frames-- <= 0) {
            if (lane.bursts >= bursts_per_channel) {
              change(lane, fsyncref::kOff);
            } else {
              lane.burst = make_burst();
              lane.cursor = 0;
              lane.coded_length = 0;
              lane.header_apply_frame = -1;
              change(lane, fsyncref::kTrack);
            }
          }
          break;
        case fsyncref::kDrain:
          if (lane.wait_frames-- <= 0) change(lane, fsyncref::kSearch);
          break;
        default:
          // Commit with abort in mid-burst
          if (lane.burst.abort_at >= 0 && static_cast<int>(lane.cursor) >= lane.burst.abort_at) {
            lane.epoch = (lane.epoch + 1) & 0xFFFF;
            ++counts.epoch_changes;
            ++lane.bursts;
            change(lane, fsyncref::kSearch);
          }
          break;
      }
    }
  }

  void change(Lane& lane, int state) {
    lane.state = state;
    lane.first = true;
    lane.wait_frames = static_cast<int>(rng_.range(1, 4));
  }

  Burst make_burst() {
    Burst burst;
    burst.sync_word = static_cast<uint32_t>(rng_.next());
    burst.tolerance = static_cast<int>(rng_.range(0, 7));
    burst.rate = static_cast<int>(rng_.range(0, kRates - 1));
    burst.kind = kinds[static_cast<size_t>(rng_.range(0, static_cast<int64_t>(kinds.size()) - 1))];
    burst.inverted = rng_.chance(0.5);
    burst.payload_bytes = static_cast<int>(rng_.range(8, max_payload));
    if (rng_.chance(0.1)) burst.payload_bytes = max_payload;
    burst.coded_length = 2 * (16 + 8 * burst.payload_bytes + 32 + 6);

    // Lead-in of 4 to 60 random decisions after TRACK starts
    const int lead = static_cast<int>(rng_.range(4, 60));
    for (int i = 0; i < lead; ++i) burst.symbols.push_back(soft_for(rng_.chance(0.5)));

    // Sync word, with errors and polarity
    uint32_t word = burst.sync_word;
    int errors = 0;
    if (burst.kind == SyncKind::kAtTolerance) errors = burst.tolerance;
    if (burst.kind == SyncKind::kPastTolerance) errors = burst.tolerance + 1;
    std::vector<int> positions(32);
    for (int i = 0; i < 32; ++i) positions[static_cast<size_t>(i)] = i;
    for (int i = 0; i < errors; ++i) {
      const size_t j = static_cast<size_t>(rng_.range(i, 31));
      std::swap(positions[static_cast<size_t>(i)], positions[j]);
      word ^= 1u << positions[static_cast<size_t>(i)];
    }
    if (burst.inverted) word = ~word;
    if (burst.kind == SyncKind::kAbsent) word = static_cast<uint32_t>(rng_.next());
    for (int i = 31; i >= 0; --i) burst.symbols.push_back(soft_for((word >> i) & 1u));

    // Coded block, every soft value possible, then filler until wr_ctx moves on
    for (int i = 0; i < burst.coded_length; ++i) burst.symbols.push_back(static_cast<int>(rng_.range(-8, 7)));
    if (rng_.chance(abort_chance)) burst.abort_at = static_cast<int>(rng_.range(1, static_cast<int64_t>(burst.symbols.size())));
    return burst;
  }

  int soft_for(bool bit) { return bit ? static_cast<int>(rng_.range(-8, -1)) : static_cast<int>(rng_.range(0, 7)); }

  void drive_token(int channel) {
    Lane& lane = lanes_[static_cast<size_t>(channel)];
    fsyncref::Token token;
    token.channel = channel;
    token.epoch = lane.epoch;
    token.state = lane.state;
    token.first = lane.first;
    token.sync_word = lane.burst.sync_word;
    token.tolerance = lane.burst.tolerance;
    token.rate = lane.burst.rate;
    token.coded_length = lane.coded_length;
    model_.token(token);
    top_->tap_valid = 1;
    top_->tap_channel = static_cast<uint8_t>(channel);
    top_->tap_epoch = static_cast<uint16_t>(token.epoch);
    top_->tap_state = static_cast<uint8_t>(token.state);
    top_->tap_first = token.first;
    top_->tap_frame = static_cast<uint16_t>(frame_);
    top_->tap_sync_word = token.sync_word;
    top_->tap_tolerance = static_cast<uint8_t>(token.tolerance);
    top_->tap_rate = static_cast<uint8_t>(token.rate);
    top_->tap_coded_length = static_cast<uint16_t>(token.coded_length);
    lane.first = false;
  }

  // One slot: the token, any release, and a symbol a few cycles later
  void slot(int channel) {
    Lane& lane = lanes_[static_cast<size_t>(channel)];
    const int token_epoch = lane.epoch;
    const bool sends_symbol = lane.state == fsyncref::kTrack || lane.state == fsyncref::kFrame;
    drive_token(channel);

    // Releases go with the channel's token so that they never race its symbols
    if (lane.release_pending && !lane.hold_release) {
      top_->release_valid = 1;
      top_->release_channel = static_cast<uint8_t>(channel);
      model_.release(channel);
      lane.release_pending = false;
    }
    const int symbol_cycle = static_cast<int>(rng_.range(3, kSlotCycles - 2));
    for (int cycle = 0; cycle < kSlotCycles && bench_.running(); ++cycle) {
      if (cycle == symbol_cycle && sends_symbol) {
        fsyncref::Symbol symbol;
        symbol.channel = channel;
        symbol.epoch = token_epoch;
        symbol.soft = lane.cursor < lane.burst.symbols.size() ? lane.burst.symbols[lane.cursor]
                                                              : static_cast<int>(rng_.range(-8, 7));
        ++lane.cursor;
        symbol.frame = frame_;
        lane.stamp += 1000000 + static_cast<uint64_t>(rng_.range(0, 999));
        symbol.stamp = lane.stamp;
        symbol.loop_word = static_cast<uint32_t>(rng_.next());
        symbol.esn0 = static_cast<uint16_t>(rng_.next());
        symbol.b_share = share_values ? static_cast<uint8_t>(rng_.next()) : 0;
        model_.symbol(symbol, chain_delay_[static_cast<size_t>(lane.burst.rate)]);
        top_->symbol_valid = 1;
        top_->symbol_channel = static_cast<uint8_t>(channel);
        top_->symbol_epoch = static_cast<uint16_t>(symbol.epoch);
        top_->symbol_soft = static_cast<uint8_t>(symbol.soft & 0xF);
        top_->symbol_frame = static_cast<uint16_t>(symbol.frame);
        top_->symbol_stamp = symbol.stamp;
        top_->symbol_loop_word = symbol.loop_word;
        top_->symbol_esn0 = symbol.esn0;
        top_->symbol_b_share = symbol.b_share;
        top_->symbol_locked = 1;
      }
      clock();
      top_->tap_valid = 0;
      top_->release_valid = 0;
      top_->symbol_valid = 0;
      // Change the idle symbol bus, so that a share taken from the wrong cycle shows
      if (share_values) top_->symbol_b_share = static_cast<uint8_t>(rng_.next());
    }
  }

  // One clock with the job, event and read models
  void clock() {
    top_->event_ready = rng_.chance(event_ready_chance);
    top_->job_ready = rng_.chance(job_ready_chance);

    // Reads, as wr_vit makes them, never on consecutive cycles
    top_->rd_en = 0;
    if (top_->rst_n && !last_read_) {
      if (!check_reads_.empty() && rng_.chance(0.5)) {
        const CheckRead& read = check_reads_.front();
        top_->rd_en = 1;
        top_->rd_channel = static_cast<uint8_t>(read.channel);
        top_->rd_word = static_cast<uint16_t>(read.word);
        returns_[0] = read;
        check_reads_.pop_front();
      } else if (rng_.chance(noise_read_chance)) {
        top_->rd_en = 1;
        top_->rd_channel = static_cast<uint8_t>(rng_.range(0, kChannels - 1));
        top_->rd_word = static_cast<uint16_t>(rng_.range(0, 287));
        returns_[0] = CheckRead{};
      }
    }
    last_read_ = top_->rd_en;
    if (!top_->rd_en) returns_[0] = CheckRead{};
    clock_raw();
  }

  void clock_raw() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    // Check read data two cycles after the request
    if (top_->rst_n && returns_[2].mask != 0) {
      if (!top_->rd_valid) {
        bench_.error("read of channel %d word %d not returned", returns_[2].channel, returns_[2].word);
      } else if ((top_->rd_data & returns_[2].mask) != returns_[2].value) {
        bench_.error("channel %d word %d: got 0x%08x, expected 0x%08x (mask 0x%08x)", returns_[2].channel,
                     returns_[2].word, top_->rd_data & returns_[2].mask, returns_[2].value, returns_[2].mask);
      }
      ++counts.words_checked;
    }

    if (top_->rst_n && top_->event_valid && top_->event_ready) take_event();
    if (top_->rst_n && top_->job_valid && top_->job_ready) take_job();

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    returns_[2] = returns_[1];
    returns_[1] = returns_[0];
    returns_[0] = CheckRead{};
    bench_.step();
  }

  void take_event() {
    fsyncref::Event seen;
    seen.code = top_->event_code;
    seen.channel = top_->event_channel;
    seen.epoch = top_->event_epoch;
    seen.frame = top_->event_frame;
    seen.data = top_->event_data;
    seen.aux = top_->event_aux;
    if (model_.events.empty()) {
      bench_.error("unexpected event %d on channel %d", seen.code, seen.channel);
      return;
    }
    const fsyncref::Event want = model_.events.front();
    model_.events.pop_front();
    bench_.expect(static_cast<uint64_t>(seen.code), static_cast<uint64_t>(want.code), "event code");
    bench_.expect(static_cast<uint64_t>(seen.channel), static_cast<uint64_t>(want.channel), "event channel");
    bench_.expect(static_cast<uint64_t>(seen.epoch), static_cast<uint64_t>(want.epoch), "event epoch");
    bench_.expect(static_cast<uint64_t>(seen.frame), static_cast<uint64_t>(want.frame), "event frame");
    bench_.expect(seen.data, want.data, "event data");
    bench_.expect(seen.aux, want.aux, "event aux");

    // Apply it as wr_ctx would, unless it is stale
    Lane& lane = lanes_[static_cast<size_t>(seen.channel)];
    if (seen.epoch != lane.epoch) return;
    switch (seen.code) {
      case fsyncref::kEvSync:
        ++counts.syncs;
        if (seen.aux & 1u) ++counts.inverted;
        if (lane.burst.kind == SyncKind::kAtTolerance) ++counts.at_tolerance;
        if (lane.state == fsyncref::kTrack) change(lane, fsyncref::kFrame);
        break;
      case fsyncref::kEvNoSync:
        ++counts.no_syncs;
        if (lane.burst.kind == SyncKind::kPastTolerance) ++counts.past_tolerance;
        ++lane.bursts;
        change(lane, fsyncref::kSearch);
        break;
      case fsyncref::kEvBusy:
        ++counts.busy;
        ++lane.bursts;
        change(lane, fsyncref::kSearch);
        break;
      case fsyncref::kEvFrameComplete:
        ++counts.frames;
        ++lane.bursts;
        change(lane, fsyncref::kDrain);
        break;
      default:
        break;
    }
  }

  void take_job() {
    fsyncref::Job seen;
    seen.channel = top_->job_channel;
    seen.epoch = top_->job_epoch;
    seen.is_frame = top_->job_is_frame;
    seen.steps = top_->job_steps;
    seen.frame = top_->job_frame;
    if (model_.jobs.empty()) {
      bench_.error("unexpected job on channel %d", seen.channel);
      return;
    }
    const fsyncref::Job want = model_.jobs.front();
    model_.jobs.pop_front();
    bench_.expect(static_cast<uint64_t>(seen.channel), static_cast<uint64_t>(want.channel), "job channel");
    bench_.expect(static_cast<uint64_t>(seen.epoch), static_cast<uint64_t>(want.epoch), "job epoch");
    bench_.expect(seen.is_frame, want.is_frame, "job kind");
    bench_.expect(static_cast<uint64_t>(seen.steps), static_cast<uint64_t>(want.steps), "job steps");
    bench_.expect(static_cast<uint64_t>(seen.frame), static_cast<uint64_t>(want.frame), "job frame");

    // Read back what the job will decode, then release a frame's buffer
    Lane& lane = lanes_[static_cast<size_t>(seen.channel)];
    const int words = seen.is_frame ? (2 * seen.steps + 7) / 8 : 16;
    for (int w = 0; w < words; ++w) {
      CheckRead read;
      read.channel = seen.channel;
      read.word = w;
      if (model_.word(seen.channel, w, read.value, read.mask)) check_reads_.push_back(read);
    }
    if (seen.is_frame) {
      lane.release_pending = true;
      lane.hold_release = rng_.chance(hold_release_chance);
    } else {
      ++counts.header_jobs;
      if (seen.epoch == lane.epoch) lane.header_apply_frame = (seen.frame + kHeaderApplyFrames) & 0xFFFF;
    }
  }

  VerilatedContext* context_;
  tb::Bench& bench_;
  wr::Rng rng_;
  std::unique_ptr<Vtb_fsync> top_;
  fsyncref::Model model_;
  std::vector<Lane> lanes_;
  std::array<uint64_t, kRates> chain_delay_{};
  std::deque<CheckRead> check_reads_;
  std::array<CheckRead, 3> returns_{};
  bool last_read_ = false;
  int frame_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  const std::string match = context->commandArgsPlusMatch("test=");
  const std::string test = match.empty() ? "sync" : match.substr(std::string("+test=").size());
  const std::string name = "fsync_" + test;
  tb::Bench bench(context.get(), name.c_str(), 20000000);
  FsyncBench fsync(context.get(), bench);
  fsync.reset(20);

  if (test == "sync") {
    // Both polarities, at and past the tolerance, and no sync word at all, on every channel
    fsync.kinds = {SyncKind::kClean, SyncKind::kAtTolerance, SyncKind::kPastTolerance, SyncKind::kAbsent};
    fsync.max_payload = 8;
    fsync.bursts_per_channel = 3;
    fsync.event_ready_chance = 0.3;
    bench.progress("sync: 32 channels, 3 bursts each, events ready 30%% of cycles");
    fsync.run(2000);
    fsync.report();
    if (fsync.counts.inverted == 0 || fsync.counts.inverted == fsync.counts.syncs)
      bench.error("syncs did not cover both polarities");
    if (fsync.counts.at_tolerance == 0) bench.error("no sync at the tolerance");
    if (fsync.counts.past_tolerance == 0) bench.error("no burst past the tolerance ended in no sync");
  } else if (test == "frame") {
    // Whole frames with header and frame jobs, busy buffers, aborts and backpressure
    fsync.kinds = {SyncKind::kClean, SyncKind::kAtTolerance};
    fsync.max_payload = 128;
    fsync.bursts_per_channel = 3;
    fsync.active_channels = 12;
    fsync.event_ready_chance = 0.5;
    fsync.job_ready_chance = 0.3;
    fsync.hold_release_chance = 0.5;
    fsync.abort_chance = 0.2;
    bench.progress("frame: 12 channels, 3 bursts each, up to 128 bytes, held buffers and aborts");
    fsync.run(6000);
    fsync.report();
    if (fsync.counts.busy == 0) bench.error("no burst found its buffer busy");
    if (fsync.counts.frames == 0) bench.error("no frame completed");
    if (fsync.counts.epoch_changes == 0) bench.error("no epoch change in mid-burst");
  } else if (test == "reset") {
    // Reset with frames in flight, then traffic from the first cycle after reset
    fsync.max_payload = 16;
    fsync.bursts_per_channel = 1;
    fsync.event_ready_chance = 0.5;
    bench.progress("reset: bursts on 32 channels, reset in mid-stream");
    fsync.run(280, false);
    fsync.reset(20);
    fsync.first_cycle_after_reset(4);
    fsync.bursts_per_channel = 2;
    fsync.run(2000);
    fsync.report();
    if (fsync.counts.frames == 0) bench.error("no frame completed after reset");
  } else if (test == "share") {
    // B's share of each frame's last coded symbol in EV_FRAME_COMPLETE, a new share every symbol
    fsync.share_values = true;
    fsync.kinds = {SyncKind::kClean};
    fsync.max_payload = 16;
    fsync.bursts_per_channel = 2;
    fsync.event_ready_chance = 0.5;
    fsync.job_ready_chance = 0.5;
    fsync.abort_chance = 0.1;
    bench.progress("share: 32 channels, 2 bursts each, a random B share on every symbol");
    fsync.run(2000);
    fsync.report();
    if (fsync.counts.frames < 32) bench.error("fewer than 32 frames completed");
  } else {
    bench.error("unknown test %s", test.c_str());
  }
  return bench.finish();
}
