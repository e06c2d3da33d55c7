#!/usr/bin/env python3
"""Print the layout figures of make pnr and fail on a miss or a missing report.

usage: pnr_report.py BUILD_DIR UNIT...
"""

import pathlib
import re
import sys

CORNERS = ("WC", "BC")


def elapsed_seconds(logs):
    """Wall time of every flow step, from the last line of each step's log."""
    total = 0.0
    for log in logs.glob("[0-9]_*.log"):
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text(errors="replace"))
        if match:
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def unit_figures(build, unit):
    """Figures of one unit, or an error string naming what is missing."""
    base = pathlib.Path("asap7") / f"milkweed_{unit}" / "base"
    reports = build / unit / "reports" / base
    logs = build / unit / "logs" / base

    layout = reports / "6_layout.rpt"
    route_log = logs / "5_2_route.log"
    stat = reports / "synth_stat.txt"
    for path in (layout, route_log, stat):
        if not path.exists():
            return f"no {path.name}"

    figures = {}
    for line in layout.read_text().splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "corner":
            figures[f"{fields[2]} {fields[1]}"] = float(fields[3])
        elif len(fields) == 2:
            figures[fields[0]] = float(fields[1])
    needed = [f"{check} {corner}" for check in ("setup", "hold") for corner in CORNERS]
    missing = [name for name in needed + ["unrouted", "area"] if name not in figures]
    if missing:
        return f"6_layout.rpt has no {', '.join(missing)}"

    violations = re.findall(r"Number of violations = (\d+)", route_log.read_text(errors="replace"))
    if not violations:
        return "5_2_route.log has no violation count"
    figures["drc"] = int(violations[-1])

    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat.read_text(), re.M)
    if not cells:
        return "synth_stat.txt has no cell count"
    figures["cells"] = int(cells.group(1))
    figures["minutes"] = elapsed_seconds(logs) / 60
    return figures


def main():
    build = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("| Unit | Cells | Area (um2) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) "
              "| Unrouted nets | Route DRC | Minutes | Result |")
    rows = [header, "|" + "---|" * 11]
    failed = []
    for unit in units:
        figures = unit_figures(build, unit)
        if isinstance(figures, str):
            rows.append(f"| {unit} | {figures} |" + " |" * 8 + " FAIL |")
            failed.append(f"{unit}: {figures}")
            continue
        slacks = [figures[f"{check} {corner}"] for check in ("setup", "hold") for corner in CORNERS]
        misses = []
        if min(slacks) < 0:
            misses.append("negative slack")
        if figures["unrouted"] > 0:
            misses.append(f"{figures['unrouted']:.0f} unrouted nets")
        if figures["drc"] > 0:
            misses.append(f"{figures['drc']} DRC violations")
        if misses:
            failed.append(f"{unit}: " + ", ".join(misses))
        slack_text = " | ".join(f"{slack:+.1f}" for slack in slacks)
        rows.append(f"| {unit} | {figures['cells']:,} | {figures['area']:,.0f} | {slack_text} "
                    f"| {figures['unrouted']:.0f} | {figures['drc']} | {figures['minutes']:.0f} "
                    f"| {'FAIL' if misses else 'pass'} |")
    print("\n".join(rows))
    if len(units) > 1:
        (build / "summary.md").write_text("\n".join(rows) + "\n")
    if failed:
        print("FAIL pnr: " + "; ".join(failed))
        sys.exit(1)
    print("pnr: every unit routed, no DRC violation, no negative slack at WC or BC")


if __name__ == "__main__":
    main()
