#!/usr/bin/env python3
"""Run every proof of dv/formal in parallel and judge the results."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
from job_slots import JobSlots  # noqa: E402

# Every proof that must run. A job is a .sby file and one of its tasks.
EXPECTED = [
    "rx_assembly_prove",
    "rx_assembly_cover",
    "rx_lock_decode",
    "rx_lock_lane",
    "rx_lock_cover_decode",
    "rx_lock_cover_lane",
    "tx_steering_prove",
    "tx_steering_cover",
    "width_engine_prove",
    "width_engine_cover",
    "power_lanes_states",
    "power_lanes_progress",
    "power_lanes_withdraw",
    "power_lanes_committed",
    "power_lanes_answer",
    "power_lanes_cover",
    "power_lanes_cover_answer",
    "rpl_rxbuf_order_vc1",
    "rpl_rxbuf_order_vc2",
    "rpl_rxbuf_order_vc3",
    "rpl_rxbuf_order_vc4",
    "rpl_rxbuf_bound_vc1",
    "rpl_rxbuf_bound_vc2",
    "rpl_rxbuf_bound_vc3",
    "rpl_rxbuf_bound_vc4",
    "rpl_rxbuf_cover_vc1",
    "rpl_rxbuf_cover_vc2",
    "rpl_rxbuf_cover_vc3",
    "rpl_rxbuf_cover_vc4",
    "rpl_replay_prove",
    "rpl_replay_cover",
    "rpl_link_prove",
    "rpl_link_cover",
    "rpl_seq_bmc",
    "rpl_seq_cover",
]

# Proofs that fail on a fault handed to the design, listed as known issues.
# Their failure is reported but does not fail the run.
KNOWN = {}

TOOLS = ["sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2"]


def sections(path):
    found = {}
    name = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = re.match(r"^\[(\w+)\]\s*$", line)
            if match:
                name = match.group(1)
                found[name] = []
            elif name is not None and line.strip() and not line.startswith("#"):
                found[name].append(line.strip())
    return found


def for_task(lines, task):
    """Lines of a section that apply to a task: untagged, or tagged with it."""
    kept = []
    for line in lines:
        match = re.match(r"^(\w+):\s*(.*)$", line)
        if match is None:
            kept.append(line)
        elif match.group(1) == task:
            kept.append(match.group(2))
    return kept


def jobs():
    found = []
    for name in sorted(os.listdir(HERE)):
        if not name.endswith(".sby"):
            continue
        path = os.path.join(HERE, name)
        parts = sections(path)
        tasks = parts.get("tasks") or [""]
        for task in tasks:
            options = dict(line.split(None, 1) for line in for_task(parts.get("options", []), task))
            engine = " ".join(for_task(parts.get("engines", []), task)) or "?"
            mode = options.get("mode", "?")
            depth = options.get("depth", "20")
            if mode == "prove" and engine.startswith("abc pdr"):
                reach = "unbounded"
            elif mode == "prove":
                reach = "unbounded (k-induction to %s)" % depth
            elif mode == "bmc":
                reach = "bounded, depth %s" % depth
            elif mode == "cover":
                reach = "cover, depth %s" % depth
            else:
                reach = "?"
            stem = name[: -len(".sby")]
            found.append(
                {
                    "name": "%s_%s" % (stem, task) if task else stem,
                    "file": name,
                    "task": task,
                    "engine": engine,
                    "reach": reach,
                }
            )
    return found


def run(job, out, limit):
    work = os.path.join(out, job["name"])
    command = ["sby", "-f", "-d", work, job["file"]]
    if job["task"]:
        command.append(job["task"])
    start = time.time()
    try:
        with open(os.path.join(out, job["name"] + ".log"), "w") as log:
            subprocess.run(command, cwd=HERE, stdout=log, stderr=subprocess.STDOUT, timeout=limit)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.time() - start
    status = "ERROR"
    try:
        with open(os.path.join(work, "status")) as handle:
            words = handle.read().split()
        if words and words[0] in ("PASS", "FAIL", "UNKNOWN", "ERROR"):
            status = words[0]
    except OSError:
        pass
    return status, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", help="run only the proofs whose name matches this regular expression")
    args = parser.parse_args()

    missing_tools = [tool for tool in TOOLS if shutil.which(tool) is None]
    for tool in missing_tools:
        print("ERROR  tool %s not found" % tool)
    if missing_tools:
        print("formal: tools missing, no proof run")
        return 1

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    found = jobs()
    expected = EXPECTED
    if args.only:
        found = [job for job in found if re.search(args.only, job["name"])]
        expected = [name for name in EXPECTED if re.search(args.only, name)]
    names = [job["name"] for job in found]
    missing = [name for name in expected if name not in names]
    unlisted = [name for name in names if name not in EXPECTED]

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        slots = JobSlots()

        def run_in_slot(job):
            with slots.slot():
                return run(job, out, args.timeout)

        futures = {pool.submit(run_in_slot, job): job for job in found}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]["name"]] = future.result()

    failed = 0
    known = 0
    for job in found:
        status, seconds = results[job["name"]]
        note = ""
        if job["name"] in KNOWN:
            note = "  known: " + KNOWN[job["name"]]
        print("%-7s %-24s %-14s %-32s %5.0f s%s" % (status, job["name"], job["engine"], job["reach"], seconds, note))
        if status == "FAIL" and job["name"] in KNOWN:
            known += 1
        elif status != "PASS":
            failed += 1
    for name in missing:
        print("MISSING %s" % name)
    for name in unlisted:
        print("ERROR   %s is not in the list of proofs" % name)

    bad = failed + len(missing) + len(unlisted)
    passed = len(found) - failed - known
    # name the proofs that did not pass in the last line, which a short log keeps
    losers = ["%s (%s)" % (job["name"], results[job["name"]][0]) for job in found
              if results[job["name"]][0] != "PASS" and not (results[job["name"]][0] == "FAIL" and job["name"] in KNOWN)]
    losers += ["%s (missing)" % name for name in missing] + ["%s (unlisted)" % name for name in unlisted]
    print("formal: %d proofs, %d passed, %d known failures, %d not passed%s"
          % (len(expected), passed, known, bad, ": " + ", ".join(losers) if losers else ""))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
