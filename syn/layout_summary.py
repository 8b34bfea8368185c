#!/usr/bin/env python3
"""Sign-off figures of a layout run, read from the flow's reports.

layout_summary.py WORK_DIR DESIGN
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PERIOD_PS = 3125


def main():
    if len(sys.argv) != 3:
        print("usage: layout_summary.py WORK_DIR DESIGN")
        return 1
    work = Path(sys.argv[1])
    design = sys.argv[2]
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    missing = []
    failures = []

    def metrics(name, keys):
        path = logs / name
        if not path.exists():
            missing.append(str(path))
            return {}
        data = json.loads(path.read_text())
        for key in keys:
            if key not in data:
                missing.append("%s in %s" % (key, path))
        return data

    finish = metrics(
        "6_report.json",
        [
            "finish__design__die__area",
            "finish__design__core__area",
            "finish__design__instance__area__stdcell",
            "finish__design__instance__utilization__stdcell",
            "finish__design__instance__area__macros",
            "finish__design__instance__utilization",
        ],
    )
    route = metrics("5_2_route.json", ["detailedroute__route__drc_errors"])

    # slack per corner, unrouted nets and macros, from the hook after the
    # final report
    corners = {}
    nets = None
    macros = None
    signoff = reports / ("%s_signoff.rpt" % design)
    if signoff.exists():
        for line in signoff.read_text().splitlines():
            corner = re.fullmatch(
                r"corner (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)", line
            )
            routed = re.fullmatch(r"nets routed (\d+) unrouted (\d+)", line)
            placed = re.fullmatch(r"macros (\d+)((?: \S+ \d+)*)", line)
            if corner:
                corners[corner.group(1)] = [float(value) for value in corner.groups()[1:]]
            elif routed:
                nets = int(routed.group(1)), int(routed.group(2))
            elif placed:
                macros = int(placed.group(1)), placed.group(2).split()
            else:
                missing.append("unparsed line in %s: %s" % (signoff, line))
    else:
        missing.append(str(signoff))
    for name in CORNERS:
        if name not in corners:
            missing.append("corner %s in %s" % (name, signoff))
    if nets is None:
        missing.append("routed nets in %s" % signoff)
    if macros is None:
        missing.append("macros in %s" % signoff)

    # run time, from the marks that the layout step leaves
    seconds = None
    try:
        seconds = int((work / "end").read_text()) - int((work / "start").read_text())
    except (OSError, ValueError):
        missing.append("run time marks start and end in %s" % work)

    if missing:
        print("layout reports incomplete:")
        for item in missing:
            print("  " + item)
        return 1

    drc = route["detailedroute__route__drc_errors"]
    lines = [
        "die area %.0f um2, core area %.0f um2" % (finish["finish__design__die__area"], finish["finish__design__core__area"]),
        "cell area %.0f um2 (%.1f %% of the core outside macros), macro area %.0f um2, all %.1f %% of the core"
        % (
            finish["finish__design__instance__area__stdcell"],
            100 * finish["finish__design__instance__utilization__stdcell"],
            finish["finish__design__instance__area__macros"],
            100 * finish["finish__design__instance__utilization"],
        ),
        "macros %d%s" % (macros[0], "".join(", %s %s" % pair for pair in zip(macros[1][::2], macros[1][1::2]))),
        "nets routed %d, unrouted %d" % nets,
        "router DRC violations %d" % drc,
        "%-6s %12s %12s %12s %12s" % ("corner", "setup WNS", "setup TNS", "hold WNS", "hold TNS"),
    ]
    for name in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[name]
        lines.append("%-6s %9.1f ps %9.1f ps %9.1f ps %9.1f ps" % (name, setup_ws, setup_tns, hold_ws, hold_tns))
        if setup_ws < 0:
            failures.append("%s setup slack %.1f ps at %d ps" % (name, setup_ws, PERIOD_PS))
        if hold_ws < 0:
            failures.append("%s hold slack %.1f ps" % (name, hold_ws))
    if nets[1]:
        failures.append("%d nets unrouted" % nets[1])
    if drc:
        failures.append("%d router DRC violations" % drc)
    lines.append("layout run time %d s" % seconds)
    lines += ["FAILED: " + failure for failure in failures] or ["layout sign-off checks met"]

    text = "\n".join(lines) + "\n"
    (work / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
