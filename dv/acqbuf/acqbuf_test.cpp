// Search buffer unit tests

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_acqbuf.h"
#include "acqbuf_model.h"
#include "tb_util.h"
#include "verilated.h"

namespace {

using acqbuf::kChannels;
using acqbuf::kCombined;
using acqbuf::kStateSearch;

constexpr int kStateTiming = 2;
constexpr int kSlotCycles = 8;
constexpr int kResetCycles = 20;
constexpr int kReadChunk = 16;
constexpr int kReadGap = 8;
constexpr int kReadLatency = 2;
constexpr int kTapMax = 32767;

uint64_t Mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ULL;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ULL;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebULL;
  return value ^ (value >> 31);
}

uint64_t Hash(uint64_t seed, uint64_t a, uint64_t b, uint64_t c = 0) {
  return Mix(seed ^ Mix(a ^ Mix(b ^ Mix(c))));
}

double Uniform(uint64_t bits) { return (bits >> 11) * (1.0 / 9007199254740992.0); }

int ClampTap(double value) {
  return int(std::max(-32768.0, std::min(double(kTapMax), std::round(value))));
}

// What a channel's slot carries, chosen by the test before each frame
struct ChannelPlan {
  bool on = true;
  int state = kStateSearch;
  bool first = false;
  int epoch = 0;
  int rate = 5;
  int antenna = 0;
  bool sample = true;
  bool lane1_valid = true;
  double amplitude[2] = {2000.0, 2000.0};  // tap LSBs, per lane
};

// A window read in progress: its words and what each lane must return
struct ReadJob {
  acqbuf::Request request;
  int next = 0;
  bool dropped = false;
};

struct ReadExpect {
  int channel = 0;
  bool combined = false;
  uint32_t words[2] = {0, 0};
  ReadJob* job = nullptr;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Vtb_acqbuf* dut, tb::Bench* bench)
      : context_(context), dut_(dut), bench_(bench) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->tap_valid = 0;
    dut_->req_ready = 1;
    dut_->rd_en = 0;
  }

  ChannelPlan& plan(int channel) { return plans_[channel]; }
  uint64_t frame() const { return frame_; }
  uint64_t requests_checked() const { return requests_checked_; }
  uint64_t words_checked() const { return words_checked_; }
  uint64_t combined_requests() const { return combined_requests_; }
  uint64_t absent_requests() const { return absent_requests_; }
  const acqbuf::Model& model() const { return model_; }

  // Requests as the DUT sent them, with the model's window words, for the directed tests' own checks
  std::vector<acqbuf::Request>& seen() { return seen_; }

  void Reset() {
    dut_->rst_n = 0;
    dut_->tap_valid = 0;
    for (int n = 0; n < kResetCycles; ++n) Cycle();
    dut_->rst_n = 1;
    model_.Reset();
    expected_.clear();
  }

  // One frame: a slot of kSlotCycles for every channel, the tap pulse in its first cycle
  void RunFrame() {
    for (int channel = 0; channel < kChannels && bench_->running(); ++channel) {
      ChannelPlan& plan = plans_[channel];
      if (plan.on) DriveTap(channel, plan);
      Cycle();
      dut_->tap_valid = 0;
      for (int n = 1; n < kSlotCycles; ++n) Cycle();
      plan.first = false;
    }
    ++frame_;
  }

  // Run on until every request has been read back
  void Drain() {
    for (int n = 0; n < 20000 && bench_->running(); ++n) {
      if (expected_.empty() && jobs_.empty() && in_flight_.empty()) return;
      Cycle();
    }
    bench_->error("%zu requests and %zu reads still outstanding", expected_.size(), jobs_.size());
  }

 private:
  void DriveTap(int channel, const ChannelPlan& plan) {
    acqbuf::Slot slot;
    slot.channel = channel;
    slot.epoch = plan.epoch & 0xffff;
    slot.state = plan.state;
    slot.first = plan.first;
    slot.frame = int(frame_ & 0xffff);
    slot.rate = plan.rate;
    uint64_t bits = Hash(bench_->seed(), frame_, channel, 1);
    slot.search_range = int(bits & 0x3ff);
    slot.threshold = int((bits >> 10) & 0xffff);

    // Draw the aided settings from the same slot, so a request shows which slot they came from
    uint64_t aid_bits = Hash(bench_->seed(), frame_, channel, 6);
    slot.aid_active = (aid_bits & 1) != 0;
    slot.aid_range = int((aid_bits >> 1) & 0x3f);
    slot.aid_threshold = int((aid_bits >> 7) & 0xffff);
    slot.aid_frequency = uint32_t(aid_bits >> 23);
    slot.antenna = plan.antenna;
    slot.stamp = 0x0000567800000000ULL + frame_ * 15625ULL;
    slot.sample = plan.sample;
    slot.lane1_valid = plan.lane1_valid;
    acqbuf::Sample* samples[2] = {&slot.lane0, &slot.lane1};
    for (int lane = 0; lane < 2; ++lane) {
      double angle = 2.0 * M_PI * Uniform(Hash(bench_->seed(), frame_, channel, 2 + lane));
      double wobble = 0.8 + 0.4 * Uniform(Hash(bench_->seed(), frame_, channel, 4 + lane));
      double amplitude = plan.amplitude[lane] * wobble;
      samples[lane]->i = ClampTap(amplitude * std::cos(angle));
      samples[lane]->q = ClampTap(amplitude * std::sin(angle));
    }

    dut_->tap_valid = 1;
    dut_->tap_channel = channel;
    dut_->tap_epoch = slot.epoch;
    dut_->tap_state = slot.state;
    dut_->tap_first = slot.first;
    dut_->tap_frame = slot.frame;
    dut_->tap_rate = slot.rate;
    dut_->tap_search_range = slot.search_range;
    dut_->tap_threshold = slot.threshold;
    dut_->tap_aid_active = slot.aid_active;
    dut_->tap_aid_frequency = slot.aid_frequency;
    dut_->tap_aid_range = slot.aid_range;
    dut_->tap_aid_threshold = slot.aid_threshold;
    dut_->tap_antenna = slot.antenna;
    dut_->tap_stamp = slot.stamp;
    dut_->search_valid = slot.sample;
    dut_->search_i = int16_t(slot.lane0.i);
    dut_->search_q = int16_t(slot.lane0.q);
    dut_->lane1_valid = slot.lane1_valid;
    dut_->lane1_search_i = int16_t(slot.lane1.i);
    dut_->lane1_search_q = int16_t(slot.lane1.q);

    std::vector<acqbuf::Request> posted;
    if (model_.Take(slot, &posted)) clears_.push_back(channel);
    for (auto& request : posted) expected_.push_back(request);
  }

  // Stall the request port now and then, and read windows in chunks with gaps between them
  void DriveReads() {
    dut_->req_ready = (Hash(bench_->seed(), bench_->cycles(), 0, 30) % 5) != 0;
    dut_->rd_en = 0;

    // Read a new window's newest word at once, ahead of the job in progress and its gap, so that
    // it often meets the sample's write still waiting for the ring
    while (!urgent_.empty() && (urgent_.front()->next != 0 || urgent_.front()->dropped)) {
      urgent_.pop_front();
    }
    if (!urgent_.empty()) {
      IssueRead(urgent_.front());
      urgent_.pop_front();
      return;
    }
    if (gap_ > 0) {
      --gap_;
      return;
    }
    while (!jobs_.empty() && (jobs_.front()->dropped ||
                              jobs_.front()->next == int(jobs_.front()->request.words[0].size()))) {
      if (jobs_.front()->dropped || in_flight_.empty()) {
        retired_.push_back(std::move(jobs_.front()));
        jobs_.pop_front();
      } else {
        return;
      }
    }
    if (jobs_.empty()) return;
    IssueRead(jobs_.front().get());
    if (++chunk_ == kReadChunk) {
      chunk_ = 0;
      gap_ = kReadGap;
    }
  }

  void IssueRead(ReadJob* job) {
    const acqbuf::Request& request = job->request;
    // Read the newest word first, which may still wait in the write buffer, then the rest in order
    int count = int(request.words[0].size());
    int index = job->next == 0 ? count - 1 : job->next - 1;
    int word = (request.end_word - (count - 1 - index) + acqbuf::kRingWords) % acqbuf::kRingWords;
    dut_->rd_en = 1;
    dut_->rd_channel = request.channel;
    dut_->rd_word = word;
    ReadExpect expect;
    expect.channel = request.channel;
    expect.combined = request.combined;
    expect.words[0] = request.words[0][index];
    expect.words[1] = request.words[1][index];
    expect.job = job;
    in_flight_.push_back(expect);
    ++job->next;
  }

  void Cycle() {
    DriveReads();
    dut_->clk = 0;
    dut_->eval();

    // Sample the outputs before the rising edge
    if (dut_->rst_n) {
      if (dut_->clear_valid) Clear(dut_->clear_channel);
      if (dut_->req_valid && dut_->req_ready) CheckRequest();
      if (dut_->rd_valid) CheckRead();
    }
    if (dut_->rd_en) latency_.push_back(bench_->cycles());

    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    bench_->step();
  }

  // A restart drops the channel's reads, as the FFT drops its waiting request
  void Clear(int channel) {
    if (clears_.empty() || clears_.front() != channel) {
      bench_->error("clear of channel %d, expected %s%d", channel, clears_.empty() ? "none " : "",
                    clears_.empty() ? 0 : clears_.front());
    }
    if (!clears_.empty()) clears_.pop_front();
    for (auto& job : jobs_) {
      if (job->request.channel == channel) job->dropped = true;
    }
  }

  void CheckRequest() {
    if (expected_.empty()) {
      bench_->error("request of channel %d that the model did not post", int(dut_->req_channel));
      return;
    }
    acqbuf::Request expected = expected_.front();
    expected_.pop_front();
    char what[64];
    std::snprintf(what, sizeof what, "request of channel %d, end word %d", expected.channel,
                  expected.end_word);
    Expect(dut_->req_channel, expected.channel, what, "channel");
    Expect(dut_->req_epoch, expected.epoch, what, "epoch");
    Expect(dut_->req_log2_points, expected.log2_points, what, "log2_points");
    Expect(dut_->req_end_word, expected.end_word, what, "end_word");
    Expect(dut_->req_scale_first, expected.scale_first, what, "scale_first");
    Expect(dut_->req_scale_second, expected.scale_second, what, "scale_second");
    Expect(dut_->req_end_frame, expected.end_frame, what, "end_frame");
    Expect(dut_->req_end_stamp, expected.end_stamp, what, "end_stamp");
    Expect(dut_->req_search_range, expected.search_range, what, "search_range");
    Expect(dut_->req_threshold, expected.threshold, what, "threshold");
    Expect(dut_->req_aid_active, expected.aid_active, what, "aid_active");
    Expect(dut_->req_aid_frequency, expected.aid_frequency, what, "aid_frequency");
    Expect(dut_->req_aid_range, expected.aid_range, what, "aid_range");
    Expect(dut_->req_aid_threshold, expected.aid_threshold, what, "aid_threshold");
    Expect(dut_->req_combined, expected.combined, what, "combined");
    Expect(dut_->req_lane1_present, expected.lane1_present, what, "lane1_present");
    Expect(dut_->req_lane1_scale_first, expected.lane1_scale_first, what, "lane1_scale_first");
    Expect(dut_->req_lane1_scale_second, expected.lane1_scale_second, what, "lane1_scale_second");
    ++requests_checked_;
    if (expected.combined) ++combined_requests_;
    if (expected.combined && !expected.lane1_present) ++absent_requests_;

    acqbuf::Request seen = expected;
    seen.lane1_present = dut_->req_lane1_present;
    seen.lane1_scale_first = dut_->req_lane1_scale_first;
    seen.lane1_scale_second = dut_->req_lane1_scale_second;
    seen.scale_first = dut_->req_scale_first;
    seen.scale_second = dut_->req_scale_second;
    seen_.push_back(seen);

    std::unique_ptr<ReadJob> job(new ReadJob());
    job->request = expected;
    urgent_.push_back(job.get());
    jobs_.push_back(std::move(job));
  }

  void CheckRead() {
    if (in_flight_.empty() || latency_.empty()) {
      bench_->error("ring data without a read");
      return;
    }
    ReadExpect expect = in_flight_.front();
    in_flight_.pop_front();
    uint64_t issued = latency_.front();
    latency_.pop_front();
    if (bench_->cycles() - issued != uint64_t(kReadLatency)) {
      bench_->error("ring data %llu cycles after its read", (unsigned long long)(bench_->cycles() - issued));
    }
    if (expect.job->dropped) return;
    char what[64];
    std::snprintf(what, sizeof what, "ring read of channel %d", expect.channel);
    Expect(dut_->rd_data, expect.words[0], what, "lane 0 word");
    if (expect.combined) Expect(dut_->rd_data_lane1, expect.words[1], what, "lane 1 word");
    words_checked_ += expect.combined ? 2 : 1;
  }

  bool Expect(uint64_t seen, uint64_t expected, const char* what, const char* field) {
    if (seen == expected) return true;
    bench_->error("%s: %s is 0x%llx, expected 0x%llx", what, field, (unsigned long long)seen,
                  (unsigned long long)expected);
    return false;
  }

  VerilatedContext* context_;
  Vtb_acqbuf* dut_;
  tb::Bench* bench_;
  acqbuf::Model model_;
  ChannelPlan plans_[kChannels];
  std::deque<acqbuf::Request> expected_;
  std::deque<int> clears_;
  std::deque<std::unique_ptr<ReadJob>> jobs_;
  std::deque<ReadJob*> urgent_;
  std::vector<std::unique_ptr<ReadJob>> retired_;
  std::deque<ReadExpect> in_flight_;
  std::deque<uint64_t> latency_;
  std::vector<acqbuf::Request> seen_;
  uint64_t frame_ = 0;
  int chunk_ = 0;
  int gap_ = 0;
  uint64_t requests_checked_ = 0;
  uint64_t words_checked_ = 0;
  uint64_t combined_requests_ = 0;
  uint64_t absent_requests_ = 0;
};

// Every channel with its own rate, antenna setting and level on each lane, restarting now and
// then, B dropping out in runs of slots, and both lanes driven to full scale in some stretches.
// Channel 0 searches combined from start to end, so that both of its rings wrap.
int RunLanes(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  const int frames = 3200;
  int epoch[kChannels] = {};
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelPlan& plan = harness.plan(channel);
      const uint64_t period = channel == 0 ? frames : 200 + Hash(seed, channel, 100) % 700;
      const uint64_t segment = frame / period;
      const uint64_t bits = Hash(seed, channel, segment, 101);
      if (frame % period == 0) {
        plan.first = true;
        plan.epoch = ++epoch[channel];
        plan.antenna = channel == 0 ? kCombined : int(bits % 4);
        plan.state = (bits >> 2) % 5 == 0 && channel != 0 ? kStateTiming : kStateSearch;
        plan.rate = int(((bits >> 5) + channel) % 6);
      }

      // Levels change every 96 frames: quiet, in range or far over full scale
      for (int lane = 0; lane < 2; ++lane) {
        const uint64_t level = Hash(seed, channel, frame / 96, 110 + lane) % 8;
        const double levels[8] = {60.0, 150.0, 400.0, 1500.0, 4000.0, 12000.0, 40000.0, 90000.0};
        plan.amplitude[lane] = levels[level];
      }
      plan.sample = channel == 0 || Hash(seed, channel, frame, 120) % 16 != 0;
      const bool run_absent = Hash(seed, channel, frame / 50, 121) % 6 == 0;
      plan.lane1_valid = !run_absent && Hash(seed, channel, frame, 122) % 300 != 0;
      plan.on = channel == 0 || Hash(seed, channel, segment, 123) % 10 != 0;
    }
    harness.RunFrame();
    if (frame % 400 == 0) {
      bench.progress("lanes: frame %d of %d, %llu requests and %llu ring words checked", frame, frames,
                     (unsigned long long)harness.requests_checked(),
                     (unsigned long long)harness.words_checked());
    }
  }
  harness.Drain();
  bench.progress("lanes: %llu requests checked, %llu of them combined and %llu of those without B",
                 (unsigned long long)harness.requests_checked(),
                 (unsigned long long)harness.combined_requests(),
                 (unsigned long long)harness.absent_requests());
  if (harness.combined_requests() == 0) bench.error("no combined window");
  if (harness.absent_requests() == 0) bench.error("no combined window without B");
  if (harness.model().accepted(0) <= uint64_t(acqbuf::kRingWords) * 4) {
    bench.error("channel 0 wrote %llu samples, too few to wrap its ring",
                (unsigned long long)harness.model().accepted(0));
  }
  return 0;
}

// Lane 1's scale restarts with the channel: driven to the top while combined, left stale while the
// channel runs in the A setting, then expected back at the reset scale after the next restart
int RunRestart(Harness& harness, tb::Bench& bench) {
  const int channels = 4;
  for (int channel = 0; channel < kChannels; ++channel) harness.plan(channel).on = channel < channels;

  // Full scale on lane 1 of every channel, lane 0 in its dead band
  for (int channel = 0; channel < channels; ++channel) {
    ChannelPlan& plan = harness.plan(channel);
    plan.first = true;
    plan.epoch = 1;
    plan.rate = 5;
    plan.antenna = kCombined;
    plan.amplitude[0] = 100.0;
    plan.amplitude[1] = 90000.0;
  }
  for (int frame = 0; frame < 600 && bench.running(); ++frame) harness.RunFrame();
  for (int channel = 0; channel < channels; ++channel) {
    int scale = harness.model().scale(channel, 1);
    bench.progress("restart: channel %d lane 1 scale %d after full scale", channel, scale);
    if (scale != acqbuf::kScaleMax) bench.error("channel %d: lane 1 scale only reached %d", channel, scale);
  }

  // Channels 0 and 1 go to the A setting for a while, 2 restarts combined at once, 3 stays
  size_t mark_a = harness.seen().size();
  for (int channel = 0; channel < 3; ++channel) {
    ChannelPlan& plan = harness.plan(channel);
    plan.first = true;
    plan.epoch = 2;
    plan.antenna = channel < 2 ? 0 : kCombined;
    plan.amplitude[1] = 100.0;
  }
  for (int frame = 0; frame < 300 && bench.running(); ++frame) harness.RunFrame();

  // Back to combined with lane 1 in its dead band
  size_t mark_combined = harness.seen().size();
  for (int channel = 0; channel < 2; ++channel) {
    ChannelPlan& plan = harness.plan(channel);
    plan.first = true;
    plan.epoch = 3;
    plan.antenna = kCombined;
  }
  harness.plan(3).amplitude[1] = 100.0;
  for (int frame = 0; frame < 300 && bench.running(); ++frame) harness.RunFrame();
  harness.Drain();

  // The first combined window of each restarted channel must start from the reset scale
  bool first_seen[channels] = {};
  for (size_t n = mark_a; n < harness.seen().size(); ++n) {
    const acqbuf::Request& request = harness.seen()[n];
    bool restarted = (request.channel < 2 && n >= mark_combined) || request.channel == 2;
    if (!restarted || !request.combined || first_seen[request.channel]) continue;
    first_seen[request.channel] = true;
    bench.progress("restart: channel %d first window after the restart: lane 1 scales %d and %d",
                   request.channel, request.lane1_scale_first, request.lane1_scale_second);
    if (request.lane1_scale_first != acqbuf::kScaleReset ||
        request.lane1_scale_second != acqbuf::kScaleReset) {
      bench.error("channel %d: lane 1 scales %d and %d after the restart, expected %d", request.channel,
                  request.lane1_scale_first, request.lane1_scale_second, acqbuf::kScaleReset);
    }
  }
  for (int channel = 0; channel < 3; ++channel) {
    if (!first_seen[channel]) bench.error("channel %d: no window after the restart", channel);
  }
  return 0;
}

// One absent slot clears lane1_present of exactly the two windows whose hops hold the slot. A slot
// without a sample belongs to the hop of the next sample, and a settling slot to no hop.
int RunPresent(Harness& harness, tb::Bench& bench) {
  struct Case {
    int channel;
    int sample;    // samples after the settling ones, or -1 for a settling sample
    bool writes;   // the absent slot carries a search sample
  };
  const Case cases[] = {{0, 150, true}, {1, 191, true}, {2, 192, true},
                        {3, 150, false}, {4, -1, true}, {5, 63, true}};
  const int count = int(sizeof cases / sizeof cases[0]);
  const int hop = 64;
  for (int channel = 0; channel < kChannels; ++channel) harness.plan(channel).on = channel < count;
  for (int channel = 0; channel < count; ++channel) {
    ChannelPlan& plan = harness.plan(channel);
    plan.first = true;
    plan.epoch = 7;
    plan.rate = 5;
    plan.antenna = kCombined;
    plan.amplitude[0] = 300.0;
    plan.amplitude[1] = 300.0;
  }
  // The restart slot's sample is the first of the settling ones, so sample s comes in frame 24 + s
  const int frames = acqbuf::kSettleSamples + 8 * hop + 1;
  int absent_frame[kChannels];
  for (int channel = 0; channel < count; ++channel) {
    const Case& c = cases[channel];
    absent_frame[channel] = c.sample < 0 ? 10 : acqbuf::kSettleSamples + c.sample;
  }
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    for (int channel = 0; channel < count; ++channel) {
      ChannelPlan& plan = harness.plan(channel);
      const bool absent = frame == absent_frame[channel];
      plan.lane1_valid = !absent;
      plan.sample = !absent || cases[channel].writes;
    }
    harness.RunFrame();
  }
  harness.Drain();

  // Window j of a channel holds samples 64 j to 64 j + 127
  int windows[kChannels] = {};
  for (const acqbuf::Request& request : harness.seen()) {
    const int channel = request.channel;
    const Case& c = cases[channel];
    const int j = windows[channel]++;
    bool expected = true;
    if (c.sample >= 0) expected = c.sample < hop * j || c.sample >= hop * j + 2 * hop;
    if (request.lane1_present != expected) {
      bench.error("channel %d window %d: lane1_present %d, expected %d", channel, j, request.lane1_present,
                  expected);
    }
  }
  for (int channel = 0; channel < count; ++channel) {
    bench.progress("present: channel %d, %d windows checked", channel, windows[channel]);
    if (windows[channel] < 6) bench.error("channel %d: only %d windows", channel, windows[channel]);
  }
  return 0;
}

// Antennas 13 dB apart, each channel adopted from the A setting to the B setting and back. Lane 0
// carries the adopted antenna, so its level jumps by 13 dB at each adoption. The first windows
// after an adoption must start from the restarted scale, and their levels are reported.
int RunAntenna(Harness& harness, tb::Bench& bench) {
  struct Plan {
    int rate;
    double level_a;
    double level_b;
  };
  const double apart = std::pow(10.0, 13.0 / 20.0);
  const Plan plans[] = {{5, 150.0, 150.0 * apart}, {5, 150.0 * apart, 150.0},
                        {4, 60.0, 60.0 * apart},   {5, 400.0 * apart, 400.0}};
  const int count = int(sizeof plans / sizeof plans[0]);
  const int control = count;  // stays in the A setting and restarts at the same times
  const int stretch = 900;
  for (int channel = 0; channel < kChannels; ++channel) harness.plan(channel).on = channel <= control;
  for (int channel = 0; channel <= control; ++channel) {
    ChannelPlan& plan = harness.plan(channel);
    const Plan& setting = plans[channel < count ? channel : 0];
    plan.first = true;
    plan.epoch = 1;
    plan.rate = setting.rate;
    plan.antenna = 0;
    plan.amplitude[0] = setting.level_a;
    plan.amplitude[1] = setting.level_b;
  }

  // Settle on A, adopt B, adopt A again
  size_t marks[2] = {0, 0};
  uint64_t adoptions[2] = {0, 0};
  for (int phase = 0; phase < 3 && bench.running(); ++phase) {
    if (phase > 0) {
      marks[phase - 1] = harness.seen().size();
      adoptions[phase - 1] = harness.frame();
      for (int channel = 0; channel <= control; ++channel) {
        ChannelPlan& plan = harness.plan(channel);
        const Plan& setting = plans[channel < count ? channel : 0];
        plan.first = true;
        plan.epoch = 1 + phase;
        if (channel == control) continue;
        plan.antenna = phase == 1 ? 1 : 0;
        plan.amplitude[0] = phase == 1 ? setting.level_b : setting.level_a;
      }
      bench.progress("antenna: frame %llu, channels 0 to %d adopt the %s setting",
                     (unsigned long long)harness.frame(), count - 1, phase == 1 ? "B" : "A");
    }
    for (int frame = 0; frame < stretch && bench.running(); ++frame) harness.RunFrame();
  }
  harness.Drain();

  // First two windows of each channel after each adoption
  const int restarted = acqbuf::kScaleReset;
  for (int phase = 0; phase < 2; ++phase) {
    const size_t end = phase == 0 ? marks[1] : harness.seen().size();
    for (int channel = 0; channel <= control; ++channel) {
      int index = 0;
      for (size_t n = marks[phase]; n < end && index < 2; ++n) {
        const acqbuf::Request& request = harness.seen()[n];
        if (request.channel != channel) continue;
        int clipped = 0;
        int level = 0;
        for (uint32_t word : request.words[0]) {
          for (int byte = 0; byte < 4; ++byte) {
            const int i = int(int8_t(uint8_t(word >> (8 * byte)) << 4) >> 4);
            const int q = int(int8_t(uint8_t(word >> (8 * byte)) & 0xf0) >> 4);
            clipped += (std::abs(i) == 7) + (std::abs(q) == 7);
            level += std::abs(i) + std::abs(q);
          }
        }
        const int samples = 4 * int(request.words[0].size());
        bench.progress("antenna: channel %d, %s window %d after the adoption at frame %llu: scales "
                       "%d and %d, %.1f %% of rails clipped, mean |q_I| + |q_Q| %.2f",
                       channel, channel == control ? "control" : phase == 0 ? "B" : "A", index,
                       (unsigned long long)adoptions[phase], request.scale_first,
                       request.scale_second, 50.0 * clipped / samples, double(level) / samples);
        if (index == 0 && channel != control && request.scale_first != restarted) {
          bench.error("channel %d: first window after adopting %s quantised at scale %d, the "
                      "restarted scale is %d", channel, phase == 0 ? "B" : "A",
                      request.scale_first, restarted);
        }
        ++index;
      }
      if (index < 2) bench.error("channel %d: %d windows after the adoption", channel, index);
    }
  }
  return 0;
}

// Search samples every 16th slot as the DDC gives them, and lane1_valid clear in slots without a
// sample. A window keeps lane 1 only if B was present in every slot of its two hops, so exactly
// the windows whose hops hold the clear slots lose lane1_present.
int RunSlip(Harness& harness, tb::Bench& bench) {
  struct Case {
    int sample;  // the clear slots follow this window sample, or -1 for none
    int slots;   // clear slots in a row, none of them with a sample
  };
  const Case cases[] = {{158, 1}, {222, 9}, {94, 15}, {-1, 0}, {-20, 3}, {191, 4}};
  const int count = int(sizeof cases / sizeof cases[0]);
  const int spacing = 16;
  const int hop = 64;
  for (int channel = 0; channel < kChannels; ++channel) harness.plan(channel).on = channel < count;
  for (int channel = 0; channel < count; ++channel) {
    ChannelPlan& plan = harness.plan(channel);
    plan.first = true;
    plan.epoch = 9;
    plan.rate = 5;
    plan.antenna = kCombined;
    plan.amplitude[0] = 300.0;
    plan.amplitude[1] = 300.0;
  }

  // Slot k of a channel after its restart writes a sample when k mod 16 is 0. The restart slot's
  // sample is the first of the settling ones, so window sample m (from 0) comes in slot
  // 16 (24 + m), and a negative m names a settling sample.
  auto slot_of = [&](int sample) { return spacing * (acqbuf::kSettleSamples + sample); };
  const int frames = slot_of(8 * hop) + 1;
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    for (int channel = 0; channel < count; ++channel) {
      ChannelPlan& plan = harness.plan(channel);
      const Case& c = cases[channel];
      const int first_clear = c.sample == -1 ? -1 : slot_of(c.sample) + 1;
      plan.sample = frame % spacing == 0;
      plan.lane1_valid = c.sample == -1 || frame < first_clear || frame >= first_clear + c.slots;
    }
    harness.RunFrame();
  }
  harness.Drain();

  // Window j holds hops j and j + 1, and the clear slots belong to the hop of sample m + 1
  int windows[kChannels] = {};
  for (const acqbuf::Request& request : harness.seen()) {
    const int channel = request.channel;
    const Case& c = cases[channel];
    const int j = windows[channel]++;
    const int s = c.sample;
    const int h = s + 1 >= 0 ? (s + 1) / hop : -1;
    const bool spans = c.sample != -1 && h >= 0 && (h == j || h == j + 1);
    if (request.lane1_present == spans) {
      bench.error("channel %d window %d: lane1_present %d with B absent in %d slots after sample "
                  "%d", channel, j, request.lane1_present, c.slots, s);
    }
  }
  for (int channel = 0; channel < count; ++channel) {
    bench.progress("slip: channel %d, %d windows checked", channel, windows[channel]);
    if (windows[channel] < 6) bench.error("channel %d: only %d windows", channel, windows[channel]);
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("test=");
  std::string test = (match && *match) ? std::string(match).substr(6) : std::string("lanes");
  std::string name = "acqbuf_" + test;
  tb::Bench bench(context.get(), name.c_str(), 40000000ULL);
  auto dut = std::make_unique<Vtb_acqbuf>(context.get());
  Harness harness(context.get(), dut.get(), &bench);
  harness.Reset();

  if (test == "lanes") {
    RunLanes(harness, bench);
  } else if (test == "restart") {
    RunRestart(harness, bench);
  } else if (test == "present") {
    RunPresent(harness, bench);
  } else if (test == "antenna") {
    RunAntenna(harness, bench);
  } else if (test == "slip") {
    RunSlip(harness, bench);
  } else {
    bench.error("unknown test '%s'", test.c_str());
  }
  bench.progress("%llu window requests and %llu ring words checked against the model",
                 (unsigned long long)harness.requests_checked(),
                 (unsigned long long)harness.words_checked());
  dut->final();
  return bench.finish();
}
