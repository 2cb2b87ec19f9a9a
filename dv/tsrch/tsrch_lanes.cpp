// Two-lane timing search tests

#include <array>
#include <cmath>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "../lane/lane_bench.h"
#include "../lane/lane_env.h"
#include "Vtb_tsrch_lanes.h"
#include "fft_shift_model.h"
#include "tsrch_model.h"

using lane::Bench;
using lane::Generator;
using lane::Link;
using lane::Random;

namespace {

constexpr int kSlotCycles = 34;
constexpr int kChannels = tsrchref::kChannels;
constexpr int kRoundCycles = kSlotCycles * kChannels;
constexpr int kResetCycles = 20;
constexpr int kAntennaA = 0;
constexpr int kAntennaB = 1;
constexpr int kAntennaCombined = 2;
constexpr int kTrios = kChannels / 3;
constexpr double kDeadGainDb = 13.0;

// Search hits of the dead-lane trios at 1,000 symbols/s: 128-point windows of 4 search samples a
// symbol, the reset search range, and TIMING 8 symbols (512 frames) after the window's end
constexpr int kSearchPoints = 128;
constexpr int kSearchPerSymbol = 4;
constexpr int kSearchRange = 0x300;
constexpr double kApplySymbols = 8.0;
constexpr int kWindowIndex = 6;

enum class Mode { kFull, kShift, kDrop, kDead };

// Full-scale sources, beside the burst generator. A late pattern holds the constant until
// every total is at full scale, then alternates, so only exact totals pick the right offset.
enum class Pattern { kBurst, kConstant, kAlternating, kLate };

// One lane's sample stream
struct LaneSource {
  Pattern pattern = Pattern::kBurst;
  Generator generator;
  int phase = 0;
  uint64_t start = 0;
  uint64_t switch_at = 0;
  bool invert_i = false;
  bool invert_q = false;

  void sample(uint64_t n, int& xi, int& xq) {
    if (pattern == Pattern::kBurst) {
      generator.sample(n, xi, xq);
      return;
    }
    bool bit = true;
    if (pattern == Pattern::kAlternating || (pattern == Pattern::kLate && n - start >= switch_at)) {
      bit = ((n + uint64_t(phase)) / tsrchref::kOffsets) & 1;
    }
    xi = (bit != invert_i) ? -32768 : 32767;
    xq = (bit != invert_q) ? -32768 : 32767;
  }
};

// One channel's settings and stimulus
struct Channel {
  int state = tsrchref::kSearch;
  bool first = true;
  uint32_t epoch = 0;
  int wait_slots = 0;
  int track_slots = 0;
  int decimation = 1;
  int slot_count = 0;
  int timing_samples = 0;
  int restart_at = -1;
  int timing_block = 0;
  int antenna = kAntennaA;
  int lane_weighted = 1;
  std::array<int, 2> lane_shift{};
  bool junk_token = false;
  int junk_weighted = 0;
  std::array<int, 2> junk_shift{};
  std::array<LaneSource, 2> lanes;
  uint64_t stream = 0;
  uint64_t timing_start = 0;
  int outage = 0;
  bool done = true;
  int code = 0;
  int offset = 0;
};

// Leading-one position, the floor's power of two
int leading_one(double value) {
  int position = 0;
  while (std::ldexp(1.0, position + 1) <= value) {
    ++position;
  }
  return position;
}

class LanesTest {
 public:
  LanesTest(VerilatedContext* context, Vtb_tsrch_lanes* top, Bench& bench, Mode mode)
      : context_(context), top_(top), bench_(bench), random_(bench.seed()), mode_(mode) {}

  int run() {
    const int rounds = int(lane::plusarg(context_, "rounds", 6000));
    live_low_db_ = double(lane::plusarg(context_, "live_low_db", 12));
    live_high_db_ = double(lane::plusarg(context_, "live_high_db", 16));
    judge_truth_ = lane::plusarg(context_, "judge_truth", 0) != 0;
    fft_shifts_ = lane::plusarg(context_, "fft_shifts", 0) != 0;
    if (fft_shifts_) {
      bench_.progress("lane shifts from the rule of wr_fft on each trio's detecting window");
    }
    for (int c = 0; c < kChannels; ++c) {
      channels_[size_t(c)].wait_slots = random_.range(1, 40);
    }
    top_->rst_n = 0;
    top_->tsrch_ready = 0;
    idle_bus();
    idle(kResetCycles);
    top_->rst_n = 1;

    int gap = kSlotCycles;
    for (int round = 0; round < rounds && bench_.running(); ++round) {
      // Run every third stretch of 300 rounds with back-to-back slots
      const int next_gap = (round / 300) % 3 == 2 ? 1 : kSlotCycles;
      if (next_gap != gap) {
        idle(kRoundCycles);
        gap = next_gap;
      }
      if (round % 1000 == 500) {
        stall_until_ = bench_.cycles() + 6 * kRoundCycles;
      }
      if (mode_ == Mode::kShift && round == rounds / 2) {
        apply_reset();
      }
      for (int c = 0; c < kChannels && bench_.running(); ++c) {
        issue_slot(c, round);
        idle(gap);
      }
      if (gap < kSlotCycles) {
        idle(kRoundCycles - kChannels * gap);
      }
      if (round % 1500 == 0) {
        bench_.progress("round %d: %llu events checked, %llu timing done, %llu no timing", round,
                        ull(checked_), ull(done_), ull(no_timing_));
      }
    }

    // Let the last events out
    for (int i = 0; i < 2 * kRoundCycles && !expected_.empty() && bench_.running(); ++i) {
      clock();
    }
    if (!expected_.empty()) {
      bench_.error("%zu expected events never came", expected_.size());
    }
    report();
    return bench_.finish();
  }

 private:
  static unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

  void report() {
    const tsrchref::Peaks& peaks = model_.peaks();
    bench_.progress("%llu events checked: %llu timing done, %llu no timing", ull(checked_),
                    ull(done_), ull(no_timing_));
    bench_.progress("lanes weighted 01, 10, 11: %llu, %llu, %llu searches; %llu back-to-back slots",
                    ull(weighted_[1]), ull(weighted_[2]), ull(weighted_[3]), ull(back_to_back_));
    if (mode_ == Mode::kFull) {
      bench_.progress("%llu bursts alternate only after 8 full-scale blocks", ull(late_));
    }
    bench_.progress("largest energy %lld, block sum %lld, total %lld, sum of totals %lld",
                    (long long)peaks.energy, (long long)peaks.partial, (long long)peaks.total,
                    (long long)peaks.sum);
    bool covered = checked_ > 50;
    switch (mode_) {
      case Mode::kFull:
        // Two full-scale lanes with 8-block totals reach 2^26, 2^28, 2^31 and 2^35 exactly
        covered = covered && peaks.energy == (int64_t(1) << 26) &&
                  peaks.partial == (int64_t(1) << 28) && peaks.total == (int64_t(1) << 31) &&
                  peaks.sum == (int64_t(1) << 35) && done_ > 20 && no_timing_ > 20 && late_ > 20;
        break;
      case Mode::kShift:
        bench_.progress("shifts seen: %llu of 32 values", ull(count_bits(shifts_seen_)));
        bench_.progress("single-antenna bursts with other lane fields in the token: A %llu and B "
                        "%llu with lane_weighted 00, %llu with 10 or 11",
                        ull(junk_none_[kAntennaA]), ull(junk_none_[kAntennaB]), ull(junk_lane1_));
        covered = covered && weighted_[1] > 0 && weighted_[2] > 0 && weighted_[3] > 0 &&
                  count_bits(shifts_seen_) == 32 && resets_ == 1 && junk_none_[kAntennaA] > 0 &&
                  junk_none_[kAntennaB] > 0 && junk_lane1_ > 0;
        break;
      case Mode::kDrop:
        bench_.progress("lane 1 dropped in %llu of %llu combined TIMING samples, %llu outages",
                        ull(dropped_), ull(combined_samples_), ull(outages_));
        covered = covered && dropped_ > 1000 && outages_ > 100 && weighted_[3] > 0;
        break;
      case Mode::kDead:
        bench_.progress("dead lane %.0f dB above the live one at %.0f to %.0f dB: %llu bursts, %llu "
                        "boundaries equal to the live lane's alone, %llu with both lanes unweighted",
                        kDeadGainDb, live_low_db_, live_high_db_, ull(trios_), ull(trios_equal_),
                        ull(trios_unweighted_equal_));
        if (fft_shifts_) {
          bench_.progress("dead lane's floor after its shift: %.2f to %.2f times the live lane's "
                          "(limits 0.5 and 2); its noise %.2f to %.2f times, above 2 in %llu "
                          "bursts; live lane shifted in %llu bursts; quantizer scales seen 0x%02x",
                          worst_after_[0], worst_after_[1], worst_noise_[0], worst_noise_[1],
                          ull(noise_over_two_), ull(live_shifted_), scales_seen_);
        } else {
          bench_.progress("dead lane's noise after its shift: %.2f to %.2f times the live lane's "
                          "(limits 0.5 and 2)", worst_after_[0], worst_after_[1]);
        }
        if (judge_truth_) {
          bench_.progress("live lane alone more than a sample from the generator's boundary in "
                          "%llu bursts", ull(alone_missed_));
        }
        for (size_t shift = 0; shift < dead_shift_.size(); ++shift) {
          if (dead_shift_[shift] > 0) {
            bench_.progress("dead lane shifted by %zu in %llu bursts", shift, ull(dead_shift_[shift]));
          }
        }
        covered = covered && trios_ >= 40;
        break;
    }
    if (!covered) {
      bench_.error("stimulus did not reach every case");
    }
  }

  static uint64_t count_bits(uint64_t value) { return uint64_t(__builtin_popcountll(value)); }

  void clock() {
    const bool valid = top_->tsrch_valid;
    tsrchref::Event seen;
    seen.code = top_->tsrch_code;
    seen.channel = top_->tsrch_channel;
    seen.epoch = top_->tsrch_epoch;
    seen.frame = top_->tsrch_frame;
    const uint64_t data = top_->tsrch_data;
    seen.aux = top_->tsrch_aux;

    // Hold the events back now and then, so the queue fills
    const bool ready = bench_.cycles() >= stall_until_ && random_.uniform() < 0.7;
    top_->tsrch_ready = ready;
    lane::tick(context_, top_);
    bench_.count_cycle();
    top_->tap_valid = 0;
    if (valid && ready && top_->rst_n) {
      if (data != 0) {
        bench_.error("event data %llu, expected 0", ull(data));
      }
      consume(seen);
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles && bench_.running(); ++i) {
      clock();
    }
  }

  void idle_bus() {
    top_->tap_valid = 0;
    top_->tap_channel = 0;
    top_->tap_state = 0;
    top_->tap_first = 0;
    top_->tap_epoch = 0;
    top_->tap_frame = 0;
    top_->tap_timing_block = 0;
    top_->tap_antenna = 0;
    top_->tap_lane_weighted = 0;
    top_->tap_lane_shift0 = 0;
    top_->tap_lane_shift1 = 0;
    top_->tap_track_valid = 0;
    top_->tap_track_i = 0;
    top_->tap_track_q = 0;
    top_->tap_lane1_valid = 0;
    top_->tap_lane1_track_i = 0;
    top_->tap_lane1_track_q = 0;
  }

  void apply_reset() {
    top_->rst_n = 0;
    idle(kResetCycles);
    top_->rst_n = 1;
    model_.reset();
    expected_.clear();
    ++resets_;
    for (auto& ch : channels_) {
      ch.state = tsrchref::kSearch;
      ch.first = true;
      ch.done = true;
      ch.wait_slots = random_.range(1, 10);
    }
  }

  void consume(const tsrchref::Event& seen) {
    if (expected_.empty()) {
      bench_.error("unexpected event code %d channel %d", seen.code, seen.channel);
      return;
    }
    const tsrchref::Event want = expected_.front();
    expected_.pop_front();
    if (seen.code != want.code || seen.channel != want.channel || seen.epoch != want.epoch ||
        seen.frame != want.frame || seen.aux != want.aux) {
      bench_.error("event mismatch: got code %d ch %d epoch %u frame %u aux %u, "
                   "expected code %d ch %d epoch %u frame %u aux %u",
                   seen.code, seen.channel, seen.epoch, seen.frame, seen.aux, want.code,
                   want.channel, want.epoch, want.frame, want.aux);
      return;
    }
    ++checked_;
    Channel& ch = channels_[size_t(seen.channel)];
    if (seen.epoch != ch.epoch || ch.state != tsrchref::kTiming) {
      return;
    }
    if (seen.code == tsrchref::kTimingDone) {
      ++done_;
    } else {
      ++no_timing_;
    }
    ch.code = seen.code;
    ch.offset = int(seen.aux);
    ch.done = true;
    ch.state = mode_ == Mode::kDead ? tsrchref::kSearch : tsrchref::kTrack;
    ch.track_slots = random_.range(1, 30);
    ch.wait_slots = random_.range(1, 30);
    ch.first = true;
    if (mode_ == Mode::kDead) {
      judge_trio(seen.channel / 3);
    }
  }

  // Settings and sources of a new burst
  void start_burst(Channel& ch) {
    ch.state = tsrchref::kTiming;
    ch.first = true;
    ch.done = false;
    ch.epoch = (ch.epoch + 1) & 0xffff;
    ch.timing_samples = 0;
    ch.restart_at = random_.uniform() < 0.1 ? random_.range(0, 600) : -1;
    ch.decimation = random_.uniform() < 0.8 ? 1 : 2;
    ch.timing_block = random_.range(0, 3);
    ch.junk_token = false;
    if (mode_ == Mode::kFull) {
      start_full_scale(ch);
    } else {
      start_lanes(ch);
    }
    ++weighted_[ch.lane_weighted & 3];
  }

  void start_full_scale(Channel& ch) {
    // Half the bursts use the longest block, whose totals hold 8 block sums
    if (random_.coin()) {
      ch.timing_block = 3;
    }
    ch.restart_at = -1;
    ch.antenna = kAntennaCombined;
    ch.lane_weighted = 3;
    ch.lane_shift = {0, 0};
    const int kind = random_.range(0, 3);
    const int phase = random_.range(0, 15);
    const uint64_t switch_at = uint64_t(random_.range(560, 900));
    for (int l = 0; l < 2; ++l) {
      LaneSource& source = ch.lanes[size_t(l)];
      const Pattern patterns[4] = {Pattern::kConstant, Pattern::kAlternating,
                                   Pattern::kAlternating, Pattern::kLate};
      source.pattern = patterns[kind];
      source.phase = phase;
      source.start = ch.stream;
      source.switch_at = switch_at;
      source.invert_i = random_.coin();
      source.invert_q = random_.coin();
    }
    if (kind == 3) {
      ch.timing_block = 3;
      ++late_;
    }

    // A mixed burst: lane 0 constant and shifted, lane 1 alternating
    if (kind == 2) {
      ch.lanes[0].pattern = Pattern::kConstant;
      ch.lane_shift[0] = random_.range(1, 3);
    }
  }

  void start_lanes(Channel& ch) {
    const double pick = random_.uniform();
    ch.antenna = pick < 0.15 ? kAntennaA : (pick < 0.25 ? kAntennaB : kAntennaCombined);
    ch.lane_weighted = 1;
    if (ch.antenna == kAntennaCombined) {
      const double weights = random_.uniform();
      ch.lane_weighted = weights < 0.7 ? 3 : (weights < 0.85 ? 1 : 2);
    }
    if (mode_ == Mode::kDrop) {
      ch.antenna = kAntennaCombined;
      ch.lane_weighted = random_.uniform() < 0.85 ? 3 : 2;
    }

    // Shared burst, own noise, phase and gain per lane
    std::vector<uint8_t> coded(64);
    for (auto& bit : coded) {
      bit = random_.coin();
    }
    std::vector<uint8_t> bits = lane::burst_bits(0x1ACFFC1Du, coded);
    const double kind = random_.uniform();
    const bool carrier_only = kind < 0.1;
    if (carrier_only) {
      bits.assign(400, 0);
    }
    const double timing_phase = carrier_only ? random_.uniform(0.0, 16.0)
                                             : random_.uniform(-10.0, 90.0) * 16.0;
    const double clock_ppm = random_.uniform(-20.0, 20.0);
    std::array<double, 2> floor{};
    for (int l = 0; l < 2; ++l) {
      Link link;
      link.esn0_db = kind < 0.15 && l == 1 ? -100.0 : random_.uniform(-3.0, 20.0);
      link.noise_rms = std::exp(random_.uniform(std::log(8.0), std::log(4000.0)));
      link.freq_cycles = random_.uniform(-1.0, 1.0) * lane::bin_cycles(5);
      link.phase = random_.uniform();
      link.clock_ppm = clock_ppm;
      link.timing_phase = timing_phase;
      LaneSource& source = ch.lanes[size_t(l)];
      source.pattern = Pattern::kBurst;
      source.generator.start(link, bits, ch.stream, random_.next());
      floor[size_t(l)] = noise_floor(link);
    }

    // Shifts from the floors, or any value up to 31
    ch.lane_shift = {0, 0};
    if (ch.lane_weighted == 3) {
      if (random_.coin()) {
        const int low = std::min(leading_one(floor[0]), leading_one(floor[1]));
        ch.lane_shift = {leading_one(floor[0]) - low, leading_one(floor[1]) - low};
      } else {
        ch.lane_shift = {random_.range(0, 31), random_.range(0, 31)};
        ch.lane_shift[size_t(random_.range(0, 1))] = 0;
      }
    } else if (ch.antenna == kAntennaCombined && random_.uniform() < 0.3) {
      // A lane without weight may still carry a stale shift
      ch.lane_shift = {random_.range(0, 31), random_.range(0, 31)};
    }
    shifts_seen_ |= (1ull << ch.lane_shift[0]) | (1ull << ch.lane_shift[1]);

    // Send other lane fields in a single-antenna channel's token. The model keeps 01 and shifts
    // of 0, so the events must equal the single-lane result.
    if (mode_ == Mode::kShift && ch.antenna != kAntennaCombined && random_.uniform() < 0.4) {
      const double weights = random_.uniform();
      ch.junk_token = true;
      ch.junk_weighted = weights < 0.6 ? 0 : (weights < 0.8 ? 2 : 3);
      ch.junk_shift = {random_.range(1, 31), random_.range(1, 31)};
      if (ch.junk_weighted == 0) {
        ++junk_none_[size_t(ch.antenna)];
      } else {
        ++junk_lane1_;
      }
    }
  }

  // Noise power of a lane's samples, without its burst, as wr_fft's floors for the shifts leave
  // the hit's peak bins out
  static double noise_floor(const Link& link) { return 2.0 * link.noise_rms * link.noise_rms; }

  // Search samples of one lane from a restart through its detecting window, through the search
  // buffer's quantizer. The search tap carries the tracking tap's white noise at a quarter of
  // its power, and the carrier at the same amplitude.
  fftshift::LaneWindow search_window(const Link& link, const std::vector<uint8_t>& bits,
                                     double window_end, Random& noise) {
    const double rms = link.noise_rms / 2.0;
    const double amplitude = std::sqrt(std::pow(10.0, link.esn0_db / 10.0) * 2.0 *
                                       link.noise_rms * link.noise_rms / lane::kSamplesPerSymbol);
    return fftshift::search_window(kSearchPoints, kWindowIndex, [&](int sample, int last) {
      const double t = window_end - double(last - sample) / kSearchPerSymbol;
      double xi = rms * noise.gauss();
      double xq = rms * noise.gauss();
      const int symbol = int(std::floor(t));
      if (symbol >= 0 && symbol < int(bits.size())) {
        const double value = bits[size_t(symbol)] ? -amplitude : amplitude;
        const double theta = 2.0 * M_PI *
            (link.phase + link.freq_cycles * (t * lane::kSamplesPerSymbol - link.timing_phase));
        xi += value * std::cos(theta);
        xq += value * std::sin(theta);
      }
      return std::complex<int>(fftshift::clamp16(xi), fftshift::clamp16(xq));
    });
  }

  // Lane shifts of the trio's detecting window by the rule of wr_fft, checked against the
  // interface's bound on the dead lane's noise after its shift, measured by the hit's floors
  std::array<int, 2> hit_shifts(int trio, const Link& live, const Link& silent, int dead,
                                const std::vector<uint8_t>& bits, double window_end) {
    Random noise(random_.next());
    std::array<fftshift::LaneWindow, 2> windows;
    windows[size_t(dead)] = search_window(silent, bits, window_end, noise);
    windows[size_t(1 - dead)] = search_window(live, bits, window_end, noise);
    const fftshift::Result hit = fftshift::window_shifts(windows, kSearchRange);
    if (hit.weighted != 3) {
      bench_.error("trio %d: the hit weights lanes %d, not both", trio, hit.weighted);
      return {0, 0};
    }
    const auto& dead_lane = hit.lanes[size_t(dead)];
    const auto& live_lane = hit.lanes[size_t(1 - dead)];
    const int dead_shift = hit.shift[size_t(dead)];
    const int live_shift = hit.shift[size_t(1 - dead)];
    const double by_floor = std::ldexp(dead_lane.floor_tap / live_lane.floor_tap, live_shift - dead_shift);
    const double by_noise = std::ldexp(noise_floor(silent) / noise_floor(live), live_shift - dead_shift);
    worst_after_[0] = std::min(worst_after_[0], by_floor);
    worst_after_[1] = std::max(worst_after_[1], by_floor);
    worst_noise_[0] = std::min(worst_noise_[0], by_noise);
    worst_noise_[1] = std::max(worst_noise_[1], by_noise);
    scales_seen_ |= 1u << windows[size_t(dead)].scale_second;
    scales_seen_ |= 1u << windows[size_t(1 - dead)].scale_second;
    if (dead_shift < fftshift::kShiftLimit && (by_floor < 0.5 || by_floor > 2.0)) {
      bench_.error("trio %d: dead lane's floor %.2f times the live lane's after shifts of %d and %d",
                   trio, by_floor, dead_shift, live_shift);
    }
    if (by_noise > 2.0) {
      ++noise_over_two_;
      bench_.progress("trio %d: window ending at burst symbol %.1f, live lane at %.1f dB: dead lane's "
                      "noise %.2f times the live lane's after shifts of %d and %d (floors %.3g and "
                      "%.3g against noise %.3g and %.3g)", trio, window_end, live.esn0_db, by_noise,
                      dead_shift, live_shift, dead_lane.floor_tap, live_lane.floor_tap,
                      noise_floor(silent) / 4.0 * kSearchPoints, noise_floor(live) / 4.0 * kSearchPoints);
    }
    return hit.shift;
  }

  // Start the three channels of a trio on the same streams
  void start_trio(int trio) {
    const double live_esn0 = random_.uniform(live_low_db_, live_high_db_);
    const double live_rms = std::exp(random_.uniform(std::log(40.0), std::log(1400.0)));
    const double dead_rms = live_rms * std::pow(10.0, kDeadGainDb / 20.0);
    const int dead = random_.range(0, 1);
    std::vector<uint8_t> coded(64);
    for (auto& bit : coded) {
      bit = random_.coin();
    }
    const std::vector<uint8_t> bits = lane::burst_bits(0x1ACFFC1Du, coded);
    Link live;
    live.esn0_db = live_esn0;
    live.noise_rms = live_rms;
    live.freq_cycles = random_.uniform(-1.0, 1.0) * lane::bin_cycles(5);
    live.phase = random_.uniform();
    live.clock_ppm = random_.uniform(-20.0, 20.0);
    live.timing_phase = double(random_.range(-10, 90)) * 16.0 + double(random_.range(0, 15));
    Link silent = live;
    silent.esn0_db = -100.0;
    silent.noise_rms = dead_rms;
    const uint64_t live_seed = random_.next();
    const uint64_t dead_seed = random_.next();
    std::array<int, 2> shifts = {0, 0};
    if (fft_shifts_) {
      // Detect in a window that ends 16 to 64 symbols into the burst, as the search does
      const double window_end = random_.uniform(16.0, 64.0);
      live.timing_phase = (window_end + kApplySymbols) * lane::kSamplesPerSymbol;
      silent.timing_phase = live.timing_phase;
      shifts = hit_shifts(trio, live, silent, dead, bits, window_end);
    } else {
      shifts[size_t(dead)] = leading_one(noise_floor(silent)) - leading_one(noise_floor(live));

      // The dead lane's noise after its shift must lie within a factor of 2 of the live lane's
      const double after =
          noise_floor(silent) / noise_floor(live) / std::ldexp(1.0, shifts[size_t(dead)]);
      worst_after_[0] = std::min(worst_after_[0], after);
      worst_after_[1] = std::max(worst_after_[1], after);
      if (after < 0.5 || after > 2.0) {
        bench_.error("trio %d: dead lane's noise %.2f times the live lane's after a shift of %d",
                     trio, after, shifts[size_t(dead)]);
      }
    }
    ++dead_shift_[size_t(std::min(std::max(shifts[size_t(dead)], 0), 7))];
    if (shifts[size_t(1 - dead)] > 0) {
      ++live_shifted_;
    }

    for (int role = 0; role < 3; ++role) {
      Channel& ch = channels_[size_t(3 * trio + role)];
      ch.state = tsrchref::kTiming;
      ch.first = true;
      ch.done = false;
      ch.epoch = (ch.epoch + 1) & 0xffff;
      ch.decimation = 1;
      ch.restart_at = -1;
      ch.junk_token = false;
      ch.timing_block = random_.range(0, 3);
      if (role > 0) {
        ch.timing_block = channels_[size_t(3 * trio)].timing_block;
      }
      ch.stream = channels_[size_t(3 * trio)].stream;
      ch.antenna = role == 0 ? kAntennaA : kAntennaCombined;
      ch.lane_weighted = role == 0 ? 1 : 3;
      ch.lane_shift = {0, 0};
      if (role == 1) {
        ch.lane_shift = shifts;
      }
      const int live_lane = role == 0 ? 0 : 1 - dead;
      ch.lanes[size_t(live_lane)].pattern = Pattern::kBurst;
      ch.lanes[size_t(live_lane)].generator.start(live, bits, ch.stream, live_seed);
      if (role > 0) {
        ch.lanes[size_t(dead)].pattern = Pattern::kBurst;
        ch.lanes[size_t(dead)].generator.start(silent, bits, ch.stream, dead_seed);
      }
      ++weighted_[ch.lane_weighted];
    }
  }

  // Compare a trio's boundaries once all three searches have reported
  void judge_trio(int trio) {
    if (trio >= kTrios) {
      return;
    }
    const Channel& alone = channels_[size_t(3 * trio)];
    const Channel& weighted = channels_[size_t(3 * trio + 1)];
    const Channel& unweighted = channels_[size_t(3 * trio + 2)];
    if (!alone.done || !weighted.done || !unweighted.done) {
      return;
    }
    ++trios_;
    if (alone.code != tsrchref::kTimingDone) {
      bench_.error("trio %d: the live lane alone found no boundary", trio);
      return;
    }
    const bool alone_found = boundary_near(alone, alone.offset);
    const bool same = weighted.code == tsrchref::kTimingDone && weighted.offset == alone.offset;
    trios_equal_ += same;
    if (judge_truth_) {
      // The live lane alone may miss at low Es/N0; the weighted pair must not miss more
      if (!alone_found) ++alone_missed_;
      if (alone_found && !(weighted.code == tsrchref::kTimingDone && boundary_near(weighted, weighted.offset))) {
        bench_.error("trio %d: weighted lanes gave code %d offset %d, more than a sample from the "
                     "generator's, where the live lane alone gave %d", trio, weighted.code,
                     weighted.offset, alone.offset);
      }
    } else {
      if (!alone_found) bench_.error("trio %d: live lane alone at offset %d, more than a sample from the generator's", trio, alone.offset);
      if (!same) {
        bench_.error("trio %d: weighted lanes gave code %d offset %d, the live lane alone %d", trio,
                     weighted.code, weighted.offset, alone.offset);
      }
    }
    if (unweighted.code == tsrchref::kTimingDone && unweighted.offset == alone.offset) {
      ++trios_unweighted_equal_;
    }
  }

  // A boundary within a sample of the generator's
  bool boundary_near(const Channel& ch, int offset) {
    const Generator& generator = ch.lanes[0].generator;
    int truth = -1;
    for (uint64_t k = ch.timing_start; k < ch.timing_start + 64; ++k) {
      if (generator.symbol_at(k) != generator.symbol_at(k + 1)) {
        truth = int((k - ch.timing_start) & 15);
        break;
      }
    }
    int error = (offset - truth) & 15;
    if (error > 8) {
      error -= 16;
    }
    return truth >= 0 && error >= -1 && error <= 1;
  }

  // Lane 1 presence: single slips, short gaps and long losses
  bool lane1_present(Channel& ch) {
    if (ch.antenna != kAntennaCombined) {
      return false;
    }
    if (mode_ != Mode::kDrop) {
      return true;
    }
    if (ch.outage > 0) {
      --ch.outage;
      return false;
    }
    if (random_.uniform() < 0.02) {
      const double length = random_.uniform();
      ch.outage = length < 0.6 ? 0 : (length < 0.85 ? random_.range(1, 7) : random_.range(15, 200));
      ++outages_;
      return false;
    }
    return true;
  }

  void issue_slot(int c, int round) {
    Channel& ch = channels_[size_t(c)];

    // Apply the driver's own state changes before the slot
    if (mode_ == Mode::kDead) {
      if (c % 3 == 0 && c / 3 < kTrios && ch.state == tsrchref::kSearch && !ch.first &&
          channels_[size_t(c + 1)].done && channels_[size_t(c + 2)].done && ch.done &&
          --ch.wait_slots <= 0) {
        start_trio(c / 3);
      }
    } else if (ch.state == tsrchref::kSearch && !ch.first) {
      if (--ch.wait_slots <= 0) {
        start_burst(ch);
      }
    } else if (ch.state == tsrchref::kTrack && !ch.first) {
      if (--ch.track_slots <= 0) {
        ch.state = tsrchref::kSearch;
        ch.first = true;
        ch.wait_slots = random_.range(1, 30);
      }
    }

    tsrchref::Slot slot;
    slot.channel = c;
    slot.epoch = ch.epoch;
    slot.state = ch.state;
    slot.first = ch.first;
    slot.frame = uint32_t(round) & 0xffff;
    slot.timing_block = ch.timing_block;
    slot.lane_weighted = ch.lane_weighted;
    slot.lane_shift = ch.lane_shift;
    slot.track_valid = (ch.slot_count % ch.decimation) == 0 || ch.state != tsrchref::kTiming;
    slot.lane1_valid = lane1_present(ch);
    if (slot.track_valid) {
      ch.lanes[0].sample(ch.stream, slot.xi[0], slot.xq[0]);
      ch.lanes[1].sample(ch.stream, slot.xi[1], slot.xq[1]);
      ++ch.stream;
    } else {
      for (int l = 0; l < 2; ++l) {
        slot.xi[size_t(l)] = int(random_.next() & 0xffff) - 32768;
        slot.xq[size_t(l)] = int(random_.next() & 0xffff) - 32768;
      }
    }
    // Drive junk on an absent lane 1, which the search must ignore
    const std::array<int, 2> lane1_sent = {slot.xi[1], slot.xq[1]};
    if (!slot.lane1_valid) {
      slot.xi[1] = 0;
      slot.xq[1] = 0;
    }
    ++ch.slot_count;
    ch.first = false;
    if (slot.state == tsrchref::kTiming && slot.track_valid && ch.antenna == kAntennaCombined &&
        (ch.lane_weighted & 2) && !ch.done) {
      ++combined_samples_;
      if (!slot.lane1_valid) {
        ++dropped_;
      }
    }

    std::vector<tsrchref::Event> events;
    model_.slot(slot, events);
    for (const auto& event : events) {
      expected_.push_back(event);
    }
    drive(slot, lane1_sent);
    if (ch.junk_token) {
      top_->tap_lane_weighted = uint8_t(ch.junk_weighted);
      top_->tap_lane_shift0 = uint8_t(ch.junk_shift[0]);
      top_->tap_lane_shift1 = uint8_t(ch.junk_shift[1]);
    }

    if (slot.state == tsrchref::kTiming && slot.track_valid) {
      if (slot.first || ch.timing_samples == 0) {
        ch.timing_start = ch.stream - 1;
      }
      ++ch.timing_samples;
      if (ch.timing_samples == ch.restart_at) {
        ch.first = true;
        ch.timing_samples = 0;
        ch.restart_at = -1;
      }
    }
    if (last_issue_ + 1 == bench_.cycles() && bench_.cycles() > 0) {
      ++back_to_back_;
    }
    last_issue_ = bench_.cycles();
  }

  void drive(const tsrchref::Slot& slot, const std::array<int, 2>& lane1_sent) {
    top_->tap_valid = 1;
    top_->tap_channel = uint8_t(slot.channel);
    top_->tap_epoch = uint16_t(slot.epoch);
    top_->tap_state = uint8_t(slot.state);
    top_->tap_first = slot.first;
    top_->tap_frame = uint16_t(slot.frame);
    top_->tap_timing_block = uint8_t(slot.timing_block);
    top_->tap_antenna = uint8_t(channels_[size_t(slot.channel)].antenna);
    top_->tap_lane_weighted = uint8_t(slot.lane_weighted);
    top_->tap_lane_shift0 = uint8_t(slot.lane_shift[0]);
    top_->tap_lane_shift1 = uint8_t(slot.lane_shift[1]);
    top_->tap_track_valid = slot.track_valid;
    top_->tap_track_i = uint16_t(slot.xi[0]);
    top_->tap_track_q = uint16_t(slot.xq[0]);
    top_->tap_lane1_valid = slot.lane1_valid;
    top_->tap_lane1_track_i = uint16_t(lane1_sent[0]);
    top_->tap_lane1_track_q = uint16_t(lane1_sent[1]);
  }

  VerilatedContext* context_;
  Vtb_tsrch_lanes* top_;
  Bench& bench_;
  Random random_;
  Mode mode_;
  tsrchref::Model model_;
  std::array<Channel, kChannels> channels_;
  std::deque<tsrchref::Event> expected_;
  uint64_t stall_until_ = 0;
  uint64_t last_issue_ = 0;
  uint64_t checked_ = 0;
  uint64_t done_ = 0;
  uint64_t no_timing_ = 0;
  uint64_t resets_ = 0;
  uint64_t back_to_back_ = 0;
  uint64_t shifts_seen_ = 0;
  uint64_t dropped_ = 0;
  uint64_t combined_samples_ = 0;
  uint64_t outages_ = 0;
  double live_low_db_ = 12.0;
  double live_high_db_ = 16.0;
  uint64_t late_ = 0;
  uint64_t trios_ = 0;
  uint64_t trios_equal_ = 0;
  uint64_t trios_unweighted_equal_ = 0;
  std::array<uint64_t, 4> weighted_{};
  std::array<uint64_t, 2> junk_none_{};
  uint64_t junk_lane1_ = 0;
  std::array<uint64_t, 8> dead_shift_{};
  std::array<double, 2> worst_after_{1e9, 0.0};
  bool judge_truth_ = false;
  uint64_t alone_missed_ = 0;
  bool fft_shifts_ = false;
  std::array<double, 2> worst_noise_{1e9, 0.0};
  uint64_t noise_over_two_ = 0;
  uint64_t live_shifted_ = 0;
  unsigned scales_seen_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("test=");
  const std::string test = (match && *match) ? std::string(match).substr(6) : "full";
  Mode mode = Mode::kFull;
  if (test == "shift") {
    mode = Mode::kShift;
  } else if (test == "drop") {
    mode = Mode::kDrop;
  } else if (test == "dead" || test == "dead_low" || test == "dead_fft" || test == "dead_fft_low") {
    mode = Mode::kDead;
  }
  const std::string name = "tsrch_lanes_" + test;
  auto top = std::make_unique<Vtb_tsrch_lanes>(context.get());
  Bench bench(context.get(), name.c_str(), 200000000ull);
  if (mode == Mode::kFull && test != "full") {
    bench.error("unknown test %s", test.c_str());
    return bench.finish();
  }
  LanesTest lanes(context.get(), top.get(), bench, mode);
  const int status = lanes.run();
  top->final();
  return status;
}
