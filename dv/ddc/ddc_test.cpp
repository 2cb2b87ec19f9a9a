// DDC unit tests

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../../sw/wr_regs.h"
#include "Vtb_ddc.h"
#include "ddc_model.h"
#include "tb_util.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 32;
constexpr double kChannelRate = 64000.0;
constexpr double kFullScale = 131072.0;  // channelizer sample full scale
constexpr double kTapScale = 0.25;       // tap units per channelizer unit
constexpr int kSlotBudget = 34;
constexpr int kFrameBudget = 1100;
constexpr int kFramePeriod = 1250;
constexpr int kResetCycles = 20;

// AGC gain after reset, and the chain delay to the centre of a tracking sample by rate, in frames
constexpr int kGainReset = 48;
constexpr size_t kGainHistory = 8;
constexpr int kGainDelayFrames[6] = {497, 305, 209, 161, 41, 21};

// Input span of lane 1's taps in slots, and the saturating presence count
constexpr int kSearchMemory = 298;
constexpr int kTrackMemory[6] = {970, 586, 394, 298, 58, 18};
constexpr int kPresenceFull = 1023;

// Shortest power block that CTRL accepts
#ifdef WR_CTRL_POWER_LOG2_MIN
constexpr int kPowerLog2Min = WR_CTRL_POWER_LOG2_MIN;
#else
constexpr int kPowerLog2Min = 10;
#endif

// Antenna settings; code 3 is reserved and acts as A
constexpr int kAntennaA = 0;
constexpr int kAntennaB = 1;
constexpr int kCombined = 2;

// Deterministic per-(channel, frame) random numbers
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

uint32_t WordFor(double hertz) {
  return static_cast<uint32_t>(static_cast<int64_t>(std::llround(hertz / kChannelRate * 4294967296.0)));
}

struct Tone {
  double hertz;
  double amplitude;  // fraction of full scale
};

// Input of one channel: tones and Gaussian noise, a function of the frame index only
struct Stimulus {
  std::vector<Tone> tones;
  double noise = 0.0;  // RMS per rail, fraction of full scale
  uint64_t seed = 0;

  ddc::Sample At(uint64_t frame) const {
    double i = 0.0;
    double q = 0.0;
    for (const Tone& tone : tones) {
      double angle = 2.0 * M_PI * std::fmod(tone.hertz * double(frame) / kChannelRate, 1.0);
      i += tone.amplitude * std::cos(angle);
      q += tone.amplitude * std::sin(angle);
    }
    if (noise > 0.0) {
      double u1 = Uniform(Hash(seed, frame, 1)) + 1e-12;
      double u2 = Uniform(Hash(seed, frame, 2));
      double radius = noise * std::sqrt(-2.0 * std::log(u1));
      i += radius * std::cos(2.0 * M_PI * u2);
      q += radius * std::sin(2.0 * M_PI * u2);
    }
    ddc::Sample sample;
    sample.i = static_cast<int>(std::max(-131072.0, std::min(131071.0, std::round(i * kFullScale))));
    sample.q = static_cast<int>(std::max(-131072.0, std::min(131071.0, std::round(q * kFullScale))));
    return sample;
  }
};

// What the scheduler sends for one channel in one frame
struct Slot {
  bool on = false;
  int state = ddc::kSearch;
  bool first = false;
  int rate = 5;
  uint32_t word = 0;
  uint16_t epoch = 0;
  int antenna = kAntennaA;
};

using FramePlan = std::array<Slot, kChannels>;

struct Token {
  int channel = 0;
  uint16_t epoch = 0;
  int state = 0;
  bool first = false;
  uint16_t frame = 0;
  int bank = 0;
  int rate = 0;
  uint32_t word = 0;
  int timing_offset = 0;
  int coded_length = 0;
  uint32_t sync_word = 0;
  uint16_t threshold = 0;
  int search_range = 0;
  uint32_t misc = 0;
  int antenna = kAntennaA;
  int combine_span = 0;
  int lane_weighted = 0;
  int lane_shift = 0;
  uint64_t stamp = 0;
  int gain = 0;
  int lane1_gain = 0;
  bool lane1_valid = false;
  int exact_gain = -1;
  int gain_cell = -1;
  uint64_t accept_cycle = 0;
  ddc::SlotResult expected;
  ddc::SlotResult lane1_expected;
  ddc::SlotResult lane1_clean;
};

struct TapRecord {
  uint64_t frame_index = 0;
  ddc::SlotResult result;
  ddc::SlotResult lane1;
};

class Harness {
 public:
  Harness(VerilatedContext* context, Vtb_ddc* dut, tb::Bench* bench)
      : context_(context), dut_(dut), bench_(bench) {
    stimulus_.resize(kChannels);
    stimulus_b_.resize(kChannels);
    records_.resize(kChannels);
    for (int channel = 0; channel < kChannels; ++channel) {
      models_.emplace_back(new ddc::Channel());
    }
    dut_->clk = 0;
    dut_->rst_n = 0;
    Idle();
  }

  VerilatedContext* context() { return context_; }
  std::vector<Stimulus>& stimulus() { return stimulus_; }
  std::vector<Stimulus>& stimulus_b() { return stimulus_b_; }

  // Let antenna B's gain step on its own and its presence drop out in some frames
  void EnableLaneB() { lane_b_ = true; }

  // Take B's presence from a list of outages (frame index ranges) instead, with B's samples zero
  // in those frames as the channelizer delivers them, and keep a model of lane 1 that sees B's
  // samples in every frame
  void SetOutages(const std::vector<std::pair<uint64_t, uint64_t>>& outages) {
    outages_ = outages;
    lane_b_ = true;
    for (int channel = 0; channel < kChannels; ++channel) clean_.emplace_back(new ddc::Channel());
  }

  // Step A's gain once a power block of 2^log2 samples (16 samples a frame) instead of the usual
  // pattern, and check every tap's gain against the exact gain of the frame D frames before
  void SetPowerBlocks(int log2) {
    power_log2_ = log2;
    next_gain_change_ = frame_number_;
  }

  // Lane 1 outage counts: slots with lane1_valid set whose checked tap still holds an outage's
  // zeros, the same for the other tap, and slots with lane1_valid clear and a clean tap
  uint64_t tainted_valid() const { return tainted_valid_; }
  uint64_t tainted_other() const { return tainted_other_; }
  uint64_t clean_invalid() const { return clean_invalid_; }
  uint64_t outage_slots() const { return outage_slots_; }

  // Exact gain checks by power block size
  std::map<int, std::pair<uint64_t, uint64_t>>& gain_checks() { return gain_checks_; }
  uint64_t lane1_slots() const { return lane1_slots_; }
  uint64_t lane1_absent_slots() const { return lane1_absent_slots_; }
  std::vector<std::vector<TapRecord>>& records() { return records_; }

  // Token timing: gap range after each accept, and the first token's delay after done
  void SetGaps(int max_gap, int max_lead) {
    max_gap_ = max_gap;
    max_lead_ = max_lead;
  }

  // Hold reset, check the ports stay quiet, then release with nothing pending
  void Reset(int cycles) {
    dut_->rst_n = 0;
    Idle();
    uint64_t edges_before = engine_edges_;
    for (int n = 0; n < cycles; ++n) Cycle();
    if (engine_edges_ - edges_before != uint64_t(cycles)) {
      bench_->error("engine clock ran %llu of %d reset cycles",
                    (unsigned long long)(engine_edges_ - edges_before), cycles);
    }
    pending_.clear();
    in_flight_.clear();
    initialized_.fill(false);
    back_to_back_ = false;
    gain_history_ = GainHistory();
    gain_b_history_ = GainHistory();
    gain_b_ = kGainReset;
    next_gain_b_change_ = 0;
    lane1_held_ = Lane1Outputs();
    dut_->rst_n = 1;
  }

  // Start numbering frames again, as the channelizer does after reset; a replay also repeats the input
  void RestartFrames(bool replay) {
    frame_number_ = 0;
    if (replay) frame_index_ = 0;
  }

  // Announce a frame, send its tokens and wait for every tap pulse; with reset_at, stop that many
  // cycles after done and leave the frame unfinished
  void RunFrame(const FramePlan& plan, bool real_time, int reset_at = -1) {
    int bank = frame_number_ & 1;
    for (int channel = 0; channel < kChannels; ++channel) {
      frame_data_[bank][channel] = stimulus_[channel].At(frame_index_);
      frame_data_b_[bank][channel] = stimulus_b_[channel].At(frame_index_);
    }
    uint64_t stamp = StampOf(frame_index_);

    // Step the AGC gain by one now and then, at most once in 64 frames as with 1,024-sample
    // blocks, except in a stretch of fast steps every 1,024 frames that overfills the history
    if (power_log2_ >= 0) {
      // Up by one or down by up to 16 at every block end, as fast as the AGC may move
      const int blocks = power_log2_ >= 4 ? 1 : 1 << (4 - power_log2_);
      if (frame_number_ >= next_gain_change_) {
        for (int block = 0; block < blocks; ++block) {
          const uint64_t bits = Hash(bench_->seed(), frame_index_, block, 29);
          const int step = (bits & 3) != 0 ? ((bits >> 2) & 1 ? 1 : -1) : -1 - int((bits >> 3) % 16);
          gain_ = std::max(8, std::min(120, gain_ + step));
        }
        next_gain_change_ = frame_number_ + (power_log2_ >= 4 ? 1u << (power_log2_ - 4) : 1u);
      }
      exact_gain_[frame_number_ & 0xffff] = gain_;
      gain_cell_[frame_number_ & 0xffff] = power_log2_;
    } else if (frame_number_ >= next_gain_change_) {
      const uint64_t bits = Hash(bench_->seed(), frame_index_, 0, 9);
      const bool fast = (frame_number_ % 1024) >= 512 && (frame_number_ % 1024) < 600;
      gain_ = std::max(0, std::min(127, gain_ + ((bits & 1) ? 1 : -1)));
      next_gain_change_ = frame_number_ + (fast ? 2 + uint32_t((bits >> 1) % 4)
                                                : 64 + uint32_t((bits >> 1) % 64));
    }
    gain_history_.Announce(uint16_t(frame_number_), gain_);

    // Step B's gain by up to three steps at its own times, and drop B from a frame now and then:
    // runs of absent frames, and single frames in between
    bool b_present = true;
    if (lane_b_) {
      if (frame_number_ >= next_gain_b_change_) {
        const uint64_t bits = Hash(bench_->seed(), frame_index_, 0, 19);
        const int size = 1 + int((bits >> 1) % 3);
        const bool fast = (frame_number_ % 768) >= 300 && (frame_number_ % 768) < 360;
        gain_b_ = std::max(0, std::min(127, gain_b_ + ((bits & 1) ? size : -size)));
        next_gain_b_change_ = frame_number_ + (fast ? 1 + uint32_t((bits >> 3) % 3)
                                                    : 20 + uint32_t((bits >> 3) % 90));
      }
      const uint64_t presence = Hash(bench_->seed(), frame_index_ / 40, 0, 21);
      b_present = (presence % 4) != 0 && (Hash(bench_->seed(), frame_index_, 0, 22) % 23) != 0;
      if (!clean_.empty()) {
        b_present = true;
        for (const auto& outage : outages_) {
          if (frame_index_ >= outage.first && frame_index_ < outage.second) b_present = false;
        }
        for (int channel = 0; channel < kChannels; ++channel) {
          clean_b_[bank][channel] = frame_data_b_[bank][channel];
        }
        if (!b_present) {
          for (int channel = 0; channel < kChannels; ++channel) frame_data_b_[bank][channel] = {};
        }
      }
    }
    gain_b_history_.Announce(uint16_t(frame_number_), gain_b_);

    for (int channel = 0; channel < kChannels; ++channel) {
      const Slot& slot = plan[channel];
      if (!slot.on) continue;
      Token token;
      token.channel = channel;
      token.epoch = slot.epoch;
      token.state = slot.state;
      token.first = slot.first;
      token.word = slot.word;
      token.antenna = slot.antenna;

      // A channel's first slot after reset starts a search, as the scheduler's would
      if (!initialized_[channel]) {
        token.state = ddc::kSearch;
        token.first = true;
        token.word = 0;
        initialized_[channel] = true;
      }
      token.frame = uint16_t(frame_number_);
      token.bank = bank;
      token.rate = slot.rate;
      uint64_t bits = Hash(bench_->seed(), frame_index_, channel, 7);
      token.timing_offset = int(bits & 15);
      token.coded_length = int((bits >> 4) & 0xfff);
      token.sync_word = uint32_t(bits >> 16);
      token.threshold = uint16_t(bits >> 48);
      token.search_range = int((bits >> 20) & 0x3ff);
      token.misc = uint32_t(Hash(bench_->seed(), frame_index_, channel, 8) & 0x3fffffff);
      const uint64_t lane_bits = Hash(bench_->seed(), frame_index_, channel, 10);
      token.combine_span = int(lane_bits & 7);
      token.lane_weighted = int((lane_bits >> 3) & 3);
      token.lane_shift = int((lane_bits >> 5) & 0x3ff);
      token.stamp = stamp;
      const int delay = kGainDelayFrames[std::min(slot.rate, 5)];
      const int gain_a = gain_history_.At(uint16_t(frame_number_), delay);
      const int gain_b = gain_b_history_.At(uint16_t(frame_number_), delay);
      token.gain = (token.antenna == kAntennaB) ? gain_b : gain_a;
      token.lane1_gain = gain_b;
      const bool present = Presence(channel, token, b_present);
      token.lane1_valid = token.antenna == kCombined && present;
      token.exact_gain = -1;
      if (power_log2_ >= 0 && frame_number_ >= uint32_t(delay)) {
        token.exact_gain = exact_gain_[uint16_t(frame_number_ - delay)];
        token.gain_cell = gain_cell_[uint16_t(frame_number_ - delay)];
      }
      pending_.push_back(token);
    }
    frame_index_map_[uint16_t(frame_number_)] = frame_index_;

    // Pulse done with the frame, then let the scheduler start
    dut_->done = 1;
    dut_->done_bank = bank;
    dut_->done_frame = uint16_t(frame_number_);
    dut_->done_stamp = stamp;
    dut_->done_gain = gain_;
    dut_->done_gain_b = gain_b_;
    dut_->done_b_present = b_present;
    uint64_t done_cycle = bench_->cycles();
    uint64_t engine_start = engine_edges_;
    hold_ = max_lead_ > 0 ? int(bench_->draw(max_lead_ + 1)) : 0;
    hold_ += 1;
    int cycles = 0;
    while (bench_->running()) {
      if (cycles == reset_at) return;
      Cycle();
      dut_->done = 0;
      ++cycles;
      if (pending_.empty() && in_flight_.empty()) break;
      if (cycles > 4 * kFramePeriod) {
        bench_->error("frame %u did not finish", frame_number_);
        break;
      }
    }
    uint64_t span = last_tap_cycle_ > done_cycle ? last_tap_cycle_ - done_cycle : 0;
    max_frame_span_ = std::max(max_frame_span_, span);
    if (span > uint64_t(kFrameBudget)) {
      bench_->error("frame %u took %llu cycles after done", frame_number_, (unsigned long long)span);
    }
    if (real_time) {
      while (cycles < kFramePeriod && bench_->running()) {
        Cycle();
        ++cycles;
      }
      frame_engine_edges_ = engine_edges_ - engine_start;
    } else {
      for (int n = 0; n < 3; ++n) Cycle();
    }
    ++frame_number_;
    ++frame_index_;
  }

  // Reset the models of every channel, for comparisons after a DUT reset
  void ClearModels() {
    for (auto& model : models_) model.reset(new ddc::Channel());
    stage_count_.clear();
  }

  uint64_t max_slot_cycles() const { return max_slot_cycles_; }
  uint64_t max_frame_span() const { return max_frame_span_; }
  uint64_t frame_engine_edges() const { return frame_engine_edges_; }
  uint64_t taps_seen() const { return taps_seen_; }
  const std::map<int, uint64_t>& slot_cycles_by_stages() const { return slot_by_stages_; }
  int pending() const { return int(pending_.size() + in_flight_.size()); }

  // A frame for which a reset has been issued mid-way: drop it and count the frame
  void AbandonFrame() {
    pending_.clear();
    in_flight_.clear();
    ++frame_number_;
    ++frame_index_;
  }

 private:
  // The DDC's history of gain changes: the newest eight, each with the frame that brought it, and
  // the gain in force before them. A change older than 512 frames or pushed out folds into the base.
  struct GainHistory {
    std::deque<std::pair<uint16_t, int>> changes;  // newest first
    int base = kGainReset;
    int newest = kGainReset;

    void Announce(uint16_t frame, int gain) {
      if (gain != newest) {
        changes.emplace_front(frame, gain);
        if (changes.size() > kGainHistory) {
          base = changes.back().second;
          changes.pop_back();
        }
      }
      newest = gain;
      while (!changes.empty() && int16_t(uint16_t(frame - changes.back().first)) >= 512) {
        base = changes.back().second;
        changes.pop_back();
      }
    }

    // Gain of the newest change at least delay frames older than the frame, or the base
    int At(uint16_t frame, int delay) const {
      for (const auto& change : changes) {
        if (int16_t(uint16_t(frame - change.first)) >= delay) return change.second;
      }
      return base;
    }
  };

  // Slots since B was last absent, counted in every slot of the channel. A clearing first slot
  // starts from full, because the inputs from before the clear read as zero on both lanes.
  // lane1_valid needs more present slots than the memory of the tap the state uses.
  bool Presence(int channel, const Token& token, bool b_present) {
    int& count = presence_[channel];
    if (token.first && (token.state == ddc::kSearch || token.state == ddc::kTiming)) {
      count = kPresenceFull;
    }
    count = b_present ? std::min(count + 1, kPresenceFull) : 0;
    const int memory = token.state == ddc::kSearch ? kSearchMemory
                                                   : kTrackMemory[std::min(token.rate, 5)];
    return count > memory;
  }

  static uint64_t StampOf(uint64_t frame_index) {
    return 0x0000123400000000ULL + frame_index * 15625ULL + (frame_index << 40);
  }

  // Lane 1's outputs as last sent, which only a combined slot may change
  struct Lane1Outputs {
    int gain = kGainReset;
    int search_i = 0;
    int search_q = 0;
    int track_i = 0;
    int track_q = 0;
  };

  void Idle() {
    dut_->done = 0;
    dut_->token_valid = 0;
    dut_->rd_i = 0;
    dut_->rd_q = 0;
    dut_->rd_i_b = 0;
    dut_->rd_q_b = 0;
  }

  void DriveToken() {
    if (pending_.empty() || hold_ > 0 || !dut_->rst_n) {
      dut_->token_valid = 0;
      return;
    }
    const Token& token = pending_.front();
    dut_->token_valid = 1;
    dut_->token_channel = token.channel;
    dut_->token_epoch = token.epoch;
    dut_->token_state = token.state;
    dut_->token_first = token.first;
    dut_->token_frame = token.frame;
    dut_->token_bank = token.bank;
    dut_->token_rate = token.rate;
    dut_->token_nco_word = token.word;
    dut_->token_timing_offset = token.timing_offset;
    dut_->token_coded_length = token.coded_length;
    dut_->token_sync_word = token.sync_word;
    dut_->token_threshold = token.threshold;
    dut_->token_search_range = token.search_range;
    dut_->token_misc = token.misc;
    dut_->token_antenna = token.antenna;
    dut_->token_combine_span = token.combine_span;
    dut_->token_lane_weighted = token.lane_weighted;
    dut_->token_lane_shift = token.lane_shift;
  }

  void Cycle() {
    if (hold_ > 0) --hold_;
    DriveToken();
    dut_->clk = 0;
    dut_->eval();

    // Sample the ports before the rising edge
    bool in_reset = !dut_->rst_n;
    bool accept = dut_->token_valid && dut_->token_ready;
    bool read = dut_->rd_en;
    int read_bank = dut_->rd_bank;
    int read_channel = dut_->rd_channel;
    bool tap = dut_->taps_valid;
    if (in_reset && dut_->token_ready) bench_->error("token ready in reset");
    if (in_reset && tap && reset_cycles_ > 0) bench_->error("tap pulse in reset");
    reset_cycles_ = in_reset ? reset_cycles_ + 1 : 0;
    if (tap && !in_reset) CheckTap();

    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    if (dut_->engine_clk) ++engine_edges_;
    context_->timeInc(1);
    bench_->step();

    // Answer the frame buffer read one cycle later
    if (read) {
      dut_->rd_i = frame_data_[read_bank][read_channel].i;
      dut_->rd_q = frame_data_[read_bank][read_channel].q;
      dut_->rd_i_b = frame_data_b_[read_bank][read_channel].i;
      dut_->rd_q_b = frame_data_b_[read_bank][read_channel].q;
    }
    if (accept) Accept();
  }

  void Accept() {
    Token token = pending_.front();
    pending_.pop_front();
    token.accept_cycle = bench_->cycles();
    const ddc::Sample& in_a = frame_data_[token.bank][token.channel];
    const ddc::Sample& in_b = frame_data_b_[token.bank][token.channel];
    const bool combined = token.antenna == kCombined;
    token.expected = models_[token.channel]->Slot(token.antenna == kAntennaB ? in_b : in_a,
                                                  token.word, token.rate, token.state, token.first,
                                                  combined ? &in_b : nullptr,
                                                  combined ? &token.lane1_expected : nullptr);
    if (!clean_.empty()) {
      clean_[token.channel]->Slot(in_a, token.word, token.rate, token.state, token.first,
                                  &clean_b_[token.bank][token.channel], &token.lane1_clean);
    }
    if (last_accept_cycle_ != 0 && back_to_back_) {
      uint64_t period = token.accept_cycle - last_accept_cycle_;
      max_slot_cycles_ = std::max(max_slot_cycles_, period);
      int stages = previous_stages_;
      slot_by_stages_[stages] = std::max(slot_by_stages_[stages], period);
      if (period > uint64_t(kSlotBudget)) {
        bench_->error("slot of channel %d took %llu cycles", previous_channel_,
                      (unsigned long long)period);
      }
    }
    last_accept_cycle_ = token.accept_cycle;
    previous_channel_ = token.channel;
    previous_stages_ = StagesRun(token);
    in_flight_.push_back(token);
    hold_ = max_gap_ > 0 ? int(bench_->draw(max_gap_ + 1)) : 0;
    back_to_back_ = (hold_ == 0) && !pending_.empty();
  }

  // Stages a slot runs, from the model's view of the decimation phase
  int StagesRun(const Token& token) {
    auto it = stage_count_.find(token.channel);
    uint64_t count = (it == stage_count_.end()) ? 0 : it->second;
    if (token.first && (token.state == ddc::kSearch || token.state == ddc::kTiming)) count = 0;
    stage_count_[token.channel] = count + 1;
    int ones = 0;
    while (ones < 7 && ((count >> ones) & 1)) ++ones;
    return std::min(ones, ddc::LastStage(token.rate));
  }

  void CheckTap() {
    ++taps_seen_;
    last_tap_cycle_ = bench_->cycles();
    if (in_flight_.empty()) {
      bench_->error("tap pulse without a token");
      return;
    }
    Token token = in_flight_.front();
    in_flight_.pop_front();
    char what[96];
    std::snprintf(what, sizeof what, "channel %d frame %u", token.channel, token.frame);
    Expect(dut_->taps_channel, token.channel, what, "channel");
    Expect(dut_->taps_epoch, token.epoch, what, "epoch");
    Expect(dut_->taps_state, token.state, what, "state");
    Expect(dut_->taps_first, token.first, what, "first");
    Expect(dut_->taps_frame, token.frame, what, "frame");
    Expect(dut_->taps_bank, token.bank, what, "bank");
    Expect(dut_->taps_rate, token.rate, what, "rate");
    Expect(dut_->taps_nco_word, token.word, what, "nco_word");
    Expect(dut_->taps_timing_offset, token.timing_offset, what, "timing_offset");
    Expect(dut_->taps_coded_length, token.coded_length, what, "coded_length");
    Expect(dut_->taps_sync_word, token.sync_word, what, "sync_word");
    Expect(dut_->taps_threshold, token.threshold, what, "threshold");
    Expect(dut_->taps_search_range, token.search_range, what, "search_range");
    Expect(dut_->taps_misc, token.misc, what, "cfg");
    Expect(dut_->taps_antenna, token.antenna, what, "antenna");
    Expect(dut_->taps_combine_span, token.combine_span, what, "combine_span");
    Expect(dut_->taps_lane_weighted, token.lane_weighted, what, "lane_weighted");
    Expect(dut_->taps_lane_shift, token.lane_shift, what, "lane_shift");
    Expect(dut_->taps_stamp, token.stamp, what, "stamp");
    Expect(dut_->taps_gain, token.gain, what, "gain");
    if (token.exact_gain >= 0 && token.antenna != kAntennaB) {
      auto& cell = gain_checks_[token.gain_cell];
      ++cell.first;
      if (dut_->taps_gain != token.exact_gain) {
        if (++cell.second <= 3) {
          bench_->progress("%s: gain %d, the frame's gain %d frames before was %d (power blocks of "
                           "2^%d samples)", what, int(dut_->taps_gain),
                           kGainDelayFrames[std::min(token.rate, 5)], token.exact_gain,
                           token.gain_cell);
        }
      }
    }
    Expect(dut_->lane1_valid, token.lane1_valid, what, "lane1_valid");
    CheckLane1(token, what);
    const ddc::SlotResult& expected = token.expected;
    Expect(dut_->search_valid, expected.search_valid, what, "search_valid");
    Expect(dut_->track_valid, expected.track_valid, what, "track_valid");
    ddc::SlotResult seen;
    seen.search_valid = dut_->search_valid;
    seen.track_valid = dut_->track_valid;
    seen.search.i = int16_t(dut_->search_i);
    seen.search.q = int16_t(dut_->search_q);
    seen.track.i = int16_t(dut_->track_i);
    seen.track.q = int16_t(dut_->track_q);
    if (expected.search_valid && seen.search_valid) {
      Expect(uint16_t(seen.search.i), uint16_t(expected.search.i), what, "search_i");
      Expect(uint16_t(seen.search.q), uint16_t(expected.search.q), what, "search_q");
    }
    if (expected.track_valid && seen.track_valid) {
      Expect(uint16_t(seen.track.i), uint16_t(expected.track.i), what, "track_i");
      Expect(uint16_t(seen.track.q), uint16_t(expected.track.q), what, "track_q");
    }
    uint64_t latency = bench_->cycles() - token.accept_cycle;
    if (latency > uint64_t(kSlotBudget) + 1) {
      bench_->error("%s: tap pulse %llu cycles after the token", what, (unsigned long long)latency);
    }
    TapRecord record;
    record.frame_index = frame_index_map_[token.frame];
    record.result = seen;
    record.lane1.search_valid = token.antenna == kCombined && seen.search_valid;
    record.lane1.track_valid = token.antenna == kCombined && seen.track_valid;
    record.lane1.search = {lane1_held_.search_i, lane1_held_.search_q};
    record.lane1.track = {lane1_held_.track_i, lane1_held_.track_q};
    records_[token.channel].push_back(record);
  }

  // Lane 1 against the model in a combined slot; elsewhere its outputs must not move
  void CheckLane1(const Token& token, const char* what) {
    Lane1Outputs seen;
    seen.gain = dut_->lane1_gain;
    seen.search_i = int16_t(dut_->lane1_search_i);
    seen.search_q = int16_t(dut_->lane1_search_q);
    seen.track_i = int16_t(dut_->lane1_track_i);
    seen.track_q = int16_t(dut_->lane1_track_q);
    if (token.antenna != kCombined) {
      bool still = seen.gain == lane1_held_.gain && seen.search_i == lane1_held_.search_i &&
                   seen.search_q == lane1_held_.search_q && seen.track_i == lane1_held_.track_i &&
                   seen.track_q == lane1_held_.track_q;
      if (!still) bench_->error("%s: lane 1 outputs changed in a slot of antenna setting %d", what,
                                token.antenna);
      lane1_held_ = seen;
      return;
    }
    ++lane1_slots_;
    if (!token.lane1_valid) ++lane1_absent_slots_;
    if (!clean_.empty()) CheckOutage(token, seen, what);
    Expect(seen.gain, token.lane1_gain, what, "lane1_gain");
    const ddc::SlotResult& expected = token.lane1_expected;
    if (expected.search_valid) {
      Expect(uint16_t(seen.search_i), uint16_t(expected.search.i), what, "lane1_search_i");
      Expect(uint16_t(seen.search_q), uint16_t(expected.search.q), what, "lane1_search_q");
    }
    if (expected.track_valid) {
      Expect(uint16_t(seen.track_i), uint16_t(expected.track.i), what, "lane1_track_i");
      Expect(uint16_t(seen.track_q), uint16_t(expected.track.q), what, "lane1_track_q");
    }
    lane1_held_ = seen;
  }

  // A tap holds an outage's zeros when it differs from the tap of a lane 1 that saw B throughout.
  // SEARCH uses the search tap and the later states the tracking tap.
  void CheckOutage(const Token& token, const Lane1Outputs& seen, const char* what) {
    const ddc::SlotResult& clean = token.lane1_clean;
    const bool search = token.state == ddc::kSearch;
    bool checked = false;
    bool tainted = false;
    bool other = false;
    if (clean.search_valid) {
      const bool differs = seen.search_i != clean.search.i || seen.search_q != clean.search.q;
      (search ? tainted : other) |= differs;
      checked |= search;
    }
    if (clean.track_valid) {
      const bool differs = seen.track_i != clean.track.i || seen.track_q != clean.track.q;
      (search ? other : tainted) |= differs;
      checked |= !search;
    }
    if (!checked) return;
    if (tainted) ++outage_slots_;
    if (dut_->lane1_valid && tainted) {
      if (++tainted_valid_ <= 5) {
        bench_->progress("%s: lane1_valid set in %s with lane 1's %s tap still holding an outage's "
                         "zeros", what, search ? "SEARCH" : "a tracking state",
                         search ? "search" : "tracking");
      }
    }
    if (dut_->lane1_valid && other) ++tainted_other_;
    if (!dut_->lane1_valid && !tainted) ++clean_invalid_;
  }

  bool Expect(uint64_t seen, uint64_t expected, const char* what, const char* field) {
    if (seen == expected) return true;
    bench_->error("%s: %s is 0x%llx, expected 0x%llx", what, field, (unsigned long long)seen,
                  (unsigned long long)expected);
    return false;
  }

  VerilatedContext* context_;
  Vtb_ddc* dut_;
  tb::Bench* bench_;
  std::vector<Stimulus> stimulus_;
  std::vector<Stimulus> stimulus_b_;
  std::vector<std::unique_ptr<ddc::Channel>> models_;
  std::vector<std::vector<TapRecord>> records_;
  std::deque<Token> pending_;
  std::deque<Token> in_flight_;
  std::map<uint16_t, uint64_t> frame_index_map_;
  std::map<int, uint64_t> stage_count_;
  std::map<int, uint64_t> slot_by_stages_;
  std::array<bool, kChannels> initialized_{};
  ddc::Sample frame_data_[2][kChannels];
  ddc::Sample frame_data_b_[2][kChannels];
  uint32_t frame_number_ = 0;
  uint64_t frame_index_ = 0;
  int gain_ = kGainReset;
  uint32_t next_gain_change_ = 0;
  GainHistory gain_history_;
  bool lane_b_ = false;
  int gain_b_ = kGainReset;
  uint32_t next_gain_b_change_ = 0;
  GainHistory gain_b_history_;
  Lane1Outputs lane1_held_;
  std::array<int, kChannels> presence_{};
  std::vector<std::pair<uint64_t, uint64_t>> outages_;
  std::vector<std::unique_ptr<ddc::Channel>> clean_;
  ddc::Sample clean_b_[2][kChannels];
  uint64_t tainted_valid_ = 0;
  uint64_t tainted_other_ = 0;
  uint64_t clean_invalid_ = 0;
  uint64_t outage_slots_ = 0;
  int power_log2_ = -1;
  std::array<int, 65536> exact_gain_{};
  std::array<int, 65536> gain_cell_{};
  std::map<int, std::pair<uint64_t, uint64_t>> gain_checks_;
  uint64_t lane1_slots_ = 0;
  uint64_t lane1_absent_slots_ = 0;
  int max_gap_ = 0;
  int max_lead_ = 0;
  int hold_ = 0;
  int reset_cycles_ = 0;
  bool back_to_back_ = false;
  uint64_t last_accept_cycle_ = 0;
  int previous_channel_ = 0;
  int previous_stages_ = 0;
  uint64_t last_tap_cycle_ = 0;
  uint64_t engine_edges_ = 0;
  uint64_t frame_engine_edges_ = 0;
  uint64_t max_slot_cycles_ = 0;
  uint64_t max_frame_span_ = 0;
  uint64_t taps_seen_ = 0;
};

// Complex amplitude of a tone at a bin of the last samples of a tap, in tap units
double BinAmplitude(const std::vector<std::complex<double>>& samples, double bin) {
  std::complex<double> sum = 0.0;
  size_t count = samples.size();
  for (size_t n = 0; n < count; ++n) {
    sum += samples[n] * std::polar(1.0, -2.0 * M_PI * bin * double(n) / double(count));
  }
  return std::abs(sum) / double(count);
}

std::vector<std::complex<double>> LastSamples(const std::vector<TapRecord>& records, bool track,
                                              size_t count) {
  std::vector<std::complex<double>> samples;
  for (const TapRecord& record : records) {
    const ddc::SlotResult& result = record.result;
    if (track && result.track_valid) samples.emplace_back(result.track.i, result.track.q);
    if (!track && result.search_valid) samples.emplace_back(result.search.i, result.search.q);
  }
  if (samples.size() > count) samples.erase(samples.begin(), samples.end() - count);
  return samples;
}

// Delay of a tap, in channel frames, from the phase of a passband tone against the frame index
double MeasureDelay(const std::vector<TapRecord>& records, bool track, double hertz, size_t count) {
  std::vector<std::pair<uint64_t, std::complex<double>>> samples;
  for (const TapRecord& record : records) {
    const ddc::SlotResult& result = record.result;
    if (track && result.track_valid) {
      samples.emplace_back(record.frame_index, std::complex<double>(result.track.i, result.track.q));
    }
    if (!track && result.search_valid) {
      samples.emplace_back(record.frame_index, std::complex<double>(result.search.i, result.search.q));
    }
  }
  if (samples.size() > count) samples.erase(samples.begin(), samples.end() - count);
  std::complex<double> sum = 0.0;
  for (const auto& sample : samples) {
    double angle = std::fmod(hertz * double(sample.first) / kChannelRate, 1.0);
    sum += sample.second * std::polar(1.0, -2.0 * M_PI * angle);
  }

  // The NCO at phase zero turns every sample by half a table step, -pi / 1024
  double turns = -(std::arg(sum) + M_PI / 1024.0) / (2.0 * M_PI);
  turns -= std::floor(turns);
  return turns / hertz * kChannelRate;
}

double Decibels(double ratio) { return 20.0 * std::log10(std::max(ratio, 1e-12)); }

// Measurement window and tone plan
constexpr size_t kWindow = 64;
constexpr size_t kSettle = 24;

struct ToneCheck {
  int channel;
  bool track;
  double bin;        // output bin of the tone, in units of the tap rate / kWindow
  double amplitude;  // input amplitude, fraction of full scale
  bool alias;
  double hertz;
};

double TrackRate(int rate) { return 16.0 * 31.25 * double(1 << rate); }

int RunTones(Harness& harness, tb::Bench& bench) {
  std::vector<ToneCheck> checks;
  FramePlan plan;
  const double pass_amplitude = 0.2;
  const double alias_amplitude = 0.15;

  // Three channels per rate on the tracking tap: two passband sets and one alias set
  for (int rate = 0; rate < 6; ++rate) {
    double tap_rate = TrackRate(rate);
    double bin_hz = tap_rate / double(kWindow);
    int base = 3 * rate;
    const int pass_bins[2][3] = {{1, -3, 6}, {-1, 4, -8}};
    for (int set = 0; set < 2; ++set) {
      for (int bin : pass_bins[set]) {
        harness.stimulus()[base + set].tones.push_back({bin * bin_hz, pass_amplitude});
        checks.push_back({base + set, true, double(bin), pass_amplitude, false, bin * bin_hz});
      }
    }
    const int alias_sets[5][2] = {{1, -8}, {-1, 7}, {2, -3}, {-3, 5}, {0, 2}};
    for (const auto& pair : alias_sets) {
      int k = pair[0];
      if (k == 0) k = int(std::lround(9000.0 / tap_rate));
      if (k < 4 && pair[0] == 0) continue;
      double hertz = k * tap_rate + pair[1] * bin_hz;
      if (std::fabs(hertz) > 31000.0) continue;
      harness.stimulus()[base + 2].tones.push_back({hertz, alias_amplitude});
      checks.push_back({base + 2, true, double(pair[1]), alias_amplitude, true, hertz});
    }
    for (int set = 0; set < 3; ++set) {
      plan[base + set].on = true;
      plan[base + set].rate = rate;
    }
  }

  // Four channels on the search tap
  const double search_bin_hz = 4000.0 / double(kWindow);
  const int search_pass[2][3] = {{24, -16, 4}, {-24, 25, -25}};
  for (int set = 0; set < 2; ++set) {
    for (int bin : search_pass[set]) {
      harness.stimulus()[18 + set].tones.push_back({bin * search_bin_hz, pass_amplitude});
      checks.push_back({18 + set, false, double(bin), pass_amplitude, false, bin * search_bin_hz});
    }
  }
  const int search_alias[2][4][2] = {{{1, -24}, {-1, 25}, {2, -20}, {-3, 10}},
                                     {{1, 20}, {-2, -15}, {4, 0}, {-6, 12}}};
  for (int set = 0; set < 2; ++set) {
    for (const auto& pair : search_alias[set]) {
      double hertz = pair[0] * 4000.0 + pair[1] * search_bin_hz;
      harness.stimulus()[20 + set].tones.push_back({hertz, alias_amplitude});
      checks.push_back({20 + set, false, double(pair[1]), alias_amplitude, true, hertz});
    }
  }
  for (int channel = 18; channel < 22; ++channel) {
    plan[channel].on = true;
    plan[channel].rate = 5;
  }

  // Run until the slowest tap has settled and filled the window
  int frames = int((kWindow + kSettle) * 128);
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan now = plan;
    for (auto& slot : now) slot.first = (frame == 0);
    harness.RunFrame(now, false);
    if (frame % 2048 == 0) bench.progress("tones: frame %d of %d", frame, frames);
  }

  // Group delay from the channelizer output to each tap, against the design note's table
  const double expected_delay[6] = {485.0, 293.0, 197.0, 149.0, 29.0, 9.0};
  std::printf("tap        delay (frames)  expected  delay (ns)\n");
  for (int rate = -1; rate < 6; ++rate) {
    bool track = rate >= 0;
    int channel = track ? 3 * rate : 18;
    double hertz = track ? TrackRate(rate) / double(kWindow) : 4.0 * search_bin_hz;
    double expected = track ? expected_delay[rate] : expected_delay[3];
    double delay = MeasureDelay(harness.records()[channel], track, hertz, kWindow);
    std::printf("%-10s %14.3f  %8.0f  %10.0f\n", track ? ("track r=" + std::to_string(rate)).c_str() : "search",
                delay, expected, delay * 15625.0);
    if (std::fabs(delay - expected) > 0.05) bench.error("channel %d: delay %.3f frames", channel, delay);
  }

  // Gain, ripple and alias rejection per tap
  std::map<std::pair<int, bool>, std::vector<double>> pass_gains;
  std::map<std::pair<int, bool>, double> worst_alias;
  for (const ToneCheck& check : checks) {
    auto samples = LastSamples(harness.records()[check.channel], check.track, kWindow);
    if (samples.size() < kWindow) {
      bench.error("channel %d: only %zu tap samples", check.channel, samples.size());
      continue;
    }
    double expected = check.amplitude * kFullScale * kTapScale;
    double gain = Decibels(BinAmplitude(samples, check.bin) / expected);
    int rate = check.track ? check.channel / 3 : -1;
    auto key = std::make_pair(rate, check.track);
    if (check.alias) {
      auto it = worst_alias.find(key);
      if (it == worst_alias.end() || gain > it->second) worst_alias[key] = gain;
    } else {
      pass_gains[key].push_back(gain);
    }
  }
  std::printf("tap        passband gain (dB)      ripple (dB)  worst alias (dB)  limit\n");
  for (int rate = -1; rate < 6; ++rate) {
    bool track = rate >= 0;
    auto key = std::make_pair(rate, track);
    const auto& gains = pass_gains[key];
    if (gains.empty()) continue;
    double low = *std::min_element(gains.begin(), gains.end());
    double high = *std::max_element(gains.begin(), gains.end());
    double alias = worst_alias.count(key) ? worst_alias[key] : -300.0;
    double limit = (!track || rate == 3) ? -55.0 : -60.0;
    char name[32];
    if (track) {
      std::snprintf(name, sizeof name, "track r=%d", rate);
    } else {
      std::snprintf(name, sizeof name, "search");
    }
    std::printf("%-10s %+8.4f to %+8.4f     %8.4f     %8.1f          %.0f\n", name, low, high,
                high - low, alias, limit);
    if (low < -0.1 || high > 0.1) bench.error("%s: passband gain outside +/-0.1 dB", name);
    if (high - low > 0.1) bench.error("%s: passband ripple above 0.1 dB", name);
    if (alias > limit) bench.error("%s: alias rejection below %.0f dB", name, -limit);
  }
  return 0;
}

// Tones moved by the NCO: the output must sit at the tone less the NCO frequency
int RunNco(Harness& harness, tb::Bench& bench) {
  struct Case {
    double tone;
    double nco;
    int rate;
  };
  const Case cases[] = {{1250.0, 1250.0, 5},   {-1500.0, -1500.0, 5}, {750.0, 250.0, 5},
                        {-250.0, -1000.0, 5},  {0.0, 1500.0, 5},      {20000.0, 20000.0, 5},
                        {-25000.0, -25000.0, 5}, {1000.0, 1000.0, 0}, {-812.5, -812.5, 3},
                        {437.5, -62.5, 4}, {1234.5678, 1234.5678, 5}, {-987.6543, -987.6543, 3}};
  const int count = int(sizeof cases / sizeof cases[0]);
  FramePlan plan;
  for (int channel = 0; channel < count; ++channel) {
    harness.stimulus()[channel].tones.push_back({cases[channel].tone, 0.3});
    plan[channel].on = true;
    plan[channel].rate = cases[channel].rate;
    plan[channel].state = ddc::kTrack;
    plan[channel].word = WordFor(cases[channel].nco);
    plan[channel].epoch = 3;
  }
  int frames = int((kWindow + kSettle) * 128);
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan now = plan;
    for (int channel = 0; channel < count; ++channel) {
      now[channel].first = (frame == 0);
      now[channel].state = (frame == 0) ? ddc::kTiming : ddc::kTrack;
    }
    harness.RunFrame(now, false);
    if (frame % 2048 == 0) bench.progress("nco: frame %d of %d", frame, frames);
  }
  std::printf("tone (Hz)   NCO (Hz)  word        rate  output (Hz)  gain (dB)  mirror (dB)  largest spur (dB)\n");
  for (int channel = 0; channel < count; ++channel) {
    const Case& c = cases[channel];
    double tap_rate = TrackRate(c.rate);
    double bin_hz = tap_rate / double(kWindow);
    double output = c.tone - c.nco;
    double mirror = c.tone + c.nco;
    auto samples = LastSamples(harness.records()[channel], true, kWindow);
    if (samples.size() < kWindow) {
      bench.error("channel %d: only %zu tap samples", channel, samples.size());
      continue;
    }
    double expected = 0.3 * kFullScale * kTapScale;
    double bin = output / bin_hz;
    double gain = Decibels(BinAmplitude(samples, bin) / expected);

    // The image a wrong mixer sign would make, where it falls on a bin inside the tap band
    double mirror_bin = mirror / bin_hz;
    bool mirror_seen = std::fabs(mirror) < tap_rate / 2.0 && std::fabs(mirror - output) > 1.0 &&
                       std::fabs(mirror_bin - std::round(mirror_bin)) < 1e-9;
    double mirror_gain = mirror_seen ? Decibels(BinAmplitude(samples, mirror_bin) / expected) : -300.0;
    double spur = -300.0;
    for (int other = 0; other < int(kWindow); ++other) {
      double distance = std::fabs(std::remainder(double(other) - bin, double(kWindow)));
      if (distance < 0.5) continue;
      spur = std::max(spur, Decibels(BinAmplitude(samples, other) / expected));
    }
    char mirror_text[16] = "   (none)";
    if (mirror_seen) std::snprintf(mirror_text, sizeof mirror_text, "%+9.1f", mirror_gain);
    std::printf("%+9.1f  %+9.1f  0x%08x  %d     %+9.1f  %+9.4f  %s    %+9.1f\n", c.tone, c.nco,
                WordFor(c.nco), c.rate, output, gain, mirror_text, spur);
    if (std::fabs(gain) > 0.1) bench.error("channel %d: gain %.3f dB at %.1f Hz", channel, gain, output);
    if (mirror_gain > -50.0) bench.error("channel %d: mirror at %.1f dB", channel, mirror_gain);
    if (spur > -50.0) bench.error("channel %d: spur at %.1f dB", channel, spur);
  }
  return 0;
}

// Random traffic: rates, words, states and OFF stretches differ per channel
Slot RandomSlot(uint64_t seed, int channel, uint64_t frame, int epoch_phase) {
  Slot slot;
  uint64_t base = Hash(seed, channel, 1000);
  slot.rate = int(base % 6);
  uint64_t period = 96 + (base >> 8) % 160;
  uint64_t segment = frame / period;
  uint64_t position = frame % period;
  uint64_t bits = Hash(seed, channel, segment, 3);
  slot.on = (bits % 8) != 0;
  slot.state = 1 + int((bits >> 3) % 5);
  slot.first = (position == 0) || frame == 0;
  slot.word = slot.state == ddc::kSearch ? 0u : uint32_t(Hash(seed, channel, segment, 4)) >> 3;
  if ((bits >> 20) & 1) slot.word = uint32_t(-int32_t(slot.word));
  slot.epoch = uint16_t(segment + epoch_phase);
  return slot;
}

void RandomStimulus(Harness& harness, uint64_t seed) {
  for (int channel = 0; channel < kChannels; ++channel) {
    Stimulus& stimulus = harness.stimulus()[channel];
    uint64_t bits = Hash(seed, channel, 2000);
    stimulus.seed = Hash(seed, channel, 2001);
    stimulus.noise = 0.02 + 0.1 * Uniform(bits);
    stimulus.tones.push_back({-2500.0 + 5000.0 * Uniform(Hash(seed, channel, 2002)), 0.3});
    stimulus.tones.push_back({-30000.0 + 60000.0 * Uniform(Hash(seed, channel, 2003)), 0.2});
    if (channel % 5 == 0) stimulus.tones[0].amplitude = 0.9;  // drives the saturation paths
  }
}

// Every channel interleaved against the model, then a few channels alone against the interleaved run
int RunIsolation(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  const int frames = 1100;
  RandomStimulus(harness, seed);
  harness.SetGaps(2, 8);
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan plan;
    for (int channel = 0; channel < kChannels; ++channel) plan[channel] = RandomSlot(seed, channel, frame, 0);
    harness.RunFrame(plan, false);
    if (frame % 200 == 0) bench.progress("isolation: interleaved frame %d of %d", frame, frames);
  }
  auto interleaved = harness.records();

  // Replay a few channels alone after a reset and compare the DUT with itself
  const int alone[] = {3, 17, 30};
  for (int channel : alone) {
    harness.Reset(kResetCycles);
    harness.ClearModels();
    harness.RestartFrames(true);
    for (auto& list : harness.records()) list.clear();
    bench.progress("isolation: channel %d alone", channel);
    for (int frame = 0; frame < frames && bench.running(); ++frame) {
      FramePlan plan;
      plan[channel] = RandomSlot(seed, channel, frame, 0);
      harness.RunFrame(plan, false);
    }
    const auto& mine = harness.records()[channel];
    const auto& theirs = interleaved[channel];
    if (mine.size() != theirs.size()) {
      bench.error("channel %d: %zu slots alone, %zu interleaved", channel, mine.size(), theirs.size());
      continue;
    }
    int differences = 0;
    for (size_t n = 0; n < mine.size(); ++n) {
      const auto& a = mine[n].result;
      const auto& b = theirs[n].result;
      bool same = a.search_valid == b.search_valid && a.track_valid == b.track_valid;
      if (a.search_valid && b.search_valid) same &= a.search.i == b.search.i && a.search.q == b.search.q;
      if (a.track_valid && b.track_valid) same &= a.track.i == b.track.i && a.track.q == b.track.q;
      if (!same) ++differences;
    }
    if (differences) bench.error("channel %d: %d slots differ from the interleaved run", channel, differences);
    bench.progress("isolation: channel %d alone matches over %zu slots", channel, mine.size());
  }
  return 0;
}

// Reinitialisation on first slots: cleared in SEARCH and TIMING, kept in the later states
int RunFirst(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  RandomStimulus(harness, seed);
  struct Phase {
    int state;
    int frames;
    bool new_epoch;
  };
  const Phase phases[] = {{ddc::kSearch, 150, false}, {ddc::kTiming, 140, false}, {ddc::kTrack, 130, false},
                          {ddc::kFrame, 120, false},  {ddc::kDrain, 40, false},   {ddc::kSearch, 150, true},
                          {ddc::kSearch, 60, true},   {ddc::kTiming, 200, false}, {ddc::kFrame, 70, false}};
  std::vector<std::pair<int, int>> schedule;  // (frame of change, phase index)
  FramePlan plan;
  int frame = 0;
  for (int index = 0; index < int(sizeof phases / sizeof phases[0]); ++index) {
    for (int n = 0; n < phases[index].frames && bench.running(); ++n, ++frame) {
      for (int channel = 0; channel < kChannels; ++channel) {
        // Stagger the channels so that changes land on every decimation phase
        int shifted = (n + channel * 7) % phases[index].frames;
        Slot& slot = plan[channel];
        slot.on = true;
        slot.rate = channel % 6;
        slot.state = phases[index].state;
        slot.first = (shifted == 0) || frame == 0;
        slot.word = slot.state == ddc::kSearch ? 0u : WordFor(-900.0 + 55.0 * channel);
        slot.epoch = uint16_t(index);
      }
      harness.RunFrame(plan, false);
    }
    bench.progress("first: phase %d (state %d) done", index, phases[index].state);
  }
  return 0;
}

// Cycle budget: every channel at r = 0 with aligned phases, so one frame runs all seven stages in every slot
int RunBudget(Harness& harness, tb::Bench& bench) {
  RandomStimulus(harness, bench.seed());
  const int frames = 272;
  uint64_t worst_engine = 0;
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan plan;
    for (int channel = 0; channel < kChannels; ++channel) {
      plan[channel].on = true;
      plan[channel].rate = (frame < 136) ? 0 : channel % 6;
      plan[channel].first = (frame == 0) || (frame == 136);
    }
    harness.RunFrame(plan, true);
    worst_engine = std::max(worst_engine, harness.frame_engine_edges());
    if (frame == 127 || frame == 255) {
      bench.progress("budget: all-stages frame %d took %llu cycles from done to the last tap", frame,
                     (unsigned long long)harness.max_frame_span());
    }
  }
  std::printf("stages run  longest slot (cycles)\n");
  for (const auto& entry : harness.slot_cycles_by_stages()) {
    std::printf("%d           %llu\n", entry.first, (unsigned long long)entry.second);
  }
  std::printf("longest slot %llu cycles (budget %d), longest frame %llu cycles after done (budget %d)\n",
              (unsigned long long)harness.max_slot_cycles(), kSlotBudget,
              (unsigned long long)harness.max_frame_span(), kFrameBudget);
  std::printf("engine clock ran at most %llu of %d cycles in a frame\n", (unsigned long long)worst_engine,
              kFramePeriod);
  if (harness.slot_cycles_by_stages().count(7) == 0) bench.error("no all-stages slot was measured");
  if (worst_engine >= uint64_t(kFramePeriod)) bench.error("engine clock never gated");
  return 0;
}

// Tokens with random gaps and delays, so that valid waits on ready and ready waits on valid
int RunBackpressure(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  RandomStimulus(harness, seed);
  harness.SetGaps(5, 24);
  const int frames = 600;
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan plan;
    for (int channel = 0; channel < kChannels; ++channel) plan[channel] = RandomSlot(seed, channel, frame, 5);
    harness.RunFrame(plan, false);
    if (frame % 200 == 0) bench.progress("backpressure: frame %d of %d", frame, frames);
  }
  return 0;
}

// Reset in mid-frame, then done and a token in the first cycle after reset
int RunReset(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  RandomStimulus(harness, seed);
  const int stops[] = {37, 150, 333, 2};
  int frame = 0;
  for (int round = 0; round < int(sizeof stops / sizeof stops[0]) && bench.running(); ++round) {
    int frames = 130 + 40 * round;
    for (int n = 0; n < frames && bench.running(); ++n, ++frame) {
      FramePlan plan;
      for (int channel = 0; channel < kChannels; ++channel) {
        plan[channel] = RandomSlot(seed, channel, frame, 0);
        if (n == 0) {
          plan[channel].first = true;
          plan[channel].state = ddc::kSearch;
          plan[channel].word = 0;
        }
      }
      bool last = (n == frames - 1);
      harness.RunFrame(plan, false, last ? stops[round] : -1);
      if (last) {
        bench.progress("reset: round %d, reset %d cycles into a frame with %d slots left", round,
                       stops[round], harness.pending());
        harness.AbandonFrame();
        harness.Reset(kResetCycles);
        harness.ClearModels();
        harness.RestartFrames(false);
      }
    }
  }
  bench.progress("reset: %llu tap pulses checked", (unsigned long long)harness.taps_seen());
  return 0;
}

// Antenna setting of a channel's segment. The setting changes only on a first slot in SEARCH or
// TIMING of a segment that is not OFF, because only such a slot clears the lanes, as adoption
// always does.
int AntennaOf(uint64_t seed, int channel, uint64_t frame) {
  uint64_t base = Hash(seed, channel, 1000);
  uint64_t period = 96 + (base >> 8) % 160;
  for (uint64_t segment = frame / period + 1; segment-- > 0;) {
    uint64_t bits = Hash(seed, channel, segment, 3);
    int state = 1 + int((bits >> 3) % 5);
    bool on = (bits % 8) != 0;
    if (segment == 0 || (on && (state == ddc::kSearch || state == ddc::kTiming))) {
      return int(Hash(seed, channel, segment, 5) % 4);
    }
  }
  return kAntennaA;
}

// Full-scale stimulus on both antennas, different on each, so that a lane that takes the other
// antenna's samples shows at once
void DualStimulus(Harness& harness, uint64_t seed) {
  RandomStimulus(harness, seed);
  for (int channel = 0; channel < kChannels; ++channel) {
    Stimulus& a = harness.stimulus()[channel];
    Stimulus& b = harness.stimulus_b()[channel];
    b.seed = Hash(seed, channel, 2011);
    b.noise = 0.02 + 0.1 * Uniform(Hash(seed, channel, 2010));
    b.tones.push_back({-2500.0 + 5000.0 * Uniform(Hash(seed, channel, 2012)), 0.3});
    b.tones.push_back({-30000.0 + 60000.0 * Uniform(Hash(seed, channel, 2013)), 0.2});
    if (channel % 3 == 0) {
      a.tones[0].amplitude = 0.9;
      b.tones[0].amplitude = 0.9;
    }
  }
  harness.EnableLaneB();
}

// Channels in the A, B, combined and reserved settings, changing at their clearing first slots,
// against the model on each lane, with B's gain and presence moving on their own
int RunAntenna(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  const int frames = 1200;
  DualStimulus(harness, seed);
  harness.SetGaps(2, 8);
  int settings[4] = {0, 0, 0, 0};
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan plan;
    for (int channel = 0; channel < kChannels; ++channel) {
      plan[channel] = RandomSlot(seed, channel, frame, 0);
      plan[channel].antenna = AntennaOf(seed, channel, frame);
      if (plan[channel].on) ++settings[plan[channel].antenna];
    }
    harness.RunFrame(plan, false);
    if (frame % 200 == 0) bench.progress("antenna: frame %d of %d", frame, frames);
  }
  bench.progress("antenna: slots in the A, B, combined and reserved settings: %d, %d, %d, %d",
                 settings[0], settings[1], settings[2], settings[3]);
  bench.progress("antenna: %llu combined slots checked on lane 1, %llu of them with B absent",
                 (unsigned long long)harness.lane1_slots(),
                 (unsigned long long)harness.lane1_absent_slots());
  for (int setting = 0; setting < 4; ++setting) {
    if (settings[setting] == 0) bench.error("no slot in antenna setting %d", setting);
  }
  if (harness.lane1_absent_slots() == 0) bench.error("no combined slot with B absent");
  return 0;
}

// Cycle budget with every channel combined at r = 0, so that both lanes run all seven stages
int RunBudgetCombined(Harness& harness, tb::Bench& bench) {
  DualStimulus(harness, bench.seed());
  const int frames = 272;
  uint64_t worst_engine = 0;
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan plan;
    for (int channel = 0; channel < kChannels; ++channel) {
      plan[channel].on = true;
      plan[channel].rate = (frame < 136) ? 0 : channel % 6;
      plan[channel].first = (frame == 0) || (frame == 136);
      plan[channel].antenna = kCombined;
    }
    harness.RunFrame(plan, true);
    worst_engine = std::max(worst_engine, harness.frame_engine_edges());
    if (frame == 127 || frame == 255) {
      bench.progress("budget_combined: all-stages frame %d took %llu cycles from done to the last tap",
                     frame, (unsigned long long)harness.max_frame_span());
    }
  }
  std::printf("stages run  longest slot (cycles)\n");
  for (const auto& entry : harness.slot_cycles_by_stages()) {
    std::printf("%d           %llu\n", entry.first, (unsigned long long)entry.second);
  }
  std::printf("longest slot %llu cycles (budget %d), longest frame %llu cycles after done (budget %d)\n",
              (unsigned long long)harness.max_slot_cycles(), kSlotBudget,
              (unsigned long long)harness.max_frame_span(), kFrameBudget);
  std::printf("engine clock ran at most %llu of %d cycles in a frame\n", (unsigned long long)worst_engine,
              kFramePeriod);
  std::printf("combined slots checked on lane 1: %llu\n", (unsigned long long)harness.lane1_slots());
  if (harness.slot_cycles_by_stages().count(7) == 0) bench.error("no all-stages slot was measured");
  if (worst_engine >= uint64_t(kFramePeriod)) bench.error("engine clock never gated");
  if (harness.lane1_slots() != uint64_t(frames) * kChannels) {
    bench.error("%llu combined slots checked, expected %d", (unsigned long long)harness.lane1_slots(),
                frames * kChannels);
  }
  return 0;
}

// B lost and found again, single slips and short gaps while combined channels search and track
// at every rate. B's samples are zero in its absent frames, as the channelizer gives them. A slot
// with lane1_valid set must carry lane 1 taps free of those zeros, the search tap in SEARCH and
// the tracking tap in the later states.
int RunOutage(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  const int frames = 5200;
  DualStimulus(harness, seed);
  const std::vector<std::pair<uint64_t, uint64_t>> outages = {
      {900, 1250}, {1700, 1701}, {2100, 2101}, {2400, 2405}, {2900, 3500}, {4300, 4301}};
  harness.SetOutages(outages);
  harness.SetGaps(2, 8);
  for (int frame = 0; frame < frames && bench.running(); ++frame) {
    FramePlan plan;
    for (int channel = 0; channel < kChannels; ++channel) {
      Slot& slot = plan[channel];
      slot.on = true;
      slot.antenna = kCombined;
      slot.rate = channel % 6;
      slot.epoch = 1;
      slot.state = channel < 12 ? ddc::kSearch : ddc::kTrack;
      slot.word = slot.state == ddc::kSearch ? 0u : uint32_t(Hash(seed, channel, 4)) >> 3;
    }
    harness.RunFrame(plan, false);
    if (frame % 1000 == 0) {
      bench.progress("outage: frame %d of %d, %llu slots with lane1_valid set and an outage's zeros "
                     "in the tap", frame, frames, (unsigned long long)harness.tainted_valid());
    }
  }
  bench.progress("outage: %llu combined slots, %llu of them with lane1_valid clear, %llu with an "
                 "outage's zeros in the tap the state uses", (unsigned long long)harness.lane1_slots(),
                 (unsigned long long)harness.lane1_absent_slots(),
                 (unsigned long long)harness.outage_slots());
  bench.progress("outage: lane1_valid set with zeros in the tap %llu times (in the other tap %llu), "
                 "clear with a clean tap %llu times", (unsigned long long)harness.tainted_valid(),
                 (unsigned long long)harness.tainted_other(),
                 (unsigned long long)harness.clean_invalid());
  if (harness.outage_slots() == 0) bench.error("no tap held an outage's zeros");
  if (harness.tainted_valid() != 0) {
    bench.error("%llu slots with lane1_valid set carried an outage's zeros in lane 1's tap",
                (unsigned long long)harness.tainted_valid());
  }
  return 0;
}

// The AGC at every POWER_LOG2 that CTRL accepts, stepping once a power block: every tap's gain
// must be the gain of the frame D frames before, so that the tracker follows each step exactly
int RunGainBlocks(Harness& harness, tb::Bench& bench) {
  const uint64_t seed = bench.seed();
  const int low = int(tb::plusarg(harness.context(), "power_log2_low", kPowerLog2Min));
  const int high = int(tb::plusarg(harness.context(), "power_log2_high", 15));
  const int frames_each = 1100;
  RandomStimulus(harness, seed);
  for (int log2 = low; log2 <= high && bench.running(); ++log2) {
    harness.SetPowerBlocks(log2);
    for (int frame = 0; frame < frames_each && bench.running(); ++frame) {
      FramePlan plan;
      for (int channel = 0; channel < kChannels; ++channel) {
        Slot& slot = plan[channel];
        slot.on = true;
        slot.rate = channel % 6;
        slot.state = channel < 6 ? ddc::kSearch : ddc::kTrack;
        slot.epoch = 1;
      }
      harness.RunFrame(plan, false);
    }
  }
  bool all = true;
  for (int log2 = low; log2 <= high; ++log2) {
    const auto& cell = harness.gain_checks()[log2];
    bench.progress("gain_blocks: POWER_LOG2 %2d, blocks of %5d samples: %llu tap gains, %llu not "
                   "the frame's gain D frames before", log2, 1 << log2,
                   (unsigned long long)cell.first, (unsigned long long)cell.second);
    if (cell.first == 0) bench.error("POWER_LOG2 %d: no tap gain checked", log2);
    if (cell.second != 0) all = false;
  }
  if (!all) bench.error("tap gains differ from the exact gain at some accepted POWER_LOG2");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("test=");
  std::string test = (match && *match) ? std::string(match).substr(6) : std::string("tones");
  std::string name = "ddc_" + test;
  tb::Bench bench(context.get(), name.c_str(), 60000000ULL);
  auto dut = std::make_unique<Vtb_ddc>(context.get());
  Harness harness(context.get(), dut.get(), &bench);
  harness.Reset(kResetCycles);

  if (test == "tones") {
    RunTones(harness, bench);
  } else if (test == "nco") {
    RunNco(harness, bench);
  } else if (test == "isolation") {
    RunIsolation(harness, bench);
  } else if (test == "first") {
    RunFirst(harness, bench);
  } else if (test == "budget") {
    RunBudget(harness, bench);
  } else if (test == "backpressure") {
    RunBackpressure(harness, bench);
  } else if (test == "reset") {
    RunReset(harness, bench);
  } else if (test == "antenna") {
    RunAntenna(harness, bench);
  } else if (test == "budget_combined") {
    RunBudgetCombined(harness, bench);
  } else if (test == "outage") {
    RunOutage(harness, bench);
  } else if (test == "gain_blocks") {
    RunGainBlocks(harness, bench);
  } else {
    bench.error("unknown test '%s'", test.c_str());
  }
  bench.progress("%llu tap pulses checked against the model", (unsigned long long)harness.taps_seen());
  dut->final();
  return bench.finish();
}
