// Ingress unit test

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_ingress.h"
#include "tb_util.h"
#include "wr_rng.h"

namespace {

constexpr int kAdcMax = 2047;
constexpr int kFrameSamples = 16;
constexpr int kResetCycles = 16;
constexpr int kFifoDepth = 8;
constexpr unsigned kGainReset = 48;
constexpr uint64_t kQuietCycles = 20;

// AGC settling: blocks of 1,024 noise samples, four cycles apart. A gain step reaches the next block
// from its fourth sample on, which moves that block's power by under 0.01 dB.
constexpr unsigned kSettleLog2 = 10;
constexpr int kSettleSamples = 1 << kSettleLog2;
constexpr int kSettleGap = 3;
constexpr unsigned kSettleTarget = 2048;
constexpr int kNoiseTrials = 16;
constexpr int kToneTrials = 2;
constexpr int kLeadBlocks = 8;
constexpr int kWalkBlocks = 12;
constexpr double kWalkDb = 9.0;
constexpr double kEdgeOffsetDb = 0.39;
constexpr double kBandDb = 0.37;
constexpr int kMedianBlocks = 5;
constexpr int kSettleLimitBlocks = 96;
constexpr int kHoldBlocks = 24;

// AGC attack: a steady input, then the same input 24 dB stronger
constexpr int kAttackLeadBlocks = 64;
constexpr int kAttackRiseBlocks = 8;
constexpr double kAttackRiseDb = 24.0;

struct Config {
  unsigned dc_shift = 10;
  unsigned power_log2 = 6;
  unsigned gain_target = 1024;
  bool freeze = false;
};

// Input of one phase: noise, a tone and a DC offset, in ADC steps
struct Signal {
  double noise = 300.0;
  double tone = 500.0;
  double tone_step = 0.0123;
  double dc_i = 300.0;
  double dc_q = -200.0;
};

int sign_extend(uint32_t value, int width) {
  const int shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

class IngressTest {
 public:
  IngressTest(VerilatedContext* context, Vtb_ingress* dut, tb::Bench* bench, wr::Rng* rng)
      : context_(context), dut_(dut), bench_(bench), rng_(rng) {
    inputs_ = std::fopen("inputs.txt", "w");
    outputs_ = std::fopen("outputs.txt", "w");
    drops_ = std::fopen("overflow.txt", "w");
    resets_ = std::fopen("resets.txt", "w");
    if (inputs_ == nullptr || outputs_ == nullptr || drops_ == nullptr || resets_ == nullptr) {
      bench_->error("cannot open the output files in the run folder");
    }
    dut_->rst_n = 0;
    dut_->s_axis_tvalid = 0;
    dut_->samples_ready = 0;
    apply(config_);
  }

  ~IngressTest() {
    for (FILE* file : {inputs_, outputs_, drops_, resets_}) {
      if (file != nullptr) std::fclose(file);
    }
  }

  void apply(const Config& config) {
    config_ = config;
    dut_->dc_shift = config.dc_shift;
    dut_->power_log2 = config.power_log2;
    dut_->gain_target = config.gain_target;
    dut_->agc_freeze = config.freeze;
  }

  // Change the settings with the pipeline empty on both sides
  void reconfigure(const Config& config) {
    idle(kQuietCycles);
    apply(config);
    idle(kQuietCycles);
  }

  void set_ready_chance(double chance) { ready_chance_ = chance; }

  // Hold reset with a transfer on offer, then offer one in the first cycle after it
  void reset(bool offer_after) {
    if (segment_ >= 0) {
      std::fprintf(resets_, "%d %llu\n", segment_, (unsigned long long)bench_->cycles());
    }
    dut_->rst_n = 0;
    dut_->s_axis_tvalid = 1;
    dut_->s_axis_tdata = 0x0123'0456;
    for (int n = 0; n < kResetCycles && bench_->running(); ++n) {
      cycle();
    }
    dut_->rst_n = 1;
    dut_->s_axis_tvalid = 0;
    ++segment_;
    accepted_ = 0;
    if (dut_->samples_valid) {
      bench_->error("queue not empty after reset");
    }
    if (dut_->gain_level != kGainReset || dut_->power_level != 0) {
      bench_->error("gain %u and power %u after reset", dut_->gain_level, dut_->power_level);
    }
    if (offer_after) {
      const bool taken = send_one(next_sample());
      if (!taken) {
        bench_->error("a transfer in the first cycle after reset was not taken");
      }
    }
  }

  // Send samples with gaps drawn from [min_gap, max_gap] cycles
  void send(int count, int min_gap, int max_gap) {
    for (int n = 0; n < count && bench_->running(); ++n) {
      idle(static_cast<uint64_t>(rng_->range(min_gap, max_gap)));
      send_one(next_sample());
    }
  }

  // Send one fixed sample count times, gap cycles apart
  void send_fixed(int i, int q, int count, uint64_t gap) {
    const uint32_t data =
        (static_cast<uint32_t>(static_cast<uint16_t>(q)) << 16) | static_cast<uint16_t>(i);
    for (int n = 0; n < count && bench_->running(); ++n) {
      idle(gap);
      send_one(data);
    }
  }

  void idle(uint64_t cycles) {
    dut_->s_axis_tvalid = 0;
    for (uint64_t n = 0; n < cycles && bench_->running(); ++n) {
      cycle();
    }
  }

  void set_signal(const Signal& signal) { signal_ = signal; }

  // Keep the per-sample files off for long runs that only look at the power meter
  void set_sample_log(bool on) { sample_log_ = on; }

  bool samples_valid() const { return dut_->samples_valid; }
  unsigned power_level() const { return dut_->power_level; }
  unsigned gain_level() const { return dut_->gain_level; }
  unsigned drops() const { return drop_count_; }
  unsigned pops() const { return pop_count_; }
  uint64_t accepted() const { return accepted_; }

 private:
  uint32_t next_sample() {
    phase_ += signal_.tone_step;
    auto rail = [&](double mean, double tone) {
      const double value = mean + tone + signal_.noise * rng_->normal();
      return static_cast<int>(std::lround(std::clamp(value, -2048.0, 2047.0)));
    };
    const int i = rail(signal_.dc_i, signal_.tone * std::cos(2.0 * M_PI * phase_));
    const int q = rail(signal_.dc_q, signal_.tone * std::sin(2.0 * M_PI * phase_));
    // The upper four bits of each rail repeat its sign
    return (static_cast<uint32_t>(static_cast<uint16_t>(q)) << 16) |
           static_cast<uint16_t>(i);
  }

  // Offer one transfer until it is taken; true if taken in its first cycle
  bool send_one(uint32_t data) {
    dut_->s_axis_tvalid = 1;
    dut_->s_axis_tdata = data;
    bool first = true;
    bool taken_first = false;
    while (bench_->running()) {
      const bool taken = cycle();
      if (taken) {
        taken_first = first;
        break;
      }
      first = false;
    }
    dut_->s_axis_tvalid = 0;
    return taken_first;
  }

  bool cycle() {
    const uint64_t now = bench_->cycles();
    dut_->timebase = 5'000'000ull + now * 25 / 2;
    dut_->samples_ready = ready_chance_ >= 1.0 ? 1 : rng_->chance(ready_chance_);

    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);

    // The stream is ready exactly when out of reset
    if (dut_->s_axis_tready != dut_->rst_n) {
      bench_->error("s_axis_tready %u with rst_n %u", dut_->s_axis_tready, dut_->rst_n);
    }
    const bool taken = dut_->rst_n && dut_->s_axis_tvalid && dut_->s_axis_tready;
    if (taken && sample_log_) {
      const int i = sign_extend(dut_->s_axis_tdata & 0xfff, 12);
      const int q = sign_extend((dut_->s_axis_tdata >> 16) & 0xfff, 12);
      std::fprintf(inputs_, "%d %llu %d %d %u %u %u %u %llu %u %u\n", segment_,
                   (unsigned long long)now, i, q, config_.dc_shift, config_.power_log2,
                   config_.gain_target, config_.freeze ? 1u : 0u,
                   (unsigned long long)dut_->timebase, dut_->power_level, dut_->gain_level);
    }
    if (taken) {
      ++accepted_;
    }
    if (dut_->rst_n && dut_->samples_valid && dut_->samples_ready) {
      if (sample_log_) {
        std::fprintf(outputs_, "%d %llu %d %d %u %llu %u\n", segment_, (unsigned long long)now,
                     sign_extend(dut_->samples_i, 16), sign_extend(dut_->samples_q, 16),
                     dut_->samples_frame_end, (unsigned long long)dut_->samples_stamp,
                     dut_->samples_gain);
      }
      ++pop_count_;
    }
    if (dut_->rst_n && dut_->overflow_event) {
      std::fprintf(drops_, "%d %llu\n", segment_, (unsigned long long)now);
      ++drop_count_;
    }

    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    bench_->step();
    return taken;
  }

  VerilatedContext* context_;
  Vtb_ingress* dut_;
  tb::Bench* bench_;
  wr::Rng* rng_;
  FILE* inputs_ = nullptr;
  FILE* outputs_ = nullptr;
  FILE* drops_ = nullptr;
  FILE* resets_ = nullptr;
  Config config_;
  Signal signal_;
  double phase_ = 0.0;
  double ready_chance_ = 1.0;
  bool sample_log_ = true;
  int segment_ = -1;
  uint64_t accepted_ = 0;
  unsigned drop_count_ = 0;
  unsigned pop_count_ = 0;
};

void run_model(IngressTest& test, tb::Bench& bench) {
  Config config;
  Signal signal;
  test.set_ready_chance(0.7);
  test.set_signal(signal);
  test.reset(false);

  bench.progress("AGC from reset towards target 1024, blocks of 64");
  test.reconfigure(config);
  test.send(4000, 16, 140);

  bench.progress("target 256");
  config.gain_target = 256;
  test.reconfigure(config);
  test.send(3000, 16, 140);

  bench.progress("frozen, target 4096");
  config.freeze = true;
  config.gain_target = 4096;
  test.reconfigure(config);
  test.send(1000, 16, 140);

  bench.progress("released");
  config.freeze = false;
  test.reconfigure(config);
  test.send(3000, 16, 140);

  bench.progress("blocks of 16, DC shift 6");
  config.power_log2 = 4;
  config.dc_shift = 6;
  test.reconfigure(config);
  test.send(1000, 16, 140);

  bench.progress("DC remover off");
  config.dc_shift = 0;
  test.reconfigure(config);
  test.send(800, 16, 140);

  bench.progress("strong input into saturation");
  signal.noise = 900.0;
  signal.tone = 900.0;
  signal.dc_i = 0.0;
  signal.dc_q = 0.0;
  test.set_signal(signal);
  config.dc_shift = 8;
  test.reconfigure(config);
  test.send(800, 16, 140);

  bench.progress("blocks of one sample");
  config.power_log2 = 0;
  test.reconfigure(config);
  test.send(200, 16, 40);
  test.idle(kQuietCycles);

  // At the reset gain step, input 845 leaves the gain stage as 13392, and 1376 and 1803 as 21808
  // and 28576. Their energies lie exactly on the upper edge of target 2511 (2511 x 71424) and on
  // the lower edge of target 21479 (21479 x 60160), where the gain must hold. Each edge gets two
  // whole windows of the AGC, so the second edge starts with an empty one.
  bench.progress("single samples exactly on the upper and lower band edges");
  test.reset(false);
  config = Config();
  config.dc_shift = 0;
  config.power_log2 = 0;
  config.gain_target = 2511;
  test.reconfigure(config);
  test.send_fixed(0, 845, 32, 16);
  config.gain_target = 21479;
  test.reconfigure(config);
  test.send_fixed(1376, 1803, 32, 16);
  test.idle(kQuietCycles);

  if (test.drops() != 0) {
    bench.error("%u samples dropped with the queue drained", test.drops());
  }
}

void run_flow(IngressTest& test, tb::Bench& bench) {
  Config config;
  config.dc_shift = 0;
  config.power_log2 = 15;
  test.reset(false);
  test.reconfigure(config);

  // Fill the queue with the channelizer held off
  bench.progress("burst of 14 with the output held off");
  test.set_ready_chance(0.0);
  test.send(14, 0, 0);
  test.idle(kQuietCycles);
  if (test.drops() != 14 - kFifoDepth) {
    bench.error("%u overflow pulses for 14 samples into a queue of %d", test.drops(), kFifoDepth);
  }
  if (!test.samples_valid()) {
    bench.error("queue empty after the burst");
  }

  // Drain and run bursts against random backpressure
  bench.progress("drain, then bursts against random backpressure");
  test.set_ready_chance(1.0);
  test.idle(kQuietCycles);
  if (test.pops() != kFifoDepth) {
    bench.error("%u samples out of a full queue of %d", test.pops(), kFifoDepth);
  }
  test.set_ready_chance(0.3);
  for (int burst = 0; burst < 20; ++burst) {
    test.send(12, 0, 2);
    test.idle(static_cast<uint64_t>(40));
  }
  test.set_ready_chance(1.0);
  test.idle(kQuietCycles);

  // Reset with the pipeline and the queue busy
  bench.progress("reset in mid-traffic, transfer in the first cycle after it");
  test.set_ready_chance(0.2);
  test.send(10, 1, 3);
  test.reset(true);
  test.set_ready_chance(0.8);
  test.send(40, 16, 140);
  test.idle(kQuietCycles);

  bench.progress("reset inside a frame");
  test.send(7, 16, 40);
  test.reset(true);
  config.power_log2 = 4;
  test.reconfigure(config);
  test.send(60, 16, 140);
  test.set_ready_chance(1.0);
  test.idle(kQuietCycles);
}


// Offset of a block's power from GAIN_TARGET x 2^16 in dB
double offset_db(unsigned power, unsigned target) {
  return 10.0 * std::log10(std::max(power, 1u) / (static_cast<double>(target) * 65536.0));
}

double median(std::vector<double> values) {
  std::sort(values.begin(), values.end());
  return values[values.size() / 2];
}

// Each trial starts from reset with noise whose power at the reset gain lies 0.39 dB below or above
// the target, and the last trials use a tone instead, whose power is the same in every block. An
// interferer 9 dB stronger (or a fade 9 dB weaker) for 12 blocks walks the gain
// away, and the walk back ends at the reset gain with the power just outside the dead band (after
// a fade the attack takes the gain back in one block and can land one step past it). The
// trial has settled once the median of the last five blocks is inside the band and the gain has
// held for 25 blocks in a row, and gives up 96 blocks after the walk back. Every block goes to
// blocks.txt for the checker.
void run_agc(IngressTest& test, tb::Bench& bench) {
  FILE* blocks = std::fopen("blocks.txt", "w");
  if (blocks == nullptr) {
    bench.error("cannot open blocks.txt in the run folder");
    return;
  }
  test.set_sample_log(false);
  test.set_ready_chance(1.0);
  Config config;
  config.dc_shift = 10;
  config.power_log2 = kSettleLog2;
  config.gain_target = kSettleTarget;

  const double gain = std::pow(10.0, kGainReset / 40.0);
  const double target_power = kSettleTarget * 65536.0;
  for (int trial = 0; trial < kNoiseTrials + kToneTrials && bench.running(); ++trial) {
    const int side = trial % 2 == 0 ? -1 : 1;
    const double level_db = side * kEdgeOffsetDb;
    const bool tone = trial >= kNoiseTrials;
    const char* kind = tone ? "tone" : "noise";

    // Rail power in ADC steps, less the rounding of the input
    const double rail_power = target_power * std::pow(10.0, level_db / 10.0) / (2.0 * gain * gain);
    const double level = tone ? std::sqrt(2.0 * rail_power - 1.0 / 6.0)
                              : std::sqrt(rail_power - 1.0 / 12.0);
    Signal signal;
    signal.noise = 0.0;
    signal.tone = 0.0;
    signal.dc_i = 0.0;
    signal.dc_q = 0.0;
    auto set_level = [&](double scale) {
      (tone ? signal.tone : signal.noise) = level * scale;
      test.set_signal(signal);
    };

    test.reset(false);
    test.reconfigure(config);
    int block = 0;
    auto run_block = [&](const char* phase) {
      test.send(kSettleSamples, kSettleGap, kSettleGap);
      test.idle(kQuietCycles);
      std::fprintf(blocks, "%d %d %s %s %d %u %u %u\n", trial, side, kind, phase, block,
                   test.power_level(), test.gain_level(), kSettleTarget);
      ++block;
    };

    // Lead-in at the edge, then the walk away
    set_level(1.0);
    for (int n = 0; n < kLeadBlocks && bench.running(); ++n) run_block("lead");
    set_level(std::pow(10.0, -side * kWalkDb / 20.0));
    for (int n = 0; n < kWalkBlocks && bench.running(); ++n) run_block("walk");

    // Back at the edge level: walk back, settle and hold
    set_level(1.0);
    std::vector<double> levels;
    bool arrived = false;
    int settled = -1;
    int after = 0;
    int inside = 0;
    unsigned last_gain = kGainReset;
    while (bench.running() && after < kSettleLimitBlocks + kHoldBlocks) {
      run_block("back");
      levels.push_back(offset_db(test.power_level(), kSettleTarget));
      // The gain read after a block applies from the next one on. The attack can take the walk
      // back after a fade one step past the reset gain, where the power is already inside.
      if (!arrived) {
        arrived = side < 0 ? test.gain_level() >= kGainReset : test.gain_level() <= kGainReset;
        continue;
      }
      ++after;
      const bool centred =
          levels.size() >= kMedianBlocks &&
          std::fabs(median(std::vector<double>(levels.end() - kMedianBlocks, levels.end()))) <=
              kBandDb;
      const bool held = test.gain_level() == last_gain;
      last_gain = test.gain_level();
      inside = centred && held ? inside + 1 : 0;
      if (inside == kHoldBlocks + 1) {
        settled = after - kHoldBlocks;
        break;
      }
    }
    if (settled < 0) {
      bench.progress("trial %d, %s at %+.2f dB: median of five blocks not settled inside "
                     "+/-%.2f dB %d blocks after the walk, gain %u",
                     trial, kind, level_db, kBandDb, after, test.gain_level());
    } else {
      bench.progress("trial %d, %s at %+.2f dB: median of five blocks settled inside +/-%.2f dB "
                     "in %d blocks after the walk, gain %u",
                     trial, kind, level_db, kBandDb, settled, test.gain_level());
    }
  }
  std::fclose(blocks);
}

// Each trial starts from reset with a level below the target at the reset gain, so the gain first
// climbs, and then raises the input by 24 dB. The first trial keeps the output below full scale,
// the others saturate it for the first blocks of the rise. Every block goes to attack.txt.
struct AttackTrial {
  bool tone;
  unsigned target;
  double lead_db;
  bool saturating;
};

void run_attack(IngressTest& test, tb::Bench& bench) {
  FILE* blocks = std::fopen("attack.txt", "w");
  if (blocks == nullptr) {
    bench.error("cannot open attack.txt in the run folder");
    return;
  }
  const AttackTrial trials[] = {
      {true, 32, -4.0, false},
      {true, kSettleTarget, -16.0, true},
      {false, kSettleTarget, -20.0, true},
  };
  test.set_sample_log(false);
  test.set_ready_chance(1.0);
  const double gain = std::pow(10.0, kGainReset / 40.0);
  int trial = 0;
  for (const AttackTrial& setup : trials) {
    if (!bench.running()) break;
    const char* kind = setup.tone ? "tone" : "noise";
    Config config;
    config.dc_shift = 10;
    config.power_log2 = kSettleLog2;
    config.gain_target = setup.target;

    // Rail level in ADC steps for the lead-in, less the rounding of the input
    const double target_power = setup.target * 65536.0;
    const double rail_power =
        target_power * std::pow(10.0, setup.lead_db / 10.0) / (2.0 * gain * gain);
    const double level = setup.tone ? std::sqrt(2.0 * rail_power - 1.0 / 6.0)
                                    : std::sqrt(rail_power - 1.0 / 12.0);
    Signal signal;
    signal.noise = setup.tone ? 0.0 : level;
    signal.tone = setup.tone ? level : 0.0;
    signal.dc_i = 0.0;
    signal.dc_q = 0.0;
    test.set_signal(signal);
    test.reset(false);
    test.reconfigure(config);

    int block = 0;
    auto run_block = [&](const char* phase) {
      test.send(kSettleSamples, kSettleGap, kSettleGap);
      test.idle(kQuietCycles);
      std::fprintf(blocks, "%d %s %d %s %d %u %u %u %.1f\n", trial, kind, setup.saturating ? 1 : 0,
                   phase, block, test.power_level(), test.gain_level(), setup.target,
                   kAttackRiseDb);
      ++block;
    };

    for (int n = 0; n < kAttackLeadBlocks && bench.running(); ++n) run_block("lead");
    const unsigned lead_gain = test.gain_level();
    const double rise = std::pow(10.0, kAttackRiseDb / 20.0);
    signal.noise *= rise;
    signal.tone *= rise;
    test.set_signal(signal);
    for (int n = 0; n < kAttackRiseBlocks && bench.running(); ++n) run_block("rise");
    bench.progress("attack trial %d, %s at target %u: gain %u before a rise of %.0f dB, %u after "
                   "%d blocks, power %+.2f dB",
                   trial, kind, setup.target, lead_gain, kAttackRiseDb, test.gain_level(),
                   kAttackRiseBlocks, offset_db(test.power_level(), setup.target));
    ++trial;
  }
  std::fclose(blocks);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_ingress>(context.get());
  const char* match = context->commandArgsPlusMatch("mode=");
  const std::string mode = (match && *match) ? std::string(match).substr(6) : "model";
  const std::string name = "ingress_" + mode;
  tb::Bench bench(context.get(), name.c_str(), mode == "agc_settle" ? 40000000 : 1500000);
  wr::Rng rng(bench.seed());
  IngressTest test(context.get(), dut.get(), &bench, &rng);

  if (mode == "model") {
    run_model(test, bench);
  } else if (mode == "flow") {
    run_flow(test, bench);
  } else if (mode == "agc_settle") {
    run_agc(test, bench);
    run_attack(test, bench);
  } else {
    bench.error("unknown mode %s", mode.c_str());
  }
  bench.progress("%llu samples accepted in the last segment, %u out, %u dropped",
                 (unsigned long long)test.accepted(), test.pops(), test.drops());
  dut->final();
  return bench.finish();
}
