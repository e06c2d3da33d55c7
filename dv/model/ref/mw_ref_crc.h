// Reference CRC-32 and CRC-32C, flow key packing and the flow hashes
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace mw_ref {

constexpr uint32_t kPolyCrc32 = 0x04C11DB7u;
constexpr uint32_t kPolyCrc32c = 0x1EDC6F41u;
constexpr uint32_t kCrcInit = 0xFFFFFFFFu;

constexpr int kKeyBits = 297;
constexpr int kHashInputBits = 304;

// Bit-serial CRC. Element 0 of the vector is the first bit shifted in (the MSB of the word).
inline uint32_t crc_bits(const std::vector<bool>& msb_first, uint32_t poly, uint32_t init = kCrcInit) {
  uint32_t crc = init;
  for (bool bit : msb_first) {
    bool feedback = ((crc >> 31) & 1u) != (bit ? 1u : 0u);
    crc <<= 1;
    if (feedback) crc ^= poly;
  }
  return crc;
}

// Bytes in order, each byte MSB first
inline std::vector<bool> bytes_msb_first(const std::vector<uint8_t>& bytes) {
  std::vector<bool> bits;
  for (uint8_t byte : bytes)
    for (int b = 7; b >= 0; --b) bits.push_back(((byte >> b) & 1) != 0);
  return bits;
}

inline uint32_t crc32_bits(const std::vector<bool>& msb_first) { return crc_bits(msb_first, kPolyCrc32); }
inline uint32_t crc32c_bits(const std::vector<bool>& msb_first) { return crc_bits(msb_first, kPolyCrc32c); }
inline uint32_t crc32_bytes(const std::vector<uint8_t>& bytes) { return crc32_bits(bytes_msb_first(bytes)); }
inline uint32_t crc32c_bytes(const std::vector<uint8_t>& bytes) { return crc32c_bits(bytes_msb_first(bytes)); }

// Flow key. Addresses are 16 bytes in network order, IPv4 as ::ffff:a.b.c.d, so address
// bit 127 is the MSB of byte 0.
using Address = std::array<uint8_t, 16>;

struct FlowKey {
  bool ipv6 = false;
  uint8_t proto = 0;
  uint16_t sport = 0;
  uint16_t dport = 0;
  Address src{};
  Address dst{};
};

inline Address ipv4_mapped(uint8_t a, uint8_t b, uint8_t c, uint8_t d) {
  Address address{};
  address[10] = 0xFF;
  address[11] = 0xFF;
  address[12] = a;
  address[13] = b;
  address[14] = c;
  address[15] = d;
  return address;
}

inline bool address_bit(const Address& address, int i) { return ((address[15 - i / 8] >> (i % 8)) & 1) != 0; }

// key[296:0] = {ipv6, proto, dport, sport, dst_ip, src_ip}; element i is key bit i
inline std::vector<bool> key_bits(const FlowKey& key) {
  std::vector<bool> bits(kKeyBits, false);
  for (int i = 0; i < 128; ++i) bits[i] = address_bit(key.src, i);
  for (int i = 0; i < 128; ++i) bits[128 + i] = address_bit(key.dst, i);
  for (int i = 0; i < 16; ++i) bits[256 + i] = ((key.sport >> i) & 1) != 0;
  for (int i = 0; i < 16; ++i) bits[272 + i] = ((key.dport >> i) & 1) != 0;
  for (int i = 0; i < 8; ++i) bits[288 + i] = ((key.proto >> i) & 1) != 0;
  bits[296] = key.ipv6;
  return bits;
}

// Hash input {7'b0, key}, MSB first
inline std::vector<bool> key_hash_input(const FlowKey& key) {
  std::vector<bool> key_lsb_first = key_bits(key);
  std::vector<bool> input(kHashInputBits - kKeyBits, false);
  for (int i = kKeyBits - 1; i >= 0; --i) input.push_back(key_lsb_first[i]);
  return input;
}

// Key as 32-bit words, word w holding key bits [32w+31:32w] (Verilator wide-signal order)
inline std::vector<uint32_t> key_words(const FlowKey& key) {
  std::vector<bool> bits = key_bits(key);
  std::vector<uint32_t> words((kKeyBits + 31) / 32, 0);
  for (int i = 0; i < kKeyBits; ++i)
    if (bits[i]) words[i / 32] |= 1u << (i % 32);
  return words;
}

inline uint32_t flow_hash1(const FlowKey& key) { return crc32c_bits(key_hash_input(key)); }
inline uint32_t flow_hash2(const FlowKey& key) { return crc32_bits(key_hash_input(key)); }

inline uint32_t flow_fingerprint(uint32_t hash1, uint32_t hash2) {
  uint32_t swapped = (hash2 << 16) | (hash2 >> 16);
  return hash1 ^ swapped;
}

// Cache set: the top log2(slots / 4) bits of hash1 (hash1[31:21] at 8,192 slots)
inline uint32_t cache_set(uint32_t hash1, uint32_t slots = 8192) {
  int set_bits = 0;
  while ((4u << set_bits) < slots) ++set_bits;
  if (set_bits == 0) return 0;
  return hash1 >> (32 - set_bits);
}

// Candidate buckets A and B for 2^buckets_log2 buckets
inline uint32_t bucket_a(uint32_t hash1, int buckets_log2) {
  return buckets_log2 >= 32 ? hash1 : hash1 & ((1u << buckets_log2) - 1u);
}
inline uint32_t bucket_b(uint32_t hash2, int buckets_log2) {
  return buckets_log2 >= 32 ? hash2 : hash2 & ((1u << buckets_log2) - 1u);
}

inline uint32_t flow_index(uint32_t bucket, uint32_t way) { return bucket * 4 + way; }

struct FlowHashes {
  uint32_t hash1 = 0;
  uint32_t hash2 = 0;
  uint32_t fingerprint = 0;
  uint32_t set = 0;
  uint32_t bucket_a = 0;
  uint32_t bucket_b = 0;
};

inline FlowHashes flow_hashes(const FlowKey& key, int buckets_log2, uint32_t slots = 8192) {
  FlowHashes hashes;
  hashes.hash1 = flow_hash1(key);
  hashes.hash2 = flow_hash2(key);
  hashes.fingerprint = flow_fingerprint(hashes.hash1, hashes.hash2);
  hashes.set = cache_set(hashes.hash1, slots);
  hashes.bucket_a = bucket_a(hashes.hash1, buckets_log2);
  hashes.bucket_b = bucket_b(hashes.hash2, buckets_log2);
  return hashes;
}

}  // namespace mw_ref
