// Frame parser: Ethernet, two VLAN tags, IPv4 with options, IPv6 with extension headers, TCP, UDP
#include <cstdio>

#include "mw_model.h"

namespace mw {

namespace {

constexpr uint16_t kTypeIpv4 = 0x0800;
constexpr uint16_t kTypeIpv6 = 0x86DD;
constexpr uint16_t kTypeVlan = 0x8100;
constexpr uint16_t kTypeQinq = 0x88A8;
constexpr int kMaxVlans = 2;
constexpr int kMaxExtensions = 3;

uint16_t be16(const uint8_t* p) { return uint16_t(p[0] << 8 | p[1]); }
uint32_t be32(const uint8_t* p) { return uint32_t(p[0]) << 24 | p[1] << 16 | p[2] << 8 | p[3]; }

}  // namespace

// Each header is first checked against the 256 bytes the parser sees, then against the frame
// and the IP length. Fields past the IP header stay zero unless the status is OK.
Parsed parse_frame(const uint8_t* frame, size_t length, const Config& config) {
  Parsed parsed;
  size_t limit = config.max_header_bytes;
  size_t position = 12;
  if (length < 14) return parsed;

  // VLAN tags
  uint16_t type = be16(frame + position);
  while (type == kTypeVlan || type == kTypeQinq) {
    if (parsed.vlan_count == kMaxVlans || length < position + 6) return parsed;
    parsed.vlan_count++;
    position += 4;
    type = be16(frame + position);
  }
  position += 2;

  if (type != kTypeIpv4 && type != kTypeIpv6) {
    parsed.status = ParseStatus::kNonFlow;
    return parsed;
  }

  // a header ending at end: long, cut, or fine
  size_t ip_end = 0;
  auto check = [&](size_t end) {
    if (end > limit) {
      parsed.status = ParseStatus::kHeaderTooLong;
      return false;
    }
    if (end > length || (ip_end && end > ip_end)) {
      parsed.status = ParseStatus::kError;
      return false;
    }
    return true;
  };

  // network header
  int proto = -1;
  if (type == kTypeIpv4) {
    if (!check(position + 20)) return parsed;
    const uint8_t* ip = frame + position;
    size_t header_length = (ip[0] & 0xF) * 4;
    size_t total = be16(ip + 2);
    if ((ip[0] >> 4) != 4 || header_length < 20 || total < header_length) return parsed;
    parsed.ip_version = 4;
    proto = ip[9];
    parsed.key.proto = uint8_t(proto);
    parsed.key.src[10] = parsed.key.src[11] = 0xFF;
    parsed.key.dst[10] = parsed.key.dst[11] = 0xFF;
    for (int i = 0; i < 4; i++) {
      parsed.key.src[12 + i] = ip[12 + i];
      parsed.key.dst[12 + i] = ip[16 + i];
    }
    uint16_t fragment = be16(ip + 6);
    parsed.fragment = (fragment & 0x2000) || (fragment & 0x1FFF);
    parsed.truncated = position + total > length;
    if (!check(position + header_length)) return parsed;
    ip_end = position + total;
    position += header_length;
  } else {
    if (!check(position + 40)) return parsed;
    const uint8_t* ip = frame + position;
    if ((ip[0] >> 4) != 6) return parsed;
    parsed.ip_version = 6;
    for (int i = 0; i < 16; i++) {
      parsed.key.src[i] = ip[8 + i];
      parsed.key.dst[i] = ip[24 + i];
    }
    proto = ip[6];
    parsed.key.proto = uint8_t(proto);
    parsed.truncated = position + 40 + be16(ip + 4) > length;
    ip_end = position + 40 + be16(ip + 4);
    position += 40;
    int extensions = 0;
    while (proto == 0 || proto == 43 || proto == 60) {
      if (extensions == kMaxExtensions || !check(position + 8)) return parsed;
      size_t extension_length = (size_t(frame[position + 1]) + 1) * 8;
      if (!check(position + extension_length)) return parsed;
      extensions++;
      proto = frame[position];
      parsed.key.proto = uint8_t(proto);
      position += extension_length;
    }
    parsed.fragment = proto == 44;
  }

  // transport header
  if (parsed.fragment || (proto != 6 && proto != 17)) {
    parsed.status = ParseStatus::kNonFlow;
    return parsed;
  }
  size_t header_length = 8;
  if (proto == 6) {
    if (!check(position + 20)) return parsed;
    header_length = (frame[position + 12] >> 4) * 4;
    if (header_length < 20 || !check(position + header_length)) return parsed;
  } else if (!check(position + 8)) {
    return parsed;
  }
  parsed.status = ParseStatus::kOk;
  parsed.key.sport = be16(frame + position);
  parsed.key.dport = be16(frame + position + 2);
  if (proto == 6) {
    parsed.seq = be32(frame + position + 4);
    parsed.ack = be32(frame + position + 8);
    parsed.tcp_flags = frame[position + 13];
  }
  parsed.payload_offset = position + header_length;
  parsed.payload_length = ip_end - parsed.payload_offset;
  return parsed;
}

bool FlowKey::operator<(const FlowKey& other) const {
  if (src != other.src) return src < other.src;
  if (dst != other.dst) return dst < other.dst;
  if (sport != other.sport) return sport < other.sport;
  if (dport != other.dport) return dport < other.dport;
  return proto < other.proto;
}

bool FlowKey::operator==(const FlowKey& other) const {
  return src == other.src && dst == other.dst && sport == other.sport && dport == other.dport &&
         proto == other.proto;
}

namespace {

std::string address_text(const Address& a) {
  char text[64];
  bool mapped = true;
  for (int i = 0; i < 10; i++) mapped = mapped && a[i] == 0;
  mapped = mapped && a[10] == 0xFF && a[11] == 0xFF;
  if (mapped) {
    std::snprintf(text, sizeof text, "%d.%d.%d.%d", a[12], a[13], a[14], a[15]);
    return text;
  }
  std::string out;
  for (int i = 0; i < 16; i += 2) {
    std::snprintf(text, sizeof text, "%s%x", i ? ":" : "", a[i] << 8 | a[i + 1]);
    out += text;
  }
  return out;
}

}  // namespace

std::string FlowKey::text() const {
  return address_text(src) + " " + std::to_string(sport) + " " + address_text(dst) + " " + std::to_string(dport) +
         " " + std::to_string(proto);
}

}  // namespace mw
