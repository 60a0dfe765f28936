#!/usr/bin/env bash
# Proves one gate netlist of a unit equal to another with eqcheck
# usage: equiv_netlists.sh SYNTH_DIR WORK_DIR DESIGN_NAME GOLDEN.v CANDIDATE.v
# SYNTH_DIR is a folder of pnr_unit.sh or equiv_synth.sh, for the flow's libraries.
# Exits with eqcheck's own status, 0 only for a pass.
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)

synth=$(cd "$1" && pwd) work=$2 top=$3 golden=$(realpath "$4") candidate=$(realpath "$5")
# shellcheck disable=SC1090
source "$synth/objects/asap7/machala/$top/vars.sh"
rm -rf "$work"
mkdir -p "$work/golden" "$work/routed"
work=$(cd "$work" && pwd)
cp "$golden" "$work/golden/golden.v"
cp "$candidate" "$work/routed/candidate.v"

# shellcheck source=tools/equiv_run.sh
source "$repo/tools/equiv_run.sh"
run_eqcheck "$repo/tools/equiv_netlists_job.yaml" "$work" "$top"
