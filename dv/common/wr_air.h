// Air format

#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace wr {

constexpr int kCarrierSymbols = 64;
constexpr int kAlternatingSymbols = 32;
constexpr int kSyncSymbols = 32;
constexpr int kPreambleSymbols = kCarrierSymbols + kAlternatingSymbols + kSyncSymbols;
constexpr int kHeaderBits = 16;
constexpr int kCrcBits = 32;
constexpr int kTailBits = 6;
constexpr int kMinPayload = 8;
constexpr int kMaxPayload = 128;
constexpr int kConstraintLength = 7;
constexpr int kStates = 64;
constexpr unsigned kG1 = 0171;
constexpr unsigned kG2 = 0133;

// IEEE 802.3 CRC-32, reflected, initial all ones, final inversion
uint32_t crc32(const uint8_t* data, size_t length);
uint32_t crc32(const std::vector<uint8_t>& data);

struct Frame {
  uint8_t node = 0;
  std::vector<uint8_t> payload;

  // Header bytes followed by the payload, the CRC input
  std::vector<uint8_t> crc_bytes() const;
  uint32_t crc() const { return crc32(crc_bytes()); }
};

// Info bits, one per element, most significant bit first: header, payload, CRC, tail
std::vector<uint8_t> info_bits(const Frame& frame);

// Rate-1/2 code, G1 symbol first, encoder starting in state 0
std::vector<uint8_t> conv_encode(const std::vector<uint8_t>& bits);

// Coded symbols in a frame of the given payload length
inline int coded_symbols(int payload_bytes) {
  return 2 * (kHeaderBits + 8 * payload_bytes + kCrcBits + kTailBits);
}

// Every symbol of a burst as a bit: carrier, alternating, sync word, coded block
std::vector<uint8_t> burst_bits(uint32_t sync_word, const Frame& frame);

inline int burst_symbols(int payload_bytes) {
  return kPreambleSymbols + coded_symbols(payload_bytes);
}

// Soft-decision Viterbi decoder over a terminated block. A positive soft value
// means bit 0. Returns the info bits including the tail.
std::vector<uint8_t> viterbi_decode(const std::vector<int>& soft);

// Rebuild a frame from decoded info bits; false when the length or CRC is bad
bool parse_info_bits(const std::vector<uint8_t>& bits, Frame& frame, uint32_t* crc_seen = nullptr);

}  // namespace wr
