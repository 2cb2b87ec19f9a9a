// Record writer unit test

#include <algorithm>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../../sw/wr_regs.h"
#include "Vtb_dma.h"
#include "tb_util.h"

namespace {

constexpr int kRings = 4;
constexpr int kHeaderBytes = 32;
constexpr int kPayloadOffset = 32;
constexpr int kSlotBytes = 256;
constexpr int kStageDepth = 8;
constexpr int kMaxReadyLow = 24;

// One record as the control unit would send it
struct Record {
  uint32_t id = 0;
  int ring = 0;
  int channel = 0;
  bool discard = false;
  std::vector<uint8_t> header;
  std::vector<uint8_t> payload;
};

// Write-only AXI4 subordinate with stalls and chosen error ranges
class AxiMemory {
 public:
  struct Burst {
    uint64_t address = 0;
    unsigned beats = 0;
    std::vector<uint64_t> data;
    uint64_t ready_at = 0;
  };

  std::map<uint64_t, uint8_t> bytes;
  int stall_percent = 0;
  uint64_t error_low = 1;
  uint64_t error_high = 0;
  unsigned max_outstanding_seen = 0;

  uint8_t byte(uint64_t address) const {
    auto found = bytes.find(address);
    return found == bytes.end() ? 0 : found->second;
  }

  // Drive the ready and response signals before the clock edge
  void drive(Vtb_dma* dut, tb::Bench& bench) {
    dut->m_axi_awready = bench.draw(100) >= uint64_t(stall_percent);
    dut->m_axi_wready = bench.draw(100) >= uint64_t(stall_percent);
    if (!response_valid_ && !complete_.empty() && complete_.front().ready_at <= bench.cycles() &&
        bench.draw(100) >= uint64_t(stall_percent)) {
      Burst& burst = complete_.front();
      response_valid_ = true;
      bool error = burst.address >= error_low && burst.address <= error_high;
      response_ = error ? 2 : 0;
      complete_.pop_front();
    }
    dut->m_axi_bvalid = response_valid_;
    dut->m_axi_bresp = response_;
    dut->m_axi_bid = 0;
  }

  // Sample the handshakes at the clock edge
  void sample(Vtb_dma* dut, tb::Bench& bench) {
    if (dut->m_axi_awvalid && dut->m_axi_awready) {
      bench.expect(dut->m_axi_awsize, 3, "awsize");
      bench.expect(dut->m_axi_awburst, 1, "awburst");
      bench.expect(dut->m_axi_awid, 0, "awid");
      Burst burst;
      burst.address = dut->m_axi_awaddr;
      burst.beats = dut->m_axi_awlen + 1u;
      addresses_.push_back(burst);
    }
    if (dut->m_axi_wvalid && dut->m_axi_wready) {
      bench.expect(dut->m_axi_wstrb, 0xFF, "wstrb");
      data_.push_back({dut->m_axi_wdata, bool(dut->m_axi_wlast)});
    }
    if (dut->m_axi_bvalid && dut->m_axi_bready) {
      response_valid_ = false;
      --outstanding_;
    }
    // Complete a burst once its address and all its data are in
    while (!addresses_.empty() && data_.size() >= addresses_.front().beats) {
      Burst burst = addresses_.front();
      addresses_.pop_front();
      for (unsigned beat = 0; beat < burst.beats; ++beat) {
        auto [word, last] = data_.front();
        data_.pop_front();
        bench.expect(last, beat + 1 == burst.beats, "wlast");
        bool error = burst.address >= error_low && burst.address <= error_high;
        for (int index = 0; index < 8 && !error; ++index) {
          bytes[burst.address + beat * 8 + index] = uint8_t(word >> (8 * index));
        }
      }
      burst.ready_at = bench.cycles() + 1 + bench.draw(6);
      complete_.push_back(burst);
      ++outstanding_;
      max_outstanding_seen = std::max(max_outstanding_seen, outstanding_);
    }
  }

  void reset() {
    addresses_.clear();
    data_.clear();
    complete_.clear();
    response_valid_ = false;
    outstanding_ = 0;
  }

 private:
  std::deque<Burst> addresses_;
  std::deque<std::pair<uint64_t, bool>> data_;
  std::deque<Burst> complete_;
  bool response_valid_ = false;
  unsigned response_ = 0;
  unsigned outstanding_ = 0;
};

// Per-ring host view: settings, consumer and the records expected in order
struct RingHost {
  uint64_t base = 0;
  unsigned size_log2 = 3;
  unsigned consumer = 0;
  unsigned producer_seen = 0;
  bool consume = true;
  std::deque<Record> expected;
  uint64_t written = 0;
  uint64_t skipped = 0;
};

class DmaTest {
 public:
  DmaTest(VerilatedContext* context, const std::string& scenario)
      : context_(context), dut_(new Vtb_dma(context)), bench_(context, scenario.c_str(), 4000000),
        scenario_(scenario) {}

  int run() {
    reset(16);
    if (scenario_ == "dma_basic") {
      basic(false);
    } else if (scenario_ == "dma_discard") {
      basic(true);
    } else if (scenario_ == "dma_stall") {
      stall();
    } else if (scenario_ == "dma_switch") {
      ring_switch();
    } else if (scenario_ == "dma_error") {
      error_response();
    } else if (scenario_ == "dma_coalesce") {
      coalesce();
    } else if (scenario_ == "dma_reset") {
      reset_in_traffic();
    } else if (scenario_ == "dma_fields") {
      antenna_fields();
    } else {
      bench_.error("unknown scenario %s", scenario_.c_str());
    }
    dut_->final();
    return bench_.finish();
  }

 private:
  // Clock once: drive, evaluate, sample
  void cycle() {
    memory_.drive(dut_.get(), bench_);
    drive_source();
    dut_->eval();
    sample_source();
    memory_.sample(dut_.get(), bench_);
    tb::tick(context_, dut_.get());
    unsigned irq = dut_->ring_irq;
    for (int ring = 0; ring < kRings; ++ring) {
      irq_count_[ring] += (irq >> ring) & 1u;
    }
    dut_->ring_apply = 0;
    dut_->ring_restart = 0;
    dut_->claim_valid = 0;
    bench_.step();
    adopt_switches();
    check_producers();
    write_consumers();
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    dut_->record_valid = 0;
    dut_->claim_valid = 0;
    dut_->beat_valid = 0;
    dut_->ring_apply = 0;
    dut_->ring_restart = 0;
    for (int index = 0; index < cycles; ++index) {
      memory_.drive(dut_.get(), bench_);
      dut_->eval();
      if (dut_->m_axi_awvalid || dut_->m_axi_wvalid || dut_->record_ready) {
        bench_.error("valid or ready driven in reset");
      }
      tb::tick(context_, dut_.get());
      bench_.step();
    }
    memory_.reset();
    source_.clear();
    stream_active_ = false;
    record_pending_ = false;
    for (auto& host : hosts_) {
      host.consumer = 0;
      host.producer_seen = 0;
      host.expected.clear();
    }
    write_consumers();
    dut_->rst_n = 1;
  }

  // Program a ring and apply it
  void apply_ring(int ring, uint64_t base, unsigned size_log2, unsigned count = 1,
                  unsigned timeout = 0) {
    auto set_word = [](auto& field, int index, int width, uint64_t value) {
      for (int bit = 0; bit < width; ++bit) {
        int position = index * width + bit;
        uint32_t& word = field[position / 32];
        uint32_t mask = 1u << (position % 32);
        word = ((value >> bit) & 1u) ? (word | mask) : (word & ~mask);
      }
    };
    set_word(dut_->ring_base, ring, 64, base);
    set_word(dut_->ring_coalesce_timeout, ring, 32, timeout);
    uint64_t sizes = dut_->ring_size;
    sizes = (sizes & ~(0xFull << (4 * ring))) | (uint64_t(size_log2) << (4 * ring));
    dut_->ring_size = sizes;
    uint64_t counts = dut_->ring_coalesce_count;
    counts = (counts & ~(0xFFFFull << (16 * ring))) | (uint64_t(count) << (16 * ring));
    dut_->ring_coalesce_count = counts;
    dut_->ring_apply = 1u << ring;
    pending_base_[ring] = base;
    pending_size_[ring] = size_log2;
  }

  template <typename Words>
  uint64_t field(const Words& words, int index, int width) const {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      int position = index * width + bit;
      value |= uint64_t((words[position / 32] >> (position % 32)) & 1u) << bit;
    }
    return value;
  }

  unsigned producer(int ring) const {
    return unsigned((dut_->ring_producer >> (16 * ring)) & 0xFFFF);
  }

  uint32_t drops(int ring) const { return uint32_t(field(dut_->ring_drops, ring, 32)); }

  // Adopt the new ring settings once the writer reports the switch
  void adopt_switches() {
    for (int ring = 0; ring < kRings; ++ring) {
      if ((dut_->ring_switched >> ring) & 1u) {
        hosts_[ring].base = pending_base_[ring];
        hosts_[ring].size_log2 = pending_size_[ring];
        hosts_[ring].consumer = 0;
        hosts_[ring].producer_seen = 0;
        ++switch_count_[ring];
      }
    }
  }

  void write_consumers() {
    uint64_t consumers = 0;
    for (int ring = 0; ring < kRings; ++ring) {
      consumers |= uint64_t(hosts_[ring].consumer & 0xFFFF) << (16 * ring);
    }
    dut_->ring_consumer = consumers;
  }

  // Read every newly produced slot and match it with the expected order
  void check_producers() {
    for (int ring = 0; ring < kRings; ++ring) {
      RingHost& host = hosts_[ring];
      unsigned now = producer(ring);
      while (host.producer_seen != now) {
        unsigned slot = host.producer_seen & ((1u << host.size_log2) - 1);
        uint64_t address = host.base + uint64_t(slot) * kSlotBytes;
        uint32_t id = 0;
        for (int index = 0; index < 4; ++index) {
          id |= uint32_t(memory_.byte(address + 4 + index)) << (8 * index);
        }
        bool found = false;
        while (!host.expected.empty()) {
          Record record = host.expected.front();
          host.expected.pop_front();
          if (record.id == id) {
            found = true;
            check_slot(record, address);
            break;
          }
          ++host.skipped;
        }
        if (!found) {
          bench_.error("ring %d slot %u holds record %u, which was not expected", ring, slot, id);
        }
        ++host.written;
        host.producer_seen = (host.producer_seen + 1) & 0xFFFF;
        if (host.consume) {
          host.consumer = host.producer_seen;
        }
      }
    }
  }

  void check_slot(const Record& record, uint64_t address) {
    for (int index = 0; index < kHeaderBytes; ++index) {
      if (memory_.byte(address + index) != record.header[index]) {
        bench_.error("record %u header byte %d: got 0x%02x, expected 0x%02x", record.id, index,
                     memory_.byte(address + index), record.header[index]);
        return;
      }
    }
    for (size_t index = 0; index < record.payload.size(); ++index) {
      if (memory_.byte(address + kPayloadOffset + index) != record.payload[index]) {
        bench_.error("record %u payload byte %zu differs", record.id, index);
        return;
      }
    }
  }

  // Build a record with a unique id in the sequence field
  Record make_record(int channel, int payload_bytes, bool discard = false) {
    Record record;
    record.id = ++next_id_;
    record.channel = channel;
    record.ring = channel / 8;
    record.discard = discard;
    record.header.resize(kHeaderBytes);
    for (auto& value : record.header) {
      value = uint8_t(bench_.draw(256));
    }
    record.header[0] = 0x01 | (uint8_t(bench_.draw(8)) << 4);
    record.header[1] = uint8_t(channel);
    for (int index = 0; index < 4; ++index) {
      record.header[4 + index] = uint8_t(record.id >> (8 * index));
    }
    record.payload.resize(payload_bytes);
    for (auto& value : record.payload) {
      value = uint8_t(bench_.draw(256));
    }
    return record;
  }

  // Present records one at a time, streaming payloads first
  void drive_source() {
    if (gap_ > 0) {
      --gap_;
    }
    if (!record_pending_ && !stream_active_ && !source_.empty() && gap_ == 0) {
      Record& record = source_.front();
      if (record.payload.empty() && !record.discard) {
        record_pending_ = true;
      } else {
        unsigned free = dut_->payload_free;
        for (int buffer = 0; buffer < 2; ++buffer) {
          if ((free >> buffer) & 1u) {
            dut_->claim_valid = 1;
            dut_->claim_buffer = buffer;
            stream_buffer_ = buffer;
            stream_beat_ = 0;
            stream_active_ = true;
            break;
          }
        }
      }
    }
    dut_->beat_valid = 0;
    if (stream_active_ && !dut_->claim_valid) {
      Record& record = source_.front();
      unsigned beats = (record.payload.size() + 7) / 8;
      uint64_t word = 0;
      for (int index = 0; index < 8; ++index) {
        size_t position = stream_beat_ * 8 + index;
        if (position < record.payload.size()) {
          word |= uint64_t(record.payload[position]) << (8 * index);
        }
      }
      dut_->beat_valid = 1;
      dut_->beat_buffer = stream_buffer_;
      dut_->beat_data = word;
      dut_->beat_last = stream_beat_ + 1 == beats;
    }
    dut_->record_valid = record_pending_;
    if (record_pending_) {
      Record& record = source_.front();
      for (int word = 0; word < 8; ++word) {
        uint32_t value = 0;
        for (int index = 0; index < 4; ++index) {
          value |= uint32_t(record.header[word * 4 + index]) << (8 * index);
        }
        dut_->record_header[word] = value;
      }
      dut_->record_has_payload = !record.payload.empty() && !record.discard;
      dut_->record_discard = record.discard;
      dut_->record_buffer = record_buffer_;
    }
  }

  void sample_source() {
    if (dut_->beat_valid && dut_->beat_ready) {
      Record& record = source_.front();
      unsigned beats = (record.payload.size() + 7) / 8;
      if (++stream_beat_ == beats) {
        stream_active_ = false;
        record_pending_ = true;
        record_buffer_ = stream_buffer_;
      }
    }
    if (record_pending_ && dut_->record_valid && dut_->record_ready) {
      Record record = source_.front();
      source_.pop_front();
      record_pending_ = false;
      gap_ = bench_.draw(2 * mean_gap_ + 1);
      if (!record.discard) {
        hosts_[record.ring].expected.push_back(record);
        ++accepted_[record.ring];
      }
      ready_low_ = 0;
    } else if (dut_->record_valid && !dut_->record_ready) {
      if (++ready_low_ > kMaxReadyLow) {
        bench_.error("record ready low for %d cycles", ready_low_);
        ready_low_ = 0;
      }
    }
  }

  void run_cycles(uint64_t count) {
    for (uint64_t index = 0; index < count && bench_.running(); ++index) {
      cycle();
    }
  }

  // Run until the source and every ring are idle
  void drain(uint64_t limit) {
    for (uint64_t index = 0; index < limit && bench_.running(); ++index) {
      cycle();
      bool idle = source_.empty() && !record_pending_ && !stream_active_;
      for (int ring = 0; ring < kRings && idle; ++ring) {
        idle = !hosts_[ring].consume || hosts_[ring].expected.empty();
      }
      if (idle && index > 200) {
        return;
      }
    }
  }

  void queue_random(int count, bool with_discards, const std::vector<int>& channels) {
    for (int index = 0; index < count; ++index) {
      int channel = channels[bench_.draw(channels.size())];
      int kind = int(bench_.draw(10));
      bool discard = with_discards && kind < 3;
      int bytes = (kind < 5) ? 0 : int(8 + bench_.draw(121));
      if (discard) {
        bytes = int(8 + bench_.draw(121));
      }
      source_.push_back(make_record(channel, bytes, discard));
    }
  }

  void check_accounting(const char* when) {
    for (int ring = 0; ring < kRings; ++ring) {
      RingHost& host = hosts_[ring];
      uint64_t counted = drops(ring) - drops_before_[ring];
      uint64_t lost = host.skipped + (host.consume ? host.expected.size() : 0);
      if (counted != lost) {
        bench_.error("%s: ring %d counts %llu drops, but %llu records are missing", when, ring,
                     (unsigned long long)counted, (unsigned long long)lost);
      }
    }
  }

  void setup_rings(unsigned size_log2) {
    for (int ring = 0; ring < kRings; ++ring) {
      apply_ring(ring, 0x10000000ull * (ring + 1) + 0x40000000ull, size_log2);
    }
    dut_->ring_apply = 0xF;
    cycle();
    run_cycles(20);
    for (int ring = 0; ring < kRings; ++ring) {
      bench_.expect((dut_->ring_applied >> ring) & 1u, 1, "ring applied");
      drops_before_[ring] = drops(ring);
    }
  }

  void basic(bool with_discards) {
    memory_.stall_percent = 25;
    setup_rings(3);
    std::vector<int> channels;
    for (int channel = 0; channel < 32; ++channel) {
      channels.push_back(channel);
    }
    queue_random(400, with_discards, channels);
    bench_.progress("%zu records queued", source_.size());
    drain(400000);
    check_accounting("end");
    for (int ring = 0; ring < kRings; ++ring) {
      bench_.expect(drops(ring), 0, "drops with the host keeping up");
      bench_.expect(hosts_[ring].expected.size(), 0, "records left unwritten");
      bench_.progress("ring %d: %llu written", ring, (unsigned long long)hosts_[ring].written);
    }
    bench_.expect(dut_->payload_free, 3, "payload buffers free at the end");
    bench_.progress("at most %u writes outstanding", memory_.max_outstanding_seen);
    if (memory_.max_outstanding_seen > 4) {
      bench_.error("more than four writes outstanding");
    }
  }

  // Records with every ANTENNA code and B share go to their channel's ring, header bytes unchanged
  void antenna_fields() {
    memory_.stall_percent = 25;
    setup_rings(3);
    for (int antenna = 0; antenna < 4; ++antenna) {
      for (int channel = 0; channel < 32; channel += 3) {
        Record record = make_record(channel, (channel % 2) ? int(8 + bench_.draw(121)) : 0);
        uint8_t b_share = uint8_t((antenna * 85 + channel) & 0xFF);
        record.header[1] = uint8_t(channel | (antenna << 5));
        record.header[16 + 6] = b_share;
        uint64_t word0 = 0;
        uint64_t word2 = 0;
        for (int index = 0; index < 8; ++index) {
          word0 |= uint64_t(record.header[index]) << (8 * index);
          word2 |= uint64_t(record.header[16 + index]) << (8 * index);
        }
        bench_.expect((word0 & WR_REC_ANTENNA_MASK) >> WR_REC_ANTENNA_SHIFT, uint64_t(antenna),
                      "ANTENNA field of the record");
        bench_.expect((word0 >> WR_REC_CHANNEL_SHIFT) & 0x1F, uint64_t(channel), "channel field");
        bench_.expect((word2 & WR_REC_B_SHARE_MASK) >> WR_REC_B_SHARE_SHIFT, b_share, "B share field");
        source_.push_back(record);
      }
    }
    bench_.progress("%zu records queued", source_.size());
    drain(200000);
    check_accounting("end");
    for (int ring = 0; ring < kRings; ++ring) {
      bench_.expect(drops(ring), 0, "drops with the host keeping up");
      bench_.expect(hosts_[ring].expected.size(), 0, "records left unwritten");
      bench_.progress("ring %d: %llu written", ring, (unsigned long long)hosts_[ring].written);
    }
  }

  void stall() {
    memory_.stall_percent = 50;
    setup_rings(3);
    hosts_[0].consume = false;
    mean_gap_ = 20;
    std::vector<int> channels = {0, 3, 7, 9, 17, 30};
    queue_random(300, false, channels);
    run_cycles(300000);
    unsigned written = producer(0);
    bench_.progress("ring 0 held full: %u written, %u dropped, %u accepted", written, drops(0),
                    accepted_[0]);
    bench_.expect(written, 8, "ring 0 fills its 8 slots");
    bench_.expect(uint64_t(drops(0)) + written + kStageDepth, accepted_[0],
                  "ring 0 drops all that neither the ring nor its staging holds");
    for (int ring = 1; ring < kRings; ++ring) {
      bench_.expect(drops(ring), 0, "other rings unaffected");
    }
    hosts_[0].consume = true;
    hosts_[0].consumer = hosts_[0].producer_seen;
    drain(100000);
    check_accounting("after release");
    bench_.expect(hosts_[0].written, 8 + kStageDepth, "staged records written after release");
  }

  void ring_switch() {
    memory_.stall_percent = 30;
    setup_rings(2);
    std::vector<int> channels = {8, 9, 12, 15};
    queue_random(80, false, channels);
    run_cycles(20000);
    unsigned before = producer(1);
    unsigned switches = switch_count_[1];
    apply_ring(1, 0x100000000ull, 4);
    bench_.progress("moving ring 1 above 4 GB after %u records", before);
    queue_random(80, false, channels);
    uint64_t waited = 0;
    while (switch_count_[1] == switches && bench_.running() && waited++ < 100000) {
      cycle();
    }
    bench_.expect(switch_count_[1], switches + 1, "ring 1 switched");
    unsigned last = unsigned((dut_->ring_last_producer >> 16) & 0xFFFF);
    bench_.progress("switched: last producer %u", last);
    bench_.expect(last, hosts_[1].written, "last producer is the old ring's final index");
    drain(300000);
    check_accounting("end");
    bench_.expect(hosts_[1].expected.size(), 0, "records left unwritten");
    bench_.expect(drops(1), 0, "no drops across the switch");
  }

  void error_response() {
    memory_.stall_percent = 20;
    setup_rings(3);
    uint64_t ring2 = 0x10000000ull * 3 + 0x40000000ull;
    std::vector<int> channels = {16, 18, 22, 2, 26};
    queue_random(60, false, channels);
    run_cycles(30000);
    unsigned good = producer(2);
    memory_.error_low = ring2;
    memory_.error_high = ring2 + 8 * kSlotBytes - 1;
    queue_random(60, false, channels);
    run_cycles(60000);
    bench_.expect((dut_->ring_halted >> 2) & 1u, 1, "ring 2 halted");
    bench_.expect((dut_->ring_error_response >> 4) & 3u, 2, "error response logged");
    uint64_t error_address = field(dut_->ring_error_address, 2, 64);
    bench_.progress("ring 2 halted after %u records at 0x%llx, %u drops", producer(2) - good,
                    (unsigned long long)error_address, drops(2));
    if (error_address < memory_.error_low || error_address > memory_.error_high) {
      bench_.error("error address outside the failing range");
    }
    for (int ring : {0, 3}) {
      bench_.expect(drops(ring), 0, "other rings unaffected");
    }

    // Count the halted ring's losses before forgetting them
    check_accounting("while halted");
    memory_.error_low = 1;
    memory_.error_high = 0;
    hosts_[2].expected.clear();
    drops_before_[2] = drops(2);
    hosts_[2].skipped = 0;
    dut_->ring_restart = 1u << 2;
    cycle();
    queue_random(40, false, channels);
    drain(300000);
    bench_.expect((dut_->ring_halted >> 2) & 1u, 0, "ring 2 restarted");
    check_accounting("after restart");

    // Fill ring 2 and its staging, then fail the next write so that the staged records are flushed
    hosts_[2].consume = false;
    queue_random(30, false, {16, 18, 22});
    run_cycles(30000);
    unsigned full = producer(2);
    bench_.progress("ring 2 held full at producer %u, %u accepted, %u drops", full, accepted_[2],
                    drops(2));
    memory_.error_low = ring2;
    memory_.error_high = ring2 + 8 * kSlotBytes - 1;
    hosts_[2].consume = true;
    hosts_[2].consumer = hosts_[2].producer_seen;
    run_cycles(20000);
    bench_.expect((dut_->ring_halted >> 2) & 1u, 1, "ring 2 halted with records staged");
    bench_.expect(producer(2), full, "no record written after the failure");
    bench_.progress("ring 2 halted again, %u drops", drops(2));
    check_accounting("after flushing the staged records");
  }

  void coalesce() {
    memory_.stall_percent = 10;
    setup_rings(4);
    apply_ring(3, 0x70000000ull, 4, 4, 0);
    run_cycles(50);
    irq_count_[3] = 0;
    std::vector<int> channels = {24, 25};
    queue_random(20, false, channels);
    drain(200000);
    bench_.expect(irq_count_[3], 5, "one interrupt per four records");
    apply_ring(3, 0x78000000ull, 4, 100, 500);
    run_cycles(50);
    irq_count_[3] = 0;
    queue_random(1, false, channels);
    run_cycles(2000);
    bench_.expect(irq_count_[3], 1, "timeout interrupt for a single record");
  }

  void reset_in_traffic() {
    memory_.stall_percent = 30;
    setup_rings(3);
    std::vector<int> channels = {1, 10, 20, 31};
    queue_random(100, false, channels);
    run_cycles(5000);
    bench_.progress("reset with traffic in flight");
    reset(16);
    dut_->eval();
    bench_.expect(dut_->record_ready, 1, "record ready in the first cycle after reset");
    bench_.expect(dut_->ring_applied, 0, "rings unapplied after reset");
    for (int ring = 0; ring < kRings; ++ring) {
      hosts_[ring].skipped = 0;
      hosts_[ring].written = 0;
    }
    setup_rings(3);
    queue_random(100, false, channels);
    drain(300000);
    check_accounting("after reset");
    for (int ring = 0; ring < kRings; ++ring) {
      bench_.expect(hosts_[ring].expected.size(), 0, "records left unwritten");
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_dma> dut_;
  tb::Bench bench_;
  std::string scenario_;
  AxiMemory memory_;
  RingHost hosts_[kRings];
  std::deque<Record> source_;
  uint32_t next_id_ = 0;
  bool record_pending_ = false;
  bool stream_active_ = false;
  unsigned stream_buffer_ = 0;
  unsigned stream_beat_ = 0;
  unsigned record_buffer_ = 0;
  int ready_low_ = 0;
  uint64_t gap_ = 0;
  uint64_t mean_gap_ = 100;
  unsigned accepted_[kRings] = {};
  uint64_t irq_count_[kRings] = {};
  unsigned switch_count_[kRings] = {};
  uint64_t drops_before_[kRings] = {};
  uint64_t pending_base_[kRings] = {};
  unsigned pending_size_[kRings] = {};
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* match = context->commandArgsPlusMatch("scenario=");
  std::string scenario = (match && *match) ? std::string(match + 10) : "dma_basic";
  DmaTest test(context.get(), scenario);
  return test.run();
}
