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
#
# EQUIVALENCE_BOXES names modules that synthesis kept apart and that are
# proved alone: each is a black box of the reference and of the netlist in
# the proof of the top, and each of its variants in the netlist is proved
# against the RTL module in a proof of its own. Olivares-RPL boxes its CRC
# trees this way: its whole-design proof took about 6,440 s, and the top
# with the two CRC trees boxed took under a minute. The synthesis stages
# can't guide a proof with boxes and are left out of it.

set -euo pipefail

top=$1
file_list=$2
netlist=$(realpath "$3")
stages=$(realpath "$4")
work=$(realpath -m "$5")
shift 5
libs=("$@")
read -r -a boxes <<<"${EQUIVALENCE_BOXES:-}"
root=$(pwd)
started=$(date +%s)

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

# reference of the RTL, with FINDINGS, OUT and any further options
write_reference() {
  local log=$1 findings=$2 out=$3
  shift 3
  gatesyn ref "${lib_options[@]}" -o "$out" --findings "$findings" -f "$work/ref/sources.f" "$@" >"$log" 2>&1 \
    || { tail -20 "$log"; exit 1; }

  # Every finding other than names in use has to be read before the proof
  # is trusted. An x of the reference is left free, so the netlist must
  # agree whatever value it takes.
  grep -v -E '^(wire|memory|module|file|box) ' "$findings" >"$findings.open" || true
  if grep -v -E '^x ' "$findings.open"; then
    echo "reference findings other than x values: see $findings" >&2
    exit 1
  fi
}

# one proof in its own folder, whose inputs lie in its in/
prove() {
  local dir=$1 what=$2
  local status=0
  (cd "$dir" && eqcheck --config job.yaml >eqcheck.out 2>&1) || status=$?
  tail -3 "$dir/eqcheck.out"
  if [ "$status" -ne 0 ]; then
    echo "$what not proved (eqcheck exit $status), see $dir/eqcheck.out" >&2
    exit 1
  fi
}

job_options() {
  echo "budget_wall_s: ${EQUIVALENCE_BUDGET:-1800}"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  if [ -n "${EQUIVALENCE_THREADS:-}" ]; then
    echo "threads: $EQUIVALENCE_THREADS"
  fi
}

box_options=()
for box in "${boxes[@]}"; do
  box_options+=(--blackbox "$box")
done
write_reference "$work/ref/ref.log" "$work/in/findings.txt" "$work/in/ref.v" --top "$top" "${box_options[@]}"

if [ ${#boxes[@]} -eq 0 ]; then
  cp "$netlist" "$work/in/net.v"
  cp -r "$stages" "$work/in/stages"
  hints="hints: ['in/stages']"
else
  python3 "$root/tools/netlist_boxes.py" "$netlist" "$work/in/net.v" "$work/boxes" "${boxes[@]}" \
    >"$work/boxes.txt" || exit 1
  hints=""
fi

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
$hints
$(job_options)
JOB
prove "$work" "equivalence of the top"

# each variant of each box against its RTL module
for box in "${boxes[@]}"; do
  box_ref=$work/box_$box
  mkdir -p "$box_ref/ref"
  write_reference "$box_ref/ref/ref.log" "$box_ref/ref/findings.txt" "$box_ref/ref.v" --top "$box"
  for variant in "$work/boxes/${box}__"*.v; do
    proof=$work/proof_$(basename "$variant" .v)
    mkdir -p "$proof/in"
    cp "$box_ref/ref.v" "$proof/in/ref.v"
    cp "$variant" "$proof/in/net.v"
    clock=""
    if grep -q -E "^ *input +clk *;" "$proof/in/net.v"; then
      clock="clock: ['clk']"
    fi
    cat >"$proof/job.yaml" <<JOB
input_paths: ['in/ref.v', 'in/net.v']
verilog_design1_top: '$box'
verilog_design2_top: '$box'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
$clock
$(job_options)
JOB
    prove "$proof" "equivalence of $(basename "$variant" .v)"
  done
done

echo "netlist equivalent to the RTL in $(($(date +%s) - started)) s"
