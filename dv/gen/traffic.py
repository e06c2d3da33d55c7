#!/usr/bin/env python3
"""Seeded pcap generator: TCP and UDP flows with planted contents and TCP corner cases."""

import argparse
import ipaddress
import json
import random
import struct
import sys

from scapy.layers.inet import IP, TCP, UDP, ICMP, IPOption_NOP, IPOption_RR
from scapy.layers.inet6 import IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

import mwrules

START_TIME = 1700000000
MIN_FRAME = 60
MAX_SEGMENT = 9000
MAPPED_PREFIX = 0xFFFF << 32


def segment_size(rng, max_size):
    roll = rng.random()
    if roll < 0.2:
        size = rng.randint(1, 64)
    elif roll < 0.7:
        size = rng.randint(65, 1460)
    elif roll < 0.9:
        size = rng.randint(1461, 4000)
    else:
        size = rng.randint(4001, MAX_SEGMENT)
    return min(size, max_size)


def vary_case(rng, data):
    return bytes(b ^ 0x20 if (0x41 <= b <= 0x5A or 0x61 <= b <= 0x7A) and rng.random() < 0.5 else b
                 for b in data)


def address_text(value):
    address = ipaddress.IPv6Address(value)
    if address.ipv4_mapped is not None:
        return str(address.ipv4_mapped)
    return str(address)


class Endpoints:
    def __init__(self, version, src, dst, sport, dport, proto):
        self.version = version
        self.src = src
        self.dst = dst
        self.sport = sport
        self.dport = dport
        self.proto = proto

    def reverse(self):
        return Endpoints(self.version, self.dst, self.src, self.dport, self.sport, self.proto)

    def key(self):
        return {"version": self.version, "src": self.src, "dst": self.dst, "sport": self.sport,
                "dport": self.dport, "proto": self.proto}


class Builder:
    """Frame encapsulation shared by every packet of one conversation"""

    def __init__(self, rng, counter):
        self.rng = rng
        self.counter = counter
        tags = rng.choices((0, 1, 2), (0.6, 0.25, 0.15))[0]
        self.vlans = [rng.randint(1, 4094) for _ in range(tags)]
        self.outer_type = rng.choice((0x8100, 0x88A8))
        self.ip_options = rng.random() < 0.3
        self.extensions = []
        if rng.random() < 0.5:
            chain = rng.choice((["hop", "dst", "route"], ["hop", "route", "dst"], ["hop"], ["dst"],
                                ["route"], ["hop", "dst"], ["route", "dst"]))
            self.extensions = chain
        self.tcp_timestamps = rng.random() < 0.3
        self.router = rng.getrandbits(32)

    def frame(self, ends, payload=b"", seq=0, ack=0, flags="", ip_flags=0, fragment_offset=0):
        frame = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
        types = [self.outer_type] + [0x8100] * (len(self.vlans) - 1)
        if self.vlans:
            frame.type = types[0]
            for index, vid in enumerate(self.vlans):
                tag = Dot1Q(vlan=vid, prio=index)
                if index + 1 < len(self.vlans):
                    tag.type = types[index + 1]
                frame = frame / tag

        self.counter[0] += 1
        if ends.version == 4:
            options = []
            if self.ip_options:
                routers = [str(ipaddress.IPv4Address((self.router + i) & 0xFFFFFFFF))
                           for i in range(1 + self.router % 8)]
                options = [IPOption_NOP(), IPOption_RR(routers=routers)]
            network = IP(src=address_text(ends.src), dst=address_text(ends.dst), id=self.counter[0] & 0xFFFF,
                         ttl=64, options=options, flags=ip_flags, frag=fragment_offset)
        else:
            network = IPv6(src=address_text(ends.src), dst=address_text(ends.dst), hlim=64)
            for kind in self.extensions:
                if kind == "hop":
                    network = network / IPv6ExtHdrHopByHop()
                elif kind == "dst":
                    network = network / IPv6ExtHdrDestOpt()
                else:
                    network = network / IPv6ExtHdrRouting(addresses=["2001:db8::99"], segleft=0)

        if ends.proto == 6:
            options = [("NOP", None), ("NOP", None), ("Timestamp", (self.counter[0], 0))] \
                if self.tcp_timestamps else []
            transport = TCP(sport=ends.sport, dport=ends.dport, seq=seq & 0xFFFFFFFF,
                            ack=ack & 0xFFFFFFFF, flags=flags, window=65535, options=options)
        elif ends.proto == 17:
            transport = UDP(sport=ends.sport, dport=ends.dport)
        else:
            transport = ICMP(id=self.counter[0] & 0xFFFF)
        packet = frame / network / transport
        if payload:
            packet = packet / Raw(load=payload)
        wire = bytes(packet)
        if len(wire) < MIN_FRAME:
            wire += bytes(MIN_FRAME - len(wire))
        return wire


class Generator:
    def __init__(self, args):
        self.args = args
        self.rng = random.Random(args.seed)
        self.counter = [0]
        self.rule_set = mwrules.read(args.rules) if args.rules else None
        self.rules_by_header = {}
        self.content_ids = []
        if self.rule_set:
            self.content_ids = sorted(self.rule_set.contents)
            for rule in self.rule_set.rules.values():
                if rule.contents:
                    self.rules_by_header.setdefault(rule.hid, []).append(rule)
        self.used = set()
        self.plans = []

    def endpoints(self, proto, header=None):
        rng = self.rng
        if header is None and self.rule_set and rng.random() < 0.8:
            candidates = [h for h in self.rule_set.headers.values() if h.proto in (-1, proto)]
            header = rng.choice(candidates) if candidates else None
        for _ in range(100):
            if header:
                dst = header.dst | (rng.getrandbits(128 - header.dst_len) if header.dst_len < 128 else 0)
                src_len = header.src_len
                src = header.src | (rng.getrandbits(128 - src_len) if src_len < 128 else 0)
                sport = rng.randint(*header.sport)
                dport = rng.randint(*header.dport)
            else:
                dst = src = None
                sport = rng.randint(1024, 65535)
                dport = rng.choice((80, 443, 53, 25, 8080, rng.randint(1, 65535)))
            ipv4 = dst is None and rng.random() < 0.6 or dst is not None and (dst >> 32) == 0xFFFF
            if ipv4:
                dst = dst if dst is not None else MAPPED_PREFIX | rng.getrandbits(32)
                if src is None or (src >> 32) != 0xFFFF:
                    src = MAPPED_PREFIX | (0xC0A80000 | rng.getrandbits(16))
            else:
                dst = dst if dst is not None else (0x20010DB8 << 96) | rng.getrandbits(96)
                if src is None or (src >> 32) == 0xFFFF or src_len == 0:
                    src = (0x20010DB8FFFF << 80) | rng.getrandbits(80)
            if sport == 0 or dport == 0:
                continue
            ends = Endpoints(4 if ipv4 else 6, src, dst, sport, dport, proto)
            identity = (ends.version, min(src, dst), max(src, dst), proto)
            if identity not in self.used:
                self.used.add(identity)
                return ends, header
        raise RuntimeError("no free endpoints")

    def content_bytes(self, cid):
        content = self.rule_set.contents[cid]
        data = vary_case(self.rng, content.data) if content.nocase else content.data
        return cid, data, content.anchor_class

    def pick_plants(self, header):
        """Contents of one rule of the flow's header, or one content"""
        rng = self.rng
        if not self.rule_set:
            return None, [(None, rng.randbytes(rng.randint(4, 64)), 4)]
        if header:
            rules = self.rules_by_header.get(header.hid, [])
            if rules and rng.random() < 0.6:
                rule = rng.choice(rules)
                return rule.rid, [self.content_bytes(ref.cid) for ref in rule.contents]
        return None, [self.content_bytes(rng.choice(self.content_ids))]

    def stream_with_plants(self, header, length, corner):
        """Random stream with contents planted at chosen offsets, and the boundaries they need"""
        rng = self.rng
        stream = bytearray(rng.randbytes(length))
        planted = []
        boundaries = set()
        position = rng.randint(0, 64)
        while position < length and len(planted) < self.args.plants:
            rid, picks = self.pick_plants(header)
            if position + sum(len(data) + 64 for _, data, _ in picks) > length:
                break
            for cid, data, anchor in picks:
                stream[position:position + len(data)] = data
                entry = {"cid": cid, "offset": position, "length": len(data), "anchor": anchor}
                if rid is not None:
                    entry["rule"] = rid
                kind = rng.choice(corner) if corner else "none"
                if kind == "three" and len(data) >= 3:
                    first = rng.randint(1, len(data) - 2)
                    second = rng.randint(first + 1, len(data) - 1)
                    boundaries.update((position + first, position + second))
                    entry["split"] = "three"
                elif kind == "anchor" and len(data) > anchor:
                    boundaries.update((position + anchor, position + anchor + 1))
                    entry["split"] = "anchor"
                planted.append(entry)
                position += len(data) + rng.randint(0, 64)
            position += rng.randint(0, 3000)
        return stream, planted, boundaries

    def segments(self, length, boundaries):
        cuts = sorted(b for b in boundaries if 0 < b < length)
        result = []
        position = 0
        while position < length:
            end = position + segment_size(self.rng, length - position)
            for cut in cuts:
                if position < cut < end:
                    end = cut
                    break
            result.append((position, end))
            position = end
        return result

    def tcp_conversation(self):
        rng = self.rng
        ends, header = self.endpoints(6)
        back = ends.reverse()
        build = Builder(rng, self.counter)
        client_isn = rng.getrandbits(32) if rng.random() < 0.9 else 0xFFFFFFFF - rng.randint(0, 3000)
        server_isn = rng.getrandbits(32)

        length = rng.choice((0, rng.randint(1, 2000), rng.randint(2000, 30000), rng.randint(30000, 80000)))
        stream, planted, boundaries = self.stream_with_plants(header, length, ["three", "anchor", "none"])
        pieces = self.segments(length, boundaries)
        reply_length = rng.choice((0, 0, rng.randint(1, 3000)))
        reply = rng.randbytes(reply_length)

        packets = []
        client_next = client_isn + 1
        packets.append(build.frame(ends, seq=client_isn, flags="S"))
        packets.append(build.frame(back, seq=server_isn, ack=client_next, flags="SA"))
        packets.append(build.frame(ends, seq=client_next, ack=server_isn + 1, flags="A"))

        # data, with retransmissions and reordering chosen per segment
        order = list(range(len(pieces)))
        if self.args.reorder and len(order) > 2 and rng.random() < 0.5:
            k = rng.randrange(len(order) - 1)
            order[k], order[k + 1] = order[k + 1], order[k]
        sent = []
        for index in order:
            start, end = pieces[index]
            seq = client_next + start
            overlap = min(start, rng.randint(1, 200)) if rng.random() < 0.08 else 0
            # A segment sent ahead of its predecessor is held, and its first copy of the
            # overlapped bytes would win, where tshark keeps the predecessor's. No overlap then.
            if index and order.index(index) < order.index(index - 1):
                overlap = 0
            if overlap:
                # overlapping retransmission with different old bytes
                data = rng.randbytes(overlap) + bytes(stream[start:end])
                packets.append(build.frame(ends, data, seq=seq - overlap, ack=server_isn + 1, flags="PA"))
            else:
                packets.append(build.frame(ends, bytes(stream[start:end]), seq=seq, ack=server_isn + 1,
                                           flags="PA"))
            sent.append((start, end))
            roll = rng.random()
            if roll < 0.04 and sent:
                old_start, old_end = rng.choice(sent)
                packets.append(build.frame(ends, bytes(stream[old_start:old_end]), seq=client_next + old_start,
                                           ack=server_isn + 1, flags="PA"))
            elif roll < 0.07 and sent and not self.args.reorder:
                old_start, old_end = rng.choice(sent)
                packets.append(build.frame(ends, rng.randbytes(old_end - old_start), seq=client_next + old_start,
                                           ack=server_isn + 1, flags="PA"))
            if rng.random() < 0.2:
                # the receiver acks only the bytes it has without a gap
                covered = 0
                for low, high in sorted(sent):
                    if low > covered:
                        break
                    covered = max(covered, high)
                packets.append(build.frame(back, seq=server_isn + 1, ack=client_next + covered, flags="A"))

        if reply:
            packets.append(build.frame(back, reply, seq=server_isn + 1, ack=client_next + length, flags="PA"))
        close = rng.random()
        if close < 0.8:
            packets.append(build.frame(ends, seq=client_next + length, ack=server_isn + 1 + reply_length,
                                       flags="FA"))
            packets.append(build.frame(back, seq=server_isn + 1 + reply_length, ack=client_next + length + 1,
                                       flags="FA"))
            packets.append(build.frame(ends, seq=client_next + length + 1, ack=server_isn + 2 + reply_length,
                                       flags="A"))
        elif close < 0.9:
            packets.append(build.frame(ends, seq=client_next + length, flags="R"))

        self.plans.append({"key": ends.key(), "isn": client_isn, "length": length, "planted": planted,
                           "pieces": pieces, "reordered": order != sorted(order)})
        if reply:
            self.plans.append({"key": back.key(), "isn": server_isn, "length": reply_length, "planted": [],
                               "pieces": [(0, reply_length)], "reordered": False})
        return packets

    def udp_conversation(self):
        rng = self.rng
        ends, header = self.endpoints(17)
        build = Builder(rng, self.counter)
        packets = []
        datagrams = []
        for index in range(rng.randint(1, 12)):
            size = rng.randint(1, 1472) if rng.random() < 0.9 else rng.randint(1473, 8972)
            payload, planted, _ = self.stream_with_plants(header, size, None)
            packets.append(build.frame(ends, bytes(payload)))
            datagrams.append({"length": size, "planted": planted})
        self.plans.append({"key": ends.key(), "datagrams": datagrams})
        return packets

    def other_packets(self):
        rng = self.rng
        ends, _ = self.endpoints(1)
        build = Builder(rng, self.counter)
        build.extensions = []
        ends.version = 4 if (ends.src >> 32) == 0xFFFF else 6
        packets = [build.frame(ends, rng.randbytes(rng.randint(0, 100)))]

        # first fragment of a UDP datagram carries no flow
        udp = Endpoints(ends.version, ends.src, ends.dst, ends.sport, ends.dport, 17)
        if udp.version == 4:
            packets.append(build.frame(udp, rng.randbytes(64), ip_flags=1))
        return packets

    def quiet_endpoints(self, proto, rule=None):
        """Endpoints whose header list holds the rule's header and that carry no header-only action"""
        header = self.rule_set.headers[rule.hid] if rule else None
        for _ in range(200):
            ends, _ = self.endpoints(proto, header)
            matches = mwrules.header_matches(self.rule_set, ends.src, ends.dst, ends.sport, ends.dport, proto)
            back = mwrules.header_matches(self.rule_set, ends.dst, ends.src, ends.dport, ends.sport, proto)
            if any(hid in self.header_only for hid in matches + back):
                continue
            if rule is None or rule.hid in matches[:16]:
                return ends
        raise RuntimeError("no endpoints for a directed case")

    def find_rule(self, verdict, proto=6):
        for rid in sorted(self.rule_set.rules):
            rule = self.rule_set.rules[rid]
            header = self.rule_set.headers[rule.hid]
            if (rule.action.split("+")[0] == verdict and 1 <= len(rule.contents) <= 3 and header.proto in (-1, proto)
                    and not any(ref.positional() for ref in rule.contents)
                    and all(len(self.rule_set.contents[ref.cid].data) <= 200 for ref in rule.contents)):
                return rule
        raise RuntimeError(f"the rule set has no {verdict} rule for a directed case")

    def corner(self):
        """Directed flows one after another, each with the outcomes the plan expects"""
        rng = self.rng
        frames = []
        expects = []
        self.header_only = {r.hid for r in self.rule_set.rules.values() if not r.contents}

        def emit(frame, **expect):
            if expect:
                expects.append(dict(packet=len(frames), **expect))
            frames.append(frame)

        def flow(stream, cuts, planted, rule=None, proto=6):
            ends = self.quiet_endpoints(proto, rule)
            build = Builder(rng, self.counter)
            isn = rng.getrandbits(32)
            emit(build.frame(ends, seq=isn, flags="S"))
            bounds = [0] + sorted(cuts) + [len(stream)]
            pieces = [(a, b) for a, b in zip(bounds, bounds[1:]) if b > a]
            self.plans.append({"key": ends.key(), "isn": isn, "length": len(stream), "planted": planted,
                               "pieces": pieces, "reordered": False})
            return ends, build, isn + 1, pieces

        def content(cid):
            return self.rule_set.contents[cid]

        def plant(stream, at, cid, **extra):
            data = content(cid).data
            stream[at:at + len(data)] = data
            return dict(cid=cid, offset=at, length=len(data), anchor=content(cid).anchor_class, **extra)

        # patterns over three segments, anchor ending in the third or in the first, and an
        # anchor in the last byte before a 1-byte segment
        long_ids = [c.cid for c in self.rule_set.contents.values()
                    if 24 <= len(c.data) <= 200 and c.data != b"A" * 100]
        stream = bytearray(rng.randbytes(1000))
        planted = [plant(stream, 100, long_ids[0]), plant(stream, 300, long_ids[1]), plant(stream, 600, long_ids[2])]
        first, second = content(long_ids[1]).anchor_class, content(long_ids[2]).anchor_class
        cuts = [101, 102, 300 + first, 303 + first, 600 + second, 601 + second]
        ends, build, base, pieces = flow(stream, cuts, planted)
        for a, b in pieces:
            emit(build.frame(ends, bytes(stream[a:b]), seq=base + a, flags="PA"), dropped=False)

        # an overlapping retransmission whose old bytes differ: the first copy wins
        cid = next(c.cid for c in self.rule_set.contents.values() if 8 <= len(c.data) <= 40)
        stream = bytearray(rng.randbytes(600))
        planted = [plant(stream, 400, cid)]
        fake = bytearray(stream)
        planted.append(plant(fake, 260, cid, trimmed=True))
        ends, build, base, pieces = flow(stream, [300], planted)
        emit(build.frame(ends, bytes(stream[:300]), seq=base, flags="PA"), dropped=False)
        emit(build.frame(ends, bytes(fake[250:600]), seq=base + 250, flags="PA"), dropped=False, scanned=(300, 600))

        # a dropped segment and its retransmission
        rule = self.find_rule("drop")
        stream = bytearray(rng.randbytes(3000))
        planted = []
        at = 1100
        for ref in rule.contents:
            planted.append(plant(stream, at, ref.cid, rule=rule.rid))
            at += len(content(ref.cid).data) + 10
        ends, build, base, pieces = flow(stream, [1000, 2000], planted, rule)
        emit(build.frame(ends, bytes(stream[:1000]), seq=base, flags="PA"), dropped=False)
        emit(build.frame(ends, bytes(stream[1000:2000]), seq=base + 1000, flags="PA"), dropped=True, reason="rule")
        emit(build.frame(ends, bytes(stream[1000:2000]), seq=base + 1000, flags="PA"), dropped=True, reason="tcp")
        emit(build.frame(ends, bytes(stream[2000:]), seq=base + 2000, flags="PA"), dropped=False)
        emit(build.frame(ends, bytes(stream[500:1500]), seq=base + 500, flags="PA"), dropped=True, reason="tcp")

        # block flow
        rule = self.find_rule("block")
        stream = bytearray(rng.randbytes(1000))
        planted = []
        at = 50
        for ref in rule.contents:
            planted.append(plant(stream, at, ref.cid, rule=rule.rid))
            at += len(content(ref.cid).data) + 10
        ends, build, base, pieces = flow(stream, [500], planted, rule)
        emit(build.frame(ends, bytes(stream[:500]), seq=base, flags="PA"), dropped=True, reason="rule")
        emit(build.frame(ends, bytes(stream[500:]), seq=base + 500, flags="PA"), dropped=True, reason="blocked")
        emit(build.frame(ends, seq=base + 1000, flags="FA"), dropped=True, reason="blocked")

        # strings starting 15 and 16 bytes before a boundary
        wide = [c.cid for c in self.rule_set.contents.values()
                if c.anchor_class == 16 and 20 <= len(c.data) <= 80 and c.data != b"A" * 100]
        stream = bytearray(rng.randbytes(400))
        planted = [plant(stream, 200 - 15, wide[0]), plant(stream, 300 - 16, wide[1])]
        ends, build, base, pieces = flow(stream, [200, 300], planted)
        for a, b in pieces:
            emit(build.frame(ends, bytes(stream[a:b]), seq=base + a, flags="PA"))

        # a run of one byte against a self-anchoring string
        run = next((c for c in self.rule_set.contents.values() if c.data == b"A" * 100), None)
        if run:
            stream = bytearray(b"A" * 1000)
            planted = [dict(cid=run.cid, offset=i, length=100, anchor=run.anchor_class) for i in range(901)]
            ends, build, base, pieces = flow(stream, [], planted)
            emit(build.frame(ends, bytes(stream), seq=base, flags="PA"))

        # strings sharing a prefix, split after it and sent as 1-byte segments
        family = [c for c in self.rule_set.contents.values() if c.data.startswith(b"/cgi-bin/")]
        if family:
            request = bytearray(b"GET ")
            planted = []
            for c in family:
                planted.append(dict(cid=c.cid, offset=len(request), length=len(c.data), anchor=c.anchor_class))
                request += c.data + b" "
            cuts = [p["offset"] + 9 for p in planted]
            ends, build, base, pieces = flow(request, cuts, planted)
            for a, b in pieces:
                emit(build.frame(ends, bytes(request[a:b]), seq=base + a, flags="PA"))
            ends, build, base, pieces = flow(request, list(range(1, len(request))), [dict(p) for p in planted])
            for a, b in pieces:
                emit(build.frame(ends, bytes(request[a:b]), seq=base + a, flags="PA"))

        # a jumbo segment with a string in its last bytes
        stream = bytearray(rng.randbytes(9000))
        planted = [plant(stream, 9000 - len(content(cid).data), cid)]
        ends, build, base, pieces = flow(stream, [], planted)
        emit(build.frame(ends, bytes(stream), seq=base, flags="PA"), dropped=False)

        # an out-of-order segment takes the fail mode
        stream = bytearray(rng.randbytes(1500))
        ends, build, base, pieces = flow(stream, [500, 1000], [])
        emit(build.frame(ends, bytes(stream[:500]), seq=base, flags="PA"))
        emit(build.frame(ends, bytes(stream[1000:]), seq=base + 1000, flags="PA"))
        self.plans[-1]["reordered"] = True

        # bad frames and parse errors
        ends = self.quiet_endpoints(6)
        build = Builder(rng, self.counter)
        build.vlans, build.ip_options, build.tcp_timestamps = [], False, False
        ends.version = 4 if (ends.src >> 32) == 0xFFFF else 6
        headers = 14 + (20 if ends.version == 4 else 40) + 20
        emit(build.frame(ends, rng.randbytes(9217 - headers), seq=1, flags="PA"), dropped=True, reason="frame")
        frame = bytearray(build.frame(ends, rng.randbytes(100), seq=1, flags="PA"))
        length_at = 16 if ends.version == 4 else 18
        frame[length_at:length_at + 2] = (int.from_bytes(frame[length_at:length_at + 2], "big") + 50).to_bytes(2, "big")
        emit(bytes(frame), dropped=True, reason="frame")
        if ends.version == 4:
            frame = bytearray(build.frame(ends, rng.randbytes(100), seq=1, flags="PA"))
            frame[14] = 0x44
            emit(bytes(frame), dropped=False)
        build.vlans = [10, 20, 30]
        emit(build.frame(ends, rng.randbytes(100), seq=1, flags="PA"), dropped=False)
        emit(build.frame(ends, seq=1, flags="A")[:59], dropped=True, reason="frame")

        # headers ending beyond byte 256
        six = Endpoints(6, (0x20010DB8FFFF << 80) | rng.getrandbits(80), (0x20010DB8 << 96) | rng.getrandbits(96),
                        rng.randint(1024, 65535), 80, 6)
        packet = (Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
                  / IPv6(src=address_text(six.src), dst=address_text(six.dst))
                  / IPv6ExtHdrHopByHop(options=[PadN(optdata=bytes(220))])
                  / TCP(sport=six.sport, dport=six.dport, seq=1, flags="PA") / Raw(load=rng.randbytes(40)))
        emit(bytes(packet), dropped=False)
        return frames, expects

    def run(self):
        if self.args.profile == "corner":
            frames, expects = self.corner()
            self.write(frames)
            self.write_plan(len(frames), expects)
            return len(frames)

        conversations = []
        for _ in range(self.args.flows):
            roll = self.rng.random()
            if roll < self.args.udp:
                conversations.append(self.udp_conversation())
            elif roll < self.args.udp + 0.05:
                conversations.append(self.other_packets())
            else:
                conversations.append(self.tcp_conversation())

        # interleave conversations, keeping the order inside each
        frames = []
        positions = [0] * len(conversations)
        live = [i for i, c in enumerate(conversations) if c]
        while live:
            weights = [len(conversations[i]) - positions[i] for i in live]
            pick = self.rng.choices(live, weights)[0]
            frames.append(conversations[pick][positions[pick]])
            positions[pick] += 1
            if positions[pick] == len(conversations[pick]):
                live.remove(pick)
        self.write(frames)
        self.write_plan(len(frames), [])
        return len(frames)

    def write(self, frames):
        with open(self.args.out, "wb") as writer:
            writer.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1))
            for count, frame in enumerate(frames):
                writer.write(struct.pack("<IIII", START_TIME + count // 1000000, count % 1000000, len(frame),
                                         len(frame)))
                writer.write(frame)

    def write_plan(self, count, expects):
        if not self.args.plan:
            return
        options = [a for a in sys.argv[1:] if a != self.args.out and a != self.args.plan and a not in ("--out", "--plan")]
        with open(self.args.plan, "w") as out:
            json.dump({"generator": " ".join(["dv/gen/traffic.py"] + options), "packets": count,
                       "flows": self.plans, "expects": expects}, out, indent=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--flows", type=int, default=40)
    parser.add_argument("--udp", type=float, default=0.2, help="share of UDP conversations")
    parser.add_argument("--rules", help="rule set whose headers and contents the flows use")
    parser.add_argument("--plants", type=int, default=8, help="most contents planted per stream")
    parser.add_argument("--reorder", action="store_true", help="swap one pair of segments in some flows")
    parser.add_argument("--profile", choices=("mixed", "corner"), default="mixed",
                        help="random interleaved flows, or directed corner cases one after another")
    parser.add_argument("--out", required=True)
    parser.add_argument("--plan", help="JSON list of flows and planted contents")
    args = parser.parse_args()
    count = Generator(args).run()
    print(f"{args.out}: {count} packets")


if __name__ == "__main__":
    main()
