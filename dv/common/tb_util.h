// Testbench helpers

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

// Plusarg +NAME=VALUE as a number, or the default
inline uint64_t plusarg(VerilatedContext* context, const char* name, uint64_t fallback) {
  std::string head = std::string("+") + name + "=";
  const char* match = context->commandArgsPlusMatch(head.c_str() + 1);
  if (match == nullptr || std::strncmp(match, head.c_str(), head.size()) != 0) {
    return fallback;
  }
  return std::strtoull(match + head.size(), nullptr, 0);
}

// Run state of one test: cycle count, watchdog, error count and verdict
class Bench {
 public:
  Bench(VerilatedContext* context, const char* name, uint64_t max_cycles)
      : context_(context), name_(name) {
    seed_ = plusarg(context, "seed", 1);
    max_cycles_ = plusarg(context, "max_cycles", max_cycles);
    random_.seed(seed_);
    std::printf("%s: seed %llu, watchdog %llu cycles\n", name_, (unsigned long long)seed_,
                (unsigned long long)max_cycles_);
  }

  uint64_t seed() const { return seed_; }
  uint64_t cycles() const { return cycles_; }
  std::mt19937_64& random() { return random_; }

  // Uniform draw in [0, bound)
  uint64_t draw(uint64_t bound) { return bound ? random_() % bound : 0; }

  // Count one clock; false once the watchdog or an error ends the test
  bool step() {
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

  // Compare an observed value with the model's
  bool expect(uint64_t observed, uint64_t expected, const char* what) {
    if (observed == expected) {
      return true;
    }
    error("%s: got 0x%llx, expected 0x%llx", what, (unsigned long long)observed,
          (unsigned long long)expected);
    return false;
  }

  // Print the verdict, save coverage and return the exit status
  int finish() {
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
    bool failed = errors_ > 0 || watchdog_ || context_->gotError();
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
  std::mt19937_64 random_;
};

// One clock period: falling edge, then rising edge
template <typename Model>
inline void tick(VerilatedContext* context, Model* model) {
  model->clk = 0;
  model->eval();
  context->timeInc(1);
  model->clk = 1;
  model->eval();
  context->timeInc(1);
}

}  // namespace tb
