// Top-level testbench

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "Vtb_top.h"
#include "case_file.h"
#include "tb_util.h"
#include "wr_bfm.h"
#include "wr_burst.h"
#include "wr_model.h"
#include "wr_node_model.h"

namespace {

constexpr uint64_t kResetCycles = 20;
constexpr uint64_t kMinResetCycles = 16;
constexpr uint64_t kRingBase = 0x0000001000000000ULL;
constexpr uint64_t kRingSpacing = 0x0000000001000000ULL;
constexpr int kDefaultThreshold = 24 * 256;
constexpr double kDefaultNoise = 30.0;

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* pattern, ...) {
  char text[768];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

uint16_t ring_register(int ring, uint16_t offset) {
  return static_cast<uint16_t>(WR_RING_BASE(static_cast<unsigned>(ring)) + offset);
}

uint16_t shadow_register(int channel, uint16_t offset) {
  return static_cast<uint16_t>(WR_CHAN_SHADOW(static_cast<unsigned>(channel)) + offset);
}

uint16_t status_register(int channel, uint16_t offset) {
  return static_cast<uint16_t>(WR_CHAN_STATUS(static_cast<unsigned>(channel)) + offset);
}

struct Region {
  bool valid = false;
  uint64_t base = 0;
  int size = 0;

  uint64_t bytes() const { return static_cast<uint64_t>(WR_SLOT_BYTES) << size; }
  bool contains(uint64_t address) const {
    return valid && address >= base && address < base + bytes();
  }
};

struct HostRing {
  Region current;
  Region next;
  Region retired;
  bool moving = false;
  bool never_apply = false;
  uint16_t consumer = 0;
  double hold_until = 0.0;
  int coalesce_count = 1;
  uint32_t coalesce_timeout = 0;
  uint64_t expected_drops = 0;
  bool drops_unknown = false;
  uint64_t records = 0;
  uint64_t records_since_reset = 0;
  uint64_t moves = 0;
};

struct Event {
  double time = 0.0;
  int order = 0;
  std::string name;
  bool disturbance = false;
  std::function<void()> action;
  bool antenna_b = false;
};

struct SettingsChange {
  std::map<std::string, double> fields;

  void apply(wr::ChannelSettings& settings) const {
    for (const auto& [name, value] : fields) {
      const int integer = static_cast<int>(std::lround(value));
      if (name == "enable") settings.enable = integer != 0;
      if (name == "rate") settings.rate = integer;
      if (name == "block") settings.timing_block = integer;
      if (name == "tolerance") settings.tolerance = integer;
      if (name == "limit") settings.length_limit = integer;
      if (name == "range") settings.search_range = integer;
      if (name == "threshold") settings.threshold = static_cast<int>(std::lround(value * 256.0));
      if (name == "sync") settings.sync_word = static_cast<uint32_t>(value);
      if (name == "kp") settings.loop_kp = integer;
      if (name == "ki") settings.loop_ki = integer;
      if (name == "tgain") settings.timing_gain = integer;
      if (name == "lock") settings.lock_windows = integer;
      if (name == "antenna") settings.antenna = integer;
      if (name == "span") settings.combine_span = integer;
      if (name == "aid") settings.aid_enable = integer != 0;
      if (name == "aid_range") settings.aid_range = integer;
      if (name == "aid_threshold") settings.aid_threshold = static_cast<int>(std::lround(value * 256.0));
      if (name == "aid_freq") settings.aid_frequency = wr::nco_word(value);
    }
  }

  static SettingsChange from(const wr::Directive& directive) {
    SettingsChange change;
    for (const char* key : {"enable", "rate", "block", "tolerance", "limit", "range", "threshold",
                            "sync", "kp", "ki", "tgain", "lock", "antenna", "span", "aid", "aid_range",
                            "aid_threshold", "aid_freq"})
      if (directive.has(key)) change.fields[key] = directive.number(key, 0.0);
    return change;
  }
};

class Env {
 public:
  Env(VerilatedContext* context, tb::Bench& bench, const wr::CaseFile& file, bool reference)
      : context_(context),
        bench_(bench),
        file_(file),
        reference_(reference),
        generator_(1, kDefaultNoise),
        source_(generator_, 2, 8),
        generator_b_(11, kDefaultNoise, 1),
        source_b_(generator_b_, 12, 8),
        memory_(3),
        scoreboard_([this](const std::string& text) { fail("%s", text.c_str()); },
                    [this](const std::string& text) { note(text); }) {
    top_ = std::make_unique<Vtb_top>(context_);
  }

  bool plan();
  void run();
  void final_checks();
  void dry_run();
  void write_records(const std::string& path) const;
  const std::vector<int>& quiet_channels() const { return quiet_; }
  double wall_seconds() const { return wall_; }

 private:
  // Clock and bus models
  void tick();
  void observe();
  void drive();
  void idle(uint64_t cycles);
  void service();
  double air() const { return source_.air_time(); }

  // The node memory model runs on clock time, because host accesses follow each other within one sample
  double clock_time() const { return static_cast<double>(cycle_) / wr::kClockHz; }
  void cover(const std::string& name, uint64_t count = 1) { covers_[name] += count; }

  // Report a failure, unless the run has already stopped and reads return nothing
  template <typename... Args>
  void fail(const char* pattern, Args... args) {
    if (bench_.running()) bench_.error(pattern, args...);
  }
  void note(const std::string& text) {
    if (notes_++ < 200) bench_.progress("note: %s", text.c_str());
  }

  // Register access
  wr::ApbResult apb(bool write, uint16_t address, uint32_t data = 0, uint8_t strobes = 0xF);
  uint32_t read(uint16_t address);
  void write(uint16_t address, uint32_t data);

  // Reset and configuration
  void hold_reset(uint64_t cycles);
  void release_reset(bool first);
  void configure();
  void apply_ring(int ring);

  // Host actions
  void commit(const std::vector<int>& channels, bool abort, const SettingsChange& change);
  void commit_watch(const std::vector<int>& channels, const SettingsChange& change);
  void commit_series(const std::vector<int>& channels, const std::vector<bool>& aborts);
  void abort_in_drain(int channel);
  void mid_reset(uint64_t cycles, bool busy, const std::vector<int>& aborts);
  bool writes_in_flight() const;
  void check_reset_values(const char* when);
  void pulse_pps(bool load, uint64_t value);
  void pps_across_reset(uint64_t cycles);
  void move_ring(int ring, uint64_t base, int size);
  void complete_move(int ring);
  void axi_error(int ring, bool start, uint8_t response);
  void register_test();
  void byte_offset_test();
  void byte_offset_node_test(int offset);

  // Node memory
  void learn(const wr::Record& record, uint64_t slot);
  wr::NodeReading read_entry(int node, const std::string& what);
  void node_check(const std::vector<int>& nodes, const std::map<int, std::string>& expected);
  void node_load(int channel, int node, const std::string& expected);
  void node_write(int node, const wr::NodeValue& value);
  void node_ctrl(int update, bool clear);
  void set_max_age(uint32_t value);
  void node_race(int node, const wr::NodeValue& value);
  void node_summary();
  void plan_node_burst(const wr::Directive& directive, const wr::BurstSpec& burst);
  void plan_aid_all();

  // Antenna B's stream, B_ENABLE and the pairing checks
  void set_b_enable(bool enable);
  void check_pairing(uint32_t irq_status);
  void pairing_summary();
  wr::LaneB lane_b_at_end(const wr::ExpectedBurst& burst) const;
  bool receivable(int channel, const wr::BurstSpec& burst) const;
  void disturb_b_channels(double time);
  void antenna_summary();

  // Host actions timed by a channel's state
  void step_state_actions();
  void state_action_summary();

  // Global settings under traffic
  void set_gain_target(uint32_t target);
  void poll_power(size_t watch);
  void check_power(size_t watch);
  void set_timebase_step(uint32_t ns, uint32_t fraction);
  void set_coalescing(int ring, int count, uint32_t timeout);
  void coalesce_advance(int ring, uint64_t cycle);
  void coalesce_raise(int ring, uint64_t cycle);
  void coalesce_record(int ring, uint64_t cycle);
  void coalesce_check(uint32_t status, uint64_t read_cycle);
  void coalesce_cleared(uint32_t status, uint64_t clear_cycle);
  void coalesce_schedule();
  void global_summary();

  // Input level of each antenna and the AGC's settling at the end of the run
  double input_level(int antenna, double time) const;
  bool plan_agc();
  void agc_end_check(int antenna);
  void clip_check(uint64_t clipped_a, uint64_t clipped_b, uint64_t samples);

  // Records
  void host_service();
  void drain(int ring, const Region& region, uint16_t from, uint16_t to, uint64_t cycle);
  void check_write(const wr::AxiBurst& burst);
  void check_response(const wr::AxiBurst& burst);
  int region_of(uint64_t address, Region* region) const;

  // Plan helpers
  wr::BurstSpec make_burst(const wr::Directive& directive, int channel, double start);
  bool check_rates() const;
  void report_rates() const;
  void add_event(double time, const std::string& name, bool disturbance, std::function<void()> action,
                 bool antenna_b = false);

  VerilatedContext* context_;
  tb::Bench& bench_;
  const wr::CaseFile& file_;
  bool reference_;
  std::unique_ptr<Vtb_top> top_;
  wr::BurstGenerator generator_;
  wr::StreamSource source_;
  wr::BurstGenerator generator_b_;
  wr::StreamSource source_b_;
  wr::PairingModel pairing_;
  wr::Rng b_rng_{5};
  bool b_used_ = false;
  bool b_quiet_ = false;
  bool b_enable_ = false;
  bool b_enable_initial_ = false;
  int b_loss_frames_ = static_cast<int>(wr::kBLossFramesReset);
  double b_start_ = 0.0;
  bool b_events_ = false;
  uint64_t b_lost_irqs_ = 0;
  uint64_t b_losses_seen_ = 0;
  uint64_t b_status_checks_ = 0;
  uint64_t b_slip_checks_ = 0;
  uint32_t b_status_last_ = 0;
  bool b_tready_low_reported_ = false;
  bool isolation_b_ = false;
  wr::ApbDriver apb_;
  wr::ApbPins apb_pins_;
  wr::AxiMemory memory_;
  wr::Scoreboard scoreboard_;
  wr::Timebase timebase_;
  wr::Rng plan_rng_{1};
  wr::NodeMemory nodes_;
  uint32_t max_age_ = 0;
  bool window_after_reset_ = false;
  bool aid_all_ = false;
  int aid_all_range_ = 16;
  std::map<uint64_t, double> header_time_;
  int node_reads_ = 0;
  int node_loads_ = 0;

  uint64_t cycle_ = 0;
  uint8_t reset_level_ = 0;
  uint8_t pps_level_ = 0;
  uint64_t pps_until_ = 0;
  uint64_t reset_run_ = 0;
  uint64_t irq_high_run_ = 0;
  uint64_t tready_low_reported_ = 0;
  std::set<std::string> reset_reported_;
  bool in_host_ = false;
  uint64_t next_host_ = 0;
  uint64_t last_host_ = 0;
  uint64_t host_interval_ = 20000;
  uint32_t irq_enable_ = 0;
  uint32_t irq_seen_ = 0;
  uint16_t epoch_ = 0;
  int notes_ = 0;

  double end_time_ = 0.1;
  bool registers_ = false;
  bool byte_offsets_ = false;
  bool pps_hold_ = false;
  bool missed_allowed_ = false;
  std::vector<Event> events_;
  size_t next_event_ = 0;
  wr::ChannelSettings settings_[wr::kChannels];
  wr::ChannelSettings initial_[wr::kChannels];
  bool active_enable_[wr::kChannels] = {};
  std::vector<int> configured_;
  std::vector<int> quiet_;
  HostRing rings_[4];
  std::map<uint64_t, uint64_t> header_done_;
  std::map<uint64_t, uint8_t> header_written_;
  std::map<uint64_t, uint8_t> header_responded_;
  std::set<uint64_t> filled_;
  uint64_t error_responses_ = 0;
  uint64_t data_bursts_ = 0;
  uint64_t response_bursts_ = 0;
  uint64_t records_ = 0;
  std::vector<double> adoption_latency_;
  std::map<int, std::map<double, int>> planned_rates_;
  std::map<std::string, uint64_t> covers_;
  double wall_ = 0.0;

  // AGC settling after a gain step or an interferer edge
  struct PowerWatch {
    double since = 0.0;
    double settle = 0.0;
    std::string cause;
    double first_inside = -1.0;
    double last_outside = -1.0;
    int outside_after = 0;
    int polls = 0;
  };
  std::vector<PowerWatch> power_watches_;
  uint32_t gain_target_ = WR_GAIN_TARGET_RESET;

  // Stimulus facts that move an antenna's input level or restart its AGC
  struct AgcPlan {
    bool live = false;
    std::string reason;
    double change = 0.0;
    std::string cause;
    double level = 0.0;
    double from = 0.0;
    std::string bound;
  };
  AgcPlan agc_plans_[2];
  std::vector<std::pair<double, uint32_t>> target_changes_;
  std::vector<double> reset_times_;
  std::vector<std::pair<double, bool>> b_enable_changes_;
  std::vector<std::pair<double, double>> b_mutes_;
  std::vector<wr::InterfererSpec> interferers_;
  bool agc_unsettled_allowed_ = false;
  bool clipping_allowed_ = false;

  // Record interrupts of each ring against the coalescing in force
  struct Coalescing {
    bool checked = false;
    int count = 1;
    uint32_t timeout = 0;
    uint64_t pending = 0;
    uint64_t first = 0;
    uint64_t window_start = 0;
    std::vector<uint64_t> raises;
    uint64_t records = 0;
    uint64_t checks = 0;
    uint64_t raises_checked = 0;
    uint64_t ambiguous = 0;
  };
  Coalescing coalescing_[4];
  bool exact_ = false;
  std::vector<double> step_changes_;
  double timebase_worst_ = 0.0;

  // A commit or abort made once a channel reads a given state
  struct StateAction {
    int line = 0;
    int channel = 0;
    int state = -1;
    bool abort = false;
    SettingsChange change;
    double from = 0.0;
    double until = 0.0;
    uint64_t delay = 0;
    double hold = 0.0;
    double adopt = 0.0;
    bool drain_adopt = false;
    bool rest = false;
    int phase = 0;
    uint64_t next_cycle = 0;
    uint64_t seen_cycle = 0;
    uint64_t act_cycle = 0;
    double act_air = 0.0;
    uint32_t state_before = 0;
    uint16_t old_epoch = 0;
    uint16_t new_epoch = 0;
    double latency = -1.0;
    double rest_until = 0.0;
    bool rest_may_decode = false;
    int rest_decodes = 0;
    std::string trail;
    int last_state = -1;
  };
  std::vector<StateAction> state_actions_;
  uint64_t next_state_poll_ = 0;
  std::set<std::pair<int, double>> open_bursts_;
};

// Cycles between a record's header response and its record bit, either way. The host
// answers irq_records after 20 cycles, so a wider slack would leave those reads undecided.
constexpr uint64_t kIrqSlack = 16;

// Clocking

void Env::tick() {
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  observe();
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  bench_.step();
  drive();
}

void Env::observe() {
  const bool in_reset = !top_->rst_n;

  // Nothing is accepted or raised in reset, from the second reset cycle on
  if (in_reset) {
    if (++reset_run_ > 1) {
      const struct {
        const char* name;
        bool high;
      } outputs[] = {{"s_axis_tready", top_->s_axis_tready != 0},
                     {"s_axis_b_tready", top_->s_axis_b_tready != 0},
                     {"pready", top_->pready != 0},
                     {"irq_records", top_->irq_records != 0},
                     {"irq_events", top_->irq_events != 0}};
      for (const auto& output : outputs)
        if (output.high && reset_reported_.insert(output.name).second)
          fail("%s high during reset", output.name);
    }
  } else {
    reset_reported_.clear();
    reset_run_ = 0;
    if (!top_->s_axis_tready && tready_low_reported_++ < 3)
      fail("s_axis_tready low out of reset");
    if (!top_->s_axis_b_tready && !b_tready_low_reported_) {
      b_tready_low_reported_ = true;
      fail("s_axis_b_tready low out of reset (B_ENABLE %d)", b_enable_ ? 1 : 0);
    }
  }

  // A's sample first, so that a B start in the same cycle pairs with it
  if (source_.observe(cycle_, top_->s_axis_tvalid, top_->s_axis_tready))
    pairing_.a_sample(cycle_, static_cast<double>(source_.last_index()) / wr::kSampleRate);
  if (source_b_.observe(cycle_, top_->s_axis_b_tvalid, top_->s_axis_b_tready))
    pairing_.b_sample(source_b_.last_index(), cycle_);
  if (!in_reset) apb_.observe(cycle_, top_->pready, top_->prdata, top_->pslverr);

  wr::AxiOut out;
  out.awid = top_->m_axi_awid;
  out.awaddr = top_->m_axi_awaddr;
  out.awlen = top_->m_axi_awlen;
  out.awsize = top_->m_axi_awsize;
  out.awburst = top_->m_axi_awburst;
  out.awlock = top_->m_axi_awlock;
  out.awcache = top_->m_axi_awcache;
  out.awprot = top_->m_axi_awprot;
  out.awqos = top_->m_axi_awqos;
  out.awregion = top_->m_axi_awregion;
  out.awvalid = top_->m_axi_awvalid;
  out.wdata = top_->m_axi_wdata;
  out.wstrb = top_->m_axi_wstrb;
  out.wlast = top_->m_axi_wlast;
  out.wvalid = top_->m_axi_wvalid;
  out.bready = top_->m_axi_bready;
  memory_.observe(cycle_, in_reset, reset_run_ > 1, out);

  irq_high_run_ = top_->irq_records ? irq_high_run_ + 1 : 0;
}

void Env::drive() {
  top_->rst_n = reset_level_;

  uint8_t tvalid = 0;
  uint32_t tdata = 0;
  source_.drive(cycle_, !reset_level_, tvalid, tdata);
  top_->s_axis_tvalid = tvalid;
  top_->s_axis_tdata = tdata;

  tvalid = 0;
  tdata = 0;
  if (b_used_ && !b_quiet_) source_b_.drive(cycle_, !reset_level_, tvalid, tdata);
  top_->s_axis_b_tvalid = tvalid;
  top_->s_axis_b_tdata = tdata;

  apb_.drive(apb_pins_);
  top_->psel = apb_pins_.psel;
  top_->penable = apb_pins_.penable;
  top_->pwrite = apb_pins_.pwrite;
  top_->paddr = apb_pins_.paddr;
  top_->pwdata = apb_pins_.pwdata;
  top_->pstrb = apb_pins_.pstrb;
  top_->pprot = apb_pins_.pprot;

  wr::AxiIn in;
  memory_.drive(in);
  top_->m_axi_awready = in.awready;
  top_->m_axi_wready = in.wready;
  top_->m_axi_bvalid = in.bvalid;
  top_->m_axi_bresp = in.bresp;
  top_->m_axi_bid = in.bid;

  if (pps_level_ && cycle_ >= pps_until_) pps_level_ = 0;
  top_->pps = pps_level_;
}

void Env::idle(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && bench_.running(); ++i) {
    tick();
    service();
  }
}

void Env::service() {
  if (in_host_ || !reset_level_) return;
  if (cycle_ >= next_host_ || (irq_high_run_ > 20 && cycle_ - last_host_ > 400)) host_service();
}

// Register access

wr::ApbResult Env::apb(bool write, uint16_t address, uint32_t data, uint8_t strobes) {
  wr::ApbResult result;
  bool done = false;
  apb_.push({write, address, data, strobes, &result, &done});
  const uint64_t limit = cycle_ + 64 + wr::register_wait_limit(address, write);
  while (!done && bench_.running()) {
    tick();
    if (cycle_ > limit) {
      fail("APB %s of 0x%04x got no PREADY", write ? "write" : "read", address);
      apb_.reset();
      break;
    }
  }
  const uint64_t allowed = wr::register_wait_limit(address, write);
  if (done && result.wait_states > 0) cover("apb_wait_states");
  if (done && result.wait_states > allowed)
    fail("APB access to 0x%04x took %" PRIu64 " wait states, at most %" PRIu64 " allowed",
                 address, result.wait_states, allowed);
  return result;
}

uint32_t Env::read(uint16_t address) {
  const wr::ApbResult result = apb(false, address);
  if (result.error) fail("read of 0x%04x returned PSLVERR", address);
  return result.data;
}

void Env::write(uint16_t address, uint32_t data) {
  const wr::ApbResult result = apb(true, address, data);
  if (result.error) fail("write of 0x%08x to 0x%04x returned PSLVERR", data, address);
}

// Reset and configuration

void Env::hold_reset(uint64_t cycles) {
  reset_level_ = 0;
  if (!pps_hold_) pps_level_ = 0;
  apb_.reset();
  memory_.reset();
  for (uint64_t i = 0; i < cycles && bench_.running(); ++i) {
    tick();

    // The first edge still runs out of reset, so drop what the memory took on it too
    if (i == 0) memory_.reset();
  }
}

void Env::release_reset(bool first) {
  // A transfer on each stream and the APB setup in the first cycle after reset
  if (first) source_.start(cycle_ + 1);
  source_.present_now();
  const bool b_live = b_used_ && !b_quiet_ && !source_b_.muted();
  if (first && b_used_) source_b_.start(cycle_ + 1);
  if (b_live) source_b_.present_now();
  const uint64_t index_b = generator_b_.sample_index();
  pairing_.reset();
  b_enable_ = false;
  reset_level_ = 1;
  wr::ApbResult id;
  bool done = false;
  const bool window = window_after_reset_ && !first;
  apb_.push({false, static_cast<uint16_t>(window ? WR_NODE_FREQ : WR_ID), 0, 0, &id, &done});
  const uint64_t index = generator_.sample_index();
  tick();
  const uint64_t first_cycle = cycle_;
  timebase_.reset(first_cycle);
  for (int i = 0; i < 16 && !done && bench_.running(); ++i) tick();

  if (source_.accept_cycle(index) != first_cycle)
    fail("no stream transfer in the first cycle after reset (accepted at %" PRIu64 ", expected %" PRIu64 ")",
                 source_.accept_cycle(index), first_cycle);
  if (source_.accept_cycle(index) == first_cycle) cover("stream_first_cycle_after_reset");
  if (b_live && source_b_.accept_cycle(index_b) != first_cycle)
    fail("no transfer on antenna B's stream in the first cycle after reset (accepted at %" PRIu64 ", expected %" PRIu64 ")",
         source_b_.accept_cycle(index_b), first_cycle);
  if (b_live && source_b_.accept_cycle(index_b) == first_cycle) cover("stream_b_first_cycle_after_reset");
  if (window) {
    // The window read waits on the memory, and every entry is invalid after the reset
    nodes_.reset(clock_time());
    if (done && id.done_cycle <= first_cycle + 1 + wr::register_wait_limit(WR_NODE_FREQ, false))
      cover("node_window_first_cycle_after_reset");
    if (!done || id.error || id.data != 0 || id.done_cycle > first_cycle + 1 + wr::register_wait_limit(WR_NODE_FREQ, false))
      fail("APB read of NODE_FREQ in the first cycle after reset: data 0x%08x, error %d, done at %" PRIu64
           ", expected 0 by %" PRIu64,
           id.data, id.error ? 1 : 0, id.done_cycle, first_cycle + 1 + wr::register_wait_limit(WR_NODE_FREQ, false));
    const uint32_t time = read(WR_NODE_TIME);
    if (time != 0) fail("NODE_TIME reads 0x%08x after a window read in the first cycle after reset, expected 0", time);
  } else if (done && id.done_cycle == first_cycle + 1) {
    cover("apb_first_cycle_after_reset");
  }
  if (!window && (!done || id.error || id.data != WR_ID_VALUE || id.done_cycle != first_cycle + 1))
    fail("APB read of ID in the first cycle after reset: data 0x%08x, error %d, done at %" PRIu64
                 ", expected 0x%08x at %" PRIu64,
                 id.data, id.error ? 1 : 0, id.done_cycle, WR_ID_VALUE, first_cycle + 1);
  next_host_ = cycle_ + host_interval_;
}

void Env::apply_ring(int ring) {
  HostRing& host = rings_[ring];

  // Address the ring's registers at a byte offset of its own when the case asks for it
  const auto offset = static_cast<uint16_t>(byte_offsets_ ? 1 + ring % 3 : 0);
  auto at = [ring, offset](uint16_t address) { return static_cast<uint16_t>(ring_register(ring, address) + offset); };
  write(at(WR_RING_BASE_LO), static_cast<uint32_t>(host.next.base));
  write(at(WR_RING_BASE_HI), static_cast<uint32_t>(host.next.base >> 32));
  write(at(WR_RING_SIZE), static_cast<uint32_t>(host.next.size));
  write(at(WR_RING_COALESCE_COUNT), static_cast<uint32_t>(host.coalesce_count));
  write(at(WR_RING_COALESCE_TIMEOUT), host.coalesce_timeout);
  write(at(WR_RING_APPLY), 1);
  for (int poll = 0; poll < 50 && bench_.running(); ++poll) {
    if ((read(at(WR_RING_APPLY)) & 1u) == 0) break;
    if (poll == 49) fail("ring %d: first APPLY never completed", ring);
  }
  const uint32_t status = read(at(WR_RING_STATUS));
  if ((status & WR_RING_STATUS_APPLIED) == 0) fail("ring %d: STATUS not applied after APPLY", ring);
  host.current = host.next;
  host.current.valid = true;
  host.consumer = 0;
}

void Env::configure() {
  irq_enable_ = WR_IRQ_RECORDS_MASK | WR_IRQ_EVENTS_MASK;
  write(WR_IRQ_ENABLE, irq_enable_);
  if (b_used_) {
    write(wr::kRegBLossFrames, static_cast<uint32_t>(b_loss_frames_));
    pairing_.set_loss_frames(b_loss_frames_);
    if (b_enable_initial_ && !b_quiet_) set_b_enable(true);
  }
  for (int ring = 0; ring < 4; ++ring) {
    rings_[ring].current.valid = false;
    rings_[ring].moving = false;
    if (!rings_[ring].never_apply) apply_ring(ring);
  }

  // Shadow banks, then one commit for every configured channel
  uint32_t mask = 0;
  for (int channel : configured_) {
    settings_[channel] = initial_[channel];
    uint32_t words[wr::kSettingsWords];
    wr::settings_words(settings_[channel], words);
    for (int word = 0; word < wr::kSettingsWords; ++word)
      write(shadow_register(channel, wr::kShadowOffsets[word]), words[word]);
    mask |= 1u << channel;
  }
  if (mask == 0) return;
  write(WR_COMMIT_MASK, mask);
  write(WR_COMMIT, 0);
  ++epoch_;
  for (int channel : configured_) {
    scoreboard_.commit(channel, air(), epoch_, false, true, settings_[channel].antenna, &settings_[channel]);
    active_enable_[channel] = settings_[channel].enable;
  }
  if ((read(WR_EPOCH) & 0xFFFF) != epoch_) fail("EPOCH is not %u after the first commit", epoch_);

  // Channels that were off adopt at once
  idle(64);
  for (int channel : configured_) {
    const uint32_t state = read(status_register(channel, WR_CHAN_STATE));
    const uint32_t expected_state = settings_[channel].enable ? WR_STATE_SEARCH : WR_STATE_OFF;
    if ((state & WR_STATE_PENDING) || (state >> WR_STATE_EPOCH_SHIFT) != epoch_ ||
        (state & WR_STATE_MASK) != expected_state)
      fail("channel %d: STATE 0x%08x after its first commit, expected state %u epoch %u",
                   channel, state, expected_state, epoch_);
    if (read(status_register(channel, WR_CHAN_ACTIVE_CFG)) != settings_[channel].cfg_word())
      fail("channel %d: ACTIVE_CFG differs from the committed CFG", channel);
    if (read(status_register(channel, WR_CHAN_ACTIVE_AID)) != settings_[channel].aid_word() ||
        read(status_register(channel, WR_CHAN_ACTIVE_AID_FREQ)) != settings_[channel].aid_freq())
      fail("channel %d: ACTIVE_AID or ACTIVE_AID_FREQ differs from the committed words", channel);
  }
}

// Host actions

void Env::commit(const std::vector<int>& channels, bool abort, const SettingsChange& change) {
  uint32_t mask = 0;
  for (int channel : channels) {
    const bool pending = (read(status_register(channel, WR_CHAN_STATE)) & WR_STATE_PENDING) != 0;
    wr::ChannelSettings updated = settings_[channel];
    change.apply(updated);
    uint32_t words[wr::kSettingsWords];
    wr::settings_words(updated, words);
    bool refused = false;
    for (int word = 0; word < wr::kSettingsWords; ++word) {
      const wr::ApbResult result = apb(true, shadow_register(channel, wr::kShadowOffsets[word]), words[word]);
      refused = refused || result.error;
      if (result.error) cover("shadow_write_refused");
      if (result.error && !pending)
        fail("channel %d: shadow write refused although STATE showed no pending commit", channel);
    }
    if (pending && !refused) note(format("channel %d adopted between its STATE read and a shadow write", channel));
    if (!refused) settings_[channel] = updated;
    mask |= 1u << channel;
  }
  write(WR_COMMIT_MASK, mask);
  write(WR_COMMIT, abort ? WR_COMMIT_ABORT : 0u);
  cover(abort ? "commit_abort" : "commit");
  ++epoch_;
  bench_.progress("%s of channels 0x%08x at %.6f s, epoch %u", abort ? "abort" : "commit", mask, air(), epoch_);
  for (int channel : channels) {
    scoreboard_.commit(channel, air(), epoch_, abort, !active_enable_[channel], settings_[channel].antenna,
                       &settings_[channel]);
    active_enable_[channel] = settings_[channel].enable;
  }
  const uint32_t epoch = read(WR_EPOCH) & 0xFFFF;
  if (epoch != epoch_) fail("EPOCH reads %u after a commit, expected %u", epoch, epoch_);
}

// COMMIT writes back to back under one COMMIT_MASK. Each setup phase follows the previous
// access at once, so writes without wait states complete two cycles apart.
const char* state_name(uint32_t state);

void Env::commit_series(const std::vector<int>& channels, const std::vector<bool>& aborts) {
  uint32_t mask = 0;
  std::string states;
  for (int channel : channels) {
    mask |= 1u << channel;
    const uint32_t state = read(status_register(channel, WR_CHAN_STATE));
    states += format(" %d:%s", channel, state_name(state));
  }
  bench_.progress("states before the series:%s", states.c_str());
  write(WR_COMMIT_MASK, mask);

  // Queue every write before the first setup phase
  const size_t count = aborts.size();
  std::vector<wr::ApbResult> results(count);
  std::unique_ptr<bool[]> done(new bool[count]());
  for (size_t n = 0; n < count; ++n)
    apb_.push({true, static_cast<uint16_t>(WR_COMMIT), aborts[n] ? WR_COMMIT_ABORT : 0u, 0xF, &results[n], &done[n]});
  const double time = air();
  const uint64_t limit = cycle_ + count * (wr::register_wait_limit(WR_COMMIT, true) + 2) + 64;
  while (!done[count - 1] && bench_.running()) {
    tick();
    if (cycle_ > limit) {
      fail("COMMIT writes of the series got no PREADY by cycle %" PRIu64, limit);
      apb_.reset();
      return;
    }
  }

  // Check each write and its spacing
  std::string spacing;
  for (size_t n = 0; n < count; ++n) {
    const wr::ApbResult& result = results[n];
    if (result.error) fail("COMMIT write %zu of the series returned PSLVERR", n + 1);
    if (result.wait_states > 0) cover("commit_wait_states");
    if (result.wait_states > wr::register_wait_limit(WR_COMMIT, true))
      fail("COMMIT write %zu took %" PRIu64 " wait states, at most %" PRIu64 " allowed", n + 1, result.wait_states,
           wr::register_wait_limit(WR_COMMIT, true));
    if (n > 0) {
      const uint64_t gap = result.done_cycle - results[n - 1].done_cycle;
      if (gap != 2 + result.wait_states)
        fail("COMMIT write %zu completed %" PRIu64 " cycles after the one before, with %" PRIu64 " wait states",
             n + 1, gap, result.wait_states);
      spacing += format("%s+%" PRIu64, spacing.empty() ? "" : ", ", gap);
    }
  }

  // Every write makes its own epoch, in order
  for (size_t n = 0; n < count; ++n) {
    ++epoch_;
    cover(aborts[n] ? "commit_abort" : "commit");
    for (int channel : channels) {
      scoreboard_.commit(channel, time, epoch_, aborts[n], !active_enable_[channel], settings_[channel].antenna,
                         &settings_[channel]);
      active_enable_[channel] = settings_[channel].enable;
    }
  }
  cover("commit_series");
  bench_.progress("%zu COMMIT writes to channels 0x%08x at %.6f s, completed %s cycles apart, epoch %u", count, mask,
                  time, spacing.c_str(), epoch_);
  const uint32_t epoch = read(WR_EPOCH) & 0xFFFF;
  if (epoch != epoch_) fail("EPOCH reads %u after the series, expected %u", epoch, epoch_);

  // An OFF channel and an aborted one have adopted the last epoch within 2 us
  idle(static_cast<uint64_t>(2.0e-6 * wr::kClockHz));
  for (int channel : channels) {
    if (!aborts.back() && active_enable_[channel]) continue;
    const uint32_t state = read(status_register(channel, WR_CHAN_STATE));
    if ((state & WR_STATE_PENDING) || (state >> WR_STATE_EPOCH_SHIFT) != epoch_)
      fail("channel %d: STATE 0x%08x 2 us after the series, expected epoch %u adopted", channel, state, epoch_);
  }
}

// Commit to idle channels and time the adoption through the status block
void Env::commit_watch(const std::vector<int>& channels, const SettingsChange& change) {
  std::map<int, int> old_rate;
  std::map<int, bool> was_off;
  for (int channel : channels) {
    const uint32_t state = read(status_register(channel, WR_CHAN_STATE));
    if ((state & WR_STATE_MASK) > WR_STATE_SEARCH || (state & WR_STATE_PENDING))
      fail("channel %d is not idle before the commit (STATE 0x%08x)", channel, state);
    old_rate[channel] = settings_[channel].rate;
    was_off[channel] = (state & WR_STATE_MASK) == WR_STATE_OFF;
  }
  commit(channels, false, change);
  const uint64_t committed = cycle_;

  // A searching channel stays pending for 512 frames, and its shadow is locked meanwhile
  for (int channel : channels) {
    if (was_off[channel]) continue;
    const uint16_t address = shadow_register(channel, WR_CHAN_CFG);
    const wr::ApbResult result = apb(true, address, settings_[channel].cfg_word() ^ 0x00010000u);
    if (!result.error) fail("channel %d: shadow write accepted while pending", channel);
    if (read(address) != settings_[channel].cfg_word())
      fail("channel %d: refused shadow write changed CFG", channel);
  }

  std::set<int> waiting(channels.begin(), channels.end());
  const uint64_t limit = committed + static_cast<uint64_t>(0.1 * wr::kClockHz);
  while (!waiting.empty() && cycle_ < limit && bench_.running()) {
    for (auto it = waiting.begin(); it != waiting.end();) {
      const int channel = *it;
      const uint32_t state = read(status_register(channel, WR_CHAN_STATE));
      if ((state & WR_STATE_PENDING) == 0 && (state >> WR_STATE_EPOCH_SHIFT) == epoch_) {
        const double latency = static_cast<double>(cycle_ - committed) / wr::kClockHz;
        const double hop = wr::window_hop(old_rate[channel]);
        adoption_latency_.push_back(latency);
        cover(was_off[channel] ? "adopt_from_off" : "adopt_from_search");
        bench_.progress("channel %d adopted epoch %u %.3f ms after COMMIT (window hop %.1f ms)", channel,
                        epoch_, latency * 1e3, hop * 1e3);
        if (was_off[channel] ? latency > 2.0e-6 : latency > hop)
          fail("channel %d: adoption took %.3f ms, more than %s", channel, latency * 1e3,
                       was_off[channel] ? "a few cycles for an OFF channel" : "one window hop");
        if (!was_off[channel] && std::fabs(latency - wr::kAdoptSeconds) > 3.0 * wr::kFrameSeconds)
          fail("channel %d: searching channel adopted %.3f ms after COMMIT, expected 512 frames (%.3f ms)",
                       channel, latency * 1e3, wr::kAdoptSeconds * 1e3);
        const wr::ChannelSettings& expected = settings_[channel];
        uint32_t active[wr::kSettingsWords];
        uint32_t wanted[wr::kSettingsWords];
        wr::settings_words(expected, wanted);
        for (int word = 0; word < wr::kSettingsWords; ++word)
          active[word] = read(status_register(channel, wr::kActiveOffsets[word]));
        for (int word = 0; word < wr::kSettingsWords; ++word)
          if (active[word] != wanted[word])
            fail("channel %d: active word %d is 0x%08x after adoption, expected 0x%08x", channel, word,
                         active[word], wanted[word]);
        const uint32_t expected_state = expected.enable ? WR_STATE_SEARCH : WR_STATE_OFF;
        if ((state & WR_STATE_MASK) != expected_state)
          fail("channel %d: state %u after adoption, expected %u", channel, state & WR_STATE_MASK,
                       expected_state);

        // The shadow unlocks with the adoption
        const wr::ApbResult result = apb(true, shadow_register(channel, WR_CHAN_CFG), expected.cfg_word());
        if (result.error) fail("channel %d: shadow still locked after adoption", channel);
        it = waiting.erase(it);
      } else {
        ++it;
      }
    }
    idle(250);
  }
  for (int channel : waiting) fail("channel %d never adopted epoch %u", channel, epoch_);
}

// Abort a channel in DRAIN once its decoded record is out
void Env::abort_in_drain(int channel) {
  const wr::ExpectedBurst* burst = nullptr;
  for (const wr::ExpectedBurst& candidate : scoreboard_.bursts(channel))
    if (candidate.spec.start < air()) burst = &candidate;
  if (burst == nullptr) {
    fail("channel %d: no burst before the abort in DRAIN at %.6f s", channel, air());
    return;
  }
  const uint64_t limit = cycle_ + static_cast<uint64_t>(0.01 * wr::kClockHz);
  bool seen_drain = false;
  while (bench_.running() && cycle_ < limit) {
    host_service();
    const uint32_t state = read(status_register(channel, WR_CHAN_STATE)) & WR_STATE_MASK;
    const bool recorded = burst->matched && burst->decoded;
    if (state == WR_STATE_DRAIN && recorded) {
      bench_.progress("channel %d in DRAIN with its decoded record written", channel);
      cover("abort_in_drain_after_record");
      commit({channel}, true, SettingsChange{});
      return;
    }
    seen_drain = seen_drain || state == WR_STATE_DRAIN;
    if (seen_drain && state != WR_STATE_DRAIN) {
      fail("channel %d left DRAIN (state %u) %s its decoded record was read, so the abort in DRAIN after the "
           "record could not be made",
           channel, state, recorded ? "just as" : "before");
      return;
    }
    idle(800);
  }
  fail("channel %d: no DRAIN with the decoded record written within 10 ms of the burst's end", channel);
}

const char* state_name(uint32_t state) {
  static const char* const names[8] = {"OFF", "SEARCH", "TIMING", "TRACK", "FRAME", "DRAIN", "6", "7"};
  return names[state & WR_STATE_MASK];
}

// Commits and aborts timed by the channel's state, polled every few hundred cycles
void Env::step_state_actions() {
  next_state_poll_ = cycle_ + 200;
  const double frame_cycles = wr::kFrameSeconds * wr::kClockHz;
  for (StateAction& action : state_actions_) {
    if (!bench_.running()) return;
    if (action.phase > 4 || cycle_ < action.next_cycle) continue;
    const int channel = action.channel;

    // Wait for the state
    if (action.phase == 0) {
      if (air() < action.from) continue;
      action.phase = 1;
    }
    if (action.phase == 1) {
      if (action.state < 0) {
        action.seen_cycle = cycle_;
        action.phase = 2;
      } else {
        const uint32_t state = read(status_register(channel, WR_CHAN_STATE)) & WR_STATE_MASK;
        if (static_cast<int>(state) == action.state) {
          action.seen_cycle = cycle_;
          action.phase = 2;
          bench_.progress("channel %d in %s at %.6f s", channel, state_name(state), air());
        } else if (air() > action.until) {
          fail("line %d: channel %d never read %s from %.3f s to %.3f s (last %s)", action.line, channel,
               state_name(static_cast<uint32_t>(action.state)), action.from, action.until, state_name(state));
          action.phase = 5;
          continue;
        } else {
          continue;
        }
      }
    }

    // Commit or abort after the delay
    if (action.phase == 2) {
      if (cycle_ < action.seen_cycle + action.delay) {
        action.next_cycle = action.seen_cycle + action.delay;
        continue;
      }
      const uint32_t before = read(status_register(channel, WR_CHAN_STATE));
      action.state_before = before & WR_STATE_MASK;
      action.old_epoch = static_cast<uint16_t>(before >> WR_STATE_EPOCH_SHIFT);
      commit({channel}, action.abort, action.change);
      action.act_cycle = cycle_;
      action.act_air = air();
      action.new_epoch = epoch_;
      action.last_state = static_cast<int>(action.state_before);
      action.trail = state_name(action.state_before);
      bench_.progress("line %d: %s of channel %d in %s (epoch %u) %" PRIu64 " cycles after it read %s", action.line,
                      action.abort ? "abort" : "commit", channel, state_name(action.state_before), action.old_epoch,
                      cycle_ - action.seen_cycle, action.state < 0 ? "any state" : state_name(action.state));

      // A pending channel refuses shadow writes and keeps its shadow
      const uint32_t after = read(status_register(channel, WR_CHAN_STATE));
      if (!action.abort && (after & WR_STATE_PENDING)) {
        const uint16_t address = shadow_register(channel, WR_CHAN_CFG);
        const wr::ApbResult result = apb(true, address, settings_[channel].cfg_word() ^ 0x00010000u);
        if (result.error) cover("shadow_write_refused");
        if (!result.error) fail("line %d: channel %d took a shadow write while pending", action.line, channel);
        if (read(address) != settings_[channel].cfg_word())
          fail("line %d: channel %d: a refused shadow write changed CFG", action.line, channel);
      }
      action.phase = 3;
    }

    // Adoption, or a pending commit held while the burst is on the air
    if (action.phase == 3) {
      const uint32_t state = read(status_register(channel, WR_CHAN_STATE));
      const auto epoch = static_cast<uint16_t>(state >> WR_STATE_EPOCH_SHIFT);
      const double since = static_cast<double>(cycle_ - action.act_cycle) / wr::kClockHz;
      if (static_cast<int>(state & WR_STATE_MASK) != action.last_state) {
        action.last_state = static_cast<int>(state & WR_STATE_MASK);
        action.trail += format(" %s@%.3f", state_name(state), air());
      }
      const bool adopted = (state & WR_STATE_PENDING) == 0 && static_cast<int16_t>(epoch - action.new_epoch) >= 0;
      if (adopted) {
        action.latency = since;
        const double frames = static_cast<double>(cycle_ - action.seen_cycle) / frame_cycles;
        bench_.progress("line %d: channel %d adopted epoch %u %.3f ms after the %s (%.1f frames after it read %s), "
                        "states %s",
                        action.line, channel, epoch, since * 1e3, action.abort ? "abort" : "commit", frames,
                        action.state < 0 ? "any state" : state_name(action.state), action.trail.c_str());
        if (action.hold > 0.0 && since < action.hold)
          fail("line %d: channel %d adopted %.3f s after a commit in %s, while its burst was on the air for at "
               "least %.3f s",
               action.line, channel, since, state_name(action.state_before), action.hold);
        if (action.drain_adopt && frames > 256.0 + 2.0)
          fail("line %d: channel %d adopted %.1f frames after it read DRAIN, later than the end of DRAIN (256 "
               "frames after the frame was complete)",
               action.line, channel, frames);
        if (epoch == epoch_) {
          const wr::ChannelSettings& expected = settings_[channel];
          uint32_t active[wr::kSettingsWords];
          uint32_t wanted[wr::kSettingsWords];
          wr::settings_words(expected, wanted);
          for (int word = 0; word < wr::kSettingsWords; ++word)
            active[word] = read(status_register(channel, wr::kActiveOffsets[word]));
          for (int word = 0; word < wr::kSettingsWords; ++word)
            if (active[word] != wanted[word])
              fail("line %d: channel %d: active word %d is 0x%08x after adoption, expected 0x%08x", action.line,
                   channel, word, active[word], wanted[word]);
          const uint32_t expected_state = expected.enable ? WR_STATE_SEARCH : WR_STATE_OFF;
          if ((state & WR_STATE_MASK) != expected_state)
            fail("line %d: channel %d in %s at its adoption, expected %s", action.line, channel, state_name(state),
                 state_name(expected_state));
        }
        action.phase = action.rest ? 4 : 5;
        if (action.rest) {
          action.rest_until = air();
          for (const wr::ExpectedBurst& burst : scoreboard_.bursts(channel))
            if (burst.spec.start <= action.act_air && burst.end >= action.act_air) {
              action.rest_until = std::min(burst.end + wr::chain_delay(burst.spec.rate) + 0.002, end_time_);
              action.rest_may_decode = action.abort && action.state_before < WR_STATE_FRAME &&
                                       action.act_air <= burst.sync_end + wr::kSyncMargin;
            }
          action.trail = state_name(state);
          action.last_state = static_cast<int>(state & WR_STATE_MASK);
          action.next_cycle = cycle_ + 8000;
        }
        continue;
      }
      if (action.adopt > 0.0 && since > action.adopt) {
        fail("line %d: channel %d not adopted %.3f s after the %s in %s (states %s)", action.line, channel, since,
             action.abort ? "abort" : "commit", state_name(action.state_before), action.trail.c_str());
        action.phase = 5;
      } else if (action.adopt <= 0.0 && since >= action.hold) {
        bench_.progress("line %d: channel %d still pending %.3f s after the commit in %s, states %s", action.line,
                        channel, since, state_name(action.state_before), action.trail.c_str());
        action.phase = 5;
      }
      action.next_cycle = cycle_ + 400;
      continue;
    }

    // The rest of a burst aborted before its sync word may be decoded once under the
    // new epoch, and the rest of one aborted later never
    if (action.phase == 4) {
      const uint32_t state = read(status_register(channel, WR_CHAN_STATE)) & WR_STATE_MASK;
      const bool decoding = state == WR_STATE_FRAME || state == WR_STATE_DRAIN;
      const bool was_decoding = action.last_state == WR_STATE_FRAME || action.last_state == WR_STATE_DRAIN;
      if (static_cast<int>(state) != action.last_state) {
        action.last_state = static_cast<int>(state);
        action.trail += format(" %s@%.3f", state_name(state), air());
      }
      if (decoding && !was_decoding) ++action.rest_decodes;
      if (decoding && !action.rest_may_decode) {
        fail("line %d: channel %d reached %s at %.6f s on the rest of the burst that the abort at %.6f s discarded "
             "in %s after its sync word, so that burst is decoded a second time (states %s)",
             action.line, channel, state_name(state), air(), action.act_air, state_name(action.state_before),
             action.trail.c_str());
        action.phase = 5;
      } else if (action.rest_decodes > 1) {
        fail("line %d: channel %d reached %s at %.6f s a second time on the rest of the burst that the abort at "
             "%.6f s discarded in %s (states %s)",
             action.line, channel, state_name(state), air(), action.act_air, state_name(action.state_before),
             action.trail.c_str());
        action.phase = 5;
      } else if (decoding && !was_decoding) {
        bench_.progress("line %d: channel %d reached %s at %.6f s on the rest of the burst that the abort at %.6f s "
                        "discarded in %s before its sync word, so it may write one record of that burst under epoch "
                        "%u",
                        action.line, channel, state_name(state), air(), action.act_air,
                        state_name(action.state_before), action.new_epoch);
        cover("frame_on_rest_after_abort");
      } else if (air() >= action.rest_until) {
        bench_.progress("line %d: channel %d after the abort until %.3f s: states %s", action.line, channel,
                        action.rest_until, action.trail.c_str());
        action.phase = 5;
      }
      action.next_cycle = cycle_ + 8000;
    }
  }
}

// In progress follows the state that the abort ended, and a burst aborted in progress after its sync word gets no
// other record
void Env::state_action_summary() {
  for (const StateAction& action : state_actions_) {
    if (action.phase < 3) {
      fail("line %d: channel %d: the %s was never made", action.line, action.channel,
           action.abort ? "abort" : "commit");
      continue;
    }

    // Watches still open when the run ended
    if (action.phase == 3 && action.adopt > 0.0)
      fail("line %d: channel %d not adopted by the end of the run (states %s)", action.line, action.channel,
           action.trail.c_str());
    if (action.phase == 3 && action.adopt <= 0.0)
      bench_.progress("line %d: channel %d still pending at the end of the run, states %s", action.line, action.channel,
                      action.trail.c_str());
    if (action.phase == 4)
      bench_.progress("line %d: channel %d after the abort until the end of the run: states %s", action.line,
                      action.channel, action.trail.c_str());
    if (!action.abort) continue;
    const wr::Record* found = nullptr;
    for (const wr::Record& record : scoreboard_.records(action.channel))
      if (record.status() == WR_RS_ABORTED && record.epoch() == action.old_epoch) found = &record;
    if (found == nullptr) {
      fail("line %d: channel %d: no ABORTED record with epoch %u for the abort in %s", action.line, action.channel,
           action.old_epoch, state_name(action.state_before));
      continue;
    }
    const bool inside = action.state_before >= WR_STATE_TIMING && action.state_before <= WR_STATE_FRAME;
    const bool idle = action.state_before <= WR_STATE_SEARCH;
    bench_.progress("line %d: channel %d aborted in %s at %.6f s: ABORTED record epoch %u, in progress %d", action.line,
                    action.channel, state_name(action.state_before), action.act_air, found->epoch(),
                    found->in_progress() ? 1 : 0);
    if (inside && !found->in_progress())
      fail("line %d: channel %d: abort in %s without the in-progress flag", action.line, action.channel,
           state_name(action.state_before));
    if (idle && found->in_progress())
      fail("line %d: channel %d: abort in %s with the in-progress flag", action.line, action.channel,
           state_name(action.state_before));
    if (!inside || !found->in_progress()) continue;
    for (const wr::ExpectedBurst& burst : scoreboard_.bursts(action.channel)) {
      if (burst.spec.start > action.act_air || burst.end < action.act_air || !burst.decoded) continue;
      if (action.state_before < WR_STATE_FRAME && action.act_air <= burst.sync_end + wr::kSyncMargin)
        bench_.progress("line %d: channel %d burst at %.6f s, aborted before its sync word, has a decoded record of "
                        "its rest",
                        action.line, action.channel, burst.spec.start);
      else
        fail("line %d: channel %d burst at %.6f s has a decoded record after its in-progress ABORTED record, although "
             "the abort came after its sync word",
             action.line, action.channel, burst.spec.start);
    }
  }
}

bool Env::writes_in_flight() const {
  return top_->m_axi_awvalid || top_->m_axi_wvalid || data_bursts_ != response_bursts_;
}

void Env::mid_reset(uint64_t cycles, bool busy, const std::vector<int>& aborts) {
  host_service();

  // A reset with aborts needs a record on the bus, and a busy one also a pending commit
  // and a channel inside a burst. The aborts come last, so that their records are still
  // being written.
  if (busy || !aborts.empty()) {
    int pending = 0;
    int inside = 0;
    for (int channel : configured_) {
      const uint32_t state = read(status_register(channel, WR_CHAN_STATE));
      if (state & WR_STATE_PENDING) ++pending;
      if ((state & WR_STATE_MASK) > WR_STATE_SEARCH) ++inside;
    }
    if (!aborts.empty()) commit(aborts, true, SettingsChange{});
    const uint64_t limit = cycle_ + static_cast<uint64_t>(0.002 * wr::kClockHz);
    while (!writes_in_flight() && cycle_ < limit && bench_.running()) tick();
    bench_.progress("at the reset: %d channels pending, %d inside a burst, a record write %s", pending, inside,
                    writes_in_flight() ? "on the bus" : "missing");
    if (busy && pending == 0) fail("no commit pending at the reset");
    if (busy && inside == 0) fail("no channel inside a burst at the reset");
    if (!writes_in_flight()) fail("no record write on the bus within 2 ms of the planned reset");
  }
  if (writes_in_flight()) cover("reset_with_write_in_flight");

  // DROPS restarts from 0, so the drops that the case expects are checked before the first reset
  for (int ring = 0; ring < 4; ++ring) {
    HostRing& host = rings_[ring];
    if (host.drops_unknown || host.expected_drops == 0) continue;
    const uint32_t drops = read(ring_register(ring, WR_RING_DROPS));
    if (drops != host.expected_drops)
      fail("ring %d: DROPS is %u before the reset, expected %" PRIu64, ring, drops, host.expected_drops);
    host.expected_drops = 0;
  }

  bench_.progress("reset for %" PRIu64 " cycles at %.6f s", cycles, air());
  cover("reset_in_traffic");
  scoreboard_.finish(air(), false);
  hold_reset(cycles);
  scoreboard_.reset();
  nodes_.reset(clock_time());
  max_age_ = 0;
  epoch_ = 0;
  header_done_.clear();
  header_time_.clear();
  header_written_.clear();
  header_responded_.clear();
  filled_.clear();
  for (HostRing& ring : rings_) {
    if (ring.current.valid) memory_.poison(ring.current.base, ring.current.bytes());
    ring.next = ring.current.valid ? ring.current : ring.next;
    ring.current.valid = false;
    ring.retired.valid = false;
    ring.moving = false;
  }
  for (bool& enable : active_enable_) enable = false;
  data_bursts_ = 0;
  response_bursts_ = 0;
  irq_seen_ = 0;
  release_reset(false);

  // Every register is back at its reset value before the host configures again
  check_reset_values("after the reset in traffic");
  for (HostRing& ring : rings_) ring.records_since_reset = 0;
  configure();
}

void Env::pulse_pps(bool load, uint64_t value) {
  if (load) {
    write(WR_TB_LOAD_LO, static_cast<uint32_t>(value));
    write(WR_TB_LOAD_HI, static_cast<uint32_t>(value >> 32));
    write(WR_TB_CTRL, WR_TB_CTRL_ARM);
  }

  // The edge passes a two-flop synchronizer, so it acts about three cycles later
  pps_level_ = 1;
  pps_until_ = cycle_ + 200;
  const uint64_t edge = cycle_ + 3;
  const double before = timebase_.value(edge);
  if (load) timebase_.load(edge, value);
  idle(260);

  const uint64_t capture = read(WR_PPS_CAPTURE_LO) | (static_cast<uint64_t>(read(WR_PPS_CAPTURE_HI)) << 32);
  const double slack = 6.0 * timebase_.step();
  if (std::fabs(static_cast<double>(capture) - before) > slack)
    fail("PPS_CAPTURE 0x%016" PRIx64 ", expected about %.0f", capture, before);
  if ((read(WR_IRQ_STATUS) & WR_IRQ_PPS) == 0) fail("PPS bit of IRQ_STATUS not set by the PPS edge");
  write(WR_IRQ_STATUS, WR_IRQ_PPS);
  if (load && (read(WR_TB_CTRL) & WR_TB_CTRL_ARM)) fail("TB_CTRL.ARM still set after the loading edge");

  const uint32_t low = read(WR_TB_NOW_LO);
  const uint64_t read_cycle = cycle_;
  const uint64_t now = low | (static_cast<uint64_t>(read(WR_TB_NOW_HI)) << 32);
  const double expected = timebase_.value(read_cycle);
  if (std::fabs(static_cast<double>(now) - expected) > slack)
    fail("TB_NOW 0x%016" PRIx64 " after the PPS edge, expected about %.0f", now, expected);
  cover(load ? "pps_load" : "pps_capture");
  bench_.progress("PPS edge%s: capture %" PRIu64 " ns, timebase now %" PRIu64 " ns", load ? " with load" : "",
                  capture, now);
}

// A reset while pps is high gives no PPS event, and the next rise after it is captured
void Env::pps_across_reset(uint64_t cycles) {
  host_service();

  // Raise pps and clear its event
  pps_level_ = 1;
  pps_until_ = UINT64_MAX;
  const double rise = timebase_.value(cycle_ + 3);
  idle(16);
  const uint64_t capture = read(WR_PPS_CAPTURE_LO) | (static_cast<uint64_t>(read(WR_PPS_CAPTURE_HI)) << 32);
  if (std::fabs(static_cast<double>(capture) - rise) > 6.0 * timebase_.step())
    fail("PPS_CAPTURE 0x%016" PRIx64 " before the reset, expected about %.0f", capture, rise);
  if ((read(WR_IRQ_STATUS) & WR_IRQ_PPS) == 0) fail("PPS bit of IRQ_STATUS not set by the rise before the reset");
  write(WR_IRQ_STATUS, WR_IRQ_PPS);
  if (read(WR_IRQ_STATUS) & WR_IRQ_PPS) fail("PPS bit of IRQ_STATUS still set after its clear");

  // Reset with pps held high, with the ID read in the first cycle after it
  bench_.progress("reset for %" PRIu64 " cycles with pps high at %.6f s", cycles, air());
  pps_hold_ = true;
  mid_reset(cycles, false, {});
  pps_hold_ = false;
  cover("pps_high_across_reset");

  // No event while pps stays high
  idle(2000);
  const uint32_t status = read(WR_IRQ_STATUS);
  const uint64_t held = read(WR_PPS_CAPTURE_LO) | (static_cast<uint64_t>(read(WR_PPS_CAPTURE_HI)) << 32);
  if (status & WR_IRQ_PPS) fail("PPS bit of IRQ_STATUS set after a reset with pps held high (IRQ_STATUS 0x%08x)", status);
  if (held != 0) fail("PPS_CAPTURE 0x%016" PRIx64 " after a reset with pps held high, expected 0", held);
  bench_.progress("pps still high after the reset and the configuration: IRQ_STATUS 0x%08x, PPS_CAPTURE %" PRIu64,
                  status, held);

  // The next rise is captured
  pps_level_ = 0;
  idle(16);
  pulse_pps(false, 0);
}

void Env::move_ring(int ring, uint64_t base, int size) {
  HostRing& host = rings_[ring];
  host.next = {true, base, size};
  write(ring_register(ring, WR_RING_BASE_LO), static_cast<uint32_t>(base));
  write(ring_register(ring, WR_RING_BASE_HI), static_cast<uint32_t>(base >> 32));
  write(ring_register(ring, WR_RING_SIZE), static_cast<uint32_t>(size));
  host.moving = true;
  write(ring_register(ring, WR_RING_APPLY), 1);
  bench_.progress("ring %d: APPLY to base 0x%" PRIx64 " and %d slots", ring, base, 1 << size);
}

void Env::complete_move(int ring) {
  HostRing& host = rings_[ring];
  const auto last = static_cast<uint16_t>(read(ring_register(ring, WR_RING_LAST_PRODUCER)));
  drain(ring, host.current, host.consumer, last, cycle_);
  host.retired = host.current;
  host.current = host.next;
  host.consumer = 0;
  host.moving = false;
  ++host.moves;
  if ((read(ring_register(ring, WR_RING_CONSUMER)) & 0xFFFF) != 0)
    fail("ring %d: CONSUMER not cleared by the switch", ring);
  cover("ring_switch");
  bench_.progress("ring %d: switched after producer %u", ring, last);
}

void Env::axi_error(int ring, bool start, uint8_t response) {
  HostRing& host = rings_[ring];
  if (start) {
    memory_.add_error({host.current.base, host.current.base + host.current.bytes(), response, true});
    host.drops_unknown = true;
    scoreboard_.allow_sequence_gaps(ring, 1u << 20);
    bench_.progress("ring %d: memory answers %s from now", ring, response == 3 ? "DECERR" : "SLVERR");
    return;
  }
  for (auto& range : memory_.errors())
    if (range.low == host.current.base) range.active = false;
  const uint32_t status = read(ring_register(ring, WR_RING_STATUS));
  if ((status & WR_RING_STATUS_HALTED) == 0) {
    fail("ring %d: not halted after an error response", ring);
  } else {
    if (((status & WR_RING_STATUS_RESP_MASK) >> WR_RING_STATUS_RESP_SHIFT) != response)
      fail("ring %d: STATUS response %u, expected %u", ring,
                   (status & WR_RING_STATUS_RESP_MASK) >> WR_RING_STATUS_RESP_SHIFT, response);
    const uint64_t address = read(ring_register(ring, WR_RING_ERROR_ADDR_LO)) |
                             (static_cast<uint64_t>(read(ring_register(ring, WR_RING_ERROR_ADDR_HI))) << 32);
    cover("ring_halted_by_error");
    if (!host.current.contains(address)) fail("ring %d: ERROR_ADDR 0x%" PRIx64 " outside the ring", ring, address);
    if ((read(WR_IRQ_STATUS) & WR_IRQ_RING_ERROR(ring)) == 0) fail("ring %d: error bit of IRQ_STATUS clear", ring);
    write(WR_IRQ_STATUS, WR_IRQ_RING_ERROR(ring));
  }
  write(ring_register(ring, WR_RING_RESTART), 1);
  if (read(ring_register(ring, WR_RING_STATUS)) & WR_RING_STATUS_HALTED)
    fail("ring %d: still halted after RESTART", ring);
  bench_.progress("ring %d: restarted", ring);
}

// Antenna B

void Env::set_b_enable(bool enable) {
  const uint32_t ctrl = read(WR_CTRL);
  const wr::ApbResult result = apb(true, WR_CTRL, enable ? ctrl | wr::kCtrlBEnable : ctrl & ~wr::kCtrlBEnable);
  if (result.error) fail("write of CTRL returned PSLVERR");
  b_enable_ = enable;
  pairing_.set_enable(result.done_cycle, air(), enable);
  cover(enable ? "b_enable_set" : "b_enable_cleared");
  bench_.progress("B_ENABLE %s at %.6f s", enable ? "set" : "cleared", air());
}

// B_STATUS, B_SLIPS and the B lost bit against the pairing model. A reading is only
// compared once the model has held its state for a while, because the front ends'
// latency is not specified to the cycle.
void Env::check_pairing(uint32_t irq_status) {
  pairing_.advance(cycle_);

  // B lost bit: one set for one or more losses since the last clear
  if (irq_status & wr::kIrqBLost) {
    ++b_lost_irqs_;
    cover("irq_b_lost");
    if (pairing_.losses() == b_losses_seen_ && !pairing_.unsure_loss())
      fail("B lost bit of IRQ_STATUS set at %.6f s, but B was not declared lost", air());
    b_losses_seen_ = pairing_.losses();
    if ((irq_enable_ & wr::kIrqBLost) && !top_->irq_events) fail("irq_events low with the B lost bit set and enabled");
    write(WR_IRQ_STATUS, wr::kIrqBLost);
  } else if (pairing_.losses() > b_losses_seen_ && pairing_.settled(cycle_) && !pairing_.unsure_loss()) {
    fail("B was declared lost, but the B lost bit of IRQ_STATUS is clear at %.6f s", air());
    b_losses_seen_ = pairing_.losses();
  }
  if (irq_status & wr::kIrqBOverflow) {
    cover("irq_b_overflow");
    fail("B overflow bit of IRQ_STATUS set at %.6f s (OVERFLOWS_B %u)", air(), read(wr::kRegOverflowsB));
    write(WR_IRQ_STATUS, wr::kIrqBOverflow);
  }

  if (!b_enable_ && pairing_.settled(cycle_) && (read(wr::kRegPowerB) != 0 || (read(wr::kRegGainB) & 0x7F) != 0x30))
    fail("POWER_B or GAIN_B not at its reset value at %.6f s with B_ENABLE clear", air());

  const uint32_t status = read(wr::kRegBStatus);
  if (status & wr::kBStatusLost) cover("b_status_lost");
  if ((status & wr::kBStatusPaired) && (b_status_last_ & wr::kBStatusLost)) cover("b_status_repaired");
  if (status != b_status_last_)
    bench_.progress("B_STATUS 0x%x at %.6f s (PAIRED %d, LOST %d)", status, air(), status & 1u, (status >> 1) & 1u);
  b_status_last_ = status;
  if (!pairing_.settled(cycle_)) return;
  const uint32_t expected = (pairing_.paired() ? wr::kBStatusPaired : 0u) | (pairing_.lost() ? wr::kBStatusLost : 0u);
  ++b_status_checks_;
  if (status != expected)
    fail("B_STATUS 0x%x at %.6f s, expected 0x%x (B_ENABLE %d, %" PRIu64 " starts, %" PRIu64 " losses)", status, air(),
         expected, b_enable_ ? 1 : 0, pairing_.starts(), pairing_.losses());
  const uint32_t slips = read(wr::kRegBSlips);
  ++b_slip_checks_;
  if (slips < pairing_.slips_certain() || slips > pairing_.slips_possible())
    fail("B_SLIPS %u at %.6f s, expected %" PRIu64 " to %" PRIu64, slips, air(), pairing_.slips_certain(),
         pairing_.slips_possible());
}

// Lane B over the tracker's averaging span before the end of a burst, delayed by the chain
wr::LaneB Env::lane_b_at_end(const wr::ExpectedBurst& burst) const {
  const int span = settings_[burst.spec.channel].combine_span;
  const double average = 3.0 * std::ldexp(1.0, span + 4) / wr::symbol_rate(burst.spec.rate);
  const double delay = wr::chain_delay(burst.spec.rate);
  return pairing_.lane_over(burst.end - average - 0.002, burst.end + delay + 0.002);
}

// A burst on the antennas that the channel's initial setting does not use has no expected record
bool Env::receivable(int channel, const wr::BurstSpec& burst) const {
  switch (wr::antenna_acts_as(initial_[channel].antenna)) {
    case wr::kAntennaB:
      return burst.on_b && b_used_ && b_enable_initial_ && b_start_ <= 0.0;
    case wr::kAntennaCombined:
      return burst.on_a || (burst.on_b && b_used_ && b_enable_initial_ && b_start_ <= 0.0);
    default:
      return burst.on_a;
  }
}

// B_ENABLE cleared or B's stream stopped leaves a channel in the B setting without its samples, so a
// burst there has no expected record
void Env::disturb_b_channels(double time) {
  for (int channel : configured_)
    if (wr::antenna_acts_as(initial_[channel].antenna) == wr::kAntennaB) scoreboard_.plan_disturbance(channel, time);
}

// Records by setting, and the combined bursts whose antennas pass through antiphase or swap levels
void Env::antenna_summary() {
  int by_setting[4] = {};
  int antiphase = 0;
  int crossing = 0;
  for (int channel = 0; channel < wr::kChannels; ++channel) {
    for (const wr::ExpectedBurst& burst : scoreboard_.bursts(channel)) {
      if (!burst.decoded) continue;
      int antenna = -1;
      for (const wr::Record& record : scoreboard_.records(channel))
        if (record.has_payload() && record.payload == burst.spec.frame.payload) antenna = record.antenna();
      if (antenna < 0) continue;
      ++by_setting[antenna];
      if (wr::antenna_acts_as(antenna) != wr::kAntennaCombined || !burst.spec.on_a || !burst.spec.on_b) continue;
      const double length = burst.end - burst.spec.start;
      const double relative = std::remainder(burst.spec.phase_b - burst.spec.phase, 6.283185307179586);
      if (std::fabs(burst.spec.rotation_hz) * length >= 0.5 || std::fabs(std::fabs(relative) - 3.141592653589793) < 0.2)
        ++antiphase;
      const double start = burst.spec.esn0_b_db - burst.spec.esn0_db;
      const double end = start + burst.spec.fade_db;
      if ((start >= 3.0 && end <= -3.0) || (start <= -3.0 && end >= 3.0)) ++crossing;
    }
  }
  static const char* const names[4] = {"record_antenna_a", "record_antenna_b", "record_antenna_combined",
                                       "record_antenna_3"};
  for (int antenna = 0; antenna < 4; ++antenna)
    if (by_setting[antenna] > 0) cover(names[antenna], static_cast<uint64_t>(by_setting[antenna]));
  if (antiphase > 0) cover("combined_antiphase", static_cast<uint64_t>(antiphase));
  if (crossing > 0) cover("combined_level_crossing", static_cast<uint64_t>(crossing));
  if (scoreboard_.combined_absent() > 0) cover("combined_lane_b_absent", static_cast<uint64_t>(scoreboard_.combined_absent()));
  if (scoreboard_.combined_checked() > 0)
    bench_.progress("combined records: %d checked, %d with lane B absent at the end, %d B shares against the truth, "
                    "worst share error %.1f of 256",
                    scoreboard_.combined_checked(), scoreboard_.combined_absent(), scoreboard_.shares_checked(),
                    scoreboard_.share_worst());
}

void Env::pairing_summary() {
  if (!b_used_) return;
  pairing_.advance(cycle_);
  for (const wr::PairingModel::Change& change : pairing_.changes())
    if (change.what.find("slip") == std::string::npos || change.what.find("(1 in a row)") != std::string::npos)
      bench_.progress("pairing: cycle %" PRIu64 ": %s", change.cycle, change.what.c_str());
  bench_.progress("pairing: %" PRIu64 " starts, %" PRIu64 " to %" PRIu64 " slips, %" PRIu64
                  " losses, %" PRIu64 " B lost bits seen; B_STATUS compared %" PRIu64 " times, B_SLIPS %" PRIu64 " times",
                  pairing_.starts(), pairing_.slips_certain(), pairing_.slips_possible(), pairing_.losses(), b_lost_irqs_,
                  b_status_checks_, b_slip_checks_);
  if (pairing_.losses() > 0) cover("b_lost", pairing_.losses());
  if (pairing_.starts() > 1 && pairing_.losses() > 0) cover("b_repaired");
  if (pairing_.slips_certain() > 0) cover("b_slip", pairing_.slips_certain());
  if (!pairing_.unsure_loss() && (pairing_.losses() > 0) != (b_lost_irqs_ > 0))
    fail("%" PRIu64 " losses of B, but the B lost bit was seen %" PRIu64 " times", pairing_.losses(), b_lost_irqs_);
  const uint32_t overflows = read(wr::kRegOverflowsB);
  if (overflows != 0) fail("OVERFLOWS_B is %u: antenna B's samples were dropped", overflows);
  const uint32_t slips = read(wr::kRegBSlips);
  if (slips < pairing_.slips_certain() || slips > pairing_.slips_possible())
    fail("B_SLIPS %u at the end, expected %" PRIu64 " to %" PRIu64, slips, pairing_.slips_certain(),
         pairing_.slips_possible());
  if (!b_enable_ && (read(wr::kRegPowerB) != 0 || (read(wr::kRegGainB) & 0x7F) != 0x30))
    fail("POWER_B or GAIN_B not at its reset value with B_ENABLE clear");
}

// Register map, access types and the timebase

// Reset values of the whole map, the channel status block included, with every
// bit outside a register's fields reading 0
void Env::check_reset_values(const char* when) {
  const std::vector<wr::RegisterSpec> map = wr::register_map();
  int wrong = 0;
  size_t checked = 0;
  for (const wr::RegisterSpec& spec : map) {
    if (spec.access == wr::Access::kLive || !bench_.running()) continue;
    const wr::ApbResult result = apb(false, spec.address);
    const uint32_t expected = spec.access == wr::Access::kWo ? 0u : spec.reset & spec.fields;
    ++checked;
    if (!result.error && result.data == expected) continue;
    if (wrong++ < 12)
      fail("%s %s: reads 0x%08x%s, expected 0x%08x", spec.name.c_str(), when, result.data,
           result.error ? " with PSLVERR" : "", expected);
  }
  if (wrong > 12) fail("%d more registers differ from their reset values %s", wrong - 12, when);
  bench_.progress("reset values %s: %zu registers read, %d differ", when, checked, wrong);
}

void Env::register_test() {
  bench_.progress("register test");
  const std::vector<wr::RegisterSpec> map = wr::register_map();
  check_reset_values("after power-up");

  // Writes to bits outside the fields are ignored
  for (const wr::RegisterSpec& spec : map) {
    if (spec.access != wr::Access::kRw || !bench_.running()) continue;
    if (spec.address == WR_TB_CTRL || spec.address == WR_TB_STEP_NS || spec.address == WR_TB_STEP_FRAC) continue;
    const wr::ApbResult written = apb(true, spec.address, 0xFFFFFFFFu);
    const wr::ApbResult back = apb(false, spec.address);
    const uint32_t stored = wr::register_stored(spec.address, spec.fields);
    if (written.error || back.error || back.data != stored)
      fail("%s: wrote 0xffffffff, read 0x%08x, expected the field bits 0x%08x", spec.name.c_str(), back.data,
           stored);
    apb(true, spec.address, spec.reset);
  }
  for (uint16_t address : {static_cast<uint16_t>(WR_TB_CTRL), static_cast<uint16_t>(WR_TB_STEP_NS)}) {
    const uint32_t value = address == WR_TB_CTRL ? 0xFFFFFFFEu : 0xFFFFFF0Cu;
    const uint32_t expected = address == WR_TB_CTRL ? 0u : 0x0Cu;
    const wr::ApbResult written = apb(true, address, value);
    const uint32_t back = read(address);
    if (written.error || back != expected)
      fail("0x%04x: wrote 0x%08x, read 0x%08x, expected 0x%08x", address, value, back, expected);
  }
  write(WR_TB_STEP_NS, WR_TB_STEP_NS_RESET);
  write(WR_TB_CTRL, 0);

  // Read and write back every plain RW register, then restore it
  wr::Rng rng(77);
  for (const wr::RegisterSpec& spec : map) {
    if (spec.access != wr::Access::kRw) continue;
    if (spec.address == WR_TB_CTRL || spec.address == WR_TB_STEP_NS || spec.address == WR_TB_STEP_FRAC) continue;
    for (int pass = 0; pass < 2; ++pass) {
      const uint32_t pattern = static_cast<uint32_t>(rng.next()) & spec.fields;
      const uint32_t value = pass == 0 ? pattern : (~pattern & spec.fields);
      const wr::ApbResult written = apb(true, spec.address, value);
      const wr::ApbResult back = apb(false, spec.address);
      const uint32_t stored = wr::register_stored(spec.address, value);
      if (written.error || back.error || (back.data & spec.fields) != stored)
        fail("%s: wrote 0x%08x, read 0x%08x, expected 0x%08x", spec.name.c_str(), value, back.data, stored);
    }
    apb(true, spec.address, spec.reset);
  }

  // Unmapped addresses
  const uint16_t holes[] = {0x001C, 0x0034, 0x003C, 0x0064, 0x0094, 0x00FC, 0x0138, 0x013C, 0x0200, 0x0FFC,
                            0x1018, 0x101C, 0x1400, 0x203C, 0x201C, 0x2400, 0x3000, 0xFFFC};
  for (uint16_t address : holes) {
    if (wr::register_mapped(address)) continue;
    const wr::ApbResult r = apb(false, address);
    const wr::ApbResult w = apb(true, address, 0xFFFFFFFFu);
    if (!r.error || r.data != 0 || !w.error)
      fail("unmapped 0x%04x: read error %d data 0x%08x, write error %d", address, r.error, r.data, w.error);
  }

  // A partial write is refused, read-only registers ignore writes, write-only ones read 0
  const wr::ApbResult partial = apb(true, WR_GAIN_TARGET, 0x1234, 0x1);
  if (!partial.error || read(WR_GAIN_TARGET) != WR_GAIN_TARGET_RESET)
    fail("write with a clear strobe: error %d, GAIN_TARGET changed", partial.error);
  for (uint16_t address : {static_cast<uint16_t>(WR_ID), static_cast<uint16_t>(WR_EPOCH),
                           ring_register(1, WR_RING_PRODUCER), ring_register(2, WR_RING_DROPS),
                           status_register(4, WR_CHAN_STATE)}) {
    const uint32_t before = read(address);
    const wr::ApbResult result = apb(true, address, ~before);
    if (result.error || read(address) != before)
      fail("read-only 0x%04x: write error %d or value changed", address, result.error);
  }

  // Timebase advances by its step every cycle
  auto now = [this](uint64_t& at) {
    const uint32_t low = read(WR_TB_NOW_LO);
    at = cycle_;
    return low | (static_cast<uint64_t>(read(WR_TB_NOW_HI)) << 32);
  };
  uint64_t first_cycle = 0;
  uint64_t second_cycle = 0;
  const uint64_t first = now(first_cycle);
  idle(1000);
  const uint64_t second = now(second_cycle);
  const double rate = static_cast<double>(second - first) / static_cast<double>(second_cycle - first_cycle);
  if (std::fabs(rate - 12.5) > 0.02) fail("timebase advances %.4f ns a cycle, expected 12.5", rate);
  if (std::fabs(static_cast<double>(first) - timebase_.value(first_cycle)) > 40.0)
    fail("timebase %" PRIu64 " ns, expected %.0f ns since reset", first, timebase_.value(first_cycle));
  write(WR_TB_STEP_NS, 25);
  write(WR_TB_STEP_FRAC, 0);
  timebase_.set_step(cycle_, 25, 0);
  const uint64_t third = now(first_cycle);
  idle(1000);
  const uint64_t fourth = now(second_cycle);
  const double faster = static_cast<double>(fourth - third) / static_cast<double>(second_cycle - first_cycle);
  if (std::fabs(faster - 25.0) > 0.05) fail("timebase advances %.4f ns a cycle at step 25", faster);
  write(WR_TB_STEP_NS, WR_TB_STEP_NS_RESET);
  write(WR_TB_STEP_FRAC, WR_TB_STEP_FRAC_RESET);
  timebase_.set_step(cycle_, WR_TB_STEP_NS_RESET, WR_TB_STEP_FRAC_RESET);

  // PPS capture, interrupt line and an armed load
  write(WR_IRQ_ENABLE, WR_IRQ_PPS);
  pulse_pps(false, 0);
  pps_level_ = 1;
  pps_until_ = cycle_ + 100;
  idle(150);
  if (!top_->irq_events) fail("irq_events low with the PPS bit set and enabled");
  write(WR_IRQ_STATUS, WR_IRQ_PPS);
  idle(4);
  if (top_->irq_events) fail("irq_events high after the PPS bit was cleared");
  write(WR_IRQ_ENABLE, 0);
  pulse_pps(true, 0x0000012345678000ULL);

  // An empty commit only counts the epoch
  const uint32_t epoch = read(WR_EPOCH);
  write(WR_COMMIT_MASK, 0);
  write(WR_COMMIT, 0);
  ++epoch_;
  if (read(WR_EPOCH) != ((epoch + 1) & 0xFFFF)) fail("empty COMMIT did not increment EPOCH");
  for (int channel : {0, 13, 31})
    if (read(status_register(channel, WR_CHAN_STATE)) != 0)
      fail("channel %d: STATE changed by an empty commit", channel);

  // A record for a ring that was never applied is dropped and counted
  commit({24}, true, SettingsChange{});
  idle(2000);
  if (read(ring_register(3, WR_RING_DROPS)) != 1) fail("ring 3: DROPS is not 1 after a record for an unapplied ring");
  if ((read(WR_IRQ_STATUS) & WR_IRQ_RING_DROP(3)) == 0) fail("ring 3: drop bit of IRQ_STATUS clear");
  write(WR_IRQ_STATUS, WR_IRQ_RING_DROP(3));

  // The first APPLY clears CONSUMER and marks the ring applied
  write(ring_register(3, WR_RING_CONSUMER), 5);
  rings_[3].next = {true, kRingBase + 3 * kRingSpacing, 4};
  apply_ring(3);
  if ((read(ring_register(3, WR_RING_CONSUMER)) & 0xFFFF) != 0) fail("ring 3: CONSUMER not cleared by APPLY");

  // Commit to an off channel, then to the same channel searching, with the shadow lock
  SettingsChange enable;
  enable.fields["enable"] = 1;
  enable.fields["threshold"] = kDefaultThreshold / 256.0;
  commit_watch({3}, enable);
  SettingsChange retune;
  retune.fields["threshold"] = 30.0;
  retune.fields["tolerance"] = 3;
  commit_watch({3}, retune);
  SettingsChange disable;
  disable.fields["enable"] = 0;
  commit_watch({3}, disable);
  bench_.progress("register test done");
}


// Every register acts on its word at byte offsets 1 to 3 of paddr
void Env::byte_offset_test() {
  bench_.progress("byte offset test");
  const std::vector<wr::RegisterSpec> map = wr::register_map();
  wr::Rng rng(91);
  size_t accesses = 0;
  auto access = [this, &accesses](bool write, uint16_t address, uint32_t data = 0) {
    ++accesses;
    const wr::ApbResult result = apb(write, address, data);
    if (result.error) fail("%s of 0x%04x returned PSLVERR", write ? "write" : "read", address);
    return result.data;
  };
  auto volatile_register = [](uint16_t address) {
    return address == WR_POWER || address == WR_GAIN || address == wr::kRegPowerB || address == wr::kRegGainB;
  };

  for (const wr::RegisterSpec& spec : map) {
    if (!bench_.running()) return;
    for (uint16_t offset = 1; offset < 4; ++offset) {
      const auto address = static_cast<uint16_t>(spec.address + offset);
      switch (spec.access) {
        // Reads agree with the word's, and writes change nothing
        case wr::Access::kRo:
        case wr::Access::kLive:
        case wr::Access::kWindow: {
          const uint32_t before = read(spec.address);
          const uint32_t value = access(false, address);
          const uint32_t after = read(spec.address);
          const bool live = spec.access == wr::Access::kLive || volatile_register(spec.address);
          if (value != before && value != after && !(live && value >= before && value <= after))
            fail("%s at 0x%04x reads 0x%08x, the word reads 0x%08x then 0x%08x", spec.name.c_str(), address, value,
                 before, after);
          if (spec.access != wr::Access::kRo) break;
          access(true, address, ~before);
          const uint32_t kept = read(spec.address);
          if (!volatile_register(spec.address) && kept != before)
            fail("%s changed from 0x%08x to 0x%08x by a write at 0x%04x", spec.name.c_str(), before, kept, address);
          break;
        }

        // Written at the offset, read back at the word and at the offset
        case wr::Access::kRw: {
          uint32_t value = static_cast<uint32_t>(rng.next()) & spec.fields;
          if (spec.address == WR_TB_STEP_NS) value = 20 + offset;
          if (spec.address == WR_TB_CTRL) value = WR_TB_CTRL_ARM;
          access(true, address, value);
          if (spec.address == WR_TB_STEP_NS) timebase_.set_step(cycle_, value, WR_TB_STEP_FRAC_RESET);
          if (spec.address == WR_TB_STEP_FRAC) timebase_.set_step(cycle_, WR_TB_STEP_NS_RESET, value);
          const uint32_t stored = wr::register_stored(spec.address, value);
          const uint32_t word = read(spec.address);
          const uint32_t back = access(false, address);
          if (word != stored || back != stored)
            fail("%s: wrote 0x%08x at 0x%04x, read 0x%08x at the word and 0x%08x at 0x%04x, expected 0x%08x",
                 spec.name.c_str(), value, address, word, back, address, stored);
          access(true, address, spec.reset);
          if (spec.address == WR_TB_STEP_NS || spec.address == WR_TB_STEP_FRAC)
            timebase_.set_step(cycle_, WR_TB_STEP_NS_RESET, WR_TB_STEP_FRAC_RESET);
          if (read(spec.address) != (spec.reset & spec.fields))
            fail("%s: not restored by a write at 0x%04x", spec.name.c_str(), address);
          break;
        }

        // A PPS rise sets the bit that a write at the offset clears
        case wr::Access::kW1c: {
          pps_level_ = 1;
          pps_until_ = cycle_ + 16;
          idle(24);
          const uint32_t set = access(false, address);
          if ((set & WR_IRQ_PPS) == 0) fail("IRQ_STATUS at 0x%04x reads 0x%08x after a PPS rise", address, set);
          access(true, address, WR_IRQ_PPS);
          const uint32_t cleared = read(spec.address);
          if (cleared & WR_IRQ_PPS) fail("IRQ_STATUS reads 0x%08x after a clear at 0x%04x", cleared, address);
          break;
        }

        // An empty COMMIT at the offset counts the epoch
        case wr::Access::kWo:
          if (spec.address == WR_COMMIT) {
            access(true, static_cast<uint16_t>(WR_COMMIT_MASK + offset), 0);
            const uint32_t epoch = read(WR_EPOCH);
            access(true, address, 0);
            ++epoch_;
            if (read(WR_EPOCH) != ((epoch + 1) & 0xFFFF))
              fail("COMMIT at 0x%04x left EPOCH at 0x%08x", address, read(WR_EPOCH));
          } else if (spec.address != WR_NODE_LOAD && spec.address != WR_NODE_WRITE) {
            access(true, address, 0);
          }
          if (access(false, address) != 0) fail("%s at 0x%04x does not read as 0", spec.name.c_str(), address);
          break;

        // The ring's APPLY is written at an offset when the ring is configured
        case wr::Access::kApply:
          if (access(false, address) != 0) fail("%s at 0x%04x reads as set before any APPLY", spec.name.c_str(), address);
          break;
      }
    }
  }
  for (int offset = 1; offset < 4; ++offset) byte_offset_node_test(offset);
  cover("byte_offsets");
  bench_.progress("byte offset test done: %zu accesses at offsets 1 to 3", accesses);
}

// NODE_WRITE, the window and NODE_LOAD with every access at one byte offset
void Env::byte_offset_node_test(int offset) {
  const auto at = [offset](uint32_t address) { return static_cast<uint16_t>(address + static_cast<uint32_t>(offset)); };
  const int node = 40 + offset;
  const int channel = 4 + offset;
  wr::NodeValue value;
  value.valid = true;
  value.frequency = 0x00012340u + static_cast<uint32_t>(offset);
  value.time = 0x000100u * static_cast<uint32_t>(offset);

  // Store the holding registers into the entry
  write(at(WR_NODE_FREQ), value.frequency);
  write(at(WR_NODE_TIME), WR_NODE_TIME_VALID | value.time);
  write(at(WR_NODE_WRITE), static_cast<uint32_t>(node));
  value.source = format("NODE_WRITE at offset %d", offset);
  nodes_.write(clock_time(), node, value);

  // Read it back through the window
  write(at(WR_NODE_INDEX), static_cast<uint32_t>(node));
  const uint32_t frequency = read(at(WR_NODE_FREQ));
  const uint32_t time = read(at(WR_NODE_TIME));
  const uint32_t wanted_time = WR_NODE_TIME_VALID | WR_NODE_TIME_FRESH | value.time;
  if (frequency != value.frequency || time != wanted_time)
    fail("node %d at offset %d: NODE_FREQ 0x%08x and NODE_TIME 0x%08x, expected 0x%08x and 0x%08x", node, offset,
         frequency, time, value.frequency, wanted_time);

  // Load it into an OFF channel's shadow, then restore the shadow
  write(at(WR_NODE_LOAD), (static_cast<uint32_t>(node) << WR_NODE_LOAD_NODE_SHIFT) |
                              (static_cast<uint32_t>(channel) << WR_NODE_LOAD_CHANNEL_SHIFT));
  const uint32_t status = read(at(WR_NODE_STATUS));
  const uint32_t loaded = read(shadow_register(channel, WR_CHAN_AID_FREQ));
  const uint32_t aid = read(shadow_register(channel, WR_CHAN_AID));
  if (status != (WR_NODE_STATUS_VALID | WR_NODE_STATUS_FRESH) || loaded != value.frequency ||
      (aid & WR_AID_ENABLE) == 0)
    fail("NODE_LOAD of node %d to channel %d at offset %d: NODE_STATUS 0x%x, AID 0x%08x, AID_FREQ 0x%08x", node,
         channel, offset, status, aid, loaded);
  write(shadow_register(channel, WR_CHAN_AID), WR_AID_RESET);
  write(shadow_register(channel, WR_CHAN_AID_FREQ), WR_AID_FREQ_RESET);

  // Clear the memory with NODE_CTRL at the offset
  write(at(WR_NODE_CTRL), WR_NODE_CTRL_UPDATE | WR_NODE_CTRL_CLEAR);
  nodes_.clear(clock_time());
  write(at(WR_NODE_INDEX), static_cast<uint32_t>(node));
  if (read(at(WR_NODE_FREQ)) != 0 || (read(at(WR_NODE_TIME)) & WR_NODE_TIME_VALID))
    fail("node %d still valid after CLEAR at offset %d", node, offset);
  write(WR_NODE_INDEX, 0);
}


// Node memory

// Each DECODED record wrote its entry between the record's handshake and the response to its
// header. The handshake can come well before, so the update is placed anywhere in a span that
// ends at the response.
constexpr double kUpdateLead = 0.02;

void Env::learn(const wr::Record& record, uint64_t slot) {
  if (record.status() != WR_RS_DECODED) return;
  auto found = header_time_.find(slot);
  const double done = found == header_time_.end() ? clock_time() : found->second;
  wr::NodeValue value;
  value.valid = true;
  value.frequency = record.frequency();
  value.time = wr::node_time(record.stamp());
  value.source = format("record of channel %d seq %u", record.channel(), record.sequence());
  nodes_.update(done - kUpdateLead, done + 1.0e-6, record.node(), value);
  cover("node_update_from_record");
}

// A window read: NODE_INDEX, then NODE_FREQ, which captures the entry, then NODE_TIME
wr::NodeReading Env::read_entry(int node, const std::string& what) {
  host_service();
  write(WR_NODE_INDEX, static_cast<uint32_t>(node));
  const wr::ApbResult frequency = apb(false, WR_NODE_FREQ);
  const uint64_t capture = frequency.done_cycle;
  const double when = clock_time();
  const uint32_t time = read(WR_NODE_TIME);
  if (frequency.error) fail("read of NODE_FREQ returned PSLVERR");
  wr::NodeReading reading;
  reading.frequency = frequency.data;
  reading.has_time = true;
  reading.time = time & wr::kNodeTimeMask;
  reading.valid = (time & WR_NODE_TIME_VALID) != 0;
  reading.has_fresh = true;
  reading.fresh = (time & WR_NODE_TIME_FRESH) != 0;
  reading.max_age = max_age_;
  const double now = timebase_.value(capture);
  const double unit = static_cast<double>(1ULL << WR_NODE_TIME_LSB);
  reading.now = wr::node_time(static_cast<uint64_t>(now));
  reading.now_settled = std::fmod(now, unit) > 1000.0 && std::fmod(now, unit) < unit - 1000.0;
  if (time & ~(WR_NODE_TIME_VALID | WR_NODE_TIME_FRESH | wr::kNodeTimeMask))
    fail("NODE_TIME reads 0x%08x, with bits outside its fields", time);
  nodes_.defer(node, when, reading, what);
  ++node_reads_;
  return reading;
}

// Read entries back and compare them with the model at the end of the run. A case can also
// name the outcome it needs (valid, invalid, fresh or stale), which is checked at once.
void Env::node_check(const std::vector<int>& nodes, const std::map<int, std::string>& expected) {
  int valid = 0;
  for (int node : nodes) {
    const wr::NodeReading reading = read_entry(node, format("window read of node %d at %.6f s", node, air()));
    if (reading.valid) ++valid;
    auto wanted = expected.find(node);
    if (wanted == expected.end()) continue;
    const std::string& state = wanted->second;
    const bool matches = state == "valid"     ? reading.valid
                         : state == "invalid" ? !reading.valid
                         : state == "fresh"   ? reading.valid && reading.fresh
                                              : reading.valid && !reading.fresh;
    if (!matches)
      fail("node %d at %.6f s reads %s, the case needs it %s", node, air(), reading.describe().c_str(), state.c_str());
  }
  cover("node_window_read", nodes.size());
  bench_.progress("node memory read back at %.6f s: %zu entries, %d valid", air(), nodes.size(), valid);
}

// NODE_LOAD copies an entry into a channel's shadow AID and AID_FREQ, or is refused while the channel is pending
void Env::node_load(int channel, int node, const std::string& expected) {
  host_service();
  const bool pending = (read(status_register(channel, WR_CHAN_STATE)) & WR_STATE_PENDING) != 0;
  const uint32_t aid_before = read(shadow_register(channel, WR_CHAN_AID));
  const uint32_t freq_before = read(shadow_register(channel, WR_CHAN_AID_FREQ));
  const uint32_t status_before = read(WR_NODE_STATUS);
  const uint32_t command = (static_cast<uint32_t>(node) << WR_NODE_LOAD_NODE_SHIFT) |
                           (static_cast<uint32_t>(channel) << WR_NODE_LOAD_CHANNEL_SHIFT);
  const wr::ApbResult result = apb(true, WR_NODE_LOAD, command);
  const uint64_t done = result.done_cycle;
  const double when = clock_time();
  const uint32_t aid = read(shadow_register(channel, WR_CHAN_AID));
  const uint32_t frequency = read(shadow_register(channel, WR_CHAN_AID_FREQ));
  const uint32_t status = read(WR_NODE_STATUS);
  ++node_loads_;
  std::string outcome;
  if (result.error) {
    outcome = "refused";
    cover("node_load_refused");
    if (!pending) fail("channel %d: NODE_LOAD of node %d returned PSLVERR although STATE showed no pending commit",
                       channel, node);
    if (aid != aid_before || frequency != freq_before || status != status_before)
      fail("channel %d: refused NODE_LOAD changed AID 0x%08x to 0x%08x, AID_FREQ 0x%08x to 0x%08x or NODE_STATUS "
           "0x%x to 0x%x",
           channel, aid_before, aid, freq_before, frequency, status_before, status);
  } else {
    if (pending) note(format("channel %d adopted between its STATE read and NODE_LOAD", channel));
    const bool valid = (status & WR_NODE_STATUS_VALID) != 0;
    const bool fresh = (status & WR_NODE_STATUS_FRESH) != 0;
    outcome = fresh ? "fresh" : valid ? "stale" : "invalid";
    cover("node_load_" + outcome);
    if (status & ~(WR_NODE_STATUS_VALID | WR_NODE_STATUS_FRESH)) fail("NODE_STATUS 0x%08x has bits outside its fields", status);
    if (fresh && !valid) fail("NODE_STATUS 0x%x: FRESH without VALID", status);
    if (((aid & WR_AID_ENABLE) != 0) != fresh)
      fail("channel %d: AID 0x%08x after NODE_LOAD with NODE_STATUS 0x%x, AID_ENABLE must follow FRESH", channel, aid,
           status);
    if ((aid & ~WR_AID_ENABLE) != (aid_before & ~WR_AID_ENABLE))
      fail("channel %d: NODE_LOAD changed AID_RANGE or AID_THRESHOLD (AID 0x%08x, was 0x%08x)", channel, aid,
           aid_before);
    if (!valid && frequency != freq_before)
      fail("channel %d: NODE_LOAD of an invalid entry changed AID_FREQ from 0x%08x to 0x%08x", channel, freq_before,
           frequency);
    wr::NodeReading reading;
    reading.valid = valid;
    reading.frequency = valid ? frequency : 0;
    reading.has_fresh = true;
    reading.fresh = fresh;
    reading.max_age = max_age_;
    const double now = timebase_.value(done);
    const double unit = static_cast<double>(1ULL << WR_NODE_TIME_LSB);
    reading.now = wr::node_time(static_cast<uint64_t>(now));
    reading.now_settled = std::fmod(now, unit) > 1000.0 && std::fmod(now, unit) < unit - 1000.0;
    nodes_.defer(node, when, reading, format("NODE_LOAD of node %d to channel %d at %.6f s", node, channel, when));
    settings_[channel].set_aid_word(aid);
    settings_[channel].aid_frequency = frequency;
  }
  bench_.progress("NODE_LOAD of node %d to channel %d at %.6f s: %s, AID 0x%08x, AID_FREQ %.2f Hz", node, channel,
                  when, outcome.c_str(), aid, wr::nco_hz(frequency));
  if (!expected.empty() && expected != outcome)
    fail("NODE_LOAD of node %d to channel %d at %.6f s was %s, the case needs it %s", node, channel, when,
         outcome.c_str(), expected.c_str());
}

// Holding registers, then NODE_WRITE, which stores them in one cycle
void Env::node_write(int node, const wr::NodeValue& value) {
  host_service();
  write(WR_NODE_FREQ, value.frequency);
  write(WR_NODE_TIME, (value.valid ? WR_NODE_TIME_VALID : 0u) | (value.time & wr::kNodeTimeMask));
  const wr::ApbResult result = apb(true, WR_NODE_WRITE, static_cast<uint32_t>(node));
  if (result.error) fail("write of NODE_WRITE returned PSLVERR");
  wr::NodeValue stored = value;
  if (!stored.valid) stored = wr::NodeValue{};
  stored.source = format("NODE_WRITE at %.6f s", air());
  nodes_.write(clock_time(), node, stored);
  cover(value.valid ? "node_write_valid" : "node_write_invalid");
  bench_.progress("NODE_WRITE of node %d at %.6f s: %s", node, air(), stored.describe().c_str());
}

void Env::node_ctrl(int update, bool clear) {
  host_service();
  const uint32_t old = read(WR_NODE_CTRL);
  const bool enable = update < 0 ? (old & WR_NODE_CTRL_UPDATE) != 0 : update != 0;
  write(WR_NODE_CTRL, (enable ? WR_NODE_CTRL_UPDATE : 0u) | (clear ? WR_NODE_CTRL_CLEAR : 0u));
  if (clear) nodes_.clear(clock_time());
  if (update >= 0) nodes_.set_update_enable(clock_time(), enable);
  const uint32_t back = read(WR_NODE_CTRL);
  if (back != (enable ? WR_NODE_CTRL_UPDATE : 0u)) fail("NODE_CTRL reads 0x%08x after a write of UPDATE %d", back, enable);
  if (clear) cover("node_clear");
  if (update == 0) cover("node_update_off");
  bench_.progress("NODE_CTRL at %.6f s: UPDATE %d%s", air(), enable ? 1 : 0, clear ? ", CLEAR" : "");
}

void Env::set_max_age(uint32_t value) {
  write(WR_MAX_AGE, value);
  max_age_ = value & wr::kMaxAgeMask;
  if (read(WR_MAX_AGE) != max_age_) fail("MAX_AGE does not read back 0x%06x", max_age_);
  bench_.progress("MAX_AGE %u at %.6f s", max_age_, air());
}

// A host write and a two-word read of the entry that the next DECODED record of the node updates
void Env::node_race(int node, const wr::NodeValue& value) {
  host_service();
  write(WR_NODE_FREQ, value.frequency);
  write(WR_NODE_TIME, WR_NODE_TIME_VALID | (value.time & wr::kNodeTimeMask));
  const wr::NodeReading before = read_entry(node, format("race read of node %d before its update", node));
  const int updates = nodes_.updates(node);
  const uint64_t limit = cycle_ + static_cast<uint64_t>(0.6 * wr::kClockHz);
  bool updated = false;
  while (bench_.running() && cycle_ < limit && !updated) {
    idle(2000);
    host_service();
    updated = nodes_.updates(node) > updates;
  }
  if (!updated) {
    fail("node %d: no DECODED record within 0.6 s for the race with its update", node);
    return;
  }

  // NODE_TIME still gives the entry as captured before the update
  const uint32_t time = read(WR_NODE_TIME);
  const uint32_t captured = (before.valid ? WR_NODE_TIME_VALID : 0u) | (before.fresh ? WR_NODE_TIME_FRESH : 0u) | before.time;
  if (time != captured)
    fail("node %d: NODE_TIME 0x%08x after an update between the reads, expected the capture 0x%08x", node, time, captured);
  cover("node_read_across_update");
  read_entry(node, format("race read of node %d after its update", node));

  // NODE_WRITE after the update overwrites the whole entry with the holding registers
  const wr::ApbResult result = apb(true, WR_NODE_WRITE, static_cast<uint32_t>(node));
  if (result.error) fail("write of NODE_WRITE returned PSLVERR");
  wr::NodeValue stored = value;
  stored.valid = true;
  stored.source = format("NODE_WRITE at %.6f s after an update", air());
  nodes_.write(clock_time(), node, stored);
  const wr::NodeReading after = read_entry(node, format("race read of node %d after NODE_WRITE", node));
  if (!after.valid || after.frequency != value.frequency || after.time != (value.time & wr::kNodeTimeMask))
    fail("node %d: reads %s after NODE_WRITE, expected the holding registers", node, after.describe().c_str());
  cover("node_write_after_update");
  bench_.progress("node %d: read across its update and NODE_WRITE after it at %.6f s", node, air());
}

void Env::node_summary() {
  const int wrong = nodes_.check_deferred([this](const std::string& text) { fail("%s", text.c_str()); });
  if (node_reads_ + node_loads_ + nodes_.updates() == 0) return;
  bench_.progress("summary: node memory learned %d DECODED records, %d window reads and %d loads checked against "
                  "the model, %d differ; %d Aided records, %d bursts sent to fail",
                  nodes_.updates(), node_reads_, node_loads_, wrong, scoreboard_.aided_records(),
                  scoreboard_.failed_bursts());
}

// Global settings under traffic

// A GAIN_TARGET write while channels hold lock; the power checks follow as planned events
void Env::set_gain_target(uint32_t target) {
  const double step = 10.0 * std::log10(static_cast<double>(target) / static_cast<double>(gain_target_));
  write(WR_GAIN_TARGET, target);
  gain_target_ = target;
  cover("gain_target_step");
  bench_.progress("GAIN_TARGET 0x%04x at %.6f s, a step of %+.2f dB, GAIN %u", target, air(), step,
                  read(WR_GAIN) & 0x7F);
}

void Env::poll_power(size_t watch) {
  PowerWatch& power = power_watches_[watch];
  const double target = static_cast<double>(gain_target_) * 65536.0;
  const double level = 10.0 * std::log10(std::max(1.0, static_cast<double>(read(WR_POWER))) / target);
  ++power.polls;
  if (std::fabs(level) <= 0.37) {
    if (power.first_inside < 0.0) power.first_inside = air();
  } else {
    power.last_outside = air();
    if (power.first_inside >= 0.0) ++power.outside_after;
  }
}

// The median of five power blocks must be within 0.37 dB of the target once the settling allowed has passed
void Env::check_power(size_t watch) {
  PowerWatch& power = power_watches_[watch];
  const double target = static_cast<double>(gain_target_) * 65536.0;
  const uint32_t ctrl = read(WR_CTRL);
  const double block = std::ldexp(1.0, static_cast<int>((ctrl & WR_CTRL_POWER_LOG2_MASK) >> WR_CTRL_POWER_LOG2_SHIFT));
  std::vector<double> levels;
  for (int reading = 0; reading < 5 && bench_.running(); ++reading) {
    levels.push_back(10.0 * std::log10(std::max(1.0, static_cast<double>(read(WR_POWER))) / target));
    idle(static_cast<uint64_t>(block * wr::StreamSource::kCyclesPerSample) + 100);
  }
  if (levels.size() < 5) return;
  std::sort(levels.begin(), levels.end());
  const uint32_t gain = read(WR_GAIN) & 0x7F;
  if (power.first_inside >= 0.0)
    bench_.progress("AGC after %s at %.3f s: first power block within 0.37 dB after %.1f ms, last one outside after "
                    "%.1f ms (%d of %d polls outside after the first within), median %+.2f dB after %.1f ms, GAIN %u "
                    "(%.1f dB)",
                    power.cause.c_str(), power.since, (power.first_inside - power.since) * 1e3,
                    power.last_outside < 0.0 ? 0.0 : (power.last_outside - power.since) * 1e3, power.outside_after,
                    power.polls, levels[2], power.settle * 1e3, gain, gain / 2.0);
  else
    bench_.progress("AGC after %s at %.3f s: no power block within 0.37 dB in %d polls, median %+.2f dB after %.1f ms, "
                    "GAIN %u (%.1f dB)",
                    power.cause.c_str(), power.since, power.polls, levels[2], power.settle * 1e3, gain, gain / 2.0);
  cover("power_settled_check");
  if (std::fabs(levels[2]) > 0.37)
    fail("POWER is %+.2f dB from GAIN_TARGET x 2^16 %.1f ms after %s at %.3f s, more than 0.37 dB", levels[2],
         power.settle * 1e3, power.cause.c_str(), power.since);
}

// Input level and the AGC at the end of the run

// POWER at a gain of 0 dB over GAIN_TARGET x 2^16, in dB, from the stimulus just after a time. The
// DC remover takes out DC, so only the noise, the bursts and the interferers count.
double Env::input_level(int antenna, double time) const {
  const wr::BurstGenerator& generator = antenna == wr::kAntennaA ? generator_ : generator_b_;
  const double noise = generator.noise() > 0.0 ? generator.noise() : std::sqrt(1.0 / 12.0);
  double power = 2.0 * noise * noise;
  for (const wr::BurstSpec& burst : generator.bursts()) {
    const double end = wr::BurstGenerator::end_time(burst);
    if (time < burst.start || time >= end) continue;
    if (antenna == wr::kAntennaA && burst.on_a) power += burst.amplitude * burst.amplitude;
    if (antenna == wr::kAntennaB && burst.on_b) {
      const double fade = burst.fade_db * (time - burst.start) / (end - burst.start);
      power += burst.amplitude_b * burst.amplitude_b * std::pow(10.0, fade / 10.0);
    }
  }
  for (const wr::InterfererSpec& interferer : interferers_) {
    if (time < interferer.start || time >= interferer.stop) continue;
    if (interferer.antenna != 2 && interferer.antenna != antenna) continue;
    const double amplitude = generator.amplitude_for(interferer.esn0_db, interferer.rate);
    power += amplitude * amplitude;
  }
  // Take the last GAIN_TARGET write, which a reset after it takes back to the reset value
  uint32_t target = WR_GAIN_TARGET_RESET;
  double written = -1.0;
  for (const auto& [at, value] : target_changes_)
    if (at <= time && at >= written) target = value, written = at;
  for (double reset : reset_times_)
    if (reset <= time && reset > written) target = WR_GAIN_TARGET_RESET;
  return 10.0 * std::log10(power / (static_cast<double>(target) * 65536.0));
}

// Work out when each antenna's AGC has had the walk that the description of GAIN_TARGET allows
// (verification plan, AGC at the end of the run). The gain only ever walks towards a level that the
// input held since the AGC last restarted, so the walk from each such level to the final one is
// counted from the time the input left it. A case that ends before then is refused.
bool Env::plan_agc() {
  const double block = std::ldexp(1.0, static_cast<int>((WR_CTRL_RESET & WR_CTRL_POWER_LOG2_MASK) >>
                                                       WR_CTRL_POWER_LOG2_SHIFT)) / wr::kSampleRate;
  constexpr double kResetGainDb = 24.0;
  constexpr int kMeterBlocks = 2;
  auto walk = [](double from, double to) {
    const double fall = from - to;
    const double rise = to - from;
    if (fall > 1.0) return static_cast<int>(std::ceil(2.0 * (fall - 1.0)));
    if (rise > 1.0) return static_cast<int>(std::ceil(rise / 8.0));
    return 0;
  };

  for (int antenna : {wr::kAntennaA, wr::kAntennaB}) {
    AgcPlan& plan = agc_plans_[antenna];
    const char* name = antenna == wr::kAntennaA ? "A" : "B";

    // Points at which the level may move: 0 restarts the AGC, 1 moves the level, 2 only disturbs it
    std::vector<std::tuple<double, int, std::string>> points;
    points.emplace_back(0.0, 0, "the reset at the start");
    for (double reset : reset_times_) points.emplace_back(reset, 0, format("the reset at %.3f s", reset));
    for (const auto& [at, value] : target_changes_)
      points.emplace_back(at, 1, format("GAIN_TARGET 0x%04x at %.3f s", value, at));
    for (const wr::InterfererSpec& interferer : interferers_) {
      if (interferer.antenna != 2 && interferer.antenna != antenna) continue;
      if (interferer.start > 0.0)
        points.emplace_back(interferer.start, 1,
                            format("the interferer on channel %d starting at %.3f s", interferer.channel, interferer.start));
      if (interferer.stop < end_time_)
        points.emplace_back(interferer.stop, 1,
                            format("the interferer on channel %d stopping at %.3f s", interferer.channel, interferer.stop));
    }
    const wr::BurstGenerator& generator = antenna == wr::kAntennaA ? generator_ : generator_b_;
    for (const wr::BurstSpec& burst : generator.bursts()) {
      if (antenna == wr::kAntennaA ? !burst.on_a : !burst.on_b) continue;
      const double end = wr::BurstGenerator::end_time(burst);
      points.emplace_back(burst.start, 1, format("the start of the burst on channel %d at %.3f s", burst.channel, burst.start));
      if (end < end_time_)
        points.emplace_back(end, 1, format("the end of the burst on channel %d at %.3f s", burst.channel, end));
      if (antenna == wr::kAntennaB && burst.fade_db != 0.0)
        for (double at = burst.start + 0.005; at < std::min(end, end_time_); at += 0.005)
          points.emplace_back(at, 1, format("the fade of the burst on channel %d at %.3f s", burst.channel, at));
    }
    if (antenna == wr::kAntennaB) {
      for (const auto& [from, to] : b_mutes_)
        if (to < end_time_) points.emplace_back(to, 2, format("B's stream starting again at %.3f s", to));
      for (const auto& [at, enable] : b_enable_changes_)
        if (enable) points.emplace_back(at, 0, format("B_ENABLE set at %.3f s", at));
    }
    std::stable_sort(points.begin(), points.end(),
                     [](const auto& a, const auto& b) { return std::get<0>(a) < std::get<0>(b); });

    // Levels held since the last restart, each with the time the input left it
    std::vector<std::tuple<double, double, std::string>> held;
    double level = input_level(antenna, 0.0);
    std::string level_cause = std::get<2>(points.front());
    held.emplace_back(-kResetGainDb, 0.0, format("the reset gain of 24 dB after %s", level_cause.c_str()));
    plan.change = 0.0;
    plan.cause = level_cause;
    for (size_t n = 1; n < points.size(); ++n) {
      const auto& [time, kind, cause] = points[n];
      if (time > end_time_) break;
      const double next = input_level(antenna, time);
      if (kind == 0) {
        held.clear();
        held.emplace_back(-kResetGainDb, time, format("the reset gain of 24 dB after %s", cause.c_str()));
      } else if (kind == 2 || std::fabs(next - level) > 1.0e-9) {
        held.emplace_back(level, time, format("the gain of %.1f dB that suited the input from %s until %.3f s", -level,
                                              level_cause.c_str(), time));
      } else {
        continue;
      }
      plan.change = time;
      plan.cause = cause;
      level = next;
      level_cause = cause;
    }
    plan.level = level;
    plan.from = plan.change;
    plan.bound = "the last change";
    for (const auto& [past, left, cause] : held) {
      const double done = left + walk(past, level) * block;
      if (done > plan.from) {
        plan.from = done;
        plan.bound = format("the walk of %d blocks from %s", walk(past, level), cause.c_str());
      }
    }
    plan.from += kMeterBlocks * block;

    // Whether the AGC runs on input at the end
    plan.live = true;
    if (antenna == wr::kAntennaB) {
      bool enabled = b_enable_initial_;
      std::vector<std::pair<double, int>> changes;
      for (const auto& [at, enable] : b_enable_changes_) changes.push_back({at, enable ? 1 : 0});
      for (double reset : reset_times_) changes.push_back({reset, b_enable_initial_ ? 1 : 0});
      std::stable_sort(changes.begin(), changes.end());
      for (const auto& [at, enable] : changes)
        if (at <= end_time_) enabled = enable != 0;
      if (!b_used_) plan.reason = "no antenna B in the case";
      else if (b_quiet_) plan.reason = "antenna B quiet in this reference run";
      else if (!enabled) plan.reason = "B_ENABLE clear at the end";
      for (const auto& [from, to] : b_mutes_)
        if (from <= end_time_ && to > end_time_) plan.reason = "B's stream stopped at the end";
      plan.live = plan.reason.empty();
      if (!b_used_) continue;
    }
    if (!plan.live) {
      bench_.progress("AGC of antenna %s: no check at the end (%s)", name, plan.reason.c_str());
      continue;
    }
    const double gain = -level;
    bench_.progress("AGC of antenna %s: the input at the end needs a gain of %.1f dB, its level last moved with %s, "
                    "and the check applies from %.3f s, after %s and %d blocks for the power meter",
                    name, gain, plan.cause.c_str(), plan.from, plan.bound.c_str(), kMeterBlocks);
    if (gain < 0.0 || gain > 63.5)
      bench_.progress("AGC of antenna %s: the gain of %.1f dB needed is outside the AGC's 0 to 63.5 dB", name, gain);
    if (end_time_ < plan.from) {
      if (agc_unsettled_allowed_) {
        bench_.progress("AGC of antenna %s: not checked at the end, because the run ends %.1f ms before the walk "
                        "allowed has passed (expect agc=unsettled)",
                        name, (plan.from - end_time_) * 1e3);
        plan.live = false;
        plan.reason = "the run ends before the walk allowed";
      } else {
        fail("%s: the run ends at %.3f s, before antenna %s's AGC has had %s and %d blocks for the power meter; run "
             "until %.3f s or more, or write expect agc=unsettled",
             file_.path().c_str(), end_time_, name, plan.bound.c_str(), kMeterBlocks, plan.from);
        return false;
      }
    }
  }
  return true;
}

// Read POWER once a block until the AGC shows that it holds its gain rightly. Every gain step
// starts a new span. The median of the first five blocks of a span passes when it lies within
// 0.37 dB of the target. Otherwise a span of 48 blocks with the gain held passes when every
// 16-block window at one of the 16 phases sums within the limits that hold the gain, because the
// AGC may rightly hold a level near the edge of its band, whose median of five reads outside it.
void Env::agc_end_check(int antenna) {
  const AgcPlan& plan = agc_plans_[antenna];
  const char* name = antenna == wr::kAntennaA ? "A" : "B";
  const char* power_name = antenna == wr::kAntennaA ? "POWER" : "POWER_B";
  const uint16_t power_register = antenna == wr::kAntennaA ? WR_POWER : wr::kRegPowerB;
  const uint16_t gain_register = antenna == wr::kAntennaA ? WR_GAIN : wr::kRegGainB;
  constexpr size_t kSpanBlocks = 48;
  constexpr int kWatchBlocks = 112;
  if (!plan.live || !bench_.running()) return;
  if (antenna == wr::kAntennaB && (!b_enable_ || source_b_.muted())) {
    fail("AGC of antenna B: B_ENABLE clear or B's stream stopped at the end, against the case's plan");
    return;
  }
  const uint32_t ctrl = read(WR_CTRL);
  if (ctrl & WR_CTRL_AGC_FREEZE) {
    bench_.progress("AGC of antenna %s: no check at the end (AGC_FREEZE set)", name);
    return;
  }
  if (air() < plan.from) {
    fail("AGC of antenna %s: checked at %.3f s, before its walk ends at %.3f s", name, air(), plan.from);
    return;
  }
  const double target = static_cast<double>(read(WR_GAIN_TARGET) & 0xFFFF);
  const auto block = static_cast<uint64_t>(
      std::ldexp(1.0, static_cast<int>((ctrl & WR_CTRL_POWER_LOG2_MASK) >> WR_CTRL_POWER_LOG2_SHIFT)) *
      wr::StreamSource::kCyclesPerSample);
  auto decibels = [target](double power) {
    return 10.0 * std::log10(std::max(1.0, power) / (target * 65536.0));
  };
  cover(antenna == wr::kAntennaA ? "agc_end_check" : "agc_end_check_b");

  // Take each new power block once, with the gain read right after it
  uint32_t last_power = read(power_register);
  uint32_t gain = read(gain_register) & 0x7F;
  std::vector<uint32_t> span;
  int steps = 0;
  const double start = air();
  for (int count = 0; count < kWatchBlocks && bench_.running(); ++count) {
    const uint64_t limit = cycle_ + 2 * block + 1000;
    uint32_t power = last_power;
    while (power == last_power && bench_.running() && cycle_ < limit) {
      idle(block / 8);
      power = read(power_register);
    }
    if (power == last_power) {
      fail("AGC of antenna %s: %s did not change for two power blocks", name, power_name);
      return;
    }
    last_power = power;
    const uint32_t now = read(gain_register) & 0x7F;
    if (now != gain) {
      gain = now;
      span.clear();
      ++steps;
      continue;
    }
    span.push_back(power);

    if (span.size() == 5) {
      std::vector<double> levels;
      for (uint32_t value : span) levels.push_back(decibels(value));
      std::sort(levels.begin(), levels.end());
      bench_.progress("AGC of antenna %s: %s %+.2f dB from its target (median of five blocks) at %.3f s, GAIN %u, %.0f "
                      "ms after %s, %d steps since the check began",
                      name, power_name, levels[2], air(), gain, (air() - plan.change) * 1e3, plan.cause.c_str(),
                      steps);
      if (std::fabs(levels[2]) <= 0.37) return;
    }
    if (span.size() < kSpanBlocks) continue;

    // Every complete window at some phase must sum within the hold limits
    const double high_limit = 16.0 * 71424.0 * target;
    const double low_limit = 16.0 * 60160.0 * target;
    cover("agc_end_windows");
    double worst = 0.0;
    for (size_t phase = 0; phase < 16; ++phase) {
      bool inside = true;
      for (size_t first = phase; first + 16 <= span.size(); first += 16) {
        double sum = 0.0;
        for (size_t k = first; k < first + 16; ++k) sum += span[k];
        if (sum > high_limit || sum < low_limit) inside = false;
        const double mean = decibels(sum / 16.0);
        if (std::fabs(mean) > std::fabs(worst)) worst = mean;
      }
      if (inside) {
        bench_.progress("AGC of antenna %s: gain %u held over %zu blocks, and every window at phase %zu sums within "
                        "the hold limits, so the level is inside the band",
                        name, gain, span.size(), phase);
        return;
      }
    }
    fail("AGC of antenna %s: gain %u held over %zu blocks while the 16-block windows at every phase reach %+.2f dB "
         "from the target, outside the hold limits",
         name, gain, span.size(), worst);
    return;
  }
  fail("AGC of antenna %s: no span of held gain showed the level inside the band within %d blocks from %.3f s (%d "
       "steps)",
       name, kWatchBlocks, start, steps);
}

// A clipped sample breaks the linear input that the true Es/N0 and the AGC's settling assume
void Env::clip_check(uint64_t clipped_a, uint64_t clipped_b, uint64_t samples) {
  bench_.progress("input: %" PRIu64 " clipped samples on antenna A and %" PRIu64 " on antenna B, of %" PRIu64
                  " samples on each",
                  clipped_a, clipped_b, samples);
  if (clipped_a + clipped_b == 0) {
    if (clipping_allowed_) bench_.progress("input: the case allows clipping (expect clipping=1), and none took place");
    return;
  }
  cover("input_clipped", clipped_a + clipped_b);
  if (clipping_allowed_)
    bench_.progress("input: clipping allowed by the case (expect clipping=1)");
  else
    fail("%" PRIu64 " input samples clipped on antenna A and %" PRIu64 " on antenna B; the case does not expect "
         "clipping",
         clipped_a, clipped_b);
}

// Stimulus alone, without the RTL: the generators run over the whole air time, and the input
// clipping and the AGC plan are checked as a full run would check them
void Env::dry_run() {
  const auto samples = static_cast<uint64_t>(std::ceil(end_time_ * wr::kSampleRate));
  const bool b_live = b_used_ && !b_quiet_;
  uint64_t clipped[2] = {0, 0};
  for (uint64_t index = 0; index < samples && bench_.running(); ++index) {
    const double time = static_cast<double>(index) / wr::kSampleRate;
    uint64_t before = generator_.clipped();
    generator_.next();
    if (generator_.clipped() != before) ++clipped[0];
    if (!b_live) continue;
    before = generator_b_.clipped();
    generator_b_.next();
    const bool muted = std::any_of(b_mutes_.begin(), b_mutes_.end(),
                                   [time](const auto& mute) { return time >= mute.first && time < mute.second; });
    if (generator_b_.clipped() != before && !muted) ++clipped[1];
  }
  bench_.progress("stimulus only: %.3f s of air, %" PRIu64 " samples on each antenna", end_time_, samples);
  clip_check(clipped[0], clipped[1], samples);
}

// TB_STEP_NS and TB_STEP_FRAC are separate writes, and each step is in force from the cycle after its write
void Env::set_timebase_step(uint32_t ns, uint32_t fraction) {
  const uint32_t old_ns = read(WR_TB_STEP_NS);
  const uint32_t old_fraction = read(WR_TB_STEP_FRAC);
  const wr::ApbResult first = apb(true, WR_TB_STEP_NS, ns);
  if (first.error) fail("write of TB_STEP_NS returned PSLVERR");
  timebase_.set_step(first.done_cycle + 1, ns, old_fraction);
  const wr::ApbResult second = apb(true, WR_TB_STEP_FRAC, fraction);
  if (second.error) fail("write of TB_STEP_FRAC returned PSLVERR");
  timebase_.set_step(second.done_cycle + 1, ns, fraction);
  step_changes_.push_back(air());
  cover("timebase_step_change");

  // Read the timebase at once and again 1 ms later against the model
  auto now = [this](uint64_t& at) {
    const uint32_t low = read(WR_TB_NOW_LO);
    at = cycle_;
    return low | (static_cast<uint64_t>(read(WR_TB_NOW_HI)) << 32);
  };
  const double slack = 4.0 * std::max(timebase_.step(), 12.5) + 1.0;
  for (int reading = 0; reading < 2 && bench_.running(); ++reading) {
    uint64_t at = 0;
    const uint64_t value = now(at);
    const double error = static_cast<double>(value) - timebase_.value(at);
    timebase_worst_ = std::max(timebase_worst_, std::fabs(error));
    if (std::fabs(error) > slack)
      fail("TB_NOW %" PRIu64 " ns, %.1f ns from the timebase under step %u + 0x%08x / 2^32", value, error, ns,
           fraction);
    if (reading == 0) idle(80000);
  }
  bench_.progress("timebase step %u + 0x%08x / 2^32 ns (was %u + 0x%08x) at %.6f s, TB_NOW within %.1f ns of the model",
                  ns, fraction, old_ns, old_fraction, air(), timebase_worst_);
}

// Coalescing model: a ring raises its record bit once max(COALESCE_COUNT, 1) records are written
// since it last raised it, or COALESCE_TIMEOUT cycles after the first record not yet signalled
void Env::set_coalescing(int ring, int count, uint32_t timeout) {
  const wr::ApbResult first = apb(true, ring_register(ring, WR_RING_COALESCE_COUNT), static_cast<uint32_t>(count));
  if (first.error) fail("ring %d: write of COALESCE_COUNT returned PSLVERR", ring);
  Coalescing& model = coalescing_[ring];
  coalesce_advance(ring, first.done_cycle + 1);
  model.count = count;
  if (model.pending >= static_cast<uint64_t>(std::max(count, 1))) coalesce_raise(ring, first.done_cycle + 1);
  const wr::ApbResult second = apb(true, ring_register(ring, WR_RING_COALESCE_TIMEOUT), timeout);
  if (second.error) fail("ring %d: write of COALESCE_TIMEOUT returned PSLVERR", ring);
  coalesce_advance(ring, second.done_cycle + 1);
  model.timeout = timeout;
  coalesce_advance(ring, second.done_cycle + 1);
  rings_[ring].coalesce_count = count;
  rings_[ring].coalesce_timeout = timeout;
  cover("coalescing_change");
  bench_.progress("ring %d: COALESCE_COUNT %d and COALESCE_TIMEOUT %u at %.6f s, %" PRIu64 " records not yet signalled",
                  ring, count, timeout, air(), model.pending);
  coalesce_schedule();
}

void Env::coalesce_advance(int ring, uint64_t cycle) {
  Coalescing& model = coalescing_[ring];
  if (model.timeout > 0 && model.pending > 0 && cycle >= model.first + model.timeout)
    coalesce_raise(ring, model.first + model.timeout);
}

void Env::coalesce_raise(int ring, uint64_t cycle) {
  Coalescing& model = coalescing_[ring];
  model.raises.push_back(cycle);
  model.pending = 0;
}

void Env::coalesce_record(int ring, uint64_t cycle) {
  Coalescing& model = coalescing_[ring];
  if (!model.checked) return;
  coalesce_advance(ring, cycle);
  ++model.records;
  if (model.pending++ == 0) model.first = cycle;
  if (model.pending >= static_cast<uint64_t>(std::max(model.count, 1))) coalesce_raise(ring, cycle);

  // Read IRQ_STATUS soon after every record, so that each record is checked on its own
  next_host_ = std::min(next_host_, cycle + 2 * kIrqSlack);
}

// A bit read at read_cycle shows the raises since the last clear of that bit; raises
// within kIrqSlack of either end may or may not show, so the read decides nothing then
void Env::coalesce_check(uint32_t status, uint64_t read_cycle) {
  for (int ring = 0; ring < 4; ++ring) {
    Coalescing& model = coalescing_[ring];
    if (!model.checked) continue;
    coalesce_advance(ring, read_cycle);
    bool expected = false;
    bool unsure = false;
    for (uint64_t raise : model.raises) {
      if (raise + kIrqSlack > model.window_start && raise <= model.window_start + kIrqSlack) unsure = true;
      if (raise + kIrqSlack > read_cycle) unsure = true;
      if (raise > model.window_start && raise <= read_cycle) expected = true;
    }
    const bool set = (status & WR_IRQ_RING_RECORDS(ring)) != 0;
    if (unsure) {
      ++model.ambiguous;
      continue;
    }
    if (expected) ++model.raises_checked;
    ++model.checks;
    if (set != expected)
      fail("ring %d: record bit of IRQ_STATUS %s at %.6f s, expected %s under COALESCE_COUNT %d and "
           "COALESCE_TIMEOUT %u (%" PRIu64 " records not yet signalled)",
           ring, set ? "set" : "clear", air(), expected ? "set" : "clear", model.count, model.timeout, model.pending);
  }

  // A raise old enough to show that does not show was taken by the last clear
  for (int ring = 0; ring < 4; ++ring) {
    Coalescing& model = coalescing_[ring];
    if (!model.checked || (status & WR_IRQ_RING_RECORDS(ring)) != 0) continue;
    model.raises.erase(std::remove_if(model.raises.begin(), model.raises.end(),
                                      [read_cycle](uint64_t raise) { return raise + kIrqSlack <= read_cycle; }),
                       model.raises.end());
  }
}

void Env::coalesce_cleared(uint32_t status, uint64_t clear_cycle) {
  for (int ring = 0; ring < 4; ++ring) {
    Coalescing& model = coalescing_[ring];
    if (!model.checked || (status & WR_IRQ_RING_RECORDS(ring)) == 0) continue;
    model.window_start = clear_cycle;
    model.raises.erase(std::remove_if(model.raises.begin(), model.raises.end(),
                                      [clear_cycle](uint64_t raise) { return raise + kIrqSlack <= clear_cycle; }),
                       model.raises.end());
  }
}

// A timeout that falls due gets its own service
void Env::coalesce_schedule() {
  for (const Coalescing& model : coalescing_)
    if (model.checked && model.timeout > 0 && model.pending > 0)
      next_host_ = std::min(next_host_, model.first + model.timeout + 2 * kIrqSlack);
}

void Env::global_summary() {
  for (int ring = 0; ring < 4; ++ring) {
    const Coalescing& model = coalescing_[ring];
    if (!model.checked) continue;
    bench_.progress("ring %d coalescing: %" PRIu64 " records, %" PRIu64 " reads of IRQ_STATUS checked (%" PRIu64
                    " expecting the bit set), %" PRIu64 " left undecided within %" PRIu64 " cycles of a raise",
                    ring, model.records, model.checks, model.raises_checked, model.ambiguous, kIrqSlack);
    if (model.records > 0 && model.checks == 0) fail("ring %d: no read of IRQ_STATUS could check its coalescing", ring);
  }
  if (!step_changes_.empty()) {
    int after = 0;
    for (int channel = 0; channel < wr::kChannels; ++channel)
      for (const wr::ExpectedBurst& burst : scoreboard_.bursts(channel))
        if (burst.decoded && burst.sync_end > step_changes_.front()) ++after;
    bench_.progress("timebase: %zu step changes, %d decoded bursts with their sync word after the first, TB_NOW within "
                    "%.1f ns of the model",
                    step_changes_.size(), after, timebase_worst_);
  }
}

// Records

int Env::region_of(uint64_t address, Region* region) const {
  for (int ring = 0; ring < 4; ++ring) {
    const HostRing& host = rings_[ring];
    for (const Region* candidate : {&host.current, &host.next}) {
      if (candidate == &host.next && !host.moving) continue;
      if (candidate->contains(address)) {
        if (region) *region = *candidate;
        return ring;
      }
    }
  }
  return -1;
}

void Env::check_write(const wr::AxiBurst& burst) {
  ++data_bursts_;
  Region region;
  const int ring = region_of(burst.address, &region);
  if (ring < 0) {
    bool retired = false;
    for (const HostRing& host : rings_) retired = retired || host.retired.contains(burst.address);
    fail("AXI write to 0x%" PRIx64 " outside every ring%s", burst.address,
                 retired ? " (a ring that was moved away)" : "");
    return;
  }
  const uint64_t slot = burst.address & ~static_cast<uint64_t>(WR_SLOT_BYTES - 1);
  if (filled_.count(slot))
    fail("ring %d: write to 0x%" PRIx64 " in a slot whose record was not yet consumed", ring, burst.address);

  if (burst.response != 0) return;

  // The header is complete once its four words are in; the payload must be there by then
  const uint64_t first_word = (burst.address - slot) / 8;
  for (uint64_t word = first_word; word < first_word + burst.beats.size() && word < 4; ++word)
    header_written_[slot] |= static_cast<uint8_t>(1u << word);
  if (first_word < 4 && header_written_[slot] == 0xF && memory_.written(slot + 16) &&
      (memory_.read(slot + 16) & WR_REC_FLAG_HAS_PAYLOAD)) {
    const uint64_t length = memory_.read(slot) >> WR_REC_LENGTH_SHIFT;
    for (uint64_t word = 0; word < (length + 7) / 8; ++word)
      if (!memory_.written(slot + WR_PAYLOAD_OFFSET + 8 * word)) {
        fail("ring %d: header at 0x%" PRIx64 " written before its payload", ring, slot);
        break;
      }
  }
}

void Env::check_response(const wr::AxiBurst& burst) {
  ++response_bursts_;
  if (burst.response != 0) {
    ++error_responses_;
    return;
  }
  const uint64_t slot = burst.address & ~static_cast<uint64_t>(WR_SLOT_BYTES - 1);
  const uint64_t first_word = (burst.address - slot) / 8;
  if (first_word >= 4 || region_of(burst.address, nullptr) < 0) return;
  for (uint64_t word = first_word; word < first_word + burst.beats.size() && word < 4; ++word)
    header_responded_[slot] |= static_cast<uint8_t>(1u << word);
  if (header_responded_[slot] == 0xF) {
    if (!header_done_.count(slot)) coalesce_record(region_of(burst.address, nullptr), burst.response_cycle);
    header_done_[slot] = burst.response_cycle;
    header_time_[slot] = static_cast<double>(burst.response_cycle) / wr::kClockHz;
    filled_.insert(slot);
  }
}

void Env::drain(int ring, const Region& region, uint16_t from, uint16_t to, uint64_t cycle) {
  HostRing& host = rings_[ring];
  const auto count = static_cast<uint16_t>(to - from);
  if (count > (1u << region.size)) {
    fail("ring %d: producer %u is %u records past consumer %u in a ring of %u", ring, to, count, from,
                 1u << region.size);
    return;
  }
  for (uint16_t index = from; index != to; ++index) {
    const uint64_t slot = region.base + static_cast<uint64_t>(index & ((1u << region.size) - 1)) * WR_SLOT_BYTES;
    auto done = header_done_.find(slot);
    if (done == header_done_.end() || done->second > cycle)
      fail("ring %d: producer passed index %u before its header's write response", ring, index);

    wr::Record record;
    record.ring = ring;
    record.index = index;
    record.read_cycle = cycle_;
    for (int word = 0; word < 4; ++word) record.words[word] = memory_.read(slot + 8 * static_cast<uint64_t>(word));
    size_t extent = WR_RECORD_HEADER_BYTES;
    if (record.has_payload()) {
      const int length = record.length();
      if (length < wr::kMinPayload || length > wr::kMaxPayload) {
        fail("ring %d index %u: payload record with length %d", ring, index, length);
      } else {
        const size_t words = (static_cast<size_t>(length) + 7) / 8;
        extent += 8 * words;
        for (size_t word = 0; word < words; ++word) {
          const uint64_t address = slot + WR_PAYLOAD_OFFSET + 8 * word;
          if (!memory_.written(address)) fail("ring %d index %u: payload word %zu not written", ring, index, word);
          const uint64_t value = memory_.read(address);
          for (int byte = 0; byte < 8; ++byte) {
            const auto data = static_cast<uint8_t>(value >> (8 * byte));
            if (8 * word + static_cast<size_t>(byte) < static_cast<size_t>(length)) {
              record.payload.push_back(data);
            } else if (data != 0) {
              fail("ring %d index %u: padding byte %zu is 0x%02x", ring, index, 8 * word + byte, data);
            }
          }
        }
      }
    }
    for (uint64_t offset = extent; offset < WR_SLOT_BYTES; offset += 8)
      if (memory_.written(slot + offset)) {
        fail("ring %d index %u: slot written past the record at offset %" PRIu64, ring, index, offset);
        break;
      }
    for (int word = 0; word < 4; ++word)
      if (!memory_.written(slot + 8 * static_cast<uint64_t>(word)))
        fail("ring %d index %u: header word %d not written", ring, index, word);

    memory_.poison(slot, WR_SLOT_BYTES);
    header_done_.erase(slot);
    header_written_.erase(slot);
    header_responded_.erase(slot);
    filled_.erase(slot);
    ++host.records;
    ++host.records_since_reset;
    ++records_;
    cover(std::string("record_") + wr::status_name(record.status()));
    if (record.inverted()) cover("record_inverted");
    if (record.in_progress()) cover("record_in_progress");
    if (host.moving) cover("record_drained_at_ring_switch");
    scoreboard_.observe(record, air());
    learn(record, slot);
    header_time_.erase(slot);
    if (exact_ && record.status() != WR_RS_DECODED && record.status() != WR_RS_ABORTED)
      fail("%s record in a case that allows only decoded ones: %s", wr::status_name(record.status()),
           record.describe().c_str());
  }
}

void Env::host_service() {
  if (in_host_) return;
  in_host_ = true;
  last_host_ = cycle_;
  next_host_ = cycle_ + host_interval_;

  const bool irq_high = irq_high_run_ >= 4;
  const uint32_t status = read(WR_IRQ_STATUS);
  coalesce_check(status, cycle_);
  irq_seen_ |= status;
  if (irq_high && (status & irq_enable_ & WR_IRQ_RECORDS_MASK) == 0)
    fail("irq_records high while no enabled record bit is set (IRQ_STATUS 0x%08x)", status);

  // A set and enabled bit holds its line high; two cycles allow for a registered output
  const bool records_due = (status & irq_enable_ & WR_IRQ_RECORDS_MASK) != 0;
  const bool events_due = (status & irq_enable_ & wr::kIrqEventsMask) != 0;
  if ((records_due && !top_->irq_records) || (events_due && !top_->irq_events)) idle(2);
  if (records_due && !top_->irq_records) fail("irq_records low with IRQ_STATUS 0x%08x enabled", status);
  if (events_due && !top_->irq_events) fail("irq_events low with IRQ_STATUS 0x%08x enabled", status);
  if (status & WR_IRQ_RECORDS_MASK) write(WR_IRQ_STATUS, status & WR_IRQ_RECORDS_MASK);
  coalesce_cleared(status, cycle_);
  if (b_used_) check_pairing(status);

  for (int ring = 0; ring < 4 && bench_.running(); ++ring) {
    HostRing& host = rings_[ring];
    if (!host.current.valid) continue;
    // PRODUCER belongs to the new ring once the switch is done, so the old ring
    // is drained only up to LAST_PRODUCER
    if (host.moving) {
      if (read(ring_register(ring, WR_RING_APPLY)) & 1u) continue;
      complete_move(ring);
    }
    if (air() < host.hold_until) continue;

    // PRODUCER as read holds every response taken up to the edge before the one that sampled it
    const wr::ApbResult reading = apb(false, ring_register(ring, WR_RING_PRODUCER));
    if (reading.error) fail("read of PRODUCER of ring %d returned PSLVERR", ring);
    const uint64_t cycle = reading.done_cycle - 1;
    const auto producer = static_cast<uint16_t>(reading.data);
    if (producer == host.consumer) continue;
    drain(ring, host.current, host.consumer, producer, cycle);
    host.consumer = producer;
    write(ring_register(ring, WR_RING_CONSUMER), producer);
  }
  coalesce_schedule();
  in_host_ = false;
}

// Plan

void Env::add_event(double time, const std::string& name, bool disturbance, std::function<void()> action,
                    bool antenna_b) {
  events_.push_back({time, static_cast<int>(events_.size()), name, disturbance, std::move(action), antenna_b});
}

wr::BurstSpec Env::make_burst(const wr::Directive& directive, int channel, double start) {
  wr::BurstSpec burst;
  burst.channel = channel;
  burst.rate = static_cast<int>(directive.number("rate", initial_[channel].rate, plan_rng_));
  burst.start = start;
  burst.sync_word = directive.has("sync") ? static_cast<uint32_t>(directive.number("sync", 0.0))
                                          : initial_[channel].sync_word;
  burst.esn0_db = directive.number("esn0", 15.0, plan_rng_);
  burst.carrier_hz = directive.number("offset", 0.0, plan_rng_);
  burst.carrier_drift = directive.number("drift", 0.0, plan_rng_);
  burst.clock_ppm = directive.number("ppm", 0.0, plan_rng_);
  burst.clock_drift = directive.number("ppm_drift", 0.0, plan_rng_);
  burst.phase = directive.number("phase", plan_rng_.uniform(0.0, 6.283185307179586), plan_rng_);
  const int length = static_cast<int>(std::lround(directive.number("length", 16.0, plan_rng_)));
  burst.frame.node = static_cast<uint8_t>(directive.has("node") ? directive.integer("node", 0) : plan_rng_.range(0, 255));
  for (int i = 0; i < length; ++i) burst.frame.payload.push_back(static_cast<uint8_t>(plan_rng_.range(0, 255)));

  // Antenna B draws from its own generator, so that a case without B keeps its stimulus
  burst.on_a = directive.integer("a", 1) != 0;
  burst.on_b = directive.integer("b", 0) != 0;
  burst.esn0_b_db = directive.number("esn0_b", burst.esn0_db, b_rng_);
  burst.phase_b = directive.number("phase_b", b_rng_.uniform(0.0, 6.283185307179586), b_rng_);
  if (directive.integer("antiphase", 0) != 0) burst.phase_b = burst.phase + 3.141592653589793;
  burst.rotation_hz = directive.number("rotation", 0.0, b_rng_);
  burst.fade_db = directive.number("fade", 0.0, b_rng_);
  return burst;
}

bool Env::plan() {
  const wr::Directive* seed = file_.first("seed");
  const uint64_t case_seed = seed && !seed->words.empty() ? std::stoull(seed->words[0]) : 1;
  const uint64_t base_seed = case_seed * 1000003ULL + bench_.seed();
  plan_rng_.reseed(base_seed);
  generator_.reseed(base_seed ^ 0x5151);
  source_.reseed(base_seed ^ 0x7272, 8);
  generator_b_.reseed(base_seed ^ 0xB5B5);
  source_b_.reseed(base_seed ^ 0xB7B7, 8);
  source_b_.set_min_gap(16);
  b_rng_.reseed(base_seed ^ 0xB9B9);
  memory_.reseed(base_seed ^ 0x9393);
  memory_.on_data = [this](const wr::AxiBurst& burst) { check_write(burst); };
  memory_.on_response = [this](const wr::AxiBurst& burst) { check_response(burst); };
  memory_.on_error = [this](const std::string& text) { fail("AXI: %s", text.c_str()); };

  for (int ring = 0; ring < 4; ++ring) rings_[ring].next = {true, kRingBase + kRingSpacing * static_cast<uint64_t>(ring), 6};
  for (wr::ChannelSettings& settings : initial_) settings.threshold = kDefaultThreshold;

  std::set<int> touched;

  // A power check polls POWER every millisecond of the settling allowed, then takes a median
  auto plan_power = [this](double since, double settle, const std::string& cause) {
    const size_t watch = power_watches_.size();
    PowerWatch power;
    power.since = since;
    power.settle = settle;
    power.cause = cause;
    power_watches_.push_back(power);
    for (int poll = 1; poll < static_cast<int>(settle * 1000.0); ++poll)
      add_event(since + 0.001 * poll, "power_poll", false, [this, watch] { poll_power(watch); });
    add_event(since + settle, "power_check", false, [this, watch] { check_power(watch); });
  };

  try {
    for (const wr::Directive& directive : file_.directives()) {
      const std::string& name = directive.name;
      if (name == "title" || name == "seed") continue;
      if (name == "run") {
        end_time_ = wr::parse_number(directive.words.at(0), nullptr);
      } else if (name == "noise") {
        generator_.set_noise(wr::parse_number(directive.words.at(0), nullptr));
      } else if (name == "dc") {
        generator_.set_dc(wr::parse_number(directive.words.at(0), nullptr), wr::parse_number(directive.words.at(1), nullptr));
      } else if (name == "dc_step") {
        generator_.add_dc_step({directive.number("at", 0.0), directive.number("i", 0.0), directive.number("q", 0.0)});
      } else if (name == "jitter") {
        source_.reseed(base_seed ^ 0x7272, static_cast<int>(wr::parse_number(directive.words.at(0), nullptr)));
      } else if (name == "stall") {
        memory_.set_stall(wr::parse_number(directive.words.at(0), nullptr));
      } else if (name == "host_interval") {
        host_interval_ = static_cast<uint64_t>(wr::parse_number(directive.words.at(0), nullptr));
      } else if (name == "registers") {
        registers_ = true;
      } else if (name == "byte_offsets") {
        byte_offsets_ = true;
      } else if (name == "isolation") {
        isolation_b_ = !directive.words.empty() && directive.words[0] == "b";
      } else if (name == "antenna_b") {
        b_used_ = true;
        generator_b_.set_noise(directive.number("noise", generator_.noise()));
        source_b_.reseed(base_seed ^ 0xB7B7, static_cast<int>(directive.integer("jitter", 8)));
        source_b_.set_min_gap(directive.integer("gap", 16));
        if (directive.has("dc_i") || directive.has("dc_q"))
          generator_b_.set_dc(directive.number("dc_i", 0.0), directive.number("dc_q", 0.0));
        b_start_ = directive.number("start", 0.0);
        if (b_start_ > 0.0) b_mutes_.push_back({0.0, b_start_});
        if (b_start_ > 0.0) {
          source_b_.set_muted(true);
          add_event(b_start_, "b_start", false, [this] {
                      source_b_.set_muted(false);
            bench_.progress("antenna B's stream starts at %.6f s", air());
          }, true);
        }
      } else if (name == "b_enable") {
        const bool enable = directive.integer("value", 1) != 0;
        if (directive.has("at")) {
          b_events_ = true;
          disturb_b_channels(directive.number("at", 0.1));
          b_enable_changes_.push_back({directive.number("at", 0.1), enable});
          add_event(directive.number("at", 0.1), name, false, [this, enable] { set_b_enable(enable); }, true);
        } else {
          b_enable_initial_ = enable;
        }
      } else if (name == "b_loss_frames") {
        b_loss_frames_ = static_cast<int>(wr::parse_number(directive.words.at(0), nullptr));
      } else if (name == "b_late" || name == "b_ahead") {
        const double samples = directive.number("samples", 4.0);
        const double hold = directive.number("hold", 0.00002);
        const auto shift = static_cast<int64_t>(std::lround((name == "b_late" ? 1.0 : -1.0) * samples *
                                                            wr::StreamSource::kCyclesPerSample));
        const double at = directive.number("at", 0.1);
        b_events_ = true;
        add_event(at, name, false, [this, shift, name] {
          source_b_.set_shift(shift);
          bench_.progress("antenna B %s by %" PRId64 " cycles at %.6f s", name == "b_late" ? "late" : "ahead",
                          shift < 0 ? -shift : shift, air());
        }, true);
        add_event(at + hold, name, false, [this] { source_b_.set_shift(0); }, true);
      } else if (name == "b_stop") {
        const double at = directive.number("at", 0.1);
        const double length = directive.number("for", 0.001);
        b_events_ = true;
        b_mutes_.push_back({at, at + length});
        disturb_b_channels(at);
        disturb_b_channels(at + length);
        add_event(at, name, false, [this] {
          source_b_.set_muted(true);
          bench_.progress("antenna B's stream stops at %.6f s", air());
        }, true);
        add_event(at + length, name, false, [this] {
                  source_b_.set_muted(false);
          bench_.progress("antenna B's stream resumes at %.6f s", air());
        }, true);
      } else if (name == "expect") {
        if (directive.has("exact")) exact_ = directive.integer("exact", 0) != 0;
        if (directive.has("missed")) missed_allowed_ = directive.text("missed") == "any";
        if (directive.has("spurious")) scoreboard_.set_spurious_allowed(directive.integer("spurious", 0) != 0);
        if (directive.has("agc")) {
          if (directive.text("agc") != "unsettled") {
            fail("%s line %d: expect agc= takes unsettled only", file_.path().c_str(), directive.line);
            return false;
          }
          agc_unsettled_allowed_ = true;
        }
        if (directive.has("clipping")) clipping_allowed_ = directive.integer("clipping", 0) != 0;
        if (directive.has("drops")) {
          const std::string text = directive.text("drops");
          const int ring = std::stoi(text.substr(0, text.find(':')));
          rings_[ring].expected_drops = std::stoull(text.substr(text.find(':') + 1));
          scoreboard_.allow_sequence_gaps(ring, rings_[ring].expected_drops);
        }
      } else if (name == "channels") {
        for (int channel : directive.channels("list")) {
          initial_[channel].enable = directive.number("enable", 1.0) != 0.0;
          SettingsChange::from(directive).apply(initial_[channel]);
          if (std::find(configured_.begin(), configured_.end(), channel) == configured_.end())
            configured_.push_back(channel);
        }
      } else if (name == "ring") {
        const int ring = static_cast<int>(wr::parse_number(directive.words.at(0), nullptr));
        HostRing& host = rings_[ring];
        host.next.base = directive.integer("base", host.next.base);
        host.next.size = static_cast<int>(directive.integer("size", static_cast<uint64_t>(host.next.size)));
        host.coalesce_count = static_cast<int>(directive.integer("count", 1));
        host.coalesce_timeout = static_cast<uint32_t>(directive.integer("timeout", 0));
        host.never_apply = directive.integer("apply", 1) == 0;
      } else if (name == "burst") {
        const int channel = static_cast<int>(directive.integer("channel", 0));
        const wr::BurstSpec burst = make_burst(directive, channel, directive.number("at", 0.05, plan_rng_));
        if (directive.integer("open", 0) != 0) open_bursts_.insert({channel, burst.start});
        generator_.add_burst(burst);
        generator_b_.add_burst(burst);
        scoreboard_.add_burst(generator_.bursts().back(), initial_[channel].enable && receivable(channel, burst));
        plan_node_burst(directive, burst);
      } else if (name == "train") {
        const double first = directive.number("first", 0.05);
        const double stagger = directive.number("stagger", 0.0);
        const int count = static_cast<int>(directive.integer("count", 1));
        for (int channel : directive.channels("channels")) {
          double start = first + plan_rng_.uniform(0.0, stagger);
          for (int n = 0; n < count; ++n) {
            const wr::BurstSpec burst = make_burst(directive, channel, start);
            if (directive.integer("open", 0) != 0) open_bursts_.insert({channel, burst.start});
            generator_.add_burst(burst);
            generator_b_.add_burst(burst);
            scoreboard_.add_burst(generator_.bursts().back(), initial_[channel].enable && receivable(channel, burst));
            start = wr::BurstGenerator::end_time(burst) + directive.number("gap", 0.05, plan_rng_);
          }
        }
      } else if (name == "interferer") {
        wr::InterfererSpec interferer;
        interferer.channel = static_cast<int>(directive.integer("channel", 0));
        interferer.offset_hz = directive.number("offset", 0.0);
        interferer.rate = static_cast<int>(directive.integer("rate", 0));
        interferer.modulated = directive.integer("modulated", 1) != 0;
        interferer.esn0_db = directive.number("esn0", 40.0);
        interferer.start = directive.number("from", 0.0);
        interferer.stop = directive.number("to", 1.0e9);
        interferer.antenna = static_cast<int>(directive.integer("antenna", 0));
        generator_.add_interferer(interferer);
        generator_b_.add_interferer(interferer);
        scoreboard_.add_interferer(interferer);
        interferers_.push_back(interferer);
      } else if (name == "commit" || name == "abort") {
        const std::vector<int> channels = directive.channels("channels");
        const bool abort = name == "abort" || directive.integer("abort", 0) != 0;
        const SettingsChange change = SettingsChange::from(directive);
        const double at = directive.number("at", 0.1);
        if (directive.has("rate"))
          for (int channel : channels) planned_rates_[channel][at] = static_cast<int>(directive.integer("rate", 0));
        for (int channel : channels) touched.insert(channel), scoreboard_.plan_disturbance(channel, at);
        add_event(at, name, true, [this, channels, abort, change] { commit(channels, abort, change); });
      } else if (name == "commits") {
        const std::vector<int> channels = directive.channels("channels");
        std::vector<bool> aborts;
        std::stringstream stream(directive.text("sequence"));
        std::string item;
        while (std::getline(stream, item, ',')) {
          if (item != "commit" && item != "abort") {
            fail("%s line %d: commits sequence= takes commit and abort", file_.path().c_str(), directive.line);
            return false;
          }
          aborts.push_back(item == "abort");
        }
        if (aborts.empty()) {
          fail("%s line %d: commits needs a sequence", file_.path().c_str(), directive.line);
          return false;
        }
        const double at = directive.number("at", 0.1);
        for (int channel : channels) touched.insert(channel), scoreboard_.plan_disturbance(channel, at);
        add_event(at, name, true, [this, channels, aborts] { commit_series(channels, aborts); });
      } else if (name == "commit_idle") {
        const std::vector<int> channels = directive.channels("channels");
        const SettingsChange change = SettingsChange::from(directive);
        const double at = directive.number("at", 0.1);
        if (directive.has("rate"))
          for (int channel : channels) planned_rates_[channel][at] = static_cast<int>(directive.integer("rate", 0));
        for (int channel : channels) touched.insert(channel), scoreboard_.plan_disturbance(channel, at);
        add_event(at, name, true, [this, channels, change] { commit_watch(channels, change); });
      } else if (name == "random_commits") {
        const std::vector<int> channels = directive.channels("channels");
        const int count = static_cast<int>(directive.integer("count", 10));
        const int aborts = static_cast<int>(directive.integer("aborts", 0));
        const double from = directive.number("from", 0.1);
        const double to = directive.number("to", end_time_);
        const double disable = directive.number("disable", 0.0);
        const bool antennas = directive.integer("antennas", 0) != 0;
        std::vector<double> times;
        for (int n = 0; n < count + aborts; ++n) times.push_back(plan_rng_.uniform(from, to));
        std::sort(times.begin(), times.end());
        std::vector<bool> is_abort(times.size(), false);
        for (int n = 0; n < aborts; ++n) {
          size_t pick;
          do pick = static_cast<size_t>(plan_rng_.range(0, static_cast<int64_t>(times.size()) - 1));
          while (is_abort[pick]);
          is_abort[pick] = true;
        }
        for (size_t n = 0; n < times.size(); ++n) {
          std::vector<int> picked;
          const int width = static_cast<int>(plan_rng_.range(1, 3));
          for (int k = 0; k < width; ++k) {
            const int channel = channels[static_cast<size_t>(plan_rng_.range(0, static_cast<int64_t>(channels.size()) - 1))];
            if (std::find(picked.begin(), picked.end(), channel) == picked.end()) picked.push_back(channel);
          }
          SettingsChange change;
          change.fields["threshold"] = plan_rng_.uniform(16.0, 40.0);
          change.fields["tolerance"] = static_cast<double>(plan_rng_.range(1, 3));
          change.fields["enable"] = plan_rng_.chance(disable) ? 0.0 : 1.0;
          if (antennas) change.fields["antenna"] = static_cast<double>(plan_rng_.range(0, 3));
          for (int channel : picked) touched.insert(channel), scoreboard_.plan_disturbance(channel, times[n]);
          const bool abort = is_abort[n];
          add_event(times[n], abort ? "abort" : "commit", true,
                    [this, picked, abort, change] { commit(picked, abort, change); });
        }
      } else if (name == "on_state") {
        static const std::map<std::string, int> states = {
            {"any", -1}, {"off", WR_STATE_OFF}, {"search", WR_STATE_SEARCH}, {"timing", WR_STATE_TIMING},
            {"track", WR_STATE_TRACK}, {"frame", WR_STATE_FRAME}, {"drain", WR_STATE_DRAIN}};
        StateAction action;
        action.line = directive.line;
        action.channel = static_cast<int>(directive.integer("channel", 0));
        const auto state = states.find(directive.text("state", "any"));
        if (state == states.end()) {
          fail("%s line %d: unknown state %s", file_.path().c_str(), directive.line, directive.text("state").c_str());
          return false;
        }
        action.state = state->second;
        action.abort = directive.integer("abort", 0) != 0;
        action.change = SettingsChange::from(directive);
        action.from = directive.number("from", 0.1);
        action.until = directive.number("until", action.from + 0.5);
        action.delay = directive.integer("delay", 0, plan_rng_);
        action.hold = directive.number("hold", 0.0);
        action.adopt = directive.number("adopt", 0.0);
        action.drain_adopt = directive.integer("drain_adopt", 0) != 0;
        action.rest = directive.integer("rest", 0) != 0;
        if (directive.has("rate")) planned_rates_[action.channel][action.from] = static_cast<int>(directive.integer("rate", 0));
        touched.insert(action.channel);
        for (double time = action.from; time < action.until + 0.01; time += 0.01)
          scoreboard_.plan_disturbance(action.channel, std::min(time, action.until));
        if (!reference_) state_actions_.push_back(action);
      } else if (name == "expect_cover") {
        // Checked by final_checks once the run is over
      } else if (name == "abort_drain") {
        const int channel = static_cast<int>(directive.integer("channel", 0));
        touched.insert(channel);
        add_event(directive.number("at", 0.1), name, false, [this, channel] { abort_in_drain(channel); });
      } else if (name == "reset") {
        const double at = directive.number("at", 0.1, plan_rng_);
        const uint64_t cycles = directive.integer("cycles", kResetCycles, plan_rng_);
        if (cycles < kMinResetCycles) {
          fail("%s line %d: a reset of %" PRIu64 " cycles is shorter than the minimum of %" PRIu64,
               file_.path().c_str(), directive.line, cycles, kMinResetCycles);
          return false;
        }
        bench_.progress("reset planned at %.6f s for %" PRIu64 " cycles", at, cycles);
        const bool busy = directive.integer("busy", 0) != 0;
        if (directive.integer("window", 0) != 0) window_after_reset_ = true;
        const std::vector<int> aborts = directive.channels("abort");
        for (int channel : aborts) touched.insert(channel), scoreboard_.plan_disturbance(channel, at);
        scoreboard_.plan_reset(at);
        reset_times_.push_back(at);
        add_event(at, name, false, [this, cycles, busy, aborts] { mid_reset(cycles, busy, aborts); });
      } else if (name == "aid_all") {
        aid_all_ = true;
        aid_all_range_ = static_cast<int>(directive.integer("range", aid_all_range_));
      } else if (name == "node_ctrl") {
        const int update = directive.has("update") ? static_cast<int>(directive.integer("update", 1)) : -1;
        const bool clear = directive.integer("clear", 0) != 0;
        add_event(directive.number("at", 0.1), name, false, [this, update, clear] { node_ctrl(update, clear); });
      } else if (name == "max_age") {
        const auto value = static_cast<uint32_t>(directive.integer("value", 0));
        add_event(directive.number("at", 0.1), name, false, [this, value] { set_max_age(value); });
      } else if (name == "node_load") {
        const int channel = static_cast<int>(directive.integer("channel", 0));
        const int node = static_cast<int>(directive.integer("node", 0));
        const std::string expected = directive.text("expect");
        if (!expected.empty() && expected != "fresh" && expected != "stale" && expected != "invalid" &&
            expected != "refused") {
          fail("%s line %d: node_load expect= takes fresh, stale, invalid or refused", file_.path().c_str(),
               directive.line);
          return false;
        }
        touched.insert(channel);
        add_event(directive.number("at", 0.1), name, false,
                  [this, channel, node, expected] { node_load(channel, node, expected); });
      } else if (name == "node_write" || name == "node_race") {
        const int node = static_cast<int>(directive.integer("node", 0));
        wr::NodeValue value;
        value.valid = directive.integer("valid", 1) != 0;
        value.frequency = wr::nco_word(directive.number("freq", 0.0));
        value.time = static_cast<uint32_t>(directive.integer("time", 0)) & wr::kNodeTimeMask;
        const bool race = name == "node_race";
        add_event(directive.number("at", 0.1), name, false, [this, node, value, race] {
          if (race) {
            node_race(node, value);
          } else {
            node_write(node, value);
          }
        });
      } else if (name == "node_check") {
        std::vector<int> nodes;
        const std::string list = directive.text("nodes", "all");
        if (list == "all") {
          for (int node = 0; node < wr::kNodeEntries; ++node) nodes.push_back(node);
        } else {
          std::stringstream stream(list);
          std::string item;
          while (std::getline(stream, item, ',')) nodes.push_back(static_cast<int>(std::stoul(item, nullptr, 0)));
        }
        std::map<int, std::string> expected;
        std::stringstream stream(directive.text("expect"));
        std::string item;
        while (std::getline(stream, item, ',')) {
          const size_t colon = item.find(':');
          const std::string state = colon == std::string::npos ? "" : item.substr(colon + 1);
          if (state != "valid" && state != "invalid" && state != "fresh" && state != "stale") {
            fail("%s line %d: node_check expect= takes NODE:valid, invalid, fresh or stale", file_.path().c_str(),
                 directive.line);
            return false;
          }
          expected[static_cast<int>(std::stoul(item.substr(0, colon), nullptr, 0))] = state;
        }
        add_event(directive.number("at", 0.1), name, false, [this, nodes, expected] { node_check(nodes, expected); });
      } else if (name == "pps") {
        const bool load = directive.has("load");
        const uint64_t value = directive.integer("load", 0);
        add_event(directive.number("at", 0.1), name, false, [this, load, value] { pulse_pps(load, value); });
      } else if (name == "pps_reset") {
        const double at = directive.number("at", 0.1, plan_rng_);
        const uint64_t cycles = directive.integer("cycles", kResetCycles, plan_rng_);
        if (cycles < kMinResetCycles) {
          fail("%s line %d: a reset of %" PRIu64 " cycles is shorter than the minimum of %" PRIu64,
               file_.path().c_str(), directive.line, cycles, kMinResetCycles);
          return false;
        }
        bench_.progress("reset with pps high planned at %.6f s for %" PRIu64 " cycles", at, cycles);
        scoreboard_.plan_reset(at);
        reset_times_.push_back(at);
        add_event(at, name, false, [this, cycles] { pps_across_reset(cycles); });
      } else if (name == "hold_consumer") {
        rings_[directive.integer("ring", 0)].hold_until = directive.number("until", 0.0);
      } else if (name == "ring_move") {
        const int ring = static_cast<int>(directive.integer("ring", 0));
        const uint64_t base = directive.integer("base", kRingBase + kRingSpacing * (4 + static_cast<uint64_t>(ring)));
        const int size = static_cast<int>(directive.integer("size", 6));
        add_event(directive.number("at", 0.1), name, false, [this, ring, base, size] { move_ring(ring, base, size); });
      } else if (name == "axi_error") {
        const int ring = static_cast<int>(directive.integer("ring", 0));
        const auto response = static_cast<uint8_t>(directive.integer("resp", 2));
        add_event(directive.number("from", 0.1), name, false, [this, ring, response] { axi_error(ring, true, response); });
        add_event(directive.number("to", 0.2), name, false, [this, ring, response] { axi_error(ring, false, response); });
      } else if (name == "gain") {
        const auto target = static_cast<uint32_t>(directive.integer("target", WR_GAIN_TARGET_RESET));
        const double at = directive.number("at", 0.1);
        target_changes_.push_back({at, target});
        add_event(at, name, false, [this, target] { set_gain_target(target); });
        plan_power(at, directive.number("settle", 0.04), format("GAIN_TARGET 0x%04x", target));
      } else if (name == "power_check") {
        plan_power(directive.number("since", 0.1), directive.number("settle", 0.04),
                   directive.text("cause", "a change"));
      } else if (name == "timebase") {
        const auto ns = static_cast<uint32_t>(directive.integer("ns", WR_TB_STEP_NS_RESET));
        const auto fraction = static_cast<uint32_t>(directive.integer("frac", WR_TB_STEP_FRAC_RESET));
        add_event(directive.number("at", 0.1), name, false, [this, ns, fraction] { set_timebase_step(ns, fraction); });
      } else if (name == "coalesce") {
        const int ring = static_cast<int>(directive.integer("ring", 0));
        coalescing_[ring].checked = true;
        if (directive.has("at")) {
          const int count = static_cast<int>(directive.integer("count", 1));
          const auto timeout = static_cast<uint32_t>(directive.integer("timeout", 0));
          add_event(directive.number("at", 0.1), name, false,
                    [this, ring, count, timeout] { set_coalescing(ring, count, timeout); });
        }
      } else {
        fail("%s line %d: unknown directive %s", file_.path().c_str(), directive.line, name.c_str());
        return false;
      }
    }
  } catch (const std::exception& exception) {
    fail("%s: bad case file (%s)", file_.path().c_str(), exception.what());
    return false;
  }

  // The reference run of an isolation test leaves every channel alone, or with
  // isolation b keeps the commits and leaves antenna B quiet with B_ENABLE clear
  if (reference_) {
    const bool quiet_b = isolation_b_;
    events_.erase(std::remove_if(events_.begin(), events_.end(),
                                 [quiet_b](const Event& event) {
                                   return quiet_b ? event.antenna_b : event.disturbance;
                                 }),
                  events_.end());
    if (quiet_b) {
      b_quiet_ = true;
      b_enable_initial_ = false;
    }
  }
  std::stable_sort(events_.begin(), events_.end(), [](const Event& a, const Event& b) {
    return a.time < b.time || (a.time == b.time && a.order < b.order);
  });
  for (int channel : configured_)
    if (!touched.count(channel) && initial_[channel].enable && wr::antenna_acts_as(initial_[channel].antenna) == wr::kAntennaA)
      quiet_.push_back(channel);

  // A channel has one demodulation lane, so its bursts must not overlap on the air,
  // the rest of a burst cut by a reset or an abort included
  bool overlap = false;
  for (int channel = 0; channel < wr::kChannels; ++channel) {
    const auto& bursts = scoreboard_.bursts(channel);
    for (size_t n = 1; n < bursts.size(); ++n)
      if (bursts[n].spec.start < bursts[n - 1].end + 0.005) {
        fail("%s: bursts on channel %d at %.3f s and %.3f s overlap on the air (the first ends at %.3f s)",
             file_.path().c_str(), channel, bursts[n - 1].spec.start, bursts[n].spec.start, bursts[n - 1].end);
        overlap = true;
      }
  }
  if (overlap) return false;
  if (!check_rates()) return false;

  for (const wr::BurstSpec& burst : generator_.bursts())
    if (wr::BurstGenerator::end_time(burst) > end_time_ - 0.06 && !open_bursts_.count({burst.channel, burst.start})) {
      fail("%s: burst on channel %d ends at %.3f s, too close to the end of the run at %.3f s",
                   file_.path().c_str(), burst.channel, wr::BurstGenerator::end_time(burst), end_time_);
      return false;
    }

  if (tb::plusarg(context_, "aid_all", 0) != 0) aid_all_ = true;
  if (aid_all_) plan_aid_all();

  // A burst near a disturbance has no exact expectation
  scoreboard_.settle(0.12, 0.03);

  // A burst left on the air at the end of the run has no expected record
  for (int channel = 0; channel < wr::kChannels; ++channel)
    for (wr::ExpectedBurst& burst : scoreboard_.bursts(channel))
      if (open_bursts_.count({channel, burst.spec.start})) burst.certain = false;
  for (int ring = 0; ring < 4; ++ring) {
    coalescing_[ring].count = rings_[ring].coalesce_count;
    coalescing_[ring].timeout = rings_[ring].coalesce_timeout;
  }

  // A case that allows only decoded records has no host action near any burst
  if (exact_)
    for (int channel = 0; channel < wr::kChannels; ++channel)
      for (const wr::ExpectedBurst& burst : scoreboard_.bursts(channel))
        if (!burst.certain) {
          fail("%s: burst on channel %d at %.3f s is disturbed in a case that allows only decoded records",
               file_.path().c_str(), channel, burst.spec.start);
          return false;
        }
  if (!plan_agc()) return false;
  scoreboard_.stamp_of = [this](uint64_t sample) { return timebase_.value(source_.accept_cycle(sample)); };
  scoreboard_.lane_b_of = [this](const wr::ExpectedBurst& burst) { return lane_b_at_end(burst); };
  source_.set_drop_in_reset(true);
  bench_.progress("%s: %zu bursts, %zu host events, %.3f s of air", file_.path().c_str(), generator_.bursts().size(),
                  events_.size(), end_time_);
  return true;
}


// Burst keys of the node memory cases: aided= for the Aided flag that its record must carry,
// fails=1 for a burst with exactly one NO_TIMING or NO_SYNC record, hidden=1 for a burst that
// the aided quiet time must keep from being decoded, and dropped=1 for a burst whose DECODED
// record a full ring drops while the memory still learns it
void Env::plan_node_burst(const wr::Directive& directive, const wr::BurstSpec& burst) {
  wr::ExpectedBurst* expected = nullptr;
  for (wr::ExpectedBurst& candidate : scoreboard_.bursts(burst.channel))
    if (candidate.spec.start == burst.start) expected = &candidate;
  if (!expected) return;
  if (directive.has("aided")) expected->aided = static_cast<int>(directive.integer("aided", 0));
  expected->fails = directive.integer("fails", 0) != 0;
  expected->dropped = directive.integer("dropped", 0) != 0;
  expected->hidden = directive.integer("hidden", 0) != 0;
  if (!expected->dropped) return;

  // Learn the update 30 ms after the end of the frame, when the stamp is known. The span of the
  // update starts 10 ms before the end of the frame.
  const int channel = burst.channel;
  const double start = burst.start;
  const double end = wr::BurstGenerator::end_time(burst);
  add_event(end + 0.03, "dropped_update", false, [this, channel, start] {
    for (const wr::ExpectedBurst& candidate : scoreboard_.bursts(channel)) {
      if (candidate.spec.start != start) continue;
      const double stamp = scoreboard_.stamp_of(candidate.stamp_sample);
      const double unit = static_cast<double>(1ULL << WR_NODE_TIME_LSB);
      wr::NodeValue value;
      value.valid = true;
      value.frequency = wr::nco_word(wr::BurstGenerator::carrier_at(candidate.spec, candidate.end));
      value.tolerance_hz = 2.0 + 0.01 * wr::symbol_rate(candidate.spec.rate);
      value.time = wr::node_time(static_cast<uint64_t>(stamp));
      value.time_slack = std::fmod(stamp, unit) < 1.0e6 || std::fmod(stamp, unit) > unit - 1.0e6 ? 1 : 0;
      value.source = format("burst on channel %d at %.6f s, its record dropped", channel, start);
      nodes_.update(clock_time() - 0.04, clock_time(), candidate.spec.frame.node, value);
      cover("node_update_dropped_record");
    }
  });
}

// Aiding on every configured channel, with AID_FREQ at the carrier of the channel's first burst
void Env::plan_aid_all() {
  int channels = 0;
  for (int channel : configured_) {
    wr::ChannelSettings& settings = initial_[channel];
    settings.aid_enable = true;
    settings.aid_range = aid_all_range_;
    settings.aid_threshold = wr::antenna_acts_as(settings.antenna) == wr::kAntennaCombined
                                 ? static_cast<int>(WR_AID_THRESHOLD_COMBINED)
                                 : static_cast<int>(WR_AID_THRESHOLD_SINGLE);
    const auto& bursts = scoreboard_.bursts(channel);
    settings.aid_frequency = bursts.empty() ? 0u : wr::nco_word(bursts.front().spec.carrier_hz);
    ++channels;
  }
  bench_.progress("aiding on %d channels, AID_RANGE %d, AID_FREQ at each channel's first carrier", channels,
                  aid_all_range_);
}

// Run

void Env::run() {
  const auto wall_start = std::chrono::steady_clock::now();

  // Power-up reset from a random state, then the first-cycle checks
  drive();
  for (int i = 0; i < 4; ++i) tick();
  hold_reset(kResetCycles);
  release_reset(true);
  if (registers_) register_test();
  if (byte_offsets_) byte_offset_test();
  configure();

  double next_progress = 0.0;
  uint64_t progress_cycle = cycle_;
  auto progress_wall = std::chrono::steady_clock::now();
  while (bench_.running()) {
    const double now = air();
    while (next_event_ < events_.size() && events_[next_event_].time <= now && bench_.running()) {
      Event& event = events_[next_event_++];
      event.action();
    }
    if (now >= end_time_) break;
    if (now >= next_progress ||
        ((cycle_ & 0xFFFF) == 0 && std::chrono::steady_clock::now() - progress_wall > std::chrono::seconds(20))) {
      const auto wall = std::chrono::steady_clock::now();
      const double seconds = std::chrono::duration<double>(wall - progress_wall).count();
      bench_.progress("air %.3f s: %" PRIu64 " samples, %" PRIu64 " records, %d decoded, %.2f Mcycles/s", now,
                      source_.accepted(), records_, scoreboard_.decoded(),
                      seconds > 0 ? static_cast<double>(cycle_ - progress_cycle) / seconds / 1e6 : 0.0);
      progress_cycle = cycle_;
      progress_wall = wall;
      if (now >= next_progress) next_progress += 0.05;
    }
    tick();
    service();
    if (!state_actions_.empty() && cycle_ >= next_state_poll_) step_state_actions();
  }
  host_service();
  wall_ = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
}

void Env::final_checks() {
  if (!bench_.running()) return;
  const uint32_t overflows = read(WR_OVERFLOWS);
  if (overflows != 0) fail("OVERFLOWS is %u: input samples were dropped", overflows);
  const uint32_t missed = read(WR_MISSED_WINDOWS);
  if (missed != 0 && !missed_allowed_) fail("MISSED_WINDOWS is %u", missed);
  const uint32_t late = read(WR_LATE_RESULTS);
  if (late != 0) fail("LATE_RESULTS is %u: a shared engine missed its fixed frame count", late);
  for (int ring = 0; ring < 4; ++ring) {
    const uint32_t drops = read(ring_register(ring, WR_RING_DROPS));
    if (drops) cover("ring_drops", drops);
    if (!rings_[ring].drops_unknown && drops != rings_[ring].expected_drops)
      fail("ring %d: DROPS is %u, expected %" PRIu64, ring, drops, rings_[ring].expected_drops);
    if (read(ring_register(ring, WR_RING_STATUS)) & WR_RING_STATUS_HALTED) fail("ring %d halted at the end", ring);
  }
  scoreboard_.finish(air(), true);
  node_summary();
  pairing_summary();
  antenna_summary();

  // With one record per interrupt, every ring that wrote records has raised its bit
  irq_seen_ |= read(WR_IRQ_STATUS);
  for (int ring = 0; ring < 4; ++ring)
    if (rings_[ring].coalesce_count <= 1 && rings_[ring].records_since_reset > 0 &&
        (irq_seen_ & WR_IRQ_RING_RECORDS(ring)) == 0)
      fail("ring %d: %" PRIu64 " records since the last reset, but its record bit of IRQ_STATUS was never set", ring,
           rings_[ring].records_since_reset);

  // Input clipping and the AGC of each antenna once its settling has passed
  clip_check(source_.clipped(), source_b_.clipped(), source_.accepted());
  agc_end_check(wr::kAntennaA);
  if (b_used_) agc_end_check(wr::kAntennaB);

  uint64_t bursts = 0;
  for (int channel = 0; channel < wr::kChannels; ++channel) bursts += scoreboard_.bursts(channel).size();
  bench_.progress("summary: %" PRIu64 " bursts, %" PRIu64 " records (%d decoded, %d aborted, %d header-only), %d missed",
                  bursts, records_, scoreboard_.decoded(), scoreboard_.aborted(), scoreboard_.spurious(),
                  scoreboard_.missed());
  bench_.progress("summary: %" PRIu64 " samples in, %" PRIu64 " AXI bursts, %" PRIu64 " error responses, "
                  "at most %d writes outstanding, AW or W stalled on %.0f%% of busy cycles",
                  source_.accepted(), memory_.bursts(), error_responses_, memory_.max_outstanding(),
                  memory_.busy_cycles() ? 100.0 * static_cast<double>(memory_.stall_cycles()) /
                                              static_cast<double>(memory_.busy_cycles())
                                        : 0.0);
  const wr::Accuracy& accuracy = scoreboard_.accuracy();
  if (accuracy.count > 0)
    bench_.progress("accuracy of %d decoded records: frequency error at the end of the frame %.2f Hz RMS, %.2f Hz worst; "
                    "stamp %.4f symbol RMS, %.4f worst",
                    accuracy.count, std::sqrt(accuracy.frequency_square / accuracy.count), accuracy.frequency_worst,
                    std::sqrt(accuracy.stamp_square / accuracy.count), accuracy.stamp_worst);
  if (accuracy.esn0_count > 0)
    bench_.progress("accuracy of %d Es/N0 estimates: %+.2f dB mean, %.2f dB RMS, %.2f dB worst", accuracy.esn0_count,
                    accuracy.esn0_sum / accuracy.esn0_count, std::sqrt(accuracy.esn0_square / accuracy.esn0_count),
                    accuracy.esn0_worst);
  if (scoreboard_.other_signals_worst_db() > 0.005)
    bench_.progress("other signals in a burst's band lower its true Es/N0 by at most %.2f dB (channel %d, antenna %c)",
                    scoreboard_.other_signals_worst_db(), scoreboard_.other_signals_channel(),
                    scoreboard_.other_signals_antenna() == wr::kAntennaA ? 'A' : 'B');
  if (accuracy.strong_count > 0)
    bench_.progress("Es/N0 of %d bursts above 20 dB: lowest %.2f dB, %d at full scale, worst %.2f dB from the true "
                    "value or full scale (tolerance 1.5 dB)",
                    accuracy.strong_count, accuracy.strong_lowest, accuracy.strong_saturated, accuracy.strong_worst);
  report_rates();
  if (scoreboard_.decoded_after_reset() > 0)
    cover("decoded_after_reset_from_rest", static_cast<uint64_t>(scoreboard_.decoded_after_reset()));
  if (scoreboard_.decoded_after_abort() > 0)
    cover("decoded_after_abort_from_rest", static_cast<uint64_t>(scoreboard_.decoded_after_abort()));
  cover("axi_writes_outstanding_max", static_cast<uint64_t>(memory_.max_outstanding()));
  cover("axi_error_responses", error_responses_);
  for (const auto& [name, count] : covers_) bench_.progress("cover %s %" PRIu64, name.c_str(), count);

  // Check the cover points that the case names, which the reference run of an isolation case need not hit
  for (const wr::Directive* directive : reference_ ? std::vector<const wr::Directive*>{} : file_.all("expect_cover"))
    for (const std::string& point : directive->words) {
      auto found = covers_.find(point);
      if (found == covers_.end() || found->second == 0)
        fail("%s line %d: cover point %s was not hit", file_.path().c_str(), directive->line, point.c_str());
    }
  global_summary();
  state_action_summary();
  if (!adoption_latency_.empty()) {
    const double worst = *std::max_element(adoption_latency_.begin(), adoption_latency_.end());
    bench_.progress("summary: %zu adoptions, the slowest %.3f ms after its COMMIT", adoption_latency_.size(), worst * 1e3);
  }
  bench_.progress("summary: %.3f s of air in %" PRIu64 " cycles, %.1f s wall, %.2f Mcycles/s", air(), cycle_, wall_,
                  wall_ > 0 ? static_cast<double>(cycle_) / wall_ / 1e6 : 0.0);
}

// A burst must be sent at the rate that its channel will be set to when it starts,
// because the channel's rate only changes through the case's own commits
bool Env::check_rates() const {
  bool matched = true;
  for (const wr::BurstSpec& burst : generator_.bursts()) {
    int rate = initial_[burst.channel].rate;
    auto changes = planned_rates_.find(burst.channel);
    if (changes != planned_rates_.end())
      for (const auto& [time, changed] : changes->second)
        if (time < burst.start) rate = changed;
    if (burst.rate != rate) {
      bench_.error("%s: burst on channel %d at %.3f s is sent at rate %d, but the channel is set to rate %d then",
                   file_.path().c_str(), burst.channel, burst.start, burst.rate, rate);
      matched = false;
    }
  }
  return matched;
}

// Accuracy of the decoded records for each symbol rate against its own tolerances
void Env::report_rates() const {
  for (int rate = 0; rate < wr::kRates; ++rate) {
    const wr::Accuracy& accuracy = scoreboard_.accuracy(rate);
    if (accuracy.count == 0) continue;
    const double symbols = wr::symbol_rate(rate);
    bench_.progress("accuracy at %g symbols/s, %d decoded: frequency %.2f Hz worst (tolerance %.2f Hz), "
                    "stamp %.4f symbol worst (tolerance 0.125), Es/N0 %.2f dB worst of %d (tolerance 1.5 dB)",
                    symbols, accuracy.count, accuracy.frequency_worst, 2.0 + 0.01 * symbols, accuracy.stamp_worst,
                    accuracy.esn0_worst, accuracy.esn0_count);
  }
}

void Env::write_records(const std::string& path) const {
  std::ofstream file(path);
  for (int channel = 0; channel < wr::kChannels; ++channel)
    for (const wr::Record& record : scoreboard_.records(channel)) file << channel << ' ' << record.serialise() << '\n';
}

// One simulation from a case file; the verdict is the exit status
int simulate(int argc, char** argv, const wr::CaseFile& file, const std::string& name, bool reference,
             std::vector<int>* quiet = nullptr, const std::string& records = "") {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  // Watchdog from the air time, which the stream source ties to the clock
  double air = 0.1;
  if (const wr::Directive* run = file.first("run"))
    air = run->words.empty() ? air : wr::parse_number(run->words[0], nullptr);
  const auto watchdog = static_cast<uint64_t>((air * 1.2 + 0.05) * wr::kClockHz) + 2000000ULL;
  tb::Bench bench(context.get(), name.c_str(), watchdog);
  Env env(context.get(), bench, file, reference);
  if (tb::plusarg(context.get(), "dry_run", 0) != 0) {
    if (env.plan()) env.dry_run();
    return bench.finish();
  }
  if (env.plan()) {
    env.run();
    env.final_checks();
  }
  if (quiet) *quiet = env.quiet_channels();
  if (!records.empty()) env.write_records(records);
  return bench.finish();
}

std::map<int, std::vector<std::string>> load_records(const std::string& path) {
  std::map<int, std::vector<std::string>> records;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    const size_t space = line.find(' ');
    if (space == std::string::npos) continue;
    records[std::stoi(line.substr(0, space))].push_back(line.substr(space + 1));
  }
  return records;
}

}  // namespace

int main(int argc, char** argv) {
  std::string path;
  for (int i = 1; i < argc; ++i)
    if (std::string(argv[i]).rfind("+case=", 0) == 0) path = argv[i] + 6;
  wr::CaseFile file;
  std::string problem;
  if (path.empty() || !file.load(path, problem)) {
    std::printf("%s\nFAIL (no case file)\n", path.empty() ? "no +case= given" : problem.c_str());
    return 1;
  }
  std::string name = path.substr(path.find_last_of('/') + 1);
  name = name.substr(0, name.find('.'));

  bool dry = false;
  for (int i = 1; i < argc; ++i)
    if (std::string(argv[i]) == "+dry_run=1") dry = true;
  if (!file.first("isolation") || dry) return simulate(argc, argv, file, name, false);

  // Isolation: the same stimulus without the commits and aborts runs beside it
  std::printf("%s: reference run without commits and aborts in reference.log\n", name.c_str());
  std::fflush(stdout);
  const pid_t child = fork();
  if (child == 0) {
    if (!std::freopen("reference.log", "w", stdout)) _exit(1);
    _exit(simulate(argc, argv, file, name + "_reference", true, nullptr, "reference.records"));
  }
  std::vector<int> quiet;
  int status = simulate(argc, argv, file, name + "_main", false, &quiet, "main.records");
  int child_status = 1;
  if (child > 0) {
    int raw = 0;
    waitpid(child, &raw, 0);
    child_status = WIFEXITED(raw) ? WEXITSTATUS(raw) : 1;
  }
  std::printf("reference run %s\n", child_status == 0 ? "passed" : "failed (see reference.log)");

  // Records of every quiet channel must be the same bit for bit
  const auto main_records = load_records("main.records");
  const auto reference_records = load_records("reference.records");
  int differences = 0;
  size_t compared = 0;
  for (int channel : quiet) {
    const auto empty = std::vector<std::string>{};
    const auto& a = main_records.count(channel) ? main_records.at(channel) : empty;
    const auto& b = reference_records.count(channel) ? reference_records.at(channel) : empty;
    compared += a.size();
    if (a == b) continue;
    ++differences;
    std::printf("ERROR channel %d: %zu records with commits and aborts, %zu without\n", channel, a.size(), b.size());
    for (size_t i = 0; i < std::max(a.size(), b.size()); ++i) {
      const std::string left = i < a.size() ? a[i] : "(none)";
      const std::string right = i < b.size() ? b[i] : "(none)";
      if (left != right) {
        std::printf("  record %zu\n    with:    %s\n    without: %s\n", i, left.c_str(), right.c_str());
        break;
      }
    }
  }
  std::printf("isolation: %zu quiet channels, %zu records compared, %d channels differ\n", quiet.size(), compared,
              differences);
  if (compared == 0) std::printf("ERROR no records on the quiet channels to compare\n");
  const bool passed = status == 0 && child_status == 0 && differences == 0 && compared > 0;
  std::printf("%s %s\n", passed ? "PASS" : "FAIL", name.c_str());
  return passed ? 0 : 1;
}
