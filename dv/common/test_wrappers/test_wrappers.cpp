// Shared wrapper test

#include <deque>
#include <memory>
#include <vector>

#include "Vtb_wrappers.h"
#include "tb_util.h"

namespace {

constexpr unsigned kFifoWidth = 16;
constexpr unsigned kFifoDepth = 5;
constexpr unsigned kSpWidth = 20;
constexpr unsigned kSpDepth = 1100;
constexpr unsigned kSmallWidth = 8;
constexpr unsigned kSmallDepth = 64;
constexpr unsigned kDpWidth = 33;
constexpr unsigned kDpDepth = 1100;
constexpr uint64_t kResetCycles = 8;
constexpr uint64_t kTrafficCycles = 40000;

uint64_t ones(unsigned width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

// Memory model that knows which bits have been written since power-up
class MemoryModel {
 public:
  MemoryModel(unsigned width, unsigned depth)
      : width_(width), words_(depth, 0), known_(depth, 0) {}

  void write(unsigned address, uint64_t data, uint64_t mask) {
    mask &= ones(width_);
    words_[address] = (words_[address] & ~mask) | (data & mask);
    known_[address] |= mask;
  }

  uint64_t word(unsigned address) const { return words_[address]; }
  uint64_t known(unsigned address) const { return known_[address]; }

 private:
  unsigned width_;
  std::vector<uint64_t> words_;
  std::vector<uint64_t> known_;
};

// A read waiting for its data one cycle later
struct PendingRead {
  bool valid = false;
  unsigned address = 0;
  uint64_t expected = 0;
  uint64_t known = 0;
};

void check_read(tb::Bench& bench, const PendingRead& read, uint64_t observed, const char* what) {
  if (read.valid && ((observed ^ read.expected) & read.known) != 0) {
    bench.error("%s read of word %u: got 0x%llx, expected 0x%llx in bits 0x%llx", what,
                read.address, (unsigned long long)observed, (unsigned long long)read.expected,
                (unsigned long long)read.known);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_wrappers>(context.get());
  tb::Bench bench(context.get(), "test_wrappers", kResetCycles + kTrafficCycles + 100);

  std::deque<uint64_t> fifo_model;
  MemoryModel sp_model(kSpWidth, kSpDepth);
  MemoryModel small_model(kSmallWidth, kSmallDepth);
  MemoryModel dp_model(kDpWidth, kDpDepth);
  uint64_t pushes = 0, pops = 0, reads = 0;
  bool offer_waiting = false;

  // Hold reset with idle inputs
  dut->rst_n = 0;
  dut->fifo_in_valid = 0;
  dut->fifo_out_ready = 0;
  dut->sp_en = 0;
  dut->small_en = 0;
  dut->dp_a_en = 0;
  dut->dp_b_en = 0;
  for (uint64_t cycle = 0; cycle < kResetCycles; ++cycle) {
    tb::tick(context.get(), dut.get());
    bench.step();
  }
  dut->rst_n = 1;
  bench.progress("reset released");

  for (uint64_t cycle = 0; cycle < kTrafficCycles && bench.running(); ++cycle) {
    // Offer FIFO data, holding it until taken
    if (!offer_waiting) {
      dut->fifo_in_valid = bench.draw(3) != 0;
      dut->fifo_in_data = bench.draw(1ull << kFifoWidth);
    }
    dut->fifo_out_ready = bench.draw(4) != 0;

    // Draw single-port accesses
    dut->sp_en = bench.draw(4) != 0;
    dut->sp_we = bench.draw(2);
    dut->sp_addr = bench.draw(kSpDepth);
    dut->sp_wdata = bench.random()() & ones(kSpWidth);
    dut->sp_wmask = (bench.draw(3) ? ones(kSpWidth) : bench.random()()) & ones(kSpWidth);
    dut->small_en = bench.draw(4) != 0;
    dut->small_we = bench.draw(2);
    dut->small_addr = bench.draw(kSmallDepth);
    dut->small_wdata = bench.draw(1ull << kSmallWidth);
    dut->small_wmask = bench.draw(1ull << kSmallWidth);

    // Draw dual-port accesses that never meet on a word that one of them writes
    dut->dp_a_en = bench.draw(4) != 0;
    dut->dp_a_we = bench.draw(2);
    dut->dp_a_addr = bench.draw(kDpDepth);
    dut->dp_a_wdata = bench.random()() & ones(kDpWidth);
    dut->dp_a_wmask = (bench.draw(3) ? ones(kDpWidth) : bench.random()()) & ones(kDpWidth);
    dut->dp_b_en = bench.draw(4) != 0;
    dut->dp_b_we = bench.draw(2);
    dut->dp_b_addr = bench.draw(kDpDepth);
    dut->dp_b_wdata = bench.random()() & ones(kDpWidth);
    dut->dp_b_wmask = (bench.draw(3) ? ones(kDpWidth) : bench.random()()) & ones(kDpWidth);
    if (dut->dp_a_en && dut->dp_b_en && dut->dp_a_addr == dut->dp_b_addr &&
        (dut->dp_a_we || dut->dp_b_we)) {
      dut->dp_b_addr = (dut->dp_b_addr + 1) % kDpDepth;
    }
    dut->eval();

    // Check FIFO flags against the model
    bench.expect(dut->fifo_count, fifo_model.size(), "fifo count");
    bench.expect(dut->fifo_in_ready, fifo_model.size() < kFifoDepth, "fifo in_ready");
    bench.expect(dut->fifo_out_valid, !fifo_model.empty(), "fifo out_valid");
    bool push = dut->fifo_in_valid && dut->fifo_in_ready;
    bool pop = dut->fifo_out_valid && dut->fifo_out_ready;
    offer_waiting = dut->fifo_in_valid && !push;
    if (pop) {
      bench.expect(dut->fifo_out_data, fifo_model.front(), "fifo out_data");
      fifo_model.pop_front();
      ++pops;
    }
    if (push) {
      fifo_model.push_back(dut->fifo_in_data);
      ++pushes;
    }

    // Apply RAM accesses to the models
    PendingRead next_sp, next_small, next_dp_a, next_dp_b;
    if (dut->sp_en && dut->sp_we) {
      sp_model.write(dut->sp_addr, dut->sp_wdata, dut->sp_wmask);
    } else if (dut->sp_en) {
      next_sp = {true, dut->sp_addr, sp_model.word(dut->sp_addr), sp_model.known(dut->sp_addr)};
    }
    if (dut->small_en && dut->small_we) {
      small_model.write(dut->small_addr, dut->small_wdata, dut->small_wmask);
    } else if (dut->small_en) {
      next_small = {true, dut->small_addr, small_model.word(dut->small_addr),
                    small_model.known(dut->small_addr)};
    }
    if (dut->dp_a_en && !dut->dp_a_we) {
      next_dp_a = {true, dut->dp_a_addr, dp_model.word(dut->dp_a_addr),
                   dp_model.known(dut->dp_a_addr)};
    }
    if (dut->dp_b_en && !dut->dp_b_we) {
      next_dp_b = {true, dut->dp_b_addr, dp_model.word(dut->dp_b_addr),
                   dp_model.known(dut->dp_b_addr)};
    }
    if (dut->dp_a_en && dut->dp_a_we) {
      dp_model.write(dut->dp_a_addr, dut->dp_a_wdata, dut->dp_a_wmask);
    }
    if (dut->dp_b_en && dut->dp_b_we) {
      dp_model.write(dut->dp_b_addr, dut->dp_b_wdata, dut->dp_b_wmask);
    }

    tb::tick(context.get(), dut.get());
    bench.step();

    // Check read data one cycle after each read
    check_read(bench, next_sp, dut->sp_rdata, "single-port");
    check_read(bench, next_small, dut->small_rdata, "small single-port");
    check_read(bench, next_dp_a, dut->dp_a_rdata, "dual-port A");
    check_read(bench, next_dp_b, dut->dp_b_rdata, "dual-port B");
    reads += next_sp.valid + next_small.valid + next_dp_a.valid + next_dp_b.valid;

    if ((cycle + 1) % 10000 == 0) {
      bench.progress("%llu pushes, %llu pops, %llu reads checked", (unsigned long long)pushes,
                     (unsigned long long)pops, (unsigned long long)reads);
    }
  }

  // Require traffic on every path
  if (pushes < 1000 || pops < 1000 || reads < 1000) {
    bench.error("too little traffic: %llu pushes, %llu pops, %llu reads",
                (unsigned long long)pushes, (unsigned long long)pops, (unsigned long long)reads);
  }

  dut->final();
  return bench.finish();
}
