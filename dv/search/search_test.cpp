// Search-lane tests: wr_acqbuf and wr_fft under 32 channels of search-tap samples

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_search.h"
#include "search_source.h"
#include "tb_util.h"
#include "wr_rng.h"

namespace {

constexpr int kChannels = 32;
constexpr int kSlotCycles = 34;
constexpr int kSettleSamples = 24;
constexpr uint64_t kHitApplyFrames = 512;
constexpr int kStateSearch = 1;
constexpr int kStateTiming = 2;
constexpr int kAntennaA = 0;
constexpr int kAntennaB = 1;
constexpr int kAntennaCombined = 2;

// Threshold, 8.8: 24.0 at every rate but 31.25 symbols/s, where a window spans only 16 symbols
// and 18.0 keeps the detection probability up. Both leave under 1e-4 false detections a window.
constexpr int kDefaultThreshold = 6144;
constexpr int kSlowestThreshold = 4608;

int threshold_for(int rate) { return rate == 0 ? kSlowestThreshold : kDefaultThreshold; }

// Combined channels: 16.0 from the combined threshold table, and lane weights of the FFT result
constexpr int kCombinedThreshold = 4096;
constexpr int kBothLanes = 3;
constexpr int kLaneZero = 1;

// +/-1.5 kHz in units of 4,000 / 2,048 Hz
constexpr int kSearchRange = 768;
constexpr double kNoiseRms = 60.0;
constexpr int kBurstSymbols = 128;

// Aided search: AID_THRESHOLD 14.0 at every rate and antenna setting
constexpr int kAidThreshold = 0x0E00;
constexpr double kNcoHz = 64000.0 / 4294967296.0;

int window_log2(int rate) {
  static const int table[6] = {11, 11, 10, 9, 8, 7};
  return table[std::max(0, std::min(5, rate))];
}

double symbol_rate(int rate) { return 31.25 * static_cast<double>(1 << rate); }

struct Result {
  int channel = 0;
  int epoch = 0;
  bool hit = false;
  uint32_t nco_word = 0;
  int exponent = 0;
  uint64_t window_end = 0;  // frame of the window's last sample
  uint64_t arrival = 0;     // frame in which the result arrived
  uint64_t stamp = 0;
  uint32_t peak = 0;
  uint32_t floor_level = 0;
  int lane_weighted = 0;
  int lane_shift[2] = {0, 0};
  bool aided = false;
};

struct Request {
  int channel = 0;
  int log2_points = 0;
  int scale_first = 0;
  int scale_second = 0;
  uint64_t window_end = 0;
  bool combined = false;
  bool lane1_present = false;
  bool aid_active = false;
  uint32_t aid_frequency = 0;
  int aid_range = 0;
  int aid_threshold = 0;
};

struct Channel {
  int state = kStateTiming;
  bool first = false;
  int epoch = 1;
  int rate = 1;
  int search_range = kSearchRange;
  int threshold = kDefaultThreshold;
  uint64_t restart = 0;  // frame of the last first slot in SEARCH
  bool aid_active = false;
  uint32_t aid_frequency = 0;
  int aid_range = 0;
  int aid_threshold = kAidThreshold;
  std::unique_ptr<search::TapSource> source;

  // Antenna B, sent on lane 0 in the B setting and on lane 1 with lane1_valid while b_present is
  // set in the combined setting
  int antenna = kAntennaA;
  bool b_present = true;
  std::unique_ptr<search::TapSource> source_b;
};

// The lane with the slot sequence of wr_ddc: 32 slots of 34 cycles a frame, one sample a slot
class Lane {
 public:
  Lane(VerilatedContext* context, const char* name, uint64_t watchdog)
      : context_(context), dut_(new Vtb_search(context)), bench_(context, name, watchdog) {
    for (int channel = 0; channel < kChannels; ++channel) {
      channels_[channel].source.reset(
          new search::TapSource(bench_.seed() * 1000 + channel, kNoiseRms));
      channels_[channel].source_b.reset(
          new search::TapSource(bench_.seed() * 1000 + channel + 500000, kNoiseRms));
    }
    dut_->tap_valid = 0;
    dut_->lane1_valid = 0;
    dut_->det_ready = 1;
    dut_->rst_n = 0;
    for (int k = 0; k < 20; ++k) cycle();
    dut_->rst_n = 1;
  }

  ~Lane() { dut_->final(); }

  tb::Bench& bench() { return bench_; }
  VerilatedContext* context() { return context_; }
  Channel& channel(int index) { return channels_[index]; }
  uint64_t frame() const { return slot_ / kChannels; }
  const std::vector<Result>& results() const { return results_; }
  const std::vector<Request>& requests() const { return requests_; }
  int missed() const { return missed_; }
  int clears() const { return clears_; }
  int late() const { return late_; }
  double gate_share() const {
    return cycles_ ? static_cast<double>(gate_cycles_) / static_cast<double>(cycles_) : 0.0;
  }

  // Enter SEARCH with a restart on the channel's next slot
  void search(int index) {
    channels_[index].state = kStateSearch;
    channels_[index].first = true;
  }

  void leave(int index) { channels_[index].state = kStateTiming; }

  // Reset between two slots; the next slot's pulse comes in the first cycle after it
  void reset_now(int cycles) {
    dut_->tap_valid = 0;
    dut_->rst_n = 0;
    for (int k = 0; k < cycles; ++k) cycle();
    dut_->rst_n = 1;
  }

  // Run idle cycles between two slots
  void run_cycles(int cycles) {
    for (int k = 0; k < cycles && bench_.running(); ++k) cycle();
  }

  // Run whole frames, calling the hook at the start of each
  template <typename Hook>
  void run_frames(uint64_t frames, Hook hook) {
    for (uint64_t k = 0; k < frames && bench_.running(); ++k) {
      hook(frame());
      for (int slot = 0; slot < kChannels && bench_.running(); ++slot) run_slot();
    }
  }

  void run_frames(uint64_t frames) {
    run_frames(frames, [](uint64_t) {});
  }

 private:
  void run_slot() {
    const int index = static_cast<int>(slot_ % kChannels);
    Channel& chan = channels_[index];
    int16_t i = 0, q = 0;
    chan.source->next(i, q);
    int16_t b_i = 0, b_q = 0;
    chan.source_b->next(b_i, b_q);
    dut_->tap_valid = 1;
    dut_->tap_channel = index;
    dut_->tap_epoch = chan.epoch;
    dut_->tap_state = chan.state;
    dut_->tap_first = chan.first;
    dut_->tap_frame = frame() & 0xFFFF;
    dut_->tap_rate = chan.rate;
    dut_->tap_search_range = chan.search_range;
    dut_->tap_threshold = chan.threshold;
    dut_->tap_stamp = slot_ * kSlotCycles * 25 / 2;
    dut_->search_valid = 1;
    dut_->search_i = static_cast<uint16_t>(chan.antenna == kAntennaB ? b_i : i);
    dut_->search_q = static_cast<uint16_t>(chan.antenna == kAntennaB ? b_q : q);
    dut_->tap_antenna = chan.antenna;
    dut_->lane1_valid = chan.antenna == kAntennaCombined && chan.b_present;
    dut_->lane1_search_i = static_cast<uint16_t>(b_i);
    dut_->lane1_search_q = static_cast<uint16_t>(b_q);
    dut_->tap_aid_active = chan.aid_active;
    dut_->tap_aid_frequency = chan.aid_frequency;
    dut_->tap_aid_range = chan.aid_range;
    dut_->tap_aid_threshold = chan.aid_threshold;
    if (chan.first && chan.state == kStateSearch) chan.restart = frame();
    chan.first = false;
    for (int k = 0; k < kSlotCycles && bench_.running(); ++k) {
      cycle();
      dut_->tap_valid = 0;
    }
    ++slot_;
  }

  // Full frame number of a 16-bit frame at or before now
  uint64_t unwrap(uint32_t low) const {
    const uint64_t now = frame();
    return now - ((now - low) & 0xFFFF);
  }

  void cycle() {
    const bool taken = dut_->rst_n && dut_->det_valid && dut_->det_ready;
    if (taken) {
      Result result;
      result.channel = dut_->det_channel;
      result.epoch = dut_->det_epoch;
      result.hit = dut_->det_hit;
      result.nco_word = dut_->det_nco_word;
      result.exponent = dut_->det_exponent;
      result.window_end = unwrap(dut_->det_window_frame);
      result.arrival = frame();
      result.stamp = dut_->det_window_stamp;
      result.peak = dut_->det_peak;
      result.floor_level = dut_->det_floor_level;
      result.lane_weighted = dut_->det_lane_weighted;
      result.lane_shift[0] = dut_->det_lane_shift0;
      result.lane_shift[1] = dut_->det_lane_shift1;
      result.aided = dut_->det_aided;
      if (result.arrival - result.window_end > kHitApplyFrames) {
        ++late_;
        bench_.error("channel %d: result %llu frames after its window end, limit %llu",
                     result.channel, (unsigned long long)(result.arrival - result.window_end),
                     (unsigned long long)kHitApplyFrames);
      }
      results_.push_back(result);
    }
    tb::tick(context_, dut_.get());
    bench_.step();
    if (!dut_->rst_n) return;
    ++cycles_;
    if (dut_->gate_enable) ++gate_cycles_;
    if (dut_->req_valid) {
      Request request;
      request.channel = dut_->req_channel;
      request.log2_points = dut_->req_log2_points;
      request.scale_first = dut_->req_scale_first;
      request.scale_second = dut_->req_scale_second;
      request.window_end = unwrap(dut_->req_end_frame);
      request.combined = dut_->req_combined;
      request.lane1_present = dut_->req_lane1_present;
      request.aid_active = dut_->req_aid_active;
      request.aid_frequency = dut_->req_aid_frequency;
      request.aid_range = dut_->req_aid_range;
      request.aid_threshold = dut_->req_aid_threshold;
      requests_.push_back(request);
    }
    if (dut_->missed_window) ++missed_;
    if (dut_->clear_valid) ++clears_;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_search> dut_;
  tb::Bench bench_;
  Channel channels_[kChannels];
  uint64_t slot_ = 0;
  std::vector<Result> results_;
  std::vector<Request> requests_;
  int missed_ = 0;
  int clears_ = 0;
  int late_ = 0;
  uint64_t cycles_ = 0;
  uint64_t gate_cycles_ = 0;
};

// Interpolated frequency of a result in bins of its window
double result_bins(const Result& result, int log2_points) {
  return static_cast<double>(static_cast<int32_t>(result.nco_word)) /
         std::ldexp(1.0, 28 - log2_points);
}

// Frame of the k-th window end after a restart
uint64_t window_end(uint64_t restart, int log2_points, uint64_t k) {
  const uint64_t points = 1ULL << log2_points;
  return restart + kSettleSamples + points - 1 + k * (points / 2);
}

// Every window end of a channel in SEARCH since its restart must be answered once, in order.
// With a restart at the end, windows still waiting then are dropped by the clear.
int check_schedule(Lane& lane, int index, uint64_t from, uint64_t until, bool restarted,
                   const std::vector<const Result*>& answered) {
  const Channel& chan = lane.channel(index);
  const int log2_points = window_log2(chan.rate);
  std::vector<uint64_t> expected;
  for (uint64_t k = 0;; ++k) {
    const uint64_t end = window_end(from, log2_points, k);
    if (end >= until) break;
    expected.push_back(end);
  }
  size_t dropped = expected.size() - std::min(expected.size(), answered.size());
  if (answered.size() > expected.size() ||
      (dropped > 0 && (!restarted || until - expected[answered.size()] > kHitApplyFrames))) {
    lane.bench().error("channel %d: %zu results for %zu windows from frame %llu to %llu", index,
                       answered.size(), expected.size(), (unsigned long long)from,
                       (unsigned long long)until);
    return 0;
  }
  for (size_t k = 0; k < answered.size(); ++k) {
    if (answered[k]->window_end != expected[k]) {
      lane.bench().error("channel %d: window %zu ends at frame %llu, expected %llu", index, k,
                         (unsigned long long)answered[k]->window_end,
                         (unsigned long long)expected[k]);
      return 0;
    }
  }
  return static_cast<int>(dropped);
}

// Results of one channel, in window order
std::vector<const Result*> results_of(const Lane& lane, int index, uint64_t from, uint64_t until) {
  std::vector<const Result*> list;
  for (const Result& result : lane.results()) {
    if (result.channel == index && result.window_end >= from && result.window_end < until) {
      list.push_back(&result);
    }
  }
  std::sort(list.begin(), list.end(),
            [](const Result* a, const Result* b) { return a->window_end < b->window_end; });
  return list;
}

// Noise-only windows on every channel, at 62.5 symbols/s unless given
int test_false(Lane& lane, int rate_code) {
  tb::Bench& bench = lane.bench();
  const uint64_t target = tb::plusarg(lane.context(), "windows", 2000);
  const double target_rate = 1e-3;
  wr::Rng rng(bench.seed() + 3);

  // Stagger the restarts over one hop so that the windows of different channels interleave
  std::vector<uint64_t> start(kChannels);
  for (int index = 0; index < kChannels; ++index) {
    lane.channel(index).rate = rate_code;
    lane.channel(index).threshold = threshold_for(rate_code);
    start[index] = static_cast<uint64_t>(rng.range(0, 1023));
  }
  bench.progress("false: %llu noise-only windows of %d points over 32 channels at %.2f "
                 "symbols/s, threshold %d/256, range +/-%d units",
                 (unsigned long long)target, 1 << window_log2(rate_code), symbol_rate(rate_code),
                 threshold_for(rate_code), kSearchRange);
  uint64_t next_report = 250;
  auto hook = [&](uint64_t frame) {
    for (int index = 0; index < kChannels; ++index) {
      if (frame == start[index]) lane.search(index);
    }
    if (lane.results().size() >= next_report) {
      bench.progress("false: %zu windows, %lld detections", lane.results().size(),
                     (long long)std::count_if(lane.results().begin(), lane.results().end(),
                                              [](const Result& r) { return r.hit; }));
      next_report += 250;
    }
  };
  while (lane.results().size() < target && bench.running()) lane.run_frames(256, hook);

  // Stop every channel, and let the last windows finish
  const uint64_t stop = lane.frame();
  for (int index = 0; index < kChannels; ++index) lane.leave(index);
  lane.run_frames(kHitApplyFrames + 8);

  uint64_t windows = 0, hits = 0;
  for (int index = 0; index < kChannels; ++index) {
    const auto answered = results_of(lane, index, 0, stop + 1);
    check_schedule(lane, index, start[index], stop, false, answered);
  }
  for (const Result& result : lane.results()) {
    if (result.window_end >= stop) continue;
    ++windows;
    if (result.hit) ++hits;
  }
  const double rate = windows ? static_cast<double>(hits) / static_cast<double>(windows) : 1.0;
  bench.progress("false: %llu detections in %llu noise-only windows, %.2e a window "
                 "(target at most %.0e)",
                 (unsigned long long)hits, (unsigned long long)windows, rate, target_rate);
  bench.progress("false: FFT clock enabled in %.1f%% of the cycles", 100.0 * lane.gate_share());
  bench.expect(lane.missed(), 0, "missed windows");
  if (windows < target) bench.error("false: only %llu windows", (unsigned long long)windows);
  if (rate > target_rate) {
    bench.error("false: %.2e false detections a window, target at most %.0e", rate, target_rate);
  }
  return bench.finish();
}

// One burst trial of a channel: restart, noise lead-in, preamble, tail
struct Trial {
  int channel = 0;
  uint64_t restart = 0;
  uint64_t end = 0;
  double burst_start = 0.0;
  double carrier_hz = 0.0;
  bool edge = false;
  bool middle = false;
  double esn0_db = 3.0;
  uint32_t aid_frequency = 0;
};

struct Outcome {
  int trials = 0;
  int detected = 0;
  int aided = 0;            // first hits from the aided test alone
  int aid_mismatch = 0;     // requests whose aided fields differ from the channel's slot
  int early = 0;            // hit on a noise-only window before the burst
  int noise_windows = 0;
  int middle_trials = 0;
  int middle_detected = 0;
  int stepped = 0;          // detecting windows whose halves had different scales
  double error_sum = 0.0;   // squared frequency error in bins
  double edge_error_sum = 0.0;
  int edge_detected = 0;
  double worst_error = 0.0;
  int cleared = 0;          // windows still waiting when the next trial restarted the ring
  double inside_error_sum = 0.0;  // every hit on a window wholly inside the carrier
  int inside_hits = 0;
  int inside_windows = 0;
  double stepped_error_sum = 0.0;  // the same hits on windows whose halves had different scales
  double stepped_worst = 0.0;
  int stepped_hits = 0;
  // First hits by window start s after the preamble's start: before the half-overlapping window,
  // half-overlapping, s in [0, N/2), s in [N/2, N), later
  int position[5] = {0, 0, 0, 0, 0};
  // Largest peak over floor of the windows that reach each burst
  std::vector<double> best_ratio;
  // First hit of each trial: window end in burst symbols, frequency error in Hz, or none
  struct FirstHit {
    bool found = false;
    bool aided = false;
    double window_end_symbols = 0.0;
    double error_hz = 0.0;
  };
  std::vector<FirstHit> first_hits;
};

// Antenna B of every channel in a run of trials
struct Antennas {
  bool combined = false;
  bool b_burst = true;       // B carries the burst, at its own phase and noise
  bool b_present = true;     // lane1_valid on the combined channels
  double esn0_b_db = 0.0;
  double b_level_db = 0.0;   // B's noise against A's
  int threshold = -1;        // 8.8, or the rate's own when negative
};

// Aided search of every channel in a run of trials: AID_FREQ within +/-offset_hz of the carrier
struct Aiding {
  bool on = false;
  double offset_hz = 0.0;
  int range = 16;
  int threshold = kAidThreshold;
};

uint32_t nco_word_of(double hz) {
  return static_cast<uint32_t>(static_cast<int32_t>(std::lround(hz / kNcoHz)));
}

// Bursts at a given Es/N0 on channels searching at one rate
Outcome run_trials(Lane& lane, int rate, double esn0_db, int trials_per_channel,
                   double edge_share, const Antennas& antennas = Antennas(),
                   const Aiding& aiding = Aiding()) {
  tb::Bench& bench = lane.bench();
  wr::Rng rng(bench.seed() * 7 + static_cast<uint64_t>(rate));
  const int log2_points = window_log2(rate);
  const uint64_t points = 1ULL << log2_points;
  const double samples_per_symbol = search::kTapRate / symbol_rate(rate);
  const double burst_length = kBurstSymbols * samples_per_symbol;
  std::vector<Trial> trials;
  std::vector<int> remaining(kChannels, trials_per_channel);
  std::vector<uint64_t> trial_end(kChannels, 0);
  int count = 0;
  int next_report = 64;

  auto start_trial = [&](int index, uint64_t frame) {
    Trial trial;
    trial.channel = index;
    trial.restart = frame;
    trial.esn0_db = esn0_db;
    const double phase = rng.uniform(0.0, static_cast<double>(points / 2));
    trial.middle = phase >= points / 8.0 && phase < 3.0 * points / 8.0;
    trial.burst_start = static_cast<double>(frame + kSettleSamples + points) + phase;
    trial.edge = rng.chance(edge_share);
    trial.carrier_hz = trial.edge ? (rng.chance(0.5) ? 1500.0 : -1500.0)
                                  : rng.uniform(-1500.0, 1500.0);
    if (aiding.on) {
      // Spread the carriers evenly over the bin, the expected carrier uniformly around them
      const double bin_hz = search::kTapRate / static_cast<double>(points);
      const double fraction = (static_cast<double>(trials.size() % 16) + rng.uniform(0.0, 1.0)) / 16.0;
      trial.carrier_hz = bin_hz * (std::floor(rng.uniform(-1400.0, 1400.0) / bin_hz) + fraction);
      trial.aid_frequency =
          nco_word_of(trial.carrier_hz + rng.uniform(-aiding.offset_hz, aiding.offset_hz));
      Channel& chan = lane.channel(index);
      chan.aid_active = true;
      chan.aid_frequency = trial.aid_frequency;
      chan.aid_range = aiding.range;
      chan.aid_threshold = aiding.threshold;
    }
    trial.end = static_cast<uint64_t>(std::ceil(trial.burst_start + burst_length)) + points / 2;
    search::TapBurst burst;
    burst.start = trial.burst_start;
    burst.symbol_rate = symbol_rate(rate);
    burst.esn0_db = esn0_db;
    burst.carrier_hz = trial.carrier_hz;
    burst.phase = rng.uniform(0.0, 6.283185307179586);
    // Keep the preamble and sync word: the channel leaves SEARCH before the coded block
    burst.bits = search::burst_symbols(rng, 8);
    burst.bits.resize(kBurstSymbols);
    lane.channel(index).source->add_burst(burst);
    if (antennas.combined && antennas.b_burst) {
      search::TapBurst burst_b = burst;
      burst_b.esn0_db = antennas.esn0_b_db;
      burst_b.phase = rng.uniform(0.0, 6.283185307179586);
      lane.channel(index).source_b->add_burst(burst_b);
    }
    lane.search(index);
    trial_end[index] = trial.end;
    trials.push_back(trial);
    --remaining[index];
  };

  const int threshold = antennas.threshold >= 0 ? antennas.threshold : threshold_for(rate);
  for (int index = 0; index < kChannels; ++index) {
    Channel& chan = lane.channel(index);
    chan.rate = rate;
    chan.threshold = threshold;
    chan.antenna = antennas.combined ? kAntennaCombined : kAntennaA;
    chan.b_present = true;
    chan.source_b->set_noise(kNoiseRms * std::pow(10.0, antennas.b_level_db / 20.0));
    lane.leave(index);
  }
  bench.progress("trials: %d bursts at Es/N0 %.1f dB, %.2f symbols/s, %llu-point windows, "
                 "threshold %d/256",
                 trials_per_channel * kChannels, esn0_db, symbol_rate(rate),
                 (unsigned long long)points, threshold);
  if (aiding.on) {
    bench.progress("trials: aided, AID_FREQ within +/-%.0f Hz of the carrier, AID_RANGE %d, "
                   "AID_THRESHOLD %d/256", aiding.offset_hz, aiding.range, aiding.threshold);
  }
  if (antennas.combined) {
    bench.progress("trials: combined, antenna B %s at %.1f dB, its noise %+.1f dB against A's",
                   antennas.b_burst ? "with the burst" : "noise only", antennas.esn0_b_db,
                   antennas.b_level_db);
  }
  const uint64_t first = lane.frame();
  bool active = true;
  while (active && lane.bench().running()) {
    lane.run_frames(64, [&](uint64_t frame) {
      active = false;
      for (int index = 0; index < kChannels; ++index) {
        if (frame >= trial_end[index] && remaining[index] > 0) {
          // Spread the first restarts over a hop
          if (frame == first && index > 0) {
            trial_end[index] = first + static_cast<uint64_t>(rng.range(1, points / 2));
          } else {
            start_trial(index, frame);
            ++count;
          }
        }
        if (frame < trial_end[index] || remaining[index] > 0) active = true;
        if (frame >= trial_end[index] && remaining[index] == 0) lane.leave(index);
      }
    });
    if (count >= next_report) {
      bench.progress("trials: %d started", count);
      next_report += 64;
    }
  }
  lane.run_frames(kHitApplyFrames + 8);

  // First hit of each trial against the burst
  Outcome outcome;
  for (const Trial& trial : trials) {
    ++outcome.trials;
    if (trial.middle) ++outcome.middle_trials;
    const auto answered = results_of(lane, trial.channel, trial.restart, trial.end);
    outcome.cleared += check_schedule(lane, trial.channel, trial.restart, trial.end, true, answered);
    const double truth = trial.carrier_hz * static_cast<double>(points) / search::kTapRate;
    const double carrier_end = trial.burst_start + 64.0 * samples_per_symbol;
    for (const Result* result : answered) {
      const double window_first = static_cast<double>(result->window_end + 1 - points);
      if (window_first >= trial.burst_start &&
          static_cast<double>(result->window_end + 1) <= carrier_end) {
        ++outcome.inside_windows;
        if (result->hit) {
          const double error = result_bins(*result, log2_points) - truth;
          outcome.inside_error_sum += error * error;
          ++outcome.inside_hits;
          for (const Request& request : lane.requests()) {
            if (request.channel == trial.channel && request.window_end == result->window_end &&
                request.scale_first != request.scale_second) {
              outcome.stepped_error_sum += error * error;
              outcome.stepped_worst = std::max(outcome.stepped_worst, std::fabs(error));
              ++outcome.stepped_hits;
            }
          }
        }
      }
    }
    if (aiding.on) {
      for (const Request& request : lane.requests()) {
        if (request.channel != trial.channel || request.window_end < trial.restart ||
            request.window_end >= trial.end) {
          continue;
        }
        if (!request.aid_active || request.aid_frequency != trial.aid_frequency ||
            request.aid_range != aiding.range || request.aid_threshold != aiding.threshold) {
          ++outcome.aid_mismatch;
        }
      }
    }
    double best = 0.0;
    for (const Result* result : answered) {
      if (static_cast<double>(result->window_end) >= trial.burst_start && result->floor_level) {
        best = std::max(best, static_cast<double>(result->peak) / result->floor_level);
      }
    }
    outcome.best_ratio.push_back(best);
    outcome.first_hits.emplace_back();
    for (const Result* result : answered) {
      const bool noise_only = static_cast<double>(result->window_end) < trial.burst_start;
      if (noise_only) ++outcome.noise_windows;
      if (!result->hit) continue;
      if (noise_only) {
        ++outcome.early;
        break;
      }
      const double error = result_bins(*result, log2_points) - truth;
      const double start = static_cast<double>(result->window_end + 1 - points) - trial.burst_start;
      const double half = static_cast<double>(points / 2);
      ++outcome.position[start < -half ? 0 : start < 0.0 ? 1 : start < half ? 2
                                                          : start < 2.0 * half ? 3 : 4];
      ++outcome.detected;
      if (result->aided) ++outcome.aided;
      Outcome::FirstHit& first_hit = outcome.first_hits.back();
      first_hit.found = true;
      first_hit.aided = result->aided;
      first_hit.window_end_symbols =
          (static_cast<double>(result->window_end + 1) - trial.burst_start) / samples_per_symbol;
      first_hit.error_hz = error * search::kTapRate / static_cast<double>(points);
      if (trial.middle) ++outcome.middle_detected;
      outcome.error_sum += error * error;
      outcome.worst_error = std::max(outcome.worst_error, std::fabs(error));
      if (trial.edge) {
        outcome.edge_error_sum += error * error;
        ++outcome.edge_detected;
      }
      for (const Request& request : lane.requests()) {
        if (request.channel == trial.channel && request.window_end == result->window_end &&
            request.scale_first != request.scale_second) {
          ++outcome.stepped;
        }
      }
      break;
    }
  }
  return outcome;
}

void report(tb::Bench& bench, const Outcome& outcome) {
  const double rms = outcome.detected ? std::sqrt(outcome.error_sum / outcome.detected) : 0.0;
  const double edge_rms =
      outcome.edge_detected ? std::sqrt(outcome.edge_error_sum / outcome.edge_detected) : 0.0;
  bench.progress("detected %d of %d bursts (%.3f); preamble starting mid-window: %d of %d",
                 outcome.detected, outcome.trials,
                 static_cast<double>(outcome.detected) / std::max(1, outcome.trials),
                 outcome.middle_detected, outcome.middle_trials);
  bench.progress("frequency error of the first hit: %.3f bin rms, worst %.3f bin; at +/-1.5 kHz "
                 "%.3f bin rms over %d bursts",
                 rms, outcome.worst_error, edge_rms, outcome.edge_detected);
  bench.progress("noise-only windows before the bursts: %d, with a detection: %d; detecting "
                 "windows with a scale step: %d; windows dropped by a restart: %d",
                 outcome.noise_windows, outcome.early, outcome.stepped, outcome.cleared);
  bench.progress("windows wholly inside the carrier: %d of %d detected, frequency error %.3f bin "
                 "rms",
                 outcome.inside_hits, outcome.inside_windows,
                 outcome.inside_hits ? std::sqrt(outcome.inside_error_sum / outcome.inside_hits)
                                     : 0.0);
  bench.progress("first hits by window start after the preamble's: before the half-overlapping "
                 "window %d, half-overlapping %d, first inside %d, second inside %d, later %d",
                 outcome.position[0], outcome.position[1], outcome.position[2],
                 outcome.position[3], outcome.position[4]);
  if (outcome.stepped_hits) {
    bench.progress("of those, %d had a scale step between the halves: frequency error %.3f bin "
                   "rms, worst %.3f bin",
                   outcome.stepped_hits,
                   std::sqrt(outcome.stepped_error_sum / outcome.stepped_hits),
                   outcome.stepped_worst);
  }
}

// Detection probability and frequency error at Es/N0 = 3 dB, at 62.5 symbols/s unless given
int test_detect(Lane& lane, int rate) {
  tb::Bench& bench = lane.bench();
  const int per_channel = static_cast<int>(tb::plusarg(lane.context(), "trials", 8));
  const Outcome outcome = run_trials(lane, rate, 3.0, per_channel, 0.25);
  report(bench, outcome);
  const double probability = static_cast<double>(outcome.detected) / std::max(1, outcome.trials);
  const double rms = outcome.detected ? std::sqrt(outcome.error_sum / outcome.detected) : 1.0;
  const double edge_rms =
      outcome.edge_detected ? std::sqrt(outcome.edge_error_sum / outcome.edge_detected) : 1.0;
  if (probability < 0.9) bench.error("detection probability %.3f, target at least 0.9", probability);
  if (rms > 0.25) bench.error("frequency error %.3f bin rms, target at most 0.25", rms);
  if (edge_rms > 0.25) {
    bench.error("frequency error at +/-1.5 kHz %.3f bin rms, target at most 0.25", edge_rms);
  }
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Strong bursts that step the quantizer scale inside the windows that see them
int test_agc(Lane& lane) {
  tb::Bench& bench = lane.bench();
  const Outcome outcome = run_trials(lane, 1, 30.0, 2, 0.0);
  report(bench, outcome);
  if (outcome.detected != outcome.trials) {
    bench.error("strong bursts: %d of %d detected", outcome.detected, outcome.trials);
  }
  if (outcome.stepped_hits == 0) {
    bench.error("no window inside a carrier had a scale step");
  } else {
    const double rms = std::sqrt(outcome.stepped_error_sum / outcome.stepped_hits);
    if (rms > 0.05) {
      bench.error("frequency error %.3f bin rms on windows with a scale step, limit 0.05", rms);
    }
  }
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Frequency error of the first hit of strong bursts, whose preamble crosses the threshold early
int test_strong(Lane& lane) {
  tb::Bench& bench = lane.bench();
  const int per_channel = static_cast<int>(tb::plusarg(lane.context(), "trials", 3));
  const double levels[3] = {20.0, 25.0, 30.0};
  double sum = 0.0;
  int detected = 0;
  for (double esn0_db : levels) {
    const Outcome outcome = run_trials(lane, 1, esn0_db, per_channel, 0.25);
    report(bench, outcome);
    const double rms = outcome.detected ? std::sqrt(outcome.error_sum / outcome.detected) : 1.0;
    if (outcome.detected != outcome.trials) {
      bench.error("%.0f dB: %d of %d bursts detected", esn0_db, outcome.detected, outcome.trials);
    }
    if (rms > 0.25) {
      bench.error("%.0f dB: frequency error %.3f bin rms, target at most 0.25", esn0_db, rms);
    }
    sum += outcome.error_sum;
    detected += outcome.detected;
  }
  const double rms = detected ? std::sqrt(sum / detected) : 1.0;
  bench.progress("strong: frequency error of the first hit %.3f bin rms over %d bursts at 20, 25 "
                 "and 30 dB (target at most 0.25)", rms, detected);
  if (detected < 200) bench.error("strong: only %d bursts detected, at least 200 needed", detected);
  if (rms > 0.25) bench.error("strong: frequency error %.3f bin rms, target at most 0.25", rms);
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Every symbol rate at Es/N0 = 6 dB: window schedule, restarts, detection and interpolation
int test_rates(Lane& lane) {
  tb::Bench& bench = lane.bench();
  for (int rate = 0; rate < 6; ++rate) {
    const Outcome outcome = run_trials(lane, rate, 6.0, rate < 2 ? 1 : 2, 0.25);
    report(bench, outcome);
    const double probability =
        static_cast<double>(outcome.detected) / std::max(1, outcome.trials);
    const double rms = outcome.inside_hits
                           ? std::sqrt(outcome.inside_error_sum / outcome.inside_hits)
                           : 1.0;
    if (probability < 0.9) {
      bench.error("rate %d: detection probability %.3f, target at least 0.9", rate, probability);
    }
    if (rms > 0.25) {
      bench.error("rate %d: frequency error %.3f bin rms inside the carrier, limit 0.25", rate,
                  rms);
    }
  }
  bench.expect(lane.missed(), 0, "missed windows");
  bench.progress("restarts: %d clears sent", lane.clears());

  // Reset with every channel searching and jobs in flight, then carry on at once
  bench.progress("reset: 32 channels searching 128-point windows");
  for (int index = 0; index < kChannels; ++index) {
    lane.channel(index).rate = 5;
    lane.channel(index).threshold = threshold_for(5);
    lane.search(index);
  }
  lane.run_frames(1000);
  lane.run_cycles(17);
  const size_t before = lane.results().size();
  lane.reset_now(20);
  const uint64_t resumed = lane.frame();
  lane.run_frames(1200);
  for (int index = 0; index < kChannels; ++index) lane.leave(index);
  lane.run_frames(kHitApplyFrames + 8);
  const uint64_t stop = resumed + 1200;
  for (int index = 0; index < kChannels; ++index) {
    // The channel's first slot after the reset is its first settling sample
    const uint64_t first = resumed;
    std::vector<const Result*> after;
    for (const Result* result : results_of(lane, index, 0, stop)) {
      if (result >= &lane.results()[before]) after.push_back(result);
    }
    check_schedule(lane, index, first, stop, false, after);
  }
  bench.progress("reset: %zu results after it, every window on the schedule from the reset",
                 lane.results().size() - before);
  return bench.finish();
}


// Windows whose peak exceeds each threshold times their floor, as the hit test compares them.
// A spread peak that the FFT holds back still counts here.
void report_ratios(tb::Bench& bench, const char* label, const std::vector<const Result*>& results) {
  const double thresholds[] = {6.0, 7.0, 8.0, 9.0, 10.0, 12.0, 14.0, 16.0, 18.0, 20.0, 24.0};
  std::string line;
  for (double threshold : thresholds) {
    int over = 0;
    for (const Result* result : results) {
      if (result->floor_level != 0 &&
          static_cast<double>(result->peak) > threshold * static_cast<double>(result->floor_level)) {
        ++over;
      }
    }
    char item[64];
    std::snprintf(item, sizeof item, " %.0f: %d (%.1e)", threshold, over,
                  static_cast<double>(over) / std::max<size_t>(1, results.size()));
    line += item;
  }
  bench.progress("%s: windows over the threshold among %zu, by threshold:%s", label,
                 results.size(), line.c_str());
}

// Bursts whose windows reach each threshold times their floor, without the FFT's holding of a
// spread peak, as an estimate of the detection probability at other thresholds
void report_detection_ratios(tb::Bench& bench, const Outcome& outcome) {
  const double thresholds[] = {6.0, 7.0, 8.0, 9.0, 10.0, 12.0, 14.0, 16.0, 18.0, 20.0, 24.0};
  std::string line;
  for (double threshold : thresholds) {
    const long over = std::count_if(outcome.best_ratio.begin(), outcome.best_ratio.end(),
                                    [threshold](double ratio) { return ratio > threshold; });
    char item[48];
    std::snprintf(item, sizeof item, " %.0f: %.3f", threshold,
                  static_cast<double>(over) / std::max<size_t>(1, outcome.best_ratio.size()));
    line += item;
  }
  bench.progress("bursts with a window over the threshold, by threshold:%s", line.c_str());
}

// Lane fields of the requests and results of combined channels. With both lanes weighted the
// shift between them must be the floors' ratio in powers of two, within one.
int check_lane_fields(Lane& lane, const char* label, int first, int last, uint64_t from,
                      uint64_t until, bool present, int weighted, double log2_ratio = 0.0) {
  tb::Bench& bench = lane.bench();
  int requests = 0, results = 0, faults = 0;
  for (const Request& request : lane.requests()) {
    if (request.channel < first || request.channel > last || request.window_end < from ||
        request.window_end >= until) {
      continue;
    }
    ++requests;
    if (!request.combined || request.lane1_present != present) {
      if (++faults <= 5) {
        bench.error("%s: channel %d window ending at frame %llu: combined %d, lane1_present %d, "
                    "expected 1 and %d", label, request.channel,
                    (unsigned long long)request.window_end, request.combined,
                    request.lane1_present, present);
      }
    }
  }
  for (const Result& result : lane.results()) {
    if (result.channel < first || result.channel > last || result.window_end < from ||
        result.window_end >= until) {
      continue;
    }
    ++results;
    bool good = result.lane_weighted == weighted;
    if (good && weighted == kLaneZero) good = result.lane_shift[0] == 0;
    if (good && weighted == kBothLanes) {
      const int shift = result.lane_shift[1] - result.lane_shift[0];
      good = std::min(result.lane_shift[0], result.lane_shift[1]) == 0 &&
             std::fabs(shift - log2_ratio) <= 1.0;
    }
    if (!good && ++faults <= 5) {
      bench.error("%s: channel %d window ending at frame %llu: lane_weighted %d, shifts %d and %d, "
                  "expected weights %d and a shift near %.1f", label, result.channel,
                  (unsigned long long)result.window_end, result.lane_weighted,
                  result.lane_shift[0], result.lane_shift[1], weighted, log2_ratio);
    }
  }
  bench.progress("%s: %d requests and %d results of combined channels, %d with other lane fields",
                 label, requests, results, faults);
  if (faults > 5) bench.error("%s: %d lane field faults in all", label, faults);
  if (requests == 0 || results == 0) bench.error("%s: no window was checked", label);
  return faults;
}

// Noise-only windows on every channel from now, until the target count is answered
std::vector<const Result*> run_noise(Lane& lane, const Antennas& antennas, uint64_t target,
                                     const char* label) {
  tb::Bench& bench = lane.bench();
  wr::Rng rng(bench.seed() + 11);
  const int rate = 1;
  const int threshold = antennas.threshold >= 0 ? antennas.threshold : threshold_for(rate);
  const uint64_t begin = lane.frame();
  const size_t base = lane.results().size();
  std::vector<uint64_t> start(kChannels);
  for (int index = 0; index < kChannels; ++index) {
    Channel& chan = lane.channel(index);
    chan.rate = rate;
    chan.threshold = threshold;
    chan.antenna = antennas.combined ? kAntennaCombined : kAntennaA;
    chan.b_present = antennas.b_present;
    chan.source_b->set_noise(kNoiseRms * std::pow(10.0, antennas.b_level_db / 20.0));
    lane.leave(index);
    start[index] = begin + 1 + static_cast<uint64_t>(rng.range(0, 1023));
  }
  bench.progress("%s: %llu noise-only windows of 2048 points over 32 channels, threshold %d/256, "
                 "antenna B %s, its noise %+.1f dB against A's", label, (unsigned long long)target,
                 threshold, antennas.b_present ? "present" : "absent", antennas.b_level_db);
  uint64_t next_report = 250;
  auto hook = [&](uint64_t frame) {
    for (int index = 0; index < kChannels; ++index) {
      if (frame == start[index]) lane.search(index);
    }
    if (lane.results().size() - base >= next_report) {
      bench.progress("%s: %zu windows, %lld detections", label, lane.results().size() - base,
                     (long long)std::count_if(lane.results().begin() + base, lane.results().end(),
                                              [](const Result& r) { return r.hit; }));
      next_report += 250;
    }
  };
  while (lane.results().size() - base < target && bench.running()) lane.run_frames(256, hook);
  const uint64_t stop = lane.frame();
  for (int index = 0; index < kChannels; ++index) lane.leave(index);
  lane.run_frames(kHitApplyFrames + 8);

  std::vector<const Result*> noise;
  for (int index = 0; index < kChannels; ++index) {
    const auto answered = results_of(lane, index, begin, stop + 1);
    check_schedule(lane, index, start[index], stop, false, answered);
    for (const Result* result : answered) {
      if (result->window_end < stop) noise.push_back(result);
    }
  }
  const long hits = std::count_if(noise.begin(), noise.end(), [](const Result* r) { return r->hit; });
  const double rate_seen = noise.empty() ? 1.0 : static_cast<double>(hits) / noise.size();
  bench.progress("%s: %ld detections in %zu noise-only windows, %.2e a window (target at most "
                 "1e-3)", label, hits, noise.size(), rate_seen);
  if (noise.size() < target) bench.error("%s: only %zu windows", label, noise.size());
  if (rate_seen > 1e-3) {
    bench.error("%s: %.2e false detections a window, target at most 1e-3", label, rate_seen);
  }
  if (antennas.combined) {
    check_lane_fields(lane, label, 0, kChannels - 1, begin, stop, antennas.b_present,
                      antennas.b_present ? kBothLanes : kLaneZero, antennas.b_level_db / 3.0103);
  }
  return noise;
}

// Mean floor of combined noise-only windows, which the record gives as 4,096 a weighted lane
void check_floor(tb::Bench& bench, const char* label, const std::vector<const Result*>& noise,
                 int lanes) {
  double sum = 0.0;
  for (const Result* result : noise) sum += result->floor_level;
  const double mean = noise.empty() ? 0.0 : sum / noise.size();
  const double expected = 4096.0 * lanes;
  bench.progress("%s: mean floor %.0f over %zu noise-only windows (near %.0f with %d lane%s)",
                 label, mean, noise.size(), expected, lanes, lanes > 1 ? "s" : "");
  if (std::fabs(mean - expected) > 0.1 * expected) {
    bench.error("%s: mean floor %.0f, more than 10%% from %.0f", label, mean, expected);
  }
}

int combined_threshold(Lane& lane) {
  return static_cast<int>(tb::plusarg(lane.context(), "threshold", kCombinedThreshold));
}

// Both antennas noise only, at the combined threshold
int test_combined_false(Lane& lane) {
  tb::Bench& bench = lane.bench();
  Antennas antennas;
  antennas.combined = true;
  antennas.threshold = combined_threshold(lane);
  const uint64_t target = tb::plusarg(lane.context(), "windows", 2000);
  const auto noise = run_noise(lane, antennas, target, "combined false");
  check_floor(bench, "combined false", noise, 2);
  report_ratios(bench, "combined false", noise);
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Bursts at 1.5 dB on each antenna, independent noise and phases
int test_combined_detect(Lane& lane) {
  tb::Bench& bench = lane.bench();
  const int per_channel = static_cast<int>(tb::plusarg(lane.context(), "trials", 8));
  Antennas antennas;
  antennas.combined = true;
  antennas.esn0_b_db = 1.5;
  antennas.threshold = combined_threshold(lane);
  const uint64_t begin = lane.frame();
  const Outcome outcome = run_trials(lane, 1, 1.5, per_channel, 0.25, antennas);
  report(bench, outcome);
  report_detection_ratios(bench, outcome);
  const double probability = static_cast<double>(outcome.detected) / std::max(1, outcome.trials);
  const double rms = outcome.detected ? std::sqrt(outcome.error_sum / outcome.detected) : 1.0;
  const double edge_rms =
      outcome.edge_detected ? std::sqrt(outcome.edge_error_sum / outcome.edge_detected) : 1.0;
  if (probability < 0.9) bench.error("detection probability %.3f, target at least 0.9", probability);
  if (rms > 0.25) bench.error("frequency error %.3f bin rms, target at most 0.25", rms);
  if (edge_rms > 0.25) {
    bench.error("frequency error at +/-1.5 kHz %.3f bin rms, target at most 0.25", edge_rms);
  }
  check_lane_fields(lane, "combined detect", 0, kChannels - 1, begin, lane.frame(), true,
                    kBothLanes);
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Antenna B noise only with its gain 13 dB above A's, and A's bursts at 3 dB
int test_combined_dead(Lane& lane) {
  tb::Bench& bench = lane.bench();
  const int per_channel = static_cast<int>(tb::plusarg(lane.context(), "trials", 8));
  const uint64_t target = tb::plusarg(lane.context(), "windows", 2000);
  Antennas antennas;
  antennas.combined = true;
  antennas.b_burst = false;
  antennas.b_level_db = 13.0;
  antennas.threshold = combined_threshold(lane);
  const uint64_t begin = lane.frame();
  const Outcome outcome = run_trials(lane, 1, 3.0, per_channel, 0.25, antennas);
  report(bench, outcome);
  report_detection_ratios(bench, outcome);
  const double probability = static_cast<double>(outcome.detected) / std::max(1, outcome.trials);
  const double rms = outcome.detected ? std::sqrt(outcome.error_sum / outcome.detected) : 1.0;
  if (probability < 0.9) bench.error("detection probability %.3f, target at least 0.9", probability);
  if (rms > 0.25) bench.error("frequency error %.3f bin rms, target at most 0.25", rms);
  check_lane_fields(lane, "combined dead", 0, kChannels - 1, begin, lane.frame(), true, kBothLanes,
                    13.0 / 3.0103);
  const auto noise = run_noise(lane, antennas, target, "combined dead, noise only");
  report_ratios(bench, "combined dead, noise only", noise);
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Channels 0 to 15 in the A setting and channels 16 to 31 combined, each pair on the same
// antenna A samples, so that the combined channel without B must answer as its twin does
constexpr int kTwins = kChannels / 2;

struct TwinTally {
  int windows = 0;
  int unmatched = 0;
  int hit_mismatches = 0;
  int word_mismatches = 0;
  int hits = 0;
  double worst_bins = 0.0;
};

void compare_twins(Lane& lane, uint64_t from, uint64_t until, int log2_points, TwinTally& tally) {
  int shown = 0;
  auto show = [&](const Result* twin, const Result* result) {
    if (++shown > 5) return;
    lane.bench().progress("twins %d and %d, window ending at frame %llu: hit %d and %d, %.3f and "
                          "%.3f bins, peak over floor %.1f and %.1f", twin->channel, result->channel,
                          (unsigned long long)result->window_end, twin->hit, result->hit,
                          result_bins(*twin, log2_points), result_bins(*result, log2_points),
                          twin->floor_level ? double(twin->peak) / twin->floor_level : 0.0,
                          result->floor_level ? double(result->peak) / result->floor_level : 0.0);
  };
  for (int index = 0; index < kTwins; ++index) {
    const auto alone = results_of(lane, index, from, until);
    const auto combined = results_of(lane, index + kTwins, from, until);
    size_t k = 0;
    for (const Result* result : combined) {
      while (k < alone.size() && alone[k]->window_end < result->window_end) ++k;
      if (k == alone.size() || alone[k]->window_end != result->window_end) {
        ++tally.unmatched;
        continue;
      }
      const Result* twin = alone[k];
      ++tally.windows;
      if (twin->hit != result->hit) {
        ++tally.hit_mismatches;
        show(twin, result);
        continue;
      }
      if (result->hit) ++tally.hits;
      const double bins = std::fabs(result_bins(*result, log2_points) - result_bins(*twin, log2_points));
      tally.worst_bins = std::max(tally.worst_bins, bins);
      if (bins > 0.05) {
        ++tally.word_mismatches;
        show(twin, result);
      }
    }
  }
}

void check_twins(tb::Bench& bench, const char* label, const TwinTally& tally) {
  bench.progress("%s: %d windows compared with the A-setting twin: %d with another hit decision, "
                 "%d with the peak frequency more than 0.05 bin away (worst %.3f bin), %d "
                 "without a twin; %d hits in both",
                 label, tally.windows, tally.hit_mismatches, tally.word_mismatches,
                 tally.worst_bins, tally.unmatched, tally.hits);
  const int allowed = tally.windows / 100;
  if (tally.windows == 0) bench.error("%s: no window compared", label);
  if (tally.unmatched != 0) bench.error("%s: %d windows without a twin", label, tally.unmatched);
  if (tally.hit_mismatches > allowed || tally.word_mismatches > allowed) {
    bench.error("%s: %d hit and %d frequency mismatches, at most %d each (1 %%)", label,
                tally.hit_mismatches, tally.word_mismatches, allowed);
  }
}

// Give each twin pair one stream of antenna A samples
void pair_sources(Lane& lane) {
  for (int index = 0; index < kTwins; ++index) {
    const uint64_t seed = lane.bench().seed() * 1000 + 700 + index;
    lane.channel(index).source.reset(new search::TapSource(seed, kNoiseRms));
    lane.channel(index + kTwins).source.reset(new search::TapSource(seed, kNoiseRms));
    lane.channel(index).antenna = kAntennaA;
    lane.channel(index + kTwins).antenna = kAntennaCombined;
  }
}

// Bursts at 3 dB on both twins of every pair at once; returns the bursts that each twin found
void run_twin_trials(Lane& lane, int trials_per_pair, int threshold, int& bursts,
                     int& found_alone, int& found_combined) {
  tb::Bench& bench = lane.bench();
  wr::Rng rng(bench.seed() * 13 + lane.frame());
  const int log2_points = window_log2(1);
  const uint64_t points = 1ULL << log2_points;
  const double burst_length = kBurstSymbols * search::kTapRate / symbol_rate(1);
  struct Twin {
    int index = 0;
    uint64_t restart = 0;
    uint64_t end = 0;
    double start = 0.0;
  };
  std::vector<Twin> trials;
  std::vector<int> remaining(kTwins, trials_per_pair);
  std::vector<uint64_t> trial_end(kTwins, lane.frame());
  for (int index = 0; index < kChannels; ++index) {
    lane.channel(index).rate = 1;
    lane.channel(index).threshold = threshold;
    lane.leave(index);
  }
  bool active = true;
  while (active && bench.running()) {
    lane.run_frames(64, [&](uint64_t frame) {
      active = false;
      for (int index = 0; index < kTwins; ++index) {
        if (frame >= trial_end[index] && remaining[index] > 0) {
          Twin trial;
          trial.index = index;
          trial.restart = frame;
          trial.start = static_cast<double>(frame + kSettleSamples + points) +
                        rng.uniform(0.0, static_cast<double>(points / 2));
          trial.end = static_cast<uint64_t>(std::ceil(trial.start + burst_length)) + points / 2;
          search::TapBurst burst;
          burst.start = trial.start;
          burst.symbol_rate = symbol_rate(1);
          burst.esn0_db = 3.0;
          burst.carrier_hz = rng.uniform(-1500.0, 1500.0);
          burst.phase = rng.uniform(0.0, 6.283185307179586);
          burst.bits = search::burst_symbols(rng, 8);
          burst.bits.resize(kBurstSymbols);
          lane.channel(index).source->add_burst(burst);
          lane.channel(index + kTwins).source->add_burst(burst);
          lane.search(index);
          lane.search(index + kTwins);
          trial_end[index] = trial.end;
          trials.push_back(trial);
          --remaining[index];
        }
        if (frame < trial_end[index] || remaining[index] > 0) active = true;
        if (frame >= trial_end[index] && remaining[index] == 0) {
          lane.leave(index);
          lane.leave(index + kTwins);
        }
      }
    });
  }
  lane.run_frames(kHitApplyFrames + 8);

  // Count a burst as found by a twin when a window that reaches the burst is a hit
  auto found = [&](int channel, const Twin& trial) {
    for (const Result* result : results_of(lane, channel, trial.restart, trial.end)) {
      if (result->hit && static_cast<double>(result->window_end) >= trial.start) return true;
    }
    return false;
  };
  bursts = static_cast<int>(trials.size());
  found_alone = 0;
  found_combined = 0;
  for (const Twin& trial : trials) {
    if (found(trial.index, trial)) ++found_alone;
    if (found(trial.index + kTwins, trial)) ++found_combined;
  }
}

// Antenna B absent, all zeros or stopped: the combined channel must search as with A alone
int test_combined_absent(Lane& lane) {
  tb::Bench& bench = lane.bench();
  const int threshold = combined_threshold(lane);
  const int trials = static_cast<int>(tb::plusarg(lane.context(), "trials", 4));
  const int log2_points = window_log2(1);
  pair_sources(lane);

  // Put a strong carrier on lane 1 while lane1_valid is clear, where it must add nothing
  bench.progress("absent: lane1_valid clear on the combined channels, a 20 dB carrier on lane 1");
  for (int index = kTwins; index < kChannels; ++index) {
    Channel& chan = lane.channel(index);
    chan.b_present = false;
    search::TapBurst carrier;
    carrier.start = static_cast<double>(lane.frame());
    carrier.esn0_db = 20.0;
    carrier.carrier_hz = 500.0;
    carrier.bits.assign(static_cast<size_t>(1) << 20, 0);
    chan.source_b->add_burst(carrier);
  }
  uint64_t begin = lane.frame();
  int bursts = 0, found_alone = 0, found_combined = 0;
  run_twin_trials(lane, trials, threshold, bursts, found_alone, found_combined);
  check_lane_fields(lane, "absent", kTwins, kChannels - 1, begin, lane.frame(), false, kLaneZero);
  TwinTally absent;
  compare_twins(lane, begin, lane.frame(), log2_points, absent);
  check_twins(bench, "absent", absent);
  bench.progress("absent: bursts at 3 dB found by %d of %d A-setting and %d of %d combined "
                 "channels", found_alone, bursts, found_combined, bursts);
  if (found_combined < 0.9 * bursts) {
    bench.error("absent: %d of %d bursts found, target at least 0.9", found_combined, bursts);
  }

  // Give lane 1 zeros with lane1_valid set
  bench.progress("zeros: lane1_valid set on the combined channels, lane 1 all zeros");
  for (int index = kTwins; index < kChannels; ++index) {
    lane.channel(index).b_present = true;
    lane.channel(index).source_b.reset(new search::TapSource(1, 0.0));
  }
  begin = lane.frame();
  run_twin_trials(lane, trials, threshold, bursts, found_alone, found_combined);
  check_lane_fields(lane, "zeros", kTwins, kChannels - 1, begin, lane.frame(), true, kLaneZero);
  TwinTally zeros;
  compare_twins(lane, begin, lane.frame(), log2_points, zeros);
  check_twins(bench, "zeros", zeros);
  bench.progress("zeros: bursts at 3 dB found by %d of %d A-setting and %d of %d combined "
                 "channels", found_alone, bursts, found_combined, bursts);
  if (found_combined < 0.9 * bursts) {
    bench.error("zeros: %d of %d bursts found, target at least 0.9", found_combined, bursts);
  }

  // Stop antenna B in the middle of a noise-only search
  const uint64_t hops = tb::plusarg(lane.context(), "hops", 16);
  const uint64_t points = 1ULL << log2_points;
  bench.progress("stopped: antenna B's noise on lane 1 for %llu hops, then lane1_valid clear",
                 (unsigned long long)hops);
  for (int index = kTwins; index < kChannels; ++index) {
    lane.channel(index).source_b.reset(
        new search::TapSource(bench.seed() * 1000 + 900 + index, kNoiseRms));
  }
  begin = lane.frame();
  for (int index = 0; index < kChannels; ++index) lane.search(index);
  lane.run_frames(1);
  const uint64_t stop = begin + kSettleSamples + points + hops * (points / 2);
  lane.run_frames(stop - lane.frame());
  for (int index = kTwins; index < kChannels; ++index) lane.channel(index).b_present = false;
  lane.run_frames(points + hops * (points / 2));
  const uint64_t end = lane.frame();
  for (int index = 0; index < kChannels; ++index) lane.leave(index);
  lane.run_frames(kHitApplyFrames + 8);
  check_lane_fields(lane, "stopped, before", kTwins, kChannels - 1, begin, stop, true, kBothLanes);
  check_lane_fields(lane, "stopped, after", kTwins, kChannels - 1, stop, end, false, kLaneZero);
  TwinTally stopped;
  compare_twins(lane, stop + points, end, log2_points, stopped);
  check_twins(bench, "stopped", stopped);

  // Measure false detections of combined channels with B absent, at the combined threshold
  Antennas absent_b;
  absent_b.combined = true;
  absent_b.b_present = false;
  absent_b.threshold = threshold;
  const uint64_t target = tb::plusarg(lane.context(), "windows", 2000);
  const auto noise = run_noise(lane, absent_b, target, "absent, noise only");
  check_floor(bench, "absent, noise only", noise, 1);
  report_ratios(bench, "absent, noise only", noise);
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Antennas 13 dB apart, every channel adopted from the A setting to the B setting and back. Each
// adoption restarts the search, and a burst at 3 dB on the adopted antenna begins within the first
// window after it, so that the first windows over the carrier are quantised while the scale finds
// the new antenna's level. Channels 0 to 15 have the stronger B and channels 16 to 31 the stronger
// A.
int test_antenna_switch(Lane& lane) {
  tb::Bench& bench = lane.bench();
  const int rate = 1;
  const int per_channel = static_cast<int>(tb::plusarg(lane.context(), "trials", 2));
  const double apart_db = 13.0;
  const int log2_points = window_log2(rate);
  const uint64_t points = 1ULL << log2_points;
  const double samples_per_symbol = search::kTapRate / symbol_rate(rate);
  const double burst_length = kBurstSymbols * samples_per_symbol;
  wr::Rng rng(bench.seed() * 11 + 5);
  const double strong = kNoiseRms * std::pow(10.0, apart_db / 20.0);
  for (int index = 0; index < kChannels; ++index) {
    Channel& chan = lane.channel(index);
    chan.rate = rate;
    chan.threshold = threshold_for(rate);
    chan.antenna = kAntennaA;
    chan.source->set_noise(index < kChannels / 2 ? kNoiseRms : strong);
    chan.source_b->set_noise(index < kChannels / 2 ? strong : kNoiseRms);
    lane.search(index);
  }
  bench.progress("antenna switch: %d adoptions a channel, antennas %.0f dB apart, bursts at 3 dB "
                 "from the first window after each adoption", per_channel, apart_db);

  // Settle every channel's scale on antenna A first
  lane.run_frames(kSettleSamples + 4 * points);
  struct Switch {
    int channel = 0;
    int antenna = 0;
    uint64_t restart = 0;
    uint64_t end = 0;
    double start = 0.0;
    double carrier_hz = 0.0;
  };
  std::vector<Switch> switches;
  std::vector<int> remaining(kChannels, per_channel);
  std::vector<uint64_t> ends(kChannels, lane.frame());
  bool active = true;
  while (active && bench.running()) {
    lane.run_frames(64, [&](uint64_t frame) {
      active = false;
      for (int index = 0; index < kChannels; ++index) {
        Channel& chan = lane.channel(index);
        if (frame >= ends[index] && remaining[index] > 0) {
          Switch item;
          item.channel = index;
          item.antenna = chan.antenna == kAntennaA ? kAntennaB : kAntennaA;
          item.restart = frame;
          item.start = static_cast<double>(frame + kSettleSamples) +
                       rng.uniform(0.0, static_cast<double>(points / 2));
          item.end = static_cast<uint64_t>(std::ceil(item.start + burst_length)) + points / 2;
          item.carrier_hz = rng.uniform(-1500.0, 1500.0);
          search::TapBurst burst;
          burst.start = item.start;
          burst.symbol_rate = symbol_rate(rate);
          burst.esn0_db = 3.0;
          burst.carrier_hz = item.carrier_hz;
          burst.phase = rng.uniform(0.0, 6.283185307179586);
          burst.bits = search::burst_symbols(rng, 8);
          burst.bits.resize(kBurstSymbols);
          (item.antenna == kAntennaB ? chan.source_b : chan.source)->add_burst(burst);
          chan.antenna = item.antenna;
          chan.epoch += 1;
          lane.search(index);
          ends[index] = item.end;
          switches.push_back(item);
          --remaining[index];
        }
        if (frame < ends[index] || remaining[index] > 0) active = true;
      }
    });
  }
  for (int index = 0; index < kChannels; ++index) lane.leave(index);
  lane.run_frames(kHitApplyFrames + 8);

  // First hit of each burst, and the scales of the first windows after each adoption
  int detected[2][2] = {};
  int trials[2][2] = {};
  double error_sum = 0.0;
  int first_scales[2][2][8] = {};
  for (const Switch& item : switches) {
    const int stronger = (item.channel < kChannels / 2) == (item.antenna == kAntennaB) ? 1 : 0;
    const int to_b = item.antenna == kAntennaB ? 1 : 0;
    ++trials[to_b][stronger];
    const auto answered = results_of(lane, item.channel, item.restart, item.end);
    check_schedule(lane, item.channel, item.restart, item.end, true, answered);
    for (const Request& request : lane.requests()) {
      if (request.channel == item.channel && request.window_end == window_end(item.restart, log2_points, 0)) {
        ++first_scales[to_b][stronger][request.scale_first & 7];
      }
    }
    const double truth = item.carrier_hz * static_cast<double>(points) / search::kTapRate;
    for (const Result* result : answered) {
      if (!result->hit) continue;
      if (static_cast<double>(result->window_end) < item.start) {
        bench.progress("channel %d: hit on a window before the burst", item.channel);
        break;
      }
      ++detected[to_b][stronger];
      const double error = result_bins(*result, log2_points) - truth;
      error_sum += error * error;
      break;
    }
  }
  int total = 0;
  int found = 0;
  for (int to_b = 0; to_b < 2; ++to_b) {
    for (int stronger = 0; stronger < 2; ++stronger) {
      total += trials[to_b][stronger];
      found += detected[to_b][stronger];
      std::string scales;
      for (int scale = 0; scale < 8; ++scale) {
        if (first_scales[to_b][stronger][scale]) {
          scales += " " + std::to_string(first_scales[to_b][stronger][scale]) + " at " +
                    std::to_string(scale);
        }
      }
      bench.progress("adopting %s, %s by %.0f dB: %d of %d bursts detected; first window's older "
                     "half at scale:%s", to_b ? "B" : "A", stronger ? "stronger" : "weaker",
                     apart_db, detected[to_b][stronger], trials[to_b][stronger], scales.c_str());
    }
  }
  const double probability = static_cast<double>(found) / std::max(1, total);
  const double rms = found ? std::sqrt(error_sum / found) : 1.0;
  bench.progress("antenna switch: detected %d of %d (%.3f), frequency error %.3f bin rms", found,
                 total, probability, rms);
  if (probability < 0.9) bench.error("detection probability %.3f, target at least 0.9", probability);
  if (rms > 0.25) bench.error("frequency error %.3f bin rms, target at most 0.25", rms);
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Aided detection at Es/N0 = 1.5 dB: 62.5 symbols/s with AID_FREQ within 20 Hz and AID_RANGE 16,
// 1,000 symbols/s within 40 Hz and AID_RANGE 32
int test_aided_detect(Lane& lane, int rate) {
  tb::Bench& bench = lane.bench();
  const int per_channel = static_cast<int>(tb::plusarg(lane.context(), "trials", 8));
  Aiding aiding;
  aiding.on = true;
  aiding.offset_hz = rate >= 5 ? 40.0 : 20.0;
  aiding.range = rate >= 5 ? 32 : 16;
  const Outcome outcome = run_trials(lane, rate, 1.5, per_channel, 0.0, Antennas(), aiding);
  report(bench, outcome);
  const double probability = static_cast<double>(outcome.detected) / std::max(1, outcome.trials);
  const double rms = outcome.detected ? std::sqrt(outcome.error_sum / outcome.detected) : 1.0;
  bench.progress("aided detect: %d of %d first hits from the aided test alone", outcome.aided,
                 outcome.detected);
  if (probability < 0.9) bench.error("detection probability %.3f, target at least 0.9", probability);
  if (rms > 0.25) bench.error("frequency error %.3f bin rms, target at most 0.25", rms);
  if (outcome.aid_mismatch) {
    bench.error("%d window requests with aided fields other than the channel's",
                outcome.aid_mismatch);
  }
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

// Noise-only windows with the aided test on at AID_RANGE 32 and AID_FREQ anywhere in the range.
// The aided test alone must stay within 1e-4 a window, and both tests together within 1e-3.
int test_aided_false(Lane& lane, int rate_code, bool both) {
  tb::Bench& bench = lane.bench();
  const uint64_t target = tb::plusarg(lane.context(), "windows", both ? 2000 : 20000);
  const double aided_target = 1e-4;
  const double total_target = 1e-3;
  wr::Rng rng(bench.seed() + 11);

  // Stagger the restarts over one hop, and give each channel its own expected carrier
  std::vector<uint64_t> start(kChannels);
  const uint64_t hop = 1ULL << (window_log2(rate_code) - 1);
  for (int index = 0; index < kChannels; ++index) {
    Channel& chan = lane.channel(index);
    chan.rate = rate_code;
    chan.threshold = threshold_for(rate_code);
    chan.aid_active = true;
    chan.aid_range = 32;
    chan.aid_threshold = kAidThreshold;
    chan.aid_frequency = nco_word_of(rng.uniform(-1500.0, 1500.0));
    start[index] = static_cast<uint64_t>(rng.range(0, hop - 1));
  }
  bench.progress("aided false: %llu noise-only windows of %d points over 32 channels at %.2f "
                 "symbols/s, threshold %d/256, AID_THRESHOLD %d/256, AID_RANGE 32",
                 (unsigned long long)target, 1 << window_log2(rate_code), symbol_rate(rate_code),
                 threshold_for(rate_code), kAidThreshold);
  uint64_t next_report = 2000;
  auto hook = [&](uint64_t frame) {
    for (int index = 0; index < kChannels; ++index) {
      if (frame == start[index]) lane.search(index);
    }
    if (lane.results().size() >= next_report) {
      bench.progress("aided false: %zu windows, %lld hits",
                     lane.results().size(),
                     (long long)std::count_if(lane.results().begin(), lane.results().end(),
                                              [](const Result& r) { return r.hit; }));
      next_report += 2000;
    }
  };
  while (lane.results().size() < target && bench.running()) lane.run_frames(256, hook);

  // Stop every channel, and let the last windows finish
  const uint64_t stop = lane.frame();
  for (int index = 0; index < kChannels; ++index) lane.leave(index);
  lane.run_frames(kHitApplyFrames + 8);

  for (int index = 0; index < kChannels; ++index) {
    check_schedule(lane, index, start[index], stop, false, results_of(lane, index, 0, stop + 1));
  }
  uint64_t windows = 0, hits = 0, aided = 0, unaided_requests = 0;
  for (const Result& result : lane.results()) {
    if (result.window_end >= stop) continue;
    ++windows;
    if (result.hit) ++hits;
    if (result.aided) ++aided;
    if (result.aided && !result.hit) bench.error("channel %d: aided result without a hit",
                                                 result.channel);
  }
  for (const Request& request : lane.requests()) {
    const Channel& chan = lane.channel(request.channel);
    if (!request.aid_active || request.aid_range != 32 ||
        request.aid_frequency != chan.aid_frequency || request.aid_threshold != kAidThreshold) {
      ++unaided_requests;
    }
  }
  const double count = static_cast<double>(std::max<uint64_t>(1, windows));
  bench.progress("aided false: %llu windows, %llu hits of either test (%.2e a window, target at "
                 "most %.0e), %llu from the aided test alone (%.2e a window, target at most %.0e)",
                 (unsigned long long)windows, (unsigned long long)hits, hits / count, total_target,
                 (unsigned long long)aided, aided / count, aided_target);
  bench.progress("aided false: FFT clock enabled in %.1f%% of the cycles", 100.0 * lane.gate_share());
  bench.expect(lane.missed(), 0, "missed windows");
  if (unaided_requests) {
    bench.error("%llu window requests without the channel's aided fields",
                (unsigned long long)unaided_requests);
  }
  if (windows < target) bench.error("aided false: only %llu windows", (unsigned long long)windows);
  if (!both && aided / count > aided_target) {
    bench.error("aided false: %.2e aided detections a window, target at most %.0e",
                aided / count, aided_target);
  }
  if (hits / count > total_target) {
    bench.error("aided false: %.2e detections a window, target at most %.0e", hits / count,
                total_target);
  }
  return bench.finish();
}

// First hits of aided bursts at Es/N0 = 2 dB and 62.5 symbols/s, written for the lane harness's
// decode test (aided_hits.txt: found, aided, window end in burst symbols, frequency error in Hz)
int test_aided_hits(Lane& lane) {
  tb::Bench& bench = lane.bench();
  const int per_channel = static_cast<int>(tb::plusarg(lane.context(), "trials", 6));
  Aiding aiding;
  aiding.on = true;
  aiding.offset_hz = 20.0;
  aiding.range = 16;
  const Outcome outcome = run_trials(lane, 1, 2.0, per_channel, 0.0, Antennas(), aiding);
  report(bench, outcome);
  FILE* file = std::fopen("aided_hits.txt", "w");
  if (!file) {
    bench.error("cannot write aided_hits.txt");
    return bench.finish();
  }
  for (const Outcome::FirstHit& hit : outcome.first_hits) {
    std::fprintf(file, "%d %d %.4f %.3f\n", hit.found ? 1 : 0, hit.aided ? 1 : 0,
                 hit.window_end_symbols, hit.error_hz);
  }
  std::fclose(file);
  bench.progress("aided hits: %zu bursts written, %d detected, %d by the aided test alone",
                 outcome.first_hits.size(), outcome.detected, outcome.aided);
  if (outcome.aid_mismatch) {
    bench.error("%d window requests with aided fields other than the channel's",
                outcome.aid_mismatch);
  }
  bench.expect(lane.missed(), 0, "missed windows");
  return bench.finish();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("test=");
  std::string test = (match && *match) ? std::string(match).substr(6) : std::string("detect");
  const std::string name = "search_" + test;
  Lane lane(context.get(), name.c_str(), tb::plusarg(context.get(), "max_cycles", 400000000ULL));
  const int rate = static_cast<int>(tb::plusarg(context.get(), "rate", 1));
  if (rate < 0 || rate > 5) {
    lane.bench().error("rate %d outside 0 to 5", rate);
    return lane.bench().finish();
  }
  if (test == "false") return test_false(lane, rate);
  if (test == "detect") return test_detect(lane, rate);
  if (test == "agc") return test_agc(lane);
  if (test == "strong") return test_strong(lane);
  if (test == "rates") return test_rates(lane);
  if (test == "combined_false") return test_combined_false(lane);
  if (test == "combined_detect") return test_combined_detect(lane);
  if (test == "combined_dead") return test_combined_dead(lane);
  if (test == "combined_absent") return test_combined_absent(lane);
  if (test == "antenna_switch") return test_antenna_switch(lane);
  if (test == "aided_detect") return test_aided_detect(lane, rate);
  if (test == "aided_false") return test_aided_false(lane, rate, false);
  if (test == "aided_both") return test_aided_false(lane, rate, true);
  if (test == "aided_hits") return test_aided_hits(lane);
  lane.bench().error("unknown test '%s'", test.c_str());
  return lane.bench().finish();
}
