#!/usr/bin/env bash
# Proves the routed netlist of one unit equal to its RTL with eqcheck
# usage: equiv.sh PNR_UNIT_DIR EQUIV_UNIT_DIR DESIGN_NAME [NETLIST]
# NETLIST is a file of the flow's results folder, 6_final.v by default.
# EQUIV_WALL_S and EQUIV_THREADS set the wall budget and the threads.
# Exits with eqcheck's own status: 0 equal, 1 unequal, 2 no answer, 3 to 5 refused or failed.
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)

pnr=$(cd "$1" && pwd) work=$2 top=$3 netlist=${4:-6_final.v}
# shellcheck disable=SC1090
source "$pnr/objects/asap7/machala/$top/vars.sh"
[ -f "$RESULTS_DIR/$netlist" ] || { echo "no $netlist in $RESULTS_DIR"; exit 5; }
rm -rf "$work"
mkdir -p "$work/golden" "$work/routed"
work=$(cd "$work" && pwd)

# Reference from the same sources and parameters as the layout
export SYNTH_GATESYN_TCL=$repo/tools/synth_rules.tcl
gatesyn --orfs -ref "$work/golden/ref.v" > "$work/golden/ref.log" 2>&1 \
  || { tail -20 "$work/golden/ref.log"; exit 4; }
cp "$RESULTS_DIR/$netlist" "$work/routed/netlist.v"
cp -r "$pnr/stages" "$work/hints"

# eqcheck refuses inputs in its own folder, so they sit one folder below
# shellcheck source=tools/equiv_run.sh
source "$repo/tools/equiv_run.sh"
run_eqcheck "$repo/tools/equiv_job.yaml" "$work" "$top"
