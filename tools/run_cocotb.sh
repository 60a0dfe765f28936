#!/usr/bin/env bash
# Runs one cocotb test module on the team simulator.
# usage: run_cocotb.sh BUILD_DIR TOPLEVEL TEST_MODULE SEED [simulator source arguments...]
# PYTHONPATH must already hold the test module's folder.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
build=$1 top=$2 module=$3 seed=$4
shift 4
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml"
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RANDOM_SEED=$seed
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_REWRITE_ASSERTION_FILES=${COCOTB_REWRITE_ASSERTION_FILES:-test_*.py}
export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
export TMPDIR=${TMPDIR:-/tmp}
cd "$build"
sim_status=0
# One thread each: the tests run side by side, and the simulator was slower
# when it spread one run over the cores.
poppy sim "$@" --top "$top" --timescale 1ns/1ps --seed "$seed" --threads 1 \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" > "$build/sim.log" 2>&1 || sim_status=$?
results_status=0
python3 "$here/../scripts/cocotb_results.py" "$build/results.xml" || results_status=$?
# A checker assertion or $error makes the simulator exit non-zero even when
# every cocotb test passed, and that must fail the run too.
if [ "$sim_status" -ne 0 ]; then
  echo "FAIL: simulator exited with status $sim_status (assertion or error), see $build/sim.log"
  grep -m 5 -i -E "error|assert" "$build/sim.log" || true
  exit 1
fi
exit "$results_status"
