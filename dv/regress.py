#!/usr/bin/env python3
"""Runs the test lists on the simulator or on Verilator, judges every run, and
reports line, branch and cover-point coverage of a Verilator run."""

import argparse
import glob
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor

from job_slots import JobSlots

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))

# top parameters of each build: the four shipped Olivares-LPM builds, and
# the shipped Olivares-RPL build with its five test builds
BUILDS = {
    "default": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 1},
    "no_l0s": {"HAS_L0S": 0, "HAS_X2": 1, "HAS_RESIDENCY": 1},
    "no_x2": {"HAS_L0S": 1, "HAS_X2": 0, "HAS_RESIDENCY": 1},
    "no_residency": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 0},
    "rpl": {"NUM_VC": 2, "REPLAY_DEPTH": 128, "RX_DEPTH": 128},
    "rpl_vc1": {"NUM_VC": 1, "REPLAY_DEPTH": 128, "RX_DEPTH": 128},
    "rpl_vc4": {"NUM_VC": 4, "REPLAY_DEPTH": 128, "RX_DEPTH": 128},
    "rpl_small": {"NUM_VC": 2, "REPLAY_DEPTH": 32, "RX_DEPTH": 32},
    "rpl_vc3": {"NUM_VC": 3, "REPLAY_DEPTH": 128, "RX_DEPTH": 128},
    "rpl_rx256": {"NUM_VC": 2, "REPLAY_DEPTH": 128, "RX_DEPTH": 256},
    # Olivares-MTL: the shipped build and the small test build
    "mtl": {"NUM_TAGS": 256, "ID_W": 10, "CPL_DEPTH": 64},
    "mtl_small": {"NUM_TAGS": 32, "ID_W": 4, "CPL_DEPTH": 8},
    # two complete ports, each an Olivares-RPL over an Olivares-LPM
    "stack": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 1, "NUM_VC": 2, "REPLAY_DEPTH": 128, "RX_DEPTH": 128},
    # two complete ports, each an Olivares-MTL over an Olivares-RPL over an Olivares-LPM
    "mtl_stack": {"HAS_L0S": 1, "HAS_X2": 1, "HAS_RESIDENCY": 1, "NUM_VC": 2, "REPLAY_DEPTH": 128, "RX_DEPTH": 128,
                  "NUM_TAGS": 256, "ID_W": 10, "CPL_DEPTH": 64},
}

# The shipped, small and RX_DEPTH 256 Olivares-RPL builds and the stack with
# the RAM wrappers' macro mappings of syn/ in place of their behavioural
# models, on the macro models of dv/models.
MACRO_BUILDS = {"rpl_macro": "rpl", "rpl_small_macro": "rpl_small", "rpl_rx256_macro": "rpl_rx256",
                "stack_macro": "stack"}
MACRO_VIEWS = {"olv_rpl_ram_1p.v": "syn/olv_rpl_ram_1p_asap7.v", "olv_rpl_ram_1r1w.v": "syn/olv_rpl_ram_1r1w_asap7.v"}
for macro_build, plain_build in MACRO_BUILDS.items():
    BUILDS[macro_build] = BUILDS[plain_build]

# pair testbench top and design top of each block
PAIR_TOPS = {"lpm": "olv_lpm_pair_tb", "rpl": "olv_rpl_pair_tb", "mtl": "olv_mtl_pair_tb", "stack": "olv_stack_tb",
             "mtl_stack": "olv_mtl_stack_tb"}
DESIGN_TOPS = {"lpm": "olv_lpm", "rpl": "olv_rpl", "mtl": "olv_mtl", "stack": "olv_port_tb",
               "mtl_stack": "olv_mtl_port_tb"}
BLOCKS = {"lpm": ["lpm"], "rpl": ["rpl"], "mtl": ["mtl"], "stack": ["lpm", "rpl"], "mtl_stack": ["lpm", "rpl", "mtl"]}
# testbench modules that make one port of a stack top
PORT_BENCHES = {"stack": ["olv_port_tb"], "mtl_stack": ["olv_port_tb", "olv_mtl_port_tb"]}
BLOCK_NAMES = {"lpm": "Olivares-LPM", "rpl": "Olivares-RPL", "mtl": "Olivares-MTL"}
# blocks whose coverage is measured against the target
COVERAGE_BLOCKS = ("lpm", "rpl")

TARGET = 90.0
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
VERILATOR_ARGS = [
    "--cc", "--exe", "--vpi", "--prefix", "Vtop", "-o", "sim",
    "--timescale", "1ns/1ps", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
]
# The pair testbench makes megabytes of C++, which builds far faster at
# these levels than at the default -Os and still runs fast.
VERILATOR_MAKEFLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0"


def block_of(build):
    if build.startswith("mtl_stack"):
        return "mtl_stack"
    if build.startswith("stack"):
        return "stack"
    if build.startswith("mtl"):
        return "mtl"
    return "rpl" if build.startswith("rpl") else "lpm"


class Run:
    """One line of a test list: module, top, LANE_W ('-' for Olivares-RPL),
    build, seed, and an optional 'known' for a failure listed as a known
    issue."""

    def __init__(self, path, number, fields, bench_dir):
        where = "%s:%d" % (os.path.relpath(path, ROOT), number)
        if len(fields) not in (5, 6) or (len(fields) == 6 and fields[5] != "known"):
            raise ValueError("%s: expected MODULE TOP LANE_W BUILD SEED [known]" % where)
        self.module, self.top, lane_w, self.build, seed = fields[:5]
        self.known = len(fields) == 6
        self.lane_w = None if lane_w == "-" else int(lane_w)
        self.seed = int(seed)
        self.bench_dir = bench_dir
        builds = self.build.split("/")
        if len(builds) == 1:
            builds = builds * 2
        for name in builds:
            if name not in BUILDS:
                raise ValueError("%s: unknown build %s" % (where, name))
        self.build_a, self.build_b = builds
        self.block = block_of(self.build_a)
        if block_of(self.build_b) != self.block or (self.block in ("rpl", "mtl")) != (self.lane_w is None):
            raise ValueError("%s: an Olivares-RPL or Olivares-MTL build takes LANE_W '-', an Olivares-LPM build a number"
                             % where)

    @property
    def name(self):
        if self.lane_w is None:
            return "%s_%s_s%d" % (self.module, self.build, self.seed)
        return "%s_%s_w%d_s%d" % (self.module, self.build.replace("/", "-"), self.lane_w, self.seed)

    @property
    def pair(self):
        return self.top in PAIR_TOPS.values()


def read_lists():
    runs = []
    lists = [(os.path.join(ROOT, "dv", "tests.list"), None)]
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tests.list"))):
        lists.append((path, os.path.dirname(path)))
    for path, bench_dir in lists:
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


def benches_without_list():
    """Unit bench folders with a test module but no tests.list, which would
    otherwise be left out without a word."""
    missing = []
    for bench_dir in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*"))):
        if glob.glob(os.path.join(bench_dir, "test_*.py")) and not os.path.exists(os.path.join(bench_dir, "tests.list")):
            missing.append(os.path.relpath(bench_dir, ROOT))
    return missing


def design_files(block="lpm"):
    """The RTL of the default file lists of the block, or of both blocks for
    the stack, as absolute paths."""
    files = []
    for name in BLOCKS[block]:
        with open(os.path.join(ROOT, "rtl", "olv_%s.f" % name)) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith(("//", "+", "-")):
                    files.append(os.path.join(ROOT, line))
    return files


def macro_files(files):
    """The file list with the RAM wrappers' macro mappings in place of their
    behavioural models, and the macro models added."""
    mapped = []
    for path in files:
        view = MACRO_VIEWS.get(os.path.basename(path))
        mapped.append(os.path.join(ROOT, view) if view else path)
    return mapped + sorted(glob.glob(os.path.join(ROOT, "dv", "models", "*.v")))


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
    if run.pair:
        # a stack's top joins two ports, each its own testbench module
        for name in PORT_BENCHES.get(run.block, []):
            bench_files.append(os.path.join(ROOT, "dv", "tb", name + ".sv"))
        bench_files.append(os.path.join(ROOT, "dv", "tb", run.top + ".sv"))
    if run.bench_dir:
        for pattern in ("*.sv", "*.v"):
            bench_files += sorted(glob.glob(os.path.join(run.bench_dir, pattern)))
    # each block's checkers bind to its own modules only
    checkers = []
    for name in BLOCKS[run.block]:
        checkers += sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "olv_%s_*.sv" % name)))
    files = design_files(run.block) + bench_files + checkers
    if run.build_a in MACRO_BUILDS:
        files = macro_files(files)

    # The LPM pair testbench takes a build per port, the other tops one build.
    wanted = {} if run.lane_w is None else {"LANE_W": run.lane_w}
    if run.pair and run.block == "lpm":
        for prefix, build in (("A_", run.build_a), ("B_", run.build_b)):
            for key, value in BUILDS[build].items():
                wanted[prefix + key] = value
    else:
        wanted.update(BUILDS[run.build_a])
    random_module = DESIGN_TOPS[run.block] if run.pair else run.top
    declared = top_parameters(run.top, files)
    parameters = {key: value for key, value in wanted.items() if key in declared}

    run_dir = os.path.join(out_dir, run.name)
    os.makedirs(run_dir, exist_ok=True)
    for stale in ("results.xml", "status", "begin", "coverage.dat", "covers.txt"):
        if os.path.exists(os.path.join(run_dir, stale)):
            os.remove(os.path.join(run_dir, stale))
    with open(os.path.join(run_dir, "sources.f"), "w") as handle:
        handle.write("+incdir+%s\n" % os.path.join(ROOT, "rtl"))
        for key, value in sorted(parameters.items()):
            handle.write("-G%s=%d\n" % (key, value))
        for path in files:
            handle.write(path + "\n")

    python_path = [os.path.join(ROOT, "dv", "env"), run.bench_dir or os.path.join(ROOT, "dv", "tests")]
    env = {
        "OLV_TOP": run.top,
        "OLV_MODULE": run.module,
        "OLV_SEED": str(run.seed),
        "OLV_LANE_W": "-" if run.lane_w is None else str(run.lane_w),
        "OLV_BUILD": run.build,
        "OLV_RANDOM_MODULE": random_module,
        "OLV_PYTHONPATH": os.pathsep.join(python_path),
    }
    with open(os.path.join(run_dir, "run.env"), "w") as handle:
        for key, value in env.items():
            handle.write("%s=%s\n" % (key, value))
    return run_dir


# Verilator

def cocotb_config(*args):
    return subprocess.run(["cocotb-config"] + list(args), capture_output=True, text=True, check=True).stdout.strip()


def verilator_build(run, run_dir, out_dir, args, jobs):
    """Builds the run's configuration once and returns the build folder."""
    with open(os.path.join(run_dir, "sources.f")) as handle:
        sources = handle.read()
    key = hashlib.sha1((run.top + sources + str(args.coverage) + str(args.waves)).encode()).hexdigest()[:10]
    build_dir = os.path.join(out_dir, "verilator", "%s_%s" % (run.top, key))
    # Verilator runs again every time, and make rebuilds only what changed.
    # The old binary goes first, so a failed build can't leave it in use.
    os.makedirs(build_dir, exist_ok=True)
    if os.path.exists(os.path.join(build_dir, "sim")):
        os.remove(os.path.join(build_dir, "sim"))
    with open(os.path.join(build_dir, "sources.f"), "w") as handle:
        handle.write(sources)
    libs = cocotb_config("--lib-dir")
    command = ["verilator"] + VERILATOR_ARGS + ["--top-module", run.top, "-Mdir", build_dir]
    # A unit bench may set a register inside its unit. The pair testbench
    # reaches only its ports, and opening all of it slows the build.
    command += ["--public-depth", "1"] if run.pair else ["--public-flat-rw"]
    if args.coverage:
        command += ["--coverage-line", "--coverage-user"]
    if args.waves:
        command += ["--trace-fst", "--trace-structs"]
    command += ["-LDFLAGS", "-Wl,-rpath,%s -L%s -lcocotbvpi_verilator" % (libs, libs)]
    command += ["-f", os.path.join(build_dir, "sources.f")]
    command += [os.path.join(cocotb_config("--share"), "lib", "verilator", "verilator.cpp")]
    # Every build compiles the same Verilator runtime, which takes about
    # half of a unit bench's build, so a compiler cache shared by the
    # builds of the out folder compiles it once.
    makeflags = VERILATOR_MAKEFLAGS
    env = dict(os.environ)
    if shutil.which("ccache"):
        makeflags += " OBJCACHE=ccache"
        env["CCACHE_DIR"] = os.path.join(out_dir, "verilator", "ccache")
    command += ["-MAKEFLAGS", makeflags, "--build", "-j", str(jobs)]
    with open(os.path.join(build_dir, "build.log"), "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, env=env)
    return build_dir


def verilator_run(run_dir, build_dir, args):
    """Runs one prepared run folder on a Verilator build, like the
    simulator command: status holds the exit code, begin marks the start."""
    env = dict(os.environ)
    with open(os.path.join(run_dir, "run.env")) as handle:
        env.update(line.rstrip("\n").split("=", 1) for line in handle if "=" in line)
    python_path = env["OLV_PYTHONPATH"] + (os.pathsep + os.environ["PYTHONPATH"] if os.environ.get("PYTHONPATH") else "")
    env.update({
        "COCOTB_TEST_MODULES": env["OLV_MODULE"],
        "COCOTB_TOPLEVEL": env["OLV_TOP"],
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_RANDOM_SEED": env["OLV_SEED"],
        "COCOTB_RESULTS_FILE": os.path.join(run_dir, "results.xml"),
        "COCOTB_TRUST_INERTIAL_WRITES": "1",
        "PYGPI_PYTHON_BIN": cocotb_config("--python-bin"),
        "GPI_USERS": "%s;%s" % (cocotb_config("--libpython"), cocotb_config("--pygpi-entry-point")),
        "PYTHONPATH": python_path,
    })
    command = [os.path.join(build_dir, "sim"), "+verilator+rand+reset+2", "+verilator+seed+%d" % (int(env["OLV_SEED"]) + 1)]
    if args.coverage:
        command.append("+verilator+coverage+file+" + os.path.join(run_dir, "coverage.dat"))
    if args.waves:
        command += ["--trace", "--trace-file", os.path.join(run_dir, "waves.fst")]
    open(os.path.join(run_dir, "begin"), "w").close()
    timeout = int(os.environ.get("OLV_RUN_TIMEOUT", "1200"))
    with open(os.path.join(run_dir, "sim.log"), "w") as log:
        if not os.path.exists(command[0]):
            log.write("no Verilator build, see %s\n" % os.path.join(build_dir, "build.log"))
            status = "build failed"
        else:
            try:
                status = subprocess.run(command, cwd=run_dir, env=env, stdin=subprocess.DEVNULL, stdout=log,
                                        stderr=subprocess.STDOUT, timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                status = 124
    with open(os.path.join(run_dir, "status"), "w") as handle:
        handle.write("%s\n" % status)


# judging

def count_results(run_dir, coverage):
    """Passed and failed cases of one run, and notes on the failures."""
    path = os.path.join(run_dir, "results.xml")
    if not os.path.exists(path):
        # a crash before cocotb wrote its results
        return 0, 1, ["no results file"]
    notes = []
    passed = failed = 0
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
    status = None
    if os.path.exists(os.path.join(run_dir, "status")):
        with open(os.path.join(run_dir, "status")) as handle:
            status = handle.read().strip()
    if status != "0":
        # an assertion or $error ends the simulator with a failure exit
        failed += 1
        notes.append("simulator exit %s" % (status or "missing"))
    if coverage and not os.path.exists(os.path.join(run_dir, "coverage.dat")):
        failed += 1
        notes.append("no coverage file")
    return passed, failed, notes


def run_seconds(run_dir):
    try:
        return "%.0fs" % (os.path.getmtime(os.path.join(run_dir, "status")) - os.path.getmtime(os.path.join(run_dir, "begin")))
    except OSError:
        return "-"


def summary(runs, out_dir, coverage):
    passed = failed = known = 0
    for run in runs:
        run_dir = os.path.join(out_dir, run.name)
        run_passed, run_failed, notes = count_results(run_dir, coverage)
        state = "PASS" if run_failed == 0 else ("KNOWN" if run.known else "FAIL")
        print("%-5s %-44s %3d/%-3d %5s  %s" % (state, run.name, run_passed, run_passed + run_failed,
                                             run_seconds(run_dir), " ".join(notes)))
        passed += run_passed
        if run.known:
            known += run_failed
        else:
            failed += run_failed
    for bench_dir in benches_without_list():
        print("FAIL  %s has a test module but no tests.list" % bench_dir)
        failed += 1
    if not runs:
        print("FAIL  no run listed")
        failed += 1
    print("known issues: %d failed cases in runs marked known" % known)
    return passed, failed


# coverage

def read_exclusions():
    """Source lines left out of the count, as {(file, line): number of the
    exclusion's line}. An exclusion reads 'FILE LINE reason', 'FILE "TEXT"
    reason' for the one line of the file that holds TEXT, or 'FILE function
    NAME reason' for the lines of a function, so that it follows its code
    when lines move. A line of a checker's cover property leaves that cover
    point out."""
    excluded = {}
    if not os.path.exists(EXCLUSIONS):
        return excluded
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r'(\S+)\s+(?:(\d+)|"([^"]+)"|function\s+(\w+))\s+(\S.*)', text)
            where = "coverage_exclusions.txt:%d" % number
            if not match:
                raise ValueError('%s: expected FILE LINE, FILE "TEXT" or FILE function NAME, then the reason' % where)
            path, line_number, snippet, function, _ = match.groups()
            with open(os.path.join(ROOT, path)) as source:
                source_lines = source.read().split("\n")
            if snippet is not None:
                found = [index for index, source_line in enumerate(source_lines, 1) if snippet in source_line]
                if len(found) != 1:
                    raise ValueError('%s: "%s" is on %d lines of %s, not on one' % (where, snippet, len(found), path))
                places = found
            elif function is not None:
                heads = [index for index, source_line in enumerate(source_lines, 1)
                         if re.search(r"^\s*function\b.*\b%s\s*[;(]" % function, source_line)]
                if len(heads) != 1:
                    raise ValueError("%s: function %s is declared %d times in %s" % (where, function, len(heads), path))
                tail = heads[0]
                while tail <= len(source_lines) and not re.match(r"\s*endfunction\b", source_lines[tail - 1]):
                    tail += 1
                places = list(range(heads[0], tail + 1))
            else:
                places = [int(line_number)]
            for place in places:
                excluded[(path, place)] = number
    return excluded


def coverage_points(merged):
    """Points of a merged Verilator coverage file as {(file, line, column,
    page, comment): [hits, lines]}. A module built with other parameters is
    another module to Verilator, and each instance has its own points, so
    they are folded onto the same source place."""
    points = {}
    with open(merged, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            path = os.path.relpath(os.path.abspath(fields.get("f", "")), ROOT)
            page = fields.get("page", "").split("/")[0]
            place = (path, int(fields.get("l", "0")), fields.get("n", ""), page, fields.get("o", ""))
            lines = set()
            for span in fields.get("S", fields.get("l", "0")).split(","):
                first, _, last = span.partition("-")
                lines.update(range(int(first), int(last or first) + 1))
            entry = points.setdefault(place, [0, lines])
            entry[0] += int(count)
    return points


def sva_covers(block):
    """Every 'cover property' of the block's checkers, as (file, line, label)."""
    found = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "olv_%s_*.sv" % block))):
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        for match in re.finditer(r"(?:(\w+)\s*:\s*)?\b(cover)\s+property\b", text):
            line = text.count("\n", 0, match.start(2)) + 1
            found.append((os.path.relpath(path, ROOT), line, match.group(1) or "line %d" % line))
    return found


def python_covers(block):
    """Every bench.cover call of the block's testbenches, as (file, line,
    name, pattern): a formatted name matches any text in place of its
    fields. A file is Olivares-RPL's when its name or its bench folder
    begins with rpl_, and Olivares-MTL's when it begins with mtl_."""
    found = []
    call = re.compile(r"\bbench\.cover\(\s*(['\"])(.*?)\1")
    paths = glob.glob(os.path.join(ROOT, "dv", "env", "*.py")) + glob.glob(os.path.join(ROOT, "dv", "tests", "*.py"))
    paths += glob.glob(os.path.join(ROOT, "dv", "unit", "*", "*.py"))
    for path in sorted(paths):
        owner = "lpm"
        for name in ("rpl", "mtl"):
            if re.match(r"(test_)?%s_" % name, os.path.basename(path)) or \
                    os.path.basename(os.path.dirname(path)).startswith(name + "_"):
                owner = name
        if owner != block:
            continue
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                for match in call.finditer(line):
                    text = match.group(2)
                    pattern = "".join(".+" if re.fullmatch(r"%\w|\{[^}]*\}", part) else re.escape(part)
                                      for part in re.split(r"(%\w|\{[^}]*\})", text))
                    found.append((os.path.relpath(path, ROOT), number, text, pattern))
                if "bench.cover(" in line and not call.search(line):
                    raise ValueError("%s:%d: bench.cover without a literal name" % (os.path.relpath(path, ROOT), number))
    return found


def cell(hit, total):
    return "%d/%d %5.1f%%" % (hit, total, 100.0 * hit / total if total else 100.0)


def file_table(points, block, excluded, used):
    """Report lines of the line and branch count of the block's RTL files,
    and whether both targets are met. A line is reached when a reached
    block holds it, a branch is one arm of an if or case."""
    table = {}
    for (path, line, column, page, comment), (hits, lines_held) in points.items():
        if not re.fullmatch(r"rtl/olv_%s\w*\.v" % block, path) or page not in ("v_line", "v_branch"):
            continue
        entry = table.setdefault(path, {"v_line": {}, "v_branch": {}})
        if page == "v_line":
            for number in lines_held:
                entry[page][number] = entry[page].get(number, False) or hits > 0
        else:
            entry[page][(line, column, comment)] = hits > 0
    for path, entry in table.items():
        for page in entry:
            for place in list(entry[page]):
                number = place if page == "v_line" else place[0]
                if (path, number) in excluded:
                    used.add(excluded[(path, number)])
                    del entry[page][place]
            marks = entry[page]
            entry[page] = [sum(marks.values()), len(marks),
                           {place if page == "v_line" else place[0] for place, hit in marks.items() if not hit}]

    met = True
    lines = ["%-28s %16s %16s" % ("file", "lines", "branches")]
    totals = {"v_line": [0, 0], "v_branch": [0, 0]}
    for path in sorted(table):
        for page in totals:
            totals[page][0] += table[path][page][0]
            totals[page][1] += table[path][page][1]
        lines.append("%-28s %16s %16s" % (path, cell(*table[path]["v_line"][:2]), cell(*table[path]["v_branch"][:2])))
    lines.append("%-28s %16s %16s" % ("total", cell(*totals["v_line"]), cell(*totals["v_branch"])))
    for page, label in (("v_line", "lines"), ("v_branch", "branches")):
        hit, total = totals[page]
        if not total or 100.0 * hit < TARGET * total:
            lines.append("FAIL  %s below %.0f %% in total" % (label, TARGET))
            met = False
    for path in sorted(table):
        for page, label in (("v_line", "lines"), ("v_branch", "branches")):
            hit, total, missed = table[path][page]
            if total and 100.0 * hit < TARGET * total:
                lines.append("below %.0f %%: %s %s, not reached at %s" % (TARGET, path, label,
                             ", ".join(str(number) for number in sorted(missed))))
    return lines, met


def coverage_report(runs, out_dir, every_run):
    """Merges the runs' coverage, writes coverage.txt and returns whether
    every target is met. A block with no run selected is not measured,
    which fails unless ONLY left its runs out."""
    data = [os.path.join(out_dir, run.name, "coverage.dat") for run in runs]
    data = [path for path in data if os.path.exists(path)]
    if not data:
        print("FAIL  no coverage data written")
        return False
    merged = os.path.join(out_dir, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"), merged],
                   check=True, stdout=subprocess.DEVNULL)
    points = coverage_points(merged)
    excluded = read_exclusions()
    used = set()
    met = True
    lines = []

    # testbench cover points, one line per hit in each run's covers.txt
    named = {}
    for run in runs:
        path = os.path.join(out_dir, run.name, "covers.txt")
        if os.path.exists(path):
            with open(path) as handle:
                for name in handle.read().splitlines():
                    named.setdefault(run.block, {})
                    named[run.block][name] = named[run.block].get(name, 0) + 1

    for block in COVERAGE_BLOCKS:
        lines.append("%s line and branch coverage of rtl/olv_%s*.v" % (BLOCK_NAMES[block], block))
        if not any(block in BLOCKS[run.block] for run in runs):
            if every_run:
                lines.append("FAIL  no run of the block in the test lists")
                met = False
            else:
                lines.append("not measured, ONLY selected no run of the block")
            lines.append("")
            continue
        table, block_met = file_table(points, block, excluded, used)
        lines += table
        met = met and block_met

        # SVA cover properties, which Verilator writes as user points
        lines.append("")
        lines.append("%s checker cover properties" % BLOCK_NAMES[block])
        for path, line, label in sva_covers(block):
            found = [hits for (point_path, point_line, _, page, _), (hits, _) in points.items()
                     if page == "v_user" and point_path == path and point_line == line]
            hits = sum(found)
            state = "ok" if hits else ("FAIL  not in the coverage data" if not found else "FAIL  never hit")
            if (path, line) in excluded:
                used.add(excluded[(path, line)])
                state = "excluded, see dv/coverage_exclusions.txt line %d" % excluded[(path, line)]
            else:
                met = met and hits > 0
            note = state if not hits or (path, line) in excluded else ""
            lines.append("%-24s %8d  %s %s" % (label, hits, "%s:%d" % (path, line), note))

        # the stack bench records its own points apart, so only the
        # block's own benches count here
        lines.append("")
        lines.append("%s testbench cover points" % BLOCK_NAMES[block])
        block_named = named.get(block, {})
        for path, line, text, pattern in python_covers(block):
            names = sorted(name for name in block_named if re.fullmatch(pattern, name))
            hits = sum(block_named[name] for name in names)
            met = met and hits > 0
            lines.append("%8d  %-44s %s:%d%s" % (hits, '"%s"' % text, path, line, "" if hits else "  FAIL  never hit"))
            for name in names:
                lines.append("%8d    %s" % (block_named[name], name))
        lines.append("")

    measured = {block for block in COVERAGE_BLOCKS if any(block in BLOCKS[run.block] for run in runs)}
    for number in sorted(set(excluded.values()) - used):
        path = [place[0] for place in excluded if excluded[place] == number][0]
        if re.match(r"(rtl|dv/checkers)/olv_(%s)" % "|".join(sorted(measured)), path):
            lines.append("FAIL  exclusion of dv/coverage_exclusions.txt line %d matches no coverage point" % number)
            met = False
    lines.append("exclusions: %d, each with its reason in dv/coverage_exclusions.txt" % len(used))

    if named.get("stack"):
        lines.append("")
        lines.append("stack bench points, outside the target")
        for name in sorted(named["stack"]):
            lines.append("%8d  %s" % (named["stack"][name], name))

    text = "\n".join(lines) + "\n"
    with open(os.path.join(out_dir, "coverage.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    return met


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", help="folder of the run folders")
    parser.add_argument("--list", action="store_true", help="print the names of the selected runs and stop")
    parser.add_argument("--sim", choices=("simulator", "verilator"), default="simulator")
    parser.add_argument("--command", help="simulator command that runs one run folder")
    parser.add_argument("--only", default="", help="keep the runs whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true", help="line, branch and cover-point coverage (Verilator)")
    parser.add_argument("--waves", action="store_true", help="write waves.fst in each run folder (Verilator)")
    args = parser.parse_args()
    if args.sim == "simulator" and (args.coverage or args.waves or not (args.command or args.list)):
        parser.error("the simulator needs --command, and coverage and waves need --sim verilator")

    runs = [run for run in read_lists() if re.search(args.only, run.name)]
    if args.coverage:
        # Olivares-MTL is not yet measured against the coverage target, so
        # its runs, on the pair and on the stack, stay out of the coverage
        # step to keep CI short.
        runs = [run for run in runs if run.block not in ("mtl", "mtl_stack")]
    if args.list:
        print("\n".join(run.name for run in runs))
        return 0 if runs else 1
    if not args.out:
        parser.error("--out is needed unless --list is given")
    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)
    started = time.time()
    run_dirs = [run_setup(run, out_dir) for run in runs]
    jobs = max(1, args.jobs)
    slots = JobSlots()

    def simulate(command):
        with slots.slot():
            subprocess.run(command, stdin=subprocess.DEVNULL)

    def build(run, run_dir, jobs):
        with slots.slot():
            return verilator_build(run, run_dir, out_dir, args, jobs)

    def verilate(index):
        build_dir = builds[keys[index]].result()
        with slots.slot():
            verilator_run(run_dirs[index], build_dir, args)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        if args.sim == "simulator":
            # the pair benches hold the longest runs, so they go first
            order = sorted(range(len(runs)), key=lambda index: not runs[index].pair)
            commands = [shlex.split(args.command) + [run_dirs[index]] for index in order]
            list(pool.map(simulate, commands))
        else:
            # Builds are queued ahead of the runs, biggest first, so a run
            # waits only for a build that is already under way.
            keys = []
            for run, run_dir in zip(runs, run_dirs):
                with open(os.path.join(run_dir, "sources.f")) as handle:
                    keys.append(run.top + handle.read())
            order = sorted(range(len(runs)), key=lambda index: (not runs[index].pair, -(runs[index].lane_w or 0)))
            builds = {}
            for index in order:
                if keys[index] not in builds:
                    builds[keys[index]] = (runs[index], run_dirs[index])
            build_jobs = max(1, jobs // max(1, min(len(builds), jobs)))
            for key, (run, run_dir) in builds.items():
                builds[key] = pool.submit(build, run, run_dir, build_jobs)
            finished = [pool.submit(verilate, index) for index in order]
            for future in finished:
                future.result()

    passed, failed = summary(runs, out_dir, args.coverage)
    print("wall time of the runs: %.0f s" % (time.time() - started))
    ok = failed == 0
    if args.coverage:
        ok = coverage_report(runs, out_dir, not args.only) and ok
    print("%d passed, %d failed" % (passed, failed))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
