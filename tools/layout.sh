#!/bin/bash
# Layout of a synthesized netlist: the OpenROAD flow run on laypnr
#
# tools/layout.sh NETLIST CONFIG WORK_DIR
# The flow normally synthesizes itself. We hand it our netlist and the
# layout SDC as its synthesis results, and tell make that both are up to
# date, because otherwise every call would redo the synthesis stage.

set -euo pipefail

netlist=$(realpath "$1")
config=$(realpath "$2")
work=$(realpath -m "$3")

router=$(command -v laypnr)
read -r sdc design <<<"$(make --no-print-directory -s -f - print-settings <<MAKE
include $config
print-settings:
	@echo \$(SDC_FILE) \$(DESIGN_NICKNAME)
MAKE
)"

results=$work/results/asap7/$design/base
rm -rf "$work"
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"

# The flow's make must run its steps one at a time: it names some files
# only as by-products of the step before, so under make -j it asks for them
# before they exist and stops after floorplan. It would inherit -j and the
# job server from a parallel make above, and with them that make's own
# variables, so it gets an empty MAKEFLAGS. Each step uses NUM_CORES threads.
cd "$work"
date +%s >start
env -u MAKEFLAGS -u MFLAGS make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" \
  WORK_HOME="$work" \
  OPENROAD_EXE="$router" \
  SYNTH_NETLIST_FILES="$results/1_2_yosys.v" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  >flow.log 2>&1 || { tail -30 flow.log; exit 1; }
date +%s >end
echo "layout done in $(( $(cat end) - $(cat start) )) s, log in $work/flow.log"
