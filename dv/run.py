#!/usr/bin/env python3
"""Build and run the pair-testbench runs listed in dv/tests.list."""

import argparse
import glob
import os
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ProcessPoolExecutor

from cocotb_tools.runner import get_runner

from regress import BUILDS

sys.dont_write_bytecode = True

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
BUILD_ROOT = os.path.join(ROOT, "build", "dv")



class Run:
    def __init__(self, line_number, fields):
        if len(fields) not in (5, 6):
            raise ValueError("tests.list line %d: expected 5 or 6 fields" % line_number)
        self.module, self.toplevel, lane_w, self.build, seed = fields[:5]
        self.known = len(fields) == 6 and fields[5] == "known"
        if len(fields) == 6 and not self.known:
            raise ValueError("tests.list line %d: unknown flag %s" % (line_number, fields[5]))
        self.lane_w = int(lane_w)
        self.seed = int(seed)
        builds = self.build.split("/")
        if len(builds) == 1:
            builds = builds * 2
        for name in builds:
            if name not in BUILDS:
                raise ValueError("tests.list line %d: unknown build %s" % (line_number, name))
        self.build_a, self.build_b = builds

    @property
    def build_name(self):
        return "%s_%s_w%d" % (self.build_a, self.build_b, self.lane_w)

    @property
    def name(self):
        return "%s_%s_w%d_s%d" % (self.module, self.build.replace("/", "-"), self.lane_w, self.seed)

    def parameters(self):
        parameters = {"LANE_W": self.lane_w}
        for prefix, build in (("A_", self.build_a), ("B_", self.build_b)):
            for key, value in BUILDS[build].items():
                parameters[prefix + key] = value
        return parameters


def read_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                runs.append(Run(number, line.split()))
    return runs


def sources(rtl_dir, with_checkers=True):
    files = [os.path.join(ROOT, "dv", "tb", "olv_lpm_pair_tb.sv")]
    file_list = os.path.join(rtl_dir, "olv_lpm.f")
    if os.path.exists(file_list):
        with open(file_list) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith(("#", "//", "+", "-")):
                    files.append(os.path.join(ROOT, line) if not os.path.isabs(line) else line)
    else:
        files += sorted(glob.glob(os.path.join(rtl_dir, "*.v")))
    if with_checkers:
        files += sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "*.sv")))
    return files


def build(run):
    runner = get_runner("verilator")
    runner.build(
        sources=sources(run.rtl_dir, run.with_checkers),
        includes=[run.rtl_dir, os.path.join(ROOT, "rtl"), os.path.join(ROOT, "dv", "checkers")],
        hdl_toplevel=run.toplevel,
        parameters=run.parameters(),
        build_args=[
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
        build_dir=os.path.join(run.out_dir, "sim", run.build_name),
        timescale=("1ns", "1ps"),
        waves=bool(os.environ.get("OLV_WAVES")),
        log_file=os.path.join(run.out_dir, "sim", run.build_name + ".log"),
    )


def execute(run):
    runner = get_runner("verilator")
    test_dir = os.path.join(run.out_dir, "run", run.name)
    os.makedirs(test_dir, exist_ok=True)
    results = os.path.join(test_dir, "results.xml")
    if os.path.exists(results):
        os.remove(results)
    for folder in (os.path.join(ROOT, "dv", "env"), os.path.join(ROOT, "dv", "tests")):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    env = {
        "PYTHONDONTWRITEBYTECODE": "1",
        "OLV_SEED": str(run.seed),
        "OLV_LANE_W": str(run.lane_w),
        "OLV_BUILD": run.build,
    }
    try:
        runner.test(
            test_module=run.module,
            hdl_toplevel=run.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=os.path.join(run.out_dir, "sim", run.build_name),
            test_dir=test_dir,
            seed=run.seed,
            plusargs=(["+verilator+rand+reset+2"] if run.random_init else [])
            + ["+verilator+seed+%d" % (run.seed % 1000000 + 1)],
            extra_env=env,
            results_xml=results,
            log_file=os.path.join(test_dir, "sim.log"),
            waves=bool(os.environ.get("OLV_WAVES")),
            test_filter=run.test_filter,
        )
    except Exception as error:
        return run.name, 0, 1, ["run error: %s" % error]
    return (run.name,) + count_results(results)


def count_results(path):
    if not os.path.exists(path):
        return 0, 1, ["no results file"]
    passed = 0
    failed = 0
    notes = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            notes.append(case.get("name"))
        elif case.find("skipped") is not None:
            failed += 1
            notes.append(case.get("name") + " (skipped)")
        else:
            passed += 1
    if passed + failed == 0:
        return 0, 1, ["no test ran"]
    return passed, failed, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--jobs", "-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--filter", default="", help="run only lines whose test module contains this")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="design source folder, for a copy")
    parser.add_argument("--out", default=BUILD_ROOT, help="build and run folder")
    parser.add_argument("--test", default=None, help="regular expression selecting test cases within a module")
    parser.add_argument("--zero-init", action="store_true", help="start every flop from zero instead of a random value (diagnosis)")
    parser.add_argument("--no-checkers", action="store_true", help="leave out the bound checkers (bring-up of a stand-in only)")
    args = parser.parse_args()

    runs = [run for run in read_list(args.list) if args.filter in run.module]
    for run in runs:
        run.rtl_dir = os.path.abspath(args.rtl)
        run.out_dir = os.path.abspath(args.out)
        run.with_checkers = not args.no_checkers
        run.random_init = not args.zero_init
        run.test_filter = args.test
    if not runs:
        print("no run selected")
        return 1

    builds = {}
    for run in runs:
        builds.setdefault(run.build_name, run)
    with ProcessPoolExecutor(max_workers=min(args.jobs, len(builds))) as pool:
        list(pool.map(build, builds.values()))

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(execute, runs))

    passed = failed = known = 0
    for run, (name, run_passed, run_failed, notes) in zip(runs, outcomes):
        state = "PASS" if run_failed == 0 else ("KNOWN" if run.known else "FAIL")
        print("%-5s %s %s" % (state, name, " ".join(notes)))
        if run_failed == 0:
            passed += 1
        elif run.known:
            known += 1
        else:
            failed += 1
    print("known failures: %d" % known)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
