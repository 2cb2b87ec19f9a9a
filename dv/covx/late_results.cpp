// Late results in the register block

#include <cstdint>
#include <memory>

#include "../../sw/wr_regs.h"
#include "Vtb_regs.h"
#include "tb_util.h"

namespace {

class LateResults {
 public:
  explicit LateResults(VerilatedContext* context)
      : context_(context), dut_(new Vtb_regs(context)), bench_(context, "regs_late_results", 20000) {}

  int run() {
    clear_inputs();
    reset();

    // Start from zero with only the late-result interrupt enabled
    expect_read(WR_LATE_RESULTS, 0, "LATE_RESULTS after reset");
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_LATE_RESULT, 0, "late-result bit after reset");
    write(WR_IRQ_ENABLE, WR_IRQ_LATE_RESULT);
    bench_.expect(dut_->irq_events, 0, "irq_events before any late result");

    // Count one result a cycle: three single pulses and one of two cycles
    bench_.progress("five late results");
    pulse(1);
    idle(3);
    pulse(1);
    idle(1);
    pulse(2);
    idle(5);
    pulse(1);
    idle(3);
    expect_read(WR_LATE_RESULTS, 5, "LATE_RESULTS after five late results");
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_LATE_RESULT, WR_IRQ_LATE_RESULT, "late-result bit");
    bench_.expect(dut_->irq_events, 1, "irq_events on a late result");
    bench_.expect(dut_->irq_records, 0, "irq_records quiet");

    // Clear the bit, which leaves the count alone
    bench_.progress("clear the late-result bit");
    write(WR_IRQ_STATUS, WR_IRQ_LATE_RESULT);
    idle(2);
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_LATE_RESULT, 0, "late-result bit after its clear");
    bench_.expect(dut_->irq_events, 0, "irq_events after the clear");
    expect_read(WR_LATE_RESULTS, 5, "LATE_RESULTS after the clear");

    // Ignore a write to the read-only count
    bench_.progress("write to LATE_RESULTS");
    transfer(true, WR_LATE_RESULTS, 0);
    expect_read(WR_LATE_RESULTS, 5, "LATE_RESULTS after a write");

    // Raise the bit again with the interrupt masked
    bench_.progress("late result with the interrupt masked");
    write(WR_IRQ_ENABLE, 0);
    pulse(1);
    idle(3);
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_LATE_RESULT, WR_IRQ_LATE_RESULT, "late-result bit while masked");
    bench_.expect(dut_->irq_events, 0, "irq_events while masked");
    expect_read(WR_LATE_RESULTS, 6, "LATE_RESULTS after the sixth");

    // Clear the count by reset
    bench_.progress("reset");
    reset();
    expect_read(WR_LATE_RESULTS, 0, "LATE_RESULTS after the second reset");
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_LATE_RESULT, 0, "late-result bit after the second reset");

    dut_->final();
    return bench_.finish();
  }

 private:
  void clear_inputs() {
    dut_->psel = 0;
    dut_->penable = 0;
    dut_->pwrite = 0;
    dut_->paddr = 0;
    dut_->pwdata = 0;
    dut_->pstrb = 0xF;
    dut_->pps = 0;
    dut_->commit_ready = 1;
    dut_->shadow_channel = 0;
    dut_->unlock_valid = 0;
    dut_->unlock_channel = 0;
    dut_->status_valid = 0;
    dut_->status_state = 0;
    dut_->status_epoch = 0;
    dut_->status_pending = 0;
    dut_->status_sync_word = 0;
    dut_->status_rate = 0;
    dut_->ring_producer = 0;
    for (int word = 0; word < 4; ++word) dut_->ring_drops[word] = 0;
    dut_->ring_halted = 0;
    dut_->ring_irq = 0;
    dut_->ring_applied = 0;
    dut_->ring_switched = 0;
    dut_->overflow_event = 0;
    dut_->power_level = 0;
    dut_->gain_level = 0;
    dut_->missed_window = 0;
    dut_->late_result = 0;
  }

  void reset() {
    dut_->rst_n = 0;
    for (int index = 0; index < 16; ++index) cycle();
    dut_->rst_n = 1;
  }

  void cycle() {
    tb::tick(context_, dut_.get());
    bench_.step();
  }

  void idle(int cycles) {
    for (int index = 0; index < cycles; ++index) cycle();
  }

  void pulse(int cycles) {
    dut_->late_result = 1;
    idle(cycles);
    dut_->late_result = 0;
  }

  // One APB transfer: setup, then access until pready; returns the read data
  uint32_t transfer(bool write, uint32_t address, uint32_t data) {
    dut_->psel = 1;
    dut_->penable = 0;
    dut_->pwrite = write;
    dut_->paddr = address;
    dut_->pwdata = data;
    cycle();
    dut_->penable = 1;
    for (int wait = 0; wait < 16 && bench_.running(); ++wait) {
      dut_->eval();
      if (dut_->pready) {
        const uint32_t value = dut_->prdata;
        if (dut_->pslverr) bench_.error("PSLVERR at 0x%04x", address);
        cycle();
        dut_->psel = 0;
        dut_->penable = 0;
        return value;
      }
      cycle();
    }
    bench_.error("no pready for address 0x%04x", address);
    dut_->psel = 0;
    dut_->penable = 0;
    return 0;
  }

  uint32_t read(uint32_t address) { return transfer(false, address, 0); }
  void write(uint32_t address, uint32_t data) { transfer(true, address, data); }
  void expect_read(uint32_t address, uint32_t expected, const char* what) { bench_.expect(read(address), expected, what); }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_regs> dut_;
  tb::Bench bench_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  LateResults test(context.get());
  return test.run();
}
