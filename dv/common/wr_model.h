// Transaction-level reference model

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "wr_burst.h"
#include "wr_esn0.h"

extern "C" {
#include "../../sw/wr_regs.h"
}

namespace wr {

constexpr double kClockHz = 80.0e6;
constexpr int kRingRecordsStaged = 8;
constexpr double kFrameSeconds = 16.0 / kSampleRate;
constexpr double kAdoptSeconds = 512.0 * kFrameSeconds;
constexpr double kDrainSeconds = 256.0 * kFrameSeconds;

// An abort this close after the end of a burst's sync word on the air still counts as
// one before it
constexpr double kSyncMargin = 0.002;

inline int ring_of(int channel) { return channel / 8; }

// Antenna B registers and fields
constexpr uint16_t kRegPowerB = WR_POWER_B;
constexpr uint16_t kRegGainB = WR_GAIN_B;
constexpr uint16_t kRegOverflowsB = WR_OVERFLOWS_B;
constexpr uint16_t kRegBSlips = WR_B_SLIPS;
constexpr uint16_t kRegBLossFrames = WR_B_LOSS_FRAMES;
constexpr uint16_t kRegBStatus = WR_B_STATUS;
constexpr uint32_t kCtrlBEnable = WR_CTRL_B_ENABLE;
constexpr uint32_t kIrqBLost = WR_IRQ_B_LOST;
constexpr uint32_t kIrqBOverflow = WR_IRQ_B_OVERFLOW;
constexpr uint32_t kIrqEventsMask = WR_IRQ_EVENTS_MASK;
constexpr uint32_t kBStatusPaired = WR_B_STATUS_PAIRED;
constexpr uint32_t kBStatusLost = WR_B_STATUS_LOST;
constexpr uint32_t kBLossFramesReset = WR_B_LOSS_FRAMES_RESET;
constexpr int kCfgAntennaShift = WR_CFG_ANTENNA_SHIFT;
constexpr uint32_t kCfgAntennaMask = WR_CFG_ANTENNA_MASK;
constexpr int kLoopCombineSpanShift = WR_LOOP_COMBINE_SPAN_SHIFT;
constexpr uint32_t kLoopCombineSpanMask = WR_LOOP_COMBINE_SPAN_MASK;

enum Antenna { kAntennaA = 0, kAntennaB = 1, kAntennaCombined = 2 };

// Setting 3 acts as A
inline int antenna_acts_as(int setting) { return setting == kAntennaCombined || setting == kAntennaB ? setting : kAntennaA; }

// Search window length and hop per rate
inline int window_points(int rate) {
  static const int points[kRates] = {2048, 2048, 1024, 512, 256, 128};
  return points[rate];
}
inline double window_hop(int rate) { return window_points(rate) / 2 / 4000.0; }

// Group delay from the input to the tracking tap per rate, s
inline double chain_delay(int rate) {
  static const double delay_ns[kRates] = {7765137.0, 4765137.0, 3265137.0, 2515137.0, 640137.0, 327637.0};
  return delay_ns[rate] * 1.0e-9;
}

// Air time by which the block has ended DRAIN after a burst. The margin is 2 ms at
// 1,000 symbols/s and grows with the chain's delay at the lower rates.
inline double drain_end(int rate, double burst_end) {
  return burst_end + kDrainSeconds + 0.002 + chain_delay(rate) - chain_delay(kRates - 1);
}

// Per-channel settings, as written to the shadow bank
struct ChannelSettings {
  bool enable = (WR_CFG_RESET & WR_CFG_ENABLE) != 0;
  int rate = static_cast<int>((WR_CFG_RESET & WR_CFG_RATE_MASK) >> WR_CFG_RATE_SHIFT);
  int timing_block = static_cast<int>((WR_CFG_RESET & WR_CFG_TIMING_BLOCK_MASK) >> WR_CFG_TIMING_BLOCK_SHIFT);
  int tolerance = static_cast<int>((WR_CFG_RESET & WR_CFG_TOLERANCE_MASK) >> WR_CFG_TOLERANCE_SHIFT);
  int length_limit = static_cast<int>((WR_CFG_RESET & WR_CFG_LENGTH_LIMIT_MASK) >> WR_CFG_LENGTH_LIMIT_SHIFT);
  int search_range = static_cast<int>(WR_SEARCH_RESET & WR_SEARCH_RANGE_MASK);
  int threshold = static_cast<int>((WR_SEARCH_RESET & WR_SEARCH_THRESHOLD_MASK) >> WR_SEARCH_THRESHOLD_SHIFT);
  uint32_t sync_word = WR_SYNC_RESET;
  int loop_kp = static_cast<int>((WR_LOOP_RESET >> WR_LOOP_KP_SHIFT) & 0xF);
  int loop_ki = static_cast<int>((WR_LOOP_RESET >> WR_LOOP_KI_SHIFT) & 0xF);
  int timing_gain = static_cast<int>((WR_LOOP_RESET >> WR_LOOP_TIMING_GAIN_SHIFT) & 0xF);
  int lock_windows = static_cast<int>((WR_LOOP_RESET >> WR_LOOP_LOCK_WINDOWS_SHIFT) & 0xF);
  int antenna = kAntennaA;
  int combine_span = 0;
  bool aid_enable = (WR_AID_RESET & WR_AID_ENABLE) != 0;
  int aid_range = static_cast<int>((WR_AID_RESET & WR_AID_RANGE_MASK) >> WR_AID_RANGE_SHIFT);
  int aid_threshold = static_cast<int>((WR_AID_RESET & WR_AID_THRESHOLD_MASK) >> WR_AID_THRESHOLD_SHIFT);
  uint32_t aid_frequency = WR_AID_FREQ_RESET;

  uint32_t cfg_word() const;
  uint32_t search_word() const;
  uint32_t sync() const { return sync_word; }
  uint32_t loop_word() const;
  uint32_t aid_word() const;
  uint32_t aid_freq() const { return aid_frequency; }
  void set_aid_word(uint32_t word);
  static ChannelSettings from_words(uint32_t cfg, uint32_t search, uint32_t sync, uint32_t loop);
};

// Shadow words of a channel in register order, and their offsets
constexpr int kSettingsWords = 6;
void settings_words(const ChannelSettings& settings, uint32_t words[kSettingsWords]);
extern const uint16_t kShadowOffsets[kSettingsWords];
extern const uint16_t kActiveOffsets[kSettingsWords];

// Aided bins of an N-point window: the centre bin and the half-width in bins
int aided_centre_bin(uint32_t aid_frequency, int points);
int aided_half_width(int aid_range, int points);

// Whether a carrier lies within the aided bins of a channel's settings, with one bin of
// slack for the interpolation
bool carrier_in_aided_bins(const ChannelSettings& settings, int rate, double carrier_hz);

// Register map as specified. NODE_FREQ and NODE_TIME read the captured entry, not what was written.
enum class Access { kRo, kRw, kW1c, kWo, kLive, kApply, kWindow };

struct RegisterSpec {
  uint16_t address;
  std::string name;
  Access access;
  uint32_t reset;
  uint32_t fields;  // bits that the map defines
};

std::vector<RegisterSpec> register_map();
uint32_t register_stored(uint16_t address, uint32_t written);
bool register_mapped(uint16_t address);
bool register_is_status(uint16_t address);

// Wait states that an access may take
constexpr uint64_t kCommitWaitLimit = 8000;
uint64_t register_wait_limit(uint16_t address, bool write);

// Timebase in ns as a function of the cycle count
class Timebase {
 public:
  void reset(uint64_t cycle) {
    anchors_.clear();
    anchors_.push_back({cycle, 0.0, 12.5});
  }
  void set_step(uint64_t cycle, uint32_t ns, uint32_t fraction) {
    anchors_.push_back({cycle, value(cycle), ns + fraction / 4294967296.0});
  }
  void load(uint64_t cycle, uint64_t value_ns) {
    const double step = anchors_.empty() ? 12.5 : anchors_.back().step;
    anchors_.push_back({cycle, static_cast<double>(value_ns), step});
  }
  double value(uint64_t cycle) const;
  double step() const { return anchors_.empty() ? 12.5 : anchors_.back().step; }

 private:
  struct Anchor {
    uint64_t cycle;
    double value;
    double step;
  };
  std::vector<Anchor> anchors_;
};

// A record as read from its slot
struct Record {
  uint64_t words[4] = {};
  std::vector<uint8_t> payload;
  int ring = 0;
  uint16_t index = 0;
  uint64_t read_cycle = 0;

  bool valid() const { return words[0] & 1u; }
  int status() const { return static_cast<int>((words[0] >> 4) & 0xF); }
  int channel() const { return static_cast<int>((words[0] >> 8) & 0x1F); }
  uint16_t epoch() const { return static_cast<uint16_t>(words[0] >> 16); }
  uint16_t sequence() const { return static_cast<uint16_t>(words[0] >> 32); }
  int node() const { return static_cast<int>((words[0] >> 48) & 0xFF); }
  int length() const { return static_cast<int>((words[0] >> 56) & 0xFF); }
  int antenna() const { return static_cast<int>((words[0] >> 13) & 0x3); }
  uint64_t stamp() const { return words[1]; }
  uint32_t frequency() const { return static_cast<uint32_t>(words[2]); }
  uint16_t esn0() const { return static_cast<uint16_t>(words[2] >> 32); }
  int b_share() const { return static_cast<int>((words[2] >> 48) & 0xFF); }
  bool inverted() const { return (words[2] & WR_REC_FLAG_INVERTED) != 0; }
  bool in_progress() const { return (words[2] & WR_REC_FLAG_IN_PROGRESS) != 0; }
  bool has_payload() const { return (words[2] & WR_REC_FLAG_HAS_PAYLOAD) != 0; }
  int exponent() const { return static_cast<int>(words[2] >> 59); }
  uint32_t peak() const { return static_cast<uint32_t>(words[3]); }
  uint32_t floor_level() const { return static_cast<uint32_t>(words[3] >> 32); }
  bool aided() const { return (words[0] & WR_REC_AIDED) != 0; }
  bool reserved_clear() const { return (words[0] & 0x800CULL) == 0; }

  std::string describe() const;
  std::string serialise() const;
  static bool parse(const std::string& line, Record& record);
};

const char* status_name(int status);

// A burst as the scoreboard expects it
struct ExpectedBurst {
  BurstSpec spec;
  double sync_end = 0.0;
  double end = 0.0;
  uint64_t stamp_sample = 0;  // last input sample of the sync word
  int stage = 0;
  bool certain = true;  // no commit, abort or reset near it
  bool matched = false;
  bool decoded = false;
  bool straddles_reset = false;  // its rest may be received after the reset
  int aided = -1;  // 1: its record must carry the Aided flag, 0: must not, -1: either
  bool fails = false;  // sent to fail, with exactly one NO_TIMING or NO_SYNC record
  bool dropped = false;  // its record is dropped by a full ring
  bool hidden = false;  // sent in the aided quiet time, so it must not be decoded
  int failure_records = 0;
};

// Lane B at the end of a burst's frame, as the pairing model sees it
enum class LaneB { kAbsent, kPresent, kUnsure };

// Host actions on one channel that the expectation depends on
struct ChannelAction {
  double time = 0.0;
  bool abort = false;
  uint16_t epoch = 0;
  int stage = 0;
  bool matched = false;
  bool was_off = false;
  bool in_progress = false;
  bool recorded = false;
  int antenna = kAntennaA;
  ChannelSettings settings;
};

// Error statistics of the decoded records
struct Accuracy {
  int count = 0;
  double esn0_sum = 0.0;
  double esn0_square = 0.0;
  double esn0_worst = 0.0;
  double frequency_square = 0.0;
  double frequency_worst = 0.0;
  double stamp_square = 0.0;
  double stamp_worst = 0.0;
  int esn0_count = 0;

  // Bursts above 20 dB, against the true value limited to the field's full scale
  int strong_count = 0;
  int strong_saturated = 0;
  double strong_lowest = 99.0;
  double strong_worst = 0.0;
};

// Per-channel comparison of records against the bursts sent
class Scoreboard {
 public:
  using Report = std::function<void(const std::string&)>;

  explicit Scoreboard(Report error, Report note) : error_(std::move(error)), note_(std::move(note)) {}

  void add_burst(const BurstSpec& burst, bool enabled_channel);
  void add_interferer(const InterfererSpec& interferer) { interferers_.push_back(interferer); }

  // Planned host actions, known before the run, decide which bursts are certain
  void plan_disturbance(int channel, double time) { disturbances_[channel].push_back(time); }
  void plan_reset(double time) { resets_.push_back(time); }

  // Host actions as they happen
  void commit(int channel, double time, uint16_t epoch, bool abort, bool was_off, int antenna = kAntennaA,
              const ChannelSettings* settings = nullptr);
  void reset();

  // Mark bursts whose outcome a disturbance makes uncertain
  void settle(double margin_before, double margin_after);

  // The stamp the block should give a burst, from the accepted sample's cycle
  std::function<double(uint64_t sample)> stamp_of;

  // Whether lane B was present at the end of a burst's frame; absent unless set
  std::function<LaneB(const ExpectedBurst& burst)> lane_b_of;

  // The ANTENNA setting of the epoch that a record carries
  int antenna_of(int channel, uint16_t epoch) const;

  // The settings of the epoch that a record carries, null if none is known
  const ChannelSettings* settings_of(int channel, uint16_t epoch) const;

  void observe(const Record& record, double now);
  void finish(double now, bool final_stage);

  void set_spurious_allowed(bool allowed) { spurious_allowed_ = allowed; }
  void allow_sequence_gaps(int ring, uint64_t count) { gaps_allowed_[ring] += count; }

  int decoded() const { return decoded_; }
  int decoded_after_reset() const { return decoded_after_reset_; }
  int decoded_after_abort() const { return decoded_after_abort_; }
  int aborted() const { return aborted_; }
  int spurious() const { return spurious_; }
  int missed() const { return missed_; }
  int aided_records() const { return aided_records_; }
  int failed_bursts() const { return failed_bursts_; }
  int combined_checked() const { return combined_checked_; }
  int combined_absent() const { return combined_absent_; }
  int shares_checked() const { return shares_checked_; }
  double share_worst() const { return share_worst_; }
  double other_signals_worst_db() const { return other_signals_worst_db_; }
  int other_signals_channel() const { return other_signals_channel_; }
  int other_signals_antenna() const { return other_signals_antenna_; }
  int stage() const { return stage_; }
  const Accuracy& accuracy() const { return accuracy_; }
  const Accuracy& accuracy(int rate) const { return rate_accuracy_[rate]; }
  const std::vector<Record>& records(int channel) const { return records_[channel]; }
  std::vector<ExpectedBurst>& bursts(int channel) { return bursts_[channel]; }
  bool disturbed(int channel) const { return !disturbances_[channel].empty(); }
  uint64_t lost_aborts(int ring) const { return lost_aborts_[ring]; }
  uint64_t sequence_gaps(int ring) const { return gaps_seen_[ring]; }

 private:
  uint16_t epoch_at(int channel, double time) const;
  bool quiet_between(int channel, double from, double to) const;
  bool alone(int channel, const ChannelAction& action, const ExpectedBurst& burst) const;
  bool remains_on_air(int channel) const;
  const ChannelAction* abort_before_sync(int channel, const ExpectedBurst& burst) const;
  void check_decoded(const Record& record, ExpectedBurst& burst, bool strict, const ChannelAction* rest);
  void check_antenna_fields(const Record& record, const ExpectedBurst& burst, const std::function<void(const std::string&)>& fail);
  void check_aided(const Record& record, const ExpectedBurst* burst, const std::function<void(const std::string&)>& fail);
  ExpectedBurst* failing_burst(int channel, double now);
  std::string esn0_problem(const Record& record, double truth_db) const;
  double other_signals(const ExpectedBurst& burst, int antenna) const;
  double true_esn0_db(const ExpectedBurst& burst, int antenna);
  void record_esn0(const Record& record, int rate, double truth_db);

  Report error_;
  Report note_;
  int stage_ = 0;
  std::vector<ExpectedBurst> bursts_[kChannels];
  std::vector<InterfererSpec> interferers_;
  double other_signals_worst_db_ = 0.0;
  int other_signals_channel_ = -1;
  int other_signals_antenna_ = kAntennaA;
  std::vector<ChannelAction> actions_[kChannels];
  std::vector<double> resets_;
  std::vector<double> disturbances_[kChannels];
  uint64_t lost_aborts_[4] = {};
  Accuracy accuracy_;
  Accuracy rate_accuracy_[kRates];
  std::vector<Record> records_[kChannels];
  int next_sequence_[kChannels] = {};
  bool seen_[kChannels] = {};
  uint64_t gaps_allowed_[4] = {};
  uint64_t gaps_seen_[4] = {};
  bool spurious_allowed_ = false;
  int decoded_ = 0;
  int decoded_after_reset_ = 0;
  int decoded_after_abort_ = 0;
  int aborted_ = 0;
  int spurious_ = 0;
  int missed_ = 0;
  int aided_records_ = 0;
  int failed_bursts_ = 0;
  int combined_checked_ = 0;
  int combined_absent_ = 0;
  int shares_checked_ = 0;
  double share_worst_ = 0.0;
};

// Pairing of antenna B's samples with A's by count, with slips, loss and re-pairing.
// A's frames are taken to start at A's first sample after reset.
class PairingModel {
 public:
  static constexpr int kFrameSamples = 16;
  static constexpr uint64_t kWaitCycles = 700;
  static constexpr int64_t kLeadSamples = 32;

  // A sample within this many cycles of the end of the wait, or a start or lead one
  // sample off, leaves its frame undecided: the front ends' latency is not specified to
  // the cycle, and a start may pair with the A sample of its cycle or the next
  static constexpr uint64_t kUnsureCycles = 120;

  struct Change {
    uint64_t cycle = 0;
    double air = 0.0;
    std::string what;
  };

  void reset();
  void set_enable(uint64_t cycle, double air, bool enable);
  void set_loss_frames(int frames) { loss_frames_ = frames == 0 ? 1 : frames; }
  int loss_frames() const { return loss_frames_; }

  // Samples as accepted at the ports: A with its air time, B with its own stream index
  void a_sample(uint64_t cycle, double air);
  void b_sample(uint64_t index, uint64_t cycle);

  // Decide every frame whose wait has ended by this cycle
  void advance(uint64_t cycle);

  // Slips that surely happened, and those that may have
  uint64_t slips_certain() const { return slips_certain_; }
  uint64_t slips_possible() const { return slips_possible_; }
  uint64_t losses() const { return losses_; }
  uint64_t starts() const { return starts_; }
  bool enabled() const { return enabled_; }
  bool paired() const { return enabled_ && started_; }
  bool lost() const { return enabled_ && lost_; }
  bool unsure_loss() const { return unsure_loss_; }

  // Status that has held for a while and cannot be about to change
  bool settled(uint64_t cycle) const;

  // Lane B in every frame that ended in a span of A's air time: present in all, absent in all, or neither
  LaneB lane_over(double from, double to) const;
  const std::vector<Change>& changes() const { return changes_; }

 private:
  struct Frame {
    uint64_t first = 0;  // A's count since reset at the frame's first sample
    uint64_t end_cycle = 0;
    double air = 0.0;
  };
  enum class Verdict { kKept, kSlip, kUnsure };

  Verdict judge(const Frame& frame) const;
  void decide(const Frame& frame);
  void note(uint64_t cycle, double air, const std::string& what);

  bool enabled_ = false;
  bool started_ = false;
  bool lost_ = false;
  bool unsure_loss_ = false;
  uint64_t enable_cycle_ = 0;
  uint64_t start_count_ = 0;  // A's count that B's first sample paired with
  bool start_unsure_ = false;
  int64_t offset_ = 0;  // B's sample n pairs with A's count n + offset
  int loss_frames_ = static_cast<int>(kBLossFramesReset);
  int consecutive_ = 0;
  bool consecutive_unsure_ = false;
  uint64_t slips_certain_ = 0;
  uint64_t slips_possible_ = 0;
  uint64_t losses_ = 0;
  uint64_t starts_ = 0;
  uint64_t last_change_ = 0;
  uint64_t last_cycle_ = 0;
  uint64_t last_a_cycle_ = 0;
  uint64_t a_count_ = 0;
  std::map<uint64_t, uint64_t> a_cycles_;  // A's count since reset to its cycle
  std::map<uint64_t, uint64_t> b_cycles_;  // A's count that a B sample pairs with, to its cycle
  std::map<uint64_t, int64_t> b_lead_;  // the same key, to how many samples ahead of its A sample it came
  std::vector<Frame> frames_;
  size_t next_frame_ = 0;
  std::vector<std::pair<double, LaneB>> presence_;  // each decided frame's air time and lane B
  std::vector<Change> changes_;
};

}  // namespace wr
