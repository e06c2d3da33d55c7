// Self-test of mw_ref_parse.h
#include "../mw_ref_parse.h"

#include "ref_check.h"

using namespace mw_ref;

using Bytes = std::vector<uint8_t>;

static void put16(Bytes& bytes, int value) {
  bytes.push_back(static_cast<uint8_t>(value >> 8));
  bytes.push_back(static_cast<uint8_t>(value));
}

static void put32(Bytes& bytes, uint32_t value) {
  put16(bytes, static_cast<int>(value >> 16));
  put16(bytes, static_cast<int>(value & 0xFFFF));
}

static Bytes ethernet(const std::vector<int>& tags, int ethertype) {
  Bytes frame = {0x02, 0, 0, 0, 0, 1, 0x02, 0, 0, 0, 0, 2};
  for (int tpid : tags) {
    put16(frame, tpid);
    put16(frame, 0x0064);
  }
  put16(frame, ethertype);
  return frame;
}

static Bytes tcp_header(int sport, int dport, uint32_t seq, uint8_t flags, int option_bytes = 0) {
  Bytes header;
  put16(header, sport);
  put16(header, dport);
  put32(header, seq);
  put32(header, 0);
  header.push_back(static_cast<uint8_t>(((20 + option_bytes) / 4) << 4));
  header.push_back(flags);
  put16(header, 1024);
  put32(header, 0);
  for (int i = 0; i < option_bytes; ++i) header.push_back(1);
  return header;
}

static Bytes udp_header(int sport, int dport, int payload) {
  Bytes header;
  put16(header, sport);
  put16(header, dport);
  put16(header, 8 + payload);
  put16(header, 0);
  return header;
}

// IPv4 header with options; total length covers l4 and payload unless given
static Bytes ipv4(int proto, int option_bytes, int l4_and_payload, int fragment_field = 0, int total = -1) {
  Bytes header;
  header.push_back(static_cast<uint8_t>(0x40 | ((20 + option_bytes) / 4)));
  header.push_back(0);
  put16(header, total >= 0 ? total : 20 + option_bytes + l4_and_payload);
  put16(header, 0x1234);
  put16(header, fragment_field);
  header.push_back(64);
  header.push_back(static_cast<uint8_t>(proto));
  put16(header, 0xBEEF);  // wrong checksum on purpose
  Bytes addresses = {10, 1, 2, 3, 192, 168, 7, 9};
  header.insert(header.end(), addresses.begin(), addresses.end());
  for (int i = 0; i < option_bytes; ++i) header.push_back(1);
  return header;
}

static Bytes ipv6(int next, int after_fixed) {
  Bytes header = {0x60, 0, 0, 0};
  put16(header, after_fixed);
  header.push_back(static_cast<uint8_t>(next));
  header.push_back(64);
  for (int i = 0; i < 16; ++i) header.push_back(static_cast<uint8_t>(0x20 + i));
  for (int i = 0; i < 16; ++i) header.push_back(static_cast<uint8_t>(0x40 + i));
  return header;
}

static Bytes extension(int next, int length_units) {
  Bytes header = {static_cast<uint8_t>(next), static_cast<uint8_t>(length_units)};
  header.resize((length_units + 1) * 8, 0);
  return header;
}

static Bytes payload(int count) {
  Bytes bytes;
  for (int i = 0; i < count; ++i) bytes.push_back(static_cast<uint8_t>('a' + i % 26));
  return bytes;
}

static Bytes cat(std::initializer_list<Bytes> parts) {
  Bytes all;
  for (const Bytes& part : parts) all.insert(all.end(), part.begin(), part.end());
  return all;
}

int main() {
  // TCP over IPv4, two VLAN tags, IPv4 options, TCP options
  {
    Bytes l4 = cat({tcp_header(49152, 80, 0x01020304u, 0x18, 12), payload(100)});
    Bytes frame = cat({ethernet({kEtherQinq, kEtherVlan}, kEtherIpv4), ipv4(6, 8, int(l4.size())), l4});
    ParseResult parsed = parse_frame(frame);
    REF_CHECK_EQ(parsed.pstat, kPstatOk);
    REF_CHECK(parsed.flowpkt);
    REF_CHECK_EQ(parsed.vlans, 2);
    REF_CHECK_EQ(parsed.l3_offset, 22);
    REF_CHECK_EQ(parsed.payload_offset, 22 + 28 + 32);
    REF_CHECK_EQ(parsed.payload_length, 100);
    REF_CHECK_EQ(parsed.tcp_seq, 0x01020304u);
    REF_CHECK_EQ(parsed.tcp_flags, 0x18);
    REF_CHECK(!parsed.key.ipv6);
    REF_CHECK_EQ(parsed.key.proto, 6);
    REF_CHECK_EQ(parsed.key.sport, 49152);
    REF_CHECK_EQ(parsed.key.dport, 80);
    REF_CHECK(parsed.key.src == ipv4_mapped(10, 1, 2, 3));
    REF_CHECK(parsed.key.dst == ipv4_mapped(192, 168, 7, 9));
    REF_CHECK_EQ(parsed.hash1, flow_hash1(parsed.key));
    REF_CHECK_EQ(parsed.fstat, kFstatGood);
  }

  // UDP over IPv4, padded to 60 bytes; the payload length comes from the IP length
  {
    Bytes l4 = cat({udp_header(53, 5353, 2), payload(2)});
    Bytes frame = cat({ethernet({}, kEtherIpv4), ipv4(17, 0, int(l4.size())), l4});
    REF_CHECK_EQ(frame.size(), 44u);
    REF_CHECK_EQ(parse_frame(frame).fstat, kFstatRunt);
    frame.resize(60, 0);
    ParseResult parsed = parse_frame(frame);
    REF_CHECK_EQ(parsed.pstat, kPstatOk);
    REF_CHECK(parsed.flowpkt);
    REF_CHECK_EQ(parsed.payload_offset, 42);
    REF_CHECK_EQ(parsed.payload_length, 2);
    REF_CHECK_EQ(parsed.tcp_seq, 0u);
    REF_CHECK_EQ(parsed.fstat, kFstatGood);
  }

  // IPv4 fragments and other protocols are not flows
  {
    Bytes l4 = cat({tcp_header(1, 2, 3, 0x10), payload(40)});
    Bytes more = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, int(l4.size()), 0x2000), l4});
    ParseResult parsed = parse_frame(more);
    REF_CHECK_EQ(parsed.pstat, kPstatNonflow);
    REF_CHECK(!parsed.flowpkt);
    REF_CHECK(parsed.fragment);
    REF_CHECK_EQ(parsed.key.sport, 0);
    REF_CHECK_EQ(parsed.key.proto, 6);
    REF_CHECK(parsed.key.src == ipv4_mapped(10, 1, 2, 3));
    REF_CHECK_EQ(parsed.payload_offset, 0);
    REF_CHECK_EQ(parsed.tcp_flags, 0);
    Bytes later = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, int(l4.size()), 0x0010), l4});
    REF_CHECK(!parse_frame(later).flowpkt);
    Bytes dont_fragment = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, int(l4.size()), 0x4000), l4});
    REF_CHECK(parse_frame(dont_fragment).flowpkt);
    Bytes icmp = cat({ethernet({}, kEtherIpv4), ipv4(1, 0, 40), payload(40)});
    parsed = parse_frame(icmp);
    REF_CHECK_EQ(parsed.pstat, kPstatNonflow);
    REF_CHECK(!parsed.flowpkt);
    REF_CHECK_EQ(parsed.key.proto, 1);
  }

  // Non-IP frames, a third VLAN tag, short and malformed headers
  {
    Bytes arp = cat({ethernet({}, 0x0806), payload(46)});
    REF_CHECK_EQ(parse_frame(arp).pstat, kPstatNonflow);
    Bytes three_tags = cat({ethernet({kEtherQinq, kEtherVlan, kEtherVlan}, kEtherIpv4), payload(60)});
    REF_CHECK_EQ(parse_frame(three_tags).pstat, kPstatParseErr);
    REF_CHECK_EQ(parse_frame(payload(13)).pstat, kPstatParseErr);
    Bytes short_ip = cat({ethernet({}, kEtherIpv4), payload(19)});
    REF_CHECK_EQ(parse_frame(short_ip).pstat, kPstatParseErr);
    Bytes wrong_version = cat({ethernet({}, kEtherIpv6), ipv4(6, 0, 40), payload(40)});
    REF_CHECK_EQ(parse_frame(wrong_version).pstat, kPstatParseErr);
    Bytes bad_ihl = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, 40), payload(40)});
    bad_ihl[14] = 0x44;
    REF_CHECK_EQ(parse_frame(bad_ihl).pstat, kPstatParseErr);
    Bytes bad_data_offset = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, 40), tcp_header(1, 2, 3, 0), payload(20)});
    bad_data_offset[34 + 12] = 0x40;
    REF_CHECK_EQ(parse_frame(bad_data_offset).pstat, kPstatParseErr);
    Bytes tcp_past_ip = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, 10), tcp_header(1, 2, 3, 0), payload(20)});
    REF_CHECK_EQ(parse_frame(tcp_past_ip).pstat, kPstatParseErr);
  }

  // Frame status: truncated and oversize
  {
    Bytes l4 = cat({tcp_header(1, 2, 3, 0x10), payload(100)});
    Bytes frame = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, int(l4.size())), l4});
    frame.resize(frame.size() - 1);
    ParseResult parsed = parse_frame(frame);
    REF_CHECK_EQ(parsed.pstat, kPstatOk);
    REF_CHECK_EQ(parsed.fstat, kFstatTrunc);
    REF_CHECK_EQ(parsed.payload_length, 100);
    Bytes jumbo_l4 = cat({tcp_header(1, 2, 3, 0x10), payload(9216 - 54)});
    Bytes jumbo = cat({ethernet({}, kEtherIpv4), ipv4(6, 0, int(jumbo_l4.size())), jumbo_l4});
    REF_CHECK_EQ(jumbo.size(), 9216u);
    REF_CHECK_EQ(parse_frame(jumbo).fstat, kFstatGood);
    jumbo.push_back(0);
    REF_CHECK_EQ(parse_frame(jumbo).fstat, kFstatOversize);
    REF_CHECK_EQ(parse_frame(jumbo, true).fstat, kFstatMacErr);
  }

  // IPv6 with three extension headers, then a fourth
  {
    Bytes l4 = cat({tcp_header(443, 50000, 0xFFFFFFF0u, 0x02), payload(10)});
    Bytes chain = cat({extension(43, 1), extension(60, 0), extension(6, 2)});
    Bytes frame = cat({ethernet({kEtherVlan}, kEtherIpv6), ipv6(0, int(chain.size() + l4.size())), chain, l4});
    ParseResult parsed = parse_frame(frame);
    REF_CHECK_EQ(parsed.pstat, kPstatOk);
    REF_CHECK(parsed.flowpkt);
    REF_CHECK(parsed.key.ipv6);
    REF_CHECK_EQ(parsed.ext_headers, 3);
    REF_CHECK_EQ(parsed.payload_offset, 18 + 40 + 16 + 8 + 24 + 20);
    REF_CHECK_EQ(parsed.payload_length, 10);
    REF_CHECK_EQ(parsed.key.src[0], 0x20);
    REF_CHECK_EQ(parsed.key.dst[15], 0x4F);
    REF_CHECK_EQ(parsed.key.sport, 443);

    Bytes four = cat({extension(43, 0), extension(60, 0), extension(60, 0), extension(6, 0)});
    frame = cat({ethernet({}, kEtherIpv6), ipv6(0, int(four.size() + l4.size())), four, l4});
    REF_CHECK_EQ(parse_frame(frame).pstat, kPstatParseErr);

    Bytes fragment = cat({extension(44, 0), Bytes{6, 0, 0, 1, 0, 0, 0, 1}});
    frame = cat({ethernet({}, kEtherIpv6), ipv6(60, int(fragment.size() + l4.size())), fragment, l4});
    parsed = parse_frame(frame);
    REF_CHECK_EQ(parsed.pstat, kPstatNonflow);
    REF_CHECK(!parsed.flowpkt);
    REF_CHECK(parsed.fragment);
    REF_CHECK(parsed.key.ipv6);
    REF_CHECK_EQ(parsed.key.proto, 44);
  }

  // Headers past 256 bytes
  {
    Bytes l4 = cat({tcp_header(1, 2, 3, 0x10), payload(10)});
    Bytes exact = cat({extension(6, 22)});  // 14 + 40 + 184 + 20 = 258
    Bytes frame = cat({ethernet({}, kEtherIpv6), ipv6(0, int(exact.size() + l4.size())), exact, l4});
    REF_CHECK_EQ(parse_frame(frame).pstat, kPstatHdrLong);
    Bytes fits = cat({extension(6, 21)});  // 14 + 40 + 176 + 20 = 250
    frame = cat({ethernet({}, kEtherIpv6), ipv6(0, int(fits.size() + l4.size())), fits, l4});
    REF_CHECK_EQ(parse_frame(frame).pstat, kPstatOk);
    Bytes fits_options = cat({extension(6, 21)});  // TCP header with options ends at 262
    Bytes l4_options = cat({tcp_header(1, 2, 3, 0x10, 12), payload(10)});
    frame = cat({ethernet({}, kEtherIpv6), ipv6(0, int(fits_options.size() + l4_options.size())), fits_options,
                 l4_options});
    REF_CHECK_EQ(parse_frame(frame).pstat, kPstatHdrLong);
    Bytes long_ext = cat({extension(6, 40)});
    frame = cat({ethernet({}, kEtherIpv6), ipv6(0, int(long_ext.size() + l4.size())), long_ext, l4});
    ParseResult parsed = parse_frame(frame);
    REF_CHECK_EQ(parsed.pstat, kPstatHdrLong);
    REF_CHECK(!parsed.flowpkt);
    REF_CHECK_EQ(parsed.fstat, kFstatGood);
  }

  return ref_result("test-ref parse");
}
