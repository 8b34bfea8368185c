#!/bin/bash
# Runs one cocotb run folder (sources.f, run.env) on Poppy.
# Always exits 0 after writing the simulator's exit code to status, so that a
# failing run does not stop the others; the summary judges every run.

run_dir=$(cd "$1" && pwd)
set -a
. "$run_dir/run.env"
set +a

vpi=$(cocotb-config --lib-name-path vpi icarus)
python_bin=$(cocotb-config --python-bin)
entry=$(python3 -m cocotb_tools.config --pygpi-entry-point)
libpython=$(cocotb-config --libpython)

# a run that hangs is stopped and counts as failed (exit 124)
run_timeout=${OLV_RUN_TIMEOUT:-1200}

# random two-state start of the design, unless no module is named
two_state=()
if [ -n "${OLV_RANDOM_MODULE:-}" ]; then
  two_state=(--two-state=random:"$OLV_SEED" --two-state-module "$OLV_RANDOM_MODULE")
fi

cd "$run_dir"
rm -f results.xml status
touch begin
env \
  COCOTB_TEST_MODULES="$OLV_MODULE" \
  COCOTB_TOPLEVEL="$OLV_TOP" \
  COCOTB_RANDOM_SEED="$OLV_SEED" \
  COCOTB_RESULTS_FILE="$run_dir/results.xml" \
  PYGPI_PYTHON_BIN="$python_bin" \
  GPI_USERS="$libpython;$entry" \
  PYTHONPATH="$OLV_PYTHONPATH${PYTHONPATH:+:$PYTHONPATH}" \
  timeout "$run_timeout" \
  poppy sim \
  --timescale 1ns/1ps \
  -vpi "$vpi" \
  -f "$run_dir/sources.f" \
  --top "$OLV_TOP" \
  --seed "$OLV_SEED" \
  --threads 1 \
  --build-threads 1 \
  "${two_state[@]}" \
  ${POPPY_WAVES:+-vcd "$run_dir/waves.vcd"} \
  </dev/null >sim.log 2>&1
echo $? >status
exit 0
