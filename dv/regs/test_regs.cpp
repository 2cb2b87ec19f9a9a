// Register block unit test

#include <memory>
#include <string>

#include "../../sw/wr_regs.h"
#include "Vtb_regs.h"
#include "tb_util.h"

namespace {

struct Access {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
};

class RegsTest {
 public:
  RegsTest(VerilatedContext* context, const std::string& scenario)
      : context_(context), dut_(new Vtb_regs(context)), bench_(context, scenario.c_str(), 200000),
        scenario_(scenario) {}

  int run() {
    clear_inputs();
    reset(16);
    if (scenario_ == "regs_map") {
      register_map();
    } else if (scenario_ == "regs_lock") {
      locking();
    } else if (scenario_ == "regs_ring_apply") {
      ring_apply();
    } else if (scenario_ == "regs_timebase") {
      timebase();
    } else if (scenario_ == "regs_irq") {
      interrupts();
    } else if (scenario_ == "regs_reset") {
      reset_access();
    } else if (scenario_ == "regs_antenna_b") {
      antenna_b();
    } else if (scenario_ == "regs_readback") {
      readback();
    } else if (scenario_ == "regs_power_log2") {
      power_log2_values();
    } else if (scenario_ == "regs_node") {
      node_registers();
    } else if (scenario_ == "regs_node_load") {
      node_load();
    } else if (scenario_ == "regs_byte_lanes") {
      byte_lanes();
    } else if (scenario_ == "regs_unmapped") {
      unmapped();
    } else if (scenario_ == "regs_pps_reset") {
      pps_reset();
    } else if (scenario_ == "regs_commit_ready") {
      commit_handshake();
    } else {
      bench_.error("unknown scenario %s", scenario_.c_str());
    }
    dut_->final();
    return bench_.finish();
  }

 private:
  // Search word of a channel's active settings, as the status answer gives it
  static uint32_t active_search(unsigned channel) { return ((0x0100u + channel) << 16) | (channel * 31u); }

  // Active AID words, as the status answer gives them
  static uint32_t active_aid_frequency(unsigned channel) { return 0xF0000000u | (channel * 0x01010101u & 0x0FFFFFFFu); }
  static uint32_t active_aid(unsigned channel) {
    return ((0x0E00u + channel) << WR_AID_THRESHOLD_SHIFT) | ((channel % 64) << WR_AID_RANGE_SHIFT) | (channel & 1);
  }

  // Clock once, answering channel status requests after a short delay
  void cycle() {
    if (dut_->status_req && !dut_->status_valid) {
      if (++status_delay_ >= 3) {
        dut_->status_valid = 1;
        unsigned channel = dut_->status_channel;
        dut_->status_state = channel % 6;
        dut_->status_epoch = 0x100 + channel;
        dut_->status_pending = channel & 1;
        dut_->status_sync_word = 0xC0DE0000u | channel;
        dut_->status_search_range = active_search(channel) & 0x3FFu;
        dut_->status_threshold = active_search(channel) >> 16;
        dut_->status_rate = channel % 6;
        dut_->status_antenna = antenna_fields_ ? channel % 4 : 0;
        dut_->status_combine_span = antenna_fields_ ? channel % 8 : 0;
        dut_->status_aid_enable = channel & 1;
        dut_->status_aid_range = channel % 64;
        dut_->status_aid_threshold = 0x0E00u + channel;
        dut_->status_aid_frequency = active_aid_frequency(channel);
      }
    } else {
      dut_->status_valid = 0;
      status_delay_ = 0;
    }
    dut_->eval();
    if (dut_->commit_valid) {
      ++commits_seen_;
      last_mask_ = dut_->commit_mask;
      last_abort_ = dut_->commit_abort;
      last_epoch_ = dut_->commit_epoch;
    }
    apply_seen_ |= dut_->ring_apply;
    restart_seen_ |= dut_->ring_restart;
    tb::tick(context_, dut_.get());
    bench_.step();
    dut_->unlock_valid = 0;
    dut_->ring_switched = 0;
    dut_->overflow_event = 0;
    dut_->missed_window = 0;
    dut_->ring_irq = 0;
    dut_->overflow_event_b = 0;
    dut_->b_slip = 0;
    dut_->b_lost = 0;
    dut_->preset_counters = 0;
  }

  // Start every stimulus input from zero
  void clear_inputs() {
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
    dut_->status_search_range = 0;
    dut_->status_threshold = 0;
    dut_->status_rate = 0;
    dut_->status_antenna = 0;
    dut_->status_combine_span = 0;
    dut_->status_aid_enable = 0;
    dut_->status_aid_range = 0;
    dut_->status_aid_threshold = 0;
    dut_->status_aid_frequency = 0;
    dut_->ring_producer = 0;
    for (int word = 0; word < 4; ++word) {
      dut_->ring_drops[word] = 0;
    }
    dut_->ring_halted = 0;
    dut_->ring_irq = 0;
    dut_->ring_applied = 0;
    dut_->ring_switched = 0;
    dut_->overflow_event = 0;
    dut_->power_level = 0;
    dut_->gain_level = 0;
    dut_->missed_window = 0;
    dut_->late_result = 0;
    dut_->overflow_event_b = 0;
    dut_->power_level_b = 0;
    dut_->gain_level_b = 0;
    dut_->b_slip = 0;
    dut_->b_lost = 0;
    dut_->b_paired = 0;
    dut_->preset_counters = 0;
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    dut_->psel = 0;
    dut_->penable = 0;
    dut_->pstrb = 0xF;
    for (int index = 0; index < cycles; ++index) {
      dut_->eval();
      if (dut_->pready) {
        bench_.error("pready in reset");
      }
      tb::tick(context_, dut_.get());
      bench_.step();
    }
    dut_->rst_n = 1;
  }

  // One APB transfer: setup, then access until pready
  Access transfer(bool write, uint32_t address, uint32_t data, unsigned strobes = 0xF) {
    Access result;
    dut_->psel = 1;
    dut_->penable = 0;
    dut_->pwrite = write;
    dut_->paddr = address;
    dut_->pwdata = data;
    dut_->pstrb = strobes;
    cycle();
    dut_->penable = 1;
    for (int wait = 0; wait < 16 && bench_.running(); ++wait) {
      dut_->eval();
      if (dut_->pready) {
        result.data = dut_->prdata;
        result.error = dut_->pslverr;
        result.waits = wait;
        cycle();
        dut_->psel = 0;
        dut_->penable = 0;
        return result;
      }
      cycle();
    }
    bench_.error("no pready for address 0x%04x", address);
    dut_->psel = 0;
    dut_->penable = 0;
    return result;
  }

  uint32_t read(uint32_t address) {
    Access access = transfer(false, address, 0);
    if (access.error) {
      bench_.error("read of 0x%04x returned PSLVERR", address);
    }
    return access.data;
  }

  void write(uint32_t address, uint32_t data) {
    if (transfer(true, address, data).error) {
      bench_.error("write of 0x%04x returned PSLVERR", address);
    }
  }

  void expect_read(uint32_t address, uint32_t expected, const char* what) {
    bench_.expect(read(address), expected, what);
  }

  void register_map() {
    bench_.progress("reset values");
    expect_read(WR_ID, WR_ID_VALUE, "ID");
    expect_read(WR_CTRL, WR_CTRL_RESET, "CTRL");
    expect_read(WR_GAIN_TARGET, WR_GAIN_TARGET_RESET, "GAIN_TARGET");
    expect_read(WR_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_read(WR_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_read(WR_COMMIT_MASK, 0, "COMMIT_MASK");
    expect_read(WR_EPOCH, 0, "EPOCH");
    expect_read(WR_TB_STEP_NS, WR_TB_STEP_NS_RESET, "TB_STEP_NS");
    expect_read(WR_TB_STEP_FRAC, WR_TB_STEP_FRAC_RESET, "TB_STEP_FRAC");
    for (unsigned channel = 0; channel < WR_NUM_CHANNELS; channel += 7) {
      expect_read(WR_CHAN_SHADOW(channel) + WR_CHAN_CFG, WR_CFG_RESET, "CFG");
      expect_read(WR_CHAN_SHADOW(channel) + WR_CHAN_SEARCH, WR_SEARCH_RESET, "SEARCH");
      expect_read(WR_CHAN_SHADOW(channel) + WR_CHAN_SYNC, WR_SYNC_RESET, "SYNC");
      expect_read(WR_CHAN_SHADOW(channel) + WR_CHAN_LOOP, WR_LOOP_RESET, "LOOP");
    }
    for (unsigned ring = 0; ring < WR_NUM_RINGS; ++ring) {
      expect_read(WR_RING_BASE(ring) + WR_RING_COALESCE_COUNT, 1, "COALESCE_COUNT");
      expect_read(WR_RING_BASE(ring) + WR_RING_SIZE, 0, "SIZE");
    }

    bench_.progress("read-write registers");
    write(WR_CTRL, 0x0000035Fu);
    expect_read(WR_CTRL, 0x00000301u | (power_log2_stored(5) << WR_CTRL_POWER_LOG2_SHIFT), "CTRL masked");
    bench_.expect(dut_->agc_freeze, 1, "agc_freeze");
    bench_.expect(dut_->power_log2, power_log2_stored(5), "power_log2");
    bench_.expect(dut_->dc_shift, 3, "dc_shift");
    write(WR_GAIN_TARGET, 0xFFFF1234u);
    expect_read(WR_GAIN_TARGET, 0x1234u, "GAIN_TARGET masked");
    bench_.expect(dut_->gain_target, 0x1234u, "gain_target output");
    write(WR_CHAN_SHADOW(9) + WR_CHAN_SYNC, 0xDEADBEEFu);
    expect_read(WR_CHAN_SHADOW(9) + WR_CHAN_SYNC, 0xDEADBEEFu, "SYNC");
    write(WR_CHAN_SHADOW(9) + WR_CHAN_CFG, 0xFFFFFFFFu);
    expect_read(WR_CHAN_SHADOW(9) + WR_CHAN_CFG, 0x03FF073Fu, "CFG masked");
    dut_->shadow_channel = 9;
    dut_->eval();
    bench_.expect(dut_->shadow_sync_word, 0xDEADBEEFu, "shadow_cfg sync word");
    bench_.expect(dut_->shadow_cfg_word, 0x03FF073Fu, "shadow_cfg fields");

    bench_.progress("errors");
    bench_.expect(transfer(false, 0x0094, 0).error, 1, "unmapped global read");
    bench_.expect(transfer(true, 0x0900, 5).error, 1, "unmapped write");
    bench_.expect(transfer(true, WR_CHAN_SHADOW(2) + 0x18, 5).error, 1, "unmapped shadow word");
    bench_.expect(transfer(true, WR_GAIN_TARGET, 0x55, 0x3).error, 1, "partial strobes");
    expect_read(WR_GAIN_TARGET, 0x1234u, "partial write changed nothing");
    bench_.expect(transfer(true, WR_ID, 5).error, 0, "read-only write");
    expect_read(WR_ID, WR_ID_VALUE, "ID unchanged");

    bench_.progress("channel status with wait states");
    Access status = transfer(false, WR_CHAN_STATUS(13) + WR_CHAN_STATE, 0);
    bench_.expect(status.data, (0x10Du << 16) | WR_STATE_PENDING | 1u, "STATE of channel 13");
    if (status.waits < 1) {
      bench_.error("channel status answered without waiting for the control unit");
    }
    expect_read(WR_CHAN_STATUS(4) + WR_CHAN_ACTIVE_SYNC, 0xC0DE0004u, "ACTIVE_SYNC");
    expect_read(WR_CHAN_STATUS(3) + WR_CHAN_ACTIVE_CFG, 3u << 1, "ACTIVE_CFG rate");
  }


  // Reset values, access types and wait states of the node registers, the AID words of the
  // shadow bank and the status block
  void node_registers() {
    bench_.progress("node registers after reset");
    const struct {
      uint32_t address;
      uint32_t reset;
      const char* name;
    } resets[] = {{WR_NODE_CTRL, WR_NODE_CTRL_RESET, "NODE_CTRL"}, {WR_MAX_AGE, 0, "MAX_AGE"},
                  {WR_NODE_LOAD, 0, "NODE_LOAD"},   {WR_NODE_STATUS, 0, "NODE_STATUS"},
                  {WR_NODE_INDEX, 0, "NODE_INDEX"}, {WR_NODE_FREQ, 0, "NODE_FREQ"},
                  {WR_NODE_TIME, 0, "NODE_TIME"},   {WR_NODE_WRITE, 0, "NODE_WRITE"}};
    for (const auto& reg : resets) {
      const Access access = transfer(false, reg.address, 0);
      bench_.expect(access.data, reg.reset, reg.name);
      bench_.expect(access.error, 0, reg.name);
      const int limit = reg.address == WR_NODE_FREQ ? 6 : 0;
      if (access.waits > limit) bench_.error("read of %s took %d wait states, at most %d", reg.name, access.waits, limit);
    }
    for (unsigned channel = 0; channel < WR_NUM_CHANNELS; ++channel) {
      expect_read(WR_CHAN_SHADOW(channel) + WR_CHAN_AID, WR_AID_RESET, "AID after reset");
      expect_read(WR_CHAN_SHADOW(channel) + WR_CHAN_AID_FREQ, WR_AID_FREQ_RESET, "AID_FREQ after reset");
    }

    bench_.progress("read-write fields");
    write(WR_NODE_CTRL, 0xFFFFFFFCu);
    expect_read(WR_NODE_CTRL, 0, "NODE_CTRL with UPDATE clear");
    bench_.expect(dut_->node_update_enable, 0, "update_enable follows UPDATE");
    write(WR_NODE_CTRL, 0xFFFFFFFFu);
    expect_read(WR_NODE_CTRL, WR_NODE_CTRL_UPDATE, "CLEAR reads 0");
    bench_.expect(dut_->node_update_enable, 1, "update_enable set");
    write(WR_MAX_AGE, 0xFFFFFFFFu);
    expect_read(WR_MAX_AGE, WR_MAX_AGE_MASK, "MAX_AGE masked");
    write(WR_MAX_AGE, 0x00ABCDEFu);
    expect_read(WR_MAX_AGE, 0x002BCDEFu, "MAX_AGE 23 bits");
    write(WR_MAX_AGE, 0);
    write(WR_NODE_INDEX, 0xFFFFFF5Au);
    expect_read(WR_NODE_INDEX, 0x5Au, "NODE_INDEX masked");
    write(WR_NODE_STATUS, 0xFFFFFFFFu);
    expect_read(WR_NODE_STATUS, 0, "NODE_STATUS read-only");
    write(WR_CHAN_SHADOW(3) + WR_CHAN_AID, 0xFFFFFFFFu);
    expect_read(WR_CHAN_SHADOW(3) + WR_CHAN_AID, 0xFFFF3F01u, "AID masked");
    write(WR_CHAN_SHADOW(3) + WR_CHAN_AID_FREQ, 0x89ABCDEFu);
    expect_read(WR_CHAN_SHADOW(3) + WR_CHAN_AID_FREQ, 0x89ABCDEFu, "AID_FREQ");
    dut_->shadow_channel = 3;
    dut_->eval();
    bench_.expect(dut_->shadow_aid_word, 0xFFFF3F01u, "shadow AID word");
    bench_.expect(dut_->shadow_aid_freq_word, 0x89ABCDEFu, "shadow AID_FREQ word");
    write(WR_CHAN_SHADOW(3) + WR_CHAN_AID, WR_AID_RESET);
    write(WR_CHAN_SHADOW(3) + WR_CHAN_AID_FREQ, 0);

    bench_.progress("window: holding registers, NODE_WRITE and reads");
    write(WR_NODE_FREQ, 0x12345678u);
    write(WR_NODE_TIME, WR_NODE_TIME_VALID | 0x00ABCDEFu | WR_NODE_TIME_FRESH);
    expect_read(WR_NODE_TIME, 0, "NODE_TIME reads the capture, not the holding registers");
    const Access stored = transfer(true, WR_NODE_WRITE, 0xFFFFFF5Au);
    bench_.expect(stored.error, 0, "NODE_WRITE");
    if (stored.waits > 6) bench_.error("NODE_WRITE took %d wait states, at most 6", stored.waits);
    expect_read(WR_NODE_WRITE, 0, "NODE_WRITE reads 0");
    expect_read(WR_NODE_TIME, 0, "NODE_TIME before a capture");
    const Access captured = transfer(false, WR_NODE_FREQ, 0);
    bench_.expect(captured.data, 0x12345678u, "NODE_FREQ of node 0x5A");
    if (captured.waits > 6) bench_.error("read of NODE_FREQ took %d wait states, at most 6", captured.waits);
    if (captured.waits > 0) ++node_waits_;
    expect_read(WR_NODE_TIME, WR_NODE_TIME_VALID | WR_NODE_TIME_FRESH | 0x00ABCDEFu, "NODE_TIME of node 0x5A");
    expect_read(WR_NODE_FREQ, 0x12345678u, "NODE_FREQ again");

    // Another node is invalid, and reads 0
    write(WR_NODE_INDEX, 0x5B);
    expect_read(WR_NODE_FREQ, 0, "NODE_FREQ of an invalid entry");
    expect_read(WR_NODE_TIME, 0, "NODE_TIME of an invalid entry");

    // An entry written invalid reads as invalid with every field 0
    write(WR_NODE_FREQ, 0x0BADF00Du);
    write(WR_NODE_TIME, 0x00000123u);
    write(WR_NODE_WRITE, 0x5B);
    expect_read(WR_NODE_FREQ, 0, "NODE_FREQ of an entry written invalid");
    expect_read(WR_NODE_TIME, 0, "NODE_TIME of an entry written invalid");

    // MAX_AGE against the timebase, which is near 0 units after reset
    write(WR_NODE_FREQ, 0x00000777u);
    write(WR_NODE_TIME, WR_NODE_TIME_VALID | 0x00FFFFFEu);
    write(WR_NODE_WRITE, 0x5C);
    write(WR_NODE_INDEX, 0x5C);
    write(WR_MAX_AGE, 1);
    expect_read(WR_NODE_FREQ, 0x777u, "NODE_FREQ of an old entry");
    expect_read(WR_NODE_TIME, WR_NODE_TIME_VALID | 0x00FFFFFEu, "NODE_TIME of a stale entry");
    write(WR_MAX_AGE, 2);
    read(WR_NODE_FREQ);
    expect_read(WR_NODE_TIME, WR_NODE_TIME_VALID | WR_NODE_TIME_FRESH | 0x00FFFFFEu, "NODE_TIME at MAX_AGE 2");
    write(WR_NODE_TIME, WR_NODE_TIME_VALID | 0x000010u);
    write(WR_NODE_WRITE, 0x5C);
    write(WR_MAX_AGE, WR_MAX_AGE_MASK);
    read(WR_NODE_FREQ);
    expect_read(WR_NODE_TIME, WR_NODE_TIME_VALID | 0x000010u, "NODE_TIME of an entry in the future");
    write(WR_MAX_AGE, 0);
    read(WR_NODE_FREQ);
    expect_read(WR_NODE_TIME, WR_NODE_TIME_VALID | WR_NODE_TIME_FRESH | 0x000010u, "NODE_TIME with aging off");

    bench_.progress("CLEAR");
    write(WR_NODE_CTRL, WR_NODE_CTRL_UPDATE | WR_NODE_CTRL_CLEAR);
    write(WR_NODE_INDEX, 0x5A);
    expect_read(WR_NODE_FREQ, 0, "NODE_FREQ after CLEAR");
    expect_read(WR_NODE_TIME, 0, "NODE_TIME after CLEAR");
    expect_read(WR_NODE_CTRL, WR_NODE_CTRL_UPDATE, "NODE_CTRL after CLEAR");

    bench_.progress("partial strobes");
    bench_.expect(transfer(true, WR_NODE_WRITE, 0x5A, 0x1).error, 1, "NODE_WRITE with partial strobes");
    bench_.expect(transfer(true, WR_NODE_LOAD, 0x5A, 0x3).error, 1, "NODE_LOAD with partial strobes");
    expect_read(WR_NODE_FREQ, 0, "entry unchanged by a refused NODE_WRITE");

    bench_.progress("active AID words in the status block");
    for (unsigned channel = 0; channel < WR_NUM_CHANNELS; channel += 5) {
      const Access aid = transfer(false, WR_CHAN_STATUS(channel) + WR_CHAN_ACTIVE_AID, 0);
      bench_.expect(aid.data, active_aid(channel), "ACTIVE_AID");
      if (aid.waits > 6) bench_.error("ACTIVE_AID took %d wait states, at most 6", aid.waits);
      expect_read(WR_CHAN_STATUS(channel) + WR_CHAN_ACTIVE_AID_FREQ, active_aid_frequency(channel), "ACTIVE_AID_FREQ");
    }
    bench_.expect(transfer(false, WR_CHAN_STATUS(4) + 0x1C, 0).error, 1, "unmapped status word");
    bench_.expect(transfer(false, WR_CHAN_SHADOW(4) + 0x18, 0).error, 1, "unmapped shadow word");
    bench_.progress("node registers: %d window reads with wait states", node_waits_);
  }

  // NODE_LOAD from fresh, stale and invalid entries, and its refusal on a locked channel
  void node_load() {
    bench_.progress("NODE_LOAD from a fresh entry");
    write(WR_CHAN_SHADOW(7) + WR_CHAN_AID, 0x0A002000u);
    write(WR_CHAN_SHADOW(7) + WR_CHAN_AID_FREQ, 0x11111111u);
    write(WR_NODE_FREQ, 0x01234567u);
    write(WR_NODE_TIME, WR_NODE_TIME_VALID | 0x000000u);
    write(WR_NODE_WRITE, 17);
    const Access fresh = transfer(true, WR_NODE_LOAD, (7u << WR_NODE_LOAD_CHANNEL_SHIFT) | 17u);
    bench_.expect(fresh.error, 0, "NODE_LOAD");
    if (fresh.waits > 6) bench_.error("NODE_LOAD took %d wait states, at most 6", fresh.waits);
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID, 0x0A002001u, "AID after a fresh load");
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID_FREQ, 0x01234567u, "AID_FREQ after a fresh load");
    expect_read(WR_NODE_STATUS, WR_NODE_STATUS_FRESH | WR_NODE_STATUS_VALID, "NODE_STATUS after a fresh load");
    expect_read(WR_NODE_LOAD, 0, "NODE_LOAD reads 0");

    bench_.progress("NODE_LOAD from a stale entry");
    write(WR_NODE_FREQ, 0x07654321u);
    write(WR_NODE_TIME, WR_NODE_TIME_VALID | 0x000100u);
    write(WR_NODE_WRITE, 18);
    write(WR_MAX_AGE, 5);
    write(WR_NODE_LOAD, (7u << WR_NODE_LOAD_CHANNEL_SHIFT) | 18u);
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID, 0x0A002000u, "AID after a stale load");
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID_FREQ, 0x07654321u, "AID_FREQ after a stale load");
    expect_read(WR_NODE_STATUS, WR_NODE_STATUS_VALID, "NODE_STATUS after a stale load");

    bench_.progress("NODE_LOAD from an invalid entry");
    write(WR_CHAN_SHADOW(7) + WR_CHAN_AID, 0x0A002001u);
    write(WR_NODE_LOAD, (7u << WR_NODE_LOAD_CHANNEL_SHIFT) | 19u);
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID, 0x0A002000u, "AID after an invalid load");
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID_FREQ, 0x07654321u, "AID_FREQ unchanged by an invalid load");
    expect_read(WR_NODE_STATUS, 0, "NODE_STATUS after an invalid load");

    bench_.progress("NODE_LOAD to a pending channel");
    write(WR_MAX_AGE, 0);
    write(WR_NODE_LOAD, (7u << WR_NODE_LOAD_CHANNEL_SHIFT) | 17u);
    write(WR_COMMIT_MASK, 1u << 7);
    write(WR_COMMIT, 0);
    cycle();
    const Access refused = transfer(true, WR_NODE_LOAD, (7u << WR_NODE_LOAD_CHANNEL_SHIFT) | 19u);
    bench_.expect(refused.error, 1, "NODE_LOAD to a pending channel");
    if (refused.waits > 6) bench_.error("refused NODE_LOAD took %d wait states, at most 6", refused.waits);
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID, 0x0A002001u, "AID unchanged by a refused load");
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID_FREQ, 0x01234567u, "AID_FREQ unchanged by a refused load");
    expect_read(WR_NODE_STATUS, WR_NODE_STATUS_FRESH | WR_NODE_STATUS_VALID, "NODE_STATUS unchanged by a refused load");
    bench_.expect(transfer(true, WR_CHAN_SHADOW(7) + WR_CHAN_AID_FREQ, 5).error, 1, "AID_FREQ locked while pending");
    bench_.expect(transfer(true, WR_CHAN_SHADOW(7) + WR_CHAN_AID, 5).error, 1, "AID locked while pending");

    // Another channel loads while channel 7 is pending
    write(WR_NODE_LOAD, (8u << WR_NODE_LOAD_CHANNEL_SHIFT) | 18u);
    expect_read(WR_CHAN_SHADOW(8) + WR_CHAN_AID_FREQ, 0x07654321u, "channel 8 loads while 7 is pending");
    expect_read(WR_NODE_STATUS, WR_NODE_STATUS_FRESH | WR_NODE_STATUS_VALID, "NODE_STATUS of channel 8's load");

    bench_.progress("NODE_LOAD after the unlock");
    dut_->unlock_valid = 1;
    dut_->unlock_channel = 7;
    cycle();
    write(WR_NODE_LOAD, (7u << WR_NODE_LOAD_CHANNEL_SHIFT) | 18u);
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID_FREQ, 0x07654321u, "AID_FREQ after the unlock");
    dut_->shadow_channel = 7;
    dut_->eval();
    bench_.expect(dut_->shadow_aid_word, 0x0A002001u, "shadow AID word after the load");
    bench_.expect(dut_->shadow_aid_freq_word, 0x07654321u, "shadow AID_FREQ word after the load");

    bench_.progress("a window read in the first cycle after reset");
    reset(4);
    dut_->psel = 1;
    dut_->penable = 0;
    dut_->pwrite = 0;
    dut_->paddr = WR_NODE_FREQ;
    dut_->pstrb = 0xF;
    dut_->eval();
    Access first;
    cycle();
    dut_->penable = 1;
    for (int wait = 0; wait < 16 && bench_.running(); ++wait) {
      dut_->eval();
      if (dut_->pready) {
        first.data = dut_->prdata;
        first.error = dut_->pslverr;
        first.waits = wait;
        cycle();
        break;
      }
      cycle();
    }
    dut_->psel = 0;
    dut_->penable = 0;
    bench_.expect(first.data, 0, "NODE_FREQ in the first cycle after reset");
    bench_.expect(first.error, 0, "no PSLVERR in the first cycle after reset");
    if (first.waits > 6) bench_.error("first read after reset took %d wait states", first.waits);
    write(WR_NODE_INDEX, 17);
    expect_read(WR_NODE_FREQ, 0, "node 17 invalid after reset");
    expect_read(WR_CHAN_SHADOW(7) + WR_CHAN_AID, WR_AID_RESET, "AID after reset");
  }

  void locking() {
    write(WR_COMMIT_MASK, (1u << 5) | (1u << 6));
    write(WR_COMMIT, 0);
    cycle();
    bench_.expect(commits_seen_, 1, "one commit pulse");
    bench_.expect(last_mask_, 0x60u, "commit mask");
    bench_.expect(last_abort_, 0, "commit abort");
    bench_.expect(last_epoch_, 1, "commit epoch");
    expect_read(WR_EPOCH, 1, "EPOCH");
    bench_.expect(transfer(true, WR_CHAN_SHADOW(5) + WR_CHAN_CFG, 0x3).error, 1,
                  "locked shadow write");
    bench_.expect(transfer(true, WR_CHAN_SHADOW(7) + WR_CHAN_CFG, 0x3).error, 0,
                  "other channel unlocked");
    expect_read(WR_CHAN_SHADOW(5) + WR_CHAN_CFG, WR_CFG_RESET, "locked word unchanged");

    bench_.progress("unlock channel 5 only");
    dut_->unlock_valid = 1;
    dut_->unlock_channel = 5;
    cycle();
    bench_.expect(transfer(true, WR_CHAN_SHADOW(5) + WR_CHAN_CFG, 0x3).error, 0,
                  "unlocked shadow write");
    bench_.expect(transfer(true, WR_CHAN_SHADOW(6) + WR_CHAN_CFG, 0x3).error, 1,
                  "channel 6 still locked");

    bench_.progress("an unlock in the cycle of a new commit leaves the channel locked");
    write(WR_COMMIT_MASK, 1u << 5);
    dut_->psel = 1;
    dut_->penable = 0;
    dut_->pwrite = 1;
    dut_->paddr = WR_COMMIT;
    dut_->pwdata = WR_COMMIT_ABORT;
    cycle();
    dut_->penable = 1;
    cycle();
    dut_->psel = 0;
    dut_->penable = 0;
    dut_->unlock_valid = 1;
    dut_->unlock_channel = 5;
    cycle();
    bench_.expect(last_abort_, 1, "abort bit");
    bench_.expect(last_epoch_, 2, "second epoch");
    bench_.expect(transfer(true, WR_CHAN_SHADOW(5) + WR_CHAN_SYNC, 0x3).error, 1,
                  "channel 5 locked by the newer commit");

    bench_.progress("empty mask");
    write(WR_COMMIT_MASK, 0);
    write(WR_COMMIT, 0);
    cycle();
    expect_read(WR_EPOCH, 3, "EPOCH after an empty commit");
    bench_.expect(last_mask_, 0, "empty mask");
  }

  void ring_apply() {
    unsigned ring = 2;
    uint32_t block = WR_RING_BASE(ring);
    write(block + WR_RING_BASE_LO, 0x000000FFu);
    write(block + WR_RING_BASE_HI, 0x1u);
    write(block + WR_RING_SIZE, 5);
    expect_read(block + WR_RING_BASE_LO, 0, "BASE_LO low bits read as 0");
    bench_.expect(apply_seen_, 0, "no apply before APPLY");
    write(block + WR_RING_CONSUMER, 7);
    expect_read(block + WR_RING_CONSUMER, 7, "CONSUMER");
    write(block + WR_RING_APPLY, 1);
    cycle();
    bench_.expect(apply_seen_, 1u << ring, "apply pulse for ring 2 only");
    expect_read(block + WR_RING_APPLY, 1, "APPLY pending");
    dut_->ring_switched = 1u << ring;
    cycle();
    expect_read(block + WR_RING_APPLY, 0, "APPLY done");
    expect_read(block + WR_RING_CONSUMER, 0, "CONSUMER cleared by the switch");
    uint64_t base = 0;
    for (int word = 0; word < 2; ++word) {
      base |= uint64_t(dut_->ring_base[ring * 2 + word]) << (32 * word);
    }
    bench_.expect(base, 0x100000000ull, "base above 4 GB");
    dut_->ring_producer = uint64_t(0x1234) << (16 * ring);
    dut_->ring_applied = 1u << ring;
    expect_read(block + WR_RING_PRODUCER, 0x1234, "PRODUCER");
    expect_read(block + WR_RING_STATUS, WR_RING_STATUS_APPLIED, "STATUS applied");
    expect_read(block + WR_RING_LAST_PRODUCER, 0x1234 ^ 0xFF, "LAST_PRODUCER");
    write(block + WR_RING_RESTART, 1);
  }

  void timebase() {
    uint64_t start = dut_->timebase;
    for (int index = 0; index < 100; ++index) {
      cycle();
    }
    bench_.expect(dut_->timebase - start, 1250, "100 cycles of 12.5 ns");
    write(WR_TB_STEP_NS, 10);
    write(WR_TB_STEP_FRAC, 0);
    start = dut_->timebase;
    for (int index = 0; index < 10; ++index) {
      cycle();
    }
    bench_.expect(dut_->timebase - start, 100, "10 cycles of 10 ns");

    bench_.progress("PPS capture and armed load");
    write(WR_TB_LOAD_LO, 0x89ABCDEFu);
    write(WR_TB_LOAD_HI, 0x01234567u);
    write(WR_TB_CTRL, WR_TB_CTRL_ARM);
    dut_->pps = 1;
    uint64_t raised = dut_->timebase;
    for (int index = 0; index < 4; ++index) {
      cycle();
    }
    dut_->pps = 0;
    uint64_t capture = read(WR_PPS_CAPTURE_LO) | (uint64_t(read(WR_PPS_CAPTURE_HI)) << 32);
    if (capture < raised || capture > raised + 40) {
      bench_.error("PPS capture 0x%llx not at the edge", (unsigned long long)capture);
    }
    expect_read(WR_TB_CTRL, 0, "ARM cleared by the loading edge");
    uint32_t low = read(WR_TB_NOW_LO);
    uint32_t high = read(WR_TB_NOW_HI);
    bench_.expect(high, 0x01234567u, "timebase high after load");
    if (low < 0x89ABCDEFu || low > 0x89ABCDEFu + 400) {
      bench_.error("timebase low 0x%08x after load", low);
    }
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_PPS, WR_IRQ_PPS, "PPS interrupt bit");
  }

  void interrupts() {
    write(WR_IRQ_ENABLE, WR_IRQ_RING_RECORDS(1) | WR_IRQ_OVERFLOW);
    dut_->ring_irq = 1u << 1;
    cycle();
    cycle();
    cycle();
    bench_.expect(dut_->irq_records, 1, "irq_records");
    bench_.expect(dut_->irq_events, 0, "irq_events quiet");
    dut_->overflow_event = 1;
    cycle();
    cycle();
    cycle();
    bench_.expect(dut_->irq_events, 1, "irq_events on overflow");
    expect_read(WR_OVERFLOWS, 1, "OVERFLOWS");
    dut_->missed_window = 1;
    cycle();
    expect_read(WR_MISSED_WINDOWS, 1, "MISSED_WINDOWS");
    dut_->ring_drops[1] = 3;
    cycle();
    cycle();
    uint32_t status = read(WR_IRQ_STATUS);
    bench_.expect(status & (WR_IRQ_RING_DROP(1) | WR_IRQ_MISSED_WINDOW | WR_IRQ_OVERFLOW),
                  WR_IRQ_RING_DROP(1) | WR_IRQ_MISSED_WINDOW | WR_IRQ_OVERFLOW, "event bits");
    write(WR_IRQ_STATUS, status);
    cycle();
    cycle();
    expect_read(WR_IRQ_STATUS, 0, "W1C clears");
    bench_.expect(dut_->irq_records, 0, "irq_records cleared");
    bench_.expect(dut_->irq_events, 0, "irq_events cleared");
    dut_->ring_halted = 1u << 3;
    cycle();
    cycle();
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_RING_ERROR(3), WR_IRQ_RING_ERROR(3), "ring error");
    bench_.expect(read(WR_RING_BASE(3) + WR_RING_DROPS), 0, "DROPS of ring 3");
  }

  void reset_access() {
    write(WR_GAIN_TARGET, 0x4321);
    write(WR_COMMIT_MASK, 0xFFFF);
    dut_->psel = 1;
    dut_->penable = 0;
    dut_->pwrite = 1;
    dut_->paddr = WR_GAIN_TARGET;
    dut_->pwdata = 0x777;
    cycle();
    dut_->penable = 1;
    dut_->rst_n = 0;
    for (int index = 0; index < 16; ++index) {
      dut_->eval();
      if (dut_->pready) {
        bench_.error("pready in reset with an access pending");
      }
      cycle();
    }
    dut_->psel = 0;
    dut_->penable = 0;
    dut_->rst_n = 1;
    bench_.progress("access in the first cycle after reset");
    Access first = transfer(true, WR_GAIN_TARGET, 0x99);
    bench_.expect(first.error, 0, "first write after reset");
    expect_read(WR_GAIN_TARGET, 0x99, "written in the first cycle after reset");
    expect_read(WR_COMMIT_MASK, 0, "COMMIT_MASK reset");
  }

  // Pulse an event input for one cycle, then let the registers settle
  template <typename Port>
  void pulse(Port& input) {
    input = 1;
    cycle();
    cycle();
    cycle();
  }

  void expect_b_status(uint32_t expected, const char* what) {
    expect_read(WR_B_STATUS, expected, what);
  }

  void antenna_b() {
    antenna_fields_ = true;
    bench_.progress("reset values of antenna B's registers");
    dut_->power_level_b = 0x00012345u;
    dut_->gain_level_b = WR_GAIN_B_RESET;
    expect_read(WR_CTRL, WR_CTRL_RESET, "CTRL");
    bench_.expect(dut_->b_enable, 0, "b_enable after reset");
    expect_read(WR_POWER_B, 0x00012345u, "POWER_B");
    expect_read(WR_GAIN_B, WR_GAIN_B_RESET, "GAIN_B");
    expect_read(WR_OVERFLOWS_B, 0, "OVERFLOWS_B");
    expect_read(WR_B_SLIPS, 0, "B_SLIPS");
    expect_read(WR_B_LOSS_FRAMES, WR_B_LOSS_FRAMES_RESET, "B_LOSS_FRAMES");
    bench_.expect(dut_->b_loss_frames, WR_B_LOSS_FRAMES_RESET, "b_loss_frames after reset");
    expect_b_status(0, "B_STATUS");
    for (unsigned channel = 0; channel < WR_NUM_CHANNELS; channel += 5) {
      uint32_t cfg = read(WR_CHAN_SHADOW(channel) + WR_CHAN_CFG);
      uint32_t loop = read(WR_CHAN_SHADOW(channel) + WR_CHAN_LOOP);
      bench_.expect((cfg & WR_CFG_ANTENNA_MASK) >> WR_CFG_ANTENNA_SHIFT, WR_ANTENNA_A, "ANTENNA reset");
      bench_.expect((loop & WR_LOOP_COMBINE_SPAN_MASK) >> WR_LOOP_COMBINE_SPAN_SHIFT, 0,
                    "COMBINE_SPAN reset");
    }

    bench_.progress("access types and reserved bits");
    for (uint32_t address : {WR_POWER_B, WR_GAIN_B, WR_OVERFLOWS_B, WR_B_SLIPS, WR_B_STATUS}) {
      uint32_t before = read(address);
      bench_.expect(transfer(true, address, 0xFFFFFFFFu).error, 0, "read-only write");
      expect_read(address, before, "read-only register unchanged");
    }
    write(WR_B_LOSS_FRAMES, 0xFFFFFF05u);
    expect_read(WR_B_LOSS_FRAMES, 0x05u, "B_LOSS_FRAMES masked");
    bench_.expect(dut_->b_loss_frames, 0x05u, "b_loss_frames");
    write(WR_B_LOSS_FRAMES, 0);
    expect_read(WR_B_LOSS_FRAMES, 0, "B_LOSS_FRAMES of 0 reads 0");
    bench_.expect(dut_->b_loss_frames, 0, "b_loss_frames of 0");
    write(WR_CTRL, 0xFFFFFFFFu);
    expect_read(WR_CTRL, 0x00001FF1u, "CTRL masked");
    bench_.expect(dut_->b_enable, 1, "b_enable");
    write(WR_CTRL, WR_CTRL_RESET);
    bench_.expect(dut_->b_enable, 0, "b_enable cleared");
    write(WR_IRQ_ENABLE, 0xFFFFFFFFu);
    expect_read(WR_IRQ_ENABLE, WR_IRQ_RECORDS_MASK | WR_IRQ_EVENTS_MASK, "IRQ_ENABLE masked");
    write(WR_IRQ_ENABLE, 0);
    bench_.expect(transfer(false, 0x0094, 0).error, 1, "read above NODE_WRITE");
    bench_.expect(transfer(true, 0x0094, 1).error, 1, "write above NODE_WRITE");

    bench_.progress("ANTENNA and COMBINE_SPAN in the shadow words");
    for (uint32_t code = 0; code < 4; ++code) {
      uint32_t cfg = WR_CFG_RESET | (code << WR_CFG_ANTENNA_SHIFT);
      uint32_t loop = WR_LOOP_RESET | ((code * 2 + 1) << WR_LOOP_COMBINE_SPAN_SHIFT);
      write(WR_CHAN_SHADOW(17) + WR_CHAN_CFG, cfg | 0xFC000000u);
      write(WR_CHAN_SHADOW(17) + WR_CHAN_LOOP, loop | 0xFFF80000u);
      expect_read(WR_CHAN_SHADOW(17) + WR_CHAN_CFG, cfg, "CFG with ANTENNA");
      expect_read(WR_CHAN_SHADOW(17) + WR_CHAN_LOOP, loop, "LOOP with COMBINE_SPAN");
      dut_->shadow_channel = 17;
      dut_->eval();
      bench_.expect(dut_->shadow_cfg_word, cfg, "shadow_cfg antenna");
      bench_.expect(dut_->shadow_loop_word, loop, "shadow_cfg combine_span");
    }
    write(WR_CHAN_SHADOW(17) + WR_CHAN_LOOP, 0xFFFFFFFFu);
    expect_read(WR_CHAN_SHADOW(17) + WR_CHAN_LOOP, 0x0007FFFFu, "LOOP masked");
    for (unsigned channel : {6u, 13u, 31u}) {
      uint32_t cfg = read(WR_CHAN_STATUS(channel) + WR_CHAN_ACTIVE_CFG);
      uint32_t loop = read(WR_CHAN_STATUS(channel) + WR_CHAN_ACTIVE_LOOP);
      bench_.expect(cfg, ((channel % 6) << WR_CFG_RATE_SHIFT) | ((channel % 4) << WR_CFG_ANTENNA_SHIFT),
                    "ACTIVE_CFG with ANTENNA");
      bench_.expect(loop, (channel % 8) << WR_LOOP_COMBINE_SPAN_SHIFT, "ACTIVE_LOOP with COMBINE_SPAN");
    }

    bench_.progress("B_STATUS");
    dut_->b_paired = 1;
    cycle();
    expect_b_status(0, "PAIRED reads 0 while B_ENABLE is clear");
    write(WR_CTRL, WR_CTRL_RESET | WR_CTRL_B_ENABLE);
    expect_b_status(WR_B_STATUS_PAIRED, "PAIRED");
    dut_->b_paired = 0;
    pulse(dut_->b_lost);
    expect_b_status(WR_B_STATUS_LOST, "LOST after the loss");
    for (int index = 0; index < 20; ++index) {
      cycle();
    }
    expect_b_status(WR_B_STATUS_LOST, "LOST held");
    dut_->b_paired = 1;
    cycle();
    expect_b_status(WR_B_STATUS_PAIRED, "PAIRED again after the restart");
    dut_->b_paired = 0;
    pulse(dut_->b_lost);
    expect_b_status(WR_B_STATUS_LOST, "LOST a second time");
    write(WR_CTRL, WR_CTRL_RESET);
    expect_b_status(0, "LOST reads 0 while B_ENABLE is clear");
    write(WR_CTRL, WR_CTRL_RESET | WR_CTRL_B_ENABLE);
    expect_b_status(0, "no status after B_ENABLE is set again, before B starts");

    bench_.progress("counters");
    for (int index = 0; index < 3; ++index) {
      pulse(dut_->b_slip);
    }
    pulse(dut_->overflow_event_b);
    pulse(dut_->overflow_event_b);
    dut_->b_slip = 1;
    dut_->overflow_event_b = 1;
    cycle();
    cycle();
    expect_read(WR_B_SLIPS, 4, "B_SLIPS after four slips");
    expect_read(WR_OVERFLOWS_B, 3, "OVERFLOWS_B after three drops");
    expect_read(WR_OVERFLOWS, 0, "OVERFLOWS untouched by antenna B");

    bench_.progress("saturation");
    dut_->preset_counters = 1;
    cycle();
    cycle();
    const uint32_t preset = 0xFFFFFFFCu;
    expect_read(WR_B_SLIPS, preset, "B_SLIPS preset");
    for (int index = 0; index < 6; ++index) {
      dut_->b_slip = 1;
      dut_->overflow_event_b = 1;
      dut_->overflow_event = 1;
      dut_->missed_window = 1;
      dut_->late_result = 1;
      cycle();
    }
    dut_->late_result = 0;
    cycle();
    for (uint32_t address : {WR_B_SLIPS, WR_OVERFLOWS_B, WR_OVERFLOWS, WR_MISSED_WINDOWS,
                             WR_LATE_RESULTS}) {
      expect_read(address, 0xFFFFFFFFu, "counter saturated");
    }
    pulse(dut_->b_slip);
    expect_read(WR_B_SLIPS, 0xFFFFFFFFu, "B_SLIPS stays saturated");

    bench_.progress("interrupt bits and enables");
    write(WR_IRQ_STATUS, 0xFFFFFFFFu);
    cycle();
    expect_read(WR_IRQ_STATUS, 0, "IRQ_STATUS cleared");
    write(WR_IRQ_ENABLE, WR_IRQ_B_LOST);
    pulse(dut_->b_lost);
    expect_read(WR_IRQ_STATUS, WR_IRQ_B_LOST, "B lost bit");
    bench_.expect(dut_->irq_events, 1, "irq_events on B lost");
    bench_.expect(dut_->irq_records, 0, "irq_records quiet on B lost");
    pulse(dut_->overflow_event_b);
    expect_read(WR_IRQ_STATUS, WR_IRQ_B_LOST | WR_IRQ_B_OVERFLOW, "B overflow bit");
    write(WR_IRQ_STATUS, WR_IRQ_B_LOST);
    cycle();
    cycle();
    expect_read(WR_IRQ_STATUS, WR_IRQ_B_OVERFLOW, "B lost bit cleared alone");
    bench_.expect(dut_->irq_events, 0, "B overflow masked");
    write(WR_IRQ_ENABLE, WR_IRQ_B_OVERFLOW);
    cycle();
    cycle();
    bench_.expect(dut_->irq_events, 1, "irq_events on B overflow");
    write(WR_IRQ_STATUS, WR_IRQ_B_OVERFLOW);
    cycle();
    cycle();
    bench_.expect(dut_->irq_events, 0, "irq_events after the clear");
    pulse(dut_->overflow_event_b);
    bench_.expect(dut_->irq_events, 1, "irq_events on a B overflow while enabled");
    write(WR_IRQ_STATUS, WR_IRQ_B_OVERFLOW);
    cycle();
    cycle();
    bench_.expect(dut_->irq_events, 0, "irq_events after the second clear");
    expect_read(WR_IRQ_STATUS, 0, "IRQ_STATUS empty");
  }

  void readback() {
    bench_.progress("AGC power and gain");
    dut_->power_level = 0x89ABCDEFu;
    dut_->gain_level = 0x5A3Cu;
    expect_read(WR_POWER, 0x89ABCDEFu, "POWER");
    expect_read(WR_GAIN, 0x5A3Cu, "GAIN");
    bench_.expect(transfer(true, WR_POWER, 5).error, 0, "write to POWER");
    expect_read(WR_POWER, 0x89ABCDEFu, "POWER unchanged");

    bench_.progress("coalescing and error address of every ring");
    for (unsigned ring = 0; ring < WR_NUM_RINGS; ++ring) {
      const uint32_t block = WR_RING_BASE(ring);
      const uint32_t count = 0xFFFF0000u | (0x0101u * (ring + 3));
      const uint32_t timeout = 0x00ABCDE0u + ring;
      write(block + WR_RING_COALESCE_COUNT, count);
      write(block + WR_RING_COALESCE_TIMEOUT, timeout);
      expect_read(block + WR_RING_COALESCE_COUNT, count & 0xFFFFu, "COALESCE_COUNT masked");
      expect_read(block + WR_RING_COALESCE_TIMEOUT, timeout, "COALESCE_TIMEOUT");
      bench_.expect(uint32_t(uint64_t(dut_->ring_coalesce_count) >> (16 * ring)) & 0xFFFFu, count & 0xFFFFu,
                    "coalesce_count output");
      bench_.expect(dut_->ring_coalesce_timeout[ring], timeout, "coalesce_timeout output");
      expect_read(block + WR_RING_ERROR_ADDR_LO, ring, "ERROR_ADDR_LO");
      expect_read(block + WR_RING_ERROR_ADDR_HI, 1, "ERROR_ADDR_HI");
    }
    for (unsigned ring = 0; ring < WR_NUM_RINGS; ++ring) {
      expect_read(WR_RING_BASE(ring) + WR_RING_COALESCE_TIMEOUT, 0x00ABCDE0u + ring,
                  "COALESCE_TIMEOUT kept by the other rings' writes");
    }

    bench_.progress("offsets past the last ring register");
    for (uint32_t offset : {0x38u, 0x3Cu}) {
      bench_.expect(transfer(false, WR_RING_BASE(1) + offset, 0).error, 1, "unmapped ring read");
      bench_.expect(transfer(true, WR_RING_BASE(1) + offset, 5).error, 1, "unmapped ring write");
    }
    expect_read(WR_RING_BASE(1) + WR_RING_COALESCE_COUNT, 0x0404u, "COALESCE_COUNT after the refused write");

    bench_.progress("SEARCH shadow word and the active search word");
    write(WR_CHAN_SHADOW(22) + WR_CHAN_SEARCH, 0xFFFFFFFFu);
    expect_read(WR_CHAN_SHADOW(22) + WR_CHAN_SEARCH, 0xFFFF03FFu, "SEARCH masked");
    write(WR_CHAN_SHADOW(23) + WR_CHAN_SEARCH, 0x12340155u);
    expect_read(WR_CHAN_SHADOW(23) + WR_CHAN_SEARCH, 0x12340155u, "SEARCH of the next channel");
    expect_read(WR_CHAN_SHADOW(22) + WR_CHAN_SEARCH, 0xFFFF03FFu, "SEARCH kept");
    dut_->shadow_channel = 23;
    dut_->eval();
    bench_.expect(dut_->shadow_search_word, 0x12340155u, "shadow_cfg search word");
    for (unsigned channel : {0u, 22u, 31u}) {
      expect_read(WR_CHAN_STATUS(channel) + WR_CHAN_ACTIVE_SEARCH, active_search(channel) & 0xFFFF03FFu,
                  "ACTIVE_SEARCH");
    }
  }

  // Write a register at a byte offset and check that the word's register took the value
  void expect_lane_write(uint32_t address, unsigned lane, uint32_t value, uint32_t expected, const char* name) {
    const uint32_t before = read(address);
    const Access written = transfer(true, address + lane, value);
    if (written.error) bench_.error("write of %s at byte offset %u returned PSLVERR", name, lane);
    const uint32_t after = read(address);
    if (after != expected || after == before) {
      bench_.error("%s after a write at byte offset %u: 0x%08x, expected 0x%08x (0x%08x before)", name, lane, after,
                   expected, before);
    }
    expect_lane_read(address, lane, name);
  }

  // Read a register at a byte offset and at its word address, and compare
  void expect_lane_read(uint32_t address, unsigned lane, const char* name) {
    const Access offset_read = transfer(false, address + lane, 0);
    const uint32_t word = read(address);
    if (offset_read.error) bench_.error("read of %s at byte offset %u returned PSLVERR", name, lane);
    if (offset_read.data != word) {
      bench_.error("%s at byte offset %u reads 0x%08x, at the word address 0x%08x", name, lane, offset_read.data, word);
    }
  }

  // A read-only register ignores a write at a byte offset, without an error
  void expect_lane_read_only(uint32_t address, unsigned lane, const char* name, bool steady = true) {
    const uint32_t before = read(address);
    const Access written = transfer(true, address + lane, ~before);
    if (written.error) bench_.error("write of read-only %s at byte offset %u returned PSLVERR", name, lane);
    if (steady) {
      bench_.expect(read(address), before, name);
      expect_lane_read(address, lane, name);
    }
  }

  static uint32_t lane_value(uint32_t address, unsigned lane) {
    return (0xA5C3E187u ^ (0x11111111u * lane)) + address * 0x01000193u;
  }

  // Every register of every region, written and read at byte offsets 1, 2 and 3
  void byte_lanes() {
    dut_->power_level = 0x89ABCDEFu;
    dut_->gain_level = 0x5A3Cu;
    dut_->power_level_b = 0x12345678u;
    dut_->gain_level_b = 0x0F0Fu;
    const struct {
      uint32_t address;
      uint32_t mask;
      const char* name;
    } globals[] = {{WR_GAIN_TARGET, 0xFFFFu, "GAIN_TARGET"},
                   {WR_IRQ_ENABLE, WR_IRQ_RECORDS_MASK | WR_IRQ_EVENTS_MASK, "IRQ_ENABLE"},
                   {WR_COMMIT_MASK, 0xFFFFFFFFu, "COMMIT_MASK"},
                   {WR_TB_STEP_NS, 0xFFu, "TB_STEP_NS"},
                   {WR_TB_STEP_FRAC, 0xFFFFFFFFu, "TB_STEP_FRAC"},
                   {WR_TB_LOAD_LO, 0xFFFFFFFFu, "TB_LOAD_LO"},
                   {WR_TB_LOAD_HI, 0xFFFFFFFFu, "TB_LOAD_HI"},
                   {WR_B_LOSS_FRAMES, 0xFFu, "B_LOSS_FRAMES"},
                   {WR_MAX_AGE, WR_MAX_AGE_MASK, "MAX_AGE"},
                   {WR_NODE_INDEX, 0xFFu, "NODE_INDEX"}};
    const uint32_t ctrl_values[4] = {0, 0x0BB1u, 0x1CC0u, 0x0DD1u};
    for (unsigned lane = 1; lane < 4; ++lane) {
      bench_.progress("global registers at byte offset %u", lane);
      expect_lane_write(WR_CTRL, lane, ctrl_values[lane], ctrl_values[lane], "CTRL");
      for (const auto& reg : globals) {
        const uint32_t value = lane_value(reg.address, lane);
        expect_lane_write(reg.address, lane, value, value & reg.mask, reg.name);
      }
      expect_lane_write(WR_TB_CTRL, lane, WR_TB_CTRL_ARM, WR_TB_CTRL_ARM, "TB_CTRL");
      expect_lane_write(WR_TB_CTRL, lane, 0, 0, "TB_CTRL");
      expect_lane_write(WR_NODE_CTRL, lane, 0, 0, "NODE_CTRL");
      expect_lane_write(WR_NODE_CTRL, lane, WR_NODE_CTRL_UPDATE, WR_NODE_CTRL_UPDATE, "NODE_CTRL");

      // Clear an overflow event through IRQ_STATUS
      pulse(dut_->overflow_event);
      bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_OVERFLOW, WR_IRQ_OVERFLOW, "overflow event set");
      expect_lane_read(WR_IRQ_STATUS, lane, "IRQ_STATUS");
      bench_.expect(transfer(true, WR_IRQ_STATUS + lane, WR_IRQ_OVERFLOW).error, 0, "IRQ_STATUS write at a byte offset");
      bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_OVERFLOW, 0, "overflow event cleared at a byte offset");

      // Commit with an empty mask
      write(WR_COMMIT_MASK, 0);
      const uint32_t epoch = read(WR_EPOCH);
      const unsigned commits = commits_seen_;
      bench_.expect(transfer(true, WR_COMMIT + lane, 0).error, 0, "COMMIT write at a byte offset");
      cycle();
      bench_.expect(commits_seen_, commits + 1, "one commit pulse from COMMIT at a byte offset");
      bench_.expect(read(WR_EPOCH), epoch + 1, "EPOCH after COMMIT at a byte offset");
      expect_lane_read(WR_EPOCH, lane, "EPOCH");

      for (uint32_t address : {WR_ID, WR_POWER, WR_GAIN, WR_MISSED_WINDOWS, WR_OVERFLOWS, WR_LATE_RESULTS, WR_POWER_B,
                               WR_GAIN_B, WR_TB_NOW_HI, WR_PPS_CAPTURE_LO, WR_PPS_CAPTURE_HI, WR_OVERFLOWS_B,
                               WR_B_SLIPS, WR_B_STATUS, WR_NODE_STATUS, WR_NODE_LOAD, WR_NODE_WRITE}) {
        expect_lane_read_only(address, lane, "read-only global register", address != WR_NODE_LOAD && address != WR_NODE_WRITE);
      }
      expect_lane_read_only(WR_TB_NOW_LO, lane, "TB_NOW_LO", false);
    }
    write(WR_TB_STEP_NS, WR_TB_STEP_NS_RESET);
    write(WR_TB_STEP_FRAC, WR_TB_STEP_FRAC_RESET);
    write(WR_MAX_AGE, 0);

    bench_.progress("node window at byte offsets");
    write(WR_NODE_FREQ + 1, 0x0123ABCDu);
    write(WR_NODE_TIME + 2, WR_NODE_TIME_VALID | 0x000042u);
    write(WR_NODE_WRITE + 3, 0x33);
    write(WR_NODE_INDEX + 1, 0x33);
    const Access frequency = transfer(false, WR_NODE_FREQ + 2, 0);
    bench_.expect(frequency.error, 0, "NODE_FREQ read at byte offset 2");
    bench_.expect(frequency.data, 0x0123ABCDu, "NODE_FREQ written and read at byte offsets");
    expect_lane_read(WR_NODE_TIME, 3, "NODE_TIME");
    bench_.expect(read(WR_NODE_TIME) & (WR_NODE_TIME_VALID | WR_NODE_TIME_MASK), WR_NODE_TIME_VALID | 0x42u,
                  "NODE_TIME written at a byte offset");
    write(WR_CHAN_SHADOW(9) + WR_CHAN_AID_FREQ, 0);
    write(WR_NODE_LOAD + 3, (9u << WR_NODE_LOAD_CHANNEL_SHIFT) | 0x33u);
    expect_read(WR_CHAN_SHADOW(9) + WR_CHAN_AID_FREQ, 0x0123ABCDu, "NODE_LOAD at byte offset 3");
    expect_lane_read(WR_NODE_STATUS, 1, "NODE_STATUS");

    const struct {
      uint32_t offset;
      uint32_t mask;
      const char* name;
    } ring_registers[] = {{WR_RING_BASE_LO, 0xFFFFFF00u, "BASE_LO"},
                          {WR_RING_BASE_HI, 0xFFFFFFFFu, "BASE_HI"},
                          {WR_RING_SIZE, 0xFu, "SIZE"},
                          {WR_RING_CONSUMER, 0xFFFFu, "CONSUMER"},
                          {WR_RING_COALESCE_COUNT, 0xFFFFu, "COALESCE_COUNT"},
                          {WR_RING_COALESCE_TIMEOUT, 0xFFFFFFFFu, "COALESCE_TIMEOUT"}};
    dut_->ring_producer = 0x4444333322221111ull;
    for (unsigned ring = 0; ring < WR_NUM_RINGS; ++ring) {
      dut_->ring_drops[ring] = 0x100u + ring;
    }
    dut_->ring_applied = 0x5;
    for (unsigned ring = 0; ring < WR_NUM_RINGS; ++ring) {
      bench_.progress("ring %u at byte offsets 1 to 3", ring);
      const uint32_t block = WR_RING_BASE(ring);
      for (unsigned lane = 1; lane < 4; ++lane) {
        for (const auto& reg : ring_registers) {
          const uint32_t value = lane_value(block + reg.offset, lane);
          expect_lane_write(block + reg.offset, lane, value, value & reg.mask, reg.name);
        }
        for (uint32_t offset : {WR_RING_PRODUCER, WR_RING_STATUS, WR_RING_DROPS, WR_RING_ERROR_ADDR_LO,
                                WR_RING_ERROR_ADDR_HI, WR_RING_LAST_PRODUCER}) {
          expect_lane_read_only(block + offset, lane, "read-only ring register");
        }

        // Pulse apply and restart
        apply_seen_ = 0;
        restart_seen_ = 0;
        bench_.expect(transfer(true, block + WR_RING_APPLY + lane, 1).error, 0, "APPLY at a byte offset");
        bench_.expect(transfer(true, block + WR_RING_RESTART + lane, 1).error, 0, "RESTART at a byte offset");
        cycle();
        bench_.expect(apply_seen_, 1u << ring, "apply pulse from a byte offset");
        bench_.expect(restart_seen_, 1u << ring, "restart pulse from a byte offset");
        expect_lane_read(block + WR_RING_APPLY, lane, "APPLY");
        bench_.expect(read(block + WR_RING_APPLY), 1, "APPLY pending");
        dut_->ring_switched = 1u << ring;
        cycle();
      }
    }

    bench_.progress("shadow bank at byte offsets 1 to 3");
    const struct {
      uint32_t offset;
      uint32_t mask;
      const char* name;
    } shadow_words[] = {{WR_CHAN_CFG, 0x03FF073Fu, "CFG"},   {WR_CHAN_SEARCH, 0xFFFF03FFu, "SEARCH"},
                        {WR_CHAN_SYNC, 0xFFFFFFFFu, "SYNC"}, {WR_CHAN_LOOP, 0x0007FFFFu, "LOOP"},
                        {WR_CHAN_AID, 0xFFFF3F01u, "AID"},   {WR_CHAN_AID_FREQ, 0xFFFFFFFFu, "AID_FREQ"}};
    for (unsigned lane = 1; lane < 4; ++lane) {
      const uint32_t block = WR_CHAN_SHADOW(10 + 7 * lane);
      for (const auto& word : shadow_words) {
        const uint32_t value = lane_value(block + word.offset, lane);
        expect_lane_write(block + word.offset, lane, value, value & word.mask, word.name);
      }
    }

    bench_.progress("status block at byte offsets 1 to 3");
    for (unsigned lane = 1; lane < 4; ++lane) {
      const uint32_t block = WR_CHAN_STATUS(3 + 9 * lane);
      for (uint32_t offset = 0; offset < 0x1C; offset += 4) {
        expect_lane_read_only(block + offset, lane, "status word");
      }
    }
  }

  // Expected decode of a word address
  static bool mapped(uint32_t address) {
    const uint32_t region = address >> 12;
    const uint32_t word = address & 0xFFCu;
    if (region == 0 && (word >> 8) == 0) return word <= WR_IRQ_ENABLE || (word >= WR_COMMIT_MASK && word <= WR_NODE_WRITE);
    if (region == 0 && (word >> 8) == 1) return (word & 0x3Cu) <= WR_RING_LAST_PRODUCER;
    if (region == 1 && (word >> 10) == 0) return (word & 0x1Cu) <= WR_CHAN_AID_FREQ;
    if (region == 2 && (word >> 10) == 0) return (word & 0x1Cu) <= 0x18u;
    return false;
  }

  // Every address of the map: an unmapped one returns PSLVERR at once and reads 0
  void unmapped() {
    unsigned missing = 0;
    for (uint32_t word = 0; word < 0x10000u && bench_.running(); word += 4) {
      if ((word & 0xFFF) == 0) bench_.progress("addresses from 0x%04x, %u unmapped so far", word, missing);
      const uint32_t lane = (word >> 2) & 3u;
      const Access answer = transfer(false, word + lane, 0);
      if (mapped(word)) {
        if (answer.error) bench_.error("read of mapped address 0x%04x returned PSLVERR", word + lane);
        continue;
      }
      ++missing;
      if (!answer.error || answer.waits != 0 || answer.data != 0) {
        bench_.error("read of unmapped 0x%04x: PSLVERR %d, %d wait states, data 0x%08x", word + lane, answer.error,
                     answer.waits, answer.data);
      }
      const Access written = transfer(true, word + (lane ^ 3u), 0xFFFFFFFFu);
      if (!written.error || written.waits != 0) {
        bench_.error("write of unmapped 0x%04x: PSLVERR %d, %d wait states", word + (lane ^ 3u), written.error,
                     written.waits);
      }
    }
    bench_.progress("%u unmapped word addresses", missing);
    expect_read(WR_CTRL, WR_CTRL_RESET, "CTRL after the sweep");
    expect_read(WR_GAIN_TARGET, WR_GAIN_TARGET_RESET, "GAIN_TARGET after the sweep");
  }

  // pps held high through resets of 16 to 56 cycles gives no event, and the next rise is taken
  void pps_reset() {
    bench_.progress("first rise of pps");
    for (int index = 0; index < 4; ++index) cycle();
    dut_->pps = 1;
    for (int index = 0; index < 6; ++index) cycle();
    bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_PPS, WR_IRQ_PPS, "PPS event of the first rise");
    write(WR_IRQ_STATUS, WR_IRQ_PPS);
    expect_read(WR_IRQ_STATUS, 0, "PPS event cleared");

    for (int length : {16, 31, 56}) {
      bench_.progress("pps high through a reset of %d cycles", length);
      reset(length);
      for (int index = 0; index < 40; ++index) cycle();
      bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_PPS, 0, "no PPS event after reset");
      expect_read(WR_PPS_CAPTURE_LO, 0, "PPS_CAPTURE_LO after reset");
      expect_read(WR_PPS_CAPTURE_HI, 0, "PPS_CAPTURE_HI after reset");

      // Take the next rise
      dut_->pps = 0;
      for (int index = 0; index < 4; ++index) cycle();
      expect_read(WR_PPS_CAPTURE_LO, 0, "PPS_CAPTURE_LO while pps is low");
      dut_->pps = 1;
      const uint64_t raised = dut_->timebase;
      for (int index = 0; index < 4; ++index) cycle();
      const uint64_t capture = read(WR_PPS_CAPTURE_LO) | (uint64_t(read(WR_PPS_CAPTURE_HI)) << 32);
      if (capture < raised || capture > raised + 40) {
        bench_.error("PPS capture %llu ns, pps rose at %llu ns", (unsigned long long)capture, (unsigned long long)raised);
      }
      bench_.expect(read(WR_IRQ_STATUS) & WR_IRQ_PPS, WR_IRQ_PPS, "PPS event of the next rise");
      write(WR_IRQ_STATUS, WR_IRQ_PPS);
    }
  }

  // A COMMIT write waits with PREADY low while commit_ready is low
  void commit_handshake() {
    write(WR_COMMIT_MASK, 0x00010003u);
    unsigned expected_epoch = 0;
    for (int hold : {1, 2, 6, 7, 40}) {
      bench_.progress("COMMIT with commit_ready low for %d cycles", hold);
      const unsigned commits = commits_seen_;
      dut_->commit_ready = 0;
      bench_.expect(transfer(false, WR_EPOCH, 0).waits, 0, "EPOCH read while commit_ready is low");
      dut_->psel = 1;
      dut_->penable = 0;
      dut_->pwrite = 1;
      dut_->paddr = WR_COMMIT;
      dut_->pwdata = hold & 1;
      dut_->pstrb = 0xF;
      cycle();
      dut_->penable = 1;
      for (int wait = 0; wait < hold; ++wait) {
        dut_->eval();
        if (dut_->pready) bench_.error("pready with commit_ready low, wait state %d", wait);
        cycle();
      }
      dut_->commit_ready = 1;
      dut_->eval();
      bench_.expect(dut_->pready, 1, "pready once commit_ready rises");
      bench_.expect(dut_->pslverr, 0, "no PSLVERR on the COMMIT");
      bench_.expect(commits_seen_, commits, "no commit_valid before the write completes");
      cycle();
      dut_->psel = 0;
      dut_->penable = 0;
      for (int index = 0; index < 4; ++index) cycle();
      ++expected_epoch;
      bench_.expect(commits_seen_, commits + 1, "one commit_valid pulse");
      bench_.expect(last_epoch_, expected_epoch, "commit epoch");
      bench_.expect(last_abort_, unsigned(hold & 1), "commit abort");
      bench_.expect(last_mask_, 0x00010003u, "commit mask");
      expect_read(WR_EPOCH, expected_epoch, "one epoch step");
      expect_read(WR_COMMIT_MASK, 0x00010003u, "COMMIT_MASK unchanged");
      expect_read(WR_CTRL, WR_CTRL_RESET, "CTRL unchanged");
      bench_.expect(transfer(true, WR_CHAN_SHADOW(1) + WR_CHAN_SYNC, 5).error, 1, "channel 1 locked by the commit");
    }

    bench_.progress("COMMIT with partial strobes while commit_ready is low");
    const unsigned commits = commits_seen_;
    dut_->commit_ready = 0;
    const Access refused = transfer(true, WR_COMMIT, 0, 0x3);
    bench_.expect(refused.error, 1, "PSLVERR on partial strobes");
    bench_.expect(refused.waits, 0, "refused COMMIT without wait states");
    dut_->commit_ready = 1;
    for (int index = 0; index < 4; ++index) cycle();
    bench_.expect(commits_seen_, commits, "no commit from a refused COMMIT");
    expect_read(WR_EPOCH, expected_epoch, "EPOCH unchanged by a refused COMMIT");
  }

  // Every POWER_LOG2 from 0 to 15, written with each of the other CTRL fields set and clear.
  // An accepted value reads back and reaches the front end as written, and a refused one as the
  // value that CTRL stores in its place.
  void power_log2_values() {
    const uint32_t others[2] = {WR_CTRL_AGC_FREEZE | (7u << WR_CTRL_DC_SHIFT_SHIFT) | WR_CTRL_B_ENABLE,
                                0u};
    unsigned accepted = 0;
    for (const uint32_t other : others) {
      write(WR_CTRL, WR_CTRL_RESET);
      for (unsigned value = 0; value < 16; ++value) {
        const uint32_t word = other | (value << WR_CTRL_POWER_LOG2_SHIFT);
        write(WR_CTRL, word);
        const bool takes = power_log2_accepted(value);
        const unsigned expected = takes ? value : power_log2_stored(value);
        accepted += takes && other == 0;
        expect_read(WR_CTRL, (word & ~WR_CTRL_POWER_LOG2_MASK) | (expected << WR_CTRL_POWER_LOG2_SHIFT),
                    takes ? "CTRL with an accepted POWER_LOG2" : "CTRL after a refused POWER_LOG2");
        bench_.expect(dut_->power_log2, expected, "power_log2 output");
        bench_.expect(dut_->agc_freeze, (other & WR_CTRL_AGC_FREEZE) ? 1 : 0, "agc_freeze beside POWER_LOG2");
        bench_.expect(dut_->dc_shift, (other >> WR_CTRL_DC_SHIFT_SHIFT) & 15u, "dc_shift beside POWER_LOG2");
      }
    }
    bench_.progress("POWER_LOG2: %u of 16 values accepted", accepted);
    write(WR_CTRL, WR_CTRL_RESET);
    expect_read(WR_CTRL, WR_CTRL_RESET, "CTRL back at its reset value");
  }

  // A refused value stores the shortest accepted block
  static unsigned power_log2_stored(unsigned value) {
#ifdef WR_CTRL_POWER_LOG2_MIN
    return value < WR_CTRL_POWER_LOG2_MIN ? WR_CTRL_POWER_LOG2_MIN : value;
#else
    return value;
#endif
  }

  // Values that the register header lets CTRL take
  static bool power_log2_accepted(unsigned value) {
#ifdef WR_CTRL_POWER_LOG2_MIN
    return value >= WR_CTRL_POWER_LOG2_MIN;
#else
    (void)value;
    return true;
#endif
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_regs> dut_;
  tb::Bench bench_;
  std::string scenario_;
  int status_delay_ = 0;
  unsigned commits_seen_ = 0;
  uint32_t last_mask_ = 0;
  unsigned last_abort_ = 0;
  unsigned last_epoch_ = 0;
  unsigned apply_seen_ = 0;
  unsigned restart_seen_ = 0;
  int node_waits_ = 0;
  bool antenna_fields_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("scenario=");
  std::string scenario = (match && *match) ? std::string(match + 10) : "regs_map";
  RegsTest test(context.get(), scenario);
  return test.run();
}
