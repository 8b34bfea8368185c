#!/usr/bin/env python3
"""Summary of a run of tools/synth_rpl.tcl from gatesyn's reports."""

import re
import sys
from pathlib import Path

# flip-flops of the ASAP7 library; ICG cells and latches are not counted
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO = re.compile(r"^fake(ram|regfile)")

BLOCK_NAMES = [("olv_rpl", "Olivares-RPL"), ("olv_mtl", "Olivares-MTL"), ("olv_port", "Stacked port")]

# budgets of the architecture by top: cells without macros, flops
BUDGETS = {
    "olv_rpl": (110000, 5000, "110,000 and 5,000"),
    "olv_mtl": (45000, 16000, "45,000 and 16,000"),
}

PATH_COUNT = 10

# Time by which each crossing must be valid at the boundary, in ps from the
# launching clock edge: the split of the Olivares-MTL, Olivares-RPL and
# Olivares-LPM interface specifications, section Integration
SPLIT = {
    "mtl_rx_ready": 1250,
    "mtl_rx_ready_ram": 1250,
    "mtl_tx_vc": 800,
    "mtl_tx_valid": 1425,
    "mtl_tx_data": 1425,
    "rpl_tx_ready": 1350,
    "rpl_credit": 625,
    "rpl_rx_valid": 625,
    "rpl_rx_data": 625,
    "rpl_tl": 625,
    "rpl_flit_valid": 625,
    "rpl_flit_data": 625,
    "rpl_flit_ready": 625,
    "rpl_retrain": 625,
    "rpl_quiesce_ack": 1700,
    "lpm_tx_ready": 1050,
    "lpm_rx_valid": 1100,
    "lpm_rx_data": 600,
    "lpm_ll": 1100,
}

# lines of a full path report other than the cells on the path
PATH_LINE = re.compile(
    r"^(\s+delay\s+time\s+fanout|\s+[-\d.]+\s+[-\d.]+\s+input delay and latency$"
    r"|\s+[-\d.]+\s+(arrival at \S+ \(\S+\)|required|slack \((met|violated)\))$)"
)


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


def block_name(top):
    for prefix, name in BLOCK_NAMES:
        if top.startswith(prefix):
            return name
    return top


def parse_instances(path, modules):
    """The kept modules that each module of the netlist instantiates, by instance name."""
    instances = {}
    current = None
    for line in path.read_text().splitlines():
        header = re.match(r"^module (\S+?)\s*\(", line)
        if header:
            current = instances.setdefault(header.group(1).lstrip("\\"), {})
            continue
        cell = re.match(r"^\s+(\S+)\s+(\S+)\s*\($", line)
        if cell and current is not None and cell.group(1).lstrip("\\") in modules:
            current[cell.group(2).lstrip("\\")] = cell.group(1).lstrip("\\")
    return instances


def instance_paths(instances, top):
    """Prefix of every kept instance in the netlist's pin names, with its module."""
    paths = {"": top}

    def visit(prefix, module):
        for name, child in instances.get(module, {}).items():
            path = prefix + name + "/"
            paths[path] = child
            visit(path, child)

    visit("", top)
    return paths


def module_of_pin(pin, paths):
    """The innermost kept module that holds a pin."""
    best = ""
    for prefix in paths:
        if pin.startswith(prefix) and len(prefix) > len(best):
            best = prefix
    return paths[best]


def parse_paths(text):
    """Full path reports: endpoint, slack, startpoint and the time at each pin."""
    paths = []
    current = None
    for line in text.splitlines():
        endpoint = re.match(r"^Endpoint (\S+), slack (\S+)$", line)
        if endpoint:
            current = {"end": endpoint.group(1), "slack": float(endpoint.group(2)), "start": None, "steps": []}
            paths.append(current)
            continue
        if current is None:
            continue
        start = re.match(r"^Startpoint (\S+),", line)
        if start:
            current["start"] = start.group(1)
            continue
        step = re.match(r"^\s+[-\d.]+\s+([-\d.]+) [\^v]\s+\d+\s+[\d.]+\s+[\d.]+\s+(\S+) .* (\S+)$", line)
        if step:
            current["steps"].append((float(step.group(1)), step.group(2), step.group(3)))
        elif line.strip() and not PATH_LINE.match(line):
            raise ReportError("unparsed line in a path report: %s" % line)
    for path in paths:
        if path["start"] is None or not path["steps"]:
            raise ReportError("unparsed path to %s" % path["end"])
    return paths


def boundary_arrival(path, driver, nets):
    """Time at which the path leaves the driving block on one of the class's
    nets. A path can cross more than once (s_tx_vc out, s_tx_ready back),
    so the net tells which crossing counts."""
    for time, pin, net in path["steps"]:
        if pin.startswith(driver + "/") and net in nets:
            return time
    raise ReportError("the path to %s does not leave %s on the nets of its class" % (path["end"], driver))


def port_nets(netlist, top, instance):
    """Nets of the top that the ports of one instance connect to, by port name."""
    text = netlist.read_text()
    body = re.search(r"^module %s\(.*?^endmodule" % re.escape(top), text, re.MULTILINE | re.DOTALL)
    if not body:
        raise ReportError("no module %s in %s" % (top, netlist))
    cell = re.search(r"^\s+\S+ %s \((.*?)\);" % re.escape(instance), body.group(0), re.MULTILINE | re.DOTALL)
    if not cell:
        raise ReportError("no instance %s in module %s" % (instance, top))
    nets = {}
    for port, value in re.findall(r"\.\\?([A-Za-z_][\w$]*)(?:\[\d+\])?\s*\(([^()]*)\)", cell.group(1)):
        names = re.findall(r"[\\A-Za-z_][^\s,{}]*", value)
        nets.setdefault(port, set()).update(names)
    return nets


def crossing_classes(out_dir):
    """Classes of tools/synth_rpl.tcl: name, driving block, reading block, port nets."""
    classes = []
    for line in (out_dir / "crossings" / "classes.txt").read_text().splitlines():
        fields = re.match(r"^(\S+) (\{[^}]+\}|\S+) (\{[^}]+\}|\S+)$", line)
        if not fields:
            raise ReportError("unparsed line in crossings/classes.txt: %s" % line)
        nets = fields.group(2).strip("{}").split()
        driver = nets[0].split("/")[0]
        reader = fields.group(3).strip("{}").split()[0].split("/")[0]
        ports = [net.split("/", 1)[1].replace("[*]", "") for net in nets]
        classes.append((fields.group(1), driver, reader, ports))
    if not classes:
        raise ReportError("no classes in crossings/classes.txt")
    return classes


def crossing_rows(out_dir, top, classes):
    """For each boundary and each kind of start: worst slack, latest time at
    the boundary and the latest time there that every path would meet."""
    rows = []
    connections = {}
    for name, driver, reader, ports in classes:
        if driver not in connections:
            connections[driver] = port_nets(out_dir / ("%s_synth.v" % top), top, driver)
        nets = set()
        for port in ports:
            if port not in connections[driver]:
                raise ReportError("no port %s on %s in the netlist" % (port, driver))
            nets |= connections[driver][port]
        for launch in ("flops", "through", "inputs"):
            paths = parse_paths((out_dir / "crossings" / ("%s_%s.rpt" % (name, launch))).read_text())
            if not paths:
                rows.append((name, driver, reader, launch, 0, None, None, None))
                continue
            for path in paths:
                if launch != "inputs" and path["start"].startswith(driver + "/") != (launch == "flops"):
                    raise ReportError("%s path of %s starts at %s" % (launch, name, path["start"]))
                path["boundary"] = boundary_arrival(path, driver, nets)
            worst = min(paths, key=lambda path: path["slack"])
            latest = max(path["boundary"] for path in paths)
            allowed = min(path["boundary"] + path["slack"] for path in paths)
            rows.append((name, driver, reader, launch, len(paths), worst, latest, allowed))
    return rows


def main():
    out_dir = Path(sys.argv[1])
    top = sys.argv[2]
    try:
        return report(out_dir, top)
    except (OSError, ReportError) as error:
        print("synthesis report incomplete: %s" % error)
        return 1


def report(out_dir, top):
    tables = parse_cells(out_dir / "cells.rpt")
    if top not in tables:
        raise ReportError("no table of %s in cells.rpt" % top)
    counts = instance_counts(tables, top)
    units = (out_dir / "units.txt").read_text().split()

    # A design of one module has no hierarchy table, and its own table is the whole.
    whole = tables.get("design hierarchy")
    if whole is None:
        if len(counts) > 1:
            raise ReportError("no table of the design hierarchy in cells.rpt")
        whole = tables[top]

    # worst endpoints, each in the innermost kept module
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
    netlist = out_dir / ("%s_synth.v" % top)
    pin_paths = instance_paths(parse_instances(netlist, set(tables)), top)
    module_slack = {}
    for start, end, slack in paths:
        module = module_of_pin(end, pin_paths)
        module_slack[module] = min(slack, module_slack.get(module, slack))

    # units, each module once per variant, with the modules it stands in
    parents = {}
    for name, table in tables.items():
        for child in table["children"]:
            parents.setdefault(child, []).append(name)
    rows = []
    cells_sum = 0
    flops_sum = 0
    for module in sorted(counts):
        table = tables[module]
        number = counts[module]
        cells_sum += table["cells"] * number
        flops_sum += table["flops"] * number
        within = ",".join(sorted(parents.get(module, ["-"])))
        slack = "%.1f" % module_slack[module] if module in module_slack else "-"
        rows.append((module, within, number, table["cells"] * number, table["flops"] * number, slack))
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
    if any(unit.startswith("olv_rpl_ram") for unit in units) and not macros:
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
    worst_path = parse_paths((out_dir / "timing.rpt").read_text())
    if not worst_path:
        raise ReportError("no path in timing.rpt")
    worst_path = worst_path[0]

    lines = ["%s synthesis, top %s" % (block_name(top), top), "", "units"]
    lines.append("%-24s %-16s %9s %8s %8s %9s" % ("module", "within", "instances", "cells", "flops", "slack"))
    for module, within, number, cells, flops, module_worst in rows:
        lines.append("%-24s %-16s %9d %8d %8d %9s" % (module, within, number, cells, flops, module_worst))
    logic_cells = whole["cells"] - macro_count
    lines.append("%-24s %-16s %9s %8d %8d" % ("total", "", "", whole["cells"], whole["flops"]))
    if macro_count:
        lines.append("%-24s %-16s %9s %8d %8d" % ("total without macros", "", "", logic_cells, whole["flops"]))
    lines.append(
        "The slack of a module is that of its worst endpoint among the %d worst of the design "
        "(- where none is among them)." % len(paths)
    )

    if macro_count or any(unit.startswith("olv_rpl_ram") for unit in units):
        lines += ["", "macros"]
        for name in sorted(macros):
            lines.append("%-24s %8d" % (name, macros[name]))
        lines.append("%-24s %8d" % ("total", macro_count))

    lines += ["", "slack"]
    lines.append("worst setup slack %.1f ps" % slack)
    lines.append(
        "worst path: %s to %s, arrival %.1f ps, %d cells"
        % (worst_path["start"], worst_path["end"], worst_path["steps"][-1][0], len(worst_path["steps"]))
    )
    if estimate:
        lines.append("layout estimate of the synthesis tool: %s" % estimate.group(1))
    lines.append("synthesis time %s s" % time_line.group(1))

    lines += ["", "worst paths"]
    lines.append("%9s  %-32s %s" % ("slack", "start", "end"))
    for start, end, path_slack in paths[:PATH_COUNT]:
        lines.append("%9.1f  %-32s %s" % (path_slack, start, end))

    if top == "olv_port":
        lines += ["", "paths between the blocks"]
        lines.append(
            "Times in ps from the launching clock edge, at the slow corner, on the paths to the 200 worst "
            "endpoints of each class, apart for paths that start at a flop or RAM macro of the driving "
            "block (flops), of another block (through) and at an input of the port (inputs). Boundary: "
            "the latest time at which a signal leaves the driving block. Allowed: the latest time at the "
            "boundary at which every path would still meet the clock. Split: the time of the interface "
            "specifications. A flops row that misses its split fails the target, the other rows are "
            "only reported."
        )
        lines.append(
            "%-17s %-4s %-4s %-7s %5s %7s %8s %7s %5s %-6s  %s"
            % ("class", "from", "to", "start", "paths", "slack", "boundary", "allowed", "split", "", "worst path")
        )
        classes = crossing_classes(out_dir)
        unsplit = [name for name, driver, reader, ports in classes if name not in SPLIT]
        if unsplit:
            raise ReportError("no split for %s" % ", ".join(unsplit))
        has_own = set()
        missed = []
        for name, driver, reader, launch, number, worst, latest, allowed in crossing_rows(out_dir, top, classes):
            if worst is None:
                lines.append("%-17s %-4s %-4s %-7s %5d %7s %8s %7s %5d" % (name, driver[2:], reader[2:], launch, 0, "-", "-", "-", SPLIT[name]))
                continue
            verdict = "met" if latest <= SPLIT[name] else "MISSED"
            if launch == "flops":
                has_own.add(name)
                if verdict == "MISSED":
                    missed.append(name)
            lines.append(
                "%-17s %-4s %-4s %-7s %5d %7.1f %8.1f %7.1f %5d %-6s  %s to %s"
                % (name, driver[2:], reader[2:], launch, number, worst["slack"], latest, allowed, SPLIT[name], verdict,
                   worst["start"], worst["end"])
            )
        missing = [name for name, driver, reader, ports in classes if name not in has_own]
        if missing:
            raise ReportError("no timed path from the driving block's own flops for %s" % ", ".join(missing))
        lines.append("ports of each class")
        for name, driver, reader, ports in classes:
            lines.append("%-17s %s" % (name, ", ".join(ports)))

    # the architecture's budget, reported and never adjusted
    if top in BUDGETS:
        cell_budget, flop_budget, words = BUDGETS[top]
        met = logic_cells < cell_budget and whole["flops"] < flop_budget
        lines += ["", "budget"]
        lines.append(
            "%d cells and %d flops%s, target under %s: %s"
            % (logic_cells, whole["flops"], " without macros" if macro_count else "", words, "met" if met else "MISSED")
        )

    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    print(text, end="")
    if slack < 0:
        print("negative setup slack")
        return 1
    if top == "olv_port" and missed:
        print("boundary after the split of the interface specifications: %s" % ", ".join(missed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
