// Tracking-lane test

#include <algorithm>
#include <array>
#include <chrono>
#include <deque>
#include <memory>
#include <numeric>
#include <string>
#include <vector>

#include "../tsrch/fft_shift_model.h"
#include "Vtb_lane.h"
#include "lane_bench.h"
#include "lane_env.h"
#include "wr_esn0.h"

using namespace lane;

namespace {

constexpr int kSlotCycles = 34;
constexpr int kResetCycles = 20;
constexpr uint32_t kSyncWord = 0x1ACFFC1Du;
constexpr int kTolerance = 4;
constexpr int kNoSyncSymbols = 128;
constexpr int kAntennaCombined = 2;
constexpr double kSearchTapRate = 4000.0;
constexpr int kSearchRange = 0x300;  // the reset SEARCH_RANGE, +/-1.5 kHz
constexpr int kWindowIndex = 6;      // the detecting window follows six of settling

// Theory and targets
constexpr double kBerEsn0Db = 7.8;
constexpr double kBerTarget = 1e-3;
constexpr long kBerSymbols = 50000;
constexpr double kR1Esn0Db = 3.0;
constexpr double kR1Target = 0.95;
constexpr int kEarlySymbols = 4;
constexpr double kEsn0Tolerance = 1.5;
constexpr double kSpreadFactor = 3.0;
constexpr int kShareTolerance = 32;
constexpr int kInvertedRun = 8;  // wrong decisions in a row that mark an inverted stretch

// Recommended channel settings
constexpr int kLoopKp = 5;
constexpr int kLoopKi = 9;
constexpr int kTimingGain = 4;
constexpr int kLockWindows = 4;

// Gain against the burst start from a time on, in ms after the profile's start
struct PlanStep {
  double ms = 0.0;
  int steps = 0;
};

// One burst to run on a channel
struct Job {
  int rate = 5;
  int timing_block = 3;
  double window_end = 32.0;  // detecting window's end, in burst symbols
  double esn0_db = 7.8;
  int payload = 8;
  bool full_frame = true;
  bool fade = false;
  double fade_symbol = 0.0;
  bool carrier_probe = false;
  int profile = 0;               // AGC profile, kNoSteps for none
  double profile_symbol = 0.0;   // burst symbol of its first step
  std::vector<PlanStep> plan;    // the profile's gain steps
  double profile_turn = 0.0;     // burst symbol of the step furthest from the start gain
  double profile_end = 0.0;      // burst symbol of the last step
  double noise_min = 60.0;       // lowest tap noise, steps RMS
  double noise_max = 3000.0;     // highest tap noise, steps RMS
  int cell = 0;

  // Antenna B of a combined channel
  bool combined = false;
  double esn0_b_db = 0.0;
  bool b_signal = true;          // false for noise only
  bool b_absent = false;         // lane1_valid clear, with B's samples still on lane 1
  double b_level_db = 0.0;       // B's tap noise against A's
  double b_phase = -1.0;         // B's carrier phase against A's in cycles, random when negative
  double b_turn_hz = 0.0;        // B's phase turning against A's
  bool b_turn_through = false;   // turn from 90 to 270 degrees over the frame
  double b_fall_db = 0.0;        // B's signal falls by this much over the burst
  bool wide_carrier = false;     // search NCO word anywhere in +/-1.5 kHz
};

// AGC profiles: one 0.5 dB step per 1 ms power block
enum Profile { kNoSteps, kUpSix, kDownSix, kDipTwenty, kProfiles };
const char* const kProfileNames[kProfiles] = {"no steps", "+6 dB", "-6 dB",
                                              "-20 dB and back"};

inline std::vector<int> profile_steps(int profile) {
  std::vector<int> steps;
  const int count = profile == kDipTwenty ? 40 : profile == kNoSteps ? 0 : 12;
  const int sign = profile == kUpSix ? 1 : -1;
  for (int k = 1; k <= count; ++k) {
    steps.push_back(sign * k);
  }
  if (profile == kDipTwenty) {
    for (int k = count - 1; k >= 0; --k) {
      steps.push_back(-k);
    }
  }
  return steps;
}

// Symbols per 1 ms step
inline double step_symbols(int rate) { return symbol_rate(rate) / 1000.0; }

// Tracking tap sample in ms, and in channelizer frames
inline double sample_ms(int rate) { return 1000.0 / (kSamplesPerSymbol * symbol_rate(rate)); }
inline int sample_frames(int rate) { return 1 << (7 - std::min(rate, 5)); }

// Frames from the ingress gain to the centre of a tracking sample, as the DDC counts them
constexpr int kGainReset = 48;
constexpr int kHistoryDelay[6] = {497, 305, 209, 161, 41, 21};
constexpr int kHistoryFrames = 512;

// Larger AGC changes: the attack's 16 steps a power block after a 24 dB rise, held and then
// released one step a block, and 17 to 48 steps within a quarter of a tracking sample
enum AttackProfile { kAttackNone, kAttackBlocks, kAttackSample, kAttackProfiles };
const char* const kAttackNames[kAttackProfiles] = {"no steps", "24 dB attack in 1 ms blocks",
                                                   "17 to 48 steps in one sample"};

// AGC steps with short power blocks, one change a block except in the attack
enum ShortProfile { kShortNone, kShortUp, kShortDip, kShortAttack, kShortProfiles };
const char* const kShortNames[kShortProfiles] = {"no steps", "+6 dB a step a block",
                                                 "-20 dB and back a step a block",
                                                 "24 dB attack and release"};

// Attack by 16 steps a block down to -48, hold, then one step up a block
inline std::vector<PlanStep> attack_plan(double block_ms, int hold_blocks) {
  std::vector<PlanStep> plan;
  for (int k = 1; k <= 3; ++k) {
    plan.push_back({(k - 1) * block_ms, -16 * k});
  }
  for (int k = 1; k <= 48; ++k) {
    plan.push_back({(2 + hold_blocks + k) * block_ms, -48 + k});
  }
  return plan;
}

// One step a block to the given level and, for a dip, back
inline std::vector<PlanStep> walk_plan(double block_ms, int level, bool back) {
  std::vector<PlanStep> plan;
  const int sign = level > 0 ? 1 : -1;
  const int count = std::abs(level);
  for (int k = 1; k <= count; ++k) {
    plan.push_back({(k - 1) * block_ms, sign * k});
  }
  for (int k = count - 1; back && k >= 0; --k) {
    plan.push_back({(2 * count - 1 - k) * block_ms, sign * k});
  }
  return plan;
}

// Stretches of a frame against its AGC profile: before the first step, stepping away from the
// start gain, stepping back, the 32 symbols after the last step, and the rest
enum Stretch { kBefore, kStepAway, kStepBack, kSettle, kAfter, kStretches };
const char* const kStretchNames[kStretches] = {"before", "stepping away", "stepping back",
                                               "32 after", "later"};
constexpr double kSettleSymbols = 32.0;

enum class Outcome { kPending, kDecoded, kNoTiming, kLate, kNoSync, kWrongSync, kLostLock };

struct Channel {
  bool busy = false;
  int state = kSearch;
  bool first = true;
  uint32_t epoch = 0;
  int search_slots = 0;
  Job job;
  Generator generator;
  Generator generator_b;
  std::vector<uint8_t> coded;
  uint64_t stream = 0;
  uint64_t burst_sample = 0;
  int timing_offset = 0;
  double track_symbol = 0.0;
  int track_count = 0;
  Correlator correlator;
  int polarity = 0;
  int frame_index = 0;
  int errors = 0;
  int first_error = -1;
  int last_error = -1;
  std::array<long, kStretches> stretch_symbols{};
  std::array<long, kStretches> stretch_errors{};
  int locked = 0;
  int unlocked_after_fade = 0;
  double lol_symbol = -1.0;
  double esn0_sum = 0.0;
  int esn0_count = 0;
  double word_error_sum = 0.0;
  double last_esn0 = 0.0;
  double last_word_hz = 0.0;
  double true_word = 0.0;
  Outcome outcome = Outcome::kPending;

  // Combined channels: search word, lane shifts, B's gain code and the truth at the frame end
  uint32_t nco = 0;
  int lane_shift[2] = {0, 0};
  int b_gain_offset = 0;
  int last_share = 0;
  int error_run = 0;
  int longest_run = 0;
  double true_esn0 = 0.0;
  double true_share = 0.0;

  // Gain history: frames announced so far, and the frame of the job's first sample
  bool started = false;
  uint32_t frame_next = 0;
  uint32_t frame_base = 0;
  uint64_t sample_base = 0;
  int announced_gain = kGainReset;
  std::deque<uint32_t> change_frames;
  int most_changes = 0;
  int last_gain = -1;
  int largest_change = 0;
};

struct Tally {
  int bursts = 0;
  int good = 0;
  int no_timing = 0;
  int late = 0;
  int no_sync = 0;
  int wrong = 0;
  int lost = 0;
};

class LaneTest {
 public:
  LaneTest(VerilatedContext* context, Vtb_lane* top, Bench& bench)
      : context_(context), top_(top), bench_(bench), random_(bench.seed()) {
    for (int c = 0; c < kChannels; ++c) {
      channels_[c].nco = nco_word(c);
    }
  }

  int run(const std::string& mode) {
    const auto start = std::chrono::steady_clock::now();
    tap_filter_ = plusarg(context_, "ddc", 0) != 0;
    combine_span_ = int(plusarg(context_, "span", 0));
    if (tap_filter_) {
      bench_.progress("bursts pass through the DDC's halfbands before the tap");
    }
    reset();

    // Run the measurement that +mode names: ber, r1, r1_late, lock, estimates, strong or gain
    if (mode == "ber") {
      run_ber();
    } else if (mode == "r1") {
      run_r1();
    } else if (mode == "r1_late") {
      run_r1_late();
    } else if (mode == "lock") {
      run_lock();
    } else if (mode == "estimates") {
      run_estimates();
    } else if (mode == "estimates_short") {
      run_estimates_short();
    } else if (mode == "strong") {
      run_strong();
    } else if (mode == "gain") {
      run_gain();
    } else if (mode == "combined_ber") {
      run_combined_ber();
    } else if (mode == "combined_dead") {
      run_combined_dead();
    } else if (mode == "combined_fading") {
      run_combined_fading();
    } else if (mode == "combined_antiphase") {
      run_combined_antiphase();
    } else if (mode == "combined_esn0") {
      run_combined_esn0();
    } else if (mode == "combined_low") {
      run_combined_low();
    } else if (mode == "combined_esn0_spread") {
      run_combined_esn0_spread();
    } else {
      bench_.error("unknown mode %s", mode.c_str());
    }
    for (int lane = 0; lane < 2; ++lane) {
      const auto& seen = shifts_seen_[size_t(lane)];
      if (std::accumulate(seen.begin(), seen.end(), 0) > 0) {
        bench_.progress("lane %d shifts of the search hits, 0 to 7 and above: %d %d %d %d %d %d %d %d",
                        lane, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5], seen[6], seen[7]);
      }
    }
    const double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    bench_.progress("run time %.1f s for %llu cycles (%.2f M cycles/s)", seconds,
                    (unsigned long long)bench_.cycles(), bench_.cycles() / seconds * 1e-6);
    return bench_.finish();
  }

 private:
  // -------------------------------------------------------------------------
  // Uncoded BER at 7.8 dB, 1 dB above theory at 1e-3
  // -------------------------------------------------------------------------
  void run_ber() {
    // Run both rates at once, so the channels stay busy until the last burst
    struct RateTally {
      long started = 0;
      long symbols = 0;
      long errors = 0;
      long decoded_symbols = 0;
      long locked = 0;
      int bursts = 0;
      int failed = 0;
      double esn0_sum = 0.0;
      long esn0_count = 0;
      double word_sum = 0.0;
    };
    RateTally tally[2];
    const int rates[2] = {1, 5};
    int turn = 0;
    run_jobs(
        [&]() -> bool {
          for (int attempt = 0; attempt < 2; ++attempt) {
            const int which = (turn + attempt) & 1;
            if (tally[which].started < kBerSymbols) {
              Job job;
              job.rate = rates[which];
              job.cell = which;
              job.timing_block = random_.range(0, 3);
              job.window_end = random_.uniform(16.0, 64.0);
              job.esn0_db = kBerEsn0Db;
              job.payload = random_.range(8, 64);
              tally[which].started += coded_symbols(job.payload);
              turn = which ^ 1;
              queue(job);
              return true;
            }
          }
          return false;
        },
        [&](Channel& ch) {
          RateTally& t = tally[ch.job.cell];
          ++t.bursts;
          const int length = int(ch.coded.size());
          t.symbols += length;
          if (ch.outcome == Outcome::kDecoded) {
            t.errors += ch.errors;
            t.locked += ch.locked;
            t.decoded_symbols += length;
            t.esn0_sum += ch.esn0_sum;
            t.esn0_count += ch.esn0_count;
            t.word_sum += ch.word_error_sum;
          } else {
            // A lost burst counts as half its symbols wrong
            ++t.failed;
            t.errors += length / 2;
          }
          if (t.bursts % 20 == 0) {
            bench_.progress("%.1f symbols/s: %d bursts, %ld symbols, %ld errors",
                            symbol_rate(ch.job.rate), t.bursts, t.symbols, t.errors);
          }
        });
    const double theory = 0.5 * std::erfc(std::sqrt(std::pow(10.0, kBerEsn0Db / 10.0)));
    for (int which = 0; which < 2; ++which) {
      const RateTally& t = tally[which];
      const double rate = symbol_rate(rates[which]);
      const double ber = double(t.errors) / double(std::max<long>(t.symbols, 1));
      bench_.progress("%.1f symbols/s: %ld symbols in %d bursts, %ld errors, BER %.3g "
                      "(theory %.3g at %.1f dB), %d bursts lost",
                      rate, t.symbols, t.bursts, t.errors, ber, theory, kBerEsn0Db, t.failed);
      bench_.progress("%.1f symbols/s: locked on %.4f of frame symbols, mean Es/N0 estimate "
                      "%.2f dB, loop frequency error %.3f Hz RMS",
                      rate, double(t.locked) / std::max<long>(1, t.decoded_symbols),
                      10.0 * std::log10(std::max(1e-9, t.esn0_sum / std::max<long>(1, t.esn0_count))),
                      std::sqrt(t.word_sum / std::max<long>(1, t.decoded_symbols)));
      bench_.check(t.symbols >= kBerSymbols && ber <= kBerTarget,
                   "%.1f symbols/s BER %.3g <= %.0e over %ld >= %ld symbols", rate, ber,
                   kBerTarget, t.symbols, kBerSymbols);
    }
  }

  // -------------------------------------------------------------------------
  // Design review R1: every block length and detection phase at 3 dB
  // -------------------------------------------------------------------------
  void run_r1() {
    const int trials = int(plusarg(context_, "trials", 3));
    std::vector<Job> jobs;
    for (int rate : {1, 5}) {
      for (int block = 0; block < 4; ++block) {
        for (int end = 16; end <= 64; ++end) {
          for (int trial = 0; trial < trials; ++trial) {
            Job job;
            job.rate = rate;
            job.timing_block = block;
            job.window_end = end + random_.uniform(0.0, 1.0);
            job.esn0_db = kR1Esn0Db;
            job.payload = 8;
            job.full_frame = false;
            job.cell = (rate == 1 ? 0 : 4) + block;
            jobs.push_back(job);
          }
        }
      }
    }
    // Start TIMING at the burst's first symbols too, to see how often a window of carrier passes
    const int probes = int(plusarg(context_, "probes", 25));
    for (int block = 0; block < 4; ++block) {
      for (int probe = 0; probe < probes; ++probe) {
        Job job;
        job.rate = 5;
        job.timing_block = block;
        job.window_end = random_.uniform(0.0, 2.0) - apply_symbols(job.rate);
        job.esn0_db = kR1Esn0Db;
        job.payload = 8;
        job.full_frame = false;
        job.carrier_probe = true;
        job.cell = block;
        jobs.push_back(job);
      }
    }
    size_t next = 0;
    Tally tally[8];
    int carrier_passes[4] = {};
    std::vector<int> misses_by_end(65, 0);
    run_jobs(
        [&]() -> bool {
          if (next >= jobs.size()) {
            return false;
          }
          return queue(jobs[next++]), true;
        },
        [&](Channel& ch) {
          if (ch.job.carrier_probe) {
            if (ch.track_symbol >= 0.0 && ch.track_symbol < kCarrierSymbols) {
              ++carrier_passes[ch.job.cell];
            }
            return;
          }
          Tally& t = tally[ch.job.cell];
          ++t.bursts;
          switch (ch.outcome) {
            case Outcome::kDecoded: ++t.good; break;
            case Outcome::kNoTiming: ++t.no_timing; break;
            case Outcome::kLate: ++t.late; break;
            case Outcome::kNoSync: ++t.no_sync; break;
            case Outcome::kWrongSync: ++t.wrong; break;
            default: ++t.lost; break;
          }
          if (ch.outcome != Outcome::kDecoded) {
            ++misses_by_end[int(ch.job.window_end)];
          }
          if (t.bursts % 25 == 0) {
            bench_.progress("cell %d: %d of %d bursts reached the sync word early", ch.job.cell,
                            t.good, t.bursts);
          }
        });
    std::string misses;
    for (int end = 16; end <= 64; ++end) {
      if (misses_by_end[end]) {
        misses += " " + std::to_string(end) + ":" + std::to_string(misses_by_end[end]);
      }
    }
    bench_.progress("misses by detecting window end (symbol:count):%s", misses.c_str());
    for (int block = 0; block < 4; ++block) {
      bench_.progress("block %d symbols: %d of %d searches started at the burst's start passed "
                      "inside the carrier preamble", 8 * (block + 1), carrier_passes[block], probes);
    }
    for (int cell = 0; cell < 8; ++cell) {
      const Tally& t = tally[cell];
      const int rate = cell < 4 ? 1 : 5;
      const double fraction = double(t.good) / std::max(1, t.bursts);
      bench_.progress("%.1f symbols/s, block %d symbols: %d/%d (no timing %d, TRACK late %d, "
                      "no sync %d, wrong sync %d, lost lock %d)",
                      symbol_rate(rate), 8 * (cell % 4 + 1), t.good, t.bursts, t.no_timing, t.late,
                      t.no_sync, t.wrong, t.lost);
      bench_.check(fraction >= kR1Target,
                   "%.1f symbols/s, block %d: %.3f of bursts in TRACK %d symbols before the sync "
                   "word with the sync found, >= %.2f",
                   symbol_rate(rate), 8 * (cell % 4 + 1), fraction, kEarlySymbols, kR1Target);
    }
  }

  // -------------------------------------------------------------------------
  // R1 at the late detection phases: a hit held for a spread peak and reported
  // with the window after the second one wholly inside the carrier preamble.
  // The specification sets no target here, so the figures are only reported.
  // -------------------------------------------------------------------------
  void run_r1_late() {
    constexpr int kFirstEnd = 64;
    constexpr int kLastEnd = 80;
    const int trials = int(plusarg(context_, "trials", 10));
    std::vector<Job> jobs;
    for (int rate : {1, 5}) {
      for (int block = 0; block < 4; ++block) {
        for (int end = kFirstEnd; end <= kLastEnd; ++end) {
          for (int trial = 0; trial < trials; ++trial) {
            Job job;
            job.rate = rate;
            job.timing_block = block;
            job.window_end = end + random_.uniform(0.0, 1.0);
            job.esn0_db = kR1Esn0Db;
            job.payload = 8;
            job.full_frame = false;
            job.cell = (rate == 1 ? 0 : 4) + block;
            jobs.push_back(job);
          }
        }
      }
    }
    bench_.progress("%zu bursts at %.1f dB, detecting windows ending %d to %d symbols after the "
                    "preamble start, %d a phase", jobs.size(), kR1Esn0Db, kFirstEnd, kLastEnd + 1,
                    trials);

    size_t next = 0;
    size_t finished = 0;
    Tally tally[8];
    int before_sync[8] = {};
    std::vector<int> misses_by_end(kLastEnd + 1, 0);
    std::vector<int> bursts_by_end(kLastEnd + 1, 0);
    run_jobs(
        [&]() -> bool {
          if (next >= jobs.size()) {
            return false;
          }
          return queue(jobs[next++]), true;
        },
        [&](Channel& ch) {
          Tally& t = tally[ch.job.cell];
          ++t.bursts;
          switch (ch.outcome) {
            case Outcome::kDecoded: ++t.good; break;
            case Outcome::kNoTiming: ++t.no_timing; break;
            case Outcome::kLate: ++t.late; break;
            case Outcome::kNoSync: ++t.no_sync; break;
            case Outcome::kWrongSync: ++t.wrong; break;
            default: ++t.lost; break;
          }
          if (ch.track_symbol >= 0.0 && ch.track_symbol < kSyncStart) {
            ++before_sync[ch.job.cell];
          }
          const int end = int(ch.job.window_end);
          ++bursts_by_end[end];
          if (ch.outcome != Outcome::kDecoded) {
            ++misses_by_end[end];
          }
          if (++finished % 50 == 0) {
            bench_.progress("%zu of %zu bursts done", finished, jobs.size());
          }
        });

    // Report misses by phase, then each cell
    std::string misses;
    for (int end = kFirstEnd; end <= kLastEnd; ++end) {
      misses += " " + std::to_string(end) + ":" + std::to_string(misses_by_end[end]) + "/" +
                std::to_string(bursts_by_end[end]);
    }
    bench_.progress("misses by detecting window end (symbol:misses/bursts):%s", misses.c_str());
    int total_good = 0;
    int total_bursts = 0;
    for (int cell = 0; cell < 8; ++cell) {
      const Tally& t = tally[cell];
      const int rate = cell < 4 ? 1 : 5;
      total_good += t.good;
      total_bursts += t.bursts;
      bench_.progress("%.1f symbols/s, block %d symbols: %d/%d = %.3f in TRACK %d symbols before "
                      "the sync word with the sync found, %d in TRACK before the sync word "
                      "(no timing %d, TRACK late %d, no sync %d, wrong sync %d, lost lock %d)",
                      symbol_rate(rate), 8 * (cell % 4 + 1), t.good, t.bursts,
                      double(t.good) / std::max(1, t.bursts), kEarlySymbols, before_sync[cell],
                      t.no_timing, t.late, t.no_sync, t.wrong, t.lost);
    }
    bench_.progress("all late phases: %d/%d = %.3f (no target)", total_good, total_bursts,
                    double(total_good) / std::max(1, total_bursts));

    // A run cut short by the watchdog or an error leaves bursts without an outcome
    bench_.check(finished == jobs.size() && total_bursts == int(jobs.size()),
                 "every one of %zu bursts reached an outcome (%zu did)", jobs.size(), finished);
  }

  // -------------------------------------------------------------------------
  // Lock detector and loss of lock
  // -------------------------------------------------------------------------
  void run_lock() {
    const int bursts_per_kind = int(plusarg(context_, "bursts", 16));
    std::vector<Job> jobs;
    for (int i = 0; i < 2 * bursts_per_kind; ++i) {
      Job job;
      job.rate = (i & 2) ? 5 : 1;
      job.timing_block = random_.range(0, 3);
      job.window_end = random_.uniform(16.0, 64.0);
      job.esn0_db = kBerEsn0Db;
      job.payload = random_.range(24, 64);
      job.fade = (i & 1) != 0;
      // Leave the detector room to report before the frame ends
      const double room = coded_symbols(job.payload) - (kLockWindows + 4) * 32.0;
      job.fade_symbol = kSyncEnd + random_.uniform(32.0, room);
      jobs.push_back(job);
    }
    size_t next = 0;
    int steady = 0;
    int steady_good = 0;
    int false_losses = 0;
    long frame_symbols = 0;
    long locked_symbols = 0;
    int faded = 0;
    int detected = 0;
    double worst_delay = 0.0;
    const double bound = (kLockWindows + 2) * 32.0;
    run_jobs(
        [&]() -> bool {
          if (next >= jobs.size()) {
            return false;
          }
          return queue(jobs[next++]), true;
        },
        [&](Channel& ch) {
          if (!ch.job.fade) {
            ++steady;
            if (ch.outcome == Outcome::kDecoded) {
              ++steady_good;
              frame_symbols += ch.frame_index;
              locked_symbols += ch.locked;
            }
            if (ch.lol_symbol >= 0.0) {
              ++false_losses;
            }
          } else {
            ++faded;
            const double delay = ch.lol_symbol - ch.job.fade_symbol;
            if (ch.lol_symbol >= ch.job.fade_symbol && delay <= bound) {
              ++detected;
            } else {
              bench_.progress("faded burst: loss of lock at burst symbol %.1f, fade at %.1f",
                              ch.lol_symbol, ch.job.fade_symbol);
            }
            worst_delay = std::max(worst_delay, delay);
          }
        });
    const double locked_fraction = double(locked_symbols) / std::max<long>(1, frame_symbols);
    bench_.progress("steady bursts: %d of %d decoded, %d losses of lock, locked on %.4f of %ld "
                    "frame symbols", steady_good, steady, false_losses, locked_fraction,
                    frame_symbols);
    bench_.progress("faded bursts: %d of %d reported loss of lock within %.0f symbols, "
                    "worst %.1f symbols after the fade", detected, faded, bound, worst_delay);
    bench_.check(steady_good == steady && false_losses == 0,
                 "no loss of lock and every steady burst decoded at %.1f dB", kBerEsn0Db);
    bench_.check(locked_fraction >= 0.99, "locked on %.4f >= 0.99 of frame symbols",
                 locked_fraction);
    bench_.check(detected == faded, "every faded burst reported loss of lock within %.0f symbols",
                 bound);
  }

  // -------------------------------------------------------------------------
  // Es/N0 within 1.5 dB between 3 and 20 dB, frequency within 2 Hz plus 1 % of
  // the symbol rate, both as the record reports them at the end of the frame.
  // The mean error plus three standard deviations must also stay inside the
  // tolerance, so that a bias or a wide spread fails before single bursts do.
  // -------------------------------------------------------------------------
  void run_estimates() {
    run_estimate_points({3.0, 7.8, 12.0, 15.0, 20.0}, 8, 64, 32, 0.0);
  }

  // Shortest frames only: an 8-byte payload gives the moments the fewest symbols. At these
  // points every burst should reach the end of its frame, so at least 95 % must.
  void run_estimates_short() {
    if (!tap_filter_) {
      bench_.error("the short-frame estimates run through the DDC's halfbands and need +ddc=1");
      return;
    }
    run_estimate_points({10.0, 12.0, 14.0, 16.0}, 8, 8, 128, 0.95);
  }

  void run_estimate_points(const std::vector<double>& point_list, int payload_low,
                           int payload_high, int default_bursts, double decoded_share) {
    const int bursts_per_point = int(plusarg(context_, "bursts", uint64_t(default_bursts)));
    const int point_count = int(point_list.size());
    std::vector<Job> jobs;
    for (int rate : {1, 5}) {
      for (int point = 0; point < point_count; ++point) {
        for (int i = 0; i < bursts_per_point; ++i) {
          Job job;
          job.rate = rate;
          job.timing_block = random_.range(0, 3);
          job.window_end = random_.uniform(16.0, 64.0);
          job.esn0_db = point_list[size_t(point)];
          job.payload = random_.range(payload_low, payload_high);
          job.cell = (rate == 1 ? 0 : point_count) + point;
          jobs.push_back(job);
        }
      }
    }
    bench_.progress("%zu bursts of %d to %d bytes, %d a point and rate", jobs.size(), payload_low,
                    payload_high, bursts_per_point);
    struct Spread {
      int bursts = 0;
      int decoded = 0;
      double sum_db = 0.0;
      double square_db = 0.0;
      double worst_db = 0.0;
      double worst_hz = 0.0;
      int esn0_misses = 0;
      int freq_misses = 0;
    };
    std::vector<Spread> spread(size_t(2 * point_count));
    size_t next = 0;
    size_t finished = 0;
    run_jobs(
        [&]() -> bool {
          if (next >= jobs.size()) {
            return false;
          }
          return queue(jobs[next++]), true;
        },
        [&](Channel& ch) {
          Spread& t = spread[ch.job.cell];
          ++t.bursts;
          if (++finished % 100 == 0) {
            bench_.progress("%zu of %zu bursts done", finished, jobs.size());
          }
          if (ch.outcome != Outcome::kDecoded) {
            return;
          }
          ++t.decoded;
          const double error_db = 10.0 * std::log10(std::max(ch.last_esn0, 1e-6)) - ch.job.esn0_db;
          const double limit_hz = 2.0 + 0.01 * symbol_rate(ch.job.rate);
          t.sum_db += error_db;
          t.square_db += error_db * error_db;
          if (std::fabs(error_db) > std::fabs(t.worst_db)) {
            t.worst_db = error_db;
          }
          if (std::fabs(ch.last_word_hz) > std::fabs(t.worst_hz)) {
            t.worst_hz = ch.last_word_hz;
          }
          if (std::fabs(error_db) > kEsn0Tolerance) {
            ++t.esn0_misses;
            bench_.progress("%.1f symbols/s at %.1f dB, %d bytes: Es/N0 read %.2f dB, %+.2f dB off",
                            symbol_rate(ch.job.rate), ch.job.esn0_db, ch.job.payload,
                            ch.job.esn0_db + error_db, error_db);
          }
          if (std::fabs(ch.last_word_hz) > limit_hz) {
            ++t.freq_misses;
          }
        });
    for (int cell = 0; cell < 2 * point_count; ++cell) {
      const Spread& t = spread[cell];
      const int rate = cell < point_count ? 1 : 5;
      const double point_db = point_list[size_t(cell % point_count)];
      const int count = std::max(1, t.decoded);
      const double mean_db = t.sum_db / count;
      const double deviation_db = std::sqrt(std::max(0.0, t.square_db / count - mean_db * mean_db));
      const double reach_db = std::fabs(mean_db) + kSpreadFactor * deviation_db;
      bench_.progress("%.1f symbols/s at %.1f dB: %d of %d decoded, Es/N0 error mean %+.2f dB, "
                      "standard deviation %.2f dB, worst %+.2f dB, frequency error worst %+.3f Hz",
                      symbol_rate(rate), point_db, t.decoded, t.bursts, mean_db, deviation_db,
                      t.worst_db, t.worst_hz);
      bench_.check(t.decoded > 0 && t.esn0_misses == 0 && t.freq_misses == 0,
                   "%.1f symbols/s at %.1f dB: every Es/N0 within %.1f dB and every frequency "
                   "within %.2f Hz (%d and %d outside)",
                   symbol_rate(rate), point_db, kEsn0Tolerance, 2.0 + 0.01 * symbol_rate(rate),
                   t.esn0_misses, t.freq_misses);
      bench_.check(t.decoded >= 8 && reach_db <= kEsn0Tolerance,
                   "%.1f symbols/s at %.1f dB: Es/N0 error |mean| + %.0f x deviation %.2f dB <= "
                   "%.1f dB over %d bursts",
                   symbol_rate(rate), point_db, kSpreadFactor, reach_db, kEsn0Tolerance, t.decoded);
      if (decoded_share > 0.0) {
        bench_.check(t.bursts == bursts_per_point && t.decoded >= decoded_share * t.bursts,
                     "%.1f symbols/s at %.1f dB: %d of %d bursts decoded, at least %.0f %% of %d",
                     symbol_rate(rate), point_db, t.decoded, t.bursts, 100.0 * decoded_share,
                     bursts_per_point);
      }
    }
  }

  // -------------------------------------------------------------------------
  // Es/N0 of strong bursts, from 20 dB to past the field's full scale. Each
  // reading must be within 1.5 dB of the true value or of the full scale,
  // whichever is lower, and so must the mean error plus three deviations.
  // -------------------------------------------------------------------------
  void run_strong() {
    const int bursts_per_point = int(plusarg(context_, "bursts", 16));
    constexpr int kPoints = 9;
    const double points[kPoints] = {20.0, 21.0, 22.0, 23.0, 24.0, 25.0, 26.0, 30.0, 40.0};
    std::vector<Job> jobs;
    for (int rate : {1, 5}) {
      for (int point = 0; point < kPoints; ++point) {
        for (int i = 0; i < bursts_per_point; ++i) {
          Job job;
          job.rate = rate;
          job.timing_block = random_.range(0, 3);
          job.window_end = random_.uniform(16.0, 64.0);
          job.esn0_db = points[point];
          job.payload = random_.range(8, 64);
          job.cell = (rate == 1 ? 0 : kPoints) + point;

          // Keep the peaks inside the 16-bit tap, with room for the filters' overshoot
          const double amplitude = std::sqrt(std::pow(10.0, points[point] / 10.0) * 2.0 / kSamplesPerSymbol);
          job.noise_max = std::min(3000.0, 24000.0 / (amplitude + 5.0));
          jobs.push_back(job);
        }
      }
    }
    bench_.progress("%zu bursts: %d a point, full scale %.2f dB", jobs.size(), bursts_per_point,
                    wr::esn0_full_scale_db());

    struct Point {
      int bursts = 0;
      int decoded = 0;
      int saturated = 0;
      double reading_sum = 0.0;
      double lowest_db = 99.0;
      double sum_db = 0.0;
      double square_db = 0.0;
      double worst_db = 0.0;
      double worst_hz = 0.0;
      int esn0_misses = 0;
      int freq_misses = 0;
    };
    Point tally[2 * kPoints];
    size_t next = 0;
    size_t finished = 0;
    run_jobs(
        [&]() -> bool {
          if (next >= jobs.size()) {
            return false;
          }
          return queue(jobs[next++]), true;
        },
        [&](Channel& ch) {
          Point& t = tally[ch.job.cell];
          ++t.bursts;
          if (++finished % 50 == 0) {
            bench_.progress("%zu of %zu bursts done", finished, jobs.size());
          }
          if (ch.outcome != Outcome::kDecoded) {
            return;
          }
          ++t.decoded;
          const uint32_t field = uint32_t(std::lround(ch.last_esn0 * 256.0));
          const double reading_db = wr::esn0_field_db(field);
          const double error_db = reading_db - wr::esn0_expected_db(ch.job.esn0_db);
          if (field == 0xFFFF) {
            ++t.saturated;
          }
          t.reading_sum += reading_db;
          t.lowest_db = std::min(t.lowest_db, reading_db);
          t.sum_db += error_db;
          t.square_db += error_db * error_db;
          if (std::fabs(error_db) > std::fabs(t.worst_db)) {
            t.worst_db = error_db;
          }
          if (std::fabs(ch.last_word_hz) > std::fabs(t.worst_hz)) {
            t.worst_hz = ch.last_word_hz;
          }
          if (!wr::esn0_within(ch.job.esn0_db, reading_db)) {
            ++t.esn0_misses;
            bench_.progress("%.1f symbols/s at %.1f dB: Es/N0 field 0x%04X (%.2f dB) outside %.2f +/- %.1f dB",
                            symbol_rate(ch.job.rate), ch.job.esn0_db, field, reading_db,
                            wr::esn0_expected_db(ch.job.esn0_db), wr::kEsn0ToleranceDb);
          }
          if (std::fabs(ch.last_word_hz) > 2.0 + 0.01 * symbol_rate(ch.job.rate)) {
            ++t.freq_misses;
          }
        });

    for (int cell = 0; cell < 2 * kPoints; ++cell) {
      const Point& t = tally[cell];
      const int rate = cell < kPoints ? 1 : 5;
      const double point_db = points[cell % kPoints];
      const int count = std::max(1, t.decoded);
      const double mean_db = t.sum_db / count;
      const double deviation_db = std::sqrt(std::max(0.0, t.square_db / count - mean_db * mean_db));
      const double reach_db = std::fabs(mean_db) + kSpreadFactor * deviation_db;
      bench_.progress("%.1f symbols/s at %.1f dB: %d of %d decoded, reading mean %.2f dB, lowest %.2f dB, "
                      "%d at full scale, error from %.2f dB mean %+.2f dB, standard deviation %.2f dB, "
                      "worst %+.2f dB, frequency error worst %+.3f Hz",
                      symbol_rate(rate), point_db, t.decoded, t.bursts, t.reading_sum / count, t.lowest_db,
                      t.saturated, wr::esn0_expected_db(point_db), mean_db, deviation_db, t.worst_db,
                      t.worst_hz);
      bench_.check(t.decoded > 0 && t.esn0_misses == 0 && t.freq_misses == 0,
                   "%.1f symbols/s at %.1f dB: every Es/N0 within %.1f dB of %.2f dB and every "
                   "frequency within %.2f Hz (%d and %d outside)",
                   symbol_rate(rate), point_db, wr::kEsn0ToleranceDb, wr::esn0_expected_db(point_db),
                   2.0 + 0.01 * symbol_rate(rate), t.esn0_misses, t.freq_misses);
      bench_.check(t.decoded >= 8 && reach_db <= wr::kEsn0ToleranceDb,
                   "%.1f symbols/s at %.1f dB: Es/N0 error |mean| + %.0f x deviation %.2f dB <= "
                   "%.1f dB over %d bursts",
                   symbol_rate(rate), point_db, kSpreadFactor, reach_db, wr::kEsn0ToleranceDb, t.decoded);
    }
  }

  // -------------------------------------------------------------------------
  // AGC steps in the middle of the frame. Every burst that reaches FRAME must
  // decode with no loss of lock, and its Es/N0 and frequency must meet the
  // estimate tolerances. The same bursts without steps run beside them as a
  // reference. +steps picks the profiles:
  //   (none)  +6 dB, -6 dB, and -20 dB and back, one 0.5 dB step per 1 ms
  //   attack  the attack's 16 steps a block, and 17 to 48 steps in one sample
  //   short   one step a block with blocks of 2^power_log2 samples, and the attack
  // The attack and short profiles take the tap gain from the DDC's gain history.
  // -------------------------------------------------------------------------
  void run_gain() {
    const std::string set = plusarg_text("steps");
    const bool slow = plusarg(context_, "slow", 0) != 0;
    constexpr int kPoints = 4;
    const double points[kPoints] = {3.0, 7.8, 12.0, 20.0};
    std::vector<int> rates = {1, 5};
    std::vector<const char*> names(kProfileNames, kProfileNames + kProfiles);
    int bursts_per_cell = 8;
    double block_ms = 1.0;
    if (set == "attack") {
      rates = {1, 0};
      names.assign(kAttackNames, kAttackNames + kAttackProfiles);
      history_ = true;
    } else if (set == "short") {
      const int power_log2 = int(plusarg(context_, "power_log2", 10));
      if (power_log2 < 10 || power_log2 > 15) {
        bench_.error("power_log2 %d is not a value that CTRL stores (10 to 15)", power_log2);
        return;
      }
      block_frames_ = (1 << power_log2) / 16;
      block_ms = double(1 << power_log2) / 1024.0;
      rates = {2, 1, 0};
      names.assign(kShortNames, kShortNames + kShortProfiles);
      bursts_per_cell = 6;
      history_ = true;
      bench_.progress("power blocks of %d samples (%.3f ms, %d frames)", 1 << power_log2, block_ms,
                      (1 << power_log2) / 16);
    } else if (!set.empty()) {
      bench_.error("unknown gain steps %s", set.c_str());
      return;
    } else if (slow) {
      rates.insert(rates.begin(), 0);
    }
    bursts_per_cell = int(plusarg(context_, "bursts", uint64_t(bursts_per_cell)));
    // +history=0 gives the tap the exact gain instead, to tell the history's part from the tracker's
    const bool from_history = history_ && plusarg(context_, "history", 1) != 0;
    if (from_history) {
      bench_.progress("the tap gain comes from the DDC's gain history of each channel");
    } else if (history_) {
      bench_.progress("the tap gain is exact, and the DDC's gain history is not used");
    }
    top_->gain_from_history = from_history;

    // Narrow a study to some profiles, points and rates by bit masks; the unmasked run is the test
    const uint64_t profile_mask = plusarg(context_, "profile_mask", ~0ull);
    const uint64_t point_mask = plusarg(context_, "point_mask", ~0ull);
    const uint64_t rate_mask = plusarg(context_, "rate_mask", ~0ull);
    const double noise_rms = double(plusarg(context_, "noise_rms", 0));
    auto selected = [&](size_t rate_index, int profile, int point) {
      return ((profile_mask >> profile) & 1) && ((point_mask >> point) & 1) &&
             ((rate_mask >> rate_index) & 1);
    };
    const int profiles = int(names.size());
    const int cells = int(rates.size()) * profiles * kPoints;
    auto cell_of = [&](int rate_index, int profile, int point) {
      return (rate_index * profiles + profile) * kPoints + point;
    };
    std::vector<Job> jobs;
    for (size_t r = 0; r < rates.size(); ++r) {
      for (int profile = 0; profile < profiles; ++profile) {
        for (int point = 0; point < kPoints; ++point) {
          for (int i = 0; i < bursts_per_cell; ++i) {
            Job job;
            job.rate = rates[r];
            job.timing_block = random_.range(0, 3);
            job.window_end = random_.uniform(16.0, 64.0);
            job.esn0_db = points[point];
            job.payload = random_.range(16, 64);
            job.profile = profile;
            // Leave 6 dB of headroom for the +6 dB profile
            job.noise_max = 1500.0;
            double span_ms = double(profile_steps(profile).size());
            if (set == "attack") {
              // Keep the tap noise well above an LSB after 24 dB
              job.noise_min = 120.0;
              if (profile == kAttackBlocks) {
                job.plan = attack_plan(1.0, 16);
              } else if (profile == kAttackSample) {
                // Pieces of at most 16 steps, an eighth of a sample apart
                const int total = random_.range(17, 48);
                for (int taken = 0, k = 0; taken < total; ++k) {
                  taken = std::min(total, taken + 16);
                  job.plan.push_back({k * sample_ms(job.rate) / 8.0, -taken});
                }
                const double release_ms = job.plan.back().ms + 16.0;
                for (int k = 1; k <= total; ++k) {
                  job.plan.push_back({release_ms + k, -total + k});
                }
              }
            } else if (set == "short") {
              job.noise_min = 120.0;
              if (profile == kShortUp) {
                job.plan = walk_plan(block_ms, 12, false);
              } else if (profile == kShortDip) {
                job.plan = walk_plan(block_ms, -40, true);
              } else if (profile == kShortAttack) {
                job.plan = attack_plan(block_ms, 16);
              }
            }
            if (noise_rms > 0.0) {
              job.noise_min = job.noise_max = noise_rms;
            }
            if (!job.plan.empty()) {
              span_ms = job.plan.back().ms + 1.0;
            }
            // Put the whole profile inside the frame, at least 32 symbols from its ends
            const double span = span_ms * step_symbols(job.rate);
            const double room = std::max(0.0, coded_symbols(job.payload) - span - 64.0);
            job.profile_symbol = kSyncEnd + 32.0 + random_.uniform(0.0, room);
            mark_profile(job);
            job.cell = cell_of(int(r), profile, point);
            if (selected(r, profile, point)) {
              jobs.push_back(job);
            }
          }
        }
      }
    }
    bench_.progress("%zu bursts: %d a cell of rate, profile and Es/N0", jobs.size(),
                    bursts_per_cell);

    struct Cell {
      int bursts = 0;
      int framed = 0;
      int decoded = 0;
      int lost = 0;
      long symbols = 0;
      long errors = 0;
      long locked = 0;
      double sum_db = 0.0;
      double square_db = 0.0;
      double worst_db = 0.0;
      double worst_hz = 0.0;
      int esn0_misses = 0;
      int freq_misses = 0;
      int largest_change = 0;
      int most_changes = 0;
      std::array<long, kStretches> stretch_symbols{};
      std::array<long, kStretches> stretch_errors{};
    };
    std::vector<Cell> tally(cells);
    size_t next = 0;
    size_t finished = 0;
    run_jobs(
        [&]() -> bool {
          if (next >= jobs.size()) {
            return false;
          }
          return queue(jobs[next++]), true;
        },
        [&](Channel& ch) {
          Cell& t = tally[ch.job.cell];
          ++t.bursts;
          t.largest_change = std::max(t.largest_change, ch.largest_change);
          t.most_changes = std::max(t.most_changes, ch.most_changes);
          if (++finished % 50 == 0) {
            bench_.progress("%zu of %zu bursts done", finished, jobs.size());
          }
          if (ch.polarity != 0) {
            ++t.framed;
          }
          if (ch.outcome == Outcome::kLostLock) {
            ++t.lost;
            bench_.progress("%.1f symbols/s, %s at %.1f dB: loss of lock at burst symbol %.1f, "
                            "steps from %.1f", symbol_rate(ch.job.rate),
                            names[ch.job.profile], ch.job.esn0_db, ch.lol_symbol,
                            ch.job.profile_symbol);
          }
          if (ch.outcome != Outcome::kDecoded) {
            return;
          }
          ++t.decoded;
          t.symbols += ch.frame_index;
          t.errors += ch.errors;
          t.locked += ch.locked;
          for (int k = 0; k < kStretches; ++k) {
            t.stretch_symbols[size_t(k)] += ch.stretch_symbols[size_t(k)];
            t.stretch_errors[size_t(k)] += ch.stretch_errors[size_t(k)];
          }
          const double error_db = 10.0 * std::log10(std::max(ch.last_esn0, 1e-6)) - ch.job.esn0_db;
          // Show where a burst's decision errors cluster against its steps, in frame symbols
          if (history_ && ch.errors >= 3 && ch.job.esn0_db >= kBerEsn0Db) {
            const double steps_ms = ch.job.plan.empty() ? 0.0 : ch.job.plan.back().ms;
            const double first_step = ch.job.profile_symbol - kSyncEnd;
            bench_.progress("%.1f symbols/s, %s at %.1f dB: %d decision errors in frame symbols "
                            "%d to %d of %d, steps in %.0f to %.0f", symbol_rate(ch.job.rate),
                            names[ch.job.profile], ch.job.esn0_db, ch.errors, ch.first_error,
                            ch.last_error, ch.frame_index, first_step,
                            first_step + steps_ms * step_symbols(ch.job.rate));
          }
          t.sum_db += error_db;
          t.square_db += error_db * error_db;
          if (std::fabs(error_db) > std::fabs(t.worst_db)) {
            t.worst_db = error_db;
          }
          if (std::fabs(ch.last_word_hz) > std::fabs(t.worst_hz)) {
            t.worst_hz = ch.last_word_hz;
          }
          if (std::fabs(error_db) > kEsn0Tolerance) {
            ++t.esn0_misses;
          }
          if (std::fabs(ch.last_word_hz) > 2.0 + 0.01 * symbol_rate(ch.job.rate)) {
            ++t.freq_misses;
          }
        });

    for (size_t r = 0; r < rates.size(); ++r) {
      const double rate = symbol_rate(rates[r]);
      for (int profile = 0; profile < profiles; ++profile) {
        int largest_change = 0;
        int most_changes = 0;
        bool any = false;
        for (int point = 0; point < kPoints; ++point) {
          if (!selected(r, profile, point)) {
            continue;
          }
          any = true;
          const Cell& t = tally[cell_of(int(r), profile, point)];
          largest_change = std::max(largest_change, t.largest_change);
          most_changes = std::max(most_changes, t.most_changes);
          const int count = std::max(1, t.decoded);
          const double mean_db = t.sum_db / count;
          const double deviation_db =
              std::sqrt(std::max(0.0, t.square_db / count - mean_db * mean_db));
          const double ber = double(t.errors) / double(std::max<long>(1, t.symbols));
          bench_.progress("%.1f symbols/s, %s at %.1f dB: %d of %d bursts framed, %d decoded, "
                          "%d lost lock, uncoded BER %.2g, locked on %.4f, Es/N0 error mean "
                          "%+.2f dB, standard deviation %.2f dB, worst %+.2f dB, frequency "
                          "error worst %+.3f Hz",
                          rate, names[profile], points[point], t.framed, t.bursts,
                          t.decoded, t.lost, ber, double(t.locked) / std::max<long>(1, t.symbols),
                          mean_db, deviation_db, t.worst_db, t.worst_hz);
          bench_.check(t.decoded == t.framed && t.lost == 0 && t.decoded > 0,
                       "%.1f symbols/s, %s at %.1f dB: every framed burst decoded without loss "
                       "of lock (%d of %d, %d lost lock)",
                       rate, names[profile], points[point], t.decoded, t.framed, t.lost);
          bench_.check(t.esn0_misses == 0 && t.freq_misses == 0,
                       "%.1f symbols/s, %s at %.1f dB: every Es/N0 within %.1f dB and every "
                       "frequency within %.2f Hz (%d and %d outside)",
                       rate, names[profile], points[point], kEsn0Tolerance,
                       2.0 + 0.01 * rate, t.esn0_misses, t.freq_misses);
          if (points[point] == kBerEsn0Db) {
            std::string stretches;
            for (int k = 0; k < kStretches; ++k) {
              char text[96];
              std::snprintf(text, sizeof text, "%s%s %ld/%ld", k ? ", " : "", kStretchNames[k],
                            t.stretch_errors[size_t(k)], t.stretch_symbols[size_t(k)]);
              stretches += text;
            }
            bench_.progress("%.1f symbols/s, %s at %.1f dB: decision errors/symbols by stretch: %s",
                            rate, names[profile], points[point], stretches.c_str());
            bench_.check(ber <= kBerTarget, "%.1f symbols/s, %s: uncoded BER %.2g <= %.0e at "
                         "%.1f dB", rate, names[profile], ber, kBerTarget, kBerEsn0Db);
          }
        }
        if (!any) {
          continue;
        }
        if (history_) {
          bench_.progress("%.1f symbols/s, %s: largest change between two tracking samples %d "
                          "steps, most changes within %d frames %d", rate, names[profile],
                          largest_change, kHistoryFrames, most_changes);
        }
        // The stimulus must reach the case that the profile is there for
        if (set == "attack" && profile != kAttackNone && rates[r] == 0) {
          bench_.check(largest_change > 16, "%.1f symbols/s, %s: a tracking sample carries more "
                       "than 16 steps (%d)", rate, names[profile], largest_change);
        }
        // One step a block is the fastest that the AGC walks, so the window holds a change a block
        if (set == "short" && profile != kShortNone) {
          const int fastest = kHistoryFrames / block_frames_;
          bench_.check(most_changes >= fastest, "%.1f symbols/s, %s: at least %d changes within %d "
                       "frames, one a block (%d)", rate, names[profile], fastest, kHistoryFrames,
                       most_changes);
        }
      }
    }
  }

  // -------------------------------------------------------------------------
  // Combined channels: antenna B on lane 1 with the same burst at its own
  // phase, noise and level, and the search's NCO word across +/-1.5 kHz
  // -------------------------------------------------------------------------

  // A burst of a combined channel, with the settings that every combined test shares
  Job combined_job(int rate, double esn0_a_db, double esn0_b_db) {
    Job job;
    job.rate = rate;
    job.timing_block = random_.range(0, 3);
    job.window_end = random_.uniform(16.0, 64.0);
    job.esn0_db = esn0_a_db;
    job.payload = random_.range(8, 64);
    job.combined = true;
    job.esn0_b_db = esn0_b_db;
    job.wide_carrier = true;
    return job;
  }

  // Keep both antennas' peaks inside the 16-bit tap, with room for the filters' overshoot
  static void limit_noise(Job& job) {
    const double lane_a = std::sqrt(std::pow(10.0, job.esn0_db / 10.0) * 2.0 / kSamplesPerSymbol);
    const double lane_b = job.b_signal
                              ? std::sqrt(std::pow(10.0, job.esn0_b_db / 10.0) * 2.0 / kSamplesPerSymbol)
                              : 0.0;
    const double level = std::pow(10.0, job.b_level_db / 20.0);
    const double reach = std::max(lane_a + 5.0, (lane_b + 5.0) * level);
    job.noise_max = std::min(3000.0, 24000.0 / reach);
    job.noise_min = std::min(job.noise_min, job.noise_max);
  }

  struct BerCell {
    std::string name;
    Job job;
    long started = 0;
    long symbols = 0;
    long errors = 0;
    int bursts = 0;
    int failed = 0;
    int longest_run = 0;
  };

  // Uncoded BER of each cell over at least `target` symbols, the cells taking turns
  void run_ber_cells(std::vector<BerCell>& cells, long target) {
    size_t turn = 0;
    run_jobs(
        [&]() -> bool {
          for (size_t attempt = 0; attempt < cells.size(); ++attempt) {
            const size_t which = (turn + attempt) % cells.size();
            BerCell& cell = cells[which];
            if (cell.started < target) {
              Job job = combined_job(cell.job.rate, cell.job.esn0_db, cell.job.esn0_b_db);
              job.b_signal = cell.job.b_signal;
              job.b_absent = cell.job.b_absent;
              job.b_level_db = cell.job.b_level_db;
              job.cell = int(which);
              limit_noise(job);
              cell.started += coded_symbols(job.payload);
              turn = which + 1;
              queue(job);
              return true;
            }
          }
          return false;
        },
        [&](Channel& ch) {
          BerCell& cell = cells[size_t(ch.job.cell)];
          ++cell.bursts;
          const int length = int(ch.coded.size());
          cell.symbols += length;
          if (ch.outcome == Outcome::kDecoded) {
            cell.errors += ch.errors;
            cell.longest_run = std::max(cell.longest_run, ch.longest_run);
          } else {
            // A lost burst counts as half its symbols wrong
            ++cell.failed;
            cell.errors += length / 2;
          }
          if (cell.bursts % 20 == 0) {
            bench_.progress("%s: %d bursts, %ld symbols, %ld errors", cell.name.c_str(),
                            cell.bursts, cell.symbols, cell.errors);
          }
        });
    for (const BerCell& cell : cells) {
      const double ber = double(cell.errors) / double(std::max<long>(cell.symbols, 1));
      bench_.progress("%s: %ld symbols in %d bursts, %ld errors, BER %.3g, %d bursts lost, "
                      "longest run of errors %d", cell.name.c_str(), cell.symbols, cell.bursts,
                      cell.errors, ber, cell.failed, cell.longest_run);
      bench_.check(cell.symbols >= target && ber <= kBerTarget,
                   "%s: BER %.3g <= %.0e over %ld >= %ld symbols", cell.name.c_str(), ber,
                   kBerTarget, cell.symbols, target);
    }
  }

  BerCell ber_cell(int rate, double esn0_a_db, double esn0_b_db, bool b_signal,
                   double b_level_db) {
    BerCell cell;
    char name[128];
    if (b_signal) {
      std::snprintf(name, sizeof name, "%.1f symbols/s, A %.1f dB, B %.1f dB", symbol_rate(rate),
                    esn0_a_db, esn0_b_db);
    } else {
      std::snprintf(name, sizeof name, "%.1f symbols/s, A %.1f dB, B noise only at %+.0f dB",
                    symbol_rate(rate), esn0_a_db, b_level_db);
    }
    cell.name = name;
    cell.job.rate = rate;
    cell.job.esn0_db = esn0_a_db;
    cell.job.esn0_b_db = esn0_b_db;
    cell.job.b_signal = b_signal;
    cell.job.b_level_db = b_level_db;
    return cell;
  }

  // Both antennas at 4.8 dB, so that the combined bursts are at 7.8 dB
  void run_combined_ber() {
    const long target = long(plusarg(context_, "symbols", kBerSymbols));
    std::vector<BerCell> cells = {ber_cell(1, 4.8, 4.8, true, 0.0),
                                  ber_cell(5, 4.8, 4.8, true, 0.0)};
    run_ber_cells(cells, target);
  }

  // Antenna B noise only, at A's level and 13 dB above it, with A at 8.3 dB. The last two cells
  // clear lane1_valid and leave on lane 1 a burst at 20 dB whose frame differs from A's, where it
  // must count for nothing.
  void run_combined_dead() {
    const long target = long(plusarg(context_, "symbols", 20000));
    std::vector<BerCell> cells = {ber_cell(1, 8.3, 0.0, false, 0.0),
                                  ber_cell(5, 8.3, 0.0, false, 0.0),
                                  ber_cell(1, 8.3, 0.0, false, 13.0),
                                  ber_cell(5, 8.3, 0.0, false, 13.0),
                                  ber_cell(1, 8.3, 20.0, true, 0.0),
                                  ber_cell(5, 8.3, 20.0, true, 0.0)};
    for (size_t k = 4; k < cells.size(); ++k) {
      cells[k].job.b_absent = true;
      cells[k].name += ", lane1_valid clear";
    }
    run_ber_cells(cells, target);
  }

  struct BurstTally {
    int bursts = 0;
    int decoded = 0;
    int lost = 0;
    int inverted = 0;
    long symbols = 0;
    long errors = 0;
    int longest_run = 0;
    double worst_db = 0.0;
    double sum_db = 0.0;
    double square_db = 0.0;
    int esn0_misses = 0;
    int worst_share = 0;
    int share_checked = 0;
    int share_misses = 0;
  };

  // Fold one finished burst of a combined channel into its tally
  void tally_burst(BurstTally& t, const Channel& ch) {
    ++t.bursts;
    if (ch.outcome != Outcome::kDecoded) {
      ++t.lost;
      bench_.progress("burst lost at %.1f symbols/s: outcome %d, A %.1f dB, B %.1f dB, relative "
                      "phase %.3f cycles, turning %.3f Hz", symbol_rate(ch.job.rate),
                      int(ch.outcome), ch.job.esn0_db, ch.job.esn0_b_db, ch.job.b_phase,
                      ch.job.b_turn_hz);
      return;
    }
    ++t.decoded;
    t.symbols += long(ch.coded.size());
    t.errors += ch.errors;
    t.longest_run = std::max(t.longest_run, ch.longest_run);
    if (ch.longest_run >= kInvertedRun) {
      ++t.inverted;
    }
    const double truth_db = 10.0 * std::log10(ch.true_esn0);
    const double reading_db = wr::esn0_field_db(uint32_t(std::lround(ch.last_esn0 * 256.0)));
    const double error_db = reading_db - wr::esn0_expected_db(truth_db);
    t.sum_db += error_db;
    t.square_db += error_db * error_db;
    if (std::fabs(error_db) > std::fabs(t.worst_db)) {
      t.worst_db = error_db;
    }
    if (truth_db >= wr::kEsn0LowestCheckedDb && !wr::esn0_within(truth_db, reading_db)) {
      ++t.esn0_misses;
    }
    if (ch.job.b_signal && ch.job.esn0_db >= 3.0 && ch.job.esn0_b_db >= 3.0 &&
        ch.job.b_fall_db == 0.0) {
      const int share_error = ch.last_share - int(std::lround(256.0 * ch.true_share));
      ++t.share_checked;
      if (std::abs(share_error) > std::abs(t.worst_share)) {
        t.worst_share = share_error;
      }
      if (std::abs(share_error) > kShareTolerance) {
        ++t.share_misses;
      }
    }
  }

  void report_tally(const std::string& name, const BurstTally& t) {
    const int count = std::max(1, t.decoded);
    const double mean_db = t.sum_db / count;
    const double deviation_db = std::sqrt(std::max(0.0, t.square_db / count - mean_db * mean_db));
    bench_.progress("%s: %d of %d decoded, %d lost, uncoded BER %.3g over %ld symbols, longest run "
                    "of errors %d, Es/N0 error against the antennas' sum mean %+.2f dB, standard "
                    "deviation %.2f dB, worst %+.2f dB, B share worst %+d of %d checked",
                    name.c_str(), t.decoded, t.bursts, t.lost,
                    double(t.errors) / std::max<long>(1, t.symbols), t.symbols, t.longest_run,
                    mean_db, deviation_db, t.worst_db, t.worst_share, t.share_checked);
  }

  // Run a list of jobs with a tally for each cell
  void run_cells(std::vector<Job>& jobs, std::vector<BurstTally>& tallies) {
    size_t next = 0;
    size_t finished = 0;
    run_jobs(
        [&]() -> bool {
          if (next >= jobs.size()) {
            return false;
          }
          return queue(jobs[next++]), true;
        },
        [&](Channel& ch) {
          tally_burst(tallies[size_t(ch.job.cell)], ch);
          if (++finished % 25 == 0) {
            bench_.progress("%zu of %zu bursts done", finished, jobs.size());
          }
        });
  }

  // Antenna B turning against A at up to 0.5 Hz and falling by 10 dB over the burst
  void run_combined_fading() {
    const int bursts = int(plusarg(context_, "bursts", 16));
    std::vector<Job> jobs;
    for (int cell = 0; cell < 2; ++cell) {
      for (int i = 0; i < bursts; ++i) {
        Job job = combined_job(cell == 0 ? 1 : 5, 6.0, 6.0);
        job.b_turn_hz = (i % 4 == 0) ? (random_.coin() ? 0.5 : -0.5) : random_.uniform(-0.5, 0.5);
        job.b_fall_db = 10.0;
        job.cell = cell;
        limit_noise(job);
        jobs.push_back(job);
      }
    }
    std::vector<BurstTally> tallies(2);
    run_cells(jobs, tallies);
    const char* names[2] = {"62.5 symbols/s, B turning and falling by 10 dB",
                            "1000 symbols/s, B turning and falling by 10 dB"};
    for (int cell = 0; cell < 2; ++cell) {
      const BurstTally& t = tallies[size_t(cell)];
      report_tally(names[cell], t);
      bench_.check(t.bursts > 0 && t.decoded == t.bursts, "%s: no burst lost (%d of %d decoded)",
                   names[cell], t.decoded, t.bursts);
    }
  }

  // Equal antennas in antiphase, and a relative phase that turns through antiphase in the frame
  void run_combined_antiphase() {
    const int bursts = int(plusarg(context_, "bursts", 16));
    std::vector<Job> jobs;
    for (int cell = 0; cell < 4; ++cell) {
      const int count = cell < 2 ? bursts : bursts / 2;
      for (int i = 0; i < count; ++i) {
        Job job = combined_job(cell % 2 == 0 ? 1 : 5, 6.0, 6.0);
        if (cell < 2) {
          job.b_phase = (i == 0 ? 180.0 : random_.uniform(170.0, 190.0)) / 360.0;
        } else {
          job.b_turn_through = true;
        }
        job.cell = cell;
        limit_noise(job);
        jobs.push_back(job);
      }
    }
    std::vector<BurstTally> tallies(4);
    run_cells(jobs, tallies);
    const char* names[4] = {"62.5 symbols/s, 170 to 190 degrees", "1000 symbols/s, 170 to 190 degrees",
                            "62.5 symbols/s, turning through 180 degrees",
                            "1000 symbols/s, turning through 180 degrees"};
    for (int cell = 0; cell < 4; ++cell) {
      const BurstTally& t = tallies[size_t(cell)];
      report_tally(names[cell], t);
      bench_.check(t.bursts > 0 && t.decoded == t.bursts && t.inverted == 0,
                   "%s: every burst decoded (%d of %d) with no inverted stretch of %d symbols "
                   "(%d bursts with one)", names[cell], t.decoded, t.bursts, kInvertedRun,
                   t.inverted);
      bench_.check(t.esn0_misses == 0, "%s: every Es/N0 within %.1f dB of the sum (%d of %d "
                   "outside)", names[cell], kEsn0Tolerance, t.esn0_misses, t.decoded);
    }
  }

  // Es/N0 of combined bursts against the sum of the antennas', and B's share. With +alone=1
  // every burst goes to antenna A alone at the sum's Es/N0, for comparison.
  void run_combined_esn0() {
    const int bursts = int(plusarg(context_, "bursts", 8));
    const bool alone = plusarg(context_, "alone", 0) != 0;
    struct Point {
      double a;
      double b;
    };
    const std::vector<Point> points = {{0.0, 0.0},  {3.0, 3.0},   {4.8, 4.8},
                                       {3.0, 10.0}, {10.0, 3.0},  {9.0, 9.0},
                                       {12.0, 12.0}, {6.0, 16.0}, {17.0, 17.0}};
    std::vector<Job> jobs;
    for (int rate : {1, 5}) {
      for (size_t point = 0; point < points.size(); ++point) {
        for (int i = 0; i < bursts; ++i) {
          Job job = combined_job(rate, points[point].a, points[point].b);
          if (alone) {
            job.combined = false;
            job.esn0_db = 10.0 * std::log10(std::pow(10.0, points[point].a / 10.0) +
                                            std::pow(10.0, points[point].b / 10.0));
          }
          job.cell = int((rate == 1 ? 0 : points.size()) + point);
          limit_noise(job);
          jobs.push_back(job);
        }
      }
    }
    std::vector<BurstTally> tallies(2 * points.size());
    run_cells(jobs, tallies);
    for (size_t cell = 0; cell < tallies.size(); ++cell) {
      const Point& point = points[cell % points.size()];
      const double sum_db = 10.0 * std::log10(std::pow(10.0, point.a / 10.0) +
                                              std::pow(10.0, point.b / 10.0));
      char name[128];
      std::snprintf(name, sizeof name, "%.1f symbols/s, A %.1f dB and B %.1f dB (sum %.1f dB)",
                    cell < points.size() ? 62.5 : 1000.0, point.a, point.b, sum_db);
      const BurstTally& t = tallies[cell];
      report_tally(name, t);
      if (t.inverted > 0) {
        bench_.progress("%s: %d bursts with an inverted stretch of %d symbols or more", name,
                        t.inverted, kInvertedRun);
      }
      bench_.check(t.decoded > 0 && t.esn0_misses == 0,
                   "%s: every Es/N0 within %.1f dB of the sum (%d of %d outside)", name,
                   kEsn0Tolerance, t.esn0_misses, t.decoded);
      if (t.share_checked > 0) {
        bench_.check(t.share_misses == 0, "%s: every B share within %d of 256 x the true share "
                     "(%d of %d outside)", name, kShareTolerance, t.share_misses, t.share_checked);
      }
    }
  }

  // A burst on antenna A alone, with the combined bursts' settings
  Job alone_job(int rate, double esn0_db) {
    Job job = combined_job(rate, esn0_db, 0.0);
    job.combined = false;
    return job;
  }

  // Combined bursts at low Es/N0 on each antenna against A alone at a higher Es/N0: at least as
  // many must reach the end of their frame, and no combined frame may hold an inverted stretch
  void run_combined_low() {
    const int bursts = int(plusarg(context_, "bursts", 32));
    struct Point {
      double each;
      double alone;
    };
    const Point points[2] = {{0.0, 3.5}, {1.5, 5.0}};
    const int rates[2] = {1, 5};
    std::vector<Job> jobs;
    for (int i = 0; i < bursts; ++i) {
      for (int r = 0; r < 2; ++r) {
        for (int p = 0; p < 2; ++p) {
          Job combined = combined_job(rates[r], points[p].each, points[p].each);
          combined.cell = 4 * r + 2 * p;
          limit_noise(combined);
          jobs.push_back(combined);
          Job alone = alone_job(rates[r], points[p].alone);
          alone.cell = 4 * r + 2 * p + 1;
          limit_noise(alone);
          jobs.push_back(alone);
        }
      }
    }
    std::vector<BurstTally> tallies(8);
    run_cells(jobs, tallies);
    for (int r = 0; r < 2; ++r) {
      for (int p = 0; p < 2; ++p) {
        const BurstTally& both = tallies[size_t(4 * r + 2 * p)];
        const BurstTally& alone = tallies[size_t(4 * r + 2 * p + 1)];
        char name[128];
        std::snprintf(name, sizeof name, "%.1f symbols/s, %.1f dB on each antenna",
                      symbol_rate(rates[r]), points[p].each);
        char alone_name[128];
        std::snprintf(alone_name, sizeof alone_name, "%.1f symbols/s, A alone at %.1f dB",
                      symbol_rate(rates[r]), points[p].alone);
        report_tally(name, both);
        report_tally(alone_name, alone);
        bench_.check(both.bursts == bursts && alone.bursts == bursts && both.decoded >= alone.decoded,
                     "%s: %d of %d bursts reach the end of the frame, at least the %d of %d of A alone "
                     "at %.1f dB", name, both.decoded, both.bursts, alone.decoded, alone.bursts,
                     points[p].alone);
        bench_.check(both.inverted == 0, "%s: no frame with an inverted stretch of %d symbols (%d "
                     "frames with one, longest run of errors %d; A alone %d frames, longest %d)", name,
                     kInvertedRun, both.inverted, both.longest_run, alone.inverted, alone.longest_run);
      }
    }
  }

  // Spread of the combined Es/N0 at 12 dB on each antenna against A alone at 15 dB, over both
  // rates: the combined mean error within 0.2 dB of A's, and no larger share outside 1.5 dB
  void run_combined_esn0_spread() {
    constexpr double kEachDb = 12.0;
    constexpr double kAloneDb = 15.0;
    constexpr double kMeanTolerance = 0.2;
    const int bursts = int(plusarg(context_, "bursts", 128));
    const int rates[2] = {1, 5};
    std::vector<Job> jobs;
    for (int i = 0; i < bursts; ++i) {
      for (int r = 0; r < 2; ++r) {
        Job combined = combined_job(rates[r], kEachDb, kEachDb);
        combined.cell = 2 * r;
        limit_noise(combined);
        jobs.push_back(combined);
        Job alone = alone_job(rates[r], kAloneDb);
        alone.cell = 2 * r + 1;
        limit_noise(alone);
        jobs.push_back(alone);
      }
    }
    std::vector<BurstTally> tallies(4);
    run_cells(jobs, tallies);
    BurstTally pooled[2];
    for (int r = 0; r < 2; ++r) {
      for (int kind = 0; kind < 2; ++kind) {
        const BurstTally& t = tallies[size_t(2 * r + kind)];
        char name[128];
        std::snprintf(name, sizeof name, kind == 0 ? "%.1f symbols/s, %.0f dB on each antenna"
                                                   : "%.1f symbols/s, A alone at %.0f dB",
                      symbol_rate(rates[r]), kind == 0 ? kEachDb : kAloneDb);
        report_tally(name, t);
        bench_.progress("%s: %d of %d readings outside %.1f dB", name, t.esn0_misses, t.decoded,
                        kEsn0Tolerance);
        BurstTally& p = pooled[kind];
        p.bursts += t.bursts;
        p.decoded += t.decoded;
        p.sum_db += t.sum_db;
        p.square_db += t.square_db;
        p.esn0_misses += t.esn0_misses;
        p.worst_db = std::fabs(t.worst_db) > std::fabs(p.worst_db) ? t.worst_db : p.worst_db;
      }
    }
    double mean[2];
    double deviation[2];
    double outside[2];
    for (int kind = 0; kind < 2; ++kind) {
      const BurstTally& p = pooled[kind];
      const int count = std::max(1, p.decoded);
      mean[kind] = p.sum_db / count;
      deviation[kind] = std::sqrt(std::max(0.0, p.square_db / count - mean[kind] * mean[kind]));
      outside[kind] = double(p.esn0_misses) / count;
      bench_.progress("%s, both rates: %d of %d decoded, mean error %+.3f dB, standard deviation "
                      "%.3f dB, worst %+.2f dB, %d outside %.1f dB (fraction %.4f)",
                      kind == 0 ? "combined at 12 dB each" : "A alone at 15 dB", p.decoded,
                      p.bursts, mean[kind], deviation[kind], p.worst_db, p.esn0_misses,
                      kEsn0Tolerance, outside[kind]);
    }
    bench_.check(pooled[0].decoded >= 2 * bursts * 9 / 10 && pooled[1].decoded >= 2 * bursts * 9 / 10,
                 "at least 90 %% of the bursts decoded (%d and %d of %d)", pooled[0].decoded,
                 pooled[1].decoded, 2 * bursts);
    bench_.check(std::fabs(mean[0] - mean[1]) <= kMeanTolerance,
                 "combined mean error %+.3f dB within %.1f dB of A alone's %+.3f dB", mean[0],
                 kMeanTolerance, mean[1]);
    bench_.check(outside[0] <= outside[1], "combined fraction outside %.1f dB %.4f at most A "
                 "alone's %.4f", kEsn0Tolerance, outside[0], outside[1]);
  }

  // -------------------------------------------------------------------------
  // Channel scheduling
  // -------------------------------------------------------------------------
  template <class Next, class Done>
  void run_jobs(Next next_job, Done done) {
    bool more = true;
    while (bench_.running()) {
      // Hand queued bursts to idle channels
      for (int c = 0; c < kChannels; ++c) {
        if (!channels_[c].busy) {
          if (pending_.empty() && more) {
            more = next_job();
          }
          if (!pending_.empty()) {
            start(channels_[c], pending_.front());
            pending_.pop_front();
          }
        }
      }
      bool any = false;
      for (const auto& ch : channels_) {
        any = any || ch.busy;
      }
      if (!any && !more && pending_.empty()) {
        break;
      }
      round(done);
    }
  }

  void queue(const Job& job) { pending_.push_back(job); }

  // Plusarg +NAME=TEXT, or empty
  std::string plusarg_text(const char* name) const {
    const std::string head = std::string("+") + name + "=";
    const char* match = context_->commandArgsPlusMatch(head.c_str() + 1);
    if (match == nullptr || std::strncmp(match, head.c_str(), head.size()) != 0) {
      return "";
    }
    return match + head.size();
  }

  // Ingress gain of a channelizer frame. A step at tap sample s reaches the answer of the tap
  // sample whose last frame is at least the DDC's delay after the step's frame.
  int ingress_gain(const Channel& ch, uint32_t frame) const {
    if (!ch.started) {
      return kGainReset;
    }
    const int frames = sample_frames(ch.job.rate);
    const int64_t offset = int64_t(frame - ch.frame_base) - (frames - 1) +
                           kHistoryDelay[std::min(ch.job.rate, 5)];
    return ch.generator.gain_code_at(double(ch.sample_base) + double(offset) / frames);
  }

  // Announce the frames of a channel's next tap sample to its gain history: every frame whose
  // gain changes, and the sample's last frame so that old changes retire
  void announce_frames(Channel& ch, int c) {
    const int frames = sample_frames(ch.job.rate);
    for (int k = 0; k < frames && bench_.running(); ++k) {
      const uint32_t frame = ch.frame_next + uint32_t(k);
      const int gain = ingress_gain(ch, frame);
      if (gain == ch.announced_gain && k != frames - 1) {
        continue;
      }
      if (gain != ch.announced_gain) {
        ch.change_frames.push_back(frame);
        while (int32_t(frame - ch.change_frames.front()) >= kHistoryFrames) {
          ch.change_frames.pop_front();
        }
        ch.most_changes = std::max(ch.most_changes, int(ch.change_frames.size()));
      }
      ch.announced_gain = gain;
      top_->history_valid = 1;
      top_->history_channel = c;
      top_->history_frame = frame & 0xffff;
      top_->history_gain = gain;
      clock();
      top_->history_valid = 0;
    }
    ch.frame_next += uint32_t(frames);
  }

  void start(Channel& ch, const Job& job) {
    ch.busy = true;
    ch.job = job;
    ch.state = kSearch;
    ch.first = true;
    ch.search_slots = 2;
    ch.epoch = (ch.epoch + 1) & 0xffff;
    ch.coded.assign(job.full_frame ? coded_symbols(job.payload) : 64, 0);
    for (auto& bit : ch.coded) {
      bit = random_.coin();
    }
    ch.correlator.reset();
    ch.track_symbol = -1.0;
    ch.polarity = 0;
    ch.frame_index = 0;
    ch.errors = 0;
    ch.first_error = -1;
    ch.last_error = -1;
    ch.stretch_symbols.fill(0);
    ch.stretch_errors.fill(0);
    ch.locked = 0;
    ch.lol_symbol = -1.0;
    ch.track_count = 0;
    ch.esn0_sum = 0.0;
    ch.esn0_count = 0;
    ch.word_error_sum = 0.0;
    ch.outcome = Outcome::kPending;
    ch.last_share = 0;
    ch.error_run = 0;
    ch.longest_run = 0;

    // Residual carrier of the search: 0.25 bin RMS, limited to one bin
    Link link;
    link.esn0_db = job.esn0_db;
    link.noise_rms = std::exp(random_.uniform(std::log(job.noise_min), std::log(job.noise_max)));
    const double bin = bin_cycles(job.rate);
    link.freq_cycles = std::max(-bin, std::min(bin, 0.25 * bin * random_.gauss()));
    link.phase = random_.uniform();
    link.clock_ppm = random_.uniform(-20.0, 20.0);
    link.fade_enable = job.fade;
    link.fade_symbol = job.fade_symbol;
    link.tap_filter = tap_filter_;
    link.rate = job.rate;
    link.gain_steps = job_steps(job);
    if (history_) {
      link.gain_code = kGainReset;
    }
    ch.started = true;
    ch.frame_base = ch.frame_next;
    ch.sample_base = ch.stream;
    ch.largest_change = 0;
    ch.most_changes = 0;
    ch.change_frames.clear();
    ch.last_gain = -1;

    // TIMING starts HIT_APPLY_FRAMES after the detecting window, two slots from now
    const double timing_symbol = job.window_end + apply_symbols(job.rate);
    ch.burst_sample = ch.stream + 2;
    link.timing_phase = timing_symbol * kSamplesPerSymbol / (1.0 + link.clock_ppm * 1e-6);
    ch.generator.start(link, burst_bits(kSyncWord, ch.coded), ch.burst_sample, random_.next());

    // Carrier the loop should report, as a 64 kS/s NCO word
    ch.true_word = link.freq_cycles * kSamplesPerSymbol * symbol_rate(job.rate) / 64000.0 *
                   4294967296.0;

    // Take the search's word from a carrier anywhere in +/-1.5 kHz, a quarter at the edges
    ch.nco = nco_word(int(&ch - channels_));
    if (job.wide_carrier) {
      const double hz = random_.uniform() < 0.25 ? (random_.coin() ? 1500.0 : -1500.0)
                                                 : random_.uniform(-1500.0, 1500.0);
      ch.nco = uint32_t(int32_t(std::lround(hz / 64000.0 * 4294967296.0)));
    }
    ch.true_esn0 = std::pow(10.0, job.esn0_db / 10.0);
    ch.true_share = 0.0;
    if (job.combined) {
      start_b(ch, job, link);
    }
  }

  // A lane's detecting window at the search tap: the burst's carrier at the search's word plus
  // the residual, and the tracking tap's white noise at the search tap's rate
  fftshift::LaneWindow search_window(const Channel& ch, const Link& link,
                                     const std::vector<uint8_t>& bits) {
    const double rate = symbol_rate(ch.job.rate);
    const double per_symbol = kSearchTapRate / rate;
    const double rms = link.noise_rms * std::sqrt(kSearchTapRate / (kSamplesPerSymbol * rate));
    const double amplitude = link.gain * std::sqrt(std::pow(10.0, link.esn0_db / 10.0) * 2.0 *
                                                   link.noise_rms * link.noise_rms / kSamplesPerSymbol);
    const double hz = double(int32_t(ch.nco)) * 64000.0 / 4294967296.0 +
                      link.freq_cycles * kSamplesPerSymbol * rate;
    Random noise(random_.next());
    return fftshift::search_window(int(window_points(ch.job.rate)), kWindowIndex,
                                   [&](int sample, int last) {
      const double t = ch.job.window_end - double(last - sample) / per_symbol;
      double xi = rms * noise.gauss();
      double xq = rms * noise.gauss();
      const int symbol = int(std::floor(t));
      if (symbol >= 0 && symbol < int(bits.size())) {
        const double value = bits[size_t(symbol)] ? -amplitude : amplitude;
        const double theta = 2.0 * M_PI * (link.phase + hz * t / rate);
        xi += value * std::cos(theta);
        xq += value * std::sin(theta);
      }
      return std::complex<int>(fftshift::clamp16(xi), fftshift::clamp16(xq));
    });
  }

  // Antenna B: the same burst, carrier and clock at its own phase, noise, level and fading
  void start_b(Channel& ch, const Job& job, const Link& link) {
    Link b = link;
    const double symbol_cycles = 1.0 / kSamplesPerSymbol;
    const int length = int(burst_bits(kSyncWord, ch.coded).size());
    b.esn0_db = job.esn0_b_db;
    b.noise_rms = link.noise_rms * std::pow(10.0, job.b_level_db / 20.0);
    b.gain = job.b_signal ? 1.0 : 0.0;
    b.fall_db = job.b_fall_db;
    double turn_hz = job.b_turn_hz;
    double phase = job.b_phase < 0.0 ? random_.uniform() : job.b_phase;
    if (job.b_turn_through) {
      // Half a turn from the sync word's end to the burst's end, antiphase in the middle
      turn_hz = 0.5 * symbol_rate(job.rate) / double(length - kSyncEnd);
      const double middle = 0.5 * double(kSyncEnd + length) * kSamplesPerSymbol - link.timing_phase;
      phase = 0.5 - turn_hz / symbol_rate(job.rate) * symbol_cycles * middle;
    }
    b.freq_cycles = link.freq_cycles + turn_hz / symbol_rate(job.rate) * symbol_cycles;
    b.phase = link.phase + phase;
    // An absent B carries other symbols in the frame, so that any weight on it shows as errors
    std::vector<uint8_t> coded_b = ch.coded;
    if (job.b_absent) {
      for (auto& bit : coded_b) {
        bit = random_.coin();
      }
    }
    ch.generator_b.start(b, burst_bits(kSyncWord, coded_b), ch.burst_sample, random_.next());

    // Give the lanes the shifts of their detecting window by the rule of wr_fft, with each
    // lane's search tap through the search buffer's quantizer and the unit's transform
    const std::array<fftshift::LaneWindow, 2> windows = {
        search_window(ch, link, burst_bits(kSyncWord, ch.coded)),
        search_window(ch, b, burst_bits(kSyncWord, coded_b))};
    const fftshift::Result hit = fftshift::window_shifts(windows, kSearchRange);
    ch.lane_shift[0] = hit.shift[0];
    ch.lane_shift[1] = hit.shift[1];
    for (int lane = 0; lane < 2; ++lane) {
      ++shifts_seen_[size_t(lane)][size_t(std::min(hit.shift[size_t(lane)], 7))];
    }
    ch.b_gain_offset = int(std::lround(2.0 * job.b_level_db));

    // Truth at the end of the frame
    const bool b_counts = job.b_signal && !job.b_absent;
    const double b_end = b_counts ? std::pow(10.0, (job.esn0_b_db - job.b_fall_db) / 10.0) : 0.0;
    ch.true_share = b_end / (ch.true_esn0 + b_end);
    ch.true_esn0 += b_end;
  }

  template <class Done>
  void round(Done done) {
    for (int c = 0; c < kChannels && bench_.running(); ++c) {
      issue_slot(c);
      for (int i = 0; i < kSlotCycles; ++i) {
        clock();
      }
    }
    for (auto& ch : channels_) {
      if (ch.busy && ch.outcome != Outcome::kPending && ch.state == kSearch) {
        done(ch);
        ch.busy = false;
      }
    }
    ++frame_;
  }

  void finish_burst(Channel& ch, Outcome outcome) {
    if (ch.outcome == Outcome::kPending) {
      ch.outcome = outcome;
    }
    ch.state = kSearch;
    ch.first = true;
  }

  void issue_slot(int c) {
    Channel& ch = channels_[c];
    if (ch.busy && ch.state == kSearch && !ch.first && ch.outcome == Outcome::kPending) {
      if (--ch.search_slots <= 0) {
        ch.state = kTiming;
        ch.first = true;
      }
    }
    Tap tap;
    tap.channel = c;
    tap.epoch = ch.epoch;
    tap.state = ch.state;
    tap.first = ch.first;
    tap.frame = frame_ & 0xffff;
    tap.rate = ch.job.rate;
    tap.timing_block = ch.job.timing_block;
    tap.loop_kp = kLoopKp;
    tap.loop_ki = kLoopKi;
    tap.timing_gain = kTimingGain;
    tap.lock_windows = kLockWindows;
    tap.nco_word = ch.nco;
    tap.timing_offset = ch.timing_offset;
    tap.stamp = (uint64_t(c) << 48) | ch.stream;
    tap.track_valid = true;
    ch.generator.sample(ch.stream, tap.xi, tap.xq);
    tap.gain = ch.generator.gain_code(ch.stream);
    if (ch.job.combined) {
      tap.antenna = kAntennaCombined;
      tap.combine_span = combine_span_;
      tap.lane_weighted = ch.job.b_absent ? 1 : 3;
      tap.lane_shift0 = ch.job.b_absent ? 0 : ch.lane_shift[0];
      tap.lane_shift1 = ch.job.b_absent ? 0 : ch.lane_shift[1];
      tap.lane1_valid = !ch.job.b_absent;
      ch.generator_b.sample(ch.stream, tap.yi, tap.yq);
    }
    if (history_) {
      // The slot's frame is the sample's last frame, as in the chain
      announce_frames(ch, c);
      tap.frame = (ch.frame_next - 1) & 0xffff;
      const bool lane_state = ch.state == kTiming || ch.state == kTrack || ch.state == kFrame;
      if (lane_state && ch.last_gain >= 0) {
        ch.largest_change = std::max(ch.largest_change, std::abs(tap.gain - ch.last_gain));
      }
      ch.last_gain = lane_state ? tap.gain : -1;
    }
    if (ch.state == kTrack && ch.first) {
      ch.track_symbol = ch.generator.burst_time(ch.stream);
    }
    ++ch.stream;
    tap.lane1_gain = std::min(127, std::max(0, tap.gain + ch.b_gain_offset));
    ch.first = false;
    drive_tap(top_, tap, true);
    drive_lane1(top_, tap);
  }

  // The event outputs are always ready, as wr_ctx takes a lane event at once
  void clock() {
    const bool tsrch_valid = top_->tsrch_valid;
    Event tsrch_event;
    if (tsrch_valid) {
      tsrch_event.code = top_->tsrch_code;
      tsrch_event.channel = top_->tsrch_channel;
      tsrch_event.epoch = top_->tsrch_epoch;
      tsrch_event.aux = top_->tsrch_aux;
    }
    const bool trk_valid = top_->trk_valid;
    Event trk_event;
    if (trk_valid) {
      trk_event.code = top_->trk_code;
      trk_event.channel = top_->trk_channel;
      trk_event.epoch = top_->trk_epoch;
    }
    tick(context_, top_);
    bench_.count_cycle();
    top_->tap_valid = 0;
    if (tsrch_valid) {
      on_event(tsrch_event);
    }
    if (trk_valid) {
      on_event(trk_event);
    }
    if (top_->symbol_valid) {
      on_symbol();
    }
  }

  // wr_ctx's part: apply the lane's events before the channel's next slot
  void on_event(const Event& event) {
    Channel& ch = channels_[event.channel];
    if (!ch.busy || event.epoch != ch.epoch) {
      return;
    }
    if (event.code == kTimingDone && ch.state == kTiming) {
      ch.state = kTrack;
      ch.first = true;
      ch.timing_offset = int(event.aux & 15);
      ch.track_count = 0;
    } else if (event.code == kNoTiming && ch.state == kTiming) {
      finish_burst(ch, Outcome::kNoTiming);
    } else if (event.code == kLossOfLock && (ch.state == kTrack || ch.state == kFrame)) {
      ch.lol_symbol = ch.generator.burst_time(ch.stream);
      finish_burst(ch, Outcome::kLostLock);
    }
  }

  // wr_fsync's part: find the sync word, then compare the frame's decisions
  void on_symbol() {
    const int c = top_->symbol_channel;
    Channel& ch = channels_[c];
    if (!ch.busy || top_->symbol_epoch != ch.epoch) {
      return;
    }
    const bool bit = (top_->symbol_soft & 8) != 0;
    const uint64_t sample = top_->symbol_stamp & 0xffffffffffffull;
    if (ch.state == kTrack) {
      ++ch.track_count;
      const int found = ch.correlator.push(bit, kSyncWord, kTolerance);
      if (found != 0) {
        // The symbol that ends the sync word holds most of its samples in burst symbol 127
        const int symbol = ch.generator.symbol_at(sample - kSamplesPerSymbol / 2);
        if (symbol != kSyncEnd - 1) {
          finish_burst(ch, Outcome::kWrongSync);
        } else if (ch.track_symbol > kSyncStart - kEarlySymbols) {
          finish_burst(ch, Outcome::kLate);
        } else if (!ch.job.full_frame) {
          finish_burst(ch, Outcome::kDecoded);
        } else {
          ch.polarity = found;
          ch.state = kFrame;
          ch.first = true;
          ch.frame_index = 0;
        }
      } else if (ch.track_count >= kNoSyncSymbols) {
        finish_burst(ch, ch.track_symbol > kSyncStart - kEarlySymbols ? Outcome::kLate
                                                                      : Outcome::kNoSync);
      }
    } else if (ch.state == kFrame) {
      const bool decided = ch.polarity > 0 ? bit : !bit;
      const int stretch = stretch_of(ch.job, double(kSyncEnd + ch.frame_index) + 0.5);
      ++ch.stretch_symbols[size_t(stretch)];
      if (decided != bool(ch.coded[ch.frame_index])) {
        ++ch.stretch_errors[size_t(stretch)];
        ch.longest_run = std::max(ch.longest_run, ++ch.error_run);
        ++ch.errors;
        if (ch.errors == 1) {
          ch.first_error = ch.frame_index;
        }
        ch.last_error = ch.frame_index;
      } else {
        ch.error_run = 0;
      }
      if (top_->symbol_locked) {
        ++ch.locked;
      }
      ch.esn0_sum += top_->symbol_esn0 / 256.0;
      ++ch.esn0_count;
      const double word_error = double(int32_t(top_->symbol_loop_word - ch.nco)) -
                                ch.true_word;
      const double hz = word_error * 64000.0 / 4294967296.0;
      ch.word_error_sum += hz * hz;
      ch.last_esn0 = top_->symbol_esn0 / 256.0;
      ch.last_word_hz = hz;
      ch.last_share = top_->symbol_b_share;
      ++ch.frame_index;
      if (ch.frame_index == int(ch.coded.size())) {
        finish_burst(ch, Outcome::kDecoded);
      }
    }
  }

  // Gain steps of a job in burst symbols, from its profile or its plan
  static std::vector<GainStep> job_steps(const Job& job) {
    std::vector<GainStep> steps;
    if (job.plan.empty()) {
      const std::vector<int> walk = profile_steps(job.profile);
      for (size_t k = 0; k < walk.size(); ++k) {
        steps.push_back({job.profile_symbol + double(k) * step_symbols(job.rate), walk[k]});
      }
    }
    for (const auto& step : job.plan) {
      steps.push_back({job.profile_symbol + step.ms * step_symbols(job.rate), step.steps});
    }
    return steps;
  }

  // Mark where a job's steps turn back and where they end
  static void mark_profile(Job& job) {
    int furthest = 0;
    for (const GainStep& step : job_steps(job)) {
      if (std::abs(step.steps) > furthest) {
        furthest = std::abs(step.steps);
        job.profile_turn = step.symbol;
      }
      job.profile_end = step.symbol;
    }
  }

  // Stretch of the frame that a burst symbol falls in, against the job's gain steps
  static int stretch_of(const Job& job, double symbol) {
    if (job.plan.empty() && job.profile == kNoSteps) {
      return kBefore;
    }
    if (symbol < job.profile_symbol) {
      return kBefore;
    }
    if (symbol <= job.profile_turn) {
      return kStepAway;
    }
    if (symbol <= job.profile_end) {
      return kStepBack;
    }
    return symbol <= job.profile_end + kSettleSymbols ? kSettle : kAfter;
  }

  static uint32_t nco_word(int c) { return 0x10000000u + uint32_t(c) * 0x01000000u; }

  void reset() {
    top_->rst_n = 0;
    top_->tsrch_ready = 1;
    top_->trk_ready = 1;
    top_->gain_from_history = 0;
    top_->history_valid = 0;
    drive_tap(top_, Tap(), false);
    drive_lane1(top_, Tap());
    for (int i = 0; i < kResetCycles; ++i) {
      tick(context_, top_);
      bench_.count_cycle();
    }
    top_->rst_n = 1;
  }

  VerilatedContext* context_;
  Vtb_lane* top_;
  Bench& bench_;
  Random random_;
  bool tap_filter_ = false;
  bool history_ = false;
  int block_frames_ = 64;
  int combine_span_ = 0;
  std::array<std::array<int, 8>, 2> shifts_seen_{};
  Channel channels_[kChannels];
  std::deque<Job> pending_;
  uint32_t frame_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_lane>(context.get());
  const char* mode_arg = context->commandArgsPlusMatch("mode=");
  std::string mode = "ber";
  if (mode_arg != nullptr && std::strncmp(mode_arg, "+mode=", 6) == 0) {
    mode = mode_arg + 6;
  }
  const std::string name = "lane_" + mode;
  Bench bench(context.get(), name.c_str(), 400000000ull);
  LaneTest test(context.get(), top.get(), bench);
  const int status = test.run(mode);
  top->final();
  return status;
}
