#!/usr/bin/env python3
"""Time a unit from its kept modules: each named module alone, then the unit on their models.

usage: block_timing.py FLOW_HOME UNIT MODULE...   (run from the repository root)
"""

import os
import pathlib
import re
import subprocess
import sys


def read_figures(path):
    values = dict(line.split() for line in path.read_text().splitlines() if line.strip())
    return float(values["wns"]), float(values["tns"]), float(values["area"])


def write_lef(report, cell):
    """An abstract with the model's pins and no shapes of note, so that OpenROAD can link it."""
    text = (report / f"{cell}.lib").read_text()
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', f"MACRO {cell}",
             "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", "  SIZE 10 BY 10 ;"]
    for name, body in re.findall(r'pin\("([^"]+)"\) \{\s*direction : (\w+);', text):
        lines += [f"  PIN {name}", f"    DIRECTION {body.upper()} ;",
                  f"    USE {'CLOCK' if name == 'clk' else 'SIGNAL'} ;",
                  "    PORT", "      LAYER M4 ;", "        RECT 0 0 0.1 0.1 ;", "    END",
                  f"  END {name}"]
    lines += [f"END {cell}", "END LIBRARY", ""]
    lef = report / f"{cell}.lef"
    lef.write_text("\n".join(lines))
    return lef


def main():
    flow_home, unit = sys.argv[1], sys.argv[2]
    bases = sys.argv[3:]
    root = pathlib.Path.cwd()
    build = root / "build" / "syn" / unit
    report = build / "report"
    results = build / "results" / "asap7" / f"milkweed_{unit}" / "base"
    netlist = (results / "1_2_yosys.v").read_text()
    # MW_REUSE_MODELS=1 keeps the module runs of the last call and redoes the unit only
    reuse = os.environ.get("MW_REUSE_MODELS") == "1"
    for old in report.glob("*"):
        if not reuse or old.name.startswith("top.") or old.name in ("figures.txt", "paths.txt"):
            old.unlink()

    flow = ["make", "--no-print-directory", "-j1", "-C", flow_home,
            f"DESIGN_CONFIG={root}/syn/config.mk", f"WORK_HOME={build}", f"MW_ROOT={root}",
            f"MW_UNIT={unit}", "NUM_CORES=2"]

    # Kept modules by base name, one per distinct parameter set
    modules = []
    for base in bases:
        found = re.findall(r"^module \\?(" + re.escape(base) + r"(?:\$\S*)?)[ (]", netlist, re.M)
        if not found:
            sys.exit(f"FAIL synth {unit}: no module {base} in the netlist")
        modules += found
    cells = {module: f"{module.split('$')[0]}_model{n}" for n, module in enumerate(modules)}

    # Each module alone, buffered, with its internal paths and a timing model
    blocks = {}
    for module, cell in cells.items():
        command = flow + ["run", f"RUN_SCRIPT={root}/syn/timing_block.tcl",
                          f"RUN_LOG_NAME_STEM=block_{cell}", f"MW_REPORT_DIR={report}",
                          "MW_BLOCK=" + module.replace("$", "$$"), f"MW_BLOCK_CELL={cell}"]
        figures = report / f"{cell}.figures.txt"
        if not (reuse and figures.exists() and (report / f"{cell}.lib").exists()):
            with open(build / f"block_{cell}.log", "w") as log:
                done = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
            if done.returncode != 0:
                figures.unlink(missing_ok=True)
        if not figures.exists() or not (report / f"{cell}.lib").exists():
            sys.exit(f"FAIL synth {unit}: module {module} (see {build}/block_{cell}.log)")
        blocks[cell] = read_figures(figures)
        print(f"{unit} {cell}: {module}, internal wns {blocks[cell][0]:.0f} ps")

    # The unit's netlist with every timed module replaced by its model
    text = netlist
    for module, cell in cells.items():
        body = re.compile(r"^module \\?" + re.escape(module) + r"[ (].*?^endmodule\n", re.M | re.S)
        text = body.sub("", text)
        text = re.sub(r"^(\s*)\\?" + re.escape(module) + r"\s", r"\g<1>" + cell + " ", text,
                      flags=re.M)
    model_netlist = build / "model_netlist.v"
    model_netlist.write_text(text)

    env = dict(os.environ)
    env.update({
        "MW_MODEL_LIBS": " ".join(str(report / f"{cell}.lib") for cell in cells.values()),
        "MW_MODEL_LEFS": " ".join(str(write_lef(report, cell)) for cell in cells.values()),
        "MW_NETLIST": str(model_netlist),
        "MW_REPORT_DIR": str(report),
        "MW_MODEL_AREAS": " ".join(f"{cell} {blocks[cell][2]}" for cell in blocks),
    })
    command = flow + ["run", f"RUN_SCRIPT={root}/syn/timing_top.tcl", "RUN_LOG_NAME_STEM=top"]
    with open(build / "timing.log", "w") as log:
        done = subprocess.run(command, env=env, stdout=log, stderr=subprocess.STDOUT)
    if done.returncode != 0 or not (report / "top.figures.txt").exists():
        sys.exit(f"FAIL synth {unit}: unit timing on the models (see {build}/timing.log)")
    top_wns, top_tns, area = read_figures(report / "top.figures.txt")

    # Unit figures: the worst of the unit's own paths and every module's internal paths
    parts = [("top", top_wns, top_tns)] + [(cell, wns, tns) for cell, (wns, tns, _) in blocks.items()]
    parts.sort(key=lambda part: part[1])
    with open(report / "figures.txt", "w") as fd:
        fd.write(f"wns {parts[0][1]}\ntns {sum(part[2] for part in parts)}\narea {area}\n")
    with open(report / "paths.txt", "w") as paths, open(report / "summary.txt", "w") as summary:
        for name, wns, _ in parts:
            where = f"{unit} outside the kept modules" if name == "top" else f"inside {name}"
            paths.write((report / f"{name}.paths.txt").read_text())
            summary.write(f"-- {where}: worst slack {wns:.0f} ps\n")
            summary.write((report / f"{name}.endpoints.txt").read_text())
    print(f"wns {parts[0][1]}\ntns {sum(part[2] for part in parts)}\narea {area}")


if __name__ == "__main__":
    main()
