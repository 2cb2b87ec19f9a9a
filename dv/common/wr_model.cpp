// Transaction-level reference model

#include "wr_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cmath>
#include <cstdio>
#include <initializer_list>
#include <sstream>

namespace wr {

namespace {

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

}  // namespace

// Channel settings

uint32_t ChannelSettings::cfg_word() const {
  return (enable ? WR_CFG_ENABLE : 0u) | (static_cast<uint32_t>(rate) << WR_CFG_RATE_SHIFT) |
         (static_cast<uint32_t>(timing_block) << WR_CFG_TIMING_BLOCK_SHIFT) |
         (static_cast<uint32_t>(tolerance) << WR_CFG_TOLERANCE_SHIFT) |
         (static_cast<uint32_t>(length_limit) << WR_CFG_LENGTH_LIMIT_SHIFT) |
         (static_cast<uint32_t>(antenna) << kCfgAntennaShift);
}

uint32_t ChannelSettings::search_word() const {
  return (static_cast<uint32_t>(search_range) << WR_SEARCH_RANGE_SHIFT) |
         (static_cast<uint32_t>(threshold) << WR_SEARCH_THRESHOLD_SHIFT);
}

uint32_t ChannelSettings::loop_word() const {
  return (static_cast<uint32_t>(loop_kp) << WR_LOOP_KP_SHIFT) |
         (static_cast<uint32_t>(loop_ki) << WR_LOOP_KI_SHIFT) |
         (static_cast<uint32_t>(timing_gain) << WR_LOOP_TIMING_GAIN_SHIFT) |
         (static_cast<uint32_t>(lock_windows) << WR_LOOP_LOCK_WINDOWS_SHIFT) |
         (static_cast<uint32_t>(combine_span) << kLoopCombineSpanShift);
}

uint32_t ChannelSettings::aid_word() const {
  return (aid_enable ? WR_AID_ENABLE : 0u) | (static_cast<uint32_t>(aid_range) << WR_AID_RANGE_SHIFT) |
         (static_cast<uint32_t>(aid_threshold) << WR_AID_THRESHOLD_SHIFT);
}

void ChannelSettings::set_aid_word(uint32_t word) {
  aid_enable = (word & WR_AID_ENABLE) != 0;
  aid_range = static_cast<int>((word & WR_AID_RANGE_MASK) >> WR_AID_RANGE_SHIFT);
  aid_threshold = static_cast<int>((word & WR_AID_THRESHOLD_MASK) >> WR_AID_THRESHOLD_SHIFT);
}

const uint16_t kShadowOffsets[kSettingsWords] = {WR_CHAN_CFG, WR_CHAN_SEARCH, WR_CHAN_SYNC,
                                                 WR_CHAN_LOOP, WR_CHAN_AID, WR_CHAN_AID_FREQ};
const uint16_t kActiveOffsets[kSettingsWords] = {WR_CHAN_ACTIVE_CFG, WR_CHAN_ACTIVE_SEARCH, WR_CHAN_ACTIVE_SYNC,
                                                 WR_CHAN_ACTIVE_LOOP, WR_CHAN_ACTIVE_AID, WR_CHAN_ACTIVE_AID_FREQ};

void settings_words(const ChannelSettings& settings, uint32_t words[kSettingsWords]) {
  words[0] = settings.cfg_word();
  words[1] = settings.search_word();
  words[2] = settings.sync();
  words[3] = settings.loop_word();
  words[4] = settings.aid_word();
  words[5] = settings.aid_freq();
}

// Aided bins

int aided_centre_bin(uint32_t aid_frequency, int points) {
  // round(AID_FREQ x N / 2^28) with a half rounded up
  const auto word = static_cast<int64_t>(static_cast<int32_t>(aid_frequency));
  const int64_t scaled = word * points;
  return static_cast<int>((scaled + (int64_t{1} << 27)) >> 28);
}

int aided_half_width(int aid_range, int points) {
  int shift = 0;
  while ((points << shift) < 2048) ++shift;
  return aid_range >> shift;
}

bool carrier_in_aided_bins(const ChannelSettings& settings, int rate, double carrier_hz) {
  const int points = window_points(rate);
  const double bin = carrier_hz * points / 4000.0;
  const int centre = aided_centre_bin(settings.aid_frequency, points);
  return std::fabs(bin - centre) <= aided_half_width(settings.aid_range, points) + 1.0;
}

ChannelSettings ChannelSettings::from_words(uint32_t cfg, uint32_t search, uint32_t sync,
                                            uint32_t loop) {
  ChannelSettings settings;
  settings.enable = (cfg & WR_CFG_ENABLE) != 0;
  settings.rate = static_cast<int>((cfg & WR_CFG_RATE_MASK) >> WR_CFG_RATE_SHIFT);
  settings.timing_block = static_cast<int>((cfg & WR_CFG_TIMING_BLOCK_MASK) >> WR_CFG_TIMING_BLOCK_SHIFT);
  settings.tolerance = static_cast<int>((cfg & WR_CFG_TOLERANCE_MASK) >> WR_CFG_TOLERANCE_SHIFT);
  settings.length_limit = static_cast<int>((cfg & WR_CFG_LENGTH_LIMIT_MASK) >> WR_CFG_LENGTH_LIMIT_SHIFT);
  settings.search_range = static_cast<int>(search & WR_SEARCH_RANGE_MASK);
  settings.threshold = static_cast<int>((search & WR_SEARCH_THRESHOLD_MASK) >> WR_SEARCH_THRESHOLD_SHIFT);
  settings.sync_word = sync;
  settings.loop_kp = static_cast<int>((loop >> WR_LOOP_KP_SHIFT) & 0xF);
  settings.loop_ki = static_cast<int>((loop >> WR_LOOP_KI_SHIFT) & 0xF);
  settings.timing_gain = static_cast<int>((loop >> WR_LOOP_TIMING_GAIN_SHIFT) & 0xF);
  settings.lock_windows = static_cast<int>((loop >> WR_LOOP_LOCK_WINDOWS_SHIFT) & 0xF);
  settings.antenna = static_cast<int>((cfg & kCfgAntennaMask) >> kCfgAntennaShift);
  settings.combine_span = static_cast<int>((loop & kLoopCombineSpanMask) >> kLoopCombineSpanShift);
  return settings;
}

// Value that a plain RW register holds after a write of all its fields
uint32_t register_stored(uint16_t address, uint32_t written) {
  if (address == WR_CTRL) {
    const uint32_t power_log2 = (written & WR_CTRL_POWER_LOG2_MASK) >> WR_CTRL_POWER_LOG2_SHIFT;
    if (power_log2 < WR_CTRL_POWER_LOG2_MIN) {
      written = (written & ~WR_CTRL_POWER_LOG2_MASK) | (WR_CTRL_POWER_LOG2_MIN << WR_CTRL_POWER_LOG2_SHIFT);
    }
  }
  return written;
}

// Register map

std::vector<RegisterSpec> register_map() {
  std::vector<RegisterSpec> map = {
      {WR_ID, "ID", Access::kRo, WR_ID_VALUE, 0xFFFFFFFFu},
      {WR_CTRL, "CTRL", Access::kRw, WR_CTRL_RESET, 0x00001FF1u},
      {WR_GAIN_TARGET, "GAIN_TARGET", Access::kRw, WR_GAIN_TARGET_RESET, 0x0000FFFFu},
      {WR_POWER, "POWER", Access::kRo, 0, 0xFFFFFFFFu},
      {WR_GAIN, "GAIN", Access::kRo, 0x00000030u, 0x0000007Fu},
      {WR_IRQ_STATUS, "IRQ_STATUS", Access::kW1c, 0, WR_IRQ_RECORDS_MASK | kIrqEventsMask},
      {WR_IRQ_ENABLE, "IRQ_ENABLE", Access::kRw, 0, WR_IRQ_RECORDS_MASK | kIrqEventsMask},
      {WR_COMMIT_MASK, "COMMIT_MASK", Access::kRw, 0, 0xFFFFFFFFu},
      {WR_COMMIT, "COMMIT", Access::kWo, 0, 0x00000001u},
      {WR_EPOCH, "EPOCH", Access::kRo, 0, 0x0000FFFFu},
      {WR_MISSED_WINDOWS, "MISSED_WINDOWS", Access::kRo, 0, 0xFFFFFFFFu},
      {WR_OVERFLOWS, "OVERFLOWS", Access::kRo, 0, 0xFFFFFFFFu},
      {WR_LATE_RESULTS, "LATE_RESULTS", Access::kRo, 0, 0xFFFFFFFFu},
      {kRegPowerB, "POWER_B", Access::kRo, 0, 0xFFFFFFFFu},
      {kRegGainB, "GAIN_B", Access::kRo, WR_GAIN_B_RESET, 0x0000007Fu},
      {WR_TB_STEP_NS, "TB_STEP_NS", Access::kRw, WR_TB_STEP_NS_RESET, 0x000000FFu},
      {WR_TB_STEP_FRAC, "TB_STEP_FRAC", Access::kRw, WR_TB_STEP_FRAC_RESET, 0xFFFFFFFFu},
      {WR_TB_NOW_LO, "TB_NOW_LO", Access::kLive, 0, 0xFFFFFFFFu},
      {WR_TB_NOW_HI, "TB_NOW_HI", Access::kLive, 0, 0xFFFFFFFFu},
      {WR_TB_LOAD_LO, "TB_LOAD_LO", Access::kRw, 0, 0xFFFFFFFFu},
      {WR_TB_LOAD_HI, "TB_LOAD_HI", Access::kRw, 0, 0xFFFFFFFFu},
      {WR_TB_CTRL, "TB_CTRL", Access::kRw, 0, 0x00000001u},
      {WR_PPS_CAPTURE_LO, "PPS_CAPTURE_LO", Access::kRo, 0, 0xFFFFFFFFu},
      {WR_PPS_CAPTURE_HI, "PPS_CAPTURE_HI", Access::kRo, 0, 0xFFFFFFFFu},
      {kRegOverflowsB, "OVERFLOWS_B", Access::kRo, 0, 0xFFFFFFFFu},
      {kRegBSlips, "B_SLIPS", Access::kRo, 0, 0xFFFFFFFFu},
      {kRegBLossFrames, "B_LOSS_FRAMES", Access::kRw, kBLossFramesReset, 0x000000FFu},
      {kRegBStatus, "B_STATUS", Access::kRo, 0, 0x00000003u},
      {WR_NODE_CTRL, "NODE_CTRL", Access::kRw, WR_NODE_CTRL_RESET, WR_NODE_CTRL_UPDATE},
      {WR_MAX_AGE, "MAX_AGE", Access::kRw, 0, WR_MAX_AGE_MASK},
      {WR_NODE_LOAD, "NODE_LOAD", Access::kWo, 0, 0x00001FFFu},
      {WR_NODE_STATUS, "NODE_STATUS", Access::kRo, 0, WR_NODE_STATUS_FRESH | WR_NODE_STATUS_VALID},
      {WR_NODE_INDEX, "NODE_INDEX", Access::kRw, 0, 0x000000FFu},
      {WR_NODE_FREQ, "NODE_FREQ", Access::kWindow, 0, 0xFFFFFFFFu},
      {WR_NODE_TIME, "NODE_TIME", Access::kWindow, 0,
       WR_NODE_TIME_VALID | WR_NODE_TIME_FRESH | WR_NODE_TIME_MASK},
      {WR_NODE_WRITE, "NODE_WRITE", Access::kWo, 0, 0x000000FFu},
  };
  for (unsigned ring = 0; ring < WR_NUM_RINGS; ++ring) {
    const auto base = static_cast<uint16_t>(WR_RING_BASE(ring));
    const std::string prefix = "RING" + std::to_string(ring) + ".";
    const RegisterSpec ring_map[] = {
        {WR_RING_BASE_LO, "BASE_LO", Access::kRw, 0, 0xFFFFFF00u},
        {WR_RING_BASE_HI, "BASE_HI", Access::kRw, 0, 0xFFFFFFFFu},
        {WR_RING_SIZE, "SIZE", Access::kRw, 0, 0x0000000Fu},
        {WR_RING_APPLY, "APPLY", Access::kApply, 0, 0x00000001u},
        {WR_RING_PRODUCER, "PRODUCER", Access::kRo, 0, 0x0000FFFFu},
        {WR_RING_CONSUMER, "CONSUMER", Access::kRw, 0, 0x0000FFFFu},
        {WR_RING_STATUS, "STATUS", Access::kRo, 0, 0x0000000Fu},
        {WR_RING_RESTART, "RESTART", Access::kWo, 0, 0},
        {WR_RING_DROPS, "DROPS", Access::kRo, 0, 0xFFFFFFFFu},
        {WR_RING_ERROR_ADDR_LO, "ERROR_ADDR_LO", Access::kRo, 0, 0xFFFFFFFFu},
        {WR_RING_ERROR_ADDR_HI, "ERROR_ADDR_HI", Access::kRo, 0, 0xFFFFFFFFu},
        {WR_RING_COALESCE_COUNT, "COALESCE_COUNT", Access::kRw, 1, 0x0000FFFFu},
        {WR_RING_COALESCE_TIMEOUT, "COALESCE_TIMEOUT", Access::kRw, 0, 0xFFFFFFFFu},
        {WR_RING_LAST_PRODUCER, "LAST_PRODUCER", Access::kRo, 0, 0x0000FFFFu},
    };
    for (const RegisterSpec& spec : ring_map)
      map.push_back({static_cast<uint16_t>(base + spec.address), prefix + spec.name, spec.access,
                     spec.reset, spec.fields});
  }
  for (unsigned channel = 0; channel < WR_NUM_CHANNELS; ++channel) {
    const auto shadow = static_cast<uint16_t>(WR_CHAN_SHADOW(channel));
    const auto status = static_cast<uint16_t>(WR_CHAN_STATUS(channel));
    const std::string prefix = "CH" + std::to_string(channel) + ".";
    map.push_back({static_cast<uint16_t>(shadow + WR_CHAN_CFG), prefix + "CFG", Access::kRw,
                   WR_CFG_RESET, 0x03FF073Fu});
    map.push_back({static_cast<uint16_t>(shadow + WR_CHAN_SEARCH), prefix + "SEARCH", Access::kRw,
                   WR_SEARCH_RESET, 0xFFFF03FFu});
    map.push_back({static_cast<uint16_t>(shadow + WR_CHAN_SYNC), prefix + "SYNC", Access::kRw,
                   WR_SYNC_RESET, 0xFFFFFFFFu});
    map.push_back({static_cast<uint16_t>(shadow + WR_CHAN_LOOP), prefix + "LOOP", Access::kRw,
                   WR_LOOP_RESET, 0x0007FFFFu});
    map.push_back({static_cast<uint16_t>(shadow + WR_CHAN_AID), prefix + "AID", Access::kRw, WR_AID_RESET,
                   0xFFFF3F01u});
    map.push_back({static_cast<uint16_t>(shadow + WR_CHAN_AID_FREQ), prefix + "AID_FREQ", Access::kRw,
                   WR_AID_FREQ_RESET, 0xFFFFFFFFu});
    map.push_back({static_cast<uint16_t>(status + WR_CHAN_STATE), prefix + "STATE", Access::kRo, 0,
                   0xFFFF000Fu});
    map.push_back({static_cast<uint16_t>(status + WR_CHAN_ACTIVE_CFG), prefix + "ACTIVE_CFG",
                   Access::kRo, WR_CFG_RESET, 0x03FF073Fu});
    map.push_back({static_cast<uint16_t>(status + WR_CHAN_ACTIVE_SEARCH), prefix + "ACTIVE_SEARCH",
                   Access::kRo, WR_SEARCH_RESET, 0xFFFF03FFu});
    map.push_back({static_cast<uint16_t>(status + WR_CHAN_ACTIVE_SYNC), prefix + "ACTIVE_SYNC",
                   Access::kRo, WR_SYNC_RESET, 0xFFFFFFFFu});
    map.push_back({static_cast<uint16_t>(status + WR_CHAN_ACTIVE_LOOP), prefix + "ACTIVE_LOOP",
                   Access::kRo, WR_LOOP_RESET, 0x0007FFFFu});
    map.push_back({static_cast<uint16_t>(status + WR_CHAN_ACTIVE_AID), prefix + "ACTIVE_AID",
                   Access::kRo, WR_AID_RESET, 0xFFFF3F01u});
    map.push_back({static_cast<uint16_t>(status + WR_CHAN_ACTIVE_AID_FREQ), prefix + "ACTIVE_AID_FREQ",
                   Access::kRo, WR_AID_FREQ_RESET, 0xFFFFFFFFu});
  }
  return map;
}

bool register_mapped(uint16_t address) {
  static const std::vector<RegisterSpec> map = register_map();
  const uint16_t word = static_cast<uint16_t>(address & ~3u);
  for (const RegisterSpec& spec : map)
    if (spec.address == word) return true;
  return false;
}

bool register_is_status(uint16_t address) {
  return address >= WR_CHAN_STATUS(0) && address < WR_CHAN_STATUS(WR_NUM_CHANNELS);
}

// The status block, a read of NODE_FREQ and the writes of NODE_LOAD and NODE_WRITE take up to six.
// A COMMIT write is held until the channel control takes it, which behind an abort that waits for
// its record slot depends on the record port. The specification gives that wait no bound, so
// kCommitWaitLimit (100 us) only stops a COMMIT that never completes.
uint64_t register_wait_limit(uint16_t address, bool write) {
  const auto word = static_cast<uint16_t>(address & ~3u);
  if (register_is_status(word)) return 6;
  if (!write && word == WR_NODE_FREQ) return 6;
  if (write && (word == WR_NODE_LOAD || word == WR_NODE_WRITE)) return 6;
  if (write && word == WR_COMMIT) return kCommitWaitLimit;
  return 0;
}

// Timebase

double Timebase::value(uint64_t cycle) const {
  const Anchor* anchor = nullptr;
  for (const Anchor& candidate : anchors_)
    if (candidate.cycle <= cycle) anchor = &candidate;
  if (anchor == nullptr) return 0.0;
  return anchor->value + static_cast<double>(cycle - anchor->cycle) * anchor->step;
}

// Records

const char* status_name(int status) {
  static const char* names[] = {"DECODED", "CRC_ERROR", "HEADER", "NO_TIMING",
                                "NO_SYNC", "LOST_LOCK", "BUSY",   "ABORTED"};
  return status >= 0 && status < 8 ? names[status] : "RESERVED";
}

std::string Record::describe() const {
  return format("ring %d index %u: %s channel %d antenna %d epoch %u seq %u node %d length %d stamp %" PRIu64
                " freq %.2f Hz esn0 %.2f dB share %d flags %c%c%c exp %d peak %u floor %u",
                ring, index, status_name(status()), channel(), antenna(), epoch(), sequence(), node(), length(),
                stamp(), nco_hz(frequency()),
                esn0() ? 10.0 * std::log10(esn0() / 256.0) : -99.0, b_share(), inverted() ? 'I' : '-',
                in_progress() ? 'P' : '-', has_payload() ? 'D' : '-', exponent(), peak(),
                floor_level());
}

std::string Record::serialise() const {
  std::string text = format("%016" PRIx64 " %016" PRIx64 " %016" PRIx64 " %016" PRIx64 " ",
                            words[0], words[1], words[2], words[3]);
  for (uint8_t byte : payload) text += format("%02x", byte);
  if (payload.empty()) text += "-";
  return text;
}

bool Record::parse(const std::string& line, Record& record) {
  std::istringstream stream(line);
  std::string payload;
  for (uint64_t& word : record.words) {
    std::string field;
    if (!(stream >> field)) return false;
    word = std::stoull(field, nullptr, 16);
  }
  if (!(stream >> payload)) return false;
  record.payload.clear();
  if (payload != "-")
    for (size_t i = 0; i + 1 < payload.size(); i += 2)
      record.payload.push_back(static_cast<uint8_t>(std::stoul(payload.substr(i, 2), nullptr, 16)));
  return true;
}

// Scoreboard

void Scoreboard::add_burst(const BurstSpec& burst, bool enabled_channel) {
  ExpectedBurst expected;
  expected.spec = burst;
  expected.sync_end = BurstGenerator::sync_end_time(burst);
  expected.end = BurstGenerator::end_time(burst);
  expected.stamp_sample = static_cast<uint64_t>(std::ceil(expected.sync_end * kSampleRate)) - 1;
  expected.certain = enabled_channel;
  auto& list = bursts_[burst.channel];
  list.push_back(expected);
  std::stable_sort(list.begin(), list.end(), [](const ExpectedBurst& a, const ExpectedBurst& b) {
    return a.spec.start < b.spec.start;
  });
}

void Scoreboard::commit(int channel, double time, uint16_t epoch, bool abort, bool was_off, int antenna,
                        const ChannelSettings* settings) {
  ChannelAction action;
  if (settings) action.settings = *settings;
  action.time = time;
  action.abort = abort;
  action.epoch = epoch;
  action.stage = stage_;
  action.was_off = was_off;
  action.antenna = antenna;
  actions_[channel].push_back(action);
}

int Scoreboard::antenna_of(int channel, uint16_t epoch) const {
  int antenna = kAntennaA;
  for (const ChannelAction& action : actions_[channel])
    if (action.stage == stage_ && action.epoch == epoch) antenna = action.antenna;
  return antenna;
}

const ChannelSettings* Scoreboard::settings_of(int channel, uint16_t epoch) const {
  const ChannelSettings* settings = nullptr;
  for (const ChannelAction& action : actions_[channel])
    if (action.stage == stage_ && action.epoch == epoch) settings = &action.settings;
  return settings;
}

// The Aided flag only on a channel whose epoch has AID_ENABLE set, never on an ABORTED record,
// and on a decoded burst only with its carrier in the aided bins
void Scoreboard::check_aided(const Record& record, const ExpectedBurst* burst,
                             const std::function<void(const std::string&)>& fail) {
  if (burst && burst->aided == 1 && !record.aided()) fail("Aided flag clear, expected set");
  if (burst && burst->aided == 0 && record.aided()) fail("Aided flag set, expected clear");
  if (!record.aided()) return;
  ++aided_records_;
  if (record.status() == WR_RS_ABORTED) {
    fail("Aided flag set on an ABORTED record");
    return;
  }
  const ChannelSettings* settings = settings_of(record.channel(), record.epoch());
  if (!settings) {
    fail(format("Aided flag set under epoch %u, whose settings are not known", record.epoch()));
    return;
  }
  if (!settings->aid_enable) fail(format("Aided flag set under epoch %u, whose AID_ENABLE is clear", record.epoch()));
  if (burst && settings->aid_enable &&
      !carrier_in_aided_bins(*settings, burst->spec.rate, BurstGenerator::carrier_at(burst->spec, burst->spec.start)))
    fail(format("Aided flag set with the carrier %+.1f Hz outside the aided bins of AID_FREQ %.2f Hz and AID_RANGE %d",
                burst->spec.carrier_hz, nco_hz(settings->aid_frequency), settings->aid_range));
}

// A burst sent to fail or hidden by the quiet time whose header-only records are due at this time
ExpectedBurst* Scoreboard::failing_burst(int channel, double now) {
  for (ExpectedBurst& burst : bursts_[channel])
    if ((burst.fails || burst.hidden) && burst.stage == stage_ && now >= burst.spec.start &&
        now <= drain_end(burst.spec.rate, burst.end) + 0.05)
      return &burst;
  return nullptr;
}

void Scoreboard::reset() {
  ++stage_;
  for (int channel = 0; channel < kChannels; ++channel) {
    next_sequence_[channel] = 0;
    seen_[channel] = false;
  }
}

uint16_t Scoreboard::epoch_at(int channel, double time) const {
  int stage = 0;
  for (double reset_time : resets_)
    if (reset_time <= time) ++stage;
  uint16_t epoch = 0;
  for (const ChannelAction& action : actions_[channel]) {
    if (action.stage != stage) continue;
    const double adopted = action.abort || action.was_off ? action.time : action.time + kAdoptSeconds;
    if (adopted <= time) epoch = action.epoch;
  }
  return epoch;
}

bool Scoreboard::quiet_between(int channel, double from, double to) const {
  for (double time : disturbances_[channel])
    if (time >= from && time <= to) return false;
  for (double reset_time : resets_)
    if (reset_time >= from && reset_time <= to) return false;
  return true;
}

// A burst is surely being received only if nothing else touched its channel from
// a search window before it up to the action. A commit to a channel that was off
// adopts at once, so it only has to come before the burst. Actions are in the order
// they were made, and those made before this one in the same sample count too.
bool Scoreboard::alone(int channel, const ChannelAction& action, const ExpectedBurst& burst) const {
  const double window = std::max(0.12, window_points(burst.spec.rate) / 4000.0);
  for (const ChannelAction& other : actions_[channel]) {
    if (&other == &action) break;
    const double from = burst.spec.start - (other.was_off ? 0.0 : window);
    if (other.time > from && other.time <= action.time) return false;
  }
  return true;
}

// The rest of a burst cut by the last reset can still be on the air
bool Scoreboard::remains_on_air(int channel) const {
  for (const ExpectedBurst& burst : bursts_[channel])
    if (burst.straddles_reset && burst.stage + 1 == stage_) return true;
  return false;
}

// An abort that discarded the burst in progress before the end of its sync word, and
// whose ABORTED record came before this one. The channel searched again at once, so
// this record is of the rest of the burst.
const ChannelAction* Scoreboard::abort_before_sync(int channel, const ExpectedBurst& burst) const {
  const ChannelAction* found = nullptr;
  for (const ChannelAction& action : actions_[channel])
    if (action.abort && action.recorded && action.in_progress && action.stage == stage_ &&
        action.time > burst.spec.start && action.time <= burst.sync_end + kSyncMargin)
      found = &action;
  return found;
}

void Scoreboard::settle(double margin_before, double margin_after) {
  for (int channel = 0; channel < kChannels; ++channel) {
    for (ExpectedBurst& burst : bursts_[channel]) {
      if (!quiet_between(channel, burst.spec.start - margin_before, burst.end + margin_after))
        burst.certain = false;
      burst.stage = 0;
      for (double reset_time : resets_) {
        if (reset_time <= burst.spec.start) ++burst.stage;
        if (reset_time > burst.spec.start && reset_time < burst.end) burst.straddles_reset = true;
      }
    }
  }
}

void Scoreboard::check_decoded(const Record& record, ExpectedBurst& burst, bool strict, const ChannelAction* rest) {
  const BurstSpec& spec = burst.spec;
  const int channel = spec.channel;
  const std::string where =
      format("channel %d burst at %.6f s (node %u, %zu bytes, %.1f dB, %+.1f Hz, %+.1f ppm)", channel,
             spec.start, spec.frame.node, spec.frame.payload.size(), spec.esn0_db, spec.carrier_hz,
             spec.clock_ppm);
  auto fail = [&](const std::string& what) { error_(where + ": " + what + "; record " + record.describe()); };

  if (record.status() != WR_RS_DECODED) fail(format("status %s, expected DECODED", status_name(record.status())));
  if (record.node() != spec.frame.node) fail(format("node %d, expected %u", record.node(), spec.frame.node));
  if (record.length() != static_cast<int>(spec.frame.payload.size()))
    fail(format("length %d, expected %zu", record.length(), spec.frame.payload.size()));
  if (record.payload != spec.frame.payload) fail("payload differs");
  if (!record.has_payload() || record.in_progress()) fail("flags");

  // The rest of a burst that an abort discarded before its sync word carries the
  // abort's epoch, or that of a later commit made before the sync word
  if (rest) {
    bool allowed = false;
    for (const ChannelAction& action : actions_[channel])
      if (action.stage == rest->stage && action.time >= rest->time && action.time <= burst.sync_end + kSyncMargin &&
          action.epoch == record.epoch())
        allowed = true;
    if (!allowed)
      fail(format("epoch %u, expected %u, the epoch of the abort at %.6f s that discarded the start of the burst",
                  record.epoch(), rest->epoch, rest->time));
  } else if (strict) {
    const uint16_t expected = epoch_at(channel, spec.start);
    if (record.epoch() != expected) fail(format("epoch %u, expected %u", record.epoch(), expected));
  } else {
    // Epochs restart at a reset, so only the actions since the last reset before the burst count
    bool plausible = record.epoch() == epoch_at(channel, spec.start - 1.0);
    for (const ChannelAction& action : actions_[channel])
      if (action.stage == burst.stage && action.epoch == record.epoch() && action.time < burst.sync_end) plausible = true;
    uint16_t floor = 0;
    for (const ChannelAction& action : actions_[channel])
      if (action.stage == burst.stage && action.abort && action.time <= spec.start) floor = action.epoch;
    if (!plausible || static_cast<uint16_t>(record.epoch() - floor) > 0x8000u)
      fail(format("epoch %u was not active for the whole burst", record.epoch()));
  }

  // Stamp within 1/8 symbol
  if (stamp_of) {
    const double expected = stamp_of(burst.stamp_sample);
    const double tolerance = 1.0e9 / (8.0 * symbol_rate(spec.rate));
    const double error = static_cast<double>(record.stamp()) - expected;
    const double symbols = error * symbol_rate(spec.rate) * 1.0e-9;
    for (Accuracy* accuracy : {&accuracy_, &rate_accuracy_[spec.rate]}) {
      accuracy->stamp_square += symbols * symbols;
      accuracy->stamp_worst = std::max(accuracy->stamp_worst, std::fabs(symbols));
    }
    if (std::fabs(error) > tolerance)
      fail(format("stamp off by %.0f ns (expected %.0f, tolerance %.0f)", error, expected, tolerance));
  }

  // Frequency within 2 Hz plus 1 % of the symbol rate of the carrier at the end of the frame
  const double measured = nco_hz(record.frequency());
  const double truth = BurstGenerator::carrier_at(spec, burst.end);
  const double tolerance = 2.0 + 0.01 * symbol_rate(spec.rate);
  const double offset = measured - truth;
  for (Accuracy* accuracy : {&accuracy_, &rate_accuracy_[spec.rate]}) {
    ++accuracy->count;
    accuracy->frequency_square += offset * offset;
    accuracy->frequency_worst = std::max(accuracy->frequency_worst, std::fabs(offset));
  }
  if (std::fabs(offset) > tolerance)
    fail(format("frequency %.2f Hz, expected %.2f Hz at the end of the frame within %.2f Hz", measured, truth,
                tolerance));

  // Es/N0 against the true value of the antennas that the setting uses
  const int setting = antenna_acts_as(antenna_of(channel, record.epoch()));
  const LaneB lane_b = setting == kAntennaCombined && lane_b_of ? lane_b_of(burst) : LaneB::kAbsent;
  const double a_db = true_esn0_db(burst, kAntennaA);
  const double b_db = true_esn0_db(burst, kAntennaB);
  std::vector<double> truths;
  if (setting == kAntennaA) truths = {a_db};
  if (setting == kAntennaB) truths = {b_db};
  if (setting == kAntennaCombined) {
    if (lane_b != LaneB::kPresent) truths.push_back(a_db);
    if (lane_b != LaneB::kAbsent) truths.push_back(combined_esn0_db(a_db, b_db));
  }
  std::string missed;
  bool passed = false;
  double best = truths.front();
  const double reading = esn0_field_db(record.esn0());
  for (double truth : truths) {
    const std::string problem = esn0_problem(record, truth);
    if (problem.empty()) passed = true;
    if (!problem.empty() && missed.empty()) missed = problem;
    if (std::fabs(truth - reading) < std::fabs(best - reading)) best = truth;
  }
  record_esn0(record, spec.rate, best);
  if (!passed) fail(missed + (truths.size() > 1 ? " (lane B undecided, both truths tried)" : ""));
  check_antenna_fields(record, burst, fail);
  check_aided(record, &burst, fail);
}

// Density of the other bursts and interferers on an antenna within the burst's band, over the antenna's
// noise density, each weighted by the part of the burst that it overlaps
double Scoreboard::other_signals(const ExpectedBurst& burst, int antenna) const {
  const BurstSpec& spec = burst.spec;
  const double length = burst.end - spec.start;
  if (length <= 0.0) return 0.0;
  auto frequency_at = [](const BurstSpec& signal, double time) {
    return channel_centre(signal.channel) + BurstGenerator::carrier_at(signal, time);
  };

  // A burst's carrier symbols are a tone, and the rest counts as random data
  double sum = 0.0;
  for (int channel = 0; channel < kChannels; ++channel) {
    for (const ExpectedBurst& other : bursts_[channel]) {
      const BurstSpec& signal = other.spec;
      if (channel == spec.channel && signal.start == spec.start) continue;
      if (antenna == kAntennaA ? !signal.on_a : !signal.on_b) continue;
      const double data = BurstGenerator::boundary_time(signal, kCarrierSymbols);
      for (const bool modulated : {false, true}) {
        const double from = std::max(modulated ? data : signal.start, spec.start);
        const double to = std::min(modulated ? other.end : data, burst.end);
        if (to <= from) continue;
        const double middle = 0.5 * (from + to);
        const double level = antenna == kAntennaA ? signal.esn0_db : esn0_b_at(signal, middle);
        const double offset = frequency_at(signal, middle) - frequency_at(spec, middle);
        sum += (to - from) / length * in_band_ratio(level, signal.rate, modulated, offset, spec.rate);
      }
    }
  }

  for (const InterfererSpec& interferer : interferers_) {
    if (interferer.antenna != 2 && interferer.antenna != antenna) continue;
    const double from = std::max(interferer.start, spec.start);
    const double to = std::min(interferer.stop, burst.end);
    if (to <= from) continue;
    const double offset =
        channel_centre(interferer.channel) + interferer.offset_hz - frequency_at(spec, 0.5 * (from + to));
    sum += (to - from) / length *
           in_band_ratio(interferer.esn0_db, interferer.rate, interferer.modulated, offset, spec.rate);
  }
  return sum;
}

// An antenna's Es/N0 over its noise and the other signals in the burst's band
double Scoreboard::true_esn0_db(const ExpectedBurst& burst, int antenna) {
  const BurstSpec& spec = burst.spec;
  if (antenna == kAntennaA ? !spec.on_a : !spec.on_b) return -99.0;
  const double level = antenna == kAntennaA ? spec.esn0_db : esn0_b_mean_db(spec, burst.end);
  const double loss = 10.0 * std::log10(1.0 + other_signals(burst, antenna));
  if (loss > other_signals_worst_db_) {
    other_signals_worst_db_ = loss;
    other_signals_channel_ = spec.channel;
    other_signals_antenna_ = antenna;
  }
  return level - loss;
}

// Empty when the reading is within tolerance of a true Es/N0: 1.5 dB from 3 to 20 dB,
// and above 20 dB 1.5 dB of the true value or of the full scale, whichever is lower
std::string Scoreboard::esn0_problem(const Record& record, double truth_db) const {
  if (truth_db >= 3.0 && truth_db <= 20.0) {
    const double estimate = record.esn0() ? 10.0 * std::log10(record.esn0() / 256.0) : -99.0;
    if (std::fabs(estimate - truth_db) > 1.5)
      return format("Es/N0 %.2f dB, expected %.2f dB within 1.5 dB", estimate, truth_db);
  }
  if (truth_db > kEsn0StrongDb) {
    const double reading = esn0_field_db(record.esn0());
    if (!esn0_within(truth_db, reading))
      return format("Es/N0 %.2f dB (0x%04X), expected %.2f dB within %.1f dB", reading, record.esn0(),
                    esn0_expected_db(truth_db), kEsn0ToleranceDb);
  }
  return "";
}

void Scoreboard::record_esn0(const Record& record, int rate, double truth_db) {
  if (truth_db >= 3.0 && truth_db <= 20.0) {
    const double estimate = record.esn0() ? 10.0 * std::log10(record.esn0() / 256.0) : -99.0;
    const double difference = estimate - truth_db;
    for (Accuracy* accuracy : {&accuracy_, &rate_accuracy_[rate]}) {
      ++accuracy->esn0_count;
      accuracy->esn0_sum += difference;
      accuracy->esn0_square += difference * difference;
      accuracy->esn0_worst = std::max(accuracy->esn0_worst, std::fabs(difference));
    }
  }
  if (truth_db > kEsn0StrongDb) {
    const double reading = esn0_field_db(record.esn0());
    const double expected = esn0_expected_db(truth_db);
    for (Accuracy* accuracy : {&accuracy_, &rate_accuracy_[rate]}) {
      ++accuracy->strong_count;
      if (record.esn0() == 0xFFFF) ++accuracy->strong_saturated;
      accuracy->strong_lowest = std::min(accuracy->strong_lowest, reading);
      accuracy->strong_worst = std::max(accuracy->strong_worst, std::fabs(reading - expected));
    }
  }
}

// B share by setting, and the search fields of a combined record in floor units
void Scoreboard::check_antenna_fields(const Record& record, const ExpectedBurst& burst,
                                      const std::function<void(const std::string&)>& fail) {
  const BurstSpec& spec = burst.spec;
  const int setting = antenna_acts_as(antenna_of(spec.channel, record.epoch()));
  if (setting == kAntennaA && record.b_share() != 0) fail(format("B share %d in an A record, expected 0", record.b_share()));
  if (setting == kAntennaB && record.b_share() != 255)
    fail(format("B share %d in a B record, expected 255", record.b_share()));
  if (setting != kAntennaCombined) return;

  ++combined_checked_;
  const LaneB lane_b = lane_b_of ? lane_b_of(burst) : LaneB::kAbsent;
  const double a_db = true_esn0_db(burst, kAntennaA);
  const double b_db = true_esn0_db(burst, kAntennaB);
  if (lane_b == LaneB::kAbsent) ++combined_absent_;
  if (lane_b == LaneB::kAbsent && record.b_share() != 0)
    fail(format("B share %d with lane B absent at the end of the frame, expected 0", record.b_share()));
  if (lane_b == LaneB::kPresent && a_db >= 3.0 && b_db >= 3.0) {
    const double a = std::pow(10.0, a_db / 10.0);
    const double b = std::pow(10.0, b_db / 10.0);
    const double expected = 256.0 * b / (a + b);
    const double error = record.b_share() - std::min(255.0, expected);
    ++shares_checked_;
    share_worst_ = std::max(share_worst_, std::fabs(error));
    if (std::fabs(error) > 32.0)
      fail(format("B share %d, expected %.1f within 32 (A %.1f dB, B %.1f dB over the burst)", record.b_share(), expected,
                  a_db, b_db));
  }

  // Peak and floor of a combined record count 4,096 for each antenna's own floor, within 3, so
  // the floor of the search range is at most that of two weighted antennas
  if (record.exponent() != 0) fail(format("exponent %d in a combined record, expected 0", record.exponent()));
  if (record.floor_level() == 0 || record.floor_level() > 2 * 4096 + 3)
    fail(format("floor %u in a combined record, expected 1 to 8,195 floor units", record.floor_level()));
  if (record.peak() < record.floor_level())
    fail(format("peak %u below the floor %u in a combined record", record.peak(), record.floor_level()));
}

void Scoreboard::observe(const Record& record, double now) {
  const int channel = record.channel();
  records_[channel].push_back(record);
  auto fail = [&](const std::string& what) { error_(what + "; record " + record.describe()); };

  if (!record.valid()) fail("valid bit clear");
  if (!record.reserved_clear()) fail("reserved bits set");
  if (ring_of(channel) != record.ring) fail(format("record of channel %d in ring %d", channel, record.ring));
  const int antenna = antenna_of(channel, record.epoch());
  if (record.antenna() != antenna)
    fail(format("ANTENNA %d, expected %d, the setting of epoch %u", record.antenna(), antenna, record.epoch()));
  const bool never_complete = record.status() == WR_RS_NO_TIMING || record.status() == WR_RS_NO_SYNC ||
                              record.status() == WR_RS_LOST_LOCK || record.status() == WR_RS_BUSY;
  if (never_complete && record.b_share() != 0) fail(format("B share %d in a record whose frame was never complete", record.b_share()));
  const bool payload_status = record.status() == WR_RS_DECODED || record.status() == WR_RS_CRC_ERROR;
  if (record.has_payload() != payload_status) fail("has-payload flag does not match the status");

  // Sequence numbers count every record of the channel
  const uint16_t expected_sequence = static_cast<uint16_t>(next_sequence_[channel]);
  uint16_t lost = 0;
  if (record.sequence() != expected_sequence) {
    const uint16_t gap = static_cast<uint16_t>(record.sequence() - expected_sequence);
    const int ring = ring_of(channel);
    if (gap < 0x8000u && gaps_seen_[ring] + gap <= gaps_allowed_[ring]) {
      gaps_seen_[ring] += gap;
      lost = gap;
    } else {
      fail(format("sequence number %u, expected %u", record.sequence(), expected_sequence));
    }
  }
  next_sequence_[channel] = record.sequence() + 1;

  switch (record.status()) {
    case WR_RS_DECODED:
    case WR_RS_CRC_ERROR: {
      for (ExpectedBurst& burst : bursts_[channel]) {
        const bool after_reset = burst.straddles_reset && burst.stage + 1 == stage_;
        if (burst.matched || burst.fails || (burst.stage != stage_ && !after_reset)) continue;
        if (burst.spec.frame.payload == record.payload && burst.spec.frame.node == record.node()) {
          if (burst.hidden) {
            fail(format("burst at %.6f s decoded, but its preamble lies in the aided quiet time of its channel",
                        burst.spec.start));
            burst.matched = true;
            return;
          }
          burst.matched = true;
          burst.decoded = true;
          ++decoded_;
          if (after_reset) {
            ++decoded_after_reset_;
            note_(format("channel %d burst at %.6f s, cut by a reset, decoded from its rest", channel, burst.spec.start));
          }
          const ChannelAction* rest = abort_before_sync(channel, burst);
          if (rest) {
            ++decoded_after_abort_;
            note_(format("channel %d burst at %.6f s, aborted at %.6f s before its sync word, decoded from its rest "
                         "under epoch %u",
                         channel, burst.spec.start, rest->time, record.epoch()));
          }
          check_decoded(record, burst, burst.certain, rest);

          // An abort after the sync word ends the burst or finds its record written, so
          // no record of the burst follows the ABORTED one
          for (const ChannelAction& action : actions_[channel])
            if (action.abort && action.recorded && action.stage == stage_ &&
                action.time > burst.sync_end + kSyncMargin && action.time < drain_end(burst.spec.rate, burst.end))
              fail(format("decoded record after the ABORTED record of the abort at %.6f s inside the burst",
                          action.time));
          return;
        }
        if (burst.certain && !burst.dropped && !burst.hidden && burst.end < now) {
          error_(format("channel %d burst at %.6f s (node %u) has no record before a later one",
                        channel, burst.spec.start, burst.spec.frame.node));
          burst.matched = true;
          ++missed_;
        }
      }
      fail("decoded record matches no burst sent on its channel");
      return;
    }
    case WR_RS_ABORTED: {
      for (ChannelAction& action : actions_[channel]) {
        if (action.matched || !action.abort || action.stage != stage_) continue;
        action.matched = true;

        // Records dropped on the way (counted drops) belong to the oldest aborts
        if (lost > 0) {
          --lost;
          ++lost_aborts_[ring_of(channel)];
          continue;
        }
        ++aborted_;
        if (record.node() != 0 || record.length() != 0 || record.has_payload())
          fail("aborted record carries a header or payload");
        check_aided(record, nullptr, fail);

        // The aborted record carries the epoch that the abort ended. It is known when
        // the action before it was an abort, which adopts at once, or a commit that had
        // time to adopt with no burst that could have held it back. Actions are taken in
        // the order they were made, because COMMIT writes a few cycles apart share one
        // sample time.
        const ChannelAction* first = nullptr;
        const ChannelAction* previous = nullptr;
        bool stayed_off = true;
        for (const ChannelAction& other : actions_[channel]) {
          if (&other == &action) break;
          if (other.stage != action.stage) continue;
          if (!first) first = &other;
          previous = &other;
          stayed_off = stayed_off && (&other != first || other.was_off) && !other.settings.enable;
        }

        // A channel that every action so far left OFF has adopted each of them at once
        const bool at_once = previous && (previous->abort || stayed_off);
        bool settled = true;
        if (previous && !at_once && !(previous == first && previous->was_off)) {
          // Whether a channel was off is only known for its first commit
          if (previous->was_off || action.time - previous->time < 2.0 * kAdoptSeconds) settled = false;
          for (const ExpectedBurst& burst : bursts_[channel])
            if (burst.spec.start - 0.12 < action.time && burst.end + 0.01 > previous->time) settled = false;
        }
        const uint16_t before = at_once ? previous->epoch : epoch_at(channel, action.time - 1.0e-6);
        if (settled && record.epoch() != before)
          fail(format("aborted record epoch %u, expected %u", record.epoch(), before));

        // In progress when the abort fell well inside a burst, clear when far from any
        action.recorded = true;
        action.in_progress = record.in_progress();
        bool inside = false;
        bool near = false;
        for (const ExpectedBurst& burst : bursts_[channel]) {
          if (action.time > burst.sync_end + 0.002 && action.time < burst.end - 0.002 && alone(channel, action, burst))
            inside = true;
          if (action.time > burst.spec.start - 0.02 && action.time < burst.end + 0.02) near = true;
        }
        if (inside && !record.in_progress()) fail("abort inside a burst without the in-progress flag");

        // An abort in the sample of the abort before it finds the channel searching afresh
        if (previous && previous->abort && previous->time == action.time && record.in_progress())
          fail("abort right after another abort with the in-progress flag");
        if (!near && record.in_progress()) fail("abort outside any burst with the in-progress flag");
        return;
      }
      fail("aborted record without an abort");
      return;
    }
    default:
      check_aided(record, nullptr, fail);
      if (ExpectedBurst* burst = failing_burst(channel, now)) {
        // The data of a hidden burst can still pass the aided test once the quiet time ends
        if (burst->hidden) {
          note_(format("header-only record during the hidden burst at %.6f s: ", burst->spec.start) + record.describe());
          return;
        }
        if (record.status() != WR_RS_NO_TIMING && record.status() != WR_RS_NO_SYNC)
          fail(format("%s record for the burst at %.6f s, expected NO_TIMING or NO_SYNC", status_name(record.status()),
                      burst->spec.start));
        if (++burst->failure_records > 1)
          fail(format("record %d of the burst at %.6f s sent to fail, expected exactly one", burst->failure_records,
                      burst->spec.start));
        return;
      }
      ++spurious_;
      if (spurious_allowed_ || disturbed(channel) || remains_on_air(channel)) {
        note_(format("header-only record on channel %d: ", channel) + record.describe());
      } else {
        fail("record for no burst");
      }
  }
}

void Scoreboard::finish(double now, bool final_stage) {
  // An abort between a burst's sync word and the end of its DRAIN either finds the
  // burst's record written, or discards it and sets In progress, never both or neither.
  // The end of DRAIN is taken late by the chain's delay.
  for (int channel = 0; channel < kChannels; ++channel) {
    for (ChannelAction& action : actions_[channel]) {
      if (!action.abort || !action.recorded || action.stage != stage_) continue;
      for (const ExpectedBurst& burst : bursts_[channel]) {
        if (burst.stage != stage_ || action.time <= burst.sync_end) continue;
        if (action.time >= drain_end(burst.spec.rate, burst.end) || !alone(channel, action, burst)) continue;
        const bool decoded = burst.matched && burst.decoded;
        if (decoded && action.in_progress)
          error_(format("channel %d abort at %.6f s: the burst has a decoded record and the abort is in progress",
                        channel, action.time));
        if (!decoded && !action.in_progress)
          error_(format("channel %d abort at %.6f s: the burst has neither a decoded record nor an in-progress abort",
                        channel, action.time));
      }
      action.recorded = false;
    }
  }

  for (int channel = 0; channel < kChannels; ++channel) {
    for (ExpectedBurst& burst : bursts_[channel]) {
      if (burst.fails && !burst.matched && burst.stage == stage_ && drain_end(burst.spec.rate, burst.end) + 0.05 < now) {
        burst.matched = true;
        ++failed_bursts_;
        if (burst.failure_records != 1)
          error_(format("channel %d burst at %.6f s sent to fail got %d NO_TIMING or NO_SYNC records, expected exactly one",
                        channel, burst.spec.start, burst.failure_records));
      }
      // A burst that the case expects aided must be decoded even near a commit, which loads its channel
      const bool required = burst.certain || burst.aided == 1;
      if (burst.matched || burst.fails || burst.hidden || burst.dropped || burst.stage != stage_ || !required) continue;
      if (burst.end + 0.05 > now) continue;
      burst.matched = true;
      ++missed_;
      error_(format("channel %d burst at %.6f s (node %u, %zu bytes, %.1f dB, %+.1f Hz, %+.1f ppm) got no record",
                    channel, burst.spec.start, burst.spec.frame.node, burst.spec.frame.payload.size(),
                    burst.spec.esn0_db, burst.spec.carrier_hz, burst.spec.clock_ppm));
    }
    for (ChannelAction& action : actions_[channel]) {
      if (action.matched || !action.abort || action.stage != stage_) continue;
      if (!final_stage && action.time > now - 0.01) continue;
      action.matched = true;
      const int ring = ring_of(channel);
      if (gaps_allowed_[ring] > lost_aborts_[ring]) {
        ++lost_aborts_[ring];
        continue;
      }
      error_(format("abort of channel %d at %.6f s got no ABORTED record", channel, action.time));
    }
  }
}

// Pairing model

void PairingModel::reset() {
  enabled_ = false;
  started_ = false;
  lost_ = false;
  consecutive_ = 0;
  consecutive_unsure_ = false;
  loss_frames_ = static_cast<int>(kBLossFramesReset);
  slips_certain_ = 0;
  slips_possible_ = 0;
  a_count_ = 0;
  a_cycles_.clear();
  b_cycles_.clear();
  b_lead_.clear();
  frames_.clear();
  next_frame_ = 0;
}

void PairingModel::note(uint64_t cycle, double air, const std::string& what) {
  changes_.push_back({cycle, air, what});
  last_change_ = cycle;
}

void PairingModel::set_enable(uint64_t cycle, double air, bool enable) {
  advance(cycle);
  if (enable == enabled_) return;

  // Frames still inside their wait may or may not count
  for (size_t n = next_frame_; n < frames_.size(); ++n) {
    if (!enabled_ || !started_) continue;
    if (judge(frames_[n]) != Verdict::kKept) ++slips_possible_;
    presence_.push_back({frames_[n].air, LaneB::kUnsure});
  }
  next_frame_ = frames_.size();
  enabled_ = enable;
  started_ = false;
  lost_ = false;
  consecutive_ = 0;
  consecutive_unsure_ = false;
  enable_cycle_ = cycle;
  note(cycle, air, enable ? "B_ENABLE set" : "B_ENABLE cleared");
}

void PairingModel::a_sample(uint64_t cycle, double air) {
  a_cycles_[a_count_] = cycle;
  if (a_count_ % kFrameSamples == kFrameSamples - 1) frames_.push_back({a_count_ + 1 - kFrameSamples, cycle, air});
  ++a_count_;
  last_a_cycle_ = cycle;
  advance(cycle);
}

void PairingModel::b_sample(uint64_t index, uint64_t cycle) {
  advance(cycle);
  if (!enabled_) return;

  // A start pairs with the A sample of the same cycle, or with the next one
  if (!started_) {
    const uint64_t count = a_count_ > 0 && last_a_cycle_ == cycle ? a_count_ - 1 : a_count_;
    offset_ = static_cast<int64_t>(count) - static_cast<int64_t>(index);
    started_ = true;
    lost_ = false;
    consecutive_ = 0;
    consecutive_unsure_ = false;
    start_count_ = count;
    start_unsure_ = cycle < enable_cycle_ + 64;
    ++starts_;
    note(cycle, 0.0, format("B started with its sample %" PRIu64 " paired with A's sample %" PRIu64 " since reset", index,
                            count));
  }
  const int64_t key = static_cast<int64_t>(index) + offset_;
  if (key < 0) return;
  b_cycles_[static_cast<uint64_t>(key)] = cycle;
  b_lead_[static_cast<uint64_t>(key)] = key - (static_cast<int64_t>(a_count_) - 1);
}

PairingModel::Verdict PairingModel::judge(const Frame& frame) const {
  Verdict verdict = Verdict::kKept;
  auto worse = [&verdict](Verdict next) {
    if (next == Verdict::kSlip || (next == Verdict::kUnsure && verdict == Verdict::kKept)) verdict = next;
  };
  if (start_count_ > frame.first || (start_unsure_ && start_count_ + kFrameSamples > frame.first)) worse(Verdict::kUnsure);
  for (uint64_t count = std::max(frame.first, start_count_); count < frame.first + kFrameSamples; ++count) {
    const auto arrival = b_cycles_.find(count);
    if (arrival == b_cycles_.end()) {
      worse(Verdict::kSlip);
      continue;
    }
    const int64_t lead = b_lead_.at(count);
    if (lead > kLeadSamples + 1) worse(Verdict::kSlip);
    if (lead >= kLeadSamples - 1 && lead <= kLeadSamples + 1) worse(Verdict::kUnsure);
    if (arrival->second <= frame.end_cycle) continue;
    const uint64_t late = arrival->second - frame.end_cycle;
    if (late > kWaitCycles + kUnsureCycles) worse(Verdict::kSlip);
    else if (late + kUnsureCycles >= kWaitCycles) worse(Verdict::kUnsure);
  }
  return verdict;
}

void PairingModel::decide(const Frame& frame) {
  const uint64_t cycle = frame.end_cycle + kWaitCycles;
  if (!enabled_ || !started_ || frame.first + kFrameSamples <= start_count_) {
    presence_.push_back({frame.air, LaneB::kAbsent});
    return;
  }
  const Verdict verdict = judge(frame);
  if (verdict == Verdict::kKept) {
    consecutive_ = 0;
    consecutive_unsure_ = false;
    presence_.push_back({frame.air, LaneB::kPresent});
    return;
  }
  ++slips_possible_;
  if (verdict == Verdict::kSlip) ++slips_certain_;
  if (verdict == Verdict::kUnsure) consecutive_unsure_ = true;
  ++consecutive_;
  presence_.push_back({frame.air, verdict == Verdict::kSlip ? LaneB::kAbsent : LaneB::kUnsure});
  note(cycle, frame.air,
       format("%s slip of the frame at A's sample %" PRIu64 " (%d in a row)", verdict == Verdict::kSlip ? "a" : "a possible",
              frame.first, consecutive_));
  if (consecutive_ >= loss_frames_) {
    unsure_loss_ = unsure_loss_ || consecutive_unsure_;
    started_ = false;
    lost_ = true;
    consecutive_ = 0;
    ++losses_;
    note(cycle, frame.air, "B declared lost");
  }
}

void PairingModel::advance(uint64_t cycle) {
  while (next_frame_ < frames_.size() &&
         frames_[next_frame_].end_cycle + kWaitCycles + kUnsureCycles < cycle) {
    const Frame frame = frames_[next_frame_++];
    decide(frame);
    a_cycles_.erase(a_cycles_.begin(), a_cycles_.lower_bound(frame.first));
    b_cycles_.erase(b_cycles_.begin(), b_cycles_.lower_bound(frame.first));
    b_lead_.erase(b_lead_.begin(), b_lead_.lower_bound(frame.first));
  }
  if (next_frame_ > 4096) {
    frames_.erase(frames_.begin(), frames_.begin() + static_cast<std::ptrdiff_t>(next_frame_));
    next_frame_ = 0;
  }
}

bool PairingModel::settled(uint64_t cycle) const {
  return cycle > last_change_ + 4000 && (lost_ || consecutive_ == 0);
}

LaneB PairingModel::lane_over(double from, double to) const {
  auto first = std::lower_bound(presence_.begin(), presence_.end(), std::make_pair(from, LaneB::kAbsent),
                                [](const std::pair<double, LaneB>& a, const std::pair<double, LaneB>& b) {
                                  return a.first < b.first;
                                });
  bool present = false;
  bool absent = false;
  bool any = false;
  for (auto it = first; it != presence_.end() && it->first <= to; ++it) {
    any = true;
    if (it->second != LaneB::kAbsent) present = present || it->second == LaneB::kPresent;
    if (it->second == LaneB::kUnsure) present = absent = true;
    if (it->second == LaneB::kAbsent) absent = true;
  }
  if (!any || (present && absent)) return LaneB::kUnsure;
  return present ? LaneB::kPresent : LaneB::kAbsent;
}

}  // namespace wr
