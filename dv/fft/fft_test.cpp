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
  uint64_t cycle = 0;
};

struct Bins {
  int channel = 0;
  int exponent = 0;
  std::vector<int> re;
  std::vector<int> im;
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
    dut_->det_ready = 1;
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    reads_[0] = reads_[1] = -1;
    for (int k = 0; k < cycles; ++k) cycle();
    dut_->rst_n = 1;
  }

  // Store a window so that it ends at the given ring word
  void store(int channel, int end_word, const Window& window) {
    const int words = window.points() / 4;
    for (int j = 0; j < words; ++j) {
      const int word = ((end_word - words + 1 + j) % kRingWords + kRingWords) % kRingWords;
      uint32_t value = 0;
      for (int lane = 0; lane < 4; ++lane) {
        const int k = 4 * j + lane;
        const uint32_t byte = ((window.qq[k] & 0xF) << 4) | (window.qi[k] & 0xF);
        value |= byte << (8 * lane);
      }
      rings_[channel][word] = value;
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
    result.cycle = bench_.cycles() + 1;
    results_.push_back(result);
  }

  void capture_bin() {
    if (!dut_->rst_n || !dut_->bin_valid) return;
    if (dut_->bin_index == 0) {
      bins_.emplace_back();
      bins_.back().channel = dut_->bin_channel;
      bins_.back().exponent = dut_->bin_exponent;
    }
    if (bins_.empty()) return;
    bins_.back().re.push_back(static_cast<int16_t>(dut_->bin_re));
    bins_.back().im.push_back(static_cast<int16_t>(dut_->bin_im));
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_fft> dut_;
  tb::Bench bench_;
  std::vector<uint32_t> rings_[kChannels];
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

// Scheduling: deadline with every channel at 2,048 points, EDF order, replacement, clear, reset
int test_sched(Harness& harness) {
  tb::Bench& bench = harness.bench();
  wr::Rng rng(bench.seed() + 41);
  const double unit = std::ldexp(1.0, 2 + kShiftBase);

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
  harness.bench().error("unknown test '%s'", test.c_str());
  return harness.bench().finish();
}
