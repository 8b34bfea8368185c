#!/usr/bin/env python3
"""Build and run the receive path bench in Verilator."""

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree

from cocotb_tools.runner import get_runner

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
RTL = os.path.join(ROOT, "rtl")

SOURCES = [
    "olv_lpm_rx.v",
    "olv_lpm_rx_lane.v",
    "olv_lpm_rx_deskew.v",
    "olv_lpm_rx_decode.v",
    "olv_lpm_rx_flit.v",
    "olv_lpm_crc8.v",
    "olv_lpm_clock_gate.v",
]
CHECKER = os.path.join(ROOT, "dv", "checkers", "olv_lpm_rx_checker.sv")

# lane width, x2 built, and the tests run; the full width runs one traffic case
RUNS = [
    (40, 1, None),
    (40, 0, None),
    (320, 1, "test_full_width"),
]


def count_results(path):
    tree = ElementTree.parse(path)
    passed = 0
    failed = 0
    for case in tree.iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        elif case.find("skipped") is None:
            passed += 1
    return passed, failed


def run(lane_w, has_x2, tests, seed, waves, rtl, build_root, coverage, checker, random_init):
    build_dir = os.path.join(build_root, "verilator_w%d_x2%d" % (lane_w, has_x2))
    runner = get_runner("verilator")
    runner.build(
        sources=[os.path.join(rtl, name) for name in SOURCES] + [checker],
        includes=[rtl],
        hdl_toplevel="olv_lpm_rx",
        parameters={"LANE_W": lane_w, "HAS_X2": has_x2},
        build_args=["--assert", "-Wno-fatal", "-Wno-LATCH", "-Wno-MULTIDRIVEN",
                    "--x-assign", "unique", "--x-initial", "unique"]
        + (["--trace-fst", "--trace-structs"] if waves else [])
        + (["--coverage-line", "--coverage-toggle"] if coverage else []),
        build_dir=build_dir,
        always=True,
    )
    results = os.path.join(build_dir, "results_s%d.xml" % seed)
    runner.test(
        hdl_toplevel="olv_lpm_rx",
        test_module="test_olv_lpm_rx",
        test_dir=build_dir,
        build_dir=build_dir,
        testcase=tests,
        seed=seed,
        extra_env={
            "OLV_LANE_W": str(lane_w),
            "OLV_BUILD": "default" if has_x2 else "no_x2",
            "OLV_SEED": str(seed),
            "PYTHONPATH": os.pathsep.join([HERE] + sys.path),
        },
        results_xml=results,
        waves=waves,
        plusargs=["+verilator+rand+reset+%d" % (2 if random_init else 0),
                  "+verilator+seed+%d" % (seed + 1)],
    )
    return count_results(results)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lane-w", type=int, help="one lane width only")
    parser.add_argument("--no-x2", action="store_true", help="with --lane-w, the build without x2")
    parser.add_argument("--test", action="append", help="one test (repeatable)")
    parser.add_argument("--waves", action="store_true")
    parser.add_argument("--coverage", action="store_true", help="line and toggle coverage")
    parser.add_argument("--rtl", default=RTL, help="RTL folder, such as a copy with a planted fault")
    parser.add_argument("--checker", default=CHECKER, help="checker source, such as a copy")
    parser.add_argument("--zero-init", action="store_true",
                        help="start every flop from zero instead of a random value (diagnosis)")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "rx"), help="build folder")
    args = parser.parse_args()

    runs = RUNS
    if args.lane_w is not None:
        runs = [(args.lane_w, 0 if args.no_x2 else 1, None)]
    total_passed = 0
    total_failed = 0
    for lane_w, has_x2, only in runs:
        tests = args.test if args.test else ([only] if only else None)
        passed, failed = run(lane_w, has_x2, tests, args.seed, args.waves,
                             os.path.abspath(args.rtl), os.path.abspath(args.build), args.coverage,
                             os.path.abspath(args.checker), not args.zero_init)
        total_passed += passed
        total_failed += failed
    print("rx: %d passed, %d failed" % (total_passed, total_failed))
    return 1 if total_failed or total_passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
