// Bus models for the top-level testbench

#include "wr_bfm.h"

#include <cmath>
#include <cstdio>

namespace wr {

// Stream source

uint64_t StreamSource::due(uint64_t index) const {
  const auto nominal = static_cast<int64_t>(std::floor(static_cast<double>(index) * kCyclesPerSample));
  const int64_t cycle = static_cast<int64_t>(origin_) + nominal + jitter_now_ + shift_;
  return cycle < 0 ? 0 : static_cast<uint64_t>(cycle);
}

void StreamSource::drive(uint64_t cycle, bool in_reset, uint8_t& tvalid, uint32_t& tdata) {
  tvalid = 0;
  if (!started_) return;

  // Let the air time run on through a reset or a muted link
  if ((in_reset && drop_in_reset_) || muted_) {
    if (pending_) {
      pending_ = false;
      ++index_;
      ++dropped_;
      jitter_now_ = rng_.range(-jitter_, jitter_);
    }
    while (due(index_) <= cycle) {
      generator_.next();
      ++index_;
      ++dropped_;
      jitter_now_ = rng_.range(-jitter_, jitter_);
    }
    return;
  }

  const bool spaced = accepted_ == 0 || cycle >= last_accept_ + min_gap_;
  if (!pending_ && (force_ || (cycle >= due(index_) && spaced))) {
    const uint64_t clipped = generator_.clipped();
    data_ = pack(generator_.next());
    if (generator_.clipped() != clipped) ++clipped_;
    pending_ = true;
    force_ = false;
  }
  tvalid = pending_ ? 1 : 0;
  tdata = data_;
}

bool StreamSource::observe(uint64_t cycle, bool tvalid, bool tready) {
  if (!(pending_ && tvalid && tready)) return false;
  if (accept_cycles_.size() <= index_) accept_cycles_.resize(index_ + 1, 0);
  accept_cycles_[index_] = cycle;
  last_accept_ = cycle;
  ++index_;
  ++accepted_;
  pending_ = false;
  jitter_now_ = rng_.range(-jitter_, jitter_);
  return true;
}

// APB requester

void ApbDriver::drive(ApbPins& pins) {
  switch (phase_) {
    case Phase::kSetup:
      pins.penable = 1;
      phase_ = Phase::kAccess;
      return;
    case Phase::kAccess:
      return;
    case Phase::kIdle:
      break;
  }
  if (queue_.empty()) {
    pins.psel = 0;
    pins.penable = 0;
    return;
  }
  const Request& request = queue_.front();
  pins.psel = 1;
  pins.penable = 0;
  pins.pwrite = request.write ? 1 : 0;
  pins.paddr = request.address;
  pins.pwdata = request.write ? request.data : 0;
  pins.pstrb = request.write ? request.strobes : 0;
  pins.pprot = 0;
  waits_ = 0;
  phase_ = Phase::kSetup;
}

void ApbDriver::observe(uint64_t cycle, bool pready, uint32_t prdata, bool pslverr) {
  if (phase_ != Phase::kAccess) return;
  if (!pready) {
    ++waits_;
    return;
  }
  const Request request = queue_.front();
  queue_.pop_front();
  if (request.result) {
    request.result->data = request.write ? 0 : prdata;
    request.result->error = pslverr;
    request.result->wait_states = waits_;
    request.result->done_cycle = cycle;
  }
  if (request.done) *request.done = true;
  phase_ = Phase::kIdle;
}

// AXI write memory

void AxiMemory::reset() {
  addresses_.clear();
  data_.clear();
  data_last_.clear();
  responses_.clear();
  bvalid_ = false;
  outstanding_ = 0;
  aw_waiting_ = false;
  w_waiting_ = false;
}

void AxiMemory::poison(uint64_t address, size_t bytes) {
  for (uint64_t word = address >> 3; word < (address + bytes + 7) >> 3; ++word) words_.erase(word);
}

void AxiMemory::drive(AxiIn& pins) {
  awready_ = rng_.chance(stall_) ? 0 : 1;
  wready_ = rng_.chance(stall_) ? 0 : 1;
  pins.awready = awready_;
  pins.wready = wready_;
  pins.bvalid = bvalid_ ? 1 : 0;
  pins.bresp = bvalid_ ? responses_.front().response : 0;
  pins.bid = 0;
}

void AxiMemory::observe(uint64_t cycle, bool in_reset, bool check_reset, const AxiOut& pins) {
  if (in_reset) {
    if (check_reset && (pins.awvalid || pins.wvalid || pins.bready))
      fail("AXI valid or BREADY driven during reset");
    last_ = pins;
    aw_waiting_ = w_waiting_ = false;
    return;
  }

  // Valid must hold, with stable payload, until ready
  if (aw_waiting_ && (!pins.awvalid || pins.awaddr != last_.awaddr || pins.awlen != last_.awlen))
    fail("AWVALID dropped or AW changed before AWREADY");
  if (w_waiting_ && (!pins.wvalid || pins.wdata != last_.wdata || pins.wlast != last_.wlast))
    fail("WVALID dropped or W changed before WREADY");
  if (pins.awvalid || pins.wvalid) {
    ++busy_cycles_;
    if ((pins.awvalid && !awready_) || (pins.wvalid && !wready_)) ++stall_cycles_;
  }

  // Write address
  if (pins.awvalid && awready_) {
    char text[160];
    if (pins.awid != 0 || pins.awsize != 3 || pins.awburst != 1 || pins.awlock || pins.awcache ||
        pins.awprot || pins.awqos || pins.awregion) {
      std::snprintf(text, sizeof text, "AW attributes at 0x%llx: id %u size %u burst %u", 
                    static_cast<unsigned long long>(pins.awaddr), pins.awid, pins.awsize, pins.awburst);
      fail(text);
    }
    if ((pins.awaddr & 7) != 0 || (pins.awaddr & 0xFF) + 8ULL * (pins.awlen + 1ULL) > 256) {
      std::snprintf(text, sizeof text, "AW at 0x%llx with %u beats crosses a 256-byte slot",
                    static_cast<unsigned long long>(pins.awaddr), pins.awlen + 1u);
      fail(text);
    }
    addresses_.push_back({pins.awaddr, pins.awlen, cycle});
    ++outstanding_;
    if (outstanding_ > max_outstanding_) max_outstanding_ = outstanding_;
    if (outstanding_ > 4) fail("more than four writes outstanding");
  }

  // Write data
  if (pins.wvalid && wready_) {
    if (pins.wstrb != 0xFF) fail("WSTRB not all ones");
    data_.push_back(pins.wdata);
    data_last_.push_back(pins.wlast);
    ++beats_;
  }

  // Write response
  if (bvalid_ && pins.bready) {
    AxiBurst burst = responses_.front();
    responses_.pop_front();
    bvalid_ = false;
    --outstanding_;
    burst.response_cycle = cycle;
    if (on_response) on_response(burst);
  }

  aw_waiting_ = pins.awvalid && !awready_;
  w_waiting_ = pins.wvalid && !wready_;
  last_ = pins;
  complete_bursts(cycle);

  // Offer the next response after a short random latency
  if (!bvalid_ && !responses_.empty() && responses_.front().response_cycle <= cycle &&
      !rng_.chance(stall_))
    bvalid_ = true;
}

void AxiMemory::complete_bursts(uint64_t cycle) {
  while (!addresses_.empty() && data_.size() >= addresses_.front().length + 1u) {
    const Address address = addresses_.front();
    addresses_.pop_front();
    AxiBurst burst;
    burst.address = address.address;
    burst.aw_cycle = address.cycle;
    burst.data_cycle = cycle;
    for (unsigned beat = 0; beat <= address.length; ++beat) {
      const bool last = data_last_.front() != 0;
      if (last != (beat == address.length)) {
        char text[120];
        std::snprintf(text, sizeof text, "WLAST on beat %u of a %u-beat burst at 0x%llx", beat,
                      address.length + 1u, static_cast<unsigned long long>(address.address));
        fail(text);
      }
      burst.beats.push_back(data_.front());
      data_.pop_front();
      data_last_.pop_front();
    }
    for (const ErrorRange& range : errors_)
      if (range.active && burst.address >= range.low && burst.address < range.high)
        burst.response = range.response;
    if (burst.response == 0)
      for (size_t beat = 0; beat < burst.beats.size(); ++beat)
        words_[(burst.address >> 3) + beat] = burst.beats[beat];
    ++bursts_;
    if (on_data) on_data(burst);
    burst.response_cycle = cycle + 1 + static_cast<uint64_t>(rng_.range(0, 6));
    responses_.push_back(burst);
  }
}

}  // namespace wr
