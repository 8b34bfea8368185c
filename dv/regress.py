#!/usr/bin/env python3
"""Test lists to make rules, and cocotb results to one pass/fail line."""

import argparse
import glob
import os
import re
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))

# top parameters of each shipped build
BUILDS = {
    "default": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 1},
    "no_l0s": {"HAS_L0S": 0, "HAS_X2": 1, "HAS_RESIDENCY": 1},
    "no_x2": {"HAS_L0S": 1, "HAS_X2": 0, "HAS_RESIDENCY": 1},
    "no_residency": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 0},
}

PAIR_TOP = "olv_lpm_pair_tb"


class Run:
    """One line of a test list: module, top, LANE_W, build, seed, and an
    optional 'known' for a failure listed as a known issue."""

    def __init__(self, path, number, fields, bench_dir):
        where = "%s:%d" % (os.path.relpath(path, ROOT), number)
        if len(fields) not in (5, 6) or (len(fields) == 6 and fields[5] != "known"):
            raise ValueError("%s: expected MODULE TOP LANE_W BUILD SEED [known]" % where)
        self.module, self.top, lane_w, self.build, seed = fields[:5]
        self.known = len(fields) == 6
        self.lane_w = int(lane_w)
        self.seed = int(seed)
        self.bench_dir = bench_dir
        builds = self.build.split("/")
        if len(builds) == 1:
            builds = builds * 2
        for name in builds:
            if name not in BUILDS:
                raise ValueError("%s: unknown build %s" % (where, name))
        self.build_a, self.build_b = builds

    @property
    def name(self):
        return "%s_%s_w%d_s%d" % (self.module, self.build.replace("/", "-"), self.lane_w, self.seed)


def read_lists(top_list=None):
    runs = []
    lists = [(top_list or os.path.join(ROOT, "dv", "tests.list"), None)]
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tests.list"))):
        lists.append((path, os.path.dirname(path)))
    for path, bench_dir in lists:
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if line:
                    runs.append(Run(path, number, line.split(), bench_dir))
    names = [run.name for run in runs]
    for name in names:
        if names.count(name) > 1:
            raise ValueError("two test list lines make the run %s" % name)
    return runs


def design_files():
    """The RTL of the default file list, as absolute paths."""
    files = []
    with open(os.path.join(ROOT, "rtl", "olv_lpm.f")) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("//", "+", "-")):
                files.append(os.path.join(ROOT, line))
    return files


def top_parameters(top, files):
    """Parameter names in the header of module top."""
    pattern = re.compile(r"\bmodule\s+%s\b\s*(#\s*\((.*?)\)\s*)?\(" % re.escape(top), re.S)
    for path in files:
        with open(path) as handle:
            match = pattern.search(handle.read())
        if match:
            return set(re.findall(r"\bparameter\s+(?:\w+\s+)?(\w+)\s*=", match.group(2) or ""))
    raise ValueError("no source declares module %s" % top)


def run_setup(run, out_dir):
    """Writes the run's file list and environment into its folder."""
    bench_files = []
    if run.top == PAIR_TOP:
        bench_files.append(os.path.join(ROOT, "dv", "tb", PAIR_TOP + ".sv"))
    if run.bench_dir:
        for pattern in ("*.sv", "*.v"):
            bench_files += sorted(glob.glob(os.path.join(run.bench_dir, pattern)))
    checkers = sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv")))
    files = design_files() + bench_files + checkers

    wanted = {"LANE_W": run.lane_w}
    if run.top == PAIR_TOP:
        for prefix, build in (("A_", run.build_a), ("B_", run.build_b)):
            for key, value in BUILDS[build].items():
                wanted[prefix + key] = value
        random_module = "olv_lpm"
    else:
        wanted.update(BUILDS[run.build_a])
        random_module = run.top
    declared = top_parameters(run.top, bench_files + files)
    parameters = {key: value for key, value in wanted.items() if key in declared}

    run_dir = os.path.join(out_dir, run.name)
    os.makedirs(run_dir, exist_ok=True)
    for stale in ("results.xml", "status", "begin"):
        if os.path.exists(os.path.join(run_dir, stale)):
            os.remove(os.path.join(run_dir, stale))
    with open(os.path.join(run_dir, "sources.f"), "w") as handle:
        handle.write("+incdir+%s\n" % os.path.join(ROOT, "rtl"))
        for key, value in sorted(parameters.items()):
            handle.write("-G%s=%d\n" % (key, value))
        for path in files:
            handle.write(path + "\n")

    python_path = [os.path.join(ROOT, "dv", "env")]
    python_path.append(run.bench_dir or os.path.join(ROOT, "dv", "tests"))
    env = {
        "OLV_TOP": run.top,
        "OLV_MODULE": run.module,
        "OLV_SEED": str(run.seed),
        "OLV_LANE_W": str(run.lane_w),
        "OLV_BUILD": run.build,
        "OLV_RANDOM_MODULE": random_module,
        "OLV_PYTHONPATH": os.pathsep.join(python_path),
    }
    with open(os.path.join(run_dir, "run.env"), "w") as handle:
        for key, value in env.items():
            handle.write("%s=%s\n" % (key, value))
    return run_dir


def benches_without_list():
    """Unit bench folders with a test module but no tests.list, which would
    otherwise be left out without a word."""
    missing = []
    for bench_dir in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*"))):
        has_tests = glob.glob(os.path.join(bench_dir, "test_*.py"))
        if has_tests and not os.path.exists(os.path.join(bench_dir, "tests.list")):
            missing.append("unit_%s_has_no_tests_list" % os.path.basename(bench_dir))
    return missing


def rules(args):
    runs = [run for run in read_lists() if re.search(args.only, run.name)]
    out_dir = os.path.abspath(args.out)
    targets = []
    lines = []
    for run in runs:
        run_dir = run_setup(run, out_dir)
        target = os.path.join(run_dir, "status")
        targets.append(target)
        lines.append("%s:\n\t@%s %s\n" % (target, args.command, run_dir))
    with open(os.path.join(out_dir, "started"), "w") as handle:
        handle.write("%.0f\n" % time.time())
    with open(os.path.join(out_dir, "runs.txt"), "w") as handle:
        for run in runs:
            handle.write("%s %s\n" % (run.name, "known" if run.known else "-"))
        for name in benches_without_list():
            handle.write("%s -\n" % name)
    print("all: %s\n" % " ".join(targets))
    print("\n".join(lines))
    return 0


def count_results(run_dir):
    """Passed and failed cases of one run, and notes on the failures."""
    path = os.path.join(run_dir, "results.xml")
    status_path = os.path.join(run_dir, "status")
    notes = []
    passed = failed = 0
    if os.path.exists(path):
        try:
            cases = list(ElementTree.parse(path).getroot().iter("testcase"))
        except ElementTree.ParseError:
            cases = []
            notes.append("unreadable results file")
            failed += 1
        for case in cases:
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
                notes.append(case.get("name"))
            elif case.find("skipped") is not None:
                failed += 1
                notes.append(case.get("name") + " skipped")
            else:
                passed += 1
        if not cases and not notes:
            failed += 1
            notes.append("no test case ran")
    else:
        # a crash before cocotb wrote its results
        return 0, 1, ["no results file"]
    status = None
    if os.path.exists(status_path):
        with open(status_path) as handle:
            status = handle.read().strip()
    if status != "0":
        # an assertion or $error ends the simulator with a failure exit
        failed += 1
        notes.append("simulator exit %s" % (status if status else "missing"))
    return passed, failed, notes


def run_seconds(run_dir):
    """Seconds from the run's setup to its exit, as text."""
    try:
        return "%.0fs" % (os.path.getmtime(os.path.join(run_dir, "status")) - os.path.getmtime(os.path.join(run_dir, "begin")))
    except OSError:
        return "-"


def summary(args):
    out_dir = os.path.abspath(args.out)
    with open(os.path.join(out_dir, "runs.txt")) as handle:
        runs = [line.split() for line in handle if line.strip()]
    passed = failed = known = 0
    for name, flag in runs:
        run_passed, run_failed, notes = count_results(os.path.join(out_dir, name))
        if run_failed == 0:
            state = "PASS"
        elif flag == "known":
            state = "KNOWN"
        else:
            state = "FAIL"
        print(
            "%-5s %-44s %3d/%-3d %5s  %s"
            % (state, name, run_passed, run_passed + run_failed, run_seconds(os.path.join(out_dir, name)), " ".join(notes))
        )
        passed += run_passed
        if flag == "known":
            known += run_failed
        else:
            failed += run_failed
    if not runs:
        failed += 1
        print("FAIL  no run listed")
    started_path = os.path.join(out_dir, "started")
    if os.path.exists(started_path):
        with open(started_path) as handle:
            print("wall time of the runs: %.0f s" % (time.time() - float(handle.read())))
    print("known issues: %d failed cases in runs marked known" % known)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="step", required=True)
    make_rules = commands.add_parser("rules", help="write run folders and print make rules")
    make_rules.add_argument("--out", required=True)
    make_rules.add_argument("--command", required=True, help="command that runs one run folder")
    make_rules.add_argument("--only", default="", help="run only the runs whose name matches this regular expression")
    count = commands.add_parser("summary", help="count the results of every run")
    count.add_argument("--out", required=True)
    args = parser.parse_args()
    return rules(args) if args.step == "rules" else summary(args)


if __name__ == "__main__":
    sys.exit(main())
