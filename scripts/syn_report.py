#!/usr/bin/env python3
"""Collect the per-unit synthesis figures of make synth into one table.

usage: syn_report.py BUILD_DIR UNIT...
Writes BUILD_DIR/summary.md and BUILD_DIR/paths.txt and fails when a unit has
no figures or a negative slack.
"""

import pathlib
import re
import sys


def worst_path(report):
    """Start, end, slack and logic depth of the first path in a full report."""
    text = report.read_text()
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(r"^\s+(-?\d+)\s+slack", text, re.M)
    if not (start and end and slack):
        return None
    first = text.split("slack (")[0]
    body = first.split("data arrival time")[0]
    depth = len(re.findall(r"^\s+\d+\s+-?\d+\s+-?\d+ [\^v] \S+/\S+ \(", body, re.M))
    return start.group(1), end.group(1), int(slack.group(1)), depth


def main():
    build = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    rows = []
    failed = []
    with open(build / "paths.txt", "w") as paths:
        for unit in units:
            report = build / unit / "report"
            figures = report / "figures.txt"
            if not figures.exists() or not (report / "paths.txt").exists():
                rows.append(f"| {unit} | no report | | | | |")
                failed.append(f"{unit}: no report")
                continue
            values = dict(line.split() for line in figures.read_text().splitlines() if line.strip())
            path = worst_path(report / "paths.txt")
            if path is None:
                rows.append(f"| {unit} | unparsed path report | | | | {values.get('area', '?')} |")
                failed.append(f"{unit}: path report not parsed")
                continue
            start, end, slack, depth = path
            rows.append(f"| {unit} | {start} | {end} | {slack} | {depth} | {float(values['area']):,.0f} |")
            if slack < 0:
                failed.append(f"{unit}: slack {slack} ps")
            paths.write(f"==== {unit}\n")
            paths.write((report / "summary.txt").read_text())
            paths.write("\n")
    table = ["| Unit | Worst path start | Worst path end | Slack (ps) | Cells on path | Area (um2) |",
             "|---|---|---|---|---|---|"] + rows
    (build / "summary.md").write_text("\n".join(table) + "\n")
    print("\n".join(table))
    print(f"Every endpoint with its worst path: {build / 'paths.txt'}")
    if failed:
        print("FAIL synth: " + "; ".join(failed))
        sys.exit(1)
    print(f"PASS synth: {len(units)} units, no negative slack")


if __name__ == "__main__":
    main()
