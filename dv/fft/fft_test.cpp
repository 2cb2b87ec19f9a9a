// wr_fft unit tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_fft.h"
#include "tb_util.h"
#include "wr_rng.h"

namespace {

constexpr int kChannels = 32;
constexpr int kRingWords = 768;
constexpr int kReadLatency = 2;
constexpr int kShiftBase = 3;
constexpr int kQuantLimit = 7;
constexpr int kHitApplyFrames = 512;
constexpr uint64_t kDeadlineCycles = 640000;
constexpr uint64_t kSlotCycles = 34;
constexpr double kTwoPi = 6.283185307179586476925;

struct Request {
  int channel = 0;
  int epoch = 0;
  int log2_points = 11;
  int end_word = 0;
  int scale_first = 0;
  int scale_second = 0;
  int end_frame = 0;
  uint64_t end_stamp = 0;
  int search_range = 768;
  int threshold = 0;
  bool combined = false;
  bool lane1_present = false;
  int lane1_scale_first = 0;
  int lane1_scale_second = 0;
  bool aid_active = false;
  uint32_t aid_frequency = 0;
  int aid_range = 0;
  int aid_threshold = 0;
  uint64_t posted = 0;
  int frame_gap = 0;  // frames skipped before this window in a recorded run
};

struct Result {
  int channel = 0;
  int epoch = 0;
  bool hit = false;
  uint32_t nco_word = 0;
  uint32_t peak = 0;
  uint32_t floor_level = 0;
  int exponent = 0;
  int window_frame = 0;
  uint64_t window_stamp = 0;
  int lane_weighted = 0;
  int lane_shift[2] = {0, 0};
  bool aided = false;
  uint64_t cycle = 0;
};

struct Bins {
  int channel = 0;
  int exponent = 0;
  int exponent_lane1 = 0;
  std::vector<int> re;
  std::vector<int> im;
  std::vector<int> re_lane1;
  std::vector<int> im_lane1;
};

// Quantize as the ring does: q = round(x / 2^(scale + 3)), limited to +/-7
int quantize(double value, int scale) {
  const double step = std::ldexp(1.0, scale + kShiftBase);
  const long rounded = static_cast<long>(std::floor(value / step + 0.5));
  return static_cast<int>(std::max<long>(-kQuantLimit, std::min<long>(kQuantLimit, rounded)));
}

// Window samples in tap units with the scale of each half
struct Window {
  int log2_points = 11;
  int scale_first = 2;
  int scale_second = 2;
  std::vector<int> qi;
  std::vector<int> qq;

  int points() const { return 1 << log2_points; }

  void quantize_from(const std::vector<double>& i, const std::vector<double>& q) {
    const int n = points();
    qi.assign(n, 0);
    qq.assign(n, 0);
    for (int k = 0; k < n; ++k) {
      const int scale = k < n / 2 ? scale_first : scale_second;
      qi[k] = quantize(i[k], scale);
      qq[k] = quantize(q[k], scale);
    }
  }
};

class Harness {
 public:
  Harness(VerilatedContext* context, const char* name, uint64_t watchdog)
      : context_(context), dut_(new Vtb_fft(context)), bench_(context, name, watchdog) {
    for (auto& ring : rings_) ring.assign(kRingWords, 0);
    for (auto& ring : lane1_rings_) ring.assign(kRingWords, 0);
    idle_inputs();
  }

  ~Harness() { dut_->final(); }

  tb::Bench& bench() { return bench_; }
  Vtb_fft* dut() { return dut_.get(); }
  uint64_t cycles() const { return bench_.cycles(); }
  const std::vector<Result>& results() const { return results_; }
  const std::vector<Bins>& bins() const { return bins_; }
  int missed() const { return missed_; }
  uint64_t gate_cycles() const { return gate_cycles_; }

  void idle_inputs() {
    dut_->req_valid = 0;
    dut_->clear_valid = 0;
    dut_->rd_valid = 0;
    dut_->rd_data = 0;
    dut_->rd_data_lane1 = 0;
    dut_->req_combined = 0;
    dut_->req_lane1_present = 0;
    dut_->req_lane1_scale_first = 0;
    dut_->req_lane1_scale_second = 0;
    dut_->req_aid_active = 0;
    dut_->req_aid_frequency = 0;
    dut_->req_aid_range = 0;
    dut_->req_aid_threshold = 0;
    dut_->det_ready = 1;
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    reads_[0] = reads_[1] = -1;
    for (int k = 0; k < cycles; ++k) cycle();
    dut_->rst_n = 1;
  }

  // Store a window so that it ends at the given ring word, lane 1's in its own ring
  void store(int channel, int end_word, const Window& window, int lane = 0) {
    std::vector<uint32_t>& ring = lane == 0 ? rings_[channel] : lane1_rings_[channel];
    const int words = window.points() / 4;
    for (int j = 0; j < words; ++j) {
      const int word = ((end_word - words + 1 + j) % kRingWords + kRingWords) % kRingWords;
      uint32_t value = 0;
      for (int lane = 0; lane < 4; ++lane) {
        const int k = 4 * j + lane;
        const uint32_t byte = ((window.qq[k] & 0xF) << 4) | (window.qi[k] & 0xF);
        value |= byte << (8 * lane);
      }
      ring[word] = value;
    }
  }

  void post(const Request& request) { pending_.push_back(request); }
  void clear(int channel) { clears_.push_back(channel); }
  bool posting() const { return !pending_.empty() || !clears_.empty(); }

  // One clock with the inputs of this cycle, then the outputs it produced
  void cycle() {
    const bool in_reset = dut_->rst_n == 0;
    const int answer = reads_[kReadLatency - 1];
    reads_[1] = reads_[0];
    reads_[0] = -1;
    dut_->rd_valid = answer >= 0;
    dut_->rd_data = answer >= 0 ? rings_[answer >> 10][answer & 1023] : 0;
    dut_->rd_data_lane1 = answer >= 0 ? lane1_rings_[answer >> 10][answer & 1023] : 0;

    dut_->req_valid = 0;
    if (!in_reset && !pending_.empty()) {
      const Request& request = pending_.front();
      dut_->req_valid = 1;
      dut_->req_channel = request.channel;
      dut_->req_epoch = request.epoch;
      dut_->req_log2_points = request.log2_points;
      dut_->req_end_word = request.end_word;
      dut_->req_scale_first = request.scale_first;
      dut_->req_scale_second = request.scale_second;
      dut_->req_end_frame = request.end_frame;
      dut_->req_end_stamp = request.end_stamp;
      dut_->req_search_range = request.search_range;
      dut_->req_threshold = request.threshold;
      dut_->req_combined = request.combined;
      dut_->req_lane1_present = request.lane1_present;
      dut_->req_lane1_scale_first = request.lane1_scale_first;
      dut_->req_lane1_scale_second = request.lane1_scale_second;
      dut_->req_aid_active = request.aid_active;
      dut_->req_aid_frequency = request.aid_frequency;
      dut_->req_aid_range = request.aid_range;
      dut_->req_aid_threshold = request.aid_threshold;
    }
    dut_->clear_valid = 0;
    if (!in_reset && !clears_.empty()) {
      dut_->clear_valid = 1;
      dut_->clear_channel = clears_.front();
    }

    const bool offered = dut_->req_valid && dut_->req_ready;
    const bool result_taken = dut_->det_valid && dut_->det_ready;
    if (!in_reset) capture_result(result_taken);

    tb::tick(context_, dut_.get());
    bench_.step();

    if (offered) {
      Request request = pending_.front();
      request.posted = bench_.cycles();
      accepted_.push_back(request);
      pending_.pop_front();
    }
    if (!in_reset && !clears_.empty()) clears_.pop_front();
    if (dut_->rst_n && dut_->rd_en) reads_[0] = (dut_->rd_channel << 10) | dut_->rd_word;
    if (dut_->rst_n && dut_->missed_window) ++missed_;
    if (dut_->gate_enable) ++gate_cycles_;
    capture_bin();
  }

  void run(uint64_t count) {
    for (uint64_t k = 0; k < count && bench_.running(); ++k) cycle();
  }

  // Run until the given number of results has arrived
  bool run_until_results(size_t count, uint64_t limit) {
    const uint64_t stop = bench_.cycles() + limit;
    while (results_.size() < count && bench_.running() && bench_.cycles() < stop) cycle();
    return results_.size() >= count;
  }

  const Request* accepted_for(int channel, int frame) const {
    for (auto it = accepted_.rbegin(); it != accepted_.rend(); ++it) {
      if (it->channel == channel && it->end_frame == frame) return &*it;
    }
    return nullptr;
  }

 private:
  void capture_result(bool taken) {
    if (!taken) return;
    Result result;
    result.channel = dut_->det_channel;
    result.epoch = dut_->det_epoch;
    result.hit = dut_->det_hit;
    result.nco_word = dut_->det_nco_word;
    result.peak = dut_->det_peak;
    result.floor_level = dut_->det_floor_level;
    result.exponent = dut_->det_exponent;
    result.window_frame = dut_->det_window_frame;
    result.window_stamp = dut_->det_window_stamp;
    result.lane_weighted = dut_->det_lane_weighted;
    result.lane_shift[0] = dut_->det_lane_shift & 0x1F;
    result.lane_shift[1] = (dut_->det_lane_shift >> 5) & 0x1F;
    result.aided = dut_->det_aided;
    result.cycle = bench_.cycles() + 1;
    results_.push_back(result);
  }

  void capture_bin() {
    if (!dut_->rst_n || !dut_->bin_valid) return;
    if (dut_->bin_index == 0) {
      bins_.emplace_back();
      bins_.back().channel = dut_->bin_channel;
      bins_.back().exponent = dut_->bin_exponent;
      bins_.back().exponent_lane1 = dut_->bin_exponent_lane1;
    }
    if (bins_.empty()) return;
    bins_.back().re.push_back(static_cast<int16_t>(dut_->bin_re));
    bins_.back().im.push_back(static_cast<int16_t>(dut_->bin_im));
    bins_.back().re_lane1.push_back(static_cast<int16_t>(dut_->bin_re_lane1));
    bins_.back().im_lane1.push_back(static_cast<int16_t>(dut_->bin_im_lane1));
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_fft> dut_;
  tb::Bench bench_;
  std::vector<uint32_t> rings_[kChannels];
  std::vector<uint32_t> lane1_rings_[kChannels];
  std::deque<Request> pending_;
  std::deque<int> clears_;
  std::vector<Request> accepted_;
  std::vector<Result> results_;
  std::vector<Bins> bins_;
  int reads_[kReadLatency] = {-1, -1};
  int missed_ = 0;
  uint64_t gate_cycles_ = 0;
};

// Interpolated frequency of a result, in bins
double result_bins(const Result& result, int log2_points) {
  return static_cast<double>(static_cast<int32_t>(result.nco_word)) /
         std::ldexp(1.0, 28 - log2_points);
}

// Complex tone plus white noise, in tap units
void make_signal(wr::Rng& rng, int points, double amplitude, double bins, double noise,
                 std::vector<double>& i, std::vector<double>& q) {
  i.assign(points, 0.0);
  q.assign(points, 0.0);
  const double phase = rng.uniform(0.0, kTwoPi);
  for (int k = 0; k < points; ++k) {
    const double angle = kTwoPi * bins * k / points + phase;
    i[k] = amplitude * std::cos(angle) + noise * rng.normal();
    q[k] = amplitude * std::sin(angle) + noise * rng.normal();
  }
}

// Magnitude-ratio estimate in double precision, halves taken as quantized without equalizing
double unequalized_estimate(const Window& window) {
  const int points = window.points();
  std::vector<double> power(points);
  for (int k = 0; k < points; ++k) {
    double re = 0.0, im = 0.0;
    for (int n = 0; n < points; ++n) {
      const double angle = -kTwoPi * static_cast<double>((static_cast<int64_t>(k) * n) % points) /
                           points;
      re += window.qi[n] * std::cos(angle) - window.qq[n] * std::sin(angle);
      im += window.qi[n] * std::sin(angle) + window.qq[n] * std::cos(angle);
    }
    power[k] = re * re + im * im;
  }
  const int peak = static_cast<int>(std::max_element(power.begin(), power.end()) - power.begin());
  const double centre = std::sqrt(power[peak]);
  const double left = std::sqrt(power[(peak + points - 1) % points]);
  const double right = std::sqrt(power[(peak + 1) % points]);
  const double fraction = right >= left ? right / (centre + right) : -left / (centre + left);
  return (peak < points / 2 ? peak : peak - points) + fraction;
}

// Files for the NumPy checks
class Record {
 public:
  Record() {
    windows_ = std::fopen("fft_windows.txt", "w");
    outputs_ = std::fopen("fft_outputs.txt", "w");
  }
  ~Record() {
    if (windows_) std::fclose(windows_);
    if (outputs_) std::fclose(outputs_);
  }
  bool ok() const { return windows_ && outputs_; }

  void window(int id, const Request& request, const Window& window) {
    std::fprintf(windows_, "W %d %d %d %d %d %d %d %d\n", id, request.channel,
                 window.log2_points, window.scale_first, window.scale_second,
                 request.search_range, request.threshold, request.end_frame);
    for (int k = 0; k < window.points(); ++k) {
      std::fprintf(windows_, "%d %d\n", window.qi[k], window.qq[k]);
    }
  }

  void output(int id, const Result& result, const Bins& bins) {
    std::fprintf(outputs_, "R %d %d %d %u %u %u %d %zu\n", id, result.channel, result.hit ? 1 : 0,
                 result.nco_word, result.peak, result.floor_level, result.exponent,
                 bins.re.size());
    for (size_t k = 0; k < bins.re.size(); ++k) {
      std::fprintf(outputs_, "%d %d\n", bins.re[k], bins.im[k]);
    }
  }

 private:
  FILE* windows_ = nullptr;
  FILE* outputs_ = nullptr;
};

// Run windows one at a time and record inputs, bins and results for NumPy
bool run_recorded(Harness& harness, Record& record, std::vector<std::pair<Request, Window>>& jobs) {
  int id = 0;
  int frame = 0;
  for (auto& job : jobs) {
    Request& request = job.first;
    frame += request.frame_gap;
    request.end_frame = frame++ & 0xFFFF;
    request.scale_first = job.second.scale_first;
    request.scale_second = job.second.scale_second;
    harness.store(request.channel, request.end_word, job.second);
    record.window(id, request, job.second);
    const size_t before = harness.results().size();
    harness.post(request);
    if (!harness.run_until_results(before + 1, 100000)) {
      harness.bench().error("window %d produced no result", id);
      return false;
    }
    const Result& result = harness.results().back();
    if (harness.bins().size() != harness.results().size()) {
      harness.bench().error("window %d: %zu bin blocks for %zu results", id,
                            harness.bins().size(), harness.results().size());
      return false;
    }
    harness.bench().expect(result.window_frame, request.end_frame, "result window frame");
    harness.bench().expect(result.channel, request.channel, "result channel");
    record.output(id, result, harness.bins().back());
    ++id;
  }
  return true;
}

// SQNR windows of every size: noise, tones, extremes and a scale step
int test_sqnr(Harness& harness) {
  Record record;
  if (!record.ok()) {
    harness.bench().error("cannot write the record files");
    return harness.bench().finish();
  }
  wr::Rng rng(harness.bench().seed());
  std::vector<std::pair<Request, Window>> jobs;
  for (int log2_points = 7; log2_points <= 11; ++log2_points) {
    const int points = 1 << log2_points;
    for (int kind = 0; kind < 7; ++kind) {
      Request request;
      request.channel = static_cast<int>(rng.range(0, kChannels - 1));
      request.log2_points = log2_points;
      request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
      request.threshold = 4000;
      request.search_range = 1023;
      Window window;
      window.log2_points = log2_points;
      window.scale_first = window.scale_second = 2;
      std::vector<double> i, q;
      const double unit = std::ldexp(1.0, 2 + kShiftBase);
      switch (kind) {
        case 0:  // noise filling the quantizer
          make_signal(rng, points, 0.0, 0.0, 2.5 * unit, i, q);
          break;
        case 1:  // strong tone
          make_signal(rng, points, 6.5 * unit, rng.uniform(-points / 2.0, points / 2.0), 0.0, i, q);
          break;
        case 2:  // tone in noise
          make_signal(rng, points, 1.5 * unit, rng.uniform(-points / 2.0, points / 2.0),
                      2.0 * unit, i, q);
          break;
        case 3:  // full-scale corner everywhere
          i.assign(points, 7.0 * unit);
          q.assign(points, -7.0 * unit);
          break;
        case 4:  // uniform full-scale values
          i.resize(points);
          q.resize(points);
          for (int k = 0; k < points; ++k) {
            i[k] = static_cast<double>(rng.range(-7, 7)) * unit;
            q[k] = static_cast<double>(rng.range(-7, 7)) * unit;
          }
          break;
        case 5:  // coarser first half
          window.scale_first = 3;
          make_signal(rng, points, 2.0 * unit, rng.uniform(-points / 2.0, points / 2.0),
                      2.0 * unit, i, q);
          break;
        default:  // coarser second half
          window.scale_second = 3;
          make_signal(rng, points, 2.0 * unit, rng.uniform(-points / 2.0, points / 2.0),
                      2.0 * unit, i, q);
          break;
      }
      window.quantize_from(i, q);
      jobs.emplace_back(request, window);
    }
  }
  harness.bench().progress("running %zu windows, 128 to 2,048 points", jobs.size());
  run_recorded(harness, record, jobs);
  harness.bench().progress("recorded %zu windows for the NumPy check", harness.results().size());
  return harness.bench().finish();
}

// Threshold test and interpolation against the NumPy model
int test_detect(Harness& harness) {
  Record record;
  if (!record.ok()) {
    harness.bench().error("cannot write the record files");
    return harness.bench().finish();
  }
  wr::Rng rng(harness.bench().seed() + 17);
  std::vector<std::pair<Request, Window>> jobs;
  for (int index = 0; index < 60; ++index) {
    const int log2_points = static_cast<int>(rng.range(7, 11));
    const int points = 1 << log2_points;
    Request request;
    request.channel = index % kChannels;
    request.log2_points = log2_points;
    request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
    request.search_range = static_cast<int>(rng.range(0, 1023));
    request.threshold = static_cast<int>(rng.range(1000, 9000));
    Window window;
    window.log2_points = log2_points;
    window.scale_first = window.scale_second = 2;
    const double unit = std::ldexp(1.0, 2 + kShiftBase);
    const double noise = 2.0 * unit;
    const double snr_db = rng.uniform(-5.0, 25.0);
    const double amplitude = noise * std::sqrt(2.0 * std::pow(10.0, snr_db / 10.0) / points);
    std::vector<double> i, q;
    make_signal(rng, points, amplitude, rng.uniform(-points / 2.0, points / 2.0), noise, i, q);
    window.quantize_from(i, q);
    jobs.emplace_back(request, window);
  }

  // Kept hits: a strong tone that fills only the end of a window, then later windows of the
  // same channel. A is kept, passed on once and reported by a full window; B is reported by a
  // noise-only window; C goes stale; D is reported by a weaker full window.
  auto partial = [&](int channel, double fill, double amplitude, double bins, int gap) {
    const int points = 1 << 11;
    const double unit = std::ldexp(1.0, 2 + kShiftBase);
    const double noise = 2.0 * unit;
    std::vector<double> i, q, tone_i, tone_q;
    make_signal(rng, points, 0.0, 0.0, noise, i, q);
    make_signal(rng, points, amplitude * noise, bins, 0.0, tone_i, tone_q);
    const int first = points - static_cast<int>(fill * points);
    for (int k = std::max(0, first); k < points; ++k) {
      i[k] += tone_i[k];
      q[k] += tone_q[k];
    }
    Request request;
    request.channel = channel;
    request.log2_points = 11;
    request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
    request.search_range = 1023;
    request.threshold = 6144;
    request.frame_gap = gap;
    Window window;
    window.quantize_from(i, q);
    jobs.emplace_back(request, window);
  };
  partial(0, 0.06, 3.0, 100.05, 4096);
  partial(0, 0.5, 3.0, 100.05, 0);
  partial(0, 1.0, 3.0, 100.05, 0);
  partial(1, 0.06, 3.0, -250.2, 0);
  partial(1, 0.0, 3.0, -250.2, 0);
  partial(2, 0.06, 3.0, 37.4, 0);
  partial(2, 1.0, 3.0, 37.4, 4096);
  partial(3, 0.3, 3.0, -12.1, 0);
  partial(3, 1.0, 0.6, -12.1, 0);
  harness.bench().progress("running %zu windows with random range and threshold, the last 9 "
                           "with tones that fill part of the window", jobs.size());
  run_recorded(harness, record, jobs);
  harness.bench().progress("recorded %zu windows for the NumPy check", harness.results().size());
  return harness.bench().finish();
}

// Frequency error across the bin, and a scale step inside the window
int test_interp(Harness& harness) {
  wr::Rng rng(harness.bench().seed() + 29);
  const double unit = std::ldexp(1.0, 2 + kShiftBase);
  int frame = 0;

  double unequalized_error = 0.0;
  auto measure = [&](int log2_points, double bins, double amplitude, double noise,
                     int scale_first, int scale_second, double& error) -> bool {
    const int points = 1 << log2_points;
    std::vector<double> i, q;
    make_signal(rng, points, amplitude, bins, noise, i, q);
    Window window;
    window.log2_points = log2_points;
    window.scale_first = scale_first;
    window.scale_second = scale_second;
    window.quantize_from(i, q);
    if (scale_first != scale_second && log2_points <= 9) {
      unequalized_error = unequalized_estimate(window) - bins;
    }
    Request request;
    request.channel = frame % kChannels;
    request.log2_points = log2_points;
    request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
    request.scale_first = scale_first;
    request.scale_second = scale_second;
    // Space a channel's windows more than a window apart, so that no result takes the kept hit
    // of an unrelated tone
    request.end_frame = (frame++ * 128) & 0xFFFF;
    request.search_range = 1023;
    request.threshold = 0;
    harness.store(request.channel, request.end_word, window);
    const size_t before = harness.results().size();
    harness.post(request);
    if (!harness.run_until_results(before + 1, 100000)) {
      harness.bench().error("no result for a tone at %.3f bins", bins);
      return false;
    }
    double measured = result_bins(harness.results().back(), log2_points);
    error = measured - bins;
    return true;
  };

  // Offsets spread evenly across one bin, half a bin included, for every size
  bool pass = true;
  harness.bench().progress("m1: tone at k + f, f = 0 to 1 in steps of 1/16, no noise");
  for (int log2_points = 7; log2_points <= 11; ++log2_points) {
    double sum = 0.0, worst = 0.0;
    int count = 0;
    const double base = static_cast<double>(rng.range(-(1 << (log2_points - 2)),
                                                      1 << (log2_points - 2)));
    for (int step = 0; step <= 16; ++step) {
      double error = 0.0;
      if (!measure(log2_points, base + step / 16.0, 5.0 * unit, 0.0, 2, 2, error)) return 1;
      sum += error * error;
      worst = std::max(worst, std::fabs(error));
      ++count;
    }
    const double rms = std::sqrt(sum / count);
    harness.bench().progress("m1: %4d points, noise-free: rms error %.4f bin, worst %.4f bin",
                             1 << log2_points, rms, worst);
    if (rms > 0.25) {
      harness.bench().error("m1: %d points: rms error %.4f bin above 0.25", 1 << log2_points, rms);
      pass = false;
    }
  }

  // At the detection operating point: Es/N0 = 3 dB at 62.5 symbols/s, 64 samples a symbol
  {
    const int log2_points = 11;
    const double noise = 2.0 * unit;
    const double amplitude = noise * std::sqrt(2.0 * std::pow(10.0, 0.3) / 64.0);
    double sum = 0.0, half_sum = 0.0;
    int count = 0, half_count = 0;
    for (int step = 0; step < 64; ++step) {
      const double offset = (step % 32) / 32.0 + (step >= 32 ? 1.0 / 64.0 : 0.0);
      const double bins = static_cast<double>(rng.range(-700, 700)) + offset;
      double error = 0.0;
      if (!measure(log2_points, bins, amplitude, noise, 2, 2, error)) return 1;
      sum += error * error;
      ++count;
      if (std::fabs(offset - 0.5) < 1.0 / 64.0 + 1e-9) {
        half_sum += error * error;
        ++half_count;
      }
    }
    const double rms = std::sqrt(sum / count);
    harness.bench().progress(
        "m1: 2,048 points at Es/N0 3 dB, 62.5 symbols/s: rms error %.3f bin over %d offsets "
        "(target 0.25), %.3f bin near half a bin",
        rms, count, std::sqrt(half_sum / std::max(1, half_count)));
    if (rms > 0.25) {
      harness.bench().error("m1: rms error %.3f bin above 0.25 at the operating point", rms);
      pass = false;
    }
  }

  // A scale step between the halves, either way, against the same tone without one
  harness.bench().progress("m2: one-step scale change between the window halves");
  for (int log2_points = 7; log2_points <= 11; ++log2_points) {
    double worst_step = 0.0, worst_flat = 0.0, worst_unequalized = 0.0;
    for (int trial = 0; trial < 8; ++trial) {
      const double bins = static_cast<double>(rng.range(-20, 20)) + rng.uniform();
      const int first = (trial & 1) ? 3 : 2;
      const int second = (trial & 1) ? 2 : 3;
      double error_step = 0.0, error_flat = 0.0;
      if (!measure(log2_points, bins, 3.0 * std::ldexp(1.0, 3 + kShiftBase), 0.0, first, second,
                   error_step)) {
        return 1;
      }
      if (!measure(log2_points, bins, 3.0 * std::ldexp(1.0, 3 + kShiftBase), 0.0, 3, 3,
                   error_flat)) {
        return 1;
      }
      worst_step = std::max(worst_step, std::fabs(error_step));
      worst_flat = std::max(worst_flat, std::fabs(error_flat));
      worst_unequalized = std::max(worst_unequalized, std::fabs(unequalized_error));
    }
    if (log2_points <= 9) {
      harness.bench().progress("m2: %4d points: worst error %.4f bin with the step, %.4f at one "
                               "scale, %.4f if the halves were not equalized",
                               1 << log2_points, worst_step, worst_flat, worst_unequalized);
    } else {
      harness.bench().progress("m2: %4d points: worst error %.4f bin with the step, %.4f at one "
                               "scale", 1 << log2_points, worst_step, worst_flat);
    }
    if (worst_step > 0.05) {
      harness.bench().error("m2: %d points: error %.4f bin with a scale step, limit 0.05",
                            1 << log2_points, worst_step);
      pass = false;
    }
  }
  if (!pass) harness.bench().progress("frequency error above its limit");
  return harness.bench().finish();
}

// Files for the NumPy check of combined windows: both lanes' samples and bins
class CombinedRecord {
 public:
  CombinedRecord() {
    windows_ = std::fopen("fft_combined_windows.txt", "w");
    outputs_ = std::fopen("fft_combined_outputs.txt", "w");
  }
  ~CombinedRecord() {
    if (windows_) std::fclose(windows_);
    if (outputs_) std::fclose(outputs_);
  }
  bool ok() const { return windows_ && outputs_; }

  void window(int id, const Request& request, const Window& lane0, const Window& lane1,
              const char* kind) {
    std::fprintf(windows_, "W %d %d %d %d %d %d %d %d %d %d %d %d %s\n", id, request.channel,
                 lane0.log2_points, lane0.scale_first, lane0.scale_second, lane1.scale_first,
                 lane1.scale_second, request.search_range, request.threshold, request.end_frame,
                 request.combined ? 1 : 0, request.lane1_present ? 1 : 0, kind);
    for (int k = 0; k < lane0.points(); ++k) {
      std::fprintf(windows_, "%d %d %d %d\n", lane0.qi[k], lane0.qq[k], lane1.qi[k],
                   lane1.qq[k]);
    }
  }

  void output(int id, const Result& result, const Bins& bins) {
    std::fprintf(outputs_, "R %d %d %d %u %u %u %d %d %d %d %d %d %zu\n", id, result.channel,
                 result.hit ? 1 : 0, result.nco_word, result.peak, result.floor_level,
                 result.exponent, result.lane_weighted, result.lane_shift[0],
                 result.lane_shift[1], bins.exponent, bins.exponent_lane1, bins.re.size());
    for (size_t k = 0; k < bins.re.size(); ++k) {
      std::fprintf(outputs_, "%d %d %d %d\n", bins.re[k], bins.im[k], bins.re_lane1[k],
                   bins.im_lane1[k]);
    }
  }

 private:
  FILE* windows_ = nullptr;
  FILE* outputs_ = nullptr;
};

struct CombinedJob {
  Request request;
  Window lane0;
  Window lane1;
  std::string kind;
};

// Window of a tone plus noise, both in tap units, at the given scales
Window tone_window(wr::Rng& rng, int log2_points, int scale_first, int scale_second,
                   double amplitude, double bins, double noise) {
  Window window;
  window.log2_points = log2_points;
  window.scale_first = scale_first;
  window.scale_second = scale_second;
  std::vector<double> i, q;
  make_signal(rng, window.points(), amplitude, bins, noise, i, q);
  window.quantize_from(i, q);
  return window;
}

// Run combined windows one at a time, 4,096 frames apart so that no kept hit carries over
// unless a window gives its own gap
bool run_combined(Harness& harness, CombinedRecord& record, std::vector<CombinedJob>& jobs) {
  int id = 0;
  int frame = 0;
  for (auto& job : jobs) {
    Request& request = job.request;
    request.log2_points = job.lane0.log2_points;
    frame += request.frame_gap ? request.frame_gap : 4096;
    request.end_frame = frame & 0xFFFF;
    request.scale_first = job.lane0.scale_first;
    request.scale_second = job.lane0.scale_second;
    request.lane1_scale_first = job.lane1.scale_first;
    request.lane1_scale_second = job.lane1.scale_second;
    harness.store(request.channel, request.end_word, job.lane0, 0);
    harness.store(request.channel, request.end_word, job.lane1, 1);
    record.window(id, request, job.lane0, job.lane1, job.kind.c_str());
    const size_t before = harness.results().size();
    harness.post(request);
    if (!harness.run_until_results(before + 1, 100000)) {
      harness.bench().error("window %d (%s) produced no result", id, job.kind.c_str());
      return false;
    }
    const Result& result = harness.results().back();
    if (harness.bins().size() != harness.results().size()) {
      harness.bench().error("window %d: %zu bin blocks for %zu results", id,
                            harness.bins().size(), harness.results().size());
      return false;
    }
    harness.bench().expect(result.window_frame, request.end_frame, "result window frame");
    record.output(id, result, harness.bins().back());
    harness.bench().progress("window %2d %-14s %4d points: hit %d, lanes weighted %d%d, shifts "
                             "%d/%d, peak %u, floor %u", id, job.kind.c_str(),
                             1 << request.log2_points, result.hit ? 1 : 0,
                             (result.lane_weighted >> 1) & 1, result.lane_weighted & 1,
                             result.lane_shift[0], result.lane_shift[1], result.peak,
                             result.floor_level);
    ++id;
  }
  return true;
}

CombinedJob combined_job(wr::Rng& rng, int channel, const Window& lane0, const Window& lane1,
                         const char* kind, bool present = true) {
  CombinedJob job;
  job.request.channel = channel;
  job.request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
  job.request.search_range = 768;
  job.request.threshold = 4096;
  job.request.combined = true;
  job.request.lane1_present = present;
  job.lane0 = lane0;
  job.lane1 = lane1;
  job.kind = kind;
  return job;
}

// Both lanes at full scale: tones and noise at their own levels and scales
int test_combined(Harness& harness) {
  CombinedRecord record;
  if (!record.ok()) {
    harness.bench().error("cannot write the record files");
    return harness.bench().finish();
  }
  wr::Rng rng(harness.bench().seed() + 53);
  std::vector<CombinedJob> jobs;
  for (int index = 0; index < 24; ++index) {
    const int log2_points = index < 16 ? 11 : static_cast<int>(rng.range(7, 10));
    const int points = 1 << log2_points;
    const double bins = rng.uniform(-points / 2.0, points / 2.0);
    Window lanes[2];
    for (int lane = 0; lane < 2; ++lane) {
      const int scale = static_cast<int>(rng.range(0, 6));
      const int step = static_cast<int>(rng.range(-1, 1));
      const int scale_second = std::max(0, std::min(7, scale + step));
      const double unit = std::ldexp(1.0, std::min(scale, scale_second) + kShiftBase);
      const double noise = rng.uniform(1.5, 3.0) * unit;
      const double snr_db = rng.uniform(-5.0, 25.0);
      const double amplitude = noise * std::sqrt(2.0 * std::pow(10.0, snr_db / 10.0) / points);
      lanes[lane] = tone_window(rng, log2_points, scale, scale_second, amplitude, bins, noise);
    }
    CombinedJob job = combined_job(rng, index % kChannels, lanes[0], lanes[1], "tones");
    job.request.search_range = static_cast<int>(rng.range(0, 1023));
    job.request.threshold = static_cast<int>(rng.range(1000, 9000));
    jobs.push_back(job);
  }

  // Kept hits: a strong tone in the last 6 % of a window, then the channel's next window 1,024
  // frames later, full of the tone (reported with its own fields) or of noise alone (reported
  // with the kept window's), lane 1 at another level in each window
  auto partial = [&](int channel, double fill, double amplitude, double bins, int lane1_scale,
                     int gap, const char* kind) {
    Window lanes[2];
    for (int lane = 0; lane < 2; ++lane) {
      const int scale = lane == 0 ? 2 : lane1_scale;
      const double noise = 2.0 * std::ldexp(1.0, scale + kShiftBase);
      std::vector<double> i, q, tone_i, tone_q;
      make_signal(rng, 2048, 0.0, 0.0, noise, i, q);
      make_signal(rng, 2048, amplitude * noise, bins, 0.0, tone_i, tone_q);
      for (int k = 2048 - static_cast<int>(fill * 2048); k < 2048; ++k) {
        i[k] += tone_i[k];
        q[k] += tone_q[k];
      }
      lanes[lane].scale_first = lanes[lane].scale_second = scale;
      lanes[lane].quantize_from(i, q);
    }
    CombinedJob job = combined_job(rng, channel, lanes[0], lanes[1], kind);
    job.request.threshold = 6144;
    job.request.frame_gap = gap;
    jobs.push_back(job);
  };
  partial(30, 0.06, 3.0, 100.05, 1, 0, "kept");
  partial(30, 1.0, 3.0, 100.05, 4, 1024, "kept-next");
  partial(31, 0.06, 3.0, -250.2, 1, 0, "kept");
  partial(31, 0.0, 3.0, -250.2, 4, 1024, "kept-next");

  // Only bin 0 in range and a full-scale tone beside it, so that the neighbours' P saturates
  for (int index = 0; index < 2; ++index) {
    Window lanes[2];
    for (int lane = 0; lane < 2; ++lane) {
      Window& window = lanes[lane];
      window.scale_first = window.scale_second = 2;
      window.qi.resize(2048);
      window.qq.resize(2048);
      for (int k = 0; k < 2048; ++k) {
        const double angle = kTwoPi * (index == 0 ? 1.0 : -1.0) * k / 2048.0 + lane;
        window.qi[k] = static_cast<int>(std::lround(6.0 * std::cos(angle)));
        window.qq[k] = static_cast<int>(std::lround(6.0 * std::sin(angle)));
      }
      for (int k = 0; k < 8; ++k) window.qi[256 * k] += 1;
    }
    CombinedJob job = combined_job(rng, 28 + index, lanes[0], lanes[1], "saturated");
    job.request.search_range = 0;
    jobs.push_back(job);
  }

  // Full-scale values and corners on both lanes
  for (int index = 0; index < 4; ++index) {
    Window lanes[2];
    for (int lane = 0; lane < 2; ++lane) {
      Window& window = lanes[lane];
      window.scale_first = window.scale_second = 2 + lane;
      window.qi.resize(2048);
      window.qq.resize(2048);
      for (int k = 0; k < 2048; ++k) {
        if (index < 2) {
          window.qi[k] = static_cast<int>(rng.range(-7, 7));
          window.qq[k] = static_cast<int>(rng.range(-7, 7));
        } else {
          window.qi[k] = (lane == 0) ? 7 : -7;
          window.qq[k] = (index == 2) ? -7 : 7;
        }
      }
    }
    jobs.push_back(combined_job(rng, 20 + index, lanes[0], lanes[1], "full-scale"));
  }
  harness.bench().progress("running %zu combined windows with both lanes at their own levels, "
                           "scales, ranges and thresholds", jobs.size());
  run_combined(harness, record, jobs);
  harness.bench().progress("recorded %zu windows for the NumPy check", harness.results().size());
  return harness.bench().finish();
}

// Lane 1 absent, lanes of zeros, and a window of one antenna with lane 1's fields set
int test_absent(Harness& harness) {
  CombinedRecord record;
  if (!record.ok()) {
    harness.bench().error("cannot write the record files");
    return harness.bench().finish();
  }
  tb::Bench& bench = harness.bench();
  wr::Rng rng(bench.seed() + 61);
  const double unit = std::ldexp(1.0, 2 + kShiftBase);
  Window zeros;
  zeros.scale_first = zeros.scale_second = 2;
  zeros.qi.assign(2048, 0);
  zeros.qq.assign(2048, 0);
  std::vector<CombinedJob> jobs;
  for (int index = 0; index < 4; ++index) {
    const double bins = rng.uniform(-600.0, 600.0);
    const Window live = tone_window(rng, 11, 2, 2, 0.4 * unit, bins, 2.0 * unit);
    const Window other = tone_window(rng, 11, 4, 4, 6.0 * 4 * unit, -bins, 0.5 * unit);
    jobs.push_back(combined_job(rng, index, live, other, "lane1-absent", false));
    jobs.push_back(combined_job(rng, 4 + index, live, zeros, "lane1-zero"));
    jobs.push_back(combined_job(rng, 8 + index, zeros, live, "lane0-zero"));
  }
  jobs.push_back(combined_job(rng, 12, zeros, zeros, "both-zero"));
  jobs.push_back(combined_job(rng, 13, zeros, zeros, "absent-zero", false));
  bench.progress("running %zu combined windows with an absent lane or a lane of zeros",
                 jobs.size());
  if (!run_combined(harness, record, jobs)) return bench.finish();

  // A window of one antenna ignores every lane 1 field
  bench.progress("single-antenna windows with lane 1's fields set and without");
  for (int index = 0; index < 4; ++index) {
    const double bins = rng.uniform(-600.0, 600.0);
    const Window live = tone_window(rng, 11, 2, 3, 0.5 * unit, bins, 2.0 * unit);
    const Window other = tone_window(rng, 11, 5, 5, 6.0 * 32 * unit, bins + 3.0, 0.5 * unit);
    Result results[2];
    for (int variant = 0; variant < 2; ++variant) {
      Request request;
      request.channel = 16 + index;
      request.log2_points = 11;
      request.end_word = 100 + index;
      request.scale_first = live.scale_first;
      request.scale_second = live.scale_second;
      request.end_frame = (40000 + index * 4096) & 0xFFFF;
      request.search_range = 768;
      request.threshold = 6144;
      if (variant == 1) {
        request.lane1_present = true;
        request.lane1_scale_first = 5;
        request.lane1_scale_second = 5;
      }
      harness.store(request.channel, request.end_word, live, 0);
      harness.store(request.channel, request.end_word, variant == 1 ? other : zeros, 1);
      const size_t before = harness.results().size();
      harness.post(request);
      if (!harness.run_until_results(before + 1, 100000)) {
        bench.error("single-antenna window %d produced no result", index);
        return bench.finish();
      }
      results[variant] = harness.results().back();
    }
    const bool same = results[0].hit == results[1].hit &&
                      results[0].nco_word == results[1].nco_word &&
                      results[0].peak == results[1].peak &&
                      results[0].floor_level == results[1].floor_level &&
                      results[0].exponent == results[1].exponent;
    if (!same) bench.error("single-antenna window %d changed with lane 1's fields set", index);
    bench.expect(results[1].lane_weighted, 1, "lanes weighted in a single-antenna window");
    bench.expect(results[1].lane_shift[0] + results[1].lane_shift[1], 0,
                 "lane shifts in a single-antenna window");
    bench.progress("single-antenna window %d: hit %d, peak %u, floor %u, exponent %d, the same "
                   "with lane 1's fields set: %s", index, results[1].hit ? 1 : 0, results[1].peak,
                   results[1].floor_level, results[1].exponent, same ? "yes" : "no");
  }
  return bench.finish();
}

// A dead lane far above the live one: each lane's own floor keeps the live tone detected
int test_dead(Harness& harness) {
  CombinedRecord record;
  if (!record.ok()) {
    harness.bench().error("cannot write the record files");
    return harness.bench().finish();
  }
  wr::Rng rng(harness.bench().seed() + 67);
  std::vector<CombinedJob> jobs;
  for (int index = 0; index < 12; ++index) {
    // Live lane at scale 1 with a tone 20 dB over its floor in a bin, dead lane 20 to 32 dB higher
    const int dead_scale = 4 + index % 3;
    const double live_unit = std::ldexp(1.0, 1 + kShiftBase);
    const double dead_unit = std::ldexp(1.0, dead_scale + kShiftBase);
    const double live_noise = 2.0 * live_unit;
    const double amplitude = live_noise * std::sqrt(2.0 * std::pow(10.0, 2.0) / 2048.0);
    const double bins = static_cast<double>(rng.range(-700, 700)) + rng.uniform();
    const Window live = tone_window(rng, 11, 1, 1, amplitude, bins, live_noise);
    const Window dead = tone_window(rng, 11, dead_scale, dead_scale, 0.0, 0.0, 2.5 * dead_unit);
    CombinedJob job = index < 6 ? combined_job(rng, index, live, dead, "dead-lane1")
                                : combined_job(rng, index, dead, live, "dead-lane0");
    job.request.threshold = 4096;
    jobs.push_back(job);
  }
  harness.bench().progress("running %zu combined windows with a noise-only lane 20 to 32 dB above "
                           "the live one, threshold 16.0", jobs.size());
  run_combined(harness, record, jobs);
  harness.bench().progress("recorded %zu windows for the NumPy check", harness.results().size());
  return harness.bench().finish();
}

// Kept hits taken by a window that weights other lanes: a spread hit with both lanes followed by
// a full window with lane 1 absent or all zeros, and a spread hit with lane 1 absent followed by a
// full window with both lanes. Lane 1 is the stronger antenna in the kept windows, so that their P
// would outweigh the newer window's if the peaks were compared across lane sets.
int test_kept_lanes(Harness& harness) {
  CombinedRecord record;
  if (!record.ok()) {
    harness.bench().error("cannot write the record files");
    return harness.bench().finish();
  }
  wr::Rng rng(harness.bench().seed() + 71);
  std::vector<CombinedJob> jobs;
  Window zeros;
  zeros.scale_first = zeros.scale_second = 2;
  zeros.qi.assign(2048, 0);
  zeros.qq.assign(2048, 0);

  // A window with a tone in its last fill share on each lane, amplitudes in noise units
  auto window_of = [&](int channel, const double fill[2], const double amplitude[2], double bins,
                       bool present, bool lane1_zero, int gap, const char* kind) {
    Window lanes[2];
    for (int lane = 0; lane < 2; ++lane) {
      const int scale = lane == 0 ? 2 : 3;
      const double noise = 2.0 * std::ldexp(1.0, scale + kShiftBase);
      std::vector<double> i, q, tone_i, tone_q;
      make_signal(rng, 2048, 0.0, 0.0, noise, i, q);
      make_signal(rng, 2048, amplitude[lane] * noise, bins, 0.0, tone_i, tone_q);
      for (int k = 2048 - static_cast<int>(fill[lane] * 2048); k < 2048; ++k) {
        i[k] += tone_i[k];
        q[k] += tone_q[k];
      }
      lanes[lane].scale_first = lanes[lane].scale_second = scale;
      lanes[lane].quantize_from(i, q);
    }
    if (lane1_zero) lanes[1] = zeros;
    CombinedJob job = combined_job(rng, channel, lanes[0], lanes[1], kind, present);
    job.request.threshold = 6144;
    job.request.frame_gap = gap;
    jobs.push_back(job);
  };
  const double partial[2] = {0.06, 0.06};
  const double full[2] = {1.0, 1.0};
  const double kept_levels[2] = {3.0, 6.0};
  const double next_levels[2] = {0.3, 0.3};
  const double silent[2] = {0.0, 0.0};
  for (int round = 0; round < 2; ++round) {
    const int base = 16 + 4 * round;
    double bins = rng.uniform(-600.0, 600.0);
    window_of(base, partial, kept_levels, bins, true, false, 0, "kept-both");
    window_of(base, full, next_levels, bins, false, false, 1024, "next-absent-full");
    bins = rng.uniform(-600.0, 600.0);
    window_of(base + 1, partial, kept_levels, bins, false, false, 0, "kept-absent");
    window_of(base + 1, full, next_levels, bins, true, false, 1024, "next-both-full");
    bins = rng.uniform(-600.0, 600.0);
    window_of(base + 2, partial, kept_levels, bins, true, false, 0, "kept-both");
    window_of(base + 2, full, silent, bins, false, false, 1024, "next-absent-noise");
    bins = rng.uniform(-600.0, 600.0);
    window_of(base + 3, partial, kept_levels, bins, true, false, 0, "kept-both");
    window_of(base + 3, full, next_levels, bins, true, true, 1024, "next-zero-full");
  }
  harness.bench().progress("running %zu combined windows: kept hits answered by windows that "
                           "weight other lanes", jobs.size());
  run_combined(harness, record, jobs);
  harness.bench().progress("recorded %zu windows for the NumPy check", harness.results().size());
  return harness.bench().finish();
}

// Aiding switch of the schedule tests (+aid=1): every request runs the aided test as well, over
// 65 bins at 2,048 points around a carrier drawn over the search range
bool aiding_on(Harness& harness) {
  const char* match = Verilated::commandArgsPlusMatch("aid=");
  const bool on = match && *match && std::string(match).substr(5) == "1";
  if (on) harness.bench().progress("aiding on for every request, AID_RANGE 32, threshold 14.0");
  return on;
}

// Case 0 runs both tests on noise, case 1 has no aided bin, and case 2 passes the aided test at 1.0
void set_aiding(Request& request, wr::Rng& rng, int aid_case = 0) {
  request.aid_active = true;
  request.aid_frequency = static_cast<uint32_t>(rng.range(0, 1536) - 768) << 17;
  request.aid_range = 32;
  request.aid_threshold = 0x0E00;
  if (aid_case == 1) request.aid_frequency = 0x7FF00000u;
  if (aid_case == 2) request.aid_threshold = 0x0100;
}

// Scheduling: deadline with every channel at 2,048 points, EDF order, replacement, clear, reset
int test_sched(Harness& harness) {
  tb::Bench& bench = harness.bench();
  wr::Rng rng(bench.seed() + 41);
  const bool aiding = aiding_on(harness);
  const double unit = std::ldexp(1.0, 2 + kShiftBase);
  int aid_cases = -1;

  auto noise_window = [&](int log2_points) {
    Window window;
    window.log2_points = log2_points;
    std::vector<double> i, q;
    make_signal(rng, 1 << log2_points, 0.0, 0.0, 2.0 * unit, i, q);
    window.quantize_from(i, q);
    return window;
  };

  auto make_request = [&](int channel, int log2_points, int frame) {
    Request request;
    request.channel = channel;
    request.epoch = 7;
    request.log2_points = log2_points;
    request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
    request.scale_first = request.scale_second = 2;
    request.end_frame = frame & 0xFFFF;
    request.end_stamp = 0x1000000000ULL + static_cast<uint64_t>(frame);
    request.search_range = 768;
    request.threshold = 4000;
    if (aiding) set_aiding(request, rng, aid_cases < 0 ? 0 : aid_cases++ % 3);
    harness.store(channel, request.end_word, noise_window(log2_points));
    return request;
  };

  // Deadline: 32 windows of 2,048 points ending in the same frame, posted one slot apart
  bench.progress("deadline: 32 channels, 2,048 points, windows ending together");
  const uint64_t burst_start = harness.cycles();
  for (int channel = 0; channel < kChannels; ++channel) {
    harness.post(make_request(channel, 11, 1000));
    harness.run(kSlotCycles);
  }
  if (!harness.run_until_results(kChannels, 2 * kDeadlineCycles)) {
    bench.error("deadline: %zu of 32 results", harness.results().size());
    return bench.finish();
  }
  uint64_t worst = 0;
  for (const Result& result : harness.results()) {
    const Request* request = harness.accepted_for(result.channel, result.window_frame);
    if (!request) {
      bench.error("deadline: result for channel %d frame %d matches no request", result.channel,
                  result.window_frame);
      continue;
    }
    const uint64_t latency = result.cycle - request->posted;
    worst = std::max(worst, latency);
    if (latency > kDeadlineCycles) {
      bench.error("deadline: channel %d result %llu cycles after its window, limit %llu",
                  result.channel, (unsigned long long)latency,
                  (unsigned long long)kDeadlineCycles);
    }
  }
  const uint64_t burst_cycles = harness.results().back().cycle - burst_start;
  bench.progress("deadline: last result %llu cycles (%.3f ms) after the first window end, "
                 "worst latency %llu cycles (%.3f ms) against 640,000 (8 ms)",
                 (unsigned long long)burst_cycles, burst_cycles / 80000.0,
                 (unsigned long long)worst, worst / 80000.0);
  bench.progress("deadline: %.0f cycles per 2,048-point window",
                 static_cast<double>(harness.results().back().cycle -
                                     harness.results().front().cycle) / (kChannels - 1));

  // Order within the burst: equal deadlines go by channel
  for (int k = 0; k < kChannels; ++k) {
    bench.expect(harness.results()[k].channel, k, "equal-deadline order");
  }

  // EDF: keep the engine busy, then queue 16 channels with shuffled deadlines
  bench.progress("edf: 16 queued windows with shuffled deadlines");
  aid_cases = 0;
  size_t base = harness.results().size();
  harness.post(make_request(31, 11, 5000));
  harness.run(200);
  std::vector<int> frames;
  for (int k = 0; k < 16; ++k) frames.push_back(6000 + 37 * k);
  for (int k = 15; k > 0; --k) std::swap(frames[k], frames[rng.range(0, k)]);
  for (int k = 0; k < 16; ++k) {
    harness.post(make_request(k, static_cast<int>(rng.range(7, 11)), frames[k]));
    harness.run(kSlotCycles);
  }
  if (!harness.run_until_results(base + 17, 1000000)) {
    bench.error("edf: missing results");
    return bench.finish();
  }
  for (size_t k = base + 2; k < harness.results().size(); ++k) {
    const int previous = harness.results()[k - 1].window_frame;
    const int current = harness.results()[k].window_frame;
    if (static_cast<int16_t>(current - previous) < 0) {
      bench.error("edf: frame %d served after frame %d", current, previous);
    }
  }
  bench.progress("edf: %zu results in deadline order", harness.results().size() - base - 1);

  // Replacement: a second window from a channel still waiting replaces the first
  bench.progress("replace: second window of channel 5 while its first waits");
  base = harness.results().size();
  const int missed_before = harness.missed();
  harness.post(make_request(20, 11, 8000));
  harness.run(100);
  harness.post(make_request(5, 9, 8100));
  harness.run(kSlotCycles);
  harness.post(make_request(5, 9, 8200));
  harness.run(kSlotCycles);
  if (!harness.run_until_results(base + 2, 200000)) {
    bench.error("replace: missing results");
    return bench.finish();
  }
  harness.run(20000);
  bench.expect(harness.missed() - missed_before, 1, "missed windows counted");
  bench.expect(harness.results().size() - base, 2, "results after a replacement");
  bench.expect(harness.results().back().window_frame, 8200, "replacing window served");

  // Clear: a waiting window is dropped, and a clear meeting a request drops the request
  bench.progress("clear: waiting window of channel 9 dropped");
  base = harness.results().size();
  harness.post(make_request(21, 11, 9000));
  harness.run(100);
  harness.post(make_request(9, 10, 9100));
  harness.run(kSlotCycles);
  harness.clear(9);
  harness.run(kSlotCycles);
  harness.post(make_request(10, 10, 9200));
  harness.clear(10);
  harness.run(40000);
  bench.expect(harness.results().size() - base, 1, "results after clears");
  if (!harness.results().empty()) {
    bench.expect(harness.results().back().channel, 21, "only the running window answered");
  }
  bench.expect(harness.missed() - missed_before, 1, "no missed window from a clear");

  // Gate: closed once idle, open while a job waits or runs
  harness.run(100);
  const uint64_t gate_before = harness.gate_cycles();
  harness.run(1000);
  bench.expect(harness.gate_cycles() - gate_before, 0, "gate cycles while idle");

  // Reset in mid-job, then a request in the first cycle out of reset
  bench.progress("reset: in the middle of a job and with windows waiting");
  harness.post(make_request(3, 11, 9500));
  harness.post(make_request(4, 11, 9501));
  harness.run(3000);
  base = harness.results().size();
  harness.reset(20);
  harness.post(make_request(6, 8, 9600));
  if (!harness.run_until_results(base + 1, 100000)) {
    bench.error("reset: no result after reset");
    return bench.finish();
  }
  harness.run(40000);
  bench.expect(harness.results().size() - base, 1, "results after a reset");
  bench.expect(harness.results().back().window_frame, 9600, "window served after reset");
  if (aiding) {
    int aided = 0;
    for (const Result& result : harness.results()) aided += result.aided;
    bench.progress("aiding: %d of %zu results with an aided hit", aided, harness.results().size());
    if (aided == 0) bench.error("aiding: no aided hit among the windows with threshold 1.0");
  }
  return bench.finish();
}

// Deadline with every channel combined, both lanes present, windows ending together
int test_sched_combined(Harness& harness) {
  tb::Bench& bench = harness.bench();
  wr::Rng rng(bench.seed() + 43);
  const bool aiding = aiding_on(harness);
  const double unit = std::ldexp(1.0, 2 + kShiftBase);
  bench.progress("deadline: 32 combined channels, 2,048 points, windows ending together");
  const uint64_t burst_start = harness.cycles();
  for (int channel = 0; channel < kChannels; ++channel) {
    Request request;
    request.channel = channel;
    request.epoch = 7;
    request.log2_points = 11;
    request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
    request.scale_first = request.scale_second = 2;
    request.lane1_scale_first = request.lane1_scale_second = 3;
    request.end_frame = 1000;
    request.end_stamp = 0x1000000000ULL + 1000;
    request.search_range = 768;
    request.threshold = 4096;
    request.combined = true;
    request.lane1_present = true;
    if (aiding) set_aiding(request, rng);
    harness.store(channel, request.end_word, tone_window(rng, 11, 2, 2, 0.0, 0.0, 2.0 * unit), 0);
    harness.store(channel, request.end_word,
                  tone_window(rng, 11, 3, 3, 0.0, 0.0, 4.0 * unit), 1);
    harness.post(request);
    harness.run(kSlotCycles);
  }
  if (!harness.run_until_results(kChannels, 2 * kDeadlineCycles)) {
    bench.error("deadline: %zu of 32 results", harness.results().size());
    return bench.finish();
  }
  uint64_t worst = 0;
  for (const Result& result : harness.results()) {
    const Request* request = harness.accepted_for(result.channel, result.window_frame);
    if (!request) {
      bench.error("deadline: result for channel %d frame %d matches no request", result.channel,
                  result.window_frame);
      continue;
    }
    const uint64_t latency = result.cycle - request->posted;
    worst = std::max(worst, latency);
    if (latency > kDeadlineCycles) {
      bench.error("deadline: channel %d result %llu cycles after its window, limit %llu",
                  result.channel, (unsigned long long)latency,
                  (unsigned long long)kDeadlineCycles);
    }
    bench.expect(result.lane_weighted, 3, "lanes weighted in a combined window");
  }
  const uint64_t burst_cycles = harness.results().back().cycle - burst_start;
  bench.progress("deadline: last result %llu cycles (%.3f ms) after the first window end, "
                 "worst latency %llu cycles (%.3f ms) against 640,000 (8 ms)",
                 (unsigned long long)burst_cycles, burst_cycles / 80000.0,
                 (unsigned long long)worst, worst / 80000.0);
  bench.progress("deadline: %.0f cycles per combined 2,048-point window",
                 static_cast<double>(harness.results().back().cycle -
                                     harness.results().front().cycle) / (kChannels - 1));
  for (int k = 0; k < kChannels; ++k) {
    bench.expect(harness.results()[k].channel, k, "equal-deadline order");
  }
  return bench.finish();
}

// Aided test: windows and results for the bit-exact check of check_aided.py
class AidedRecord {
 public:
  AidedRecord() { file_ = std::fopen("fft_aided.txt", "w"); }
  ~AidedRecord() {
    if (file_) std::fclose(file_);
  }
  bool ok() const { return file_ != nullptr; }

  void output(int id, const Request& request, const Result& result, const Bins& bins,
              const char* kind) {
    std::fprintf(file_, "J %d %d %d %d %d %d %d %d %d %u %d %d %s\n", id, request.channel,
                 request.log2_points, request.search_range, request.threshold, request.end_frame,
                 request.combined ? 1 : 0, request.lane1_present ? 1 : 0,
                 request.aid_active ? 1 : 0, request.aid_frequency, request.aid_range,
                 request.aid_threshold, kind);
    std::fprintf(file_, "R %d %u %u %u %d %d %d %d %d %d %d %zu\n", result.hit ? 1 : 0,
                 result.nco_word, result.peak, result.floor_level, result.exponent,
                 result.lane_weighted, result.lane_shift[0], result.lane_shift[1],
                 result.aided ? 1 : 0, bins.exponent, bins.exponent_lane1, bins.re.size());
    for (size_t k = 0; k < bins.re.size(); ++k) {
      std::fprintf(file_, "%d %d %d %d\n", bins.re[k], bins.im[k], bins.re_lane1[k],
                   bins.im_lane1[k]);
    }
  }

 private:
  FILE* file_ = nullptr;
};

struct Tone {
  double ratio = 0.0;  // peak to floor of the tone over a full window
  double bins = 0.0;
  double fill = 1.0;   // share of the window at its end that holds the tone
};

struct AidedJob {
  Request request;
  std::vector<Tone> tones;
  bool lane1_tones = true;
  std::string kind;
};

// Noise of 2 quantizer steps rms a rail plus tones, one window for each lane
Window aided_window(wr::Rng& rng, int log2_points, const std::vector<Tone>& tones) {
  const int points = 1 << log2_points;
  const double noise = 2.0 * std::ldexp(1.0, 2 + kShiftBase);
  std::vector<double> i, q, tone_i, tone_q;
  make_signal(rng, points, 0.0, 0.0, noise, i, q);
  for (const Tone& tone : tones) {
    const double amplitude = noise * std::sqrt(2.0 * tone.ratio / points);
    make_signal(rng, points, amplitude, tone.bins, 0.0, tone_i, tone_q);
    const int first = points - static_cast<int>(tone.fill * points);
    for (int k = std::max(0, first); k < points; ++k) {
      i[k] += tone_i[k];
      q[k] += tone_q[k];
    }
  }
  Window window;
  window.log2_points = log2_points;
  window.quantize_from(i, q);
  return window;
}

// NCO word of a frequency in bins of a window of 2^log2_points
uint32_t aid_word(double bins, int log2_points) {
  return static_cast<uint32_t>(
      static_cast<int32_t>(std::llround(bins * std::ldexp(1.0, 28 - log2_points))));
}

int test_aided(Harness& harness) {
  tb::Bench& bench = harness.bench();
  AidedRecord record;
  if (!record.ok()) {
    bench.error("cannot write the record file");
    return bench.finish();
  }
  wr::Rng rng(bench.seed() + 29);
  std::vector<AidedJob> jobs;
  auto add = [&](const char* kind, int channel, int log2_points, std::vector<Tone> tones,
                 double centre, int aid_range, int gap = 0, bool combined = false) {
    AidedJob job;
    job.kind = kind;
    job.tones = tones;
    job.request.channel = channel;
    job.request.log2_points = log2_points;
    job.request.end_word = static_cast<int>(rng.range(0, kRingWords - 1));
    job.request.search_range = 768;
    job.request.threshold = combined ? 4096 : 6144;
    job.request.combined = combined;
    job.request.lane1_present = combined;
    job.request.aid_active = true;
    job.request.aid_frequency = aid_word(centre, log2_points);
    job.request.aid_range = aid_range;
    job.request.aid_threshold = 0x0E00;
    job.request.frame_gap = gap;
    jobs.push_back(job);
    return &jobs.back();
  };

  // Send weak tones near the expected carrier at every size
  for (int index = 0; index < 20; ++index) {
    const int log2_points = static_cast<int>(rng.range(7, 11));
    const int points = 1 << log2_points;
    const double bins = rng.uniform(-0.3, 0.3) * points;
    const double ratio = rng.uniform(10.0, 30.0);
    add("weak", index % kChannels, log2_points, {{ratio, bins, 1.0}},
        bins + rng.uniform(-3.0, 3.0), static_cast<int>(rng.range(0, 63)));
  }

  // Pass the full test away from the centre, and on it
  add("full_elsewhere", 3, 11, {{80.0, -300.2, 1.0}, {18.0, 200.4, 1.0}}, 200.0, 16);
  add("full_on_centre", 4, 11, {{80.0, 150.3, 1.0}}, 151.0, 16);

  // Put a tone under THRESHOLD outside the aided bins and a weaker one inside
  add("other_peak", 5, 11, {{21.0, -300.4, 1.0}, {17.0, 150.2, 1.0}}, 152.0, 16);
  add("other_peak", 6, 10, {{21.0, 100.1, 1.0}, {17.0, -60.3, 1.0}}, -61.0, 32);

  // Move the centre across the range's edges and out of the window
  for (double centre : {195.0, -195.0, 210.0, -214.0, 216.0, -217.0, 1200.0, -1500.0}) {
    AidedJob* job = add("edge", 7, 11, {{18.0, centre > 0 ? 198.2 : -198.4, 1.0}}, centre, 32);
    job->request.search_range = 200;
  }
  {
    AidedJob* job = add("outside_window", 8, 11, {{18.0, 0.2, 1.0}}, 0.0, 16);
    job->request.aid_frequency = 0x7FF00000u;
  }
  {
    AidedJob* job = add("outside_window", 8, 7, {{18.0, -3.3, 1.0}}, 0.0, 63);
    job->request.aid_frequency = 0x80000000u;
  }

  // Round centres on half bins, with one aided bin or three
  for (int log2_points = 7; log2_points <= 11; ++log2_points) {
    add("half_bin", 9, log2_points, {{17.0, 10.0, 1.0}}, 10.5, 1);
    add("half_bin", 9, log2_points, {{17.0, -10.0, 1.0}}, -10.5, 1);
  }

  // Leave aid_active clear with a weak tone on the centre
  {
    AidedJob* job = add("inactive", 10, 11, {{18.0, 40.2, 1.0}}, 40.0, 16);
    job->request.aid_active = false;
  }

  // Keep spread aided peaks, then take, pass on or drop them
  add("kept_taken", 11, 11, {{300.0, 90.3, 0.25}}, 90.0, 16, 4096);
  add("kept_taken", 11, 11, {{60.0, 90.3, 0.75}}, 90.0, 16, 1024);
  add("kept_noise", 12, 11, {{300.0, -45.6, 0.25}}, -45.0, 16, 4096);
  add("kept_noise", 12, 11, {}, -45.0, 16, 1024);
  // Hold THRESHOLD at its maximum so that only the aided test passes the first two windows
  add("kept_passed", 13, 11, {{1200.0, 12.5, 0.15}}, 12.0, 16, 4096)->request.threshold = 0xFFFF;
  add("kept_passed", 13, 11, {{1200.0, 12.5, 0.3}}, 12.0, 16, 1024)->request.threshold = 0xFFFF;
  add("kept_passed", 13, 11, {{1200.0, 12.5, 0.8}}, 12.0, 16, 1024);
  add("kept_passed", 13, 10, {{1200.0, -7.3, 0.12}}, -7.0, 32, 4096)->request.threshold = 0xFFFF;
  add("kept_passed", 13, 10, {{1200.0, -7.3, 0.25}}, -7.0, 32, 512)->request.threshold = 0xFFFF;
  add("kept_passed", 13, 10, {}, -7.0, 32, 512);
  add("kept_stale", 14, 11, {{300.0, 70.3, 0.25}}, 70.0, 16, 4096);
  add("kept_stale", 14, 11, {}, 70.0, 16, 4096);
  add("kept_full_weak_aided", 15, 11, {{3000.0, -200.7, 0.15}}, 100.0, 16, 4096);
  add("kept_full_weak_aided", 15, 11, {{18.0, 100.2, 1.0}}, 100.0, 16, 1024);
  add("kept_aided_full", 16, 11, {{300.0, 20.4, 0.25}}, 20.0, 16, 4096);
  add("kept_aided_full", 16, 11, {{400.0, 20.4, 1.0}}, 20.0, 16, 1024);
  for (int index = 0; index < 6; ++index) {
    const double bins = rng.uniform(-300.0, 300.0);
    const double fill = rng.uniform(0.1, 0.4);
    add("kept_random", 17 + index, 11, {{rng.uniform(100.0, 400.0), bins, fill}},
        bins + rng.uniform(-5.0, 5.0), 16, 4096);
    add("kept_random", 17 + index, 11, {{rng.uniform(10.0, 40.0), bins, 1.0}},
        bins + rng.uniform(-5.0, 5.0), 16, 1024);
  }

  // Run combined jobs with lane 1 present and absent
  for (int index = 0; index < 12; ++index) {
    const int log2_points = static_cast<int>(rng.range(9, 11));
    const int points = 1 << log2_points;
    const double bins = rng.uniform(-0.3, 0.3) * points;
    AidedJob* job = add("combined", 24 + index % 4, log2_points,
                        {{rng.uniform(12.0, 22.0), bins, 1.0}}, bins + rng.uniform(-2.0, 2.0), 32,
                        0, true);
    job->request.threshold = 6144;
    job->request.lane1_present = index % 2 == 0;
  }
  add("combined_other_peak", 28, 11, {{11.0, -300.4, 1.0}, {9.0, 150.2, 1.0}}, 152.0, 16, 0,
      true);
  add("combined_kept", 29, 11, {{150.0, 60.3, 0.25}}, 60.0, 16, 4096, true);
  add("combined_kept", 29, 11, {}, 60.0, 16, 1024, true);
  {
    AidedJob* job = add("combined_edge", 30, 11, {{9.0, 198.2, 1.0}}, 210.0, 32, 0, true);
    job->request.search_range = 200;
  }

  bench.progress("aided: %zu windows, single and combined, every case of the aided test",
                 jobs.size());
  int id = 0;
  int frame = 0;
  for (AidedJob& job : jobs) {
    Request& request = job.request;
    frame += request.frame_gap ? request.frame_gap : 4096;
    request.end_frame = frame & 0xFFFF;
    const Window lane0 = aided_window(rng, request.log2_points, job.tones);
    const Window lane1 = aided_window(rng, request.log2_points,
                                      job.lane1_tones ? job.tones : std::vector<Tone>());
    request.scale_first = request.scale_second = lane0.scale_first;
    request.lane1_scale_first = request.lane1_scale_second = lane1.scale_first;
    harness.store(request.channel, request.end_word, lane0, 0);
    harness.store(request.channel, request.end_word, lane1, 1);
    const size_t before = harness.results().size();
    harness.post(request);
    if (!harness.run_until_results(before + 1, 100000)) {
      bench.error("window %d (%s) produced no result", id, job.kind.c_str());
      return bench.finish();
    }
    const Result& result = harness.results().back();
    if (harness.bins().size() != harness.results().size()) {
      bench.error("window %d: %zu bin blocks for %zu results", id, harness.bins().size(),
                  harness.results().size());
      return bench.finish();
    }
    bench.expect(result.window_frame, request.end_frame, "result window frame");
    bench.expect(result.channel, request.channel, "result channel");
    record.output(id, request, result, harness.bins().back(), job.kind.c_str());
    bench.progress("window %2d %-20s %4d points: hit %d, aided %d, frequency %9.3f bins", id,
                   job.kind.c_str(), 1 << request.log2_points, result.hit ? 1 : 0,
                   result.aided ? 1 : 0, result_bins(result, request.log2_points));
    ++id;
  }
  bench.progress("recorded %d windows for the bit-exact check", id);
  return bench.finish();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("test=");
  std::string test = (match && *match) ? std::string(match).substr(6) : std::string("sched");
  const std::string name = "fft_" + test;
  Harness harness(context.get(), name.c_str(), 8000000);
  harness.reset(20);

  if (test == "sqnr") return test_sqnr(harness);
  if (test == "detect") return test_detect(harness);
  if (test == "interp") return test_interp(harness);
  if (test == "sched") return test_sched(harness);
  if (test == "combined") return test_combined(harness);
  if (test == "absent") return test_absent(harness);
  if (test == "kept_lanes") return test_kept_lanes(harness);
  if (test == "dead") return test_dead(harness);
  if (test == "sched_combined") return test_sched_combined(harness);
  if (test == "aided") return test_aided(harness);
  harness.bench().error("unknown test '%s'", test.c_str());
  return harness.bench().finish();
}
