#!/usr/bin/env bash
# Proves a routed netlist equal to its RTL through the netlist that its layout started from
# usage: equiv_via_synth.sh PNR_UNIT_DIR EQUIV_UNIT_DIR DESIGN_NAME
# Exits with the larger of the two jobs' eqcheck status.
set -euo pipefail
tools=$(cd "$(dirname "$0")" && pwd)

pnr=$1 work=$2 top=$3
mkdir -p "$work"
results=$(bash -c "source '$pnr/objects/asap7/machala/$top/vars.sh' && echo \$RESULTS_DIR")

# Both jobs run, so that a failure of one still shows the other
synthesis=0 layout=0
"$tools/equiv.sh" "$pnr" "$work/synthesis" "$top" 1_2_yosys.v || synthesis=$?
"$tools/equiv_netlists.sh" "$pnr" "$work/layout" "$top" \
  "$results/1_2_yosys.v" "$results/6_final.v" || layout=$?
echo "eqcheck $top: synthesis against RTL exit $synthesis, layout against synthesis exit $layout"
exit $(( synthesis > layout ? synthesis : layout ))
