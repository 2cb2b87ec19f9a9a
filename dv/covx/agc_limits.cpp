// AGC at its gain limits

#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vtb_ingress.h"
#include "tb_util.h"

namespace {

constexpr unsigned kGainReset = 48;
constexpr unsigned kGainMax = 127;
constexpr unsigned kPowerLog2 = 6;
constexpr int kBlockSamples = 1 << kPowerLog2;
constexpr int kResetCycles = 16;
constexpr int kAdcMax = 2047;

class AgcLimits {
 public:
  AgcLimits(VerilatedContext* context, Vtb_ingress* dut, tb::Bench* bench)
      : context_(context), dut_(dut), bench_(bench) {}

  void reset() {
    dut_->rst_n = 0;
    dut_->s_axis_tvalid = 0;
    dut_->s_axis_tdata = 0;
    dut_->samples_ready = 1;
    dut_->dc_shift = 10;
    dut_->power_log2 = kPowerLog2;
    dut_->gain_target = 1024;
    dut_->agc_freeze = 0;
    for (int n = 0; n < kResetCycles; ++n) cycle();
    dut_->rst_n = 1;
    cycle();
    bench_->expect(dut_->gain_level, kGainReset, "gain step after reset");
  }

  // Send blocks of one sample pattern and track the gain step; true if it ended at the limit and stayed there
  bool drive(int amplitude, unsigned target, unsigned limit, int blocks, int settle_blocks) {
    dut_->gain_target = target;
    unsigned previous = dut_->gain_level;
    int reached_at = -1;
    for (int block = 0; block < blocks && bench_->running(); ++block) {
      for (int sample = 0; sample < kBlockSamples && bench_->running(); ++sample) {
        // Alternate the sign every sample, so that the DC filter leaves the level alone
        const int value = (sample & 1) ? -amplitude : amplitude;
        send(value, value);
        const unsigned gain = dut_->gain_level;
        if (gain > kGainMax) bench_->error("gain step %u above %u", gain, kGainMax);
        const bool away = limit > previous ? gain < previous : gain > previous;
        if (away) bench_->error("gain step moved from %u to %u, away from %u", previous, gain, limit);
        previous = gain;
      }
      if (reached_at < 0 && previous == limit) reached_at = block;
    }
    if (reached_at < 0) {
      bench_->error("gain step %u never reached %u in %d blocks", previous, limit, blocks);
      return false;
    }
    if (blocks - reached_at < settle_blocks) {
      bench_->error("gain step reached %u only in block %d of %d", limit, reached_at, blocks);
      return false;
    }
    bench_->progress("gain step reached %u in block %d and held it for %d blocks", limit, reached_at,
                     blocks - reached_at - 1);
    return true;
  }

 private:
  void send(int i, int q) {
    dut_->s_axis_tvalid = 1;
    dut_->s_axis_tdata = (static_cast<uint32_t>(static_cast<uint16_t>(q)) << 16) | static_cast<uint16_t>(i);
    while (bench_->running()) {
      const bool taken = dut_->s_axis_tready;
      cycle();
      if (taken) break;
    }
    dut_->s_axis_tvalid = 0;
  }

  void cycle() {
    dut_->timebase = 5'000'000ull + bench_->cycles() * 25 / 2;
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    bench_->step();
  }

  VerilatedContext* context_;
  Vtb_ingress* dut_;
  tb::Bench* bench_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_ingress>(context.get());
  tb::Bench bench(context.get(), "ingress_agc_limits", 200000);
  AgcLimits test(context.get(), dut.get(), &bench);

  // Raise the gain to its top step on a silent input, then hold it there
  test.reset();
  bench.progress("silent input, target 1024: gain up to step %u", kGainMax);
  test.drive(0, 1024, kGainMax, (kGainMax - kGainReset) + 20, 10);

  // Lower the gain to step 0 on a full-scale input with the smallest target, then hold it there
  bench.progress("full-scale input, target 1: gain down to step 0");
  test.drive(kAdcMax, 1, 0, kGainMax + 20, 10);

  dut->final();
  return bench.finish();
}
