# Choices made in the reference functions

The reference functions follow the interface decisions and the include files. Where those
leave a case open, we chose as listed below, so that the specification can state it.

## Parser (mw_ref_parse.h)

- The frame status is the first that applies: MAC error, oversize (more than 9,216 bytes),
  runt (fewer than 60 bytes), truncated (Ethernet header plus IP length beyond the frame end).
  Truncation is judged only when the IP length was read from a header of the right version.
- PSTAT_OK is given only to TCP and UDP packets that are not IP fragments, so FLOWPKT equals
  PSTAT == PSTAT_OK. PSTAT_NONFLOW covers non-IP ethertypes, other IP protocols, IPv4
  fragments (MF set or a non-zero offset) and IPv6 packets with a fragment header.
- PSTAT_PARSE_ERR covers a frame under 14 bytes, a cut VLAN tag, a third VLAN tag, a fixed IP
  header that is not in the frame, an IP version that differs from the ethertype, an IHL under
  5, an IPv4 total length under the header length, a fourth IPv6 extension header, a TCP data
  offset under 5, and any header that runs past the frame end or past the IP length.
- PSTAT_HDR_LONG is given when any header (IPv4 options, an extension header, the TCP or UDP
  header) ends beyond byte 256 of the frame. This is checked before the frame end and the IP
  length, because the parser sees only the first 256 bytes. A payload offset of exactly 256
  is still PSTAT_OK.
- VLAN tags 0x8100 and 0x88A8 are accepted in either order. Extension headers 0, 43 and 60
  are accepted at any position, each (length + 1) × 8 bytes long.
- The IPv4 header checksum and the UDP length field are not checked. The payload length is
  always taken from the IP length, so Ethernet padding is not payload.
- When the status is not PSTAT_OK, ports, TCP sequence, TCP flags, payload offset and payload
  length are zero. Addresses and the IPv6 flag are filled in once the fixed IP header was read.
  The protocol is the last protocol or next-header value read (44 for an IPv6 fragment).
- Non-IP frames and frames that fail before the IP header carry an all-zero key.

## Key and hashes (mw_ref_crc.h)

- An address is a 128-bit number whose bit 127 is the MSB of the first address byte on the
  wire. key[296:0] = {ipv6, proto, dport, sport, dst_ip, src_ip}.
- For other cache sizes the set is the top log2(slots / 4) bits of hash1.

## Header classifier (mw_ref_hcl.h)

- The classifier reads the START fields as the parser wrote them, whatever the parse status.
  A packet that is not a flow therefore has ports and flags zero.
- A frame without an IP header (a non-IP ethertype, or a parse error before the fixed IP
  header was read) matches no header rule. The START fields cannot show this today, because
  PSTAT_NONFLOW and PSTAT_PARSE_ERR each cover frames with and without an IP header. START
  bit 31 is free and could carry an IP-valid flag from mw_prs.
- A prefix length runs from 0 to 128. An IPv4 prefix a.b.c.d/n is ::ffff:a.b.c.d/(96 + n).
- A flags test passes when (flags & mask) == (value & mask). The vector without flags ignores
  the test.
- The header list holds the 16 lowest IDs of the vector without flags. It overflows when 17 or
  more rules match. Its rule group is that of the first ID, or 0 for an empty list.
- HO_VALID is set when any rule of the vector with flags carries any action bit. HO_RULE is the
  lowest such ID with the alert bit, or, when none alerts, the lowest such ID with any action
  bit. This keeps the alert record naming an alerting rule. The header-only verdict is BLOCK
  when a block bit is present, else DROP when a drop bit is present.

## Rule evaluation (mw_ref_rule.h)

- Each content event first enters the matched set, then triggers the checks of its rule list.
  The event's own content counts as present in those checks even when the set was full.
- A content rule list holds every rule that names the content, once, lowest rule ID first. An
  event of a content that is not shared costs one check per rule in that list.
- A shared content has one group per (content, header ID) pair, holding the rules that name
  both. Its event reads the shared index once per header ID of the flow's list, reads one group
  line per 16 rules of each group found, and takes a full check of every rule in those groups
  whose other contents are all in the set by ID. `checks` counts the full checks (the
  ``RUL_CHECK`` pulses), `group_checks` the index reads and group lines. Sharing changes the
  cost, never the matched rules.
- A rule with no content is never matched by mw_rul. Header-only actions are given per header
  rule in mw_hcl's action masks.
- The verdict ranks BLOCK above DROP above PASS. The unused code 3 ranks as PASS.
- EN_RUL_RULE is the lowest matched rule ID with the winning verdict. EN_RUL_ACT is the
  winning verdict with the alert and mirror bits ORed over all matched rules.
- The set after a packet is committed only at an END with good status.
- A rule carries no modifiers or one per content, in the order of its contents. Flags are
  offset (1), depth (2), distance (4) and within (8). With S the start and E the end offset of
  an occurrence (E = S + length - 1) and P the end offset of the occurrence used for the rule's
  previous content (-1 for its first content):
  offset needs S >= offset, depth needs E + 1 <= depth + (offset when its flag is set, else 0),
  distance needs S >= P + 1 + distance, and within needs E - P <= within. Depth counts from
  the offset, and within from the previous occurrence's end whether or not distance is set,
  as the specification's Positional modifiers section states.
- Every occurrence is tried. The occurrences are the set's entries of the content and the
  event's own. A rule's contents are present when occurrences can be chosen for them in rule
  order, each meeting its modifier against the one chosen before. A content that is not
  positional keeps only its first entry, so its later occurrences count only in their own
  event's checks.
- Offset and distance need the content's length (`RuleSet::lengths`). Depth and within use
  the end offset alone.

## Search and anchors (mw_ref_search.h, mw_ref_bloom.h)

- Matches are ordered by start offset, then end offset, then content ID. The end offset is the
  stream offset of the last byte.
- Case folding maps A to Z onto a to z and leaves every other byte alone.
- In the H3 index, byte 0 is the first (oldest) byte of the window and bit 0 its LSB.
- A window that would reach before the first byte of the flow's stream (tail count too small)
  never hits.
- A Bloom table word at {class, hash, word} holds partition bits 512 × word to
  512 × word + 511, with data bit i for partition bit 512 × word + i.
