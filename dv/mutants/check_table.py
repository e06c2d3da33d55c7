#!/usr/bin/env python3
"""Check the mutant table against the RTL, the waivers and the equivalence proofs."""

import collections
import os
import sys

TABLE = "dv/mutants/table.tsv"
WAIVED = "dv/mutants/waived.tsv"
EQUIVALENT = "dv/mutants/equivalent.tsv"
LIVE_ROWS = 30
MOST_WAIVED = 2


def rows_of(path, columns):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t", columns - 1)
            rows.append((number, fields))
    return rows


def main():
    problems = []
    notes = []
    table = {}
    for number, fields in rows_of(TABLE, 9):
        if len(fields) != 9:
            problems.append(f"{TABLE}:{number} has {len(fields)} fields, not 9")
            continue
        row = dict(zip(["id", "unit", "file", "line", "old", "new", "class", "test", "operator"], fields))
        if row["id"] in table:
            problems.append(f"{TABLE}:{number} repeats row {row['id']}")
        table[row["id"]] = row

    # Each row's old text on its line, or once elsewhere in the file when the line moved
    for row in table.values():
        name = f"row {row['id']} ({row['file']}:{row['line']})"
        if row["old"] == row["new"]:
            problems.append(f"{name}: the new text equals the old")
        if not os.path.exists(row["file"]):
            problems.append(f"{name}: the file is gone")
            continue
        lines = open(row["file"]).read().split("\n")
        line = int(row["line"])
        if line <= len(lines) and lines[line - 1] == row["old"]:
            continue
        found = [index for index, text in enumerate(lines, 1) if text == row["old"]]
        if not found:
            problems.append(f"{name}: the old text is not a line of the file")
        elif len(found) > 1:
            problems.append(f"{name}: the old text is not on its line and stands on lines "
                            + ", ".join(str(index) for index in found))
        else:
            notes.append(f"{name}: the old text moved to line {found[0]}")

    # Waivers and proofs name live rows, and no row is both
    waived = {}
    for number, fields in rows_of(WAIVED, 2):
        if len(fields) != 2 or not fields[1].strip():
            problems.append(f"{WAIVED}:{number} gives no reason")
            continue
        waived[fields[0]] = fields[1]
    equivalent = {}
    for number, fields in rows_of(EQUIVALENT, 2):
        if len(fields) != 2 or f"make formal-mutant-{fields[0]}" not in fields[1]:
            problems.append(f"{EQUIVALENT}:{number} names no make formal-mutant-{fields[0]} proof")
            continue
        if not os.path.isdir(f"formal/mutants/row{fields[0]}"):
            problems.append(f"{EQUIVALENT}:{number}: formal/mutants/row{fields[0]} is missing")
        equivalent[fields[0]] = fields[1]
    for name, listed in ((WAIVED, waived), (EQUIVALENT, equivalent)):
        for row_id in listed:
            if row_id not in table:
                problems.append(f"{name} names row {row_id}, which is not in the table")
    for row_id in set(waived) & set(equivalent):
        problems.append(f"row {row_id} is both waived and proved equivalent")
    if len(waived) > MOST_WAIVED:
        problems.append(f"{len(waived)} rows waived, at most {MOST_WAIVED} are allowed")
    if len(table) != LIVE_ROWS:
        problems.append(f"{len(table)} live rows, not {LIVE_ROWS}")

    units = collections.Counter(row["unit"] for row in table.values())
    classes = collections.Counter(row["class"] for row in table.values())
    print(f"mutant table: {len(table)} live rows, " + ", ".join(f"{classes[name]} {name}" for name in sorted(classes)))
    print("  by unit: " + ", ".join(f"{unit} {units[unit]}" for unit in sorted(units)))
    print(f"  {len(equivalent)} proved equivalent ({', '.join(sorted(equivalent, key=int))}), "
          f"{len(waived)} waived ({', '.join(sorted(waived, key=int))}), the others to be killed by make mutants")
    for note in notes:
        print("  " + note)
    for problem in problems:
        print(f"FAIL mutants-table: {problem}")
    if problems:
        return 1
    print("PASS mutants-table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
