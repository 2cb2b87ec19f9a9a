// Tracker unit test

#include <deque>
#include <memory>

#include "../lane/lane_bench.h"
#include "../lane/lane_env.h"
#include "Vtb_trk.h"

using namespace lane;

namespace {

constexpr int kSlotCycles = 34;
constexpr int kRoundCycles = kSlotCycles * kChannels;
constexpr int kResetCycles = 20;

// One channel's stimulus: TIMING, TRACK, FRAME and the ways a burst ends early
struct Channel {
  int state = kSearch;
  bool first = true;
  uint32_t epoch = 0;
  int remaining = 0;
  int decimation = 1;
  int slot_count = 0;
  int offset = 0;
  int restart_at = -1;
  bool long_frame = false;
  int abort_at = -1;
  int timing_samples = 0;
  uint64_t timing_start = 0;
  Tap settings;
  uint64_t stream = 0;
  Generator generator;
};

class TrkTest {
 public:
  TrkTest(VerilatedContext* context, Vtb_trk* top, Bench& bench)
      : context_(context),
        top_(top),
        bench_(bench),
        random_(bench.seed()),
        gain_random_(bench.seed() + 0x6a1) {}

  int run() {
    rounds_ = int(plusarg(context_, "rounds", 12000));
    long_share_ = int(plusarg(context_, "long_bursts", 0));
    for (int c = 0; c < kChannels; ++c) {
      channels_[c].remaining = random_.range(1, 40);
    }
    top_->rst_n = 0;
    top_->trk_ready = 0;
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
      // Reset less often with long frames, which a reset would cut
      const int reset_period = long_share_ > 0 ? 25000 : 2500;
      const bool reset_round = (round % reset_period) == reset_period - 800;
      const int reset_after = reset_round ? random_.range(0, kChannels - 1) : -1;
      step_gain();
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
        bench_.progress("round %d: %llu symbols and %llu loss-of-lock events checked, "
                        "%llu bursts, %llu restarts, %llu aborts, %llu resets",
                        round, (unsigned long long)symbols_checked_,
                        (unsigned long long)events_checked_, (unsigned long long)bursts_,
                        (unsigned long long)restarts_, (unsigned long long)aborts_,
                        (unsigned long long)resets_);
      }
    }

    for (int i = 0; i < 2 * kRoundCycles && bench_.running(); ++i) {
      clock();
    }
    if (!expected_symbols_.empty() || !expected_events_.empty()) {
      bench_.error("%zu symbols and %zu events never came", expected_symbols_.size(),
                   expected_events_.size());
    }
    bench_.progress("%llu symbols checked (%llu locked), %llu loss-of-lock events",
                    (unsigned long long)symbols_checked_, (unsigned long long)locked_symbols_,
                    (unsigned long long)events_checked_);
    bench_.progress("%llu bursts, %llu restarts, %llu aborts, %llu resets, %llu saturated soft values",
                    (unsigned long long)bursts_, (unsigned long long)restarts_,
                    (unsigned long long)aborts_, (unsigned long long)resets_,
                    (unsigned long long)saturated_);
    bench_.progress("%llu symbols weighed by the longest Es/N0 average, %llu transition losses at "
                    "a limit", (unsigned long long)model_.longest_average_symbols(),
                    (unsigned long long)model_.loss_limits());
    if (long_share_ > 0 && model_.longest_average_symbols() == 0) {
      bench_.error("no burst reached the longest Es/N0 average");
    }
    const bool covered = symbols_checked_ > 10000 && events_checked_ > 10 && restarts_ > 10 &&
                         aborts_ > 10 && resets_ > 0 && locked_symbols_ > 1000 && saturated_ > 0;
    if (!covered) {
      bench_.error("stimulus did not reach every case");
    }
    return bench_.finish();
  }

 private:
  void clock() {
    const bool valid = top_->trk_valid;
    Event seen;
    seen.code = top_->trk_code;
    seen.channel = top_->trk_channel;
    seen.epoch = top_->trk_epoch;
    seen.frame = top_->trk_frame;
    seen.data = top_->trk_data;
    seen.aux = top_->trk_aux;
    // Hold the events back now and then, so the queue fills
    const bool ready = bench_.cycles() >= stall_until_ && random_.uniform() < 0.7;
    top_->trk_ready = ready;
    tick(context_, top_);
    bench_.count_cycle();
    top_->tap_valid = 0;
    if (!top_->rst_n) {
      return;
    }
    if (valid && ready) {
      consume_event(seen);
    }
    if (top_->symbol_valid) {
      consume_symbol();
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
    expected_symbols_.clear();
    expected_events_.clear();
    ++resets_;
    for (auto& ch : channels_) {
      ch.state = kSearch;
      ch.first = true;
      ch.remaining = random_.range(1, 10);
    }
  }

  void consume_symbol() {
    Symbol seen;
    seen.channel = top_->symbol_channel;
    seen.epoch = top_->symbol_epoch;
    seen.soft = sign_extend(top_->symbol_soft, 4);
    seen.frame = top_->symbol_frame;
    seen.stamp = top_->symbol_stamp;
    seen.loop_word = top_->symbol_loop_word;
    seen.esn0 = top_->symbol_esn0;
    seen.locked = top_->symbol_locked;
    if (expected_symbols_.empty()) {
      bench_.error("unexpected symbol on channel %d", seen.channel);
      return;
    }
    const Symbol want = expected_symbols_.front();
    expected_symbols_.pop_front();
    if (seen.channel != want.channel || seen.epoch != want.epoch || seen.soft != want.soft ||
        seen.frame != want.frame || seen.stamp != want.stamp || seen.loop_word != want.loop_word ||
        seen.esn0 != want.esn0 || seen.locked != want.locked) {
      bench_.error("symbol mismatch: got ch %d soft %d frame %u stamp %llu word %08x esn0 %u lock %d, "
                   "expected ch %d soft %d frame %u stamp %llu word %08x esn0 %u lock %d",
                   seen.channel, seen.soft, seen.frame, (unsigned long long)seen.stamp,
                   seen.loop_word, seen.esn0, seen.locked, want.channel, want.soft, want.frame,
                   (unsigned long long)want.stamp, want.loop_word, want.esn0, want.locked);
      return;
    }
    ++symbols_checked_;
    if (seen.locked) {
      ++locked_symbols_;
    }
    if (seen.soft == 7 || seen.soft == -8) {
      ++saturated_;
    }
  }

  void consume_event(const Event& seen) {
    if (expected_events_.empty()) {
      bench_.error("unexpected event code %d channel %d", seen.code, seen.channel);
      return;
    }
    const Event want = expected_events_.front();
    expected_events_.pop_front();
    if (seen.code != want.code || seen.channel != want.channel || seen.epoch != want.epoch ||
        seen.frame != want.frame || seen.data != want.data || seen.aux != want.aux) {
      bench_.error("event mismatch: got code %d ch %d epoch %u frame %u, "
                   "expected code %d ch %d epoch %u frame %u",
                   seen.code, seen.channel, seen.epoch, seen.frame, want.code, want.channel,
                   want.epoch, want.frame);
      return;
    }
    ++events_checked_;
    Channel& ch = channels_[seen.channel];
    if (seen.epoch == ch.epoch && (ch.state == kTrack || ch.state == kFrame)) {
      ch.state = kSearch;
      ch.first = true;
      ch.remaining = random_.range(1, 20);
    }
  }

  void pick_settings(Tap& settings) {
    const bool extreme = random_.uniform() < 0.2;
    settings.rate = random_.range(0, 7);
    settings.loop_kp = extreme ? random_.range(0, 15) : random_.range(3, 7);
    settings.loop_ki = extreme ? random_.range(0, 15) : random_.range(7, 12);
    settings.timing_gain = extreme ? random_.range(0, 15) : random_.range(2, 7);
    settings.lock_windows = random_.range(0, 6);
    settings.nco_word = uint32_t(random_.next());
  }

  void start_burst(Channel& ch) {
    ch.state = kTiming;
    ch.first = true;
    ++bursts_;
    if (random_.coin()) {
      ch.epoch = (ch.epoch + 1) & 0xffff;
    }
    pick_settings(ch.settings);
    const double spread = random_.uniform();
    ch.decimation = spread < 0.7 ? 1 : (spread < 0.9 ? 2 : 4);
    ch.long_frame = long_share_ > 0 && random_.range(0, 99) < long_share_;
    if (ch.long_frame) {
      ch.decimation = 1;
    }
    ch.remaining = random_.range(1, 700);
    ch.timing_samples = 0;
    const double pick = random_.uniform();
    ch.restart_at = pick < 0.15 ? random_.range(0, 1500) : -1;
    ch.abort_at = (pick >= 0.15 && pick < 0.3) ? random_.range(0, 1500) : -1;
    if (ch.long_frame) {
      ch.restart_at = -1;
      ch.abort_at = -1;
    }

    Link link;
    link.esn0_db = random_.uniform(-3.0, 30.0);
    link.noise_rms = std::exp(random_.uniform(std::log(1.0), std::log(6000.0)));
    link.freq_cycles = random_.uniform(-4.0, 4.0) * bin_cycles(5);
    link.phase = random_.uniform();
    link.clock_ppm = random_.uniform(-200.0, 200.0);
    link.timing_phase = random_.uniform(0.0, 80.0) * kSamplesPerSymbol;
    link.fade_enable = random_.uniform() < 0.3 && !ch.long_frame;
    link.fade_symbol = random_.uniform(60.0, 400.0);
    std::vector<uint8_t> coded(coded_symbols(random_.range(8, 40)));
    for (auto& bit : coded) {
      bit = random_.coin();
    }
    ch.generator.start(link, burst_bits(0x1ACFFC1Du, coded), ch.stream, random_.next());
  }

  // The boundary the search would report, now and then wrong on purpose
  int boundary(const Channel& ch) {
    int truth = 0;
    for (uint64_t k = ch.timing_start; k < ch.timing_start + 64; ++k) {
      if (ch.generator.symbol_at(k) != ch.generator.symbol_at(k + 1)) {
        truth = int((k - ch.timing_start) & 15);
        break;
      }
    }
    const double pick = random_.uniform();
    if (pick < 0.7) {
      return truth;
    }
    if (pick < 0.9) {
      return (truth + random_.range(-2, 2)) & 15;
    }
    return random_.range(0, 15);
  }

  void advance(Channel& ch) {
    if (ch.first || --ch.remaining > 0) {
      return;
    }
    switch (ch.state) {
      case kSearch:
        start_burst(ch);
        break;
      case kTiming:
        ch.state = kTrack;
        ch.offset = boundary(ch);
        ch.remaining = random_.range(1, 3000);
        ch.first = true;
        break;
      case kTrack:
        ch.state = kFrame;
        // A long frame runs the Es/N0 moments into their longest average
        ch.remaining = ch.long_frame ? random_.range(18000, 22000) : random_.range(1, 8000);
        ch.first = true;
        break;
      case kFrame:
        ch.state = kDrain;
        ch.remaining = random_.range(1, 20);
        ch.first = true;
        break;
      default:
        ch.state = kSearch;
        ch.remaining = random_.range(1, 20);
        ch.first = true;
        break;
    }
  }

  // Move the AGC gain of every channel: a step now and then, and rare jumps past the
  // largest change that the tracker applies at once
  void step_gain() {
    if (gain_random_.range(0, 511) == 0) {
      gain_ += gain_random_.range(-40, 40);
    } else if (gain_random_.range(0, 7) == 0) {
      gain_ += gain_random_.coin() ? 1 : -1;
    }
    gain_ = std::max(0, std::min(127, gain_));
  }

  void issue_slot(int c, int round) {
    Channel& ch = channels_[c];
    advance(ch);

    Tap tap = ch.settings;
    tap.channel = c;
    tap.epoch = ch.epoch;
    tap.state = ch.state;
    tap.first = ch.first;
    tap.frame = uint32_t(round) & 0xffff;
    tap.timing_block = random_.range(0, 3);
    tap.timing_offset = ch.state == kTrack || ch.state == kFrame ? ch.offset : random_.range(0, 15);
    tap.stamp = uint64_t(round) * 15625ull + uint64_t(c) * 340ull;
    tap.track_valid = (ch.slot_count % ch.decimation) == 0;
    tap.gain = gain_;
    if (tap.track_valid) {
      ch.generator.sample(ch.stream, tap.xi, tap.xq);
      ++ch.stream;
    } else {
      tap.xi = int(random_.next() & 0xffff) - 32768;
      tap.xq = int(random_.next() & 0xffff) - 32768;
    }
    ++ch.slot_count;
    ch.first = false;

    std::vector<Symbol> symbols;
    std::vector<Event> events;
    model_.slot(tap, symbols, events);
    for (const auto& symbol : symbols) {
      expected_symbols_.push_back(symbol);
    }
    for (const auto& event : events) {
      expected_events_.push_back(event);
    }
    if (!symbols.empty() && symbols.back().stamp != tap.stamp) {
      bench_.error("model symbol stamp");
    }
    drive_tap(top_, tap, true);

    // Restart or abort the burst at a chosen sample
    if (tap.track_valid && (tap.state == kTiming || tap.state == kTrack || tap.state == kFrame)) {
      if (tap.state == kTiming && ch.timing_samples == 0) {
        ch.timing_start = ch.stream - 1;
      }
      ++ch.timing_samples;
      if (ch.timing_samples == ch.restart_at) {
        ch.state = kTiming;
        ch.first = true;
        ch.timing_samples = 0;
        ch.remaining = random_.range(1, 700);
        ch.restart_at = -1;
        ++restarts_;
      } else if (ch.timing_samples == ch.abort_at) {
        ch.state = kSearch;
        ch.first = true;
        ch.remaining = random_.range(1, 20);
        ch.abort_at = -1;
        ++aborts_;
      }
    }
  }

  VerilatedContext* context_;
  Vtb_trk* top_;
  Bench& bench_;
  Random random_;
  Random gain_random_;
  int gain_ = 48;
  TrkModel model_;
  Channel channels_[kChannels];
  std::deque<Symbol> expected_symbols_;
  std::deque<Event> expected_events_;
  int rounds_ = 0;
  int long_share_ = 0;
  uint64_t stall_until_ = 0;
  uint64_t symbols_checked_ = 0;
  uint64_t events_checked_ = 0;
  uint64_t locked_symbols_ = 0;
  uint64_t saturated_ = 0;
  uint64_t bursts_ = 0;
  uint64_t restarts_ = 0;
  uint64_t aborts_ = 0;
  uint64_t resets_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_trk>(context.get());
  const char* long_arg = context->commandArgsPlusMatch("long_bursts=");
  const bool long_frames = long_arg != nullptr && std::strncmp(long_arg, "+long_bursts=", 13) == 0;
  Bench bench(context.get(), long_frames ? "trk_long" : "trk_unit", 200000000ull);
  TrkTest test(context.get(), top.get(), bench);
  const int status = test.run();
  top->final();
  return status;
}
