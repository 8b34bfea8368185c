#!/usr/bin/env python3
"""Run each planted fault of the mutant table on a copy of the project."""

import argparse
import heapq
import io
import os
import re
import shutil
import subprocess
import sys
import tarfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from job_slots import JobSlots  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ACCEPTED = os.path.join(ROOT, "dv", "mutants", "accepted.tsv")
PROVER = os.path.join(ROOT, "dv", "mutants", "proofs", "prove.py")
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


def committed_tree():
    """The committed project as a tar archive, so edits in progress never leak in."""
    return subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True, check=True).stdout


def make_copy(archive, work):
    tree = os.path.join(work, "tree")
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    with tarfile.open(fileobj=io.BytesIO(archive)) as handle:
        handle.extractall(tree, filter="tar")
    return tree


def plant(row, tree):
    """Replaces the row's line in the copy. Returns False when the line is gone."""
    path = os.path.join(tree, "rtl", row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    at = row["line"] - 1
    places = [at] if at < len(lines) and lines[at].split("//")[0].strip() == row["old"] else []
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
    if test.startswith("unit:mtl_"):
        return "^test_olv_%s_" % test[len("unit:") :]
    if test.startswith("unit:rpl_"):
        # the shipped build's runs only, to keep the run short
        return "^test_olv_%s_rpl_s" % test[len("unit:") :]
    if test.startswith("unit:"):
        return "^test_olv_lpm_%s_" % test[len("unit:") :]
    return "^%s_" % test


class Row:
    """One planted fault, its copy and the runs of its named test."""

    def __init__(self, row, out):
        self.row = row
        self.work = os.path.join(out, row["id"])
        self.tree = None
        self.runs = []
        self.results = {}
        self.state = None
        self.killed = False
        self.skipped = 0

    def prepare(self, archive):
        os.makedirs(self.work, exist_ok=True)
        self.tree = make_copy(archive, self.work)
        if not plant(self.row, self.tree):
            self.state = "line gone"
            return
        listing = subprocess.run([sys.executable, "dv/regress.py", "--list", "--only", test_pattern(self.row)],
                                 cwd=self.tree, capture_output=True, text=True)
        self.runs = listing.stdout.split()
        if listing.returncode != 0 or not self.runs:
            self.state = "no test"

    def run(self, name, timeout):
        """One run of the row's test on the simulator, through the test target."""
        command = ["make", "--no-print-directory", "test", "BUILD=build", "JOBS=1", "ONLY=^%s$$" % re.escape(name)]
        try:
            result = subprocess.run(command, cwd=self.tree, capture_output=True, text=True, timeout=timeout)
            output = result.stdout + result.stderr
        except subprocess.TimeoutExpired:
            return "time-out", 0, 0, "time-out after %d s\n" % timeout
        counts = [SUMMARY.match(line.strip()) for line in output.split("\n")]
        counts = [match for match in counts if match]
        if not counts:
            return "no result", 0, 0, output
        passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
        failing = [line for line in output.split("\n") if line.startswith("FAIL")]
        if any("no run listed" in line for line in failing):
            return "no test", passed, failed, output
        # a run that the simulator command stopped on the clock is no kill
        if any("simulator exit 124" in line for line in failing) and all("no results file" in line for line in failing):
            return "time-out", passed, failed, output
        if failed and all("no results file" in line for line in failing):
            return "build error", passed, failed, output
        return "killed" if failed else "survived", passed, failed, output

    def outcome(self):
        """The row's state and its summed counts, once every run is decided."""
        if self.state:
            return self.state, ""
        states = [self.results[name][0] for name in self.runs if name in self.results]
        passed = sum(self.results[name][1] for name in self.results)
        failed = sum(self.results[name][2] for name in self.results)
        detail = "%d passed, %d failed" % (passed, failed)
        if self.skipped:
            detail += ", %d of %d runs left out after the kill" % (self.skipped, len(self.runs))
        for state in ("killed", "time-out", "no result", "no test", "build error"):
            if state in states:
                return state, detail
        if len(states) < len(self.runs):
            return "no result", detail
        return "survived", detail

    def write_log(self):
        with open(os.path.join(self.work, "test.log"), "w") as handle:
            for name in self.runs:
                if name in self.results:
                    handle.write(self.results[name][3])
                else:
                    handle.write("%s not started, the row was already killed\n" % name)


def schedule(rows, jobs, timeout, accepted):
    """Runs every row's runs on a pool of single simulator jobs. The first
    run of every row goes ahead of any second run, pair benches ahead of
    unit benches, and a row that is killed starts no further run. The
    proofs of the rows accepted as equivalent start first, because they
    are the longest jobs, and count only for a row that survives."""
    queue = []
    for row in rows:
        if accepted.get(row.row["id"], "").startswith("proved"):
            heapq.heappush(queue, (0, 0, 0, len(queue), "proof", row, None))
        heavy = 0 if row.row["test"].startswith("unit:") else 1
        for index, name in enumerate(row.runs):
            heapq.heappush(queue, (1, index, -heavy, len(queue), "run", row, name))
    lock = threading.Lock()
    slots = JobSlots()
    pending = {row.row["id"]: len(row.runs) for row in rows}
    proofs = {}

    def finish(row):
        """Called under the lock when the row's last run has ended."""
        row.write_log()

    def next_job():
        """The next job worth running, or None, under the lock."""
        while queue:
            _, _, _, _, kind, row, name = heapq.heappop(queue)
            if kind == "run" and row.killed:
                row.skipped += 1
                pending[row.row["id"]] -= 1
                if pending[row.row["id"]] == 0:
                    finish(row)
                continue
            return kind, row, name
        return None

    def worker():
        while True:
            # the slot comes first, so a row killed meanwhile is not started
            with slots.slot():
                with lock:
                    job = next_job()
                if job is None:
                    return
                kind, row, name = job
                if kind == "proof":
                    started = time.time()
                    # The proof's .sby file names its inputs in the default
                    # folder. Two eqy partitions at a time keep a proof near
                    # the one slot it holds.
                    proof = subprocess.run([sys.executable, PROVER, row.row["id"], "--jobs", "2"],
                                           capture_output=True, text=True)
                    with open(os.path.join(row.work, "proof.log"), "w") as handle:
                        handle.write(proof.stdout + proof.stderr)
                    with lock:
                        proofs[row.row["id"]] = (proof.returncode, time.time() - started)
                    continue
                result = row.run(name, timeout)
            with lock:
                row.results[name] = result
                row.killed = row.killed or result[0] == "killed"
                pending[row.row["id"]] -= 1
                if pending[row.row["id"]] == 0:
                    finish(row)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        workers = [pool.submit(worker) for _ in range(jobs)]
        for future in workers:
            future.result()
    return proofs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="simulator runs at once")
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per run")
    parser.add_argument("ids", nargs="*", help="only these rows")
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    started = time.time()

    archive = committed_tree()
    rows = [Row(row, out) for row in read_table() if not args.ids or row["id"] in args.ids]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(lambda row: row.prepare(archive), rows))
    accepted = read_accepted()
    proofs = schedule([row for row in rows if not row.state], max(1, args.jobs), args.timeout, accepted)

    killed = 0
    outcomes = []
    for row in rows:
        state, detail = row.outcome()
        outcomes.append((row.row, state))
        killed += state == "killed"
        print("%-4s %-11s %-22s %-14s %s" % (row.row["id"], state, "%s:%d" % (row.row["file"], row.row["line"]),
                                             row.row["test"], detail))

    # a survivor accepted as equivalent must pass its proof again; a waived
    # one stands on its written reason
    for ident in sorted(accepted):
        if accepted[ident].startswith("waived"):
            continue
        if any(row["id"] == ident and state == "survived" for row, state in outcomes):
            status, seconds = proofs.get(ident, (None, 0))
            print("proof %s: %s (%.0f s)" % (ident, "passed" if status == 0 else "FAILED, see its proof.log", seconds))
            if status != 0:
                del accepted[ident]
    # A row whose line is gone or that does not build leaves the table, and
    # a proof or waiver stands only for a row that ran and survived.
    survivors = [row["id"] for row, state in outcomes if state not in ("killed", "line gone", "build error")]
    open_survivors = [row["id"] for row, state in outcomes if row["id"] in survivors
                      and (state != "survived" or row["id"] not in accepted)]
    waived = [ident for ident in accepted if accepted[ident].startswith("waived")]
    if len(waived) > 2:
        print("more than two rows waived: %s" % " ".join(waived))
        open_survivors += waived
    print("%d of %d planted faults killed" % (killed, len(outcomes)))
    states = {row["id"]: state for row, state in outcomes}
    for ident in survivors:
        if ident in open_survivors:
            print("not killed: %s (%s, no passing proof or waiver stands for it)" % (ident, states[ident]))
        else:
            print("not killed: %s (%s)" % (ident, accepted[ident]))
    print("wall time: %.0f s" % (time.time() - started))
    return 0 if not open_survivors else 1


if __name__ == "__main__":
    sys.exit(main())
