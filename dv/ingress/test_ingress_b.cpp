// Antenna B front-end test: enable, reset values and dropped samples

#include <cstdio>
#include <memory>

#include "Vtb_ingress_b.h"
#include "tb_util.h"
#include "wr_rng.h"

namespace {

constexpr int kResetCycles = 16;
constexpr unsigned kGainReset = 48;
constexpr uint64_t kResetHold = 16;

class IngressBTest {
 public:
  IngressBTest(VerilatedContext* context, Vtb_ingress_b* dut, tb::Bench* bench, wr::Rng* rng)
      : context_(context), dut_(dut), bench_(bench), rng_(rng) {
    dut_->rst_n = 0;
    dut_->s_axis_tvalid = 0;
    dut_->samples_ready = 1;
    dut_->gain_target = 2048;
    dut_->agc_freeze = 0;
    dut_->power_log2 = 4;
    dut_->dc_shift = 0;
    dut_->b_enable = 0;
  }

  void reset() {
    dut_->rst_n = 0;
    for (int n = 0; n < kResetCycles && bench_->running(); ++n) cycle();
    dut_->rst_n = 1;
  }

  // Run with a loud sample offered every `spacing` cycles
  void run(uint64_t cycles, uint64_t spacing) {
    for (uint64_t n = 0; n < cycles && bench_->running(); ++n) {
      dut_->s_axis_tvalid = spacing != 0 && (bench_->cycles() % spacing) == 0;
      const int16_t i = static_cast<int16_t>(rng_->range(-2000, 2000));
      const int16_t q = static_cast<int16_t>(rng_->range(-2000, 2000));
      dut_->s_axis_tdata = (static_cast<uint32_t>(static_cast<uint16_t>(q)) << 16) |
                           static_cast<uint16_t>(i);
      cycle();
    }
    dut_->s_axis_tvalid = 0;
  }

  void set_enable(bool enable) {
    dut_->b_enable = enable;
    edges_ = 0;
    outputs_ = 0;
    overflows_ = 0;
  }

  void set_sink_ready(bool ready) { dut_->samples_ready = ready; }

  // Reset values, and no sample, drop count or clock edge past the reset hold
  void expect_held(const char* when) {
    bench_->expect(dut_->power_level, 0, "POWER_B while disabled");
    bench_->expect(dut_->gain_level, kGainReset, "GAIN_B while disabled");
    if (outputs_ != 0) bench_->error("%s: %llu samples out while disabled", when,
                                     (unsigned long long)outputs_);
    if (overflows_ != 0) bench_->error("%s: %llu drops counted while disabled", when,
                                       (unsigned long long)overflows_);
    if (edges_ > kResetHold + 1) bench_->error("%s: %llu clock edges while disabled", when,
                                               (unsigned long long)edges_);
    bench_->progress("%s: POWER_B %u, GAIN_B %u, %llu clock edges, no sample or drop", when,
                     dut_->power_level, dut_->gain_level, (unsigned long long)edges_);
  }

  uint64_t outputs() const { return outputs_; }
  uint64_t overflows() const { return overflows_; }

 private:
  void cycle() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    if (dut_->s_axis_tready != dut_->rst_n) {
      bench_->error("s_axis_tready %u with rst_n %u and B_ENABLE %u", dut_->s_axis_tready,
                    dut_->rst_n, dut_->b_enable);
    }
    if (dut_->rst_n && dut_->samples_valid && dut_->samples_ready) ++outputs_;
    if (dut_->rst_n && dut_->overflow_event) ++overflows_;
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    if (dut_->rst_n && dut_->front_clk) ++edges_;
    bench_->step();
  }

  VerilatedContext* context_;
  Vtb_ingress_b* dut_;
  tb::Bench* bench_;
  wr::Rng* rng_;
  uint64_t edges_ = 0;
  uint64_t outputs_ = 0;
  uint64_t overflows_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_ingress_b>(context.get());
  tb::Bench bench(context.get(), "ingress_b_enable", 200000);
  wr::Rng rng(bench.seed());
  IngressBTest test(context.get(), dut.get(), &bench, &rng);

  // Out of reset with B disabled and samples offered on every cycle
  bench.progress("reset with B_ENABLE clear, then 2,000 cycles of samples on every cycle");
  test.reset();
  test.set_enable(false);
  test.run(2000, 1);
  test.expect_held("after reset");

  // Enabled: samples flow, the power meter and the gain move
  test.set_enable(true);
  bench.progress("B_ENABLE set: samples at the nominal rate with 16-sample power blocks");
  test.run(20000, 78);
  if (test.outputs() == 0) bench.error("no sample out while enabled");
  if (dut->power_level == 0 || dut->gain_level == kGainReset) {
    bench.error("POWER_B %u and GAIN_B %u did not move", dut->power_level, dut->gain_level);
  }
  bench.progress("%llu samples out, POWER_B %u, GAIN_B %u", (unsigned long long)test.outputs(),
                 dut->power_level, dut->gain_level);

  // Fill the queue until samples are dropped and counted
  test.set_sink_ready(false);
  test.run(200, 2);
  if (test.overflows() == 0) bench.error("no drop counted at a full queue while enabled");
  bench.progress("queue held full: %llu drops counted", (unsigned long long)test.overflows());

  // Disabled with the queue full and samples offered: everything returns to reset
  test.set_enable(false);
  bench.progress("B_ENABLE cleared with the queue full");
  test.run(2000, 1);
  test.set_sink_ready(true);
  test.run(200, 1);
  test.expect_held("after B_ENABLE cleared");

  // Enabled again: starts from the reset state
  test.set_enable(true);
  test.run(300, 78);
  bench.expect(dut->gain_level, kGainReset, "GAIN_B in the first block after B_ENABLE");
  test.run(5000, 78);
  if (test.outputs() == 0) bench.error("no sample out after B_ENABLE was set again");
  bench.progress("enabled again: %llu samples out, GAIN_B %u", (unsigned long long)test.outputs(),
                 dut->gain_level);

  dut->final();
  return bench.finish();
}
