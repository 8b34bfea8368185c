#!/usr/bin/env python3
"""Summary of an Olivares-RPL synthesis run from gatesyn's reports."""

import re
import sys
from pathlib import Path

# flip-flops of the ASAP7 library; ICG cells and latches are not counted
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO = re.compile(r"^fake(ram|regfile)")

UNITS = {
    "olv_rpl": [
        "olv_rpl_regs",
        "olv_rpl_link",
        "olv_rpl_tx",
        "olv_rpl_replay",
        "olv_rpl_rx",
        "olv_rpl_seq",
        "olv_rpl_rxbuf",
        "olv_rpl_crc",
        "olv_rpl_ram_1p",
        "olv_rpl_ram_1r1w",
    ],
    "olv_rpl_tx": ["olv_rpl_crc"],
    "olv_rpl_rx_path": ["olv_rpl_rx", "olv_rpl_seq", "olv_rpl_rxbuf", "olv_rpl_crc", "olv_rpl_ram_1r1w"],
}

# tops whose RAM wrappers must come out as macros
MACRO_TOPS = {"olv_rpl", "olv_rpl_rx_path"}

# budget of the whole block, RAM macros aside
CELL_BUDGET = 110000
FLOP_BUDGET = 5000

PATH_COUNT = 10


class ReportError(Exception):
    pass


def parse_cells(path):
    """Tables of report_cell_usage: own cells, flops, macros and submodules."""
    tables = {}
    current = None
    in_submodules = False
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1).lstrip("\\")
            current = tables.setdefault(name, {"cells": None, "flops": 0, "macros": {}, "children": {}})
            in_submodules = False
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
            elif MACRO.match(cell):
                current["macros"][cell] = current["macros"].get(cell, 0) + count
            continue
        marker = re.match(r"^\s+(\d+)\s+-\s+submodules$", line)
        if marker:
            in_submodules = True
            continue
        child = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
        if child and in_submodules:
            current["children"][child.group(2).lstrip("\\")] = int(child.group(1))
    for name, table in tables.items():
        if table["cells"] is None:
            raise ReportError("no cell count in the table of %s in %s" % (name, path))
    return tables


def instance_counts(tables, top):
    """How often each module stands in the design, from the top down."""
    counts = {}

    def visit(name, times):
        if name not in tables:
            raise ReportError("submodule %s has no table" % name)
        counts[name] = counts.get(name, 0) + times
        for child, number in tables[name]["children"].items():
            visit(child, times * number)

    visit(top, 1)
    return counts


def unit_of(module, units):
    """The unit a module belongs to; gatesyn writes variants as name$1 or name__hash."""
    for unit in units:
        if module == unit or module.startswith(unit + "$") or module.startswith(unit + "__"):
            return unit
    return None


def main():
    out_dir = Path(sys.argv[1])
    top = sys.argv[2]
    if top not in UNITS:
        print("no report set up for top %s" % top)
        return 1
    try:
        return report(out_dir, top)
    except (OSError, ReportError) as error:
        print("synthesis report incomplete: %s" % error)
        return 1


def report(out_dir, top):
    tables = parse_cells(out_dir / "cells.rpt")
    if top not in tables or "design hierarchy" not in tables:
        raise ReportError("no table of %s or of the design hierarchy in cells.rpt" % top)
    counts = instance_counts(tables, top)

    # units, each module once per variant, with the modules it stands in
    parents = {}
    for name, table in tables.items():
        for child in table["children"]:
            parents.setdefault(child, []).append(name)
    rows = []
    cells_sum = 0
    flops_sum = 0
    units = UNITS[top]
    for module in sorted(counts):
        table = tables[module]
        number = counts[module]
        cells_sum += table["cells"] * number
        flops_sum += table["flops"] * number
        within = ",".join(sorted(parents.get(module, ["-"])))
        rows.append((module, within, number, table["cells"] * number, table["flops"] * number))
    whole = tables["design hierarchy"]
    if (cells_sum, flops_sum) != (whole["cells"], whole["flops"]):
        raise ReportError(
            "module tables give %d cells and %d flops, the design hierarchy %d and %d"
            % (cells_sum, flops_sum, whole["cells"], whole["flops"])
        )
    found = {unit_of(module, units) for module in counts}
    missing = [unit for unit in units if unit not in found]
    if missing:
        raise ReportError("units not kept as modules: %s" % ", ".join(missing))

    macros = whole["macros"]
    if top in MACRO_TOPS and not macros:
        raise ReportError("no RAM macro in the netlist")
    macro_count = sum(macros.values())

    # slack and time from the log
    log = (out_dir / "synth.log").read_text()
    slack_line = re.search(r"^worst setup slack: (\S+) ps$", log, re.MULTILINE)
    if not slack_line:
        raise ReportError("no worst setup slack in synth.log")
    slack = float(slack_line.group(1))
    estimate = re.search(r"\[FLOW-040\] .*?(the clock of .*?), by an estimate", log)
    time_line = re.search(r"^synthesis time: (\d+) s$", log, re.MULTILINE)
    if not time_line:
        raise ReportError("no synthesis time in synth.log")

    # worst endpoints
    paths = []
    for line in (out_dir / "endpoints.rpt").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        endpoint = re.match(r"^Endpoint (\S+), slack (\S+), from (\S+)$", line)
        if not endpoint:
            raise ReportError("unparsed line in endpoints.rpt: %s" % line)
        paths.append((endpoint.group(3), endpoint.group(1), float(endpoint.group(2))))
    if not paths:
        raise ReportError("no timed endpoint in endpoints.rpt")

    lines = ["Olivares-RPL synthesis, top %s" % top, "", "units"]
    lines.append("%-24s %-16s %9s %8s %8s" % ("module", "within", "instances", "cells", "flops"))
    for module, within, number, cells, flops in rows:
        lines.append("%-24s %-16s %9d %8d %8d" % (module, within, number, cells, flops))
    logic_cells = whole["cells"] - macro_count
    lines.append("%-24s %-16s %9s %8d %8d" % ("total", "", "", whole["cells"], whole["flops"]))
    lines.append("%-24s %-16s %9s %8d %8d" % ("total without macros", "", "", logic_cells, whole["flops"]))

    lines += ["", "macros"]
    if macros:
        for name in sorted(macros):
            lines.append("%-24s %8d" % (name, macros[name]))
    else:
        lines.append("none")
    lines.append("%-24s %8d" % ("total", macro_count))

    lines += ["", "slack"]
    lines.append("worst setup slack %.1f ps" % slack)
    if estimate:
        lines.append("layout estimate of the synthesis tool: %s" % estimate.group(1))
    lines.append("synthesis time %s s" % time_line.group(1))

    lines += ["", "worst paths"]
    lines.append("%9s  %-32s %s" % ("slack", "start", "end"))
    for start, end, path_slack in paths[:PATH_COUNT]:
        lines.append("%9.1f  %-32s %s" % (path_slack, start, end))

    # the architecture's budget, reported and never adjusted
    if top == "olv_rpl":
        met = logic_cells < CELL_BUDGET and whole["flops"] < FLOP_BUDGET
        lines += ["", "budget"]
        lines.append(
            "%d cells and %d flops without macros, target under 110,000 and 5,000: %s"
            % (logic_cells, whole["flops"], "met" if met else "MISSED")
        )

    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    print(text, end="")
    if slack < 0:
        print("negative setup slack")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
