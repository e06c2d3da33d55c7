# Rule-set text format shared by the generators, read also by the C++ model
#
# content ID CASE CLASS HEX          CASE is c (case-sensitive) or i, CLASS is 4, 8 or 16
# header ID GROUP SRC/LEN DST/LEN SPORT_LO-SPORT_HI DPORT_LO-DPORT_HI PROTO FLAGS/MASK
#                                    addresses in IPv6 text, IPv4 as ::ffff:a.b.c.d,
#                                    prefix length over 128 bits, PROTO a number or *
# rule ID ACTION HEADER [CONTENT[,offset=N][,depth=N][,distance=N][,within=N]] ...
#                                    ACTION is pass, drop or block, optionally +alert, +mirror

import ipaddress
from dataclasses import dataclass, field


@dataclass
class Content:
    cid: int
    data: bytes
    nocase: bool
    anchor_class: int


@dataclass
class Header:
    hid: int
    group: int
    src: int
    src_len: int
    dst: int
    dst_len: int
    sport: tuple
    dport: tuple
    proto: int  # -1 for any
    flags: int
    flags_mask: int


@dataclass
class ContentRef:
    cid: int
    offset: int = None
    depth: int = None
    distance: int = None
    within: int = None

    def positional(self):
        return any(v is not None for v in (self.offset, self.depth, self.distance, self.within))


@dataclass
class Rule:
    rid: int
    action: str
    hid: int
    contents: list = field(default_factory=list)


@dataclass
class RuleSet:
    contents: dict = field(default_factory=dict)
    headers: dict = field(default_factory=dict)
    rules: dict = field(default_factory=dict)


def addr_text(value):
    address = ipaddress.IPv6Address(value)
    if address.ipv4_mapped is not None:
        return "::ffff:" + str(address.ipv4_mapped)
    return str(address)


def addr_value(text):
    return int(ipaddress.IPv6Address(text))


def mapped(ipv4_text):
    return (0xFFFF << 32) | int(ipaddress.IPv4Address(ipv4_text))


def format_header(h):
    proto = "*" if h.proto < 0 else str(h.proto)
    return (f"header {h.hid} {h.group} {addr_text(h.src)}/{h.src_len} "
            f"{addr_text(h.dst)}/{h.dst_len} {h.sport[0]}-{h.sport[1]} "
            f"{h.dport[0]}-{h.dport[1]} {proto} {h.flags:#04x}/{h.flags_mask:#04x}")


def format_ref(ref):
    text = str(ref.cid)
    for name in ("offset", "depth", "distance", "within"):
        value = getattr(ref, name)
        if value is not None:
            text += f",{name}={value}"
    return text


def write(path, rule_set, title):
    with open(path, "w") as out:
        out.write(f"# {title}\n")
        for c in rule_set.contents.values():
            out.write(f"content {c.cid} {'i' if c.nocase else 'c'} {c.anchor_class} {c.data.hex()}\n")
        for h in rule_set.headers.values():
            out.write(format_header(h) + "\n")
        for r in rule_set.rules.values():
            refs = " ".join(format_ref(ref) for ref in r.contents)
            out.write(f"rule {r.rid} {r.action} {r.hid} {refs}".rstrip() + "\n")


def parse_ref(text):
    parts = text.split(",")
    ref = ContentRef(int(parts[0]))
    for part in parts[1:]:
        name, value = part.split("=")
        setattr(ref, name, int(value))
    return ref


def read(path):
    rule_set = RuleSet()
    with open(path) as source:
        for line in source:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "content":
                c = Content(int(words[1]), bytes.fromhex(words[4]), words[2] == "i", int(words[3]))
                rule_set.contents[c.cid] = c
            elif words[0] == "header":
                src, src_len = words[3].split("/")
                dst, dst_len = words[4].split("/")
                sport = tuple(int(v) for v in words[5].split("-"))
                dport = tuple(int(v) for v in words[6].split("-"))
                flags, mask = words[8].split("/")
                h = Header(int(words[1]), int(words[2]), addr_value(src), int(src_len),
                           addr_value(dst), int(dst_len), sport, dport,
                           -1 if words[7] == "*" else int(words[7]), int(flags, 16), int(mask, 16))
                rule_set.headers[h.hid] = h
            elif words[0] == "rule":
                r = Rule(int(words[1]), words[2], int(words[3]), [parse_ref(w) for w in words[4:]])
                rule_set.rules[r.rid] = r
            else:
                raise ValueError(f"{path}: unknown record {words[0]}")
    return rule_set


def header_matches(rule_set, src, dst, sport, dport, proto, flags=None):
    """Header rules accepting a packet, lowest ID first; flags None leaves TCP flags out"""
    def inside(value, prefix, length):
        return length == 0 or (value >> (128 - length)) == (prefix >> (128 - length))

    matches = []
    for h in sorted(rule_set.headers.values(), key=lambda h: h.hid):
        if not inside(src, h.src, h.src_len) or not inside(dst, h.dst, h.dst_len):
            continue
        if h.proto >= 0 and h.proto != proto:
            continue
        if not (h.sport[0] <= sport <= h.sport[1] and h.dport[0] <= dport <= h.dport[1]):
            continue
        if flags is not None and (flags & h.flags_mask) != h.flags:
            continue
        matches.append(h.hid)
    return matches
