// Self-test of mw_ref_crc.h
#include "../mw_ref_crc.h"

#include <string>

#include "ref_check.h"

using namespace mw_ref;

static std::vector<uint8_t> text_bytes(const std::string& text) {
  return std::vector<uint8_t>(text.begin(), text.end());
}

static uint32_t reflect(uint32_t value, int width) {
  uint32_t out = 0;
  for (int i = 0; i < width; ++i)
    if ((value >> i) & 1u) out |= 1u << (width - 1 - i);
  return out;
}

// The reflected catalogue CRCs equal ours over bit-reversed bytes, reflected, with a final XOR
static uint32_t reflected_catalogue_crc(const std::vector<uint8_t>& bytes, uint32_t poly) {
  std::vector<uint8_t> reversed;
  for (uint8_t byte : bytes) reversed.push_back(static_cast<uint8_t>(reflect(byte, 8)));
  return reflect(crc_bits(bytes_msb_first(reversed), poly), 32) ^ 0xFFFFFFFFu;
}

int main() {
  // catalogue check values over "123456789"
  std::vector<uint8_t> check = text_bytes("123456789");
  REF_CHECK_EQ(crc32_bytes(check), 0x0376E6E7u);  // CRC-32/MPEG-2
  REF_CHECK_EQ(reflected_catalogue_crc(check, kPolyCrc32), 0xCBF43926u);   // CRC-32/ISO-HDLC
  REF_CHECK_EQ(reflected_catalogue_crc(check, kPolyCrc32c), 0xE3069283u);  // CRC-32/ISCSI
  REF_CHECK_EQ(crc32_bytes({}), 0xFFFFFFFFu);

  // key bit positions
  FlowKey key;
  key.src[15] = 0x01;
  std::vector<bool> bits = key_bits(key);
  REF_CHECK(bits[0]);
  key = FlowKey();
  key.src[0] = 0x80;
  REF_CHECK(key_bits(key)[127]);
  key = FlowKey();
  key.dst[15] = 0x01;
  REF_CHECK(key_bits(key)[128]);
  key = FlowKey();
  key.sport = 0x8001;
  REF_CHECK(key_bits(key)[256] && key_bits(key)[271]);
  key = FlowKey();
  key.dport = 0x0001;
  REF_CHECK(key_bits(key)[272]);
  key = FlowKey();
  key.proto = 0x80;
  REF_CHECK(key_bits(key)[295]);
  key = FlowKey();
  key.ipv6 = true;
  REF_CHECK(key_bits(key)[296]);
  REF_CHECK_EQ(key_words(key)[9], 1u << (296 - 288));
  REF_CHECK_EQ(key_hash_input(key).size(), 304u);
  REF_CHECK(key_hash_input(key)[7]);

  // hash over the key written as 38 big-endian bytes
  key.ipv6 = false;
  key.proto = 6;
  key.sport = 49152;
  key.dport = 80;
  key.src = ipv4_mapped(10, 0, 0, 1);
  key.dst = ipv4_mapped(192, 168, 1, 2);
  std::vector<uint8_t> packed = {0, key.proto, 0, 80, 0xC0, 0x00};
  packed.insert(packed.end(), key.dst.begin(), key.dst.end());
  packed.insert(packed.end(), key.src.begin(), key.src.end());
  REF_CHECK_EQ(packed.size(), 38u);
  REF_CHECK_EQ(flow_hash1(key), crc32c_bytes(packed));
  REF_CHECK_EQ(flow_hash2(key), crc32_bytes(packed));
  std::printf("example key 10.0.0.1:49152 -> 192.168.1.2:80 tcp: hash1 %08x hash2 %08x\n", flow_hash1(key),
              flow_hash2(key));

  // derived values
  REF_CHECK_EQ(flow_fingerprint(0x00000000u, 0x12345678u), 0x56781234u);
  REF_CHECK_EQ(flow_fingerprint(0xFFFF0000u, 0x0000FFFFu), 0x00000000u);
  REF_CHECK_EQ(cache_set(0xFFE00000u), 0x7FFu);
  REF_CHECK_EQ(cache_set(0x001FFFFFu), 0u);
  REF_CHECK_EQ(cache_set(0x80000000u, 1024), 0x80u);
  REF_CHECK_EQ(bucket_a(0xDEADBEEFu, 10), 0x2EFu);
  REF_CHECK_EQ(bucket_b(0xDEADBEEFu, 20), 0xDBEEFu);
  REF_CHECK_EQ(flow_index(5, 3), 23u);
  FlowHashes hashes = flow_hashes(key, 20);
  REF_CHECK_EQ(hashes.set, hashes.hash1 >> 21);
  REF_CHECK_EQ(hashes.bucket_a, hashes.hash1 & 0xFFFFFu);
  REF_CHECK_EQ(hashes.bucket_b, hashes.hash2 & 0xFFFFFu);

  return ref_result("test-ref crc");
}
