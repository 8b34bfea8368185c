#!/bin/bash
# Equivalence of a netlist with the RTL of one build, by eqcheck
#
# tools/equivalence.sh TOP FILE_LIST NETLIST STAGES WORK_DIR LIB..
# STAGES is the folder that synthesis wrote with -stages. EQUIVALENCE_BUDGET
# (seconds, 1,800 by default) and EQUIVALENCE_THREADS (eqcheck's own
# default when unset) set the search. Every wrapper
# rtl/NAME.v that has an ASAP7 view syn/NAME_asap7.v is read in that view,
# as synthesis reads it. Both sides then carry the ASAP7 clock-gate cell and
# the RAM macros, and eqcheck compares them as cells at their pins, so the
# latch and AND of the behavioural clock gate and the behavioural RAMs are
# not part of this proof. Give the macros' Liberty files among the LIBs.

set -euo pipefail

top=$1
file_list=$2
netlist=$(realpath "$3")
stages=$(realpath "$4")
work=$(realpath -m "$5")
shift 5
libs=("$@")

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work/in" "$work/ref"

mapped=0
while IFS= read -r line; do
  name=$(basename "$line" .v)
  if [[ $line == rtl/*.v && -f syn/${name}_asap7.v ]]; then
    echo "syn/${name}_asap7.v"
    mapped=$((mapped + 1))
  else
    echo "$line"
  fi
done <"$file_list" >"$work/ref/sources.f"
if [ "$mapped" -eq 0 ]; then
  echo "no wrapper of $file_list has an ASAP7 view in syn/" >&2
  exit 1
fi

lib_options=()
lib_list=""
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$(realpath "$lib")")
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done

gatesyn ref --top "$top" "${lib_options[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" -f "$work/ref/sources.f" >"$work/ref/ref.log" 2>&1 \
  || { tail -20 "$work/ref/ref.log"; exit 1; }

# Every finding other than names in use has to be read before the proof is
# trusted. An x of the reference is left free, so the netlist must agree
# whatever value it takes.
grep -v -E '^(wire|memory|module|file|box) ' "$work/in/findings.txt" >"$work/ref/open_findings.txt" || true
if grep -v -E '^x ' "$work/ref/open_findings.txt"; then
  echo "reference findings other than x values: see $work/in/findings.txt" >&2
  exit 1
fi

cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIVALENCE_BUDGET:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
if [ -n "${EQUIVALENCE_THREADS:-}" ]; then
  echo "threads: $EQUIVALENCE_THREADS" >>"$work/job.yaml"
fi

cd "$work"
status=0
eqcheck --config job.yaml >eqcheck.out 2>&1 || status=$?
tail -5 eqcheck.out
if [ "$status" -ne 0 ]; then
  echo "equivalence not proved (eqcheck exit $status), see $work/eqcheck.out" >&2
  exit 1
fi
echo "netlist equivalent to the RTL"
