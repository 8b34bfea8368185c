#!/bin/bash
# Every output of both ports, cycle by cycle: the RTL against a netlist on Poppy
#
# tools/gate_compare.sh NETLIST RUN_DIR MODULE TEST SEED
#
# One cocotb test of dv/tests runs twice with the same seed, on the RTL of the
# default build and on the netlist (through gate_sim.sh), at LANE_W 320. The
# bench writes every output of both ports to outputs.txt in each run folder,
# and the two files must be equal line for line. Both runs must also pass.

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath "$1")
run_dir=$(realpath -m "$2")
module=$3
test=$4
seed=$5

rm -rf "$run_dir"
mkdir -p "$run_dir/rtl"
export OLV_OUTPUT_DUMP=outputs.txt
status=0

# RTL run, without the checkers, as the netlist runs
{
  echo "+incdir+$root/rtl"
  grep -E '^rtl/.*\.v$' "$root/rtl/olv_lpm.f" | sed "s|^|$root/|"
  echo "$root/dv/tb/olv_lpm_pair_tb.sv"
} >"$run_dir/rtl/sources.f"
cat >"$run_dir/rtl/run.env" <<ENV
OLV_TOP=olv_lpm_pair_tb
OLV_MODULE=$module
OLV_SEED=$seed
OLV_LANE_W=320
OLV_BUILD=default
OLV_RANDOM_MODULE=olv_lpm
OLV_PYTHONPATH=$root/dv/env:$root/dv/tests
COCOTB_TEST_FILTER=$test
ENV
bash "$root/tools/sim_cocotb.sh" "$run_dir/rtl"
rtl_status=$(cat "$run_dir/rtl/status")
if ! python3 - "$run_dir/rtl/results.xml" "$rtl_status" <<'PY'; then
import sys
import xml.etree.ElementTree as ElementTree

path, status = sys.argv[1], int(sys.argv[2])
try:
    cases = list(ElementTree.parse(path).iter("testcase"))
except (OSError, ElementTree.ParseError) as error:
    print("RTL run: no results (%s), simulator exit %d" % (error, status))
    sys.exit(1)
failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
print("RTL run: %d cases, %d failed, simulator exit %d" % (len(cases), len(failed), status))
if not cases or failed or status != 0:
    sys.exit(1)
PY
  status=1
fi

# netlist run; gate_sim.sh judges its results the same way
bash "$root/tools/gate_sim.sh" pair "$netlist" "$run_dir/gate" "$module" "$test" "$seed" || status=1

# The two dumps, line for line. The flit register is not reset, and each run
# draws its own start values, so m_rx_data of a port is compared from the
# first cycle its m_rx_valid is high. m_rx_valid itself is compared throughout.
python3 - "$run_dir/rtl/outputs.txt" "$run_dir/gate/outputs.txt" "$run_dir/differences.txt" <<'PY' || status=1
import sys

rtl_path, gate_path, report_path = sys.argv[1:4]
try:
    with open(rtl_path) as handle:
        rtl = handle.read().splitlines()
    with open(gate_path) as handle:
        gate = handle.read().splitlines()
except OSError as error:
    print("output comparison: %s" % error)
    sys.exit(1)
if len(rtl) < 2 or len(gate) < 2 or rtl[0] != gate[0]:
    print("output comparison: dump empty or headers differ (%d and %d lines)" % (len(rtl), len(gate)))
    sys.exit(1)

names = rtl[0].split()[1:]
held = {}
for prefix in ("a_", "b_"):
    held[names.index(prefix + "m_rx_data")] = names.index(prefix + "m_rx_valid")
loaded = set()
unloaded = {names[column]: 0 for column in held}
cycles = 0
per_output = {}
report = []
for rtl_line, gate_line in zip(rtl[1:], gate[1:]):
    rtl_fields = rtl_line.split()
    gate_fields = gate_line.split()
    if len(rtl_fields) != len(names) + 1 or len(gate_fields) != len(names) + 1:
        print("output comparison: unparsed line in cycle %s" % rtl_fields[0])
        sys.exit(1)
    for data, valid in held.items():
        if rtl_fields[valid + 1] == "1":
            loaded.add(data)
        elif data not in loaded:
            unloaded[names[data]] += 1
    differing = [name for column, (name, left, right) in enumerate(zip(names, rtl_fields[1:], gate_fields[1:]))
                 if left != right and (column not in held or column in loaded)]
    if not differing:
        continue
    cycles += 1
    for name in differing:
        per_output[name] = per_output.get(name, 0) + 1
    if len(report) < 200:
        report.append("cycle %s: %s" % (rtl_fields[0], " ".join(differing)))
with open(report_path, "w") as handle:
    handle.write("\n".join(report) + "\n")

compared = min(len(rtl), len(gate)) - 1
print("output comparison: %d cycles in the RTL run, %d in the netlist run, %d compared, %d differ"
      % (len(rtl) - 1, len(gate) - 1, compared, cycles))
for name in sorted(unloaded):
    print("  %s compared from cycle %d, after the first flit" % (name, unloaded[name] + 1))
for name in sorted(per_output):
    print("  %s differs in %d cycles" % (name, per_output[name]))
if cycles or len(rtl) != len(gate):
    print("output comparison failed, first differences in %s" % report_path)
    sys.exit(1)
PY

exit $status
