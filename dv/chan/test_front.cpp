// Front-end intake test: ingress and channelizer at the full input rate with jitter

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <iterator>
#include <string>
#include <memory>
#include <vector>

#include "Vtb_front.h"
#include "tb_util.h"
#include "wr_rng.h"

namespace {

constexpr int kChannels = 32;
constexpr int kFrameSamples = 16;
constexpr double kCyclesPerSample = 78.125;
constexpr int kJitter = 39;
constexpr int kBurstLength = 8;
constexpr int kBurstEvery = 37 * kFrameSamples;
constexpr uint64_t kFrameBudget = 1250;
constexpr uint64_t kFrameDelay = 1600;
constexpr int kHistoryFrames = 24;
constexpr uint64_t kIngressLatency = 7;
constexpr uint64_t kWaitCycles = 700;
constexpr int kResetCycles = 16;
constexpr int kSampleWidth = 18;

int sign_extend(uint32_t value, int width) {
  const int shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

class FrontTest {
 public:
  FrontTest(VerilatedContext* context, Vtb_front* dut, tb::Bench* bench, wr::Rng* rng)
      : context_(context), dut_(dut), bench_(bench), rng_(rng) {
    inputs_ = std::fopen("input.txt", "w");
    frames_ = std::fopen("frames.txt", "w");
    if (inputs_ == nullptr || frames_ == nullptr) {
      bench_->error("cannot open the output files in the run folder");
    }
    dut_->rst_n = 0;
    dut_->s_axis_tvalid = 0;
    dut_->s_axis_b_tvalid = 0;
    dut_->b_enable = 0;
    dut_->b_loss_frames = 16;
    dut_->rd_en = 0;
    dut_->dc_shift = 8;
    dut_->power_log2 = 8;
    dut_->gain_target = 1024;
    dut_->agc_freeze = 1;
  }

  ~FrontTest() {
    if (inputs_ != nullptr) std::fclose(inputs_);
    if (frames_ != nullptr) std::fclose(frames_);
  }

  // Arrival cycles at the nominal rate with jitter, and bursts after upstream stalls
  std::vector<uint64_t> arrivals(uint64_t count, uint64_t start) {
    std::vector<uint64_t> due;
    for (uint64_t n = 0; n < count; ++n) {
      int64_t at = static_cast<int64_t>(std::floor(static_cast<double>(n) * kCyclesPerSample)) +
                   rng_->range(-kJitter, kJitter);
      const uint64_t burst_start = (n / kBurstEvery) * kBurstEvery + kBurstEvery / 2;
      if (n >= burst_start && n < burst_start + kBurstLength) {
        const uint64_t last = burst_start + kBurstLength - 1;
        at = static_cast<int64_t>(std::floor(static_cast<double>(last) * kCyclesPerSample)) +
             static_cast<int64_t>(n - burst_start);
      }
      if (n == 0) at = 0;
      at = std::max<int64_t>(at, 0);
      uint64_t cycle = start + static_cast<uint64_t>(at);
      if (!due.empty()) cycle = std::max(cycle, due.back() + 1);
      due.push_back(cycle);
    }
    return due;
  }

  // Worst intake: a burst of eight that starts with a frame's last sample, on every other frame
  // from `parity`, so that frame ends late by up to 585 cycles and the next one on time
  std::vector<uint64_t> late_ends(uint64_t count, uint64_t start, int parity) {
    std::vector<uint64_t> due;
    const auto nominal = [](uint64_t n) {
      return static_cast<int64_t>(std::floor(static_cast<double>(n) * kCyclesPerSample));
    };
    int64_t burst_at = 0;
    uint64_t burst_first = 0;
    for (uint64_t n = 0; n < count; ++n) {
      int64_t at = nominal(n) + rng_->range(-kJitter, kJitter);
      const uint64_t frame = n / kFrameSamples;
      if (n % kFrameSamples == kFrameSamples - 1 && frame % 2 == static_cast<uint64_t>(parity)) {
        burst_first = n;
        burst_at = nominal(n + kBurstLength - 1) + rng_->range(-kJitter, kJitter);
      }
      if (burst_at != 0 && n < burst_first + kBurstLength) {
        at = burst_at + static_cast<int64_t>(n - burst_first);
      }
      if (n == 0) at = 0;
      at = std::max<int64_t>(at, 0);
      uint64_t cycle = start + static_cast<uint64_t>(at);
      if (!due.empty()) cycle = std::max(cycle, due.back() + 1);
      due.push_back(cycle);
    }
    return due;
  }

  // Each rail: noise, a tone and an offset, as 12-bit values, the same for both antennas
  void make_data(uint64_t count) {
    data_.clear();
    for (uint64_t n = 0; n < count; ++n) data_.push_back(sample_data(n));
  }

  void schedule(uint64_t count) {
    due_ = arrivals(count, bench_->cycles());
    make_data(count);
    accepted_ = 0;
    due_b_.clear();
    accepted_b_ = 0;
  }

  void schedule_both(uint64_t count, int b_parity) {
    const uint64_t start = bench_->cycles();
    due_ = late_ends(count, start, 0);
    due_b_ = late_ends(count, start, b_parity);
    accepted_ = 0;
    accepted_b_ = 0;
  }

  void set_b_enable(bool enable) { dut_->b_enable = enable; }
  void set_compare(bool compare) { compare_ = compare; }

  void reset() {
    dut_->rst_n = 0;
    for (int n = 0; n < kResetCycles && bench_->running(); ++n) cycle(true);
    dut_->rst_n = 1;
    ++segment_;
    frames_done_ = 0;
    frame_end_cycles_.clear();
    chan_end_cycles_.clear();
    written_cycles_.clear();
    b_end_cycles_.clear();
    equal_frames_ = 0;
    frame_end_stamps_.clear();
    reader_active_ = false;
  }

  // Send until `count` samples are taken; the first may be due in the first cycle
  void send(uint64_t count, bool first_cycle_check) {
    bool first = first_cycle_check;
    while (accepted_ < count && accepted_ < due_.size() && bench_->running()) {
      const bool taken = cycle(bench_->cycles() >= due_[accepted_]);
      if (first) {
        if (!taken) bench_->error("a transfer in the first cycle after reset was not taken");
        first = false;
      }
    }
  }

  void drain() {
    const uint64_t limit = bench_->cycles() + 4 * kFrameBudget;
    while ((frames_done_ < accepted_ / kFrameSamples || reader_active_) && bench_->running()) {
      cycle(false);
      if (bench_->cycles() > limit) {
        bench_->error("frames missing: %llu of %llu", (unsigned long long)frames_done_,
                      (unsigned long long)(accepted_ / kFrameSamples));
        break;
      }
    }
  }

  void report() const {
    bench_->progress("frame delay %llu to %llu cycles from the last sample on the stream, "
                     "pulse at least %llu cycles after both lanes were written, "
                     "queue peaks %u and %u of 8, %u overflow pulses, %llu B slips, "
                     "%llu frames with B equal to A",
                     (unsigned long long)latency_min_, (unsigned long long)latency_max_,
                     (unsigned long long)margin_,
                     queue_peak_, queue_peak_b_, overflows_, (unsigned long long)slips_,
                     (unsigned long long)equal_frames_);
  }

  uint64_t slips() const { return slips_; }
  uint64_t late_frames() const { return late_frames_; }
  uint64_t equal_frames() const { return equal_frames_; }

  uint64_t accepted() const { return accepted_; }
  uint64_t frames_done() const { return frames_done_; }

 private:
  // B's outputs equal A's once B's whole history has A's samples
  void compare_lanes() {
    if (!compare_) return;
    if (std::equal(std::begin(row_), std::end(row_), std::begin(row_b_))) {
      ++equal_frames_;
    } else {
      bench_->error("frame %u: B's outputs differ from A's with the same samples", row_frame_);
    }
  }

  uint32_t sample_data(uint64_t index) {
    const double angle = 2.0 * M_PI * 0.0371 * static_cast<double>(index);
    const double i = 100.0 + 300.0 * std::cos(angle) + 200.0 * rng_->normal();
    const double q = -80.0 + 300.0 * std::sin(angle) + 200.0 * rng_->normal();
    const auto rail = [](double value) {
      return static_cast<uint16_t>(static_cast<int16_t>(std::lround(std::clamp(value, -2048.0, 2047.0))));
    };
    return (static_cast<uint32_t>(rail(q)) << 16) | rail(i);
  }

  bool cycle(bool offer) {
    const uint64_t now = bench_->cycles();
    dut_->timebase = 1'000'000'000ull + now * 25 / 2;
    if (offer && !dut_->s_axis_tvalid) {
      dut_->s_axis_tdata = accepted_ < data_.size() ? data_[accepted_] : 0;
    }
    dut_->s_axis_tvalid = offer;
    const bool offer_b = accepted_b_ < due_b_.size() && now >= due_b_[accepted_b_];
    dut_->s_axis_b_tvalid = offer_b;
    if (offer_b) dut_->s_axis_b_tdata = data_[accepted_b_];
    dut_->rd_en = reader_active_;
    dut_->rd_bank = reader_bank_;
    dut_->rd_channel = reader_channel_;

    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    if (dut_->s_axis_tready != dut_->rst_n || dut_->s_axis_b_tready != dut_->rst_n) {
      bench_->error("s_axis_tready %u and s_axis_b_tready %u with rst_n %u", dut_->s_axis_tready,
                    dut_->s_axis_b_tready, dut_->rst_n);
    }
    if (dut_->rst_n && offer_b) {
      if (accepted_b_ % kFrameSamples == kFrameSamples - 1) b_end_cycles_.push_back(now);
      ++accepted_b_;
    }
    if (dut_->rst_n && dut_->frame_end_taken) chan_end_cycles_.push_back(now);
    if (dut_->rst_n && dut_->frame_written) written_cycles_.push_back(now);
    const bool taken = dut_->rst_n && dut_->s_axis_tvalid && dut_->s_axis_tready;
    if (taken) {
      const uint64_t index = accepted_;
      std::fprintf(inputs_, "%d %llu %d %d\n", segment_, (unsigned long long)index,
                   sign_extend(dut_->s_axis_tdata & 0xfff, 12),
                   sign_extend((dut_->s_axis_tdata >> 16) & 0xfff, 12));
      if (index % kFrameSamples == kFrameSamples - 1) {
        frame_end_cycles_.push_back(now);
        frame_end_stamps_.push_back(dut_->timebase);
      }
      ++accepted_;
    }
    if (dut_->rst_n && (dut_->overflow_event || dut_->overflow_event_b)) {
      ++overflows_;
      bench_->error("overflow at the full input rate on antenna %s",
                    dut_->overflow_event ? "A" : "B");
    }
    if (dut_->rst_n) {
      queue_peak_ = std::max<unsigned>(queue_peak_, dut_->queue_level);
      queue_peak_b_ = std::max<unsigned>(queue_peak_b_, dut_->queue_level_b);
      if (dut_->b_slip) ++slips_;
    }
    const bool read_issued = reader_active_;
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    bench_->step();
    if (taken) dut_->s_axis_tvalid = 0;

    if (read_issued) {
      row_[2 * reader_channel_] = sign_extend(dut_->rd_i, kSampleWidth);
      row_[2 * reader_channel_ + 1] = sign_extend(dut_->rd_q, kSampleWidth);
      row_b_[2 * reader_channel_] = sign_extend(dut_->rd_i_b, kSampleWidth);
      row_b_[2 * reader_channel_ + 1] = sign_extend(dut_->rd_q_b, kSampleWidth);
      if (reader_channel_ == kChannels - 1) {
        compare_lanes();
        std::fprintf(frames_, "%d %u %llu", segment_, row_frame_, (unsigned long long)row_stamp_);
        for (int value : row_) std::fprintf(frames_, " %d", value);
        std::fprintf(frames_, "\n");
        reader_active_ = false;
      } else {
        ++reader_channel_;
      }
    }
    if (dut_->rst_n && dut_->done) check_done();
    return taken;
  }

  void check_done() {
    const uint64_t expected = frames_done_;
    if (dut_->frame != (expected & 0xffff) || dut_->bank != (dut_->frame & 1)) {
      bench_->error("frame %u bank %u, expected frame %llu", dut_->frame, dut_->bank,
                    (unsigned long long)expected);
    }
    if (expected >= frame_end_cycles_.size() || expected >= chan_end_cycles_.size()) {
      bench_->error("done pulse for frame %llu before its last sample",
                    (unsigned long long)expected);
    } else {
      if (dut_->stamp != frame_end_stamps_[expected]) {
        bench_->error("frame %llu stamp %llu, expected %llu", (unsigned long long)expected,
                      (unsigned long long)dut_->stamp,
                      (unsigned long long)frame_end_stamps_[expected]);
      }
      if (expected < written_cycles_.size()) {
        margin_ = std::min(margin_, bench_->cycles() - written_cycles_[expected]);
      }
      // Counted from the cycle in which the last sample entered the channelizer
      const uint64_t latency = bench_->cycles() - chan_end_cycles_[expected];
      const uint64_t total = bench_->cycles() - frame_end_cycles_[expected];
      latency_min_ = std::min(latency_min_, total);
      latency_max_ = std::max(latency_max_, total);
      if (latency != kFrameDelay) {
        bench_->error("frame %llu announced %llu cycles after its last sample entered the "
                      "channelizer, expected %llu",
                      (unsigned long long)expected, (unsigned long long)latency,
                      (unsigned long long)kFrameDelay);
      }
    }
    // B is present unless its frame end reached the channelizer after the wait, counted from
    // A's frame end there; B's samples arrive in order, so the frame end is the last of them
    if (dut_->b_enable && frames_done_ > 0 && expected < chan_end_cycles_.size()) {
      const bool late = expected >= b_end_cycles_.size() ||
                        b_end_cycles_[expected] + kIngressLatency >
                            chan_end_cycles_[expected] + kWaitCycles;
      if (late) ++late_frames_;
      if (dut_->b_present == late) {
        bench_->error("frame %llu b_present %u, but B's frame end came %lld cycles after A's",
                      (unsigned long long)expected, dut_->b_present,
                      expected < b_end_cycles_.size()
                          ? (long long)(b_end_cycles_[expected] + kIngressLatency) -
                                (long long)chan_end_cycles_[expected]
                          : -1ll);
      }
    }
    ++frames_done_;
    reader_active_ = true;
    reader_bank_ = dut_->bank;
    reader_channel_ = 0;
    row_frame_ = dut_->frame;
    row_stamp_ = dut_->stamp;
    if (frames_done_ % 64 == 0) {
      bench_->progress("segment %d: %llu frames", segment_, (unsigned long long)frames_done_);
    }
  }

  VerilatedContext* context_;
  Vtb_front* dut_;
  tb::Bench* bench_;
  wr::Rng* rng_;
  FILE* inputs_ = nullptr;
  FILE* frames_ = nullptr;
  int segment_ = -1;
  std::vector<uint64_t> due_;
  uint64_t accepted_ = 0;
  uint64_t frames_done_ = 0;
  std::vector<uint64_t> frame_end_cycles_;
  std::vector<uint64_t> frame_end_stamps_;
  bool reader_active_ = false;
  unsigned reader_bank_ = 0;
  unsigned reader_channel_ = 0;
  unsigned row_frame_ = 0;
  uint64_t row_stamp_ = 0;
  int row_[2 * kChannels] = {};
  int row_b_[2 * kChannels] = {};
  std::vector<uint64_t> chan_end_cycles_;
  std::vector<uint64_t> written_cycles_;
  std::vector<uint64_t> b_end_cycles_;
  uint64_t late_frames_ = 0;
  uint64_t margin_ = ~0ull;
  std::vector<uint32_t> data_;
  std::vector<uint64_t> due_b_;
  uint64_t accepted_b_ = 0;
  unsigned queue_peak_b_ = 0;
  uint64_t slips_ = 0;
  uint64_t equal_frames_ = 0;
  bool compare_ = false;
  uint64_t latency_min_ = ~0ull;
  uint64_t latency_max_ = 0;
  unsigned queue_peak_ = 0;
  unsigned overflows_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_front>(context.get());
  const char* match = context->commandArgsPlusMatch("mode=");
  const std::string mode = (match && *match) ? std::string(match).substr(6) : "intake";
  const bool cross = tb::plusarg(context.get(), "cross", 0) != 0;
  const std::string name = "chan_" + mode + (cross ? "_cross" : "");
  tb::Bench bench(context.get(), name.c_str(), 1500000);
  wr::Rng rng(bench.seed());
  FrontTest test(context.get(), dut.get(), &bench, &rng);

  if (mode == "intake") {
    // Full rate with jitter of +/-39 cycles and a burst of 8 every 37 frames
    const uint64_t first_frames = 300;
    test.reset();
    test.schedule(first_frames * kFrameSamples + 40);
    bench.progress("%llu frames at 1.024 MS/s, jitter +/-%d cycles, bursts of %d",
                   (unsigned long long)first_frames, kJitter, kBurstLength);
    test.send(first_frames * kFrameSamples + 2, false);
    bench.progress("reset in mid-stream after %llu samples and %llu frames",
                   (unsigned long long)test.accepted(), (unsigned long long)test.frames_done());

    // Reset, then a transfer in the first cycle after it
    test.reset();
    const uint64_t second_frames = 200;
    test.schedule(second_frames * kFrameSamples);
    test.send(second_frames * kFrameSamples, true);
    test.drain();
  } else if (mode == "jitter") {
    // Both antennas with the same samples, each with its own jitter, and every other frame ending
    // with a burst of eight; +cross=1 puts B's bursts on the other frames
    const uint64_t frames = 240;
    test.set_b_enable(true);
    test.set_compare(!cross);
    test.make_data(frames * kFrameSamples);
    test.reset();
    test.schedule_both(frames * kFrameSamples, cross ? 1 : 0);
    bench.progress("%llu frames on both antennas at 1.024 MS/s, jitter +/-%d cycles, a burst of %d "
                   "from the last sample of every other frame, B's bursts on %s frames",
                   (unsigned long long)frames, kJitter, kBurstLength, cross ? "the other" : "the same");
    test.send(frames * kFrameSamples, true);
    test.drain();
    bench.progress("%llu frames with B's frame end more than %llu cycles after A's, %llu slips",
                   (unsigned long long)test.late_frames(), (unsigned long long)kWaitCycles,
                   (unsigned long long)test.slips());
    if (test.slips() != test.late_frames()) {
      bench.error("%llu slips for %llu late frames", (unsigned long long)test.slips(),
                  (unsigned long long)test.late_frames());
    }
    if (!cross && test.slips() != 0) {
      bench.error("%llu slips with B's bursts on A's frames", (unsigned long long)test.slips());
    }
    if (!cross && test.equal_frames() != test.frames_done()) {
      bench.error("B equal to A in %llu of %llu frames", (unsigned long long)test.equal_frames(),
                  (unsigned long long)test.frames_done());
    }
  } else {
    bench.error("unknown mode %s", mode.c_str());
  }
  test.report();
  dut->final();
  return bench.finish();
}
