#!/bin/bash
# Gate-level runs of a netlist on Poppy with the ASAP7 cell models
#
# tools/gate_sim.sh pair NETLIST RUN_DIR MODULE TEST SEED
#   one cocotb test of dv/tests on the pair testbench, both ports the netlist
# tools/gate_sim.sh xstart NETLIST RUN_DIR
#   the reset check of dv/gate from an unknown start, in four states
# tools/gate_sim.sh rpl-pair NETLIST RUN_DIR MODULE TEST SEED
# tools/gate_sim.sh rpl-xstart NETLIST RUN_DIR
#   the same two for an Olivares-RPL netlist of the shipped build, with the
#   RAM macro models of dv/models
#
# The netlist's top is renamed to olv_lpm_netlist (olv_rpl_netlist) and
# wrapped by the parameter shell of dv/gate, because the testbenches set
# parameters that a netlist no longer has. The cell models are read where the
# platform keeps them, with their specify blocks off, so every cell is zero
# delay.

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mode=$1
netlist=$(realpath "$2")
run_dir=$(realpath -m "$3")
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

case $mode in
  pair | xstart) top=olv_lpm ;;
  rpl-pair | rpl-xstart) top=olv_rpl ;;
  *)
    echo "unknown mode $mode" >&2
    exit 1
    ;;
esac

rm -rf "$run_dir"
mkdir -p "$run_dir"
sed -E "s/^module $top ?\\(/module ${top}_netlist (/" "$netlist" >"$run_dir/${top}_netlist.v"
if ! grep -q "^module ${top}_netlist (" "$run_dir/${top}_netlist.v"; then
  echo "no module $top in $netlist" >&2
  exit 1
fi

{
  echo "+incdir+$root/rtl"
  echo "-nospecify"
  ls "$cells"/*RVT*.v "$cells/empty.v"
  if [ "$top" = olv_rpl ]; then
    ls "$root"/dv/models/*.v
  fi
  echo "$run_dir/${top}_netlist.v"
  echo "$root/dv/gate/${top}_gate_shell.v"
} >"$run_dir/sources.f"

case $mode in
  pair | rpl-pair)
    module=$4
    test=$5
    seed=$6
    # The Olivares-RPL netlist starts from unknown flops and macro words, in
    # four states, so read data that a macro model leaves unknown stays so.
    if [ "$top" = olv_rpl ]; then
      lane_w=-
      build=rpl
      random_module=
    else
      lane_w=320
      build=default
      random_module=olv_lpm
    fi
    echo "$root/dv/tb/${top}_pair_tb.sv" >>"$run_dir/sources.f"
    cat >"$run_dir/run.env" <<ENV
OLV_TOP=${top}_pair_tb
OLV_MODULE=$module
OLV_SEED=$seed
OLV_LANE_W=$lane_w
OLV_BUILD=$build
OLV_RANDOM_MODULE=$random_module
OLV_PYTHONPATH=$root/dv/env:$root/dv/tests
COCOTB_TEST_FILTER=$test
ENV
    bash "$root/tools/sim_cocotb.sh" "$run_dir"

    # the simulator's exit code and the cocotb results both have to pass
    status=$(cat "$run_dir/status")
    python3 - "$run_dir/results.xml" "$status" <<'PY'
import sys
import xml.etree.ElementTree as ElementTree

path, status = sys.argv[1], int(sys.argv[2])
try:
    cases = list(ElementTree.parse(path).iter("testcase"))
except (OSError, ElementTree.ParseError) as error:
    print("gate-level test: no results (%s), simulator exit %d" % (error, status))
    sys.exit(1)
failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
for case in cases:
    print("gate-level test %s: %s" % (case.get("name"), "FAILED" if case.get("name") in failed else "passed"))
if not cases or failed or status != 0:
    print("gate-level test failed: %d cases, %d failed, simulator exit %d" % (len(cases), len(failed), status))
    sys.exit(1)
PY
    ;;
  xstart | rpl-xstart)
    echo "$root/dv/gate/${top}_xstart_tb.sv" >>"$run_dir/sources.f"
    status=0
    (cd "$run_dir" && poppy sim --timescale 1ns/1ps -f sources.f --top ${top}_xstart_tb >sim.log 2>&1) || status=$?
    grep -E '^unknown after reset|^first unknown|control output' "$run_dir/sim.log" || true
    if [ "$status" -ne 0 ] || ! grep -q '^every control output known' "$run_dir/sim.log"; then
      echo "X-start reset check failed (simulator exit $status), see $run_dir/sim.log" >&2
      exit 1
    fi
    ;;
esac
