// Bus models for the top-level testbench

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "wr_burst.h"
#include "wr_rng.h"

namespace wr {

// AXI4-Stream source at 1.024 MS/s with jitter
class StreamSource {
 public:
  static constexpr double kCyclesPerSample = 78.125;

  StreamSource(BurstGenerator& generator, uint64_t seed, int jitter)
      : generator_(generator), rng_(seed), jitter_(jitter) {}

  void reseed(uint64_t seed, int jitter) {
    rng_.reseed(seed);
    jitter_ = jitter;
  }

  // Present the next sample in the coming cycle, whatever its schedule
  void present_now() { force_ = true; }

  // Set the air time of the first sample to the given cycle
  void start(uint64_t cycle) {
    origin_ = cycle;
    started_ = true;
  }

  // Drive for the coming edge
  void drive(uint64_t cycle, bool in_reset, uint8_t& tvalid, uint32_t& tdata);

  // See the handshake at the edge; true when a sample was accepted
  bool observe(uint64_t cycle, bool tvalid, bool tready);

  // Samples missed while the block is in reset are dropped, as a radio would
  void set_drop_in_reset(bool drop) { drop_in_reset_ = drop; }

  // Move every later sample by this many cycles; a negative shift sends them early
  void set_shift(int64_t cycles) { shift_ = cycles; }

  // Drop every sample that falls due while muted, as a link that is down would
  void set_muted(bool muted) { muted_ = muted; }

  // Leave at least this many cycles between transfers, also when catching up
  void set_min_gap(uint64_t cycles) { min_gap_ = cycles; }

  bool muted() const { return muted_; }
  uint64_t last_index() const { return index_ == 0 ? 0 : index_ - 1; }

  uint64_t accepted() const { return accepted_; }
  uint64_t dropped() const { return dropped_; }
  uint64_t clipped() const { return clipped_; }  // clipped samples offered on the port
  double air_time() const { return generator_.time(); }
  bool has_pending() const { return pending_; }

  // Cycle at which a sample index was accepted, 0 if unknown
  uint64_t accept_cycle(uint64_t index) const {
    return index < accept_cycles_.size() ? accept_cycles_[index] : 0;
  }

  static uint32_t pack(const Sample& sample) {
    return (static_cast<uint32_t>(static_cast<uint16_t>(sample.q)) << 16) |
           static_cast<uint16_t>(sample.i);
  }

 private:
  uint64_t due(uint64_t index) const;

  BurstGenerator& generator_;
  Rng rng_;
  int jitter_ = 0;
  uint64_t origin_ = 0;
  bool started_ = false;
  bool pending_ = false;
  bool force_ = false;
  bool drop_in_reset_ = true;
  bool muted_ = false;
  int64_t shift_ = 0;
  uint64_t min_gap_ = 0;
  uint64_t index_ = 0;
  uint32_t data_ = 0;
  uint64_t accepted_ = 0;
  uint64_t dropped_ = 0;
  uint64_t clipped_ = 0;
  uint64_t last_accept_ = 0;
  int64_t jitter_now_ = 0;
  std::vector<uint64_t> accept_cycles_;
};

// APB4 requester
struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  uint64_t wait_states = 0;
  uint64_t done_cycle = 0;
};

struct ApbPins {
  uint8_t psel = 0;
  uint8_t penable = 0;
  uint8_t pwrite = 0;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

class ApbDriver {
 public:
  struct Request {
    bool write = false;
    uint16_t address = 0;
    uint32_t data = 0;
    uint8_t strobes = 0xF;
    ApbResult* result = nullptr;
    bool* done = nullptr;
  };

  void push(const Request& request) { queue_.push_back(request); }
  bool idle() const { return queue_.empty() && phase_ == Phase::kIdle; }
  void reset() {
    queue_.clear();
    phase_ = Phase::kIdle;
  }

  void drive(ApbPins& pins);
  void observe(uint64_t cycle, bool pready, uint32_t prdata, bool pslverr);

 private:
  enum class Phase { kIdle, kSetup, kAccess };
  std::deque<Request> queue_;
  Phase phase_ = Phase::kIdle;
  uint64_t waits_ = 0;
};

// AXI4 write memory with random stalls and error responses
struct AxiOut {
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awlock = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  uint8_t awqos = 0;
  uint8_t awregion = 0;
  uint8_t awvalid = 0;
  uint64_t wdata = 0;
  uint8_t wstrb = 0;
  uint8_t wlast = 0;
  uint8_t wvalid = 0;
  uint8_t bready = 0;
};

struct AxiIn {
  uint8_t awready = 0;
  uint8_t wready = 0;
  uint8_t bvalid = 0;
  uint8_t bresp = 0;
  uint8_t bid = 0;
};

struct AxiBurst {
  uint64_t address = 0;
  std::vector<uint64_t> beats;
  uint8_t response = 0;
  uint64_t aw_cycle = 0;
  uint64_t data_cycle = 0;
  uint64_t response_cycle = 0;
};

class AxiMemory {
 public:
  struct ErrorRange {
    uint64_t low = 0;
    uint64_t high = 0;
    uint8_t response = 2;
    bool active = true;
  };

  explicit AxiMemory(uint64_t seed) : rng_(seed) {}
  void reseed(uint64_t seed) { rng_.reseed(seed); }

  void set_stall(double probability) { stall_ = probability; }
  void add_error(const ErrorRange& range) { errors_.push_back(range); }
  std::vector<ErrorRange>& errors() { return errors_; }

  // Drop every transfer in flight, for a reset of the block
  void reset();

  void drive(AxiIn& pins);
  // Outputs are only checked in reset once the reset has had an edge
  void observe(uint64_t cycle, bool in_reset, bool check_reset, const AxiOut& pins);

  // Called when a burst has all its data (data_cycle) and when its response went out
  std::function<void(const AxiBurst&)> on_data;
  std::function<void(const AxiBurst&)> on_response;
  std::function<void(const std::string&)> on_error;

  uint64_t read(uint64_t address) const {
    auto it = words_.find(address >> 3);
    return it == words_.end() ? kPoison : it->second;
  }
  bool written(uint64_t address) const { return words_.count(address >> 3) != 0; }
  void poison(uint64_t address, size_t bytes);

  uint64_t bursts() const { return bursts_; }
  uint64_t beats() const { return beats_; }
  int max_outstanding() const { return max_outstanding_; }
  uint64_t stall_cycles() const { return stall_cycles_; }
  uint64_t busy_cycles() const { return busy_cycles_; }

  static constexpr uint64_t kPoison = 0xDEADBEEFDEADBEEFULL;

 private:
  struct Address {
    uint64_t address;
    uint8_t length;
    uint64_t cycle;
  };

  void fail(const std::string& text) {
    if (on_error) on_error(text);
  }
  void complete_bursts(uint64_t cycle);

  Rng rng_;
  double stall_ = 0.0;
  std::vector<ErrorRange> errors_;
  std::unordered_map<uint64_t, uint64_t> words_;
  std::deque<Address> addresses_;
  std::deque<uint64_t> data_;
  std::deque<uint64_t> data_last_;
  std::deque<AxiBurst> responses_;
  uint8_t awready_ = 0;
  uint8_t wready_ = 0;
  bool bvalid_ = false;
  int outstanding_ = 0;
  int max_outstanding_ = 0;
  uint64_t bursts_ = 0;
  uint64_t beats_ = 0;
  uint64_t stall_cycles_ = 0;
  uint64_t busy_cycles_ = 0;
  AxiOut last_{};
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
};

}  // namespace wr
