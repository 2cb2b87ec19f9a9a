// Combined tracker tests

#include <cstring>
#include <deque>
#include <memory>
#include <string>

#include "../lane/lane_bench.h"
#include "../lane/lane_env.h"
#include "Vtb_trk_comb.h"
#include "trk_combine_model.h"

namespace {

using lane::Bench;
using lane::Correlator;
using lane::Event;
using lane::Generator;
using lane::Link;
using lane::Random;
using lane::Symbol;
using lane::Tap;
using lane::kChannels;
using lane::kSamplesPerSymbol;

constexpr int kSlotCycles = 34;
constexpr int kRoundCycles = kSlotCycles * kChannels;
constexpr int kResetCycles = 20;
constexpr uint32_t kSyncWord = 0x1ACFFC1Du;
constexpr int kWindow = 32;
constexpr int kTolerance = 2;

enum class Mode { kExact, kSwitch, kAntiphase, kAbsent, kDead, kSaturation, kGainSymbol };

struct Channel {
  int state = lane::kSearch;
  bool first = true;
  uint32_t epoch = 0;
  int remaining = 0;
  int decimation = 1;
  int slot_count = 0;
  int offset = 0;
  int restart_at = -1;
  int abort_at = -1;
  int timing_samples = 0;
  uint64_t timing_start = 0;
  Tap settings;
  int antenna = trk::kAntennaCombined;
  int span = 1;
  uint64_t stream = 0;
  Generator lane0;
  Generator lane1;
  double lane1_scale = 1.0;
  bool lane1_zero = false;
  int absent_from = -1;
  int absent_to = -1;
  int gain0 = 48;
  int gain1 = 48;
  int bursts = 0;

  // Jumps of each lane's level and phase, with no gain step: high for 16 symbols from the
  // first jump and every 176 symbols after it
  double jump_symbol = -1.0;
  double jump_scale[2] = {1.0, 1.0};
  double jump_phase[2] = {0.0, 0.0};

  // Burst symbols with lane 1 absent in any of their samples, for the true Es/N0
  std::vector<uint8_t> absent_marks;
  double esn0_lane[2] = {0.0, 0.0};

  // Scenario checks of the current burst
  bool scored = false;
  std::vector<uint8_t> coded;
  Correlator correlator;
  int polarity = 0;
  bool framed_at_sync = false;
  int coded_index = 0;
  int window_errors = 0;
  int window_count = 0;
  int inverted_windows = 0;
  long errors = 0;
  long compared = 0;
  int last_reference = 0;
  int reference_changes = 0;
  long share_sum = 0;
  long share_count = 0;
  bool share_while_absent = false;
  int share_after_return = 0;
  uint32_t last_esn0 = 0;
  int last_share = 0;
  double true_esn0 = 0.0;
  double true_share = 0.0;
};

class CombineTest {
 public:
  CombineTest(VerilatedContext* context, Vtb_trk_comb* top, Bench& bench, Mode mode)
      : context_(context),
        top_(top),
        bench_(bench),
        mode_(mode),
        random_(bench.seed()),
        gain_random_(bench.seed() + 0x6a1) {}

  int run() {
    rounds_ = int(lane::plusarg(context_, "rounds", mode_ == Mode::kExact ? 9000 : 12500));
    for (int c = 0; c < kChannels; ++c) {
      channels_[c].remaining = random_.range(1, 40);
    }
    top_->rst_n = 0;
    top_->trk_ready = 0;
    drive(trk::Tap2(), false);
    for (int i = 0; i < kResetCycles; ++i) {
      clock();
    }
    top_->rst_n = 1;

    int mode = 0;
    for (int round = 0; round < rounds_ && bench_.running(); ++round) {
      const int next_mode = (mode_ == Mode::kExact && (round / 300) % 3 == 2) ? 1 : 0;
      if (next_mode != mode) {
        idle(kRoundCycles);
        mode = next_mode;
      }
      const bool reset_round = mode_ == Mode::kExact && round % 4000 == 3200;
      const int reset_after = reset_round ? random_.range(0, kChannels - 1) : -1;
      step_gains();
      int used = 0;
      for (int c = 0; c < kChannels && bench_.running(); ++c) {
        issue_slot(c, round);
        const int gap = mode == 0 ? kSlotCycles : 1;
        idle(gap);
        used += gap;
        if (c == reset_after) {
          apply_reset();
          used = kRoundCycles;
          issue_slot((c + 1) % kChannels, round);
          clock();
          break;
        }
      }
      if (used < kRoundCycles) {
        idle(kRoundCycles - used);
      }
      if (round % 1500 == 0) {
        const auto& stats = model_.stats();
        bench_.progress("round %d: %llu symbols checked, %llu bursts, %llu symbols with both lanes "
                        "weighted, %llu reference changes, %llu symbols with lane 1 absent",
                        round, (unsigned long long)symbols_checked_, (unsigned long long)bursts_,
                        (unsigned long long)stats.both_weighted, (unsigned long long)stats.switches,
                        (unsigned long long)stats.absent_symbols);
      }
    }
    idle(2 * kRoundCycles);
    if (!expected_symbols_.empty() || !expected_events_.empty()) {
      bench_.error("%zu symbols and %zu events never came", expected_symbols_.size(),
                   expected_events_.size());
    }
    for (auto& ch : channels_) {
      finish_burst(ch);
    }
    report();
    return bench_.finish();
  }

 private:
  void drive(const trk::Tap2& in, bool valid) {
    lane::drive_tap(top_, in.tap, valid);
    top_->tap_antenna = in.antenna;
    top_->tap_span = in.span;
    top_->tap_lane1_valid = in.lane1_valid;
    top_->tap_lane1_i = uint16_t(in.x1i);
    top_->tap_lane1_q = uint16_t(in.x1q);
    top_->tap_lane1_gain = in.gain1;
  }

  void clock() {
    const bool valid = top_->trk_valid;
    Event seen;
    seen.code = top_->trk_code;
    seen.channel = top_->trk_channel;
    seen.epoch = top_->trk_epoch;
    seen.frame = top_->trk_frame;
    const bool ready = random_.uniform() < 0.8;
    top_->trk_ready = ready;
    lane::tick(context_, top_);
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
      ch.state = lane::kSearch;
      ch.first = true;
      ch.remaining = random_.range(1, 10);
    }
  }

  void consume_symbol() {
    trk::Symbol2 seen;
    seen.symbol.channel = top_->symbol_channel;
    seen.symbol.epoch = top_->symbol_epoch;
    seen.symbol.soft = lane::sign_extend(top_->symbol_soft, 4);
    seen.symbol.frame = top_->symbol_frame;
    seen.symbol.stamp = top_->symbol_stamp;
    seen.symbol.loop_word = top_->symbol_loop_word;
    seen.symbol.esn0 = top_->symbol_esn0;
    seen.symbol.locked = top_->symbol_locked;
    seen.b_share = top_->symbol_b_share;
    if (expected_symbols_.empty()) {
      bench_.error("unexpected symbol on channel %d", seen.symbol.channel);
      return;
    }
    const trk::Symbol2 want = expected_symbols_.front();
    expected_symbols_.pop_front();
    const Symbol& s = seen.symbol;
    const Symbol& w = want.symbol;
    if (s.channel != w.channel || s.epoch != w.epoch || s.soft != w.soft || s.frame != w.frame ||
        s.stamp != w.stamp || s.loop_word != w.loop_word || s.esn0 != w.esn0 ||
        s.locked != w.locked || seen.b_share != want.b_share) {
      bench_.error("symbol mismatch: got ch %d soft %d frame %u word %08x esn0 %u lock %d share %d, "
                   "expected ch %d soft %d frame %u word %08x esn0 %u lock %d share %d",
                   s.channel, s.soft, s.frame, s.loop_word, s.esn0, s.locked, seen.b_share,
                   w.channel, w.soft, w.frame, w.loop_word, w.esn0, w.locked, want.b_share);
      return;
    }
    ++symbols_checked_;
  }

  void consume_event(const Event& seen) {
    if (expected_events_.empty()) {
      bench_.error("unexpected event code %d channel %d", seen.code, seen.channel);
      return;
    }
    const Event want = expected_events_.front();
    expected_events_.pop_front();
    if (seen.code != want.code || seen.channel != want.channel || seen.epoch != want.epoch ||
        seen.frame != want.frame) {
      bench_.error("event mismatch: got code %d ch %d, expected code %d ch %d", seen.code,
                   seen.channel, want.code, want.channel);
      return;
    }
    ++events_checked_;
  }

  // Score a symbol of a scenario burst against the air bits
  void score(Channel& ch, const trk::Symbol2& out, bool absent) {
    const bool bit = out.symbol.soft < 0;
    const int reference = model_.reference(out.symbol.channel);
    if (reference != ch.last_reference) {
      ++ch.reference_changes;
      ch.last_reference = reference;
    }
    if (absent && out.b_share != 0) {
      ch.share_while_absent = true;
    }
    if (ch.absent_to >= 0 && ch.timing_samples > ch.absent_to + 24 * kSamplesPerSymbol &&
        out.b_share > 0) {
      ++ch.share_after_return;
    }
    if (ch.polarity == 0) {
      ch.polarity = ch.correlator.push(bit, kSyncWord, kTolerance);

      // Enter FRAME at the sync word, so that the frame runs at the frame's loop gains
      if (ch.polarity != 0 && ch.state == lane::kTrack) {
        ch.state = lane::kFrame;
        ch.first = true;
        ch.remaining += 8 * kSamplesPerSymbol;
        ch.framed_at_sync = true;
      }
      return;
    }
    if (ch.coded_index >= int(ch.coded.size())) {
      return;
    }
    ch.share_sum += out.b_share;
    ++ch.share_count;
    ch.last_esn0 = out.symbol.esn0;
    ch.last_share = out.b_share;
    const bool want = (ch.coded[ch.coded_index++] != 0) != (ch.polarity < 0);
    const bool wrong = bit != want;
    ch.errors += wrong;
    ++ch.compared;
    ch.window_errors += wrong;
    if (++ch.window_count == kWindow) {
      if (2 * ch.window_errors >= kWindow) {
        ++ch.inverted_windows;
      }
      ch.window_count = 0;
      ch.window_errors = 0;
    }
  }

  void finish_burst(Channel& ch) {
    if (!ch.scored) {
      return;
    }
    ch.scored = false;
    ++scored_bursts_;
    if (ch.polarity == 0) {
      ++missed_sync_;
      return;
    }
    if (!ch.framed_at_sync) {
      ++unframed_bursts_;
    }
    errors_ += ch.errors;
    compared_ += ch.compared;
    inverted_windows_ += ch.inverted_windows;
    share_sum_ += ch.share_sum;
    share_count_ += ch.share_count;
    if (ch.reference_changes > 0) {
      ++bursts_with_change_;
    }
    if (ch.share_while_absent) {
      ++share_while_absent_;
    }
    if (ch.absent_to >= 0 && ch.share_after_return > 0) {
      ++returned_;
    }
    if (mode_ == Mode::kAbsent) {
      ch.true_esn0 = absent_truth_db(ch);
    }
    const double reported = 10.0 * std::log10(std::max(1.0, double(ch.last_esn0)) / 256.0);
    const double error = reported - ch.true_esn0;
    worst_esn0_ = std::fabs(error) > std::fabs(worst_esn0_) ? error : worst_esn0_;
    const double share_error = ch.last_share - 256.0 * ch.true_share;
    worst_share_ = std::fabs(share_error) > std::fabs(worst_share_) ? share_error : worst_share_;
  }

  // True Es/N0 of a burst with lane 1 absent for part of the frame: the inverse of the mean of
  // 1 / Es/N0 from the sync word to the frame's end, over at most its last 1,024 symbols, with
  // lane 0's own for a symbol with lane 1 absent and the 8 symbols after its return
  double absent_truth_db(const Channel& ch) const {
    constexpr int kReturnSymbols = 8;
    constexpr int kLastSymbols = 1024;
    const int end = int(ch.absent_marks.size());
    const int first = std::max(lane::kSyncStart, end - kLastSymbols);
    int since_absent = kReturnSymbols;
    double inverse_sum = 0.0;
    for (int k = 0; k < end; ++k) {
      since_absent = ch.absent_marks[size_t(k)] ? 0 : since_absent + 1;
      if (k >= first) {
        const bool alone = since_absent <= kReturnSymbols;
        inverse_sum += 1.0 / (alone ? ch.esn0_lane[0] : ch.esn0_lane[0] + ch.esn0_lane[1]);
      }
    }
    return 10.0 * std::log10(double(end - first) / inverse_sum);
  }

  void report() {
    const auto& stats = model_.stats();
    bench_.progress("%llu symbols and %llu loss-of-lock events checked against the model, %llu "
                    "bursts, %llu resets",
                    (unsigned long long)symbols_checked_, (unsigned long long)events_checked_,
                    (unsigned long long)bursts_, (unsigned long long)resets_);
    bench_.progress("combiner: %llu symbols with both lanes weighted, %llu reference changes, "
                    "%llu symbols with lane 1 absent, %llu lane 1 restarts, %llu lane updates "
                    "below the minimum, %llu estimate steps cut along the estimate in FRAME",
                    (unsigned long long)stats.both_weighted, (unsigned long long)stats.switches,
                    (unsigned long long)stats.absent_symbols, (unsigned long long)stats.restarts,
                    (unsigned long long)stats.below_minimum, (unsigned long long)stats.magnitude_steps);
    if (symbols_checked_ < 5000) {
      bench_.error("only %llu symbols checked", (unsigned long long)symbols_checked_);
    }
    if (mode_ == Mode::kGainSymbol) {
      bench_.progress("gain steps: %llu symbol ends with a weight brought to its lane's new gain, "
                      "%llu of them with a change beyond 16 steps",
                      (unsigned long long)stats.weights_scaled, (unsigned long long)stats.weights_limited);
      bench_.check(stats.weights_scaled >= 100 && stats.weights_limited > 0,
                   "stimulus stepped a lane's gain inside symbols, by up to 16 steps and beyond");
    }
    if (mode_ == Mode::kSaturation) {
      bench_.progress("combined prompt past its limits: real rail %llu high and %llu low, imaginary "
                      "rail %llu high and %llu low, in %llu bursts",
                      (unsigned long long)stats.prompt_high[0], (unsigned long long)stats.prompt_low[0],
                      (unsigned long long)stats.prompt_high[1], (unsigned long long)stats.prompt_low[1],
                      (unsigned long long)bursts_);
      bench_.check(stats.prompt_high[0] >= 8 && stats.prompt_low[0] >= 8 &&
                       stats.prompt_high[1] > 0 && stats.prompt_low[1] > 0,
                   "stimulus drove the weighed sums to both limits of the combined prompt");
      return;
    }
    if (mode_ == Mode::kExact) {
      bench_.check(stats.both_weighted > 1000 && stats.switches > 10 && stats.absent_symbols > 10 &&
                       stats.restarts > 5 && stats.below_minimum > 10 && stats.magnitude_steps > 100 &&
                       resets_ > 0,
                   "stimulus reached every combiner case");
      return;
    }
    const double ber = double(errors_) / std::max<long>(1, compared_);
    const double share = double(share_sum_) / std::max<long>(1, share_count_);
    bench_.progress("%d bursts scored, %d without a sync word, %ld errors in %ld symbols (BER %.2g), "
                    "%d inverted windows of %d symbols, mean B share %.1f, worst Es/N0 error "
                    "%+.2f dB, worst B share error at the end of the frame %+.1f",
                    scored_bursts_, missed_sync_, errors_, compared_, ber, inverted_windows_, kWindow,
                    share, worst_esn0_, worst_share_);
    bench_.check(scored_bursts_ >= kChannels && missed_sync_ == 0, "every burst found its sync word");
    bench_.check(inverted_windows_ == 0, "no inverted stretch after the sync word");
    bench_.check(unframed_bursts_ == 0, "every burst with its sync word entered FRAME there (%d did not)",
                 unframed_bursts_);
    switch (mode_) {
      case Mode::kSwitch:
        bench_.check(bursts_with_change_ == scored_bursts_, "%d of %d bursts changed their reference",
                     bursts_with_change_, scored_bursts_);
        bench_.check(ber <= 1e-3, "BER %.2g at most 1e-3", ber);
        break;
      case Mode::kAntiphase:
        bench_.check(ber <= 1e-3, "BER %.2g at most 1e-3", ber);
        bench_.check(std::fabs(worst_share_) <= 32.0, "B share within 32 of the true share");
        break;
      case Mode::kAbsent:
        bench_.check(share_while_absent_ == 0, "B share 0 while lane 1 is absent (%d bursts broke it)",
                     share_while_absent_);
        bench_.check(returned_ == scored_bursts_, "%d of %d bursts weighted lane 1 again after its return",
                     returned_, scored_bursts_);
        bench_.check(stats.restarts >= uint64_t(scored_bursts_), "lane 1 restarted after every absence");
        bench_.check(std::fabs(worst_share_) <= 32.0, "B share within 32 of the true share");
        bench_.check(std::fabs(worst_esn0_) <= 1.5, "Es/N0 within 1.5 dB of the true value with lane "
                     "1 absent for part of the frame");
        break;
      case Mode::kGainSymbol:
        bench_.check(ber <= 1e-3, "BER %.2g at most 1e-3 with gain steps inside symbols", ber);
        bench_.check(std::fabs(worst_esn0_) <= 1.5, "Es/N0 within 1.5 dB of the sum");
        break;
      case Mode::kDead:
        bench_.check(ber <= 1e-3, "BER %.2g at most 1e-3 with a dead lane 1", ber);
        bench_.check(share < 16.0, "mean B share %.1f below 16 with a dead lane 1", share);
        bench_.check(std::fabs(worst_esn0_) <= 1.5, "Es/N0 within 1.5 dB of lane 0's");
        break;
      default:
        break;
    }
  }

  void pick_settings(Tap& settings) {
    const bool extreme = mode_ == Mode::kExact && random_.uniform() < 0.2;
    settings.rate = mode_ == Mode::kExact ? random_.range(0, 7) : 5;
    settings.loop_kp = extreme ? random_.range(0, 15) : (mode_ == Mode::kExact ? random_.range(3, 7) : 5);
    settings.loop_ki = extreme ? random_.range(0, 15) : (mode_ == Mode::kExact ? random_.range(7, 12) : 9);
    settings.timing_gain = extreme ? random_.range(0, 15) : (mode_ == Mode::kExact ? random_.range(2, 7) : 4);
    settings.lock_windows = mode_ == Mode::kExact ? random_.range(0, 6) : 0;
    settings.nco_word = uint32_t(random_.next());
  }

  void start_burst(Channel& ch) {
    finish_burst(ch);
    ch.state = lane::kTiming;
    ch.first = true;
    ++bursts_;
    ++ch.bursts;
    if (random_.coin()) {
      ch.epoch = (ch.epoch + 1) & 0xffff;
    }
    pick_settings(ch.settings);
    ch.timing_samples = 0;
    ch.restart_at = -1;
    ch.abort_at = -1;
    ch.absent_from = -1;
    ch.absent_to = -1;
    ch.lane1_zero = false;
    ch.lane1_scale = 1.0;
    ch.span = mode_ == Mode::kExact ? random_.range(0, 7) : 1;
    ch.decimation = 1;
    ch.jump_symbol = -1.0;

    Link link0;
    Link link1;
    link0.freq_cycles = random_.uniform(-1.0, 1.0) * lane::bin_cycles(5);
    link0.phase = random_.uniform();
    link0.clock_ppm = random_.uniform(-20.0, 20.0);
    link0.noise_rms = 600.0;
    link1 = link0;
    link1.phase = random_.uniform();
    int payload = 30;
    double start_symbol = random_.uniform(16.0, 24.0);
    ch.antenna = trk::kAntennaCombined;
    ch.gain0 = 48;
    ch.gain1 = 48;

    switch (mode_) {
      case Mode::kExact: {
        const double pick = random_.uniform();
        ch.antenna = pick < 0.2 ? trk::kAntennaA : (pick < 0.35 ? trk::kAntennaB : trk::kAntennaCombined);
        const double spread = random_.uniform();
        ch.decimation = spread < 0.7 ? 1 : (spread < 0.9 ? 2 : 4);
        const double end = random_.uniform();
        ch.restart_at = end < 0.15 ? random_.range(0, 1500) : -1;
        ch.abort_at = (end >= 0.15 && end < 0.3) ? random_.range(0, 1500) : -1;
        // Both lanes up to full scale, with independent levels, phases and offsets
        link0.esn0_db = random_.uniform(-3.0, 30.0);
        link0.noise_rms = std::exp(random_.uniform(std::log(1.0), std::log(9000.0)));
        link0.freq_cycles = random_.uniform(-4.0, 4.0) * lane::bin_cycles(5);
        link0.clock_ppm = random_.uniform(-200.0, 200.0);
        link0.fade_enable = random_.uniform() < 0.2;
        link0.fade_symbol = random_.uniform(60.0, 400.0);
        link1 = link0;
        link1.esn0_db = random_.uniform(-3.0, 30.0);
        link1.noise_rms = std::exp(random_.uniform(std::log(1.0), std::log(9000.0)));
        link1.phase = random_.uniform();
        link1.freq_cycles = link0.freq_cycles + random_.uniform(-0.02, 0.02) * lane::bin_cycles(5);
        link1.fade_enable = random_.uniform() < 0.2;
        ch.lane1_zero = random_.uniform() < 0.1;
        if (random_.uniform() < 0.4) {
          ch.absent_from = random_.range(0, 2000);
          ch.absent_to = ch.absent_from + random_.range(1, 600);
        }
        payload = random_.range(8, 40);
        start_symbol = random_.uniform(0.0, 80.0);
        break;
      }
      case Mode::kSwitch:
        // Lane 0 leads, then fades out and leaves lane 1 alone
        link0.esn0_db = 12.0;
        link1.esn0_db = 8.0;
        link0.fade_enable = true;
        link0.fade_symbol = random_.uniform(250.0, 350.0);
        break;
      case Mode::kAntiphase:
        // Equal lanes whose relative phase turns through a full cycle during the burst
        link0.esn0_db = 5.0;
        link1.esn0_db = 5.0;
        link1.freq_cycles = link0.freq_cycles + (random_.coin() ? 1.0 : -1.0) / (700.0 * kSamplesPerSymbol);
        break;
      case Mode::kAbsent:
        link0.esn0_db = 6.0;
        link1.esn0_db = 9.0;
        ch.absent_from = random_.range(150, 250) * kSamplesPerSymbol;
        ch.absent_to = ch.absent_from + random_.range(20, 80) * kSamplesPerSymbol;
        break;
      case Mode::kDead:
        // Lane 1 carries noise only, 13 dB above lane 0's at 26 more gain steps
        link0.esn0_db = 8.3;
        link1.esn0_db = -200.0;
        ch.lane1_scale = std::pow(10.0, 13.0 / 20.0);
        ch.gain1 = ch.gain0 + 26;
        break;
      case Mode::kGainSymbol: {
        // Steps of one antenna's gain at a time, inside a symbol, 1 to 16 steps and now and then
        // more, each antenna kept within 12 dB of its start
        link0.esn0_db = 6.0;
        link1.esn0_db = 6.0;
        link0.gain_code = 48;
        link1.gain_code = 60;
        int level[2] = {0, 0};
        for (double symbol = random_.uniform(60.0, 90.0); symbol < 700.0;
             symbol += random_.uniform(20.0, 50.0)) {
          const int lane = random_.range(0, 1);
          int delta = random_.uniform() < 0.8 ? random_.range(1, 16) : random_.range(17, 28);
          delta = random_.coin() ? delta : -delta;
          if (std::abs(level[lane] + delta) > 24) {
            delta = -delta;
          }
          level[lane] += delta;
          Link& link = lane == 0 ? link0 : link1;
          link.gain_steps.push_back({std::floor(symbol) + random_.uniform(0.1, 0.9), level[lane]});
        }
        break;
      }
      case Mode::kSaturation: {
        // Quiet lanes at 20 dB that jump by 2^7 to 2^11 in level, one or both, at a random phase,
        // so that the weighed sums overshoot the combined prompt until the estimates follow. The
        // spans are short so that the estimates are back at the quiet level before the next jump.
        link0.esn0_db = 20.0;
        link1.esn0_db = random_.uniform(14.0, 20.0);
        link0.noise_rms = 2.0;
        link1.noise_rms = random_.uniform(1.5, 3.0);
        ch.span = random_.range(0, 2);
        ch.jump_symbol = random_.uniform(160.0, 200.0);
        const double pick = random_.uniform();
        for (int lane = 0; lane < 2; ++lane) {
          const bool jumps = pick < 0.5 || (lane == 0) == (pick < 0.75);
          ch.jump_scale[lane] = jumps ? std::pow(2.0, random_.uniform(7.0, 11.0)) : 1.0;
          ch.jump_phase[lane] = jumps ? random_.uniform() : 0.0;
        }
        break;
      }
    }
    link0.timing_phase = start_symbol * kSamplesPerSymbol + random_.uniform();
    link1.timing_phase = link0.timing_phase;
    ch.remaining = mode_ == Mode::kExact ? random_.range(1, 700) : 40 * kSamplesPerSymbol;
    ch.coded.assign(lane::coded_symbols(payload), 0);
    for (auto& bit : ch.coded) {
      bit = random_.coin();
    }
    const auto bits = lane::burst_bits(kSyncWord, ch.coded);
    const uint64_t seed = random_.next();
    ch.lane0.start(link0, bits, ch.stream, seed);
    ch.lane1.start(link1, bits, ch.stream, seed ^ 0x5bd1e995u);

    ch.scored = mode_ != Mode::kExact && mode_ != Mode::kSaturation;
    ch.absent_marks.assign(bits.size(), 0);
    ch.esn0_lane[0] = std::pow(10.0, link0.esn0_db / 10.0);
    ch.esn0_lane[1] = std::pow(10.0, link1.esn0_db / 10.0);
    ch.correlator.reset();
    ch.polarity = 0;
    ch.framed_at_sync = false;
    ch.coded_index = 0;
    ch.window_errors = 0;
    ch.window_count = 0;
    ch.inverted_windows = 0;
    ch.errors = 0;
    ch.compared = 0;
    ch.last_reference = 0;
    ch.reference_changes = 0;
    ch.share_sum = 0;
    ch.share_count = 0;
    ch.share_while_absent = false;
    ch.share_after_return = 0;
    const double e0 = std::pow(10.0, link0.esn0_db / 10.0);
    const double e1 = mode_ == Mode::kDead ? 0.0 : std::pow(10.0, link1.esn0_db / 10.0);
    ch.true_esn0 = 10.0 * std::log10(e0 + (mode_ == Mode::kSwitch ? 0.0 : e1));
    ch.true_share = mode_ == Mode::kSwitch ? 1.0 : e1 / (e0 + e1);
    if (mode_ == Mode::kSwitch) {
      ch.true_esn0 = link1.esn0_db;
    }
  }

  int true_boundary(const Channel& ch) const {
    for (uint64_t k = ch.timing_start; k < ch.timing_start + 64; ++k) {
      if (ch.lane0.symbol_at(k) != ch.lane0.symbol_at(k + 1)) {
        return int((k - ch.timing_start) & 15);
      }
    }
    return 0;
  }

  void advance(Channel& ch) {
    if (ch.first || --ch.remaining > 0) {
      return;
    }
    switch (ch.state) {
      case lane::kSearch:
        if (mode_ == Mode::kExact || ch.bursts == 0) {
          start_burst(ch);
        } else {
          ch.remaining = 1 << 30;
        }
        break;
      case lane::kTiming:
        ch.state = lane::kTrack;
        ch.offset = true_boundary(ch);
        if (mode_ == Mode::kExact && random_.uniform() < 0.3) {
          ch.offset = random_.range(0, 15);
        }
        ch.remaining = mode_ == Mode::kExact ? random_.range(1, 3000)
                                             : (ch.lane0.length() - 40) * kSamplesPerSymbol;
        ch.first = true;
        break;
      case lane::kTrack:
        ch.state = lane::kFrame;
        ch.remaining = mode_ == Mode::kExact ? random_.range(1, 8000) : 8 * kSamplesPerSymbol;
        ch.first = true;
        break;
      case lane::kFrame:
        ch.state = lane::kDrain;
        ch.remaining = random_.range(1, 20);
        ch.first = true;
        break;
      default:
        finish_burst(ch);
        ch.state = lane::kSearch;
        ch.remaining = random_.range(1, 20);
        ch.first = true;
        break;
    }
  }

  // Scale and turn one lane's sample by its jump, clamped to the tap's 16 bits
  static void jump(const Channel& ch, int lane, int& xi, int& xq) {
    const double angle = 2.0 * M_PI * ch.jump_phase[lane];
    const double scale = ch.jump_scale[lane];
    const double i = scale * (xi * std::cos(angle) - xq * std::sin(angle));
    const double q = scale * (xi * std::sin(angle) + xq * std::cos(angle));
    xi = int(std::lround(std::max(-32768.0, std::min(32767.0, i))));
    xq = int(std::lround(std::max(-32768.0, std::min(32767.0, q))));
  }

  // A step now and then on each antenna, and rare jumps, in the exact mode only
  void step_gains() {
    if (mode_ != Mode::kExact) {
      return;
    }
    for (int lane = 0; lane < 2; ++lane) {
      int& gain = gain_[lane];
      if (gain_random_.range(0, 511) == 0) {
        gain += gain_random_.range(-40, 40);
      } else if (gain_random_.range(0, 7) == 0) {
        gain += gain_random_.coin() ? 1 : -1;
      }
      gain = std::max(0, std::min(127, gain));
    }
  }

  void issue_slot(int c, int round) {
    Channel& ch = channels_[c];
    advance(ch);

    trk::Tap2 in;
    Tap& tap = in.tap;
    tap = ch.settings;
    tap.channel = c;
    tap.epoch = ch.epoch;
    tap.state = ch.state;
    tap.first = ch.first;
    tap.frame = uint32_t(round) & 0xffff;
    tap.timing_block = random_.range(0, 3);
    tap.timing_offset =
        ch.state == lane::kTrack || ch.state == lane::kFrame ? ch.offset : random_.range(0, 15);
    tap.stamp = uint64_t(round) * 15625ull + uint64_t(c) * 340ull;
    tap.track_valid = (ch.slot_count % ch.decimation) == 0;
    in.antenna = ch.antenna;
    in.span = ch.span;
    tap.gain = mode_ == Mode::kExact ? gain_[0] : ch.gain0;
    in.gain1 = mode_ == Mode::kExact ? gain_[1] : ch.gain1;
    if (mode_ == Mode::kGainSymbol) {
      tap.gain = ch.lane0.gain_code(ch.stream);
      in.gain1 = ch.lane1.gain_code(ch.stream);
    }
    const int position = ch.timing_samples;
    const bool lane_state =
        ch.state == lane::kTiming || ch.state == lane::kTrack || ch.state == lane::kFrame;
    const bool absent = lane_state && position >= ch.absent_from && position < ch.absent_to;
    in.lane1_valid = !absent;
    if (tap.track_valid) {
      ch.lane0.sample(ch.stream, tap.xi, tap.xq);
      int x1i = 0;
      int x1q = 0;
      ch.lane1.sample(ch.stream, x1i, x1q);
      if (ch.lane1_zero) {
        x1i = 0;
        x1q = 0;
      }
      in.x1i = int(std::lround(std::max(-32768.0, std::min(32767.0, x1i * ch.lane1_scale))));
      in.x1q = int(std::lround(std::max(-32768.0, std::min(32767.0, x1q * ch.lane1_scale))));
      const double since_jump = ch.lane0.burst_time(ch.stream) - ch.jump_symbol;
      if (ch.jump_symbol >= 0.0 && since_jump >= 0.0 && std::fmod(since_jump, 176.0) < 16.0) {
        jump(ch, 0, tap.xi, tap.xq);
        jump(ch, 1, in.x1i, in.x1q);
      }
      const int symbol = ch.lane0.symbol_at(ch.stream);
      if (absent && symbol >= 0 && symbol < int(ch.absent_marks.size())) {
        ch.absent_marks[size_t(symbol)] = 1;
      }
      if (absent) {
        in.x1i = int(random_.next() & 0xffff) - 32768;
        in.x1q = int(random_.next() & 0xffff) - 32768;
      }
      ++ch.stream;
    } else {
      tap.xi = int(random_.next() & 0xffff) - 32768;
      tap.xq = int(random_.next() & 0xffff) - 32768;
      in.x1i = int(random_.next() & 0xffff) - 32768;
      in.x1q = int(random_.next() & 0xffff) - 32768;
    }
    ++ch.slot_count;
    ch.first = false;

    std::vector<trk::Symbol2> symbols;
    std::vector<Event> events;
    model_.slot(in, symbols, events);
    for (const auto& symbol : symbols) {
      expected_symbols_.push_back(symbol);
      if (ch.scored) {
        score(ch, symbol, absent);
      }
    }
    for (const auto& event : events) {
      expected_events_.push_back(event);
    }
    drive(in, true);

    if (tap.track_valid && lane_state) {
      if (tap.state == lane::kTiming && ch.timing_samples == 0) {
        ch.timing_start = ch.stream - 1;
      }
      ++ch.timing_samples;
      if (ch.timing_samples == ch.restart_at) {
        ch.state = lane::kTiming;
        ch.first = true;
        ch.timing_samples = 0;
        ch.remaining = random_.range(1, 700);
        ch.restart_at = -1;
      } else if (ch.timing_samples == ch.abort_at) {
        ch.state = lane::kSearch;
        ch.first = true;
        ch.remaining = random_.range(1, 20);
        ch.abort_at = -1;
      }
    }
  }

  VerilatedContext* context_;
  Vtb_trk_comb* top_;
  Bench& bench_;
  Mode mode_;
  Random random_;
  Random gain_random_;
  int gain_[2] = {48, 60};
  trk::CombModel model_;
  Channel channels_[kChannels];
  std::deque<trk::Symbol2> expected_symbols_;
  std::deque<Event> expected_events_;
  int rounds_ = 0;
  uint64_t symbols_checked_ = 0;
  uint64_t events_checked_ = 0;
  uint64_t bursts_ = 0;
  uint64_t resets_ = 0;
  int scored_bursts_ = 0;
  int missed_sync_ = 0;
  int unframed_bursts_ = 0;
  long errors_ = 0;
  long compared_ = 0;
  int inverted_windows_ = 0;
  int bursts_with_change_ = 0;
  int share_while_absent_ = 0;
  int returned_ = 0;
  long share_sum_ = 0;
  long share_count_ = 0;
  double worst_esn0_ = 0.0;
  double worst_share_ = 0.0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_trk_comb>(context.get());
  const char* match = context->commandArgsPlusMatch("mode=");
  const std::string name = (match != nullptr && std::strncmp(match, "+mode=", 6) == 0) ? match + 6 : "exact";
  Mode mode = Mode::kExact;
  if (name == "switch") {
    mode = Mode::kSwitch;
  } else if (name == "antiphase") {
    mode = Mode::kAntiphase;
  } else if (name == "absent") {
    mode = Mode::kAbsent;
  } else if (name == "dead") {
    mode = Mode::kDead;
  } else if (name == "saturation") {
    mode = Mode::kSaturation;
  } else if (name == "gain_symbol") {
    mode = Mode::kGainSymbol;
  }
  const std::string test = "trk_combine_" + name;
  Bench bench(context.get(), test.c_str(), 200000000ull);
  CombineTest run(context.get(), top.get(), bench, mode);
  const int status = run.run();
  top->final();
  return status;
}
