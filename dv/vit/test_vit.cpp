// wr_vit unit test

#include <array>
#include <cinttypes>
#include <cmath>
#include <deque>
#include <limits>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_vit.h"
#include "tb_util.h"
#include "verilated.h"
#include "vit_model.h"
#include "wr_air.h"
#include "wr_rng.h"

namespace {

constexpr int kEvHeader = 8;
constexpr int kEvDecodeDone = 9;
constexpr int kChannels = 32;
constexpr int kBuffers = 2;
constexpr uint64_t kFrameBudget = 8000;
constexpr double kClean = std::numeric_limits<double>::infinity();

struct Job {
  int channel = 0;
  int epoch = 0;
  bool is_frame = false;
  int steps = 0;
  int frame = 0;
};

struct Event {
  int code = 0;
  int channel = 0;
  int epoch = 0;
  int frame = 0;
  uint64_t data = 0;
  uint32_t aux = 0;
  uint64_t cycle = 0;
  std::vector<uint64_t> beats;
  bool last_seen = false;
};

// What the reference decoder expects from one job
struct Expected {
  Job job;
  uint16_t header = 0;
  bool crc_good = false;
  std::vector<uint8_t> payload;
};

// A frame prepared in a channel's soft buffer
struct Prepared {
  std::vector<uint32_t> words;
  Expected header_result;
  Expected frame_result;
  int length = 0;
  bool models_agree = true;
};

class VitBench {
 public:
  VitBench(VerilatedContext* context, tb::Bench& bench)
      : context_(context), bench_(bench), rng_(bench.seed()), flow_(bench.seed() + 1000) {
    top_ = std::make_unique<Vtb_vit>(context);
    buffers_.assign(kChannels, std::vector<uint32_t>(vitref::kBufferWords, 0));
    known_epoch_.assign(kChannels, 0);
  }

  ~VitBench() { top_->final(); }

  Vtb_vit* top() { return top_.get(); }
  wr::Rng& rng() { return rng_; }

  // Flow control knobs
  double event_ready_chance = 1.0;
  double beat_ready_chance = 1.0;
  int free_delay_max = 0;
  bool hold_free = false;

  // Observations
  std::deque<Event> events;
  std::vector<int> releases;
  uint8_t free_bits = 3;
  uint64_t claims = 0;
  bool gate_seen_high = false;
  bool gate_seen_low = false;
  uint64_t read_count = 0;

  // Hold reset for a number of cycles, checking that no port accepts or sends
  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      clock();
      if (top_->job_ready) bench_.error("job_ready high in reset");
      if (top_->event_valid) bench_.error("event_valid high in reset");
      if (top_->beat_valid) bench_.error("beat_valid high in reset");
      if (top_->claim_valid) bench_.error("claim_valid high in reset");
      if (!top_->gate_enable) bench_.error("engine clock gated in reset");
    }
    top_->rst_n = 1;
    jobs_.clear();
    taps_.clear();
    pipe_ = {};
    beats_ = {};
    beat_open_ = {false, false};
    pending_free_.clear();
    free_bits = 3;
  }

  void post(const Job& job) { jobs_.push_back(job); }
  size_t pending_jobs() const { return jobs_.size(); }

  void tap(int channel, int epoch) { taps_.push_back({channel, epoch}); }
  size_t pending_taps() const { return taps_.size(); }

  void fill(int channel, const std::vector<uint32_t>& words) {
    buffers_[static_cast<size_t>(channel)] = words;
  }

  // Return a buffer to the free set after a random delay, as a commit would
  void commit(int buffer) {
    const uint64_t delay = free_delay_max ? static_cast<uint64_t>(flow_.range(0, free_delay_max)) : 0;
    pending_free_.push_back({bench_.cycles() + delay, buffer});
  }

  // One clock, with every port model
  void clock() {
    // Drive this cycle's inputs
    top_->tap_valid = !taps_.empty();
    if (!taps_.empty()) {
      top_->tap_channel = static_cast<uint8_t>(taps_.front().first);
      top_->tap_epoch = static_cast<uint16_t>(taps_.front().second);
    }
    top_->job_valid = !jobs_.empty();
    if (!jobs_.empty()) {
      const Job& job = jobs_.front();
      top_->job_channel = static_cast<uint8_t>(job.channel);
      top_->job_epoch = static_cast<uint16_t>(job.epoch);
      top_->job_is_frame = job.is_frame;
      top_->job_steps = static_cast<uint16_t>(job.steps);
      top_->job_frame = static_cast<uint16_t>(job.frame);
    }
    top_->rd_valid = pipe_[1].valid;
    top_->rd_data = pipe_[1].data;
    for (auto it = pending_free_.begin(); it != pending_free_.end();) {
      if (!hold_free && bench_.cycles() >= it->first) {
        free_bits = static_cast<uint8_t>(free_bits | (1u << it->second));
        it = pending_free_.erase(it);
      } else {
        ++it;
      }
    }
    top_->free = free_bits;
    top_->beat_ready = flow_.chance(beat_ready_chance);
    top_->event_ready = flow_.chance(event_ready_chance);

    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    // Sample the handshakes of the coming edge
    const bool in_reset = !top_->rst_n;
    if (top_->gate_enable) gate_seen_high = true; else gate_seen_low = true;
    if (!in_reset) {
      if (top_->tap_valid) taps_.pop_front();
      if (top_->job_valid && top_->job_ready) jobs_.pop_front();
    }
    Read read{};
    if (top_->rd_en && !in_reset) {
      ++read_count;
      if (top_->rd_word >= vitref::kBufferWords) {
        bench_.error("read of word %d past the buffer", top_->rd_word);
      } else {
        read.valid = true;
        read.data = buffers_[top_->rd_channel][top_->rd_word];
      }
    }
    if (!in_reset && top_->release_valid) releases.push_back(top_->release_channel);
    if (!in_reset && top_->claim_valid) {
      const int buffer = top_->claim_buffer;
      if (!((free_bits >> buffer) & 1u)) bench_.error("claim of busy buffer %d", buffer);
      free_bits = static_cast<uint8_t>(free_bits & ~(1u << buffer));
      beats_[static_cast<size_t>(buffer)].clear();
      last_seen_[static_cast<size_t>(buffer)] = false;
      beat_open_[static_cast<size_t>(buffer)] = true;
      ++claims;
    }
    if (!in_reset && top_->beat_valid && top_->beat_ready) {
      const int buffer = top_->beat_buffer;
      if (!beat_open_[static_cast<size_t>(buffer)]) bench_.error("beat to unclaimed buffer %d", buffer);
      if (last_seen_[static_cast<size_t>(buffer)]) bench_.error("beat after the last beat");
      beats_[static_cast<size_t>(buffer)].push_back(top_->beat_data);
      if (top_->beat_last) last_seen_[static_cast<size_t>(buffer)] = true;
    }
    if (!in_reset && top_->event_valid && top_->event_ready) {
      Event event;
      event.code = top_->event_code;
      event.channel = top_->event_channel;
      event.epoch = top_->event_epoch;
      event.frame = top_->event_frame;
      event.data = top_->event_data;
      event.aux = top_->event_aux;
      event.cycle = bench_.cycles();
      if (event.code == kEvDecodeDone) {
        const size_t buffer = event.aux >> 2 & 1u;
        beat_open_[buffer] = false;
        event.beats = beats_[buffer];
        event.last_seen = last_seen_[buffer];
        commit(static_cast<int>(buffer));
      }
      events.push_back(event);
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    pipe_[1] = pipe_[0];
    pipe_[0] = read;
    bench_.step();
  }

  // Clock until the predicate holds; false on the limit or a failure
  template <typename Predicate>
  bool run_until(Predicate done, uint64_t limit, const char* what) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (done()) return true;
      if (!bench_.running()) return false;
      clock();
    }
    if (done()) return true;
    bench_.error("timed out waiting for %s", what);
    return false;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles && bench_.running(); ++i) clock();
  }

 private:
  struct Read {
    bool valid = false;
    uint32_t data = 0;
  };

  VerilatedContext* context_;
  tb::Bench& bench_;
  wr::Rng rng_;
  wr::Rng flow_;
  std::unique_ptr<Vtb_vit> top_;
  std::vector<std::vector<uint32_t>> buffers_;
  std::vector<int> known_epoch_;
  std::deque<Job> jobs_;
  std::deque<std::pair<int, int>> taps_;
  std::array<Read, 2> pipe_{};
  std::array<std::vector<uint64_t>, kBuffers> beats_;
  std::array<bool, kBuffers> last_seen_{};
  std::array<bool, kBuffers> beat_open_{};
  std::vector<std::pair<uint64_t, int>> pending_free_;
};

// Build a frame, its soft symbols and the reference results of both jobs
Prepared prepare(wr::Rng& rng, int channel, int epoch, int frame_number, int length,
                 double es_n0_db, bool corrupt) {
  wr::Frame frame;
  frame.node = static_cast<uint8_t>(rng.range(0, 255));
  frame.payload.resize(static_cast<size_t>(length));
  for (auto& byte : frame.payload) byte = static_cast<uint8_t>(rng.range(0, 255));
  std::vector<uint8_t> info = wr::info_bits(frame);

  // A corrupted frame keeps its CRC but changes one payload bit
  if (corrupt) info[static_cast<size_t>(16 + rng.range(0, 8 * length - 1))] ^= 1u;
  const std::vector<uint8_t> coded = wr::conv_encode(info);

  std::vector<int> soft(coded.size());
  for (size_t i = 0; i < coded.size(); ++i) soft[i] = vitref::soft_symbol(coded[i], es_n0_db, rng);

  Prepared prepared;
  prepared.length = length;
  prepared.words = vitref::pack_words(soft);
  const int steps = static_cast<int>(info.size());

  // Header job: 64 steps, traceback from the best state
  const std::vector<int> head(soft.begin(), soft.begin() + 2 * vitref::kHeaderSteps);
  const std::vector<uint8_t> header_bits = vitref::decode(head, vitref::kHeaderSteps, false);
  prepared.header_result.job = {channel, epoch, false, vitref::kHeaderSteps, frame_number};
  prepared.header_result.header = static_cast<uint16_t>(vitref::field(header_bits, 0, 16));

  // Frame job: every step, traceback from state 0
  const std::vector<uint8_t> bits = vitref::decode(soft, steps, true);
  prepared.frame_result.job = {channel, epoch, true, steps, frame_number + 1};
  prepared.frame_result.header = static_cast<uint16_t>(vitref::field(bits, 0, 16));
  std::vector<uint8_t> crc_input;
  crc_input.push_back(static_cast<uint8_t>(prepared.frame_result.header >> 8));
  crc_input.push_back(static_cast<uint8_t>(prepared.frame_result.header & 0xFF));
  for (int k = 0; k < length; ++k) {
    const uint8_t byte = static_cast<uint8_t>(vitref::field(bits, static_cast<size_t>(16 + 8 * k), 8));
    prepared.frame_result.payload.push_back(byte);
    crc_input.push_back(byte);
  }
  const uint32_t received = vitref::field(bits, static_cast<size_t>(16 + 8 * length), 32);
  prepared.frame_result.crc_good = (wr::crc32(crc_input) == received);

  // The shared air model's decoder must agree bit for bit
  prepared.models_agree = (wr::viterbi_decode(soft) == bits);
  return prepared;
}

// Compare one event with the reference result
void check_event(tb::Bench& bench, const Event& event, const Expected& expected) {
  const Job& job = expected.job;
  bench.expect(static_cast<uint64_t>(event.code), job.is_frame ? kEvDecodeDone : kEvHeader, "event code");
  bench.expect(static_cast<uint64_t>(event.channel), static_cast<uint64_t>(job.channel), "event channel");
  bench.expect(static_cast<uint64_t>(event.epoch), static_cast<uint64_t>(job.epoch), "event epoch");
  bench.expect(static_cast<uint64_t>(event.frame), static_cast<uint64_t>(job.frame), "event frame");
  bench.expect(event.data, expected.header, job.is_frame ? "frame header" : "header job result");
  if (!job.is_frame) {
    bench.expect(event.aux, 0, "header event aux");
    return;
  }
  bench.expect(event.aux & 1u, expected.crc_good ? 1u : 0u, "CRC good flag");
  bench.expect(event.aux >> 1 & 1u, 1u, "payload buffer filled flag");
  const std::vector<uint64_t>& beats = event.beats;
  const size_t beat_count = (expected.payload.size() + 7) / 8;
  if (beats.size() != beat_count) {
    bench.error("channel %d: %zu payload beats, expected %zu", job.channel, beats.size(), beat_count);
  } else {
    for (size_t b = 0; b < beat_count; ++b) {
      uint64_t want = 0;
      for (size_t k = 0; k < 8; ++k) {
        const size_t index = 8 * b + k;
        if (index < expected.payload.size()) want |= static_cast<uint64_t>(expected.payload[index]) << (8 * k);
      }
      if (beats[b] != want) {
        bench.error("channel %d beat %zu: got 0x%016" PRIx64 ", expected 0x%016" PRIx64, job.channel, b,
                    beats[b], want);
      }
    }
  }
  if (!event.last_seen) bench.error("channel %d: no last beat", job.channel);
}

// Clean, noisy and corrupted frames, header and frame jobs, with random flow control
void test_decode(tb::Bench& bench, VitBench& vit) {
  wr::Rng& rng = vit.rng();
  vit.event_ready_chance = 0.7;
  vit.beat_ready_chance = 0.6;
  vit.free_delay_max = 300;
  const double levels[] = {kClean, 8.0, 4.0, 2.0, 0.0, -1.0, -2.0};

  int frames = 0;
  int crc_bad = 0;
  int header_bad = 0;
  for (int batch = 0; batch < 24 && bench.running(); ++batch) {
    // Prepare a few channels, then queue their jobs in a random order
    std::map<std::pair<int, bool>, Expected> expected;
    std::vector<Job> order;
    const int count = static_cast<int>(rng.range(1, 4));
    std::vector<int> used;
    for (int i = 0; i < count; ++i) {
      int channel;
      do {
        channel = static_cast<int>(rng.range(0, kChannels - 1));
      } while (std::find(used.begin(), used.end(), channel) != used.end());
      used.push_back(channel);
      int length = static_cast<int>(rng.range(wr::kMinPayload, wr::kMaxPayload));
      if (batch == 0 && i == 0) length = wr::kMinPayload;
      if (batch == 1 && i == 0) length = wr::kMaxPayload;
      const double level = levels[rng.range(0, 6)];
      const bool corrupt = rng.chance(0.15);
      const int epoch = static_cast<int>(rng.range(0, 0xFFFF));
      const int frame_number = static_cast<int>(rng.range(0, 0xFFFE));
      Prepared prepared = prepare(rng, channel, epoch, frame_number, length, level, corrupt);
      if (!prepared.models_agree) bench.error("reference and shared air model decoders disagree");
      vit.tap(channel, epoch);
      vit.fill(channel, prepared.words);
      expected[{channel, false}] = prepared.header_result;
      expected[{channel, true}] = prepared.frame_result;
      order.push_back(prepared.header_result.job);
      order.push_back(prepared.frame_result.job);
      if (!prepared.frame_result.crc_good) ++crc_bad;
      if ((prepared.header_result.header & 0xFF) != length) ++header_bad;
      const std::string noise = std::isfinite(level) ? "Es/N0 " + std::to_string(static_cast<int>(level)) + " dB" : "clean";
      bench.progress("batch %d: channel %d, %d bytes, %s%s", batch, channel, length, noise.c_str(),
                     corrupt ? ", corrupted" : "");
    }
    for (size_t i = 0; i < order.size(); ++i) {
      const size_t j = static_cast<size_t>(rng.range(static_cast<int64_t>(i), static_cast<int64_t>(order.size() - 1)));
      std::swap(order[i], order[j]);
    }
    vit.run_until([&] { return vit.pending_taps() == 0; }, 100, "tap tokens");
    for (const Job& job : order) vit.post(job);

    const size_t wanted = vit.events.size() + order.size();
    if (!vit.run_until([&] { return vit.events.size() >= wanted; }, 60000, "batch events")) {
      for (const Event& e : vit.events) bench.progress("seen event %d channel %d", e.code, e.channel);
      break;
    }
    while (!vit.events.empty()) {
      const Event event = vit.events.front();
      vit.events.pop_front();
      const auto key = std::make_pair(event.channel, event.code == kEvDecodeDone);
      auto it = expected.find(key);
      if (it == expected.end()) {
        bench.error("unexpected event %d for channel %d", event.code, event.channel);
        continue;
      }
      check_event(bench, event, it->second);
      if (it->second.job.is_frame) ++frames;
      expected.erase(it);
    }
  }
  vit.idle(400);
  bench.progress("%d frames decoded, %d with a bad CRC, %d header jobs with a wrong length", frames, crc_bad,
                 header_bad);
  if (crc_bad == 0) bench.error("no frame exercised a CRC failure");
  if (crc_bad == frames) bench.error("no frame passed its CRC");
}

// A frame job of 128 bytes on an idle decoder, measured from acceptance to its event
void test_throughput(tb::Bench& bench, VitBench& vit) {
  wr::Rng& rng = vit.rng();
  vit.event_ready_chance = 1.0;
  vit.beat_ready_chance = 1.0;
  vit.free_delay_max = 0;
  Prepared prepared = prepare(rng, 9, 77, 1000, wr::kMaxPayload, 6.0, false);
  vit.tap(9, 77);
  vit.fill(9, prepared.words);
  vit.idle(20);
  if (vit.top()->gate_enable) bench.error("engine clock enabled with no job");
  vit.post(prepared.frame_result.job);
  vit.run_until([&] { return vit.pending_jobs() == 0; }, 100, "job acceptance");
  const uint64_t start = bench.cycles();
  vit.run_until([&] { return vit.top()->event_valid != 0; }, 20000, "decode done");
  const uint64_t took = bench.cycles() - start;
  bench.progress("128-byte frame decoded in %" PRIu64 " cycles (target %" PRIu64 ")", took, kFrameBudget);
  if (took > kFrameBudget) bench.error("128-byte frame took %" PRIu64 " cycles", took);
  vit.run_until([&] { return !vit.events.empty(); }, 100, "event");
  check_event(bench, vit.events.front(), prepared.frame_result);
  vit.events.clear();
  vit.idle(20);
  if (vit.top()->gate_enable) bench.error("engine clock still enabled after the job");

  // A header job on the idle decoder
  vit.post(prepared.header_result.job);
  vit.run_until([&] { return vit.pending_jobs() == 0; }, 100, "header job acceptance");
  const uint64_t header_start = bench.cycles();
  vit.run_until([&] { return vit.top()->event_valid != 0; }, 2000, "header result");
  bench.progress("header job decoded in %" PRIu64 " cycles", bench.cycles() - header_start);
  vit.run_until([&] { return !vit.events.empty(); }, 100, "event");
  check_event(bench, vit.events.front(), prepared.header_result);
  vit.events.clear();
}

// Header jobs overtake waiting frame jobs, but never a running one
void test_priority(tb::Bench& bench, VitBench& vit) {
  wr::Rng& rng = vit.rng();
  vit.event_ready_chance = 0.8;
  vit.beat_ready_chance = 0.8;
  const int channels[] = {1, 2, 3, 4};
  std::vector<Prepared> prepared;
  for (int i = 0; i < 4; ++i) {
    prepared.push_back(prepare(rng, channels[i], 10 + i, 200 + i, 40, 4.0, false));
    vit.tap(channels[i], 10 + i);
    vit.fill(channels[i], prepared.back().words);
  }
  vit.post(prepared[0].frame_result.job);
  vit.run_until([&] { return vit.top()->rd_en != 0; }, 200, "first frame job to start");
  vit.post(prepared[1].frame_result.job);
  vit.post(prepared[2].header_result.job);
  vit.post(prepared[3].header_result.job);
  vit.run_until([&] { return vit.events.size() >= 4; }, 40000, "four events");
  const Expected* order[] = {&prepared[0].frame_result, &prepared[2].header_result,
                             &prepared[3].header_result, &prepared[1].frame_result};
  for (int i = 0; i < 4 && !vit.events.empty(); ++i) {
    check_event(bench, vit.events.front(), *order[i]);
    vit.events.pop_front();
  }
  bench.progress("running frame job kept, then header jobs ahead of the waiting frame job");
}

// A job whose channel has moved to a new epoch is dropped when it would start
void test_stale(tb::Bench& bench, VitBench& vit) {
  wr::Rng& rng = vit.rng();
  vit.event_ready_chance = 1.0;
  Prepared running = prepare(rng, 5, 100, 300, 60, 6.0, false);
  Prepared stale_frame = prepare(rng, 6, 200, 301, 30, 6.0, false);
  Prepared stale_header = prepare(rng, 7, 300, 302, 30, 6.0, false);
  Prepared current = prepare(rng, 8, 400, 303, 30, 6.0, false);
  Prepared late = prepare(rng, 10, 500, 304, 30, 6.0, false);
  for (const Prepared* p : {&running, &stale_frame, &stale_header, &current, &late}) {
    vit.tap(p->frame_result.job.channel, p->frame_result.job.epoch);
    vit.fill(p->frame_result.job.channel, p->words);
  }
  vit.releases.clear();
  vit.post(running.frame_result.job);
  vit.run_until([&] { return vit.top()->rd_en != 0; }, 200, "running job");
  vit.post(stale_frame.frame_result.job);
  vit.post(stale_header.header_result.job);
  vit.post(current.frame_result.job);
  vit.post(late.frame_result.job);
  vit.idle(10);

  // New epochs on channels 6 and 7 while their jobs wait
  vit.tap(6, 201);
  vit.tap(7, 301);
  vit.run_until([&] { return vit.events.size() >= 2; }, 30000, "running and current jobs");

  // Channel 10 moves on only after its job has started, so the job completes
  vit.run_until([&] { return vit.top()->rd_en && vit.top()->rd_channel == 10; }, 20000, "late job start");
  vit.tap(10, 501);
  vit.run_until([&] { return vit.events.size() >= 3; }, 20000, "late job");
  vit.idle(50);
  if (vit.events.size() != 3) bench.error("%zu events, expected 3", vit.events.size());
  const Expected* order[] = {&running.frame_result, &current.frame_result, &late.frame_result};
  for (int i = 0; i < 3 && !vit.events.empty(); ++i) {
    check_event(bench, vit.events.front(), *order[i]);
    vit.events.pop_front();
  }

  // A stale frame job alone in the queue releases once, then the clock stops
  Prepared lone = prepare(rng, 16, 1000, 305, 30, 6.0, false);
  vit.tap(16, 1001);
  vit.idle(5);
  vit.post(lone.frame_result.job);
  vit.idle(40);
  if (vit.top()->gate_enable) bench.error("engine clock still enabled after a stale drop");
  vit.idle(10);
  const std::vector<int> releases = {5, 6, 8, 10, 16};
  if (vit.releases != releases) {
    std::string seen;
    for (int channel : vit.releases) seen += " " + std::to_string(channel);
    bench.error("releases%s, expected 5 6 8 10 16", seen.c_str());
  }
  if (!vit.events.empty()) bench.error("event for a stale job");
  bench.progress("stale frame jobs dropped with one release each, stale header job dropped, started job kept");
}

// With both payload buffers taken, a frame job waits and claims the first one freed
void test_buffer_wait(tb::Bench& bench, VitBench& vit) {
  wr::Rng& rng = vit.rng();
  Prepared prepared = prepare(rng, 12, 600, 400, 20, 6.0, false);
  vit.tap(12, 600);
  vit.fill(12, prepared.words);
  vit.hold_free = true;
  vit.free_bits = 0;
  const uint64_t claims = vit.claims;
  vit.post(prepared.frame_result.job);
  vit.idle(3000);
  if (vit.claims != claims) bench.error("claim with no free buffer");
  if (!vit.events.empty()) bench.error("event before a buffer was free");
  if (!vit.top()->gate_enable) bench.error("engine clock gated while waiting for a buffer");
  vit.hold_free = false;
  vit.free_bits = 2;
  vit.run_until([&] { return !vit.events.empty(); }, 2000, "decode after the buffer wait");
  if (!vit.events.empty()) {
    if ((vit.events.front().aux >> 2 & 1u) != 1u) bench.error("payload not in buffer 1");
    check_event(bench, vit.events.front(), prepared.frame_result);
    vit.events.clear();
  }
  vit.free_bits = 3;
  bench.progress("frame job waited 3000 cycles for a buffer, then claimed buffer 1");
}

// Events wait for wr_ctx without changing
void test_event_stall(tb::Bench& bench, VitBench& vit) {
  wr::Rng& rng = vit.rng();
  Prepared prepared = prepare(rng, 13, 700, 500, 16, 6.0, false);
  vit.tap(13, 700);
  vit.fill(13, prepared.words);
  vit.event_ready_chance = 0.0;
  vit.post(prepared.header_result.job);
  vit.post(prepared.frame_result.job);
  vit.run_until([&] { return vit.top()->event_valid != 0; }, 5000, "header event");
  vit.idle(1000);
  if (!vit.top()->gate_enable) bench.error("engine clock gated with an event waiting");
  vit.event_ready_chance = 1.0;
  vit.run_until([&] { return vit.events.size() >= 2; }, 10000, "both events");
  if (vit.events.size() >= 2) {
    check_event(bench, vit.events[0], prepared.header_result);
    check_event(bench, vit.events[1], prepared.frame_result);
  }
  vit.events.clear();
  bench.progress("events held 1000 cycles without ready");
}

// Reset in the middle of a frame job, then a job in the first cycle after reset
void test_reset(tb::Bench& bench, VitBench& vit) {
  wr::Rng& rng = vit.rng();
  Prepared killed = prepare(rng, 14, 800, 600, wr::kMaxPayload, 4.0, false);
  Prepared after = prepare(rng, 15, 900, 601, 24, 4.0, false);
  vit.tap(14, 800);
  vit.fill(14, killed.words);
  vit.fill(15, after.words);
  vit.post(killed.frame_result.job);
  vit.idle(2500);
  if (!vit.events.empty()) bench.error("event before the reset");
  vit.reset(20);

  // The job waits on the port while reset ends, so it is offered in the first cycle after
  vit.post(after.header_result.job);
  vit.clock();
  if (vit.pending_jobs() != 0) bench.error("job not accepted in the first cycle after reset");
  vit.post(after.frame_result.job);
  vit.run_until([&] { return vit.events.size() >= 2; }, 10000, "jobs after reset");
  vit.idle(200);
  if (vit.events.size() != 2) bench.error("%zu events after reset, expected 2", vit.events.size());
  if (vit.events.size() >= 2) {
    check_event(bench, vit.events[0], after.header_result);
    check_event(bench, vit.events[1], after.frame_result);
  }
  vit.events.clear();
  bench.progress("reset mid-job dropped the job; jobs from the first cycle after reset decoded");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  const std::string match = context->commandArgsPlusMatch("test=");
  const std::string test = match.empty() ? "decode" : match.substr(std::string("+test=").size());
  const std::string name = "vit_" + test;
  tb::Bench bench(context.get(), name.c_str(), 2000000);
  VitBench vit(context.get(), bench);

  vit.reset(20);
  vit.free_bits = 3;
  if (test == "decode") {
    test_decode(bench, vit);
  } else if (test == "control") {
    test_throughput(bench, vit);
    test_priority(bench, vit);
    test_stale(bench, vit);
    test_buffer_wait(bench, vit);
    test_event_stall(bench, vit);
    test_reset(bench, vit);
    if (!vit.gate_seen_low) bench.error("engine clock never gated");
  } else {
    bench.error("unknown test %s", test.c_str());
  }
  return bench.finish();
}
