// Air format

#include "wr_air.h"

#include <algorithm>
#include <limits>

namespace wr {

namespace {

unsigned parity(unsigned value) {
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return value & 1u;
}

// Seven-bit encoder register: new bit in bit 6, state below it
unsigned encoder_register(unsigned state, unsigned bit) { return (bit << 6) | state; }

void push_bits(std::vector<uint8_t>& bits, uint32_t value, int width) {
  for (int i = width - 1; i >= 0; --i) bits.push_back(static_cast<uint8_t>((value >> i) & 1u));
}

}  // namespace

uint32_t crc32(const uint8_t* data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; ++i) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

uint32_t crc32(const std::vector<uint8_t>& data) { return crc32(data.data(), data.size()); }

std::vector<uint8_t> Frame::crc_bytes() const {
  std::vector<uint8_t> bytes;
  bytes.push_back(node);
  bytes.push_back(static_cast<uint8_t>(payload.size()));
  bytes.insert(bytes.end(), payload.begin(), payload.end());
  return bytes;
}

std::vector<uint8_t> info_bits(const Frame& frame) {
  std::vector<uint8_t> bits;
  for (uint8_t byte : frame.crc_bytes()) push_bits(bits, byte, 8);
  push_bits(bits, frame.crc(), kCrcBits);
  push_bits(bits, 0, kTailBits);
  return bits;
}

std::vector<uint8_t> conv_encode(const std::vector<uint8_t>& bits) {
  std::vector<uint8_t> symbols;
  symbols.reserve(2 * bits.size());
  unsigned state = 0;
  for (uint8_t bit : bits) {
    const unsigned reg = encoder_register(state, bit & 1u);
    symbols.push_back(static_cast<uint8_t>(parity(reg & kG1)));
    symbols.push_back(static_cast<uint8_t>(parity(reg & kG2)));
    state = reg >> 1;
  }
  return symbols;
}

std::vector<uint8_t> burst_bits(uint32_t sync_word, const Frame& frame) {
  std::vector<uint8_t> bits(kCarrierSymbols, 0);
  for (int i = 0; i < kAlternatingSymbols; ++i) bits.push_back(static_cast<uint8_t>((i & 1) == 0));
  push_bits(bits, sync_word, kSyncSymbols);
  const std::vector<uint8_t> coded = conv_encode(info_bits(frame));
  bits.insert(bits.end(), coded.begin(), coded.end());
  return bits;
}

std::vector<uint8_t> viterbi_decode(const std::vector<int>& soft) {
  const size_t steps = soft.size() / 2;
  const int64_t unreachable = std::numeric_limits<int64_t>::max() / 4;
  std::vector<int64_t> metric(kStates, unreachable);
  metric[0] = 0;
  std::vector<std::vector<uint8_t>> previous(steps, std::vector<uint8_t>(kStates));
  std::vector<std::vector<uint8_t>> input(steps, std::vector<uint8_t>(kStates));

  // Add, compare, select; the branch cost is the correlation loss against each soft value
  for (size_t step = 0; step < steps; ++step) {
    std::vector<int64_t> next(kStates, unreachable);
    for (unsigned state = 0; state < kStates; ++state) {
      if (metric[state] >= unreachable) continue;
      for (unsigned bit = 0; bit < 2; ++bit) {
        const unsigned reg = encoder_register(state, bit);
        const int expected1 = parity(reg & kG1) ? -1 : 1;
        const int expected2 = parity(reg & kG2) ? -1 : 1;
        const int64_t cost = -(expected1 * soft[2 * step] + expected2 * soft[2 * step + 1]);
        const unsigned target = reg >> 1;
        const int64_t candidate = metric[state] + cost;
        if (candidate < next[target]) {
          next[target] = candidate;
          previous[step][target] = static_cast<uint8_t>(state);
          input[step][target] = static_cast<uint8_t>(bit);
        }
      }
    }
    metric.swap(next);
  }

  // Trace back from state 0, where the tail leaves the encoder
  std::vector<uint8_t> bits(steps);
  unsigned state = 0;
  for (size_t step = steps; step-- > 0;) {
    bits[step] = input[step][state];
    state = previous[step][state];
  }
  return bits;
}

bool parse_info_bits(const std::vector<uint8_t>& bits, Frame& frame, uint32_t* crc_seen) {
  auto read = [&bits](size_t start, int width) {
    uint32_t value = 0;
    for (int i = 0; i < width; ++i) value = (value << 1) | bits[start + static_cast<size_t>(i)];
    return value;
  };
  if (bits.size() < static_cast<size_t>(kHeaderBits)) return false;
  frame.node = static_cast<uint8_t>(read(0, 8));
  const int length = static_cast<int>(read(8, 8));
  if (length < kMinPayload || length > kMaxPayload) return false;
  const size_t needed = static_cast<size_t>(kHeaderBits + 8 * length + kCrcBits + kTailBits);
  if (bits.size() < needed) return false;
  frame.payload.resize(static_cast<size_t>(length));
  for (int i = 0; i < length; ++i)
    frame.payload[static_cast<size_t>(i)] = static_cast<uint8_t>(read(16 + 8 * static_cast<size_t>(i), 8));
  const uint32_t crc = read(16 + 8 * static_cast<size_t>(length), kCrcBits);
  if (crc_seen) *crc_seen = crc;
  return crc == frame.crc();
}

}  // namespace wr
