#!/usr/bin/env python3
"""Merge the coverage data of make test and report it against the targets."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
EXCLUSIONS = "dv/cov/exclusions.tsv"
COVER_POINTS = "dv/cov/cover_points.tsv"
KNOWN_FAILURES = "dv/known_failures.txt"
LARGEST_HOLES = 5


def read_rows(path, columns):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != columns:
                sys.exit(f"FAIL coverage: {path}:{number} has {len(fields)} fields, not {columns}")
            rows.append((number, [field.strip() for field in fields]))
    return rows


def known_failures():
    names = set()
    if os.path.exists(KNOWN_FAILURES):
        with open(KNOWN_FAILURES) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    names.add(line.split()[0])
    return names


def parse_points(path):
    """Coverage points of a data file as (keys, count); keys are Verilator's key=value pairs."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit("' ", 1)
            keys = {}
            for item in body[3:].split("\001"):
                if "\002" in item:
                    key, value = item.split("\002", 1)
                    keys[key] = value
            points.append((keys, int(count)))
    return points


def span_lines(keys):
    """Source lines a point covers: its S spans. An arm with no statement (an else left out)
    has none, and counts as a branch only."""
    lines = set()
    for part in keys.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def test_cover_count(path, name):
    """A count from the line a test prints after "cover:" (name count, comma-separated)."""
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        for line in handle:
            if "cover:" not in line:
                continue
            for item in line.split("cover:", 1)[1].split(","):
                match = re.fullmatch(r"\s*(.*\S)\s+(\d+)\s*", item)
                if match and match.group(1) == name:
                    return int(match.group(2))
    return None


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def ranges(numbers):
    numbers = sorted(numbers)
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--logs", default="build/infra/test_logs")
    parser.add_argument("--verilator-tests", default="")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    build = args.build
    logs = args.logs
    verilator_tests = set(args.verilator_tests.split())
    merged = os.path.join(build, "merged")
    os.makedirs(merged, exist_ok=True)
    problems = []
    out = []

    # Runs: a failed run's data stays out of the figures
    targets = args.targets or sorted(
        os.path.basename(path)[:-3] for path in glob.glob(os.path.join(logs, "test-*.rc")))
    known = known_failures()
    runs = []
    data_files = []
    for target in targets:
        try:
            rc = int(open(os.path.join(logs, target + ".rc")).read())
        except (OSError, ValueError):
            rc = None
        # The time file holds wall, user and system seconds
        seconds = "?"
        if os.path.exists(os.path.join(logs, target + ".time")):
            fields = open(os.path.join(logs, target + ".time")).read().split()
            if fields:
                seconds = f"{float(fields[0]):.0f}"
        if rc == 0:
            files = sorted(glob.glob(os.path.join(build, "data", target, "*.dat")))
            data_files += files
            state = "PASS"
            if target in verilator_tests and not files:
                state = "PASS, no coverage data"
                problems.append(f"{target} passed and wrote no coverage data")
        elif rc is None:
            state = "NOT RUN"
            problems.append(f"{target} did not run")
        elif target in known:
            state = "KNOWN-FAIL, data left out"
        else:
            state = "FAIL, data left out"
            problems.append(f"{target} failed")
        runs.append((target, state, seconds))
    if not data_files:
        print("FAIL coverage: no coverage data from a passing run")
        return 1

    # Merge with verilator_coverage, which also writes the annotated sources
    merged_data = os.path.join(merged, "coverage.dat")
    for command in (["verilator_coverage", "--write", merged_data] + data_files,
                    ["verilator_coverage", "--write-info", os.path.join(merged, "coverage.info"), merged_data],
                    ["verilator_coverage", "--annotate", os.path.join(merged, "annotate"),
                     "--annotate-min", "1", merged_data]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            print(f"FAIL coverage: {command[0]} {command[1]} failed")
            return 1

    # Points of the RTL, merged over instances and builds by file, line, column and kind. A
    # line counts when every line or branch point spanning it was reached.
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(int)
    users = collections.defaultdict(int)
    for keys, count in parse_points(merged_data):
        kind = keys.get("t")
        path = keys.get("f", "")
        if kind == "user":
            checker = keys.get("page", "").split("/")[-1]
            users[f"{checker}.{keys.get('o', '')}"] += count
            continue
        if not path.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            continue
        point = (keys["l"], keys.get("n"), keys.get("o"), keys.get("S"))
        for number in span_lines(keys):
            lines[(path, number)][point] += count
        if kind == "branch":
            branches[(path, int(keys["l"]), keys.get("n"), keys.get("o"))] += count

    # Exclusions: a line or a range of lines, the first line's text and a reason
    excluded = {}
    sources = {}
    for number, (path, span, kind, text, reason) in read_rows(EXCLUSIONS, 5):
        if not reason:
            problems.append(f"{EXCLUSIONS}:{number} has no reason")
            continue
        if kind not in ("line", "branch", "all"):
            problems.append(f"{EXCLUSIONS}:{number} has kind {kind}, not line, branch or all")
            continue
        if path not in sources:
            sources[path] = open(path).read().split("\n") if os.path.exists(path) else []
        source = sources[path]
        first, _, last = span.partition("-")
        first, last = int(first), int(last or first)
        if last > len(source) or source[first - 1].strip() != text:
            problems.append(f"{EXCLUSIONS}:{number} no longer matches {path}:{first}")
            continue
        for line in range(first, last + 1):
            for each in (("line", "branch") if kind == "all" else (kind,)):
                excluded[(path, line, each)] = reason

    line_hit = collections.Counter()
    line_total = collections.Counter()
    branch_hit = collections.Counter()
    branch_total = collections.Counter()
    missed = collections.defaultdict(set)
    used = set()
    for (path, number), points in lines.items():
        if (path, number, "line") in excluded:
            used.add((path, number, "line"))
            continue
        unit = unit_of(path)
        line_total[unit] += 1
        if all(count > 0 for count in points.values()):
            line_hit[unit] += 1
        else:
            missed[path].add(number)
    missed_branches = collections.defaultdict(set)
    for (path, number, _column, _arm), count in branches.items():
        if (path, number, "branch") in excluded:
            used.add((path, number, "branch"))
            continue
        unit = unit_of(path)
        branch_total[unit] += 1
        if count > 0:
            branch_hit[unit] += 1
        else:
            missed_branches[path].add(number)
    for number, (path, span, kind, text, reason) in read_rows(EXCLUSIONS, 5):
        first, _, last = span.partition("-")
        kinds = ("line", "branch") if kind == "all" else (kind,)
        if not any((path, line, each) in used for line in range(int(first), int(last or first) + 1)
                   for each in kinds):
            problems.append(f"{EXCLUSIONS}:{number} excludes no coverage point")

    # Figures per unit and in total
    out.append("Line and branch coverage of rtl/ (Verilator --coverage-line, merged over the passing runs)")
    out.append("")
    out.append(f"  {'unit':8} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}")
    units = sorted(set(line_total) | set(branch_total))
    for unit in units:
        out.append(f"  {unit:8} {line_hit[unit]:>7}/{line_total[unit]:<7} {percent(line_hit[unit], line_total[unit]):6.1f}"
                   f"   {branch_hit[unit]:>7}/{branch_total[unit]:<7} {percent(branch_hit[unit], branch_total[unit]):6.1f}")
    total_lines = percent(sum(line_hit.values()), sum(line_total.values()))
    total_branches = percent(sum(branch_hit.values()), sum(branch_total.values()))
    out.append(f"  {'total':8} {sum(line_hit.values()):>7}/{sum(line_total.values()):<7} {total_lines:6.1f}"
               f"   {sum(branch_hit.values()):>7}/{sum(branch_total.values()):<7} {total_branches:6.1f}")
    out.append(f"  target   {TARGET:.0f}% of lines and of branches, {len(read_rows(EXCLUSIONS, 5))} exclusions "
               f"({EXCLUSIONS}): {len([key for key in used if key[2] == 'line'])} lines and the branch arms "
               f"of {len([key for key in used if key[2] == 'branch'])} lines left out")
    if total_lines < TARGET:
        problems.append(f"line coverage {total_lines:.1f}% is below {TARGET:.0f}%")
    if total_branches < TARGET:
        problems.append(f"branch coverage {total_branches:.1f}% is below {TARGET:.0f}%")

    # Holes: runs of missed lines and branches with no covered line between them
    covered_lines = collections.defaultdict(list)
    for path, number in lines:
        covered_lines[path].append(number)
    missed_arms = collections.Counter()
    for (path, number, _column, _arm), count in branches.items():
        if count == 0 and (path, number, "branch") not in excluded:
            missed_arms[(path, number)] += 1
    holes = []
    for path in sorted(set(missed) | set(missed_branches)):
        covered = [number for number in covered_lines[path] if number not in missed[path]]
        marks = sorted(missed[path] | missed_branches[path])
        start = previous = None
        size = 0
        for number in marks:
            if start is not None and any(previous < line < number for line in covered):
                holes.append((size, path, start, previous))
                start = None
            if start is None:
                start, size = number, 0
            size += (number in missed[path]) + missed_arms[(path, number)]
            previous = number
        if start is not None:
            holes.append((size, path, start, previous))
    holes.sort(key=lambda hole: (-hole[0], hole[1], hole[2]))
    out.append("")
    out.append(f"The {LARGEST_HOLES} largest holes (missed lines and branch arms, no covered line between them)")
    for size, path, first, last in holes[:LARGEST_HOLES]:
        out.append(f"  {path}:{first}-{last}  {size} missed")
    out.append("")
    out.append("Missed lines and branch lines by unit (annotated sources in "
               f"{os.path.join(merged, 'annotate')})")
    for unit in sorted(units, key=lambda name: -(line_total[name] - line_hit[name])):
        paths = sorted(path for path in set(missed) | set(missed_branches) if unit_of(path) == unit)
        if not paths:
            continue
        out.append(f"  {unit}: {line_total[unit] - line_hit[unit]} lines, "
                   f"{branch_total[unit] - branch_hit[unit]} branch arms")
        for path in paths:
            if missed[path]:
                out.append(f"    {path} lines {ranges(missed[path])}")
            if missed_branches[path]:
                out.append(f"    {path} branches on lines {ranges(missed_branches[path])}")

    # Cover points of the test plan
    out.append("")
    out.append(f"Cover points of the test plan ({COVER_POINTS})")
    rows = read_rows(COVER_POINTS, 3) if os.path.exists(COVER_POINTS) else []
    if not rows:
        problems.append(f"{COVER_POINTS} is missing or empty")
    missed_points = 0
    not_counted = 0
    for number, (group, point, source) in rows:
        if source == "none":
            not_counted += 1
            out.append(f"  NOT COUNTED  {group}: {point}")
            continue
        if source.startswith("log:"):
            _, target, name = source.split(":", 2)
            count = test_cover_count(os.path.join(logs, target + ".log"), name)
            if count is None:
                problems.append(f"{COVER_POINTS}:{number}: {target} printed no count of {name}")
                count = 0
        elif source in users:
            count = users[source]
        else:
            count = None
        missed_points += not count
        shown = "not in the data of any passing run" if count is None else count
        out.append(f"  {'hit' if count else 'MISS':11}  {group}: {point} ({source} {shown})")
    if missed_points:
        problems.append(f"{missed_points} of {len(rows)} cover points not hit")
    if not_counted:
        problems.append(f"{not_counted} of {len(rows)} cover points have no counted event")

    out.append("")
    out.append("Runs")
    for target, state, seconds in runs:
        out.append(f"  {target:28} {state:28} {seconds:>5} s")

    out.append("")
    for problem in problems:
        out.append(f"FAIL coverage: {problem}")
    if not problems:
        out.append("PASS coverage")
    text = "\n".join(out) + "\n"
    with open(os.path.join(build, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
