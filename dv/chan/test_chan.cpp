// Channelizer unit test

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <deque>
#include <iterator>
#include <map>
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
constexpr uint64_t kFrameDelay = 1600;
constexpr int64_t kSkewLead = 32;
constexpr uint64_t kWaitCycles = 700;
constexpr unsigned kGainReset = 48;
constexpr int kHistoryFrames = 24;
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


// Pairing of B's samples with A's by count, as the interface specification gives it
class PairModel {
 public:
  struct Value {
    int16_t i;
    int16_t q;
    unsigned gain;
  };

  void reset() {
    *this = PairModel();
  }

  // Index that a B sample arriving now would take
  int64_t next_index() const { return paired_ ? b_next_ : a_next_; }
  bool paired() const { return paired_; }
  uint64_t slips() const { return slips_; }
  uint64_t losses() const { return losses_; }
  uint64_t starts() const { return starts_; }
  int64_t last_start() const { return start_; }

  void set_enable(bool enable) {
    if (enable_ && !enable) {
      paired_ = false;
      run_ = 0;
      flush(a_next_);
    }
    enable_ = enable;
  }

  void set_loss_frames(unsigned frames) { loss_frames_ = frames; }

  // A B sample in this cycle, before the A sample of the same cycle is counted
  void b_arrive(uint64_t cycle, const Value& value) {
    if (!enable_) return;
    int64_t index;
    if (!paired_) {
      paired_ = true;
      start_ = index = a_next_;
      run_ = 0;
      ++starts_;
    } else {
      index = b_next_;
    }
    b_next_ = index + 1;
    if (index - a_next_ > kSkewLead) return;
    const int64_t end = index | (kFrameSamples - 1);
    if (end <= decided_end_) return;
    const auto ended = end_cycles_.find(end);
    if (ended != end_cycles_.end() && cycle > ended->second + kWaitCycles) return;
    kept_[index] = value;
  }

  void a_enter(uint64_t cycle, bool frame_end) {
    if (frame_end) end_cycles_[a_next_] = cycle;
    ++a_next_;
  }

  // Decide each frame once its wait has run out
  void tick(uint64_t cycle) {
    while (!end_cycles_.empty()) {
      const auto first = end_cycles_.begin();
      if (first->first <= decided_end_) {
        end_cycles_.erase(first);
        continue;
      }
      if (cycle <= first->second + kWaitCycles) break;
      decide(first->first);
      decided_end_ = first->first;
    }
  }

  bool kept(int64_t index) const { return kept_.count(index) != 0; }

  Value value(int64_t index) const {
    const auto found = kept_.find(index);
    return found == kept_.end() ? Value{0, 0, 0} : found->second;
  }

  bool present(int64_t frame) const {
    for (int64_t n = frame * kFrameSamples; n < (frame + 1) * kFrameSamples; ++n) {
      if (!kept(n)) return false;
    }
    return true;
  }

  // Gain of the last real B sample up to the frame's end
  unsigned gain(int64_t frame) const {
    auto found = kept_.upper_bound((frame + 1) * kFrameSamples - 1);
    if (found == kept_.begin()) return kGainReset;
    return std::prev(found)->second.gain;
  }

 private:
  void decide(int64_t end) {
    const int64_t first = end - (kFrameSamples - 1);
    if (!enable_ || !paired_ || start_ > end) return;
    bool missing = false;
    for (int64_t n = std::max(first, start_); n <= end; ++n) {
      if (!kept(n)) missing = true;
    }
    if (!missing) {
      run_ = 0;
      return;
    }
    ++slips_;
    ++run_;
    if (run_ >= std::max(1u, loss_frames_)) {
      ++losses_;
      paired_ = false;
      run_ = 0;
      flush(end + 1);
    }
  }

  void flush(int64_t from) {
    kept_.erase(kept_.lower_bound(from), kept_.end());
  }

  bool enable_ = false;
  bool paired_ = false;
  unsigned loss_frames_ = 16;
  int64_t a_next_ = 0;
  int64_t b_next_ = 0;
  int64_t start_ = 0;
  int64_t decided_end_ = -1;
  unsigned run_ = 0;
  uint64_t slips_ = 0;
  uint64_t losses_ = 0;
  uint64_t starts_ = 0;
  std::map<int64_t, uint64_t> end_cycles_;
  std::map<int64_t, Value> kept_;
};

class ChanTest {
 public:
  ChanTest(VerilatedContext* context, Vtb_chan* dut, tb::Bench* bench, wr::Rng* rng)
      : context_(context), dut_(dut), bench_(bench), rng_(rng) {
    inputs_ = std::fopen("input.txt", "w");
    frames_ = std::fopen("frames.txt", "w");
    inputs_b_ = std::fopen("input_b.txt", "w");
    frames_b_ = std::fopen("frames_b.txt", "w");
    if (inputs_ == nullptr || frames_ == nullptr || inputs_b_ == nullptr || frames_b_ == nullptr) {
      bench_->error("cannot open the output files in the run folder");
    }
    dut_->rst_n = 0;
    dut_->in_valid = 0;
    dut_->in_frame_end = 0;
    dut_->in_b_valid = 0;
    dut_->b_enable = 0;
    dut_->b_loss_frames = 16;
    dut_->rd_en = 0;
  }

  ~ChanTest() {
    if (inputs_ != nullptr) std::fclose(inputs_);
    if (frames_ != nullptr) std::fclose(frames_);
    if (inputs_b_ != nullptr) std::fclose(inputs_b_);
    if (frames_b_ != nullptr) std::fclose(frames_b_);
  }

  // Antenna B: enable, loss count, and offers either at set cycles or with A's offers
  void set_b_enable(bool enable) {
    dut_->b_enable = enable;
    model_.set_enable(enable);
  }

  void set_loss_frames(unsigned frames) {
    dut_->b_loss_frames = frames;
    model_.set_loss_frames(frames);
  }

  void set_b_follow(bool follow) { b_follow_ = follow; }
  void add_b_offer(uint64_t cycle) { b_due_.push_back(cycle); }
  uint64_t stream_start() const { return stream_start_; }
  uint64_t nominal(uint64_t index) const {
    return stream_start_ +
           static_cast<uint64_t>(std::floor(static_cast<double>(index) * kCyclesPerSample));
  }
  const PairModel& model() const { return model_; }

  // Slips, losses and starts seen against the model
  void report_pairing() {
    const uint64_t slips = model_slips_ + model_.slips();
    const uint64_t losses = model_losses_ + model_.losses();
    const uint64_t starts = model_starts_ + model_.starts();
    bench_->progress("B: %llu slips (model %llu), %llu losses (model %llu), %llu starts "
                     "(model %llu), %llu frames present, %llu frames with B equal to A",
                     (unsigned long long)slips_seen_, (unsigned long long)slips,
                     (unsigned long long)losses_seen_, (unsigned long long)losses,
                     (unsigned long long)starts_seen_, (unsigned long long)starts,
                     (unsigned long long)present_seen_, (unsigned long long)equal_frames_);
    bench_->expect(slips_seen_, slips, "slip pulses");
    bench_->expect(losses_seen_, losses, "loss pulses");
    bench_->expect(starts_seen_, starts, "pairing starts");
  }

  uint64_t equal_frames() const { return equal_frames_; }
  uint64_t total_frames() const { return total_frames_; }

  // Hold reset, with a sample on offer when asked
  void reset(int cycles) {
    dut_->rst_n = 0;
    for (int n = 0; n < cycles && bench_->running(); ++n) {
      cycle();
    }
    dut_->rst_n = 1;
    write_paired_inputs();
    b_followed_ = 0;
    model_slips_ += model_.slips();
    model_losses_ += model_.losses();
    model_starts_ += model_.starts();
    model_.reset();
    model_.set_enable(dut_->b_enable);
    model_.set_loss_frames(dut_->b_loss_frames);
    b_paired_before_ = false;
    ++segment_;
    accepted_ = 0;
    frames_done_ = 0;
    frame_end_cycles_.clear();
    frame_end_stamps_.clear();
    written_cycles_.clear();
    reader_active_ = false;
  }

  void set_pace(Pace pace) { pace_ = pace; }

  // Run without offering A a sample
  void idle(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles && bench_->running(); ++n) {
      offer_ = false;
      cycle();
    }
  }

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
      bench_->progress("frame delay %llu to %llu cycles from the cycle that took the frame's "
                       "last sample (fixed delay %llu), at least %llu cycles after both lanes "
                       "were written",
                       (unsigned long long)latency_min_, (unsigned long long)latency_max_,
                       (unsigned long long)kFrameDelay, (unsigned long long)margin_);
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

  // B's value for an A index: A's own sample, with a gain of its own
  PairModel::Value b_value(int64_t index) const {
    if (stream_ == nullptr || index < 0 || static_cast<size_t>(index) >= stream_->i.size()) {
      return {0, 0, kGainReset};
    }
    return {stream_->i[index], stream_->q[index], (gain_of(index) + 3) & 127};
  }

  bool cycle() {
    const uint64_t now = bench_->cycles();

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

    // Offer B at its set cycles, or once for each A sample as A first offers it
    bool b_offer = false;
    if (b_follow_) {
      b_offer = offering && accepted_ >= b_followed_;
      if (b_offer) b_followed_ = accepted_ + 1;
    } else if (!b_due_.empty() && now >= b_due_.front()) {
      b_offer = true;
      b_due_.pop_front();
    }
    const PairModel::Value b = b_value(model_.next_index());
    dut_->in_b_valid = b_offer;
    dut_->in_b_i = b.i;
    dut_->in_b_q = b.q;
    dut_->in_b_gain = b.gain;

    // Read the channel outputs after each done pulse
    dut_->rd_en = reader_active_;
    dut_->rd_bank = reader_bank_;
    dut_->rd_channel = reader_channel_;

    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    if (!dut_->rst_n && (dut_->in_ready || dut_->in_b_ready)) {
      bench_->error("ready high in reset");
    }
    if (dut_->rst_n && !dut_->in_b_ready) {
      bench_->error("B not ready out of reset");
    }
    const bool taken = dut_->rst_n && offering && dut_->in_ready;
    const bool b_taken = dut_->rst_n && b_offer;
    const bool read_issued = reader_active_;
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    bench_->step();

    // Pair in the model: B before the A sample of the same cycle
    if (dut_->rst_n) {
      if (b_taken) model_.b_arrive(now, b);
      if (taken) model_.a_enter(now, (accepted_ % kFrameSamples) == kFrameSamples - 1);
      model_.tick(now);
    }

    if (taken) {
      const uint64_t index = accepted_;
      std::fprintf(inputs_, "%d %llu %d %d\n", segment_, (unsigned long long)index,
                   stream_->i[index], stream_->q[index]);
      if (index % kFrameSamples == kFrameSamples - 1) {
        frame_end_cycles_.push_back(now);
        frame_end_stamps_.push_back(stamp_of(index));
      }
      ++accepted_;
      next_due_ = bench_->cycles() + static_cast<uint64_t>(rng_->range(0, 100));
    }
    if (read_issued) {
      row_[2 * reader_channel_] = sign_extend(dut_->rd_i, kSampleWidth);
      row_[2 * reader_channel_ + 1] = sign_extend(dut_->rd_q, kSampleWidth);
      row_b_[2 * reader_channel_] = sign_extend(dut_->rd_i_b, kSampleWidth);
      row_b_[2 * reader_channel_ + 1] = sign_extend(dut_->rd_q_b, kSampleWidth);
      if (reader_channel_ == kChannels - 1) {
        finish_row();
        reader_active_ = false;
      } else {
        ++reader_channel_;
      }
    }
    if (dut_->rst_n) {
      if (dut_->b_slip) ++slips_seen_;
      if (dut_->b_lost) ++losses_seen_;
      if (dut_->b_paired && !b_paired_before_) ++starts_seen_;
      b_paired_before_ = dut_->b_paired;
    }
    if (dut_->rst_n && dut_->frame_written) written_cycles_.push_back(now);
    if (dut_->rst_n && dut_->done) {
      check_done();
    }
    return taken;
  }

  // Write both lanes of a frame; B must equal A once B's whole history is A's samples
  void finish_row() {
    std::fprintf(frames_, "%d %u %llu", segment_, row_frame_, (unsigned long long)row_stamp_);
    for (int value : row_) std::fprintf(frames_, " %d", value);
    std::fprintf(frames_, "\n");
    std::fprintf(frames_b_, "%d %u %llu", segment_, row_frame_, (unsigned long long)row_stamp_);
    for (int value : row_b_) std::fprintf(frames_b_, " %d", value);
    std::fprintf(frames_b_, "\n");
    const int64_t frame = static_cast<int64_t>(frames_done_) - 1;
    bool whole = true;
    for (int64_t back = 0; back < kHistoryFrames && whole; ++back) {
      whole = frame - back < 0 || model_.present(frame - back);
    }
    if (whole && frame >= 0) {
      if (std::equal(std::begin(row_), std::end(row_), std::begin(row_b_))) {
        ++equal_frames_;
      } else {
        bench_->error("frame %lld: B's outputs differ from A's with the same samples",
                      (long long)frame);
      }
    }
  }

  // The paired B values that the model expects, zero where B was absent or missing
  void write_paired_inputs() {
    if (segment_ < 0) return;
    for (uint64_t index = 0; index < accepted_; ++index) {
      const PairModel::Value value = model_.value(static_cast<int64_t>(index));
      std::fprintf(inputs_b_, "%d %llu %d %d\n", segment_, (unsigned long long)index, value.i,
                   value.q);
    }
  }

 public:
  void finish() { write_paired_inputs(); }

 private:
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
      if (latency != kFrameDelay) {
        bench_->error("frame %llu announced %llu cycles after its last sample, expected %llu",
                      (unsigned long long)expected, (unsigned long long)latency,
                      (unsigned long long)kFrameDelay);
      }
    }
    if (expected < written_cycles_.size()) {
      margin_ = std::min(margin_, bench_->cycles() - written_cycles_[expected]);
    }
    const bool present = model_.present(static_cast<int64_t>(expected));
    if (dut_->b_present != present) {
      bench_->error("frame %llu b_present %u, expected %u", (unsigned long long)expected,
                    dut_->b_present, present);
    }
    if (present) ++present_seen_;
    const unsigned gain_b = model_.gain(static_cast<int64_t>(expected));
    if (dut_->gain_b != gain_b) {
      bench_->error("frame %llu gain_b %u, expected %u", (unsigned long long)expected,
                    dut_->gain_b, gain_b);
    }
    ++frames_done_;
    ++total_frames_;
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
  FILE* inputs_b_ = nullptr;
  FILE* frames_b_ = nullptr;
  PairModel model_;
  bool b_follow_ = false;
  uint64_t b_followed_ = 0;
  std::deque<uint64_t> b_due_;
  bool b_paired_before_ = false;
  uint64_t slips_seen_ = 0;
  uint64_t losses_seen_ = 0;
  uint64_t starts_seen_ = 0;
  uint64_t present_seen_ = 0;
  uint64_t equal_frames_ = 0;
  uint64_t total_frames_ = 0;
  uint64_t model_slips_ = 0;
  uint64_t model_losses_ = 0;
  uint64_t model_starts_ = 0;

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
  std::vector<uint64_t> written_cycles_;
  uint64_t margin_ = ~0ull;

  bool reader_active_ = false;
  unsigned reader_bank_ = 0;
  unsigned reader_channel_ = 0;
  unsigned row_frame_ = 0;
  uint64_t row_stamp_ = 0;
  int row_[2 * kChannels] = {};
  int row_b_[2 * kChannels] = {};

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
  } else if (mode == "same") {
    // Both antennas with the same samples, B offered as A first offers each sample
    Stream noise;
    for (int n = 0; n < 64 * kFrameSamples; ++n) {
      noise.i.push_back(to_sample(4000.0 * rng.normal()));
      noise.q.push_back(to_sample(4000.0 * rng.normal()));
    }
    test.set_b_enable(true);
    test.set_b_follow(true);
    test.reset(kResetCycles);
    bench.progress("same samples on both antennas: 40 frames at the nominal rate");
    test.send(noise, 40 * kFrameSamples, true);
    bench.progress("24 frames at a sample every cycle, then a reset in mid-stream");
    test.set_pace(Pace::kBackToBack);
    test.send(noise, 64 * kFrameSamples - 5, false);
    test.send_until(noise, 700);
    test.reset(kResetCycles);
    bench.progress("after the reset: 20 frames at the nominal rate");
    test.set_pace(Pace::kNominal);
    test.send(noise, 20 * kFrameSamples, true);
    test.drain();
    if (test.equal_frames() != test.total_frames()) {
      bench.error("B equal to A in %llu of %llu frames", (unsigned long long)test.equal_frames(),
                  (unsigned long long)test.total_frames());
    }
  } else if (mode == "pair") {
    // A at the nominal rate; B late, later than the wait, ahead, stopped until lost and disabled
    const int frames = 200;
    Stream noise;
    for (int n = 0; n < frames * kFrameSamples; ++n) {
      noise.i.push_back(to_sample(4000.0 * rng.normal()));
      noise.q.push_back(to_sample(4000.0 * rng.normal()));
    }
    test.reset(kResetCycles);
    test.set_loss_frames(3);
    const uint64_t start = bench.cycles();
    const auto nominal = [&](int64_t index) {
      return start + static_cast<uint64_t>(std::floor(static_cast<double>(index) * kCyclesPerSample));
    };
    const auto frame_start = [](int frame) { return static_cast<int64_t>(frame) * kFrameSamples; };
    const auto on_time = [&](int64_t first, int64_t last) {
      for (int64_t n = first; n <= last; ++n) {
        test.add_b_offer(nominal(n) + static_cast<uint64_t>(20 + rng.range(-20, 20)));
      }
    };
    const auto back_to_back = [&](int64_t first, int64_t last, uint64_t at) {
      for (int64_t n = first; n <= last; ++n) test.add_b_offer(at + static_cast<uint64_t>(n - first));
    };
    // B's first sample comes with A's sample 480, then on time
    test.add_b_offer(nominal(frame_start(30)));
    on_time(frame_start(30) + 1, frame_start(40) + 11);
    // Late by up to seven samples across the end of frame 40, inside the wait
    back_to_back(frame_start(40) + 12, frame_start(41) + 6, nominal(frame_start(41) + 6));
    on_time(frame_start(41) + 7, frame_start(50) + 11);
    // Stalled across the end of frame 50 for longer than the wait, then the backlog at once
    back_to_back(frame_start(50) + 12, frame_start(51) + 13, nominal(frame_start(51) + 13) + 8);
    on_time(frame_start(51) + 14, frame_start(60) + 14);
    // Frame 60's last B sample exactly at the end of the wait, frame 61's one cycle after it
    test.add_b_offer(nominal(frame_start(61) - 1) + kWaitCycles);
    back_to_back(frame_start(61), frame_start(61) + 14, nominal(frame_start(61) - 1) + kWaitCycles + 1);
    test.add_b_offer(nominal(frame_start(62) - 1) + kWaitCycles + 1);
    back_to_back(frame_start(62), frame_start(62) + 8, nominal(frame_start(62) - 1) + kWaitCycles + 2);
    on_time(frame_start(62) + 9, frame_start(70) - 2);
    // 44 samples at once, 11 of them more than 32 ahead, then a pause
    test.add_b_offer(nominal(frame_start(70) - 1) + 2);
    back_to_back(frame_start(70), frame_start(70) + 43, nominal(frame_start(70) - 1) + 5);
    on_time(frame_start(70) + 44, frame_start(100) - 1);
    // Stopped for six frames: three slips declare B lost, and B starts again mid-frame
    const int64_t restart_index = frame_start(106) + 5;
    test.add_b_offer(nominal(restart_index) + 30);
    on_time(restart_index + 2, frame_start(140) - 1);
    bench.progress("B disabled for frames 0 to 29; on from frame 30 with jitter, late within the "
                   "wait at frame 40, later than the wait at frame 50, frame ends exactly at the end of the wait and one cycle after it at frames 60 and 61, 11 samples too far ahead "
                   "at frame 70, stopped from frame 100 with B_LOSS_FRAMES 3");
    test.set_b_enable(false);
    test.send(noise, static_cast<size_t>(frame_start(30)) - 8, false);
    test.set_b_enable(true);
    test.send(noise, static_cast<size_t>(frame_start(107)), false);
    if (test.model().last_start() != restart_index + 1) {
      bench.error("model restarted B at A sample %lld, expected %lld",
                  (long long)test.model().last_start(), (long long)(restart_index + 1));
    }
    bench.progress("B started again at A sample %lld after its loss",
                   (long long)test.model().last_start());
    // B_ENABLE cleared while paired at frame 140, set again at frame 146
    test.send(noise, static_cast<size_t>(frame_start(140)) + 4, false);
    test.set_b_enable(false);
    bench.progress("B_ENABLE cleared at A sample %llu", (unsigned long long)test.accepted());
    test.send(noise, static_cast<size_t>(frame_start(146)) + 2, false);
    test.set_b_enable(true);
    test.add_b_offer(nominal(frame_start(146) + 3) + 25);
    on_time(frame_start(146) + 5, frame_start(170) - 1);
    test.send(noise, static_cast<size_t>(frame_start(170)), false);
    bench.progress("B started again at A sample %lld after B_ENABLE; B_LOSS_FRAMES 0 from "
                   "frame 170 and two frames without B",
                   (long long)test.model().last_start());
    // A loss count of 0 acts as 1
    test.set_loss_frames(0);
    on_time(frame_start(172), frame_start(185) - 1);
    test.send(noise, static_cast<size_t>(frame_start(185)), false);
    // A stopped for 2,600 cycles while B sends 2,100 samples; B is dropped until it is lost, and
    // comes back on time after the loss
    const uint64_t stop = bench.cycles() + 20;
    back_to_back(0, 2099, stop);
    on_time(frame_start(190), frame_start(frames) - 1);
    bench.progress("A stopped at frame 185 while B runs 2,100 samples ahead, B on time again "
                   "from frame 190");
    test.idle(2600);
    test.send(noise, static_cast<size_t>(frame_start(frames)), false);
    test.drain();
  } else if (mode == "saturate") {
    // Full-scale corners of random sign, which the input rotation takes past full scale near odd
    // multiples of 45 degrees
    Stream corners;
    for (int n = 0; n < (kSettleFrames + 40) * kFrameSamples; ++n) {
      corners.i.push_back(rng.uniform() < 0.5 ? -32768 : 32767);
      corners.q.push_back(rng.uniform() < 0.5 ? -32768 : 32767);
    }
    bench.progress("saturate: %zu full-scale samples at the nominal rate", corners.i.size());
    test.reset(kResetCycles);
    test.send(corners, corners.i.size(), true);
    test.drain();
  } else {
    bench.error("unknown mode %s", mode.c_str());
  }

  test.finish();
  test.report_latency();
  test.report_pairing();
  dut->final();
  return bench.finish();
}
