#!/usr/bin/env python3
"""Check the model's matches and rules against the contents the traffic generator planted."""

import argparse
import ipaddress
import json
import os
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))
import mwrules  # noqa: E402

TAIL = 15
HEADER_LIST = 16
SET_ENTRIES = 32


def key_text(key):
    def address(value):
        a = ipaddress.IPv6Address(value)
        return str(a.ipv4_mapped) if a.ipv4_mapped is not None else a.exploded
    return (address(key["src"]), key["sport"], address(key["dst"]), key["dport"], key["proto"])


def parse_key(text):
    src, sport, dst, dport, proto = text.split(",")
    def address(value):
        a = ipaddress.ip_address(value)
        return str(a) if a.version == 4 else a.exploded
    return (address(src), int(sport), address(dst), int(dport), int(proto))


def model_packets(model, pcap, rules, extra):
    result = subprocess.run([model, "run", "--rules", rules] + extra + [pcap], capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stderr[-2000:], end="")
        raise RuntimeError(f"{model} run exited with {result.returncode}")
    flows = {}
    packets = {}
    for line in result.stdout.splitlines():
        words = line.split()
        if not words or words[0] != "packet":
            continue
        record = {"stream": None, "discontinuity": False, "matches": set(), "rules": set(),
                  "dropped": words[2] == "drop", "reason": None}
        packets[int(words[1])] = record
        key = None
        for word in words[2:]:
            name, _, value = word.partition("=")
            if name == "flow":
                key = parse_key(value)
            elif name == "stream":
                start, count = value.split("+")
                record["stream"] = (int(start), int(start) + int(count))
            elif name == "discontinuity":
                record["discontinuity"] = True
            elif name == "match":
                cid, where = value.split("@")
                start, length = where.split("+")
                record["matches"].add((int(cid), int(start), int(length)))
            elif name == "rule":
                record["rules"].add(int(value))
            elif name == "reason":
                record["reason"] = value
        if key:
            flows.setdefault(key, []).append(record)
    return flows, packets


def header_list(rule_set, key):
    """First matching header rules, lowest ID first, TCP flags not used"""
    def value(text):
        a = ipaddress.ip_address(text)
        return int(ipaddress.IPv6Address("::ffff:" + text)) if a.version == 4 else int(a)
    return mwrules.header_matches(rule_set, value(key[0]), value(key[2]), key[1], key[3], key[4])[:HEADER_LIST]


def findable(plant, ranges, chains, anchor_in_segment):
    """A content is reported by the scan that holds its last byte if it starts inside the tail"""
    first = plant["offset"]
    last = first + plant["length"] - 1
    anchor_end = first + plant["anchor"] - 1
    run_start = None
    previous_end = None
    for start, end, discontinuity in ranges:
        if discontinuity or start != previous_end:
            run_start = start
        previous_end = end
        if not start <= last < end:
            continue
        if chains:
            return first >= run_start
        if anchor_in_segment and anchor_end < start:
            return False
        return first >= start - min(TAIL, start - run_start)
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True)
    parser.add_argument("--rules", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--chains", action="store_true")
    parser.add_argument("--anchor-in-segment", action="store_true")
    parser.add_argument("pcap")
    args = parser.parse_args()

    rule_set = mwrules.read(args.rules)
    with open(args.plan) as source:
        plan = json.load(source)
    try:
        extra = (["--chains"] if args.chains else []) + (["--anchor-in-segment"] if args.anchor_in_segment else [])
        flows, packets_by_index = model_packets(args.model, args.pcap, args.rules, extra)
    except (OSError, RuntimeError) as error:
        print(f"FAIL {args.pcap}: {error}")
        return 1

    failures = 0
    found = missed_right = rules_checked = 0
    for flow in plan["flows"]:
        key = key_text(flow["key"])
        packets = flows.get(key, [])
        if "datagrams" in flow:
            scanned = [p for p in packets if p["stream"]]
            units = [(d["planted"], [(0, d["length"], True)], s["matches"])
                     for d, s in zip(flow["datagrams"], scanned)]
        else:
            if flow["reordered"]:
                continue
            ranges = [(p["stream"][0], p["stream"][1], p["discontinuity"]) for p in packets if p["stream"]]
            matches = set().union(*(p["matches"] for p in packets)) if packets else set()
            units = [(flow["planted"], ranges, matches)]

        reported = set()
        for planted, ranges, matches in units:
            reported |= {m[0] for m in matches}
            for plant in planted:
                expected = findable(plant, ranges, args.chains, args.anchor_in_segment) and not plant.get("trimmed")
                seen = (plant["cid"], plant["offset"], plant["length"]) in matches
                if expected and seen:
                    found += 1
                elif not expected and not seen:
                    missed_right += 1
                else:
                    failures += 1
                    print(f"FAIL {key}: content {plant['cid']} at {plant['offset']}: expected "
                          f"{'found' if expected else 'not found'}, model {'found' if seen else 'did not find it'}")

        # a planted rule whose contents were all reported fires, if its header is in the flow's list
        if len(reported) >= SET_ENTRIES:
            continue
        fired = set().union(*(p["rules"] for p in packets)) if packets else set()
        listed = None
        for rid in {p["rule"] for planted, _, _ in units for p in planted if "rule" in p}:
            rule = rule_set.rules[rid]
            if not all(ref.cid in reported for ref in rule.contents) or any(r.positional() for r in rule.contents):
                continue
            if "datagrams" in flow:
                continue
            listed = header_list(rule_set, key) if listed is None else listed
            expected = rule.hid in listed
            rules_checked += 1
            if expected != (rid in fired):
                failures += 1
                print(f"FAIL {key}: rule {rid}: expected {'a match' if expected else 'no match'}, "
                      f"model {'matched' if rid in fired else 'did not match'}")

    # outcomes the generator states for single packets
    for expect in plan.get("expects", []):
        record = packets_by_index.get(expect["packet"])
        seen = None if record is None else {"dropped": record["dropped"], "reason": record["reason"],
                                            "scanned": record["stream"] and list(record["stream"])}
        for name in ("dropped", "reason", "scanned"):
            if name in expect and (seen is None or seen[name] != expect[name]):
                failures += 1
                print(f"FAIL {args.pcap}: packet {expect['packet']}: {name} expected {expect[name]}, "
                      f"model {None if seen is None else seen[name]}")
    print(f"{args.pcap}: {found} planted contents found, {missed_right} correctly not found "
          f"(cut by a segment end), {rules_checked} planted rules checked, "
          f"{len(plan.get('expects', []))} packet outcomes checked")
    if found == 0:
        print(f"FAIL {args.pcap}: no planted content was found")
        failures += 1
    if failures:
        print(f"FAIL check-plan: {failures} mismatches")
        return 1
    print("check-plan: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
