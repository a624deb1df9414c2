// Telegram, CRC and air sequence

#pragma once

#include <algorithm>
#include <array>
#include <cstddef>
#include <cstdint>
#include <random>
#include <vector>

namespace qf::tlm {

constexpr uint32_t kSyncWord = 0xCF74284Fu;
constexpr int kSyncBits = 32;
constexpr int kHeaderBits = 16;
constexpr int kDataBits = 944;
constexpr int kCrcBits = 32;
constexpr int kPayloadBits = kHeaderBits + kDataBits;
constexpr int kTelegramBits = kSyncBits + kPayloadBits + kCrcBits;
constexpr int kPreambleBits = 56;
constexpr int kPayloadWords = kPayloadBits / 64;
constexpr int kSyncMaxErrors = 2;
constexpr uint32_t kCrcPolynomial = 0x04C11DB7u;
constexpr uint32_t kCrcInit = 0xFFFFFFFFu;
constexpr uint32_t kCrcFinalXor = 0xFFFFFFFFu;
constexpr uint16_t kSelfTestHeaderFirst = 0xF000;

using Bits = std::vector<uint8_t>;
using PayloadWords = std::array<uint64_t, kPayloadWords>;

// CRC-32, MSB first, one bit at a time
inline uint32_t crc_step(uint32_t crc, unsigned bit) {
  const unsigned feedback = ((crc >> 31) ^ bit) & 1u;
  crc <<= 1;
  if (feedback) crc ^= kCrcPolynomial;
  return crc;
}

inline uint32_t crc_of_bits(const Bits& bits, size_t begin, size_t count) {
  uint32_t crc = kCrcInit;
  for (size_t i = 0; i < count; ++i) crc = crc_step(crc, bits[begin + i]);
  return crc ^ kCrcFinalXor;
}

inline uint32_t crc_of_bytes(const uint8_t* bytes, size_t count) {
  uint32_t crc = kCrcInit;
  for (size_t i = 0; i < count; ++i)
    for (int b = 7; b >= 0; --b) crc = crc_step(crc, (bytes[i] >> b) & 1u);
  return crc ^ kCrcFinalXor;
}

inline int hamming(uint64_t a, uint64_t b) { return __builtin_popcountll(a ^ b); }

// Append a value to a bit vector, most significant bit first
inline void append_bits(Bits& bits, uint64_t value, int width) {
  for (int b = width - 1; b >= 0; --b) bits.push_back(static_cast<uint8_t>((value >> b) & 1u));
}

inline uint64_t take_bits(const Bits& bits, size_t begin, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) value = (value << 1) | bits[begin + i];
  return value;
}

struct Telegram {
  PayloadWords payload{};  // word j holds P[959-64j : 896-64j]
  uint32_t crc = 0;

  uint16_t header() const { return static_cast<uint16_t>(payload[0] >> 48); }
  bool self_test() const { return header() >= kSelfTestHeaderFirst; }

  Bits payload_bits() const {
    Bits bits;
    for (uint64_t word : payload) append_bits(bits, word, 64);
    return bits;
  }

  // Sync, payload and CRC in the order sent
  Bits air_bits() const {
    Bits bits;
    append_bits(bits, kSyncWord, kSyncBits);
    for (uint64_t word : payload) append_bits(bits, word, 64);
    append_bits(bits, crc, kCrcBits);
    return bits;
  }

  void seal() {
    Bits bits = payload_bits();
    crc = crc_of_bits(bits, 0, bits.size());
  }

  bool operator==(const Telegram& other) const {
    return payload == other.payload && crc == other.crc;
  }
};

inline Telegram make_telegram(uint16_t header, std::mt19937_64& rng) {
  Telegram telegram;
  for (auto& word : telegram.payload) word = rng();
  telegram.payload[0] = (telegram.payload[0] & 0x0000FFFFFFFFFFFFull) | (uint64_t(header) << 48);
  telegram.seal();
  return telegram;
}

// Plant a pattern in the data field at a bit offset from the sync word start
inline void plant_bits(Telegram& telegram, int air_offset, uint64_t value, int width) {
  for (int i = 0; i < width; ++i) {
    const int payload_bit = air_offset + i - kSyncBits;
    const int word = payload_bit / 64;
    const int shift = 63 - payload_bit % 64;
    const uint64_t bit = (value >> (width - 1 - i)) & 1u;
    telegram.payload[word] = (telegram.payload[word] & ~(1ull << shift)) | (bit << shift);
  }
  telegram.seal();
}

// Preamble of ones, then the telegram repeated back to back
inline Bits air_sequence(const Telegram& telegram, int repeats, int preamble = kPreambleBits) {
  Bits bits(static_cast<size_t>(preamble), 1);
  const Bits one = telegram.air_bits();
  for (int r = 0; r < repeats; ++r) bits.insert(bits.end(), one.begin(), one.end());
  return bits;
}

// Distance of the sync word to every window across the preamble junction
inline int sync_junction_distance() {
  int worst = kSyncBits;
  for (int ones = 1; ones <= kSyncBits; ++ones) {
    const uint64_t window =
        ones == kSyncBits ? 0xFFFFFFFFull
                          : ((((1ull << ones) - 1) << (kSyncBits - ones)) | (kSyncWord >> ones));
    worst = std::min(worst, hamming(window, kSyncWord));
  }
  return worst;
}

// Distance of the sync word to itself over the overlap, shifts 1 to 16
inline int sync_self_distance() {
  int worst = kSyncBits;
  for (int shift = 1; shift <= 16; ++shift) {
    const uint64_t mask = (1ull << (kSyncBits - shift)) - 1;
    worst = std::min(worst, hamming((kSyncWord >> shift) & mask, kSyncWord & mask));
  }
  return worst;
}

}  // namespace qf::tlm
