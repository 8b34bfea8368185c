#!/usr/bin/env python3
"""Run each planted fault of the mutant table on a copy of the project."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ACCEPTED = os.path.join(ROOT, "dv", "mutants", "accepted.tsv")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")


def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                ident, name, number, old, new, test = line.rstrip("\n").split("\t")
                rows.append({"id": ident, "file": name, "line": int(number), "old": old, "new": new, "test": test})
    return rows


def read_accepted():
    """Survivors proved equivalent or waived, with the reason, by id."""
    accepted = {}
    if os.path.exists(ACCEPTED):
        with open(ACCEPTED) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, outcome, reason = line.rstrip("\n").split("\t")
                    accepted[ident] = "%s: %s" % (outcome, reason)
    return accepted


def make_copy(row, work):
    """A copy of the committed project, so edits in progress never leak in."""
    tree = os.path.join(work, "tree")
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", tree], input=archive.stdout, check=True)
    return tree


def plant(row, tree):
    """Replaces the row's line in the copy. Returns False when the line is gone."""
    path = os.path.join(tree, "rtl", row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    places = [row["line"] - 1] if lines[row["line"] - 1].split("//")[0].strip() == row["old"] else []
    if not places:
        places = [index for index, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if len(places) != 1:
        return False
    index = places[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def test_pattern(row):
    """Run names of the row's test, for the test target's ONLY filter."""
    test = row["test"]
    if test.startswith("unit:rpl_"):
        # the shipped build's runs only, to keep the run short
        return "^test_olv_%s_rpl_s" % test[len("unit:") :]
    if test.startswith("unit:"):
        return "^test_olv_lpm_%s_" % test[len("unit:") :]
    return "^%s_" % test


def run_row(row, out, timeout):
    work = os.path.join(out, row["id"])
    os.makedirs(work, exist_ok=True)
    tree = make_copy(row, work)
    if not plant(row, tree):
        return row, "line gone", ""
    try:
        result = subprocess.run(
            ["make", "--no-print-directory", "test", "BUILD=build", "JOBS=2", "ONLY=" + test_pattern(row)],
            cwd=tree,
            capture_output=True,
            text=True,
            timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    output = result.stdout + result.stderr
    with open(os.path.join(work, "test.log"), "w") as handle:
        handle.write(output)
    counts = [SUMMARY.match(line.strip()) for line in output.split("\n")]
    counts = [match for match in counts if match]
    if not counts:
        return row, "no result", ""
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    failing_runs = [line for line in output.split("\n") if line.startswith("FAIL")]
    if any("no run listed" in line for line in failing_runs):
        return row, "no test", ""
    if failed and all("no results file" in line for line in failing_runs):
        return row, "build error", ""
    return row, "killed" if failed else "survived", "%d passed, %d failed" % (passed, failed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per fault")
    parser.add_argument("ids", nargs="*", help="only these rows")
    args = parser.parse_args()

    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, os.path.abspath(args.out), args.timeout), rows))

    killed = 0
    for row, state, detail in outcomes:
        killed += state == "killed"
        print("%-4s %-9s %-22s %-14s %s" % (row["id"], state, "%s:%d" % (row["file"], row["line"]), row["test"], detail))
    # a survivor accepted as equivalent must pass its proof again; a waived
    # one stands on its written reason
    accepted = read_accepted()
    for ident in list(accepted):
        if accepted[ident].startswith("waived"):
            continue
        if any(row["id"] == ident and state == "survived" for row, state, _ in outcomes):
            prover = os.path.join(ROOT, "dv", "mutants", "proofs", "prove.py")
            proof = subprocess.run([sys.executable, prover, ident], capture_output=True, text=True)
            if proof.returncode != 0:
                del accepted[ident]
    # a row whose line is gone or that does not build leaves the table
    survivors = [row["id"] for row, state, _ in outcomes if state not in ("killed", "line gone", "build error")]
    open_survivors = [ident for ident in survivors if ident not in accepted]
    waived = [ident for ident in accepted if accepted[ident].startswith("waived")]
    if len(waived) > 2:
        print("more than two rows waived: %s" % " ".join(waived))
        open_survivors += waived
    print("%d of %d planted faults killed" % (killed, len(outcomes)))
    for ident in survivors:
        print("not killed: %s (%s)" % (ident, accepted.get(ident, "no test, proof or waiver")))
    return 0 if not open_survivors else 1


if __name__ == "__main__":
    sys.exit(main())
