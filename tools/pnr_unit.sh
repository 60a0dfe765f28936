#!/usr/bin/env bash
# Lays out one unit: gatesyn from the flow's variables, then laypnr in the
# OpenROAD flow scripts.
# usage: pnr_unit.sh WORK_DIR DESIGN_NAME ["NAME VALUE ..." parameters]
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)

work=$1 top=$2 params=${3:-}

# The flow's make runs on its own, without the -j and -k of make pnr, because
# in parallel it can ask for a floorplan SDC before the step that writes it.
unset MAKEFLAGS MFLAGS
mkdir -p "$work"
work=$(cd "$work" && pwd)
flow=(-C "$FLOW_HOME" "DESIGN_CONFIG=$repo/syn/config.mk"
  "WORK_HOME=$work" "FLOW_VARIANT=$top" "DESIGN_NAME=$top"
  "VERILOG_TOP_PARAMS=$params" "NUM_CORES=${NUM_CORES:-3}"
  "OPENROAD_EXE=$(command -v laypnr)")
[ -n "${RTL_DIR:-}" ] && flow+=("RTL_DIR=$(cd "$RTL_DIR" && pwd)")

make "${flow[@]}" vars > /dev/null
# shellcheck disable=SC1090
source "$work/objects/asap7/machala/$top/vars.sh"
rm -rf "$RESULTS_DIR" "$REPORTS_DIR" "$LOG_DIR"
mkdir -p "$RESULTS_DIR" "$REPORTS_DIR" "$LOG_DIR"

# Synthesis
# The stages folder guides eqcheck later.
export SYNTH_GATESYN_STAGES=$work/stages
export SYNTH_GATESYN_TCL=$repo/tools/synth_rules.tcl
rm -rf "$SYNTH_GATESYN_STAGES"
start=$(date +%s)
gatesyn --orfs > "$LOG_DIR/1_2_gatesyn.log" 2>&1 \
  || { tail -20 "$LOG_DIR/1_2_gatesyn.log"; exit 1; }
cp "$SDC_FILE" "$RESULTS_DIR/1_2_yosys.sdc"
echo "synthesis: $(( $(date +%s) - start )) s"

# Layout
# The -o options keep the flow from synthesizing again over our netlist.
start=$(date +%s)
make "${flow[@]}" "SYNTH_NETLIST_FILES=$RESULTS_DIR/1_2_yosys.v" \
  -o "$RESULTS_DIR/1_2_yosys.v" -o "$RESULTS_DIR/1_2_yosys.sdc" \
  finish > "$LOG_DIR/flow.log" 2>&1 \
  || { tail -30 "$LOG_DIR/flow.log"; exit 1; }
echo "layout: $(( $(date +%s) - start )) s"
