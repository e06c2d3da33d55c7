#!/usr/bin/env python3
"""Random rule-set generator, deterministic from its seed."""

import argparse
import random
import sys

import mwrules

# share of strings per length band (low, high, weight)
LENGTH_MIX = (
    (4, 7, 0.33),
    (8, 15, 0.25),
    (16, 31, 0.24),
    (32, 127, 0.12),
    (128, 511, 0.04),
    (512, 1024, 0.02),
)

WORDS = (b"GET ", b"POST ", b"HTTP/1.1", b"Host: ", b"User-Agent: ", b"cmd.exe", b"/bin/sh",
         b"passwd", b"admin", b"select ", b"union ", b"<script>", b"%00", b"../", b"login",
         b"Content-Length: ", b"\x90\x90\x90\x90", b"\x00\x00\x00\x01", b"SSH-2.0-", b"USER ")

COMMON_PORTS = (21, 22, 23, 25, 53, 80, 110, 123, 143, 161, 443, 445, 993, 1433, 3306, 3389, 5060,
                8080, 8443)

# payload bytes for printable strings
PRINTABLE = bytes(range(0x20, 0x7F))


def pick_length(rng):
    roll = rng.random()
    for low, high, weight in LENGTH_MIX:
        if roll < weight:
            return rng.randint(low, high)
        roll -= weight
    return rng.randint(LENGTH_MIX[-1][0], LENGTH_MIX[-1][1])


def random_string(rng, length):
    style = rng.random()
    if style < 0.45:
        data = bytes(rng.choice(PRINTABLE) for _ in range(length))
    elif style < 0.75 or length > 64:
        data = rng.randbytes(length)
    else:
        parts = bytearray()
        while len(parts) < length:
            parts += rng.choice(WORDS) if rng.random() < 0.5 else rng.randbytes(rng.randint(1, 6))
        data = bytes(parts[:length])
    return data


def special_strings(case_pair):
    # self-anchoring run, shared prefixes and the longest string
    strings = [(b"A" * 100, False)]
    strings += [(b"/cgi-bin/" + name, False)
                for name in (b"phf", b"wrap", b"test-cgi", b"handler", b"php.cgi")]
    strings += [(bytes((i * 7 + 3) & 0xFF for i in range(1024)), False)]
    if case_pair:
        strings += [(b"ExecSql", False), (b"ExecSql", True)]
    return strings


def crc32c_msb(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte << 24
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1EDC6F41) if crc & 0x80000000 else crc << 1
            crc &= 0xFFFFFFFF
    return crc


def balance_classes(lengths):
    """Short strings have no choice, 8-15 go to class 8 up to a third, 16+ to the emptiest"""
    target = (len(lengths) + 2) // 3
    classes = [0] * len(lengths)
    load = {4: 0, 8: 0, 16: 0}
    for i in sorted(range(len(lengths)), key=lambda i: lengths[i]):
        if lengths[i] < 8:
            choice = 4
        elif lengths[i] < 16:
            choice = 8 if load[8] < target else 4
        else:
            choice = min((16, 8, 4), key=lambda c: load[c])
        classes[i] = choice
        load[choice] += 1
    return classes


class AnchorTable:
    """One VER_INDEX entry per distinct folded anchor, at most 8 strings behind it, one case rule"""

    LIMIT = 8

    def __init__(self, twins=False):
        self.index = {}
        self.groups = {}
        self.twins = twins  # strings with different case rules may share an anchor

    def fits(self, data, nocase, anchor_class):
        anchor = data[:anchor_class].lower()
        slot = (anchor_class, crc32c_msb(anchor) & 0x7FFF)
        owner = self.index.get(slot)
        if owner is None:
            return True
        if owner != anchor:
            return False
        cases, count = self.groups[(anchor_class, anchor)]
        return count < self.LIMIT and (self.twins or cases == nocase)

    def add(self, data, nocase, anchor_class):
        anchor = data[:anchor_class].lower()
        self.index[(anchor_class, crc32c_msb(anchor) & 0x7FFF)] = anchor
        cases, count = self.groups.get((anchor_class, anchor), (nocase, 0))
        self.groups[(anchor_class, anchor)] = (cases, count + 1)


def make_contents(rng, count, nocase_share, case_pair):
    specials = special_strings(case_pair)[:count]
    lengths = [len(data) for data, _ in specials] + [pick_length(rng) for _ in range(count - len(specials))]
    classes = balance_classes(lengths)
    table = AnchorTable(twins=case_pair)
    seen = set()
    contents = {}
    for i, length in enumerate(lengths):
        anchor_class = classes[i]
        if i < len(specials):
            data, nocase = specials[i]
            choices = [c for c in (anchor_class, 4, 8, 16) if c <= length]
            anchor_class = next(c for c in choices if table.fits(data, nocase, c))
        else:
            nocase = rng.random() < nocase_share
            while True:
                data = random_string(rng, length)
                key = data.lower() if nocase else data
                if (key, nocase) not in seen and table.fits(data, nocase, anchor_class):
                    break
        seen.add((data.lower() if nocase else data, nocase))
        table.add(data, nocase, anchor_class)
        contents[i] = mwrules.Content(i, data, nocase, anchor_class)
    return contents


def distinct_headers(rng, count):
    """Host routes and single ports, all distinct, so each group fills its 513 intervals"""
    headers = {}
    addresses = rng.sample(range(1, 1 << 20), 2 * count)
    ports = rng.sample(range(1, 65536), 2 * count)
    for hid in range(count):
        src = mwrules.mapped("192.168.0.0") | (addresses[2 * hid] & 0xFFFF)
        dst = mwrules.mapped("10.0.0.0") | addresses[2 * hid + 1]
        sport = (ports[2 * hid], ports[2 * hid])
        dport = (ports[2 * hid + 1], ports[2 * hid + 1])
        headers[hid] = mwrules.Header(hid, rng.randrange(16), src, 128, dst, 128, sport, dport,
                                      rng.choice((6, 17, -1)), 0, 0)
    return headers


def make_headers(rng, count):
    headers = {}
    dst_seen = set()
    for hid in range(count):
        while True:
            if rng.random() < 0.7:
                length = rng.randint(12, 32)
                base = mwrules.mapped("10.0.0.0") | rng.getrandbits(20)
                dst_len = 96 + length
            else:
                dst_len = rng.randint(32, 128)
                base = (0x20010DB8 << 96) | rng.getrandbits(96)
            dst = base & ~((1 << (128 - dst_len)) - 1)
            if (dst, dst_len) not in dst_seen:
                dst_seen.add((dst, dst_len))
                break

        if rng.random() < 0.6:
            src, src_len = 0, 0
        elif dst_len >= 96 and (dst >> 32) == 0xFFFF:
            src_len = 96 + rng.randint(16, 32)
            src = (mwrules.mapped("192.168.0.0") | rng.getrandbits(16)) & ~((1 << (128 - src_len)) - 1)
        else:
            src_len = rng.randint(48, 128)
            src = ((0x20010DB8FFFF << 80) | rng.getrandbits(80)) & ~((1 << (128 - src_len)) - 1)

        sport = (0, 65535) if rng.random() < 0.8 else (1024 + rng.randint(0, 1000), 65535)
        roll = rng.random()
        if roll < 0.3:
            dport = (0, 65535)
        elif roll < 0.7:
            port = rng.choice(COMMON_PORTS) if rng.random() < 0.5 else rng.randint(1, 65535)
            dport = (port, port)
        else:
            low = rng.randint(1, 60000)
            dport = (low, low + rng.randint(1, 5000))

        roll = rng.random()
        proto = 6 if roll < 0.5 else 17 if roll < 0.8 else -1
        flags, mask = (0x02, 0x12) if proto == 6 and rng.random() < 0.1 else (0, 0)
        headers[hid] = mwrules.Header(hid, rng.randrange(16), src, src_len, dst, dst_len, sport,
                                      dport, proto, flags, mask)
    return headers


def pick_action(rng):
    roll = rng.random()
    for action, weight in (("pass+alert", 0.55), ("drop+alert", 0.2), ("drop", 0.08),
                           ("block+alert", 0.05), ("pass+mirror", 0.04), ("pass+alert+mirror", 0.03)):
        if roll < weight:
            return action
        roll -= weight
    return "pass"


def add_positions(rng, refs, contents):
    for index, ref in enumerate(refs):
        if rng.random() >= 0.3:
            continue
        length = len(contents[ref.cid].data)
        if index == 0 or rng.random() < 0.5:
            ref.offset = rng.randint(0, 300)
            ref.depth = length + rng.randint(0, 2000)
        else:
            ref.distance = rng.randint(0, 64)
            ref.within = length + rng.randint(0, 512)


def make_rules(rng, count, contents, header_count, positional_share, shared_rules, list_limit):
    content_count = len(contents)
    weights = (0.01, 0.45, 0.22, 0.12, 0.08, 0.05, 0.03, 0.02, 0.02)
    uses = [0] * content_count
    unused = list(range(content_count))
    rng.shuffle(unused)
    rules = {}

    # optionally one content and one header shared by many rules
    shared_content = content_count - 1
    shared_header = rng.randrange(header_count)
    if shared_rules and shared_content in unused:
        unused.remove(shared_content)

    def free_content(exclude):
        while True:
            candidate = rng.randrange(content_count)
            if candidate not in exclude and uses[candidate] < list_limit and candidate != shared_content:
                return candidate

    for rid in range(count):
        if rid < shared_rules:
            ids = [free_content([]) for _ in range(rng.randint(0, 3))] + [shared_content]
            rng.shuffle(ids)
            hid = shared_header
        else:
            number = rng.choices(range(9), weights)[0]
            ids = []
            while unused and len(ids) < number and (len(ids) < number - 1 or rid % 2):
                ids.append(unused.pop())
            while len(ids) < number:
                ids.append(free_content(ids))
            hid = rng.randrange(header_count)
        ids = list(dict.fromkeys(ids))
        for cid in ids:
            uses[cid] += 1
        refs = [mwrules.ContentRef(cid) for cid in ids]
        if rng.random() < positional_share:
            add_positions(rng, refs, contents)
        action = pick_action(rng) if refs else rng.choice(("pass+alert", "pass+alert", "pass+alert", "drop+alert"))
        rules[rid] = mwrules.Rule(rid, action, hid, refs)

    # any content still unused goes to the last rules, at most 8 each
    rid = count - 1
    while unused and rid >= shared_rules:
        refs = rules[rid].contents
        while unused and 0 < len(refs) < 8:
            refs.append(mwrules.ContentRef(unused.pop()))
        rid -= 1
    return rules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--contents", type=int, default=16384)
    parser.add_argument("--rules", type=int, default=32768)
    parser.add_argument("--headers", type=int, default=4096)
    parser.add_argument("--nocase", type=float, default=0.25, help="share of case-insensitive strings")
    parser.add_argument("--positional", type=float, default=0.1, help="share of rules with modifiers")
    parser.add_argument("--shared", type=int, default=0,
                        help="rules sharing one content and one header (over 16 needs shared groups)")
    parser.add_argument("--distinct", action="store_true",
                        help="header rules of distinct host addresses and single ports")
    parser.add_argument("--case-pair", action="store_true",
                        help="add a string twice, case-sensitive and not")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    rule_set = mwrules.RuleSet()
    rule_set.contents = make_contents(rng, args.contents, args.nocase, args.case_pair)
    rule_set.headers = distinct_headers(rng, args.headers) if args.distinct else make_headers(rng, args.headers)
    list_limit = 16
    rule_set.rules = make_rules(rng, args.rules, rule_set.contents, args.headers, args.positional, args.shared,
                                list_limit)
    options = [f"--seed {args.seed}", f"--contents {args.contents}", f"--rules {args.rules}",
               f"--headers {args.headers}", f"--nocase {args.nocase}", f"--positional {args.positional}"]
    options += [f"--shared {args.shared}"] if args.shared else []
    options += ["--case-pair"] if args.case_pair else []
    options += ["--distinct"] if args.distinct else []
    mwrules.write(args.out, rule_set, "generated by dv/gen/ruleset.py " + " ".join(options))

    short = sum(1 for c in rule_set.contents.values() if len(c.data) < 8)
    load = {k: sum(1 for c in rule_set.contents.values() if c.anchor_class == k) for k in (4, 8, 16)}
    print(f"{args.out}: {len(rule_set.contents)} contents ({100.0 * short / len(rule_set.contents):.1f}% "
          f"of 4-7 bytes, classes {load[4]}/{load[8]}/{load[16]}), {len(rule_set.headers)} headers, "
          f"{len(rule_set.rules)} rules")


if __name__ == "__main__":
    main()
