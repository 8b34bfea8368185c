#!/usr/bin/env python3
"""Build and run the activity monitor bench on Verilator."""

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree

from cocotb_tools.runner import get_runner

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


def count_results(path):
    if not os.path.exists(path):
        return 0, 1, ["no results file"]
    passed = failed = 0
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
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "unit", "activity"))
    parser.add_argument("--seeds", default="1,2,3", help="comma-separated seeds, one run each")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="design source folder, for a copy")
    parser.add_argument("--coverage", action="store_true", help="collect line and branch coverage")
    args = parser.parse_args()

    out = os.path.abspath(args.out)
    build_dir = os.path.join(out, "sim")
    build_args = ["--assert", "-Wall", "-Wno-fatal"]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    runner = get_runner("verilator")
    runner.build(
        sources=[os.path.join(os.path.abspath(args.rtl), "olv_lpm_activity.v")],
        includes=[os.path.abspath(args.rtl)],
        hdl_toplevel="olv_lpm_activity",
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=os.path.join(out, "build.log"),
    )

    if HERE not in sys.path:
        sys.path.insert(0, HERE)
    total_passed = total_failed = 0
    for seed in [int(text) for text in args.seeds.split(",") if text]:
        test_dir = os.path.join(out, "seed%d" % seed)
        os.makedirs(test_dir, exist_ok=True)
        results = os.path.join(test_dir, "results.xml")
        if os.path.exists(results):
            os.remove(results)
        try:
            runner.test(
                test_module="test_olv_lpm_activity",
                hdl_toplevel="olv_lpm_activity",
                hdl_toplevel_lang="verilog",
                build_dir=build_dir,
                test_dir=test_dir,
                seed=seed,
                extra_env={"OLV_SEED": str(seed), "PYTHONPATH": HERE},
                results_xml=results,
                log_file=os.path.join(test_dir, "sim.log"),
            )
        except Exception as error:
            print("FAIL  seed %d: run error: %s" % (seed, error))
            total_failed += 1
            continue
        passed, failed, notes = count_results(results)
        print("%-5s seed %d: %d passed %s" % ("PASS" if failed == 0 else "FAIL", seed, passed, " ".join(notes)))
        total_passed += passed
        total_failed += failed

    print("%d passed, %d failed" % (total_passed, total_failed))
    return 0 if total_failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
