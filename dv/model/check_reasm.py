#!/usr/bin/env python3
"""Compare the model's TCP reassembly with tshark's stream following, byte for byte."""

import argparse
import ipaddress
import subprocess
import sys

BATCH = 64


def endpoint(text):
    address, port = text.rsplit(":", 1)
    return ipaddress.ip_address(address.strip("[]")), int(port)


def normal(address):
    address = ipaddress.ip_address(address)
    if address.version == 6 and address.ipv4_mapped is not None:
        return address.ipv4_mapped
    return address


def tshark_streams(pcap):
    """Bytes sent by each endpoint, keyed by (src, sport, dst, dport)"""
    indices = subprocess.run(["tshark", "-r", pcap, "-T", "fields", "-e", "tcp.stream", "-Y", "tcp"],
                             check=True, capture_output=True, text=True).stdout.split()
    count = max((int(i) for i in indices), default=-1) + 1
    streams = {}
    for first in range(0, count, BATCH):
        command = ["tshark", "-r", pcap, "-q"]
        for index in range(first, min(first + BATCH, count)):
            command += ["-z", f"follow,tcp,raw,{index}"]
        output = subprocess.run(command, check=True, capture_output=True, text=True).stdout
        nodes = {}
        for line in output.splitlines():
            if line.startswith("Node 0:") or line.startswith("Node 1:"):
                nodes[int(line[5])] = endpoint(line.split(": ", 1)[1])
                if len(nodes) == 2:
                    forward = (nodes[0][0], nodes[0][1], nodes[1][0], nodes[1][1])
                    backward = (nodes[1][0], nodes[1][1], nodes[0][0], nodes[0][1])
                    streams.setdefault(forward, bytearray())
                    streams.setdefault(backward, bytearray())
            elif line.startswith("====") or line.startswith("Follow:") or line.startswith("Filter:"):
                nodes = {} if line.startswith("Filter:") else nodes
            elif line.strip() and len(nodes) == 2:
                sender = 1 if line.startswith("\t") else 0
                receiver = 1 - sender
                key = (nodes[sender][0], nodes[sender][1], nodes[receiver][0], nodes[receiver][1])
                streams[key] += bytes.fromhex(line.strip())
    return count, streams


def model_streams(model, pcap, options):
    result = subprocess.run([model, "reasm"] + options + [pcap], capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stderr[-2000:], end="")
        raise RuntimeError(f"{model} reasm {pcap} exited with {result.returncode}")
    output = result.stdout
    streams = {}
    for line in output.splitlines():
        words = line.split()
        if not words or words[0] != "flow":
            continue
        key = (normal(words[1]), int(words[2]), normal(words[3]), int(words[4]))
        runs = int(words[6].split("=")[1])
        data = bytes.fromhex(words[8]) if len(words) > 8 else b""
        streams[key] = (runs, data)
    return streams


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True)
    parser.add_argument("--hold", action="store_true", help="the model holds out-of-order segments")
    parser.add_argument("pcaps", nargs="+")
    args = parser.parse_args()

    failures = 0
    for pcap in args.pcaps:
        try:
            count, expected = tshark_streams(pcap)
            seen = model_streams(args.model, pcap, ["--hold"] if args.hold else [])
        except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
            print(f"FAIL {pcap}: {error}")
            failures += 1
            continue
        compared = 0
        for key, data in expected.items():
            runs, mine = seen.get(key, (0, b""))
            if not data and not mine:
                continue
            compared += 1
            if runs > 1:
                print(f"FAIL {pcap}: {key}: model stream has {runs} runs (a gap was skipped)")
                failures += 1
            elif bytes(data) != mine:
                where = next((i for i, (a, b) in enumerate(zip(data, mine)) if a != b), min(len(data), len(mine)))
                print(f"FAIL {pcap}: {key}: tshark {len(data)} bytes, model {len(mine)} bytes, first difference at {where}")
                failures += 1
        for key, (runs, mine) in seen.items():
            if mine and key not in expected:
                print(f"FAIL {pcap}: {key}: stream missing from tshark's output")
                failures += 1
        if compared == 0:
            print(f"FAIL {pcap}: no stream with data was compared")
            failures += 1
        print(f"{pcap}: {count} TCP conversations, {compared} directions with data compared")

    if failures:
        print(f"FAIL check-reasm: {failures} mismatches")
        return 1
    print("check-reasm: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
