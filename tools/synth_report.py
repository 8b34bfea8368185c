#!/usr/bin/env python3
"""Cells and flops per unit and the worst setup slack, from a gatesyn log."""

import re
import sys
from pathlib import Path

# flip-flops of the ASAP7 library; ICG cells and latches are not counted
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")

CONTROL_UNITS = ["olv_lpm_regs", "olv_lpm_activity", "olv_lpm_power", "olv_lpm_width", "olv_lpm_retrain"]


def main():
    out_dir = Path(sys.argv[1])
    log = (out_dir / "synth.log").read_text().splitlines()
    modules = {}
    current = None
    slack = None
    for line in log:
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1).lstrip("\\")
            if name == "design hierarchy":
                name = "total"
            current = modules.setdefault(name, {"cells": 0, "flops": 0})
            continue
        if line.startswith("worst setup slack:"):
            slack = float(line.split(":")[1].split()[0])
            continue
        if current is None:
            continue
        row = re.match(r"^\s+(\d+)\s+[\d.]+\s+(\S+)$", line)
        if row:
            count, cell = int(row.group(1)), row.group(2)
            if cell == "cells":
                current["cells"] = count
            elif FLOP.match(cell):
                current["flops"] += count
            continue
    if not modules or slack is None:
        print("synthesis report incomplete: no cell table or no slack in %s" % (out_dir / "synth.log"))
        return 1

    # Each module's table counts its own cells, without kept submodules, and
    # the design hierarchy table counts the whole design.
    if "total" not in modules:
        total = {"cells": 0, "flops": 0}
        for entry in modules.values():
            total["cells"] += entry["cells"]
            total["flops"] += entry["flops"]
        modules["total"] = total
    lines = ["%-20s %8s %8s" % ("module", "cells", "flops")]
    for name in sorted(modules, key=lambda name: (name == "total", name)):
        lines.append("%-20s %8d %8d" % (name, modules[name]["cells"], modules[name]["flops"]))
    lines.append("worst setup slack %.1f ps" % slack)

    # targets of the specification, reported and never adjusted
    control = [name for name in CONTROL_UNITS if name in modules]
    if "olv_lpm" in modules:
        total = modules["total"]["cells"]
        lines.append("default build: %d cells, target under 30,000: %s" % (total, "met" if total < 30000 else "MISSED"))
        cells = sum(modules[name]["cells"] for name in control)
        flops = sum(modules[name]["flops"] for name in control)
        missing = sorted(set(CONTROL_UNITS) - set(control))
        lines.append(
            "control units: %d cells, %d flops, target under 6,000 and 900: %s%s"
            % (
                cells,
                flops,
                "met" if cells < 6000 and flops < 900 else "MISSED",
                " (not built: %s)" % ", ".join(missing) if missing else "",
            )
        )
    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    print(text, end="")
    return 0 if slack >= 0 else 1


if __name__ == "__main__":
    sys.exit(main())
