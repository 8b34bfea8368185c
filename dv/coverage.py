#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the top-level tests, on Verilator."""

import argparse
import glob
import os
import re
import subprocess
import sys
from concurrent.futures import ProcessPoolExecutor

import cocotb_tools.runner as runner_module
from cocotb_tools.runner import get_runner

import regress

ROOT = regress.ROOT
TARGET = 90.0
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")


def parameters(run):
    wanted = {"LANE_W": run.lane_w}
    for prefix, build in (("A_", run.build_a), ("B_", run.build_b)):
        for key, value in regress.BUILDS[build].items():
            wanted[prefix + key] = value
    return wanted


def build_key(run):
    return "%s_%s_w%d" % (run.build_a, run.build_b, run.lane_w)


def sources(file_list):
    files = [os.path.join(ROOT, "dv", "tb", regress.PAIR_TOP + ".sv")]
    with open(file_list) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("//", "+", "-")):
                files.append(os.path.join(ROOT, line))
    files += sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv")))
    return files


def build(job):
    run, out_dir, file_list, build_jobs = job
    # the runner's own make would otherwise take every core in each build
    runner_module.MAX_PARALLEL_BUILD_JOBS = build_jobs
    build_dir = os.path.join(out_dir, "sim", build_key(run))
    runner = get_runner("verilator")
    runner.build(
        sources=sources(file_list),
        includes=[os.path.join(ROOT, "rtl")],
        hdl_toplevel=run.top,
        parameters=parameters(run),
        build_args=[
            "--coverage-line",
            "--assert",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-O2",
        ],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=os.path.join(out_dir, "sim", build_key(run) + ".log"),
    )
    return build_key(run)


def execute(job):
    run, out_dir = job
    test_dir = os.path.join(out_dir, "run", run.name)
    os.makedirs(test_dir, exist_ok=True)
    results = os.path.join(test_dir, "results.xml")
    data = os.path.join(test_dir, "coverage.dat")
    for stale in (results, data):
        if os.path.exists(stale):
            os.remove(stale)
    # the runner hands its own sys.path to the simulator as PYTHONPATH
    for folder in (os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "env")):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    env = {
        "OLV_SEED": str(run.seed),
        "OLV_LANE_W": str(run.lane_w),
        "OLV_BUILD": run.build,
    }
    try:
        get_runner("verilator").test(
            test_module=run.module,
            hdl_toplevel=run.top,
            hdl_toplevel_lang="verilog",
            build_dir=os.path.join(out_dir, "sim", build_key(run)),
            test_dir=test_dir,
            seed=run.seed,
            plusargs=[
                "+verilator+rand+reset+2",
                "+verilator+seed+%d" % (run.seed % 1000000 + 1),
                "+verilator+coverage+file+" + data,
            ],
            extra_env=env,
            results_xml=results,
            log_file=os.path.join(test_dir, "sim.log"),
        )
    except Exception as error:  # a crash still leaves the other runs
        return run.name, 0, 1, ["run error: %s" % error]
    passed, failed, notes = count(results)
    if not os.path.exists(data):
        failed += 1
        notes.append("no coverage file")
    return run.name, passed, failed, notes


def count(path):
    if not os.path.exists(path):
        return 0, 1, ["no results file"]
    import xml.etree.ElementTree as ElementTree

    passed = failed = 0
    notes = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None or case.find("skipped") is not None:
            failed += 1
            notes.append(case.get("name"))
        else:
            passed += 1
    if passed + failed == 0:
        return 0, 1, ["no test case ran"]
    return passed, failed, notes


def read_exclusions():
    """Lines 'FILE LINE reason' that are left out of the count."""
    excluded = {}
    if not os.path.exists(EXCLUSIONS):
        return excluded
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                raise ValueError("%s:%d: expected FILE LINE reason" % (EXCLUSIONS, number))
            excluded[(fields[0], int(fields[1]))] = fields[2]
    return excluded


def points(merged):
    """Coverage points of the RTL in a merged Verilator coverage file, as
    (file, line, kind) and whether any run hit them. A module built with
    other parameters is another module to Verilator, so its points are
    folded onto the same source place."""
    found = {}
    with open(merged, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            path = os.path.relpath(os.path.abspath(fields.get("f", "")), ROOT)
            if not re.match(r"rtl/olv_lpm\w*\.v$", path):
                continue
            kind = "branch" if fields.get("page", "").startswith("v_branch") else "line"
            place = (path, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
            found[place] = found.get(place, False) or int(count) > 0
    return [(place[0], place[1], place[3], hit) for place, hit in found.items()]


def report(out_dir, merged):
    excluded = read_exclusions()
    table = {}
    for path, line, kind, hits in points(merged):
        if (path, line) in excluded:
            continue
        entry = table.setdefault(path, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        if hits:
            entry[kind][0] += 1
    if not table:
        print("no RTL coverage points found in %s" % merged)
        return None
    rows = ["%-28s %14s %14s" % ("file", "lines", "branches")]
    totals = {"line": [0, 0], "branch": [0, 0]}

    def cell(pair):
        return "%d/%d %5.1f%%" % (pair[0], pair[1], 100.0 * pair[0] / pair[1] if pair[1] else 100.0)

    for path in sorted(table):
        entry = table[path]
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        rows.append("%-28s %14s %14s" % (path, cell(entry["line"]), cell(entry["branch"])))
    rows.append("%-28s %14s %14s" % ("total", cell(totals["line"]), cell(totals["branch"])))
    rows.append("exclusions: %d, each with its reason in the exclusions file" % len(excluded))
    text = "\n".join(rows) + "\n"
    with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    shares = [100.0 * pair[0] / pair[1] for pair in totals.values() if pair[1]]
    return min(shares) if shares else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--file-list", default=os.path.join(ROOT, "rtl", "olv_lpm.f"))
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"), help="top-level test list")
    args = parser.parse_args()
    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)

    runs = [run for run in regress.read_lists(args.list) if run.bench_dir is None and run.top == regress.PAIR_TOP]
    if not runs:
        print("no top-level run in dv/tests.list")
        return 1
    builds = {}
    for run in runs:
        builds.setdefault(build_key(run), run)
    # a few builds at a time, each with its share of the cores
    parallel_builds = max(1, min(len(builds), args.jobs // 4))
    build_jobs = max(1, args.jobs // parallel_builds)
    with ProcessPoolExecutor(max_workers=parallel_builds) as pool:
        list(pool.map(build, [(run, out_dir, args.file_list, build_jobs) for run in builds.values()]))
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(execute, [(run, out_dir) for run in runs]))

    passed = failed = 0
    for name, run_passed, run_failed, notes in outcomes:
        print("%-5s %s %s" % ("PASS" if run_failed == 0 else "FAIL", name, " ".join(notes)))
        passed += run_passed
        failed += run_failed

    data = sorted(glob.glob(os.path.join(out_dir, "run", "*", "coverage.dat")))
    if not data:
        print("no coverage data written")
        return 1
    merged = os.path.join(out_dir, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"), "--annotate-min", "1", merged],
        check=True,
        stdout=subprocess.DEVNULL,
    )
    worst = report(out_dir, merged)
    print("%d passed, %d failed" % (passed, failed))
    if worst is None:
        return 1
    print("coverage target %.0f%% of lines and of branches: %s" % (TARGET, "met" if worst >= TARGET else "MISSED"))
    return 0 if worst >= TARGET and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
