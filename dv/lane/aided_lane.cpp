// Tracking lane at the aided detection phases

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_lane.h"
#include "lane_bench.h"
#include "lane_env.h"
#include "wr_air.h"

using namespace lane;

namespace {

constexpr int kSlotCycles = 34;
constexpr int kResetCycles = 20;
constexpr uint32_t kSyncWord = 0x1ACFFC1Du;
constexpr int kNoSyncSymbols = 128;
constexpr int kEarlySymbols = 4;
constexpr int kGainReset = 48;

// The release's R1 target, and the decode target of weak aided bursts
constexpr double kR1Target = 0.95;
constexpr double kDecodeTarget = 0.9;
constexpr int kDecodeBursts = 64;

// Recommended channel settings
constexpr int kLoopKp = 5;
constexpr int kLoopKi = 9;
constexpr int kTimingGain = 4;
constexpr int kLockWindows = 4;

enum class Outcome { kPending, kGood, kNoTiming, kLate, kNoSync, kWrongSync, kLostLock, kCrc };

struct Job {
  int rate = 1;
  int timing_block = 3;
  double window_end = 16.0;  // detecting window's end, in burst symbols
  double esn0_db = 3.0;
  bool given_error = false;  // search frequency error from a hit, else 0.25 bin RMS
  double error_hz = 0.0;
  bool decode = false;       // run the whole frame through the decoder
  int tolerance = 4;
  int payload = 16;
  int cell = 0;
};

struct Channel {
  bool busy = false;
  int state = kSearch;
  bool first = true;
  uint32_t epoch = 0;
  int search_slots = 0;
  Job job;
  Generator generator;
  wr::Frame frame;
  std::vector<uint8_t> coded;
  std::vector<int> soft;
  int errors = 0;        // hard decisions of the frame against the coded symbols
  int error_run = 0;
  int longest_run = 0;
  uint64_t stream = 0;
  int timing_offset = 0;
  double track_symbol = -1.0;
  int track_count = 0;
  Correlator correlator;
  int polarity = 0;
  uint32_t nco = 0;
  Outcome outcome = Outcome::kPending;
};

struct Tally {
  int bursts = 0;
  int good = 0;
  int no_timing = 0;
  int late = 0;
  int no_sync = 0;
  int wrong = 0;
  int lost = 0;
  int crc = 0;
  int early = 0;  // in TRACK at least 4 symbols before the sync word, found or not

  void add(const Channel& ch) {
    const Outcome outcome = ch.outcome;
    ++bursts;
    if (ch.track_symbol >= 0.0 && ch.track_symbol <= kSyncStart - kEarlySymbols) ++early;
    switch (outcome) {
      case Outcome::kGood: ++good; break;
      case Outcome::kNoTiming: ++no_timing; break;
      case Outcome::kLate: ++late; break;
      case Outcome::kNoSync: ++no_sync; break;
      case Outcome::kWrongSync: ++wrong; break;
      case Outcome::kCrc: ++crc; break;
      default: ++lost; break;
    }
  }
};

class AidedLane {
 public:
  AidedLane(VerilatedContext* context, Vtb_lane* top, Bench& bench)
      : context_(context), top_(top), bench_(bench), random_(bench.seed() * 31 + 7) {}

  int run(const std::string& mode) {
    const auto start = std::chrono::steady_clock::now();
    reset();
    if (mode == "r1_aided") {
      run_r1();
    } else if (mode == "decode_aided") {
      run_decode();
    } else {
      bench_.error("unknown mode %s", mode.c_str());
    }
    const double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    bench_.progress("run time %.1f s for %llu cycles", seconds,
                    (unsigned long long)bench_.cycles());
    return bench_.finish();
  }

 private:
  // R1 over the windows that only the aided test reports: by default the detecting window ends
  // 8 to 16 symbols after the preamble's start, so it holds a quarter to a half of carrier.
  // +first_end and +last_end move the phases, for a run at the release's phases, and +low_cdb
  // and +high_cdb give the Es/N0 range in tenths of a dB.
  void run_r1() {
    const int trials = int(plusarg(context_, "trials", 12));
    const int first_end = int(plusarg(context_, "first_end", 8));
    const int last_end = int(plusarg(context_, "last_end", 16));
    const double low_db = 0.1 * double(plusarg(context_, "low_cdb", 20));
    const double high_db = 0.1 * double(plusarg(context_, "high_cdb", 30));
    std::deque<Job> jobs;
    for (int rate : {1, 5}) {
      for (int block = 0; block < 4; ++block) {
        for (int end = first_end; end < last_end; ++end) {
          for (int trial = 0; trial < trials; ++trial) {
            Job job;
            job.rate = rate;
            job.timing_block = block;
            job.window_end = end + random_.uniform(0.0, 1.0);
            job.esn0_db = random_.uniform(low_db, high_db);
            job.payload = 8;
            job.cell = (rate == 1 ? 0 : 4) + block;
            jobs.push_back(job);
          }
        }
      }
    }
    bench_.progress("r1 aided: %zu bursts at %.1f to %.1f dB, detecting windows ending %d to %d "
                    "symbols after the preamble's start, %d a phase and cell",
                    jobs.size(), low_db, high_db, first_end, last_end, trials);
    Tally tally[8];
    std::vector<int> misses_by_end(last_end, 0);
    run_jobs(jobs, [&](Channel& ch) {
      tally[ch.job.cell].add(ch);
      if (ch.outcome != Outcome::kGood) ++misses_by_end[int(ch.job.window_end)];
    });
    std::string misses;
    for (int end = first_end; end < last_end; ++end) {
      misses += " " + std::to_string(end) + ":" + std::to_string(misses_by_end[end]);
    }
    bench_.progress("r1 aided: misses by detecting window end (symbol:count):%s", misses.c_str());
    for (int cell = 0; cell < 8; ++cell) {
      const Tally& t = tally[cell];
      const int rate = cell < 4 ? 1 : 5;
      const double fraction = double(t.good) / std::max(1, t.bursts);
      bench_.progress("%.1f symbols/s, block %d symbols: %d/%d = %.3f (no timing %d, TRACK late "
                      "%d, no sync %d, wrong sync %d, lost lock %d); in TRACK early %d/%d = %.3f",
                      symbol_rate(rate), 8 * (cell % 4 + 1), t.good, t.bursts, fraction,
                      t.no_timing, t.late, t.no_sync, t.wrong, t.lost, t.early, t.bursts,
                      double(t.early) / std::max(1, t.bursts));
      bench_.check(fraction >= kR1Target,
                   "%.1f symbols/s, block %d: %.3f of bursts in TRACK %d symbols before the sync "
                   "word with the sync found, >= %.2f",
                   symbol_rate(rate), 8 * (cell % 4 + 1), fraction, kEarlySymbols, kR1Target);
    }
  }

  // Weak aided bursts from their search hits to the decoded frame, at 2 dB and 62.5 symbols/s.
  // TIMING_BLOCK keeps its reset value (16 symbols) unless +block gives its code.
  void run_decode() {
    const int block = int(plusarg(context_, "block", 1));
    const std::string path = plusarg_text("hits");
    FILE* file = path.empty() ? nullptr : std::fopen(path.c_str(), "r");
    if (file == nullptr) {
      bench_.error("cannot read the search hits '%s' (+hits=, from make run-search_aided_hits)",
                   path.c_str());
      return;
    }
    std::deque<Job> jobs;
    int bursts = 0;
    int no_hit = 0;
    int aided = 0;
    int found = 0, is_aided = 0;
    double end = 0.0, error_hz = 0.0;
    while (std::fscanf(file, "%d %d %lf %lf", &found, &is_aided, &end, &error_hz) == 4) {
      ++bursts;
      if (!found) {
        ++no_hit;
        continue;
      }
      aided += is_aided;
      Job job;
      job.rate = 1;
      job.timing_block = block;
      job.window_end = end;
      job.esn0_db = 2.0;
      job.given_error = true;
      job.error_hz = error_hz;
      job.decode = true;
      job.tolerance = 4;
      job.payload = random_.range(8, 32);
      jobs.push_back(job);
    }
    std::fclose(file);
    bench_.progress("decode aided: %d bursts at 2.0 dB, 62.5 symbols/s, TOLERANCE 4, blocks of %d "
                    "symbols: %d without a hit, %d hits, %d of them from the aided test alone",
                    bursts, 8 * (block + 1), no_hit, int(jobs.size()), aided);
    if (bursts < kDecodeBursts) {
      bench_.error("only %d bursts in %s, at least %d needed", bursts, path.c_str(),
                   kDecodeBursts);
    }
    Tally tally;
    long decoded_errors = 0;
    long decoded_symbols = 0;
    run_jobs(jobs, [&](Channel& ch) {
      tally.add(ch);
      bench_.progress("burst: window end %.2f symbols, error %+.2f Hz, %d bytes: %s, %d of %zu "
                      "decisions wrong, at most %d in a row",
                      ch.job.window_end, ch.job.error_hz, ch.job.payload, outcome_name(ch.outcome),
                      ch.errors, ch.soft.size(), ch.longest_run);
      if (ch.outcome == Outcome::kGood) decoded_errors += ch.errors;
      if (ch.outcome == Outcome::kGood) decoded_symbols += long(ch.soft.size());
    });
    const double fraction = double(tally.good) / std::max(1, bursts);
    bench_.progress("decode aided: %d of %d bursts decoded with a good CRC (%.3f); lost without "
                    "a hit %d, without timing %d, TRACK late %d, without the sync word %d, on a "
                    "wrong sync %d, by loss of lock %d, with a bad CRC %d",
                    tally.good, bursts, fraction, no_hit, tally.no_timing, tally.late,
                    tally.no_sync, tally.wrong, tally.lost, tally.crc);
    bench_.progress("decode aided: uncoded symbol error rate of the decoded frames %.2e over %ld "
                    "symbols", double(decoded_errors) / std::max(1L, decoded_symbols),
                    decoded_symbols);
    bench_.check(fraction >= kDecodeTarget, "%.3f of bursts decoded, >= %.2f", fraction,
                 kDecodeTarget);
  }

  static const char* outcome_name(Outcome outcome) {
    switch (outcome) {
      case Outcome::kGood: return "decoded";
      case Outcome::kNoTiming: return "no timing";
      case Outcome::kLate: return "TRACK late";
      case Outcome::kNoSync: return "no sync";
      case Outcome::kWrongSync: return "wrong sync";
      case Outcome::kLostLock: return "lost lock";
      case Outcome::kCrc: return "bad CRC";
      default: return "pending";
    }
  }

  std::string plusarg_text(const char* name) const {
    const std::string head = std::string("+") + name + "=";
    const char* match = context_->commandArgsPlusMatch(head.c_str() + 1);
    if (match == nullptr || std::strncmp(match, head.c_str(), head.size()) != 0) return "";
    return match + head.size();
  }

  // Hand the jobs to idle channels until every burst has ended
  template <class Done>
  void run_jobs(std::deque<Job>& jobs, Done done) {
    while (bench_.running()) {
      bool any = false;
      for (auto& ch : channels_) {
        if (!ch.busy && !jobs.empty()) {
          start(ch, jobs.front());
          jobs.pop_front();
        }
        any = any || ch.busy;
      }
      if (!any) break;
      round(done);
    }
  }

  void start(Channel& ch, const Job& job) {
    ch.busy = true;
    ch.job = job;
    ch.state = kSearch;
    ch.first = true;
    ch.search_slots = 2;
    ch.epoch = (ch.epoch + 1) & 0xffff;
    ch.correlator.reset();
    ch.track_symbol = -1.0;
    ch.track_count = 0;
    ch.polarity = 0;
    ch.soft.clear();
    ch.errors = 0;
    ch.error_run = 0;
    ch.longest_run = 0;
    ch.outcome = Outcome::kPending;

    // Encode a real frame for the decode, or random symbols after the sync word otherwise
    if (job.decode) {
      ch.frame.node = uint8_t(random_.range(0, 255));
      ch.frame.payload.assign(job.payload, 0);
      for (auto& byte : ch.frame.payload) byte = uint8_t(random_.range(0, 255));
      ch.coded = wr::conv_encode(wr::info_bits(ch.frame));
    } else {
      ch.coded.assign(64, 0);
      for (auto& bit : ch.coded) bit = random_.coin();
    }

    // Residual carrier: the hit's own error, or 0.25 bin RMS limited to one bin
    Link link;
    link.esn0_db = job.esn0_db;
    link.noise_rms = std::exp(random_.uniform(std::log(60.0), std::log(3000.0)));
    const double tap_rate = kSamplesPerSymbol * symbol_rate(job.rate);
    if (job.given_error) {
      link.freq_cycles = -job.error_hz / tap_rate;
    } else {
      const double bin = bin_cycles(job.rate);
      link.freq_cycles = std::max(-bin, std::min(bin, 0.25 * bin * random_.gauss()));
    }
    link.phase = random_.uniform();
    link.clock_ppm = random_.uniform(-20.0, 20.0);
    link.rate = job.rate;

    // TIMING starts HIT_APPLY_FRAMES after the detecting window, two slots from now
    const double timing_symbol = job.window_end + apply_symbols(job.rate);
    link.timing_phase = timing_symbol * kSamplesPerSymbol / (1.0 + link.clock_ppm * 1e-6);
    ch.generator.start(link, burst_bits(kSyncWord, ch.coded), ch.stream + 2, random_.next());
    ch.nco = 0x10000000u + uint32_t(&ch - channels_) * 0x01000000u;
  }

  template <class Done>
  void round(Done done) {
    for (int c = 0; c < kChannels && bench_.running(); ++c) {
      issue_slot(c);
      for (int i = 0; i < kSlotCycles; ++i) clock();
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
    if (ch.outcome == Outcome::kPending) ch.outcome = outcome;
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
    if (ch.state == kTrack && ch.first) ch.track_symbol = ch.generator.burst_time(ch.stream);
    ++ch.stream;
    tap.lane1_gain = tap.gain;
    ch.first = false;
    drive_tap(top_, tap, true);
    drive_lane1(top_, tap);
  }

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
    if (tsrch_valid) on_event(tsrch_event);
    if (trk_valid) on_event(trk_event);
    if (top_->symbol_valid) on_symbol();
  }

  // Apply the lane's events before the channel's next slot
  void on_event(const Event& event) {
    Channel& ch = channels_[event.channel];
    if (!ch.busy || event.epoch != ch.epoch) return;
    if (event.code == kTimingDone && ch.state == kTiming) {
      ch.state = kTrack;
      ch.first = true;
      ch.timing_offset = int(event.aux & 15);
      ch.track_count = 0;
    } else if (event.code == kNoTiming && ch.state == kTiming) {
      finish_burst(ch, Outcome::kNoTiming);
    } else if (event.code == kLossOfLock && (ch.state == kTrack || ch.state == kFrame)) {
      finish_burst(ch, Outcome::kLostLock);
    }
  }

  // Find the sync word with the channel's tolerance, then decode the frame's soft values
  void on_symbol() {
    Channel& ch = channels_[top_->symbol_channel];
    if (!ch.busy || top_->symbol_epoch != ch.epoch) return;
    const int soft = sign_extend(top_->symbol_soft, 4);
    const bool bit = soft < 0;
    const uint64_t sample = top_->symbol_stamp & 0xffffffffffffull;
    if (ch.state == kTrack) {
      ++ch.track_count;
      const int found = ch.correlator.push(bit, kSyncWord, ch.job.tolerance);
      if (found != 0) {
        const int symbol = ch.generator.symbol_at(sample - kSamplesPerSymbol / 2);
        if (symbol != kSyncEnd - 1) {
          finish_burst(ch, Outcome::kWrongSync);
        } else if (ch.track_symbol > kSyncStart - kEarlySymbols) {
          finish_burst(ch, Outcome::kLate);
        } else if (!ch.job.decode) {
          finish_burst(ch, Outcome::kGood);
        } else {
          ch.polarity = found;
          ch.state = kFrame;
          ch.first = true;
        }
      } else if (ch.track_count >= kNoSyncSymbols) {
        finish_burst(ch, ch.track_symbol > kSyncStart - kEarlySymbols ? Outcome::kLate
                                                                      : Outcome::kNoSync);
      }
    } else if (ch.state == kFrame) {
      ch.soft.push_back(ch.polarity > 0 ? soft : -soft);
      const bool wrong = (ch.soft.back() < 0) != (ch.coded[ch.soft.size() - 1] != 0);
      ch.error_run = wrong ? ch.error_run + 1 : 0;
      ch.errors += wrong ? 1 : 0;
      ch.longest_run = std::max(ch.longest_run, ch.error_run);
      if (ch.soft.size() == ch.coded.size()) {
        wr::Frame decoded;
        const bool good = wr::parse_info_bits(wr::viterbi_decode(ch.soft), decoded) &&
                          decoded.node == ch.frame.node && decoded.payload == ch.frame.payload;
        finish_burst(ch, good ? Outcome::kGood : Outcome::kCrc);
      }
    }
  }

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
  Channel channels_[kChannels];
  uint32_t frame_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_lane>(context.get());
  const char* mode_arg = context->commandArgsPlusMatch("mode=");
  std::string mode = "r1_aided";
  if (mode_arg != nullptr && std::strncmp(mode_arg, "+mode=", 6) == 0) mode = mode_arg + 6;
  const std::string name = "lane_" + mode;
  Bench bench(context.get(), name.c_str(), 400000000ull);
  AidedLane test(context.get(), top.get(), bench);
  const int status = test.run(mode);
  top->final();
  return status;
}
