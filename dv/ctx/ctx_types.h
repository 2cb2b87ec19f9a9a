// Transactions of wr_ctx and their bit layouts

#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace ctx {

// Bit fields of a packed structure, most significant field first
class BitWriter {
 public:
  explicit BitWriter(int width) : position_(width), words_((width + 31) / 32, 0) {}

  void put(uint64_t value, int width) {
    position_ -= width;
    for (int bit = 0; bit < width; ++bit) {
      if ((value >> bit) & 1) {
        words_[(position_ + bit) / 32] |= 1u << ((position_ + bit) % 32);
      }
    }
  }

  const std::vector<uint32_t>& words() const { return words_; }
  int left() const { return position_; }

 private:
  int position_;
  std::vector<uint32_t> words_;
};

class BitReader {
 public:
  BitReader(const std::vector<uint32_t>& words, int width) : position_(width), words_(words) {}

  uint64_t get(int width) {
    position_ -= width;
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      int index = position_ + bit;
      value |= static_cast<uint64_t>((words_[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
  }

  int left() const { return position_; }

 private:
  int position_;
  const std::vector<uint32_t>& words_;
};

// Copy between a simulator port and a word vector
template <typename Port>
std::vector<uint32_t> read_port(const Port& port, int width) {
  std::vector<uint32_t> words((width + 31) / 32);
  for (size_t index = 0; index < words.size(); ++index) {
    words[index] = port[index];
  }
  return words;
}

template <typename Port>
void write_port(Port& port, const std::vector<uint32_t>& words) {
  for (size_t index = 0; index < words.size(); ++index) {
    port[index] = words[index];
  }
}

enum State { OFF = 0, SEARCH = 1, TIMING = 2, TRACK = 3, FRAME = 4, DRAIN = 5 };

enum Code {
  EV_TIMING_DONE = 1,
  EV_NO_TIMING = 2,
  EV_LOSS_OF_LOCK = 3,
  EV_SYNC = 4,
  EV_NO_SYNC = 5,
  EV_BUSY = 6,
  EV_FRAME_COMPLETE = 7,
  EV_HEADER = 8,
  EV_DECODE_DONE = 9
};

enum Status {
  RS_DECODED = 0,
  RS_CRC_ERROR = 1,
  RS_HEADER = 2,
  RS_NO_TIMING = 3,
  RS_NO_SYNC = 4,
  RS_LOST_LOCK = 5,
  RS_BUSY = 6,
  RS_ABORTED = 7
};

// Event sources in the order of the tb_ctx ports
enum Source { SRC_VIT = 0, SRC_FSYNC = 1, SRC_TRK = 2, SRC_TSRCH = 3 };

// Write-stage operation kinds as tb_ctx reports them
enum OpKind {
  OP_NONE = 0,
  OP_COMMIT = 1,
  OP_TOKEN = 2,
  OP_DETECT = 3,
  OP_VIT = 4,
  OP_FSYNC = 5,
  OP_TRK = 6,
  OP_TSRCH = 7
};

constexpr int CFG_W = 151;
constexpr int TOKEN_W = 254;
constexpr int DETECTION_W = 216;
constexpr int EVENT_W = 137;
constexpr int RECORD_W = 259;

constexpr int HIT_APPLY_FRAMES = 512;
constexpr int HEADER_APPLY_FRAMES = 32;
constexpr int DRAIN_FRAMES = 256;
constexpr int LONGEST_CODED = 2 * (16 + 8 * 128 + 32 + 6);

inline const char* state_name(int state) {
  static const char* names[] = {"OFF", "SEARCH", "TIMING", "TRACK", "FRAME", "DRAIN", "?6", "?7"};
  return names[state & 7];
}

// Per-channel settings, at the shadow words' reset values
struct Cfg {
  int enable = 0;
  int rate = 5;
  int timing_block = 1;
  int tolerance = 2;
  int length_limit = 128;
  int search_range = 0x300;
  int threshold = 0x1800;
  uint32_t sync_word = 0x1ACFFC1Du;
  int loop_kp = 5;
  int loop_ki = 9;
  int timing_gain = 4;
  int lock_windows = 4;
  int antenna = 0;
  int combine_span = 0;
  int aid_enable = 0;
  int aid_range = 16;
  int aid_threshold = 0x0E00;
  uint32_t aid_frequency = 0;

  void put(BitWriter& writer) const {
    writer.put(enable, 1);
    writer.put(rate, 3);
    writer.put(timing_block, 2);
    writer.put(tolerance, 3);
    writer.put(length_limit, 8);
    writer.put(search_range, 10);
    writer.put(threshold, 16);
    writer.put(sync_word, 32);
    writer.put(loop_kp, 4);
    writer.put(loop_ki, 4);
    writer.put(timing_gain, 4);
    writer.put(lock_windows, 4);
    writer.put(antenna, 2);
    writer.put(combine_span, 3);
    writer.put(aid_enable, 1);
    writer.put(aid_range, 6);
    writer.put(aid_threshold, 16);
    writer.put(aid_frequency, 32);
  }

  void get(BitReader& reader) {
    enable = static_cast<int>(reader.get(1));
    rate = static_cast<int>(reader.get(3));
    timing_block = static_cast<int>(reader.get(2));
    tolerance = static_cast<int>(reader.get(3));
    length_limit = static_cast<int>(reader.get(8));
    search_range = static_cast<int>(reader.get(10));
    threshold = static_cast<int>(reader.get(16));
    sync_word = static_cast<uint32_t>(reader.get(32));
    loop_kp = static_cast<int>(reader.get(4));
    loop_ki = static_cast<int>(reader.get(4));
    timing_gain = static_cast<int>(reader.get(4));
    lock_windows = static_cast<int>(reader.get(4));
    antenna = static_cast<int>(reader.get(2));
    combine_span = static_cast<int>(reader.get(3));
    aid_enable = static_cast<int>(reader.get(1));
    aid_range = static_cast<int>(reader.get(6));
    aid_threshold = static_cast<int>(reader.get(16));
    aid_frequency = static_cast<uint32_t>(reader.get(32));
  }

  std::vector<uint32_t> pack() const {
    BitWriter writer(CFG_W);
    put(writer);
    return writer.words();
  }

  bool operator==(const Cfg& other) const { return pack() == other.pack(); }
  bool operator!=(const Cfg& other) const { return !(*this == other); }
};

struct Token {
  int channel = 0;
  uint16_t epoch = 0;
  int state = 0;
  int first = 0;
  uint16_t frame = 0;
  int bank = 0;
  Cfg cfg;
  uint32_t nco_word = 0;
  int timing_offset = 0;
  int coded_length = 0;
  int lane_weighted = 0;
  int lane_shift[2] = {0, 0};
  int aid_active = 0;

  static Token unpack(const std::vector<uint32_t>& words) {
    BitReader reader(words, TOKEN_W);
    Token token;
    token.channel = static_cast<int>(reader.get(5));
    token.epoch = static_cast<uint16_t>(reader.get(16));
    token.state = static_cast<int>(reader.get(3));
    token.first = static_cast<int>(reader.get(1));
    token.frame = static_cast<uint16_t>(reader.get(16));
    token.bank = static_cast<int>(reader.get(1));
    token.cfg.get(reader);
    token.nco_word = static_cast<uint32_t>(reader.get(32));
    token.timing_offset = static_cast<int>(reader.get(4));
    token.coded_length = static_cast<int>(reader.get(12));
    token.lane_weighted = static_cast<int>(reader.get(2));
    token.lane_shift[1] = static_cast<int>(reader.get(5));
    token.lane_shift[0] = static_cast<int>(reader.get(5));
    token.aid_active = static_cast<int>(reader.get(1));
    return token;
  }

  std::string text() const {
    char line[240];
    std::snprintf(line, sizeof line,
                  "ch %d epoch %u %s first %d frame %u bank %d nco 0x%08x offset %d coded %d "
                  "rate %d en %d antenna %d span %d lanes %d shifts %d %d aid %d/%d",
                  channel, epoch, state_name(state), first, frame, bank, nco_word, timing_offset,
                  coded_length, cfg.rate, cfg.enable, cfg.antenna, cfg.combine_span, lane_weighted,
                  lane_shift[0], lane_shift[1], cfg.aid_enable, aid_active);
    return line;
  }

  bool operator==(const Token& other) const {
    return channel == other.channel && epoch == other.epoch && state == other.state &&
           first == other.first && frame == other.frame && bank == other.bank &&
           cfg == other.cfg && nco_word == other.nco_word &&
           timing_offset == other.timing_offset && coded_length == other.coded_length &&
           lane_weighted == other.lane_weighted && lane_shift[0] == other.lane_shift[0] &&
           lane_shift[1] == other.lane_shift[1] && aid_active == other.aid_active;
  }
};

struct Detection {
  int channel = 0;
  uint16_t epoch = 0;
  int hit = 0;
  uint32_t nco_word = 0;
  uint32_t peak = 0;
  uint32_t floor_level = 0;
  int exponent = 0;
  uint16_t window_frame = 0;
  uint64_t window_stamp = 0;
  int lane_weighted = 1;
  int lane_shift[2] = {0, 0};
  int aided = 0;

  std::vector<uint32_t> pack() const {
    BitWriter writer(DETECTION_W);
    writer.put(channel, 5);
    writer.put(epoch, 16);
    writer.put(hit, 1);
    writer.put(nco_word, 32);
    writer.put(peak, 32);
    writer.put(floor_level, 32);
    writer.put(exponent, 5);
    writer.put(window_frame, 16);
    writer.put(window_stamp, 64);
    writer.put(lane_weighted, 2);
    writer.put(lane_shift[1], 5);
    writer.put(lane_shift[0], 5);
    writer.put(aided, 1);
    return writer.words();
  }
};

struct Event {
  int code = 0;
  int channel = 0;
  uint16_t epoch = 0;
  uint16_t frame = 0;
  uint64_t data = 0;
  uint32_t aux = 0;

  std::vector<uint32_t> pack() const {
    BitWriter writer(EVENT_W);
    writer.put(code, 4);
    writer.put(channel, 5);
    writer.put(epoch, 16);
    writer.put(frame, 16);
    writer.put(data, 64);
    writer.put(aux, 32);
    return writer.words();
  }
};

struct Record {
  uint32_t floor_level = 0;
  uint32_t peak = 0;
  int exponent = 0;
  int flags = 0;
  int b_share = 0;
  int esn0 = 0;
  uint32_t frequency = 0;
  uint64_t stamp = 0;
  int length = 0;
  int node = 0;
  uint16_t sequence_number = 0;
  uint16_t epoch = 0;
  int reserved_low = 0;
  int antenna = 0;
  int channel = 0;
  int status = 0;
  int reserved_valid = 0;
  int aided = 0;
  int valid = 0;
  int has_payload = 0;
  int discard = 0;
  int buffer = 0;

  static Record unpack(const std::vector<uint32_t>& words) {
    BitReader reader(words, RECORD_W);
    Record record;
    record.floor_level = static_cast<uint32_t>(reader.get(32));
    record.peak = static_cast<uint32_t>(reader.get(32));
    record.exponent = static_cast<int>(reader.get(5));
    record.flags = static_cast<int>(reader.get(3));
    record.b_share = static_cast<int>(reader.get(8));
    record.esn0 = static_cast<int>(reader.get(16));
    record.frequency = static_cast<uint32_t>(reader.get(32));
    record.stamp = reader.get(64);
    record.length = static_cast<int>(reader.get(8));
    record.node = static_cast<int>(reader.get(8));
    record.sequence_number = static_cast<uint16_t>(reader.get(16));
    record.epoch = static_cast<uint16_t>(reader.get(16));
    record.reserved_low = static_cast<int>(reader.get(1));
    record.antenna = static_cast<int>(reader.get(2));
    record.channel = static_cast<int>(reader.get(5));
    record.status = static_cast<int>(reader.get(4));
    record.reserved_valid = static_cast<int>(reader.get(2));
    record.aided = static_cast<int>(reader.get(1));
    record.valid = static_cast<int>(reader.get(1));
    record.has_payload = static_cast<int>(reader.get(1));
    record.discard = static_cast<int>(reader.get(1));
    record.buffer = static_cast<int>(reader.get(1));
    return record;
  }

  std::string text() const {
    char line[360];
    std::snprintf(line, sizeof line,
                  "ch %d status %d epoch %u seq %u node %d len %d stamp 0x%llx freq 0x%08x "
                  "esn0 %d flags %d exp %d peak 0x%x floor 0x%x valid %d payload %d discard %d "
                  "buffer %d antenna %d b_share %d aided %d",
                  channel, status, epoch, sequence_number, node, length,
                  static_cast<unsigned long long>(stamp), frequency, esn0, flags, exponent, peak,
                  floor_level, valid, has_payload, discard, buffer, antenna, b_share, aided);
    return line;
  }

  bool operator==(const Record& other) const {
    return floor_level == other.floor_level && peak == other.peak && exponent == other.exponent &&
           flags == other.flags && b_share == other.b_share && esn0 == other.esn0 &&
           frequency == other.frequency && stamp == other.stamp && length == other.length &&
           node == other.node && sequence_number == other.sequence_number &&
           epoch == other.epoch && reserved_low == other.reserved_low &&
           antenna == other.antenna &&
           channel == other.channel && status == other.status &&
           reserved_valid == other.reserved_valid && aided == other.aided &&
           valid == other.valid &&
           has_payload == other.has_payload && discard == other.discard &&
           buffer == other.buffer;
  }
};

}  // namespace ctx
