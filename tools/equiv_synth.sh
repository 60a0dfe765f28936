#!/usr/bin/env bash
# Synthesizes one unit as the layout does, for equivalence work ahead of layout
# usage: equiv_synth.sh WORK_DIR DESIGN_NAME ["NAME VALUE ..." parameters]
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)

work=$1 top=$2 params=${3:-}

unset MAKEFLAGS MFLAGS
mkdir -p "$work"
work=$(cd "$work" && pwd)
flow=(-C "$FLOW_HOME" "DESIGN_CONFIG=$repo/syn/config.mk"
  "WORK_HOME=$work" "FLOW_VARIANT=$top" "DESIGN_NAME=$top"
  "VERILOG_TOP_PARAMS=$params" "NUM_CORES=${NUM_CORES:-1}"
  "OPENROAD_EXE=$(command -v laypnr)")
make "${flow[@]}" vars > /dev/null
# shellcheck disable=SC1090
source "$work/objects/asap7/machala/$top/vars.sh"
rm -rf "$RESULTS_DIR" "$REPORTS_DIR" "$LOG_DIR" "$work/stages"
mkdir -p "$RESULTS_DIR" "$REPORTS_DIR" "$LOG_DIR"

# Same rules and stages as pnr_unit.sh, plus the register lists
export SYNTH_GATESYN_STAGES=$work/stages
export SYNTH_GATESYN_TCL=$repo/tools/synth_rules.tcl
export SYNTH_REGISTER_RECORD=1
export SYNTH_GATESYN_ARGS="-removed $REPORTS_DIR/removed.txt"

start=$(date +%s)
gatesyn --orfs > "$LOG_DIR/1_2_gatesyn.log" 2>&1 \
  || { tail -20 "$LOG_DIR/1_2_gatesyn.log"; exit 1; }
echo "synthesis: $(( $(date +%s) - start )) s"
