// Abort of a channel in its DRAIN hold

#include <cstring>
#include <string>

// Take the directed helpers of the unit harness, whose class is local to its file
#include "../ctx/ctx_directed.cpp"

// Leave the random lane planner out, because this test keeps lane_on clear
void Bench::lane_token(const Token&) {}

namespace {

void hold_abort(Directed& d) {
  Bench& bench = d.bench();
  const int channel = 20;

  // Hold DRAIN with a header above the length limit
  d.step("abort in the DRAIN hold after a header above the length limit");
  d.short_frames(1u << channel);
  d.set(1u << channel, Bench::enabled(5, 8));
  bench.run_frames(3);
  d.to_frame(channel, 9);
  d.until_state(channel, DRAIN, HEADER_APPLY_FRAMES + 4);
  bench.run_frames(20);
  d.check(d.state(channel) == DRAIN, "channel %d left the DRAIN hold after 20 frames", channel);
  const size_t held = d.records(channel);

  // Abort well inside the hold
  const uint16_t old_epoch = d.epoch(channel);
  bench.commit(1u << channel, true);
  d.until_state(channel, SEARCH, 8);
  bench.run(200);
  const Record aborted = d.last_record(channel);
  d.check(d.records(channel) == held + 1 && aborted.status == RS_ABORTED,
          "no ABORTED record after the abort in the DRAIN hold");
  d.check(d.epoch(channel) != old_epoch, "epoch unchanged by the abort");

  // Write no record for a failed detection in the rest of the hold
  d.step("failed detection in the rest of the hold");
  d.detect(channel);
  d.send(SRC_TSRCH, EV_NO_TIMING, channel);
  d.until_state(channel, SEARCH, 4);
  bench.run(200);
  d.check(d.records(channel) == held + 1, "no-timing record written in the rest of the DRAIN hold");
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  int status;
  {
    tb::Bench run(context, "ctx_hold_abort", 40000000);
    Bench bench(context, run);
    Directed d(bench, run);
    bench.reset(20);
    d.full_rate();
    hold_abort(d);
    bench.drain();
    d.check(bench.late_seen == 0, "late results");
    status = run.finish();
  }
  delete context;
  return status;
}
