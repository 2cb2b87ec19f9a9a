// Lane testbench clock and verdict

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "lane_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace lane {

// Plusarg +NAME=VALUE as a number, or the default
inline uint64_t plusarg(VerilatedContext* context, const char* name, uint64_t fallback) {
  const std::string head = std::string("+") + name + "=";
  const char* match = context->commandArgsPlusMatch(head.c_str() + 1);
  if (match == nullptr || std::strncmp(match, head.c_str(), head.size()) != 0) {
    return fallback;
  }
  return std::strtoull(match + head.size(), nullptr, 0);
}

class Bench {
 public:
  Bench(VerilatedContext* context, const char* name, uint64_t max_cycles)
      : context_(context), name_(name) {
    seed_ = plusarg(context, "seed", 1);
    max_cycles_ = plusarg(context, "max_cycles", max_cycles);
    std::printf("%s: seed %llu, watchdog %llu cycles\n", name_, (unsigned long long)seed_,
                (unsigned long long)max_cycles_);
    std::fflush(stdout);
  }

  uint64_t seed() const { return seed_; }
  uint64_t cycles() const { return cycles_; }

  // Count one clock; false once the watchdog or too many errors end the test
  bool count_cycle() {
    ++cycles_;
    if (cycles_ > max_cycles_ && !watchdog_) {
      watchdog_ = true;
      error("watchdog: no end after %llu cycles", (unsigned long long)max_cycles_);
    }
    return running();
  }

  bool running() const {
    return !watchdog_ && errors_ < kMaxErrors && !context_->gotFinish() && !context_->gotError();
  }

  void progress(const char* format, ...) {
    va_list args;
    va_start(args, format);
    std::printf("[%llu] ", (unsigned long long)cycles_);
    std::vprintf(format, args);
    std::printf("\n");
    std::fflush(stdout);
    va_end(args);
  }

  void error(const char* format, ...) {
    va_list args;
    va_start(args, format);
    std::printf("ERROR [%llu] ", (unsigned long long)cycles_);
    std::vprintf(format, args);
    std::printf("\n");
    std::fflush(stdout);
    va_end(args);
    ++errors_;
  }

  // A missed target fails the test without stopping it
  void check(bool passed, const char* format, ...) {
    va_list args;
    va_start(args, format);
    std::printf("%s ", passed ? "target met:   " : "TARGET MISSED:");
    std::vprintf(format, args);
    std::printf("\n");
    std::fflush(stdout);
    va_end(args);
    if (!passed) {
      ++errors_;
    }
  }

  int errors() const { return errors_; }

  int finish() {
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
    const bool failed = errors_ > 0 || watchdog_ || context_->gotError();
    if (failed) {
      std::printf("FAIL %s (%llu cycles): %d errors\n", name_, (unsigned long long)cycles_,
                  errors_ + (context_->gotError() ? 1 : 0));
    } else {
      std::printf("PASS %s (%llu cycles)\n", name_, (unsigned long long)cycles_);
    }
    std::fflush(stdout);
    return failed ? 1 : 0;
  }

 private:
  static constexpr int kMaxErrors = 20;
  VerilatedContext* context_;
  const char* name_;
  uint64_t seed_ = 1;
  uint64_t max_cycles_ = 0;
  uint64_t cycles_ = 0;
  int errors_ = 0;
  bool watchdog_ = false;
};

// Drive one tap slot onto the flat ports, or an idle bus
template <class Top>
void drive_tap(Top* top, const Tap& tap, bool valid) {
  top->tap_valid = valid;
  top->tap_channel = tap.channel;
  top->tap_epoch = tap.epoch;
  top->tap_state = tap.state;
  top->tap_first = tap.first;
  top->tap_frame = tap.frame;
  top->tap_rate = tap.rate;
  top->tap_timing_block = tap.timing_block;
  top->tap_loop_kp = tap.loop_kp;
  top->tap_loop_ki = tap.loop_ki;
  top->tap_timing_gain = tap.timing_gain;
  top->tap_lock_windows = tap.lock_windows;
  top->tap_nco_word = tap.nco_word;
  top->tap_timing_offset = tap.timing_offset;
  top->tap_stamp = tap.stamp;
  top->tap_track_valid = tap.track_valid;
  top->tap_track_i = uint16_t(tap.xi);
  top->tap_track_q = uint16_t(tap.xq);
  top->tap_gain = tap.gain;
}

// Drive lane 1 and the combining fields, on testbenches that have them
template <class Top>
void drive_lane1(Top* top, const Tap& tap) {
  top->tap_antenna = tap.antenna;
  top->tap_combine_span = tap.combine_span;
  top->tap_lane_weighted = tap.lane_weighted;
  top->tap_lane_shift0 = tap.lane_shift0;
  top->tap_lane_shift1 = tap.lane_shift1;
  top->lane1_valid = tap.lane1_valid;
  top->lane1_gain = tap.lane1_gain;
  top->lane1_track_i = uint16_t(tap.yi);
  top->lane1_track_q = uint16_t(tap.yq);
}

// One clock period: outputs are read after the rising edge
template <class Top>
void tick(VerilatedContext* context, Top* top) {
  top->clk = 0;
  top->eval();
  context->timeInc(5);
  top->clk = 1;
  top->eval();
  context->timeInc(5);
}

inline int sign_extend(uint32_t value, int bits) {
  const uint32_t mask = 1u << (bits - 1);
  return int((value ^ mask) - mask);
}

}  // namespace lane
