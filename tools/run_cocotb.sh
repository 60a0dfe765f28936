#!/usr/bin/env bash
# Runs one cocotb test module on the team simulator.
# usage: run_cocotb.sh BUILD_DIR TOPLEVEL TEST_MODULE SEED [simulator source arguments...]
#        run_cocotb.sh --env    (prints the cocotb settings as NAME=VALUE lines)
# PYTHONPATH must already hold the test module's folder. RANDOM_START_SEED,
# when set, starts every flop of TOPLEVEL from a random value drawn with that
# seed. Exits 1 when a test failed or none ran, and 2 when the simulator
# itself failed.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)

# cocotb settings
# Each cocotb-config call goes through the pyenv shims and costs about half a
# second, so the test runner looks them up once and passes them down.
cocotb_env() {
  echo "PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)"
  echo "GPI_USERS=$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
  echo "COCOTB_VPI_LIBRARY=$(cocotb-config --lib-name-path vpi icarus)"
}
if [ "${1:-}" = "--env" ]; then
  cocotb_env
  exit 0
fi
if [ -z "${PYGPI_PYTHON_BIN:-}" ] || [ -z "${GPI_USERS:-}" ] || [ -z "${COCOTB_VPI_LIBRARY:-}" ]; then
  while IFS='=' read -r name value; do
    export "$name=$value"
  done < <(cocotb_env)
fi

build=$1 top=$2 module=$3 seed=$4
shift 4
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml" "$build/failure_times"
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RANDOM_SEED=$seed
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_REWRITE_ASSERTION_FILES=${COCOTB_REWRITE_ASSERTION_FILES:-test_*.py}
export TMPDIR=${TMPDIR:-/tmp}
cd "$build"

# Random start state
# The two-state part starts from values drawn with the seed, so logic that
# relies on an initial value goes wrong. It also runs about twice as fast as
# the four-state simulation.
start_state=()
rm -f "$build/random_start_seed"
if [ -n "${RANDOM_START_SEED:-}" ]; then
  start_state=(--two-state="random:$RANDOM_START_SEED" --two-state-module "$top")
  echo "$RANDOM_START_SEED" > "$build/random_start_seed"
fi

sim_status=0
# One thread each: the tests run side by side, and the simulator was slower
# when it spread one run over the cores.
poppy sim "$@" --top "$top" --timescale 1ns/1ps --seed "$seed" --threads 1 \
  "${start_state[@]}" -vpi "$COCOTB_VPI_LIBRARY" > "$build/sim.log" 2>&1 || sim_status=$?
results_status=0
python3 "$here/../scripts/cocotb_results.py" "$build/results.xml" || results_status=$?

# A checker assertion or $error makes the simulator exit non-zero even when
# every cocotb test passed, and that must fail the run too. The times of the
# errors (in ns, from the ps of the report) go to failure_times, so that the
# test runner can tell which test case of a run they fell in.
if [ "$sim_status" -ne 0 ]; then
  echo "FAIL: simulator exited with status $sim_status (assertion or error), see $build/sim.log"
  grep -m 5 -i -E "error|assert" "$build/sim.log" || true
  grep -A 1 '^ERROR' "$build/sim.log" \
    | awk '$1 == "Time:" { printf "%.3f\n", $2 / 1000 }' > "$build/failure_times" || true
  exit 2
fi
exit "$results_status"
