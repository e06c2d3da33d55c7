// Reference frame parser: parse status, flow key, payload and frame status
#pragma once

#include <cstdint>
#include <vector>

#include "mw_ref_crc.h"

namespace mw_ref {

// Parse status and frame status codes of mw_stream.vh
constexpr int kPstatOk = 0;
constexpr int kPstatNonflow = 1;
constexpr int kPstatParseErr = 2;
constexpr int kPstatHdrLong = 3;

constexpr int kFstatGood = 0;
constexpr int kFstatMacErr = 1;
constexpr int kFstatTrunc = 2;
constexpr int kFstatOversize = 3;
constexpr int kFstatRunt = 4;

constexpr int kFrameBytesMax = 9216;
constexpr int kFrameBytesMin = 60;
constexpr int kHeaderBytesMax = 256;
constexpr int kIpv6ExtMax = 3;

constexpr uint16_t kEtherVlan = 0x8100;
constexpr uint16_t kEtherQinq = 0x88A8;
constexpr uint16_t kEtherIpv4 = 0x0800;
constexpr uint16_t kEtherIpv6 = 0x86DD;

constexpr uint8_t kProtoHopByHop = 0;
constexpr uint8_t kProtoTcp = 6;
constexpr uint8_t kProtoUdp = 17;
constexpr uint8_t kProtoRouting = 43;
constexpr uint8_t kProtoFragment = 44;
constexpr uint8_t kProtoDestOptions = 60;

struct ParseResult {
  int pstat = kPstatParseErr;
  bool flowpkt = false;
  FlowKey key;
  uint32_t hash1 = 0;
  uint32_t hash2 = 0;
  int vlans = 0;
  int ip_version = 0;  // 4 or 6 once the fixed IP header was read, else 0
  int l3_offset = 0;
  int ip_length = 0;  // IP total length, fixed header included; 0 when unknown
  bool fragment = false;
  int ext_headers = 0;
  int payload_offset = 0;
  int payload_length = 0;
  uint32_t tcp_seq = 0;
  uint8_t tcp_flags = 0;
  int frame_length = 0;
  int fstat = kFstatGood;
};

namespace parse_detail {

inline int read16(const std::vector<uint8_t>& frame, int offset) { return (frame[offset] << 8) | frame[offset + 1]; }

inline uint32_t read32(const std::vector<uint8_t>& frame, int offset) {
  return (uint32_t(frame[offset]) << 24) | (uint32_t(frame[offset + 1]) << 16) | (uint32_t(frame[offset + 2]) << 8) |
         uint32_t(frame[offset + 3]);
}

// Header check order: past the 256-byte window, past the frame, past the IP length
inline int header_fits(int header_end, int frame_length, int ip_end) {
  if (header_end > kHeaderBytesMax) return kPstatHdrLong;
  if (header_end > frame_length) return kPstatParseErr;
  if (ip_end >= 0 && header_end > ip_end) return kPstatParseErr;
  return kPstatOk;
}

// Frame status from lengths alone; the MAC error flag comes from the MAC
inline int frame_status(int frame_length, int ip_end, bool mac_error) {
  if (mac_error) return kFstatMacErr;
  if (frame_length > kFrameBytesMax) return kFstatOversize;
  if (frame_length < kFrameBytesMin) return kFstatRunt;
  if (ip_end > frame_length) return kFstatTrunc;
  return kFstatGood;
}

}  // namespace parse_detail

// Parse one Ethernet frame without FCS
inline ParseResult parse_frame(const std::vector<uint8_t>& frame, bool mac_error = false) {
  using namespace parse_detail;
  ParseResult result;
  const int length = static_cast<int>(frame.size());
  result.frame_length = length;
  int ip_end = -1;

  auto finish = [&](int pstat) {
    result.pstat = pstat;
    result.flowpkt = pstat == kPstatOk;
    if (!result.flowpkt) {
      result.payload_offset = 0;
      result.payload_length = 0;
      result.key.sport = 0;
      result.key.dport = 0;
      result.tcp_seq = 0;
      result.tcp_flags = 0;
    }
    result.hash1 = flow_hash1(result.key);
    result.hash2 = flow_hash2(result.key);
    result.fstat = frame_status(length, ip_end, mac_error);
    return result;
  };

  // Ethernet and up to two VLAN tags
  if (length < 14) return finish(kPstatParseErr);
  int offset = 12;
  int ethertype = read16(frame, offset);
  while (ethertype == kEtherVlan || ethertype == kEtherQinq) {
    if (result.vlans == 2 || offset + 6 > length) return finish(kPstatParseErr);
    offset += 4;
    ++result.vlans;
    ethertype = read16(frame, offset);
  }
  offset += 2;
  result.l3_offset = offset;
  if (ethertype != kEtherIpv4 && ethertype != kEtherIpv6) return finish(kPstatNonflow);

  uint8_t proto = 0;
  if (ethertype == kEtherIpv4) {
    // IPv4 with options, checksum not checked
    if (offset + 20 > length) return finish(kPstatParseErr);
    if ((frame[offset] >> 4) != 4) return finish(kPstatParseErr);
    int header_length = (frame[offset] & 0x0F) * 4;
    result.ip_version = 4;
    result.ip_length = read16(frame, offset + 2);
    ip_end = offset + result.ip_length;
    result.key.src = ipv4_mapped(frame[offset + 12], frame[offset + 13], frame[offset + 14], frame[offset + 15]);
    result.key.dst = ipv4_mapped(frame[offset + 16], frame[offset + 17], frame[offset + 18], frame[offset + 19]);
    proto = frame[offset + 9];
    result.key.proto = proto;
    int fragment_field = read16(frame, offset + 6);
    result.fragment = (fragment_field & 0x3FFF) != 0;  // MF or a non-zero offset
    if (header_length < 20 || result.ip_length < header_length) return finish(kPstatParseErr);
    int status = header_fits(offset + header_length, length, ip_end);
    if (status != kPstatOk) return finish(status);
    offset += header_length;
  } else {
    // IPv6 and up to three extension headers
    if (offset + 40 > length) return finish(kPstatParseErr);
    if ((frame[offset] >> 4) != 6) return finish(kPstatParseErr);
    result.key.ipv6 = true;
    result.ip_version = 6;
    result.ip_length = 40 + read16(frame, offset + 4);
    ip_end = offset + result.ip_length;
    for (int i = 0; i < 16; ++i) {
      result.key.src[i] = frame[offset + 8 + i];
      result.key.dst[i] = frame[offset + 24 + i];
    }
    proto = frame[offset + 6];
    result.key.proto = proto;
    offset += 40;
    while (proto == kProtoHopByHop || proto == kProtoRouting || proto == kProtoDestOptions) {
      if (result.ext_headers == kIpv6ExtMax) return finish(kPstatParseErr);
      int status = header_fits(offset + 2, length, ip_end);
      if (status != kPstatOk) return finish(status);
      int ext_length = (frame[offset + 1] + 1) * 8;
      status = header_fits(offset + ext_length, length, ip_end);
      if (status != kPstatOk) return finish(status);
      proto = frame[offset];
      result.key.proto = proto;
      offset += ext_length;
      ++result.ext_headers;
    }
    if (proto == kProtoFragment) result.fragment = true;
  }

  // Not a flow: other protocol or an IP fragment
  if ((proto != kProtoTcp && proto != kProtoUdp) || result.fragment) return finish(kPstatNonflow);

  // TCP or UDP
  if (proto == kProtoTcp) {
    int status = header_fits(offset + 20, length, ip_end);
    if (status != kPstatOk) return finish(status);
    int data_offset = (frame[offset + 12] >> 4) * 4;
    if (data_offset < 20) return finish(kPstatParseErr);
    status = header_fits(offset + data_offset, length, ip_end);
    if (status != kPstatOk) return finish(status);
    result.key.sport = static_cast<uint16_t>(read16(frame, offset));
    result.key.dport = static_cast<uint16_t>(read16(frame, offset + 2));
    result.tcp_seq = read32(frame, offset + 4);
    result.tcp_flags = frame[offset + 13];
    offset += data_offset;
  } else {
    int status = header_fits(offset + 8, length, ip_end);
    if (status != kPstatOk) return finish(status);
    result.key.sport = static_cast<uint16_t>(read16(frame, offset));
    result.key.dport = static_cast<uint16_t>(read16(frame, offset + 2));
    offset += 8;
  }
  result.payload_offset = offset;
  result.payload_length = ip_end - offset;
  return finish(kPstatOk);
}

}  // namespace mw_ref
