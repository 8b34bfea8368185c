#!/bin/bash
# Equivalence of two netlists of one build, register by register, by eqcheck
#
# tools/equivalence_netlists.sh TOP GOLDEN CANDIDATE WORK_DIR LIB..
# GOLDEN is the synthesized netlist, which equivalence.sh proves against the
# RTL, and CANDIDATE the routed one. Layout keeps every register and macro
# under its name and only buffers, resizes and restructures the logic
# between them, so the check pairs the registers one to one and compares
# from the first clock tick (mode strict), with the macros compared at their
# pins. Together the two checks prove the routed netlist against the RTL.
# EQUIVALENCE_BUDGET (1,800 s by default) and EQUIVALENCE_THREADS set the
# search.

set -euo pipefail

top=$1
golden=$(realpath "$2")
candidate=$(realpath "$3")
work=$(realpath -m "$4")
shift 4
libs=("$@")

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
cp "$golden" "$work/in/golden.v"
cp "$candidate" "$work/in/candidate.v"

lib_list=""
for lib in "${libs[@]}"; do
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done

cat >"$work/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/candidate.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
registers: paired
clock: ['clk']
budget_wall_s: ${EQUIVALENCE_BUDGET:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
if [ -n "${EQUIVALENCE_THREADS:-}" ]; then
  echo "threads: $EQUIVALENCE_THREADS" >>"$work/job.yaml"
fi

cd "$work"
started=$(date +%s)
status=0
eqcheck --config job.yaml >eqcheck.out 2>&1 || status=$?
elapsed=$(($(date +%s) - started))
tail -3 eqcheck.out
if [ "$status" -ne 0 ]; then
  echo "netlists not proved equivalent (eqcheck exit $status after $elapsed s), see $work/eqcheck.out" >&2
  exit 1
fi
if ! grep -q "mode strict, register by register" eqcheck.out; then
  echo "eqcheck passed without the register-by-register claim, see $work/eqcheck.out" >&2
  exit 1
fi
echo "routed netlist equivalent to the synthesized one in $elapsed s"
