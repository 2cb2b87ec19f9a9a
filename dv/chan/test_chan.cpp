// Channelizer unit test

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_chan.h"
#include "tb_util.h"
#include "wr_rng.h"

namespace {

constexpr int kChannels = 32;
constexpr int kFrameSamples = 16;
constexpr int kSettleFrames = 24;
constexpr double kCyclesPerSample = 78.125;
constexpr uint64_t kFrameBudget = 1250;
constexpr int kResetCycles = 16;
constexpr int kSampleWidth = 18;
constexpr double kPeakLimit = 30000.0;

// Bins of a complex tone are counted in cycles per `period` samples
struct Tone {
  int bin;
  int period;
  double amplitude;
  double phase;
};

// Arrival of samples: the nominal rate, every cycle, or random gaps
enum class Pace { kNominal, kBackToBack, kRandomGaps };

struct Stream {
  std::vector<int16_t> i;
  std::vector<int16_t> q;
};

// Centre of channel k in bins of 1.024 MHz / period, odd-stacked
int channel_centre(int channel, int period) {
  const int spacing = period / kChannels;
  const int signed_channel = channel < kChannels / 2 ? channel : channel - kChannels;
  return signed_channel * spacing + spacing / 2;
}

std::vector<std::complex<double>> synthesize(const std::vector<Tone>& tones, size_t length) {
  std::vector<std::complex<double>> signal(length);
  for (const Tone& tone : tones) {
    const double step = 2.0 * M_PI * tone.bin / tone.period;
    for (size_t n = 0; n < length; ++n) {
      const double angle = std::fmod(step * static_cast<double>(n), 2.0 * M_PI) + tone.phase;
      signal[n] += std::polar(tone.amplitude, angle);
    }
  }
  return signal;
}

int sign_extend(uint32_t value, int width) {
  const int shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

int16_t to_sample(double value) {
  return static_cast<int16_t>(std::lround(std::clamp(value, -32768.0, 32767.0)));
}

class ChanTest {
 public:
  ChanTest(VerilatedContext* context, Vtb_chan* dut, tb::Bench* bench, wr::Rng* rng)
      : context_(context), dut_(dut), bench_(bench), rng_(rng) {
    inputs_ = std::fopen("input.txt", "w");
    frames_ = std::fopen("frames.txt", "w");
    if (inputs_ == nullptr || frames_ == nullptr) {
      bench_->error("cannot open the output files in the run folder");
    }
    dut_->rst_n = 0;
    dut_->in_valid = 0;
    dut_->in_frame_end = 0;
    dut_->rd_en = 0;
  }

  ~ChanTest() {
    if (inputs_ != nullptr) std::fclose(inputs_);
    if (frames_ != nullptr) std::fclose(frames_);
  }

  // Hold reset, with a sample on offer when asked
  void reset(int cycles) {
    dut_->rst_n = 0;
    for (int n = 0; n < cycles && bench_->running(); ++n) {
      cycle();
    }
    dut_->rst_n = 1;
    ++segment_;
    accepted_ = 0;
    frames_done_ = 0;
    frame_end_cycles_.clear();
    frame_end_stamps_.clear();
    reader_active_ = false;
  }

  void set_pace(Pace pace) { pace_ = pace; }

  // Offer a stream at the set pace, the first sample at once
  void send(const Stream& stream, size_t count, bool first_cycle_check) {
    stream_ = &stream;
    limit_ = std::min(count, stream.i.size());
    if (accepted_ == 0) stream_start_ = next_due_ = bench_->cycles();
    bool first = first_cycle_check;
    while (accepted_ < limit_ && bench_->running()) {
      offer_ = bench_->cycles() >= due();
      const bool taken = cycle();
      if (first) {
        if (!taken) {
          bench_->error("a sample offered in the first cycle after reset was not taken");
        }
        first = false;
      }
    }
    offer_ = false;
  }

  // Stop offering at `cycle_count` cycles into the stream
  void send_until(const Stream& stream, uint64_t cycle_count) {
    stream_ = &stream;
    limit_ = stream.i.size();
    if (accepted_ == 0) stream_start_ = next_due_ = bench_->cycles();
    const uint64_t end = bench_->cycles() + cycle_count;
    while (bench_->cycles() < end && accepted_ < limit_ && bench_->running()) {
      offer_ = bench_->cycles() >= due();
      cycle();
    }
  }

  // Run until every complete frame sent has been read out
  void drain() {
    const uint64_t limit = bench_->cycles() + 4 * kFrameBudget;
    while ((frames_done_ < accepted_ / kFrameSamples || reader_active_) && bench_->running()) {
      offer_ = false;
      cycle();
      if (bench_->cycles() > limit) {
        bench_->error("frames missing: %llu of %llu after the stream",
                      (unsigned long long)frames_done_,
                      (unsigned long long)(accepted_ / kFrameSamples));
        break;
      }
    }
  }

  // Cycles from the last accepted sample of a frame to its done pulse
  void report_latency() const {
    if (latency_count_ > 0) {
      bench_->progress("frame latency %llu to %llu cycles (budget %llu)",
                       (unsigned long long)latency_min_, (unsigned long long)latency_max_,
                       (unsigned long long)kFrameBudget);
    }
  }

  uint64_t accepted() const { return accepted_; }
  uint64_t frames_done() const { return frames_done_; }
  uint64_t last_frame_end_cycle() const {
    return frame_end_cycles_.empty() ? 0 : frame_end_cycles_.back();
  }

 private:
  // Arrival of the next sample
  uint64_t due() const {
    switch (pace_) {
      case Pace::kBackToBack:
        return 0;
      case Pace::kRandomGaps:
        return next_due_;
      default:
        return stream_start_ +
               static_cast<uint64_t>(std::floor(static_cast<double>(accepted_) * kCyclesPerSample));
    }
  }

  uint64_t stamp_of(uint64_t index) const {
    return (static_cast<uint64_t>(segment_) << 56) | (0x5a5ull << 40) | (index * 977 + 13);
  }

  // A gain that changes inside frames as well as between them
  static unsigned gain_of(uint64_t index) { return static_cast<unsigned>((index * 5 / 37) & 127); }

  bool cycle() {
    // Offer the next sample and hold it until taken
    const bool offering = dut_->rst_n ? offer_ && accepted_ < limit_ : offer_ && stream_ != nullptr;
    dut_->in_valid = offering;
    if (offering) {
      const uint64_t index = accepted_;
      dut_->in_i = stream_->i[index];
      dut_->in_q = stream_->q[index];
      dut_->in_frame_end = (index % kFrameSamples) == kFrameSamples - 1;
      dut_->in_stamp = stamp_of(index);
      dut_->in_gain = gain_of(index);
    }

    // Read the channel outputs after each done pulse
    dut_->rd_en = reader_active_;
    dut_->rd_bank = reader_bank_;
    dut_->rd_channel = reader_channel_;

    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    if (!dut_->rst_n && dut_->in_ready) {
      bench_->error("in_ready high in reset");
    }
    const bool taken = dut_->rst_n && offering && dut_->in_ready;
    const bool read_issued = reader_active_;
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    bench_->step();

    if (taken) {
      const uint64_t index = accepted_;
      std::fprintf(inputs_, "%d %llu %d %d\n", segment_, (unsigned long long)index,
                   stream_->i[index], stream_->q[index]);
      if (index % kFrameSamples == kFrameSamples - 1) {
        frame_end_cycles_.push_back(bench_->cycles());
        frame_end_stamps_.push_back(stamp_of(index));
      }
      ++accepted_;
      next_due_ = bench_->cycles() + static_cast<uint64_t>(rng_->range(0, 100));
    }
    if (read_issued) {
      row_[2 * reader_channel_] = sign_extend(dut_->rd_i, kSampleWidth);
      row_[2 * reader_channel_ + 1] = sign_extend(dut_->rd_q, kSampleWidth);
      if (reader_channel_ == kChannels - 1) {
        std::fprintf(frames_, "%d %u %llu", segment_, row_frame_, (unsigned long long)row_stamp_);
        for (int value : row_) std::fprintf(frames_, " %d", value);
        std::fprintf(frames_, "\n");
        reader_active_ = false;
      } else {
        ++reader_channel_;
      }
    }
    if (dut_->rst_n && dut_->done) {
      check_done();
    }
    return taken;
  }

  void check_done() {
    const uint64_t expected = frames_done_;
    if (reader_active_) {
      bench_->error("done pulse while frame %u is still being read", row_frame_);
    }
    if (dut_->frame != (expected & 0xffff)) {
      bench_->error("frame number %u, expected %llu", dut_->frame, (unsigned long long)expected);
    }
    if (dut_->bank != (dut_->frame & 1)) {
      bench_->error("frame %u in bank %u", dut_->frame, dut_->bank);
    }
    if (expected >= frame_end_cycles_.size()) {
      bench_->error("done pulse for frame %llu before its last sample",
                    (unsigned long long)expected);
    } else {
      if (dut_->stamp != frame_end_stamps_[expected]) {
        bench_->error("frame %llu stamp 0x%llx, expected 0x%llx", (unsigned long long)expected,
                      (unsigned long long)dut_->stamp,
                      (unsigned long long)frame_end_stamps_[expected]);
      }
      const unsigned gain = gain_of(expected * kFrameSamples + kFrameSamples - 1);
      if (dut_->gain != gain) {
        bench_->error("frame %llu gain %u, expected %u", (unsigned long long)expected, dut_->gain,
                      gain);
      }
      const uint64_t latency = bench_->cycles() - frame_end_cycles_[expected];
      latency_min_ = std::min(latency_min_, latency);
      latency_max_ = std::max(latency_max_, latency);
      ++latency_count_;
      if (latency > kFrameBudget) {
        bench_->error("frame %llu took %llu cycles", (unsigned long long)expected,
                      (unsigned long long)latency);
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
  Vtb_chan* dut_;
  tb::Bench* bench_;
  wr::Rng* rng_;
  FILE* inputs_ = nullptr;
  FILE* frames_ = nullptr;

  Pace pace_ = Pace::kNominal;
  uint64_t next_due_ = 0;
  int segment_ = -1;
  uint64_t stream_start_ = 0;
  const Stream* stream_ = nullptr;
  size_t limit_ = 0;
  bool offer_ = false;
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

  uint64_t latency_min_ = ~0ull;
  uint64_t latency_max_ = 0;
  uint64_t latency_count_ = 0;
};

// Tones in every passband: edge points and five inside, unique bins modulo the output period
std::vector<Tone> mask_tones(wr::Rng& rng, int period) {
  std::vector<Tone> tones;
  const int edge = period / 128;
  for (int channel = 0; channel < kChannels; ++channel) {
    const int slot = channel >> 1;
    std::vector<int> offsets = {-edge + slot, edge - slot};
    for (int j = 0; j < 5; ++j) {
      offsets.push_back(-44 * edge / 64 + slot + 16 * j);
    }
    for (int offset : offsets) {
      tones.push_back({channel_centre(channel, period) + offset, period, 1.0,
                       rng.uniform(0.0, 2.0 * M_PI)});
    }
  }
  return tones;
}

// Scale the tones so that no sample exceeds the peak limit
void fit_amplitude(std::vector<Tone>& tones, size_t length) {
  auto signal = synthesize(tones, length);
  double peak = 0.0;
  for (const auto& value : signal) {
    peak = std::max({peak, std::abs(value.real()), std::abs(value.imag())});
  }
  for (Tone& tone : tones) tone.amplitude *= kPeakLimit / peak;
}

Stream make_stream(const std::vector<Tone>& tones, size_t length,
                   const std::vector<std::complex<double>>& offsets) {
  auto signal = synthesize(tones, length);
  Stream stream;
  for (size_t n = 0; n < length; ++n) {
    const std::complex<double> value = signal[n] + offsets[n];
    stream.i.push_back(to_sample(value.real()));
    stream.q.push_back(to_sample(value.imag()));
  }
  return stream;
}

void write_tones(const std::vector<Tone>& tones) {
  FILE* file = std::fopen("tones.txt", "w");
  if (file == nullptr) return;
  for (const Tone& tone : tones) {
    std::fprintf(file, "%d %d %.9f %.9f\n", tone.bin, tone.period, tone.amplitude, tone.phase);
  }
  std::fclose(file);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_chan>(context.get());
  const char* match = context->commandArgsPlusMatch("mode=");
  const std::string mode = (match && *match) ? std::string(match).substr(6) : "mask";
  const std::string name = "chan_" + mode;
  tb::Bench bench(context.get(), name.c_str(), 1500000);
  wr::Rng rng(bench.seed());
  ChanTest test(context.get(), dut.get(), &bench, &rng);

  if (mode == "mask") {
    // Tones in all 32 passbands, 24 frames to fill the history and 512 to analyse
    const int period = 8192;
    const size_t length = (kSettleFrames + 512) * kFrameSamples;
    auto tones = mask_tones(rng, period);
    fit_amplitude(tones, length);
    write_tones(tones);
    bench.progress("mask: %zu tones of amplitude %.1f, %zu samples", tones.size(),
                   tones[0].amplitude, length);
    const Stream stream =
        make_stream(tones, length, std::vector<std::complex<double>>(length, {0.0, 0.0}));
    test.reset(kResetCycles);
    test.send(stream, length, true);
    test.drain();
  } else if (mode == "dc") {
    // Tones in channels 0 and 31 over a DC offset, then a DC step
    const int period = 4096;
    const size_t half = (kSettleFrames + 256) * kFrameSamples;
    std::vector<Tone> tones = {{channel_centre(0, period) + 8, period, 2000.0, 0.3},
                               {channel_centre(31, period) - 12, period, 2000.0, 1.1}};
    write_tones(tones);
    std::vector<std::complex<double>> offsets(2 * half, {8000.0, -6000.0});
    std::fill(offsets.begin() + half, offsets.end(), std::complex<double>(-5000.0, 3000.0));
    bench.progress("dc: offset (8000, -6000) then (-5000, 3000) after %zu samples", half);
    const Stream stream = make_stream(tones, 2 * half, offsets);
    test.reset(kResetCycles);
    test.send(stream, 2 * half, true);
    test.drain();
  } else if (mode == "flow") {
    // Noise at the nominal rate, every cycle and with random gaps, with resets in a
    // filter pass and in the transform
    Stream noise;
    for (int n = 0; n < 48 * kFrameSamples; ++n) {
      noise.i.push_back(to_sample(4000.0 * rng.normal()));
      noise.q.push_back(to_sample(4000.0 * rng.normal()));
    }
    const Pace paces[] = {Pace::kNominal, Pace::kBackToBack, Pace::kRandomGaps};
    const char* names[] = {"the nominal rate", "a sample every cycle", "random gaps"};
    const uint64_t reset_delays[] = {200, 470};
    test.reset(kResetCycles);
    for (int segment = 0; segment < 3; ++segment) {
      test.set_pace(paces[segment]);
      bench.progress("segment %d at %s", segment, names[segment]);
      const bool first = segment > 0;
      if (segment < 2) {
        test.send(noise, 40 * kFrameSamples + 3, first);
        const uint64_t target = test.last_frame_end_cycle() + reset_delays[segment];
        test.send_until(noise, target > bench.cycles() ? target - bench.cycles() : 0);
        bench.progress("reset in mid-stream after %llu samples, %llu frames",
                       (unsigned long long)test.accepted(),
                       (unsigned long long)test.frames_done());
        test.reset(kResetCycles);
      } else {
        test.send(noise, 30 * kFrameSamples, first);
        test.drain();
      }
    }
  } else {
    bench.error("unknown mode %s", mode.c_str());
  }

  test.report_latency();
  dut->final();
  return bench.finish();
}
