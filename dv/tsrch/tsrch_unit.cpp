// Timing search unit test

#include <deque>
#include <memory>

#include "../lane/lane_bench.h"
#include "../lane/lane_env.h"
#include "Vtb_tsrch.h"

using namespace lane;

namespace {

constexpr int kSlotCycles = 34;
constexpr int kRoundCycles = kSlotCycles * kChannels;
constexpr int kResetCycles = 20;

struct Expected {
  Event event;
};

// One channel's stimulus: bursts, noise, restarts and aborts
struct Channel {
  int state = kSearch;
  bool first = true;
  uint32_t epoch = 0;
  int search_slots = 0;
  int track_slots = 0;
  int decimation = 1;
  int slot_count = 0;
  int timing_samples = 0;
  int restart_at = -1;
  int abort_at = -1;
  int timing_block = 0;
  bool clean = false;
  uint64_t timing_start = 0;
  uint64_t stream = 0;
  Generator generator;
};

class TsrchTest {
 public:
  TsrchTest(VerilatedContext* context, Vtb_tsrch* top, Bench& bench)
      : context_(context), top_(top), bench_(bench), random_(bench.seed()) {}

  int run() {
    rounds_ = int(plusarg(context_, "rounds", 12000));
    for (int c = 0; c < kChannels; ++c) {
      channels_[c].search_slots = random_.range(1, 40);
      channels_[c].first = true;
    }
    top_->rst_n = 0;
    top_->tsrch_ready = 0;
    drive_tap(top_, Tap(), false);
    for (int i = 0; i < kResetCycles; ++i) {
      clock();
    }
    top_->rst_n = 1;

    int mode = 0;
    for (int round = 0; round < rounds_ && bench_.running(); ++round) {
      const int next_mode = (round / 300) % 3 == 2 ? 1 : 0;
      if (next_mode != mode) {
        idle(kRoundCycles);
        mode = next_mode;
      }
      if (round % 1000 == 500) {
        stall_until_ = bench_.cycles() + 6 * kRoundCycles;
      }
      const bool reset_round = (round % 2500) == 1700;
      const int reset_after = reset_round ? random_.range(0, kChannels - 1) : -1;
      int used = 0;
      for (int c = 0; c < kChannels && bench_.running(); ++c) {
        issue_slot(c, round);
        const int gap = mode == 0 ? kSlotCycles : 1;
        for (int i = 0; i < gap; ++i) {
          clock();
        }
        used += gap;
        if (c == reset_after) {
          apply_reset();
          used = kRoundCycles;
          // Issue the next slot in the first cycle after reset
          issue_slot((c + 1) % kChannels, round);
          clock();
          break;
        }
      }
      if (used < kRoundCycles) {
        idle(kRoundCycles - used);
      }
      if (round % 1500 == 0) {
        bench_.progress("round %d: %llu events checked (%llu timing done, %llu no timing), "
                        "%llu restarts, %llu aborts, %llu resets",
                        round, (unsigned long long)checked_, (unsigned long long)done_,
                        (unsigned long long)no_timing_, (unsigned long long)restarts_,
                        (unsigned long long)aborts_, (unsigned long long)resets_);
      }
    }

    // Let the last events out
    for (int i = 0; i < 2 * kRoundCycles && !expected_.empty() && bench_.running(); ++i) {
      clock();
    }
    if (!expected_.empty()) {
      bench_.error("%zu expected events never came, first for channel %d", expected_.size(),
                   expected_.front().event.channel);
    }
    bench_.progress("%llu events checked: %llu timing done, %llu no timing", (unsigned long long)checked_,
                    (unsigned long long)done_, (unsigned long long)no_timing_);
    for (int block = 0; block < 4; ++block) {
      bench_.progress("block length %d: %llu timing done", 8 * (block + 1),
                      (unsigned long long)done_by_block_[block]);
    }
    bench_.progress("%llu boundaries checked against the generator",
                    (unsigned long long)boundaries_checked_);
    bench_.progress("offsets reported: %d of 16, %llu restarts, %llu aborts, %llu resets, "
                    "%llu back-to-back slots", count_offsets(), (unsigned long long)restarts_,
                    (unsigned long long)aborts_, (unsigned long long)resets_,
                    (unsigned long long)back_to_back_);
    const bool covered = done_ > 100 && no_timing_ > 10 && count_offsets() == 16 &&
                         restarts_ > 10 && aborts_ > 10 && resets_ > 0 &&
                         done_by_block_[0] > 0 && done_by_block_[1] > 0 && done_by_block_[2] > 0 &&
                         done_by_block_[3] > 0;
    if (!covered) {
      bench_.error("stimulus did not reach every case");
    }
    return bench_.finish();
  }

 private:
  void clock() {
    const bool valid = top_->tsrch_valid;
    Event seen;
    seen.code = top_->tsrch_code;
    seen.channel = top_->tsrch_channel;
    seen.epoch = top_->tsrch_epoch;
    seen.frame = top_->tsrch_frame;
    seen.data = top_->tsrch_data;
    seen.aux = top_->tsrch_aux;
    // Hold the events back now and then, so the queue fills
    const bool ready = bench_.cycles() >= stall_until_ && random_.uniform() < 0.7;
    top_->tsrch_ready = ready;
    tick(context_, top_);
    bench_.count_cycle();
    top_->tap_valid = 0;
    if (valid && ready && top_->rst_n) {
      consume(seen);
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles && bench_.running(); ++i) {
      clock();
    }
  }

  void apply_reset() {
    top_->rst_n = 0;
    for (int i = 0; i < kResetCycles; ++i) {
      clock();
    }
    top_->rst_n = 1;
    model_.reset();
    expected_.clear();
    ++resets_;
    for (auto& ch : channels_) {
      ch.state = kSearch;
      ch.first = true;
      ch.search_slots = random_.range(1, 10);
    }
  }

  void consume(const Event& seen) {
    if (expected_.empty()) {
      bench_.error("unexpected event code %d channel %d", seen.code, seen.channel);
      return;
    }
    const Event want = expected_.front().event;
    expected_.pop_front();
    if (seen.code != want.code || seen.channel != want.channel || seen.epoch != want.epoch ||
        seen.frame != want.frame || seen.data != want.data || seen.aux != want.aux) {
      bench_.error("event mismatch: got code %d ch %d epoch %u frame %u aux %u, "
                   "expected code %d ch %d epoch %u frame %u aux %u",
                   seen.code, seen.channel, seen.epoch, seen.frame, seen.aux, want.code,
                   want.channel, want.epoch, want.frame, want.aux);
      return;
    }
    ++checked_;
    Channel& ch = channels_[seen.channel];
    if (seen.epoch != ch.epoch || ch.state != kTiming) {
      return;
    }
    if (seen.code == kTimingDone) {
      ++done_;
      ++done_by_block_[ch.timing_block];
      offsets_seen_ |= 1u << seen.aux;
      if (ch.clean) {
        check_boundary(ch, int(seen.aux));
      }
      ch.state = kTrack;
      ch.track_slots = random_.range(1, 30);
    } else {
      ++no_timing_;
      ch.state = kSearch;
      ch.search_slots = random_.range(1, 30);
    }
    ch.first = true;
  }

  void start_burst(Channel& ch) {
    ch.state = kTiming;
    ch.first = true;
    if (random_.coin()) {
      ch.epoch = (ch.epoch + 1) & 0xffff;
    }
    ch.timing_block = random_.range(0, 3);
    const double spread = random_.uniform();
    ch.decimation = spread < 0.7 ? 1 : (spread < 0.9 ? 2 : 4);
    ch.timing_samples = 0;
    const double pick = random_.uniform();
    ch.restart_at = pick < 0.15 ? random_.range(0, 900) : -1;
    ch.abort_at = (pick >= 0.15 && pick < 0.3) ? random_.range(0, 900) : -1;

    // A carrier with no alternating symbols must end with no timing
    Link link;
    const double kind = random_.uniform();
    const bool carrier_only = kind < 0.2;
    ch.clean = false;
    const bool noise_only = kind >= 0.2 && kind < 0.25;
    link.esn0_db = noise_only ? -100.0 : (carrier_only ? random_.uniform(10.0, 30.0) :
                                                         random_.uniform(-3.0, 20.0));
    ch.clean = !noise_only && !carrier_only && link.esn0_db >= 12.0;
    link.noise_rms = std::exp(random_.uniform(std::log(8.0), std::log(6000.0)));
    link.freq_cycles = random_.uniform(-1.0, 1.0) * bin_cycles(5);
    link.phase = random_.uniform();
    link.clock_ppm = random_.uniform(-20.0, 20.0);
    const double start_symbol = random_.uniform(-10.0, 90.0);
    link.timing_phase = start_symbol * kSamplesPerSymbol;
    std::vector<uint8_t> coded(64);
    for (auto& bit : coded) {
      bit = random_.coin();
    }
    std::vector<uint8_t> bits = burst_bits(0x1ACFFC1Du, coded);
    if (carrier_only) {
      bits.assign(400, 0);
      link.timing_phase = random_.uniform(0.0, 16.0);
    }
    ch.generator.start(link, bits, ch.stream, random_.next());
  }

  void issue_slot(int c, int round) {
    Channel& ch = channels_[c];

    // Apply the driver's own state changes before the slot
    if (ch.state == kSearch && !ch.first) {
      if (--ch.search_slots <= 0) {
        start_burst(ch);
      }
    } else if (ch.state == kTrack && !ch.first) {
      if (--ch.track_slots <= 0) {
        ch.state = kSearch;
        ch.first = true;
        ch.search_slots = random_.range(1, 30);
      }
    }

    Tap tap;
    tap.channel = c;
    tap.epoch = ch.epoch;
    tap.state = ch.state;
    tap.first = ch.first;
    tap.frame = uint32_t(round) & 0xffff;
    tap.timing_block = ch.timing_block;
    tap.rate = random_.range(0, 7);
    tap.loop_kp = random_.range(0, 15);
    tap.loop_ki = random_.range(0, 15);
    tap.timing_gain = random_.range(0, 15);
    tap.lock_windows = random_.range(0, 15);
    tap.nco_word = uint32_t(random_.next());
    tap.timing_offset = random_.range(0, 15);
    tap.stamp = uint64_t(round) * 15625ull + uint64_t(c) * 340ull;
    tap.track_valid = (ch.slot_count % ch.decimation) == 0 || ch.state != kTiming;
    if (tap.track_valid) {
      ch.generator.sample(ch.stream, tap.xi, tap.xq);
      ++ch.stream;
    } else {
      tap.xi = int(random_.next() & 0xffff) - 32768;
      tap.xq = int(random_.next() & 0xffff) - 32768;
    }
    ++ch.slot_count;
    ch.first = false;

    std::vector<Event> events;
    model_.slot(tap, events);
    for (const auto& event : events) {
      expected_.push_back(Expected{event});
    }
    drive_tap(top_, tap, true);
    if (tap.state == kTiming && tap.track_valid) {
      if (tap.first || ch.timing_samples == 0) {
        ch.timing_start = ch.stream - 1;
      }
      ++ch.timing_samples;
      if (ch.timing_samples == ch.restart_at) {
        ch.first = true;
        ch.timing_samples = 0;
        ch.restart_at = -1;
        ++restarts_;
      } else if (ch.timing_samples == ch.abort_at) {
        ch.state = kSearch;
        ch.first = true;
        ch.search_slots = random_.range(1, 30);
        ++aborts_;
      }
    }
    if (top_->tap_valid && last_issue_ + 1 == bench_.cycles()) {
      ++back_to_back_;
    }
    last_issue_ = bench_.cycles();
  }

  // At high Es/N0 the boundary must be the generator's to within a sample
  void check_boundary(const Channel& ch, int offset) {
    int truth = -1;
    for (uint64_t k = ch.timing_start; k < ch.timing_start + 64; ++k) {
      if (ch.generator.symbol_at(k) != ch.generator.symbol_at(k + 1)) {
        truth = int((k - ch.timing_start) & 15);
        break;
      }
    }
    int error = (offset - truth) & 15;
    if (error > 8) {
      error -= 16;
    }
    ++boundaries_checked_;
    if (truth < 0 || error < -1 || error > 1) {
      bench_.error("boundary %d, generator's %d", offset, truth);
    }
  }

  int count_offsets() const { return __builtin_popcount(offsets_seen_); }

  VerilatedContext* context_;
  Vtb_tsrch* top_;
  Bench& bench_;
  Random random_;
  TsrchModel model_;
  Channel channels_[kChannels];
  std::deque<Expected> expected_;
  int rounds_ = 0;
  uint64_t stall_until_ = 0;
  uint64_t last_issue_ = 0;
  uint64_t checked_ = 0;
  uint64_t done_ = 0;
  uint64_t no_timing_ = 0;
  uint64_t done_by_block_[4] = {};
  uint64_t restarts_ = 0;
  uint64_t aborts_ = 0;
  uint64_t resets_ = 0;
  uint64_t back_to_back_ = 0;
  uint32_t offsets_seen_ = 0;
  uint64_t boundaries_checked_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_tsrch>(context.get());
  Bench bench(context.get(), "tsrch_unit", 200000000ull);
  TsrchTest test(context.get(), top.get(), bench);
  const int status = test.run();
  top->final();
  return status;
}
