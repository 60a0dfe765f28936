#!/usr/bin/env bash
# Gate-level tests: gatesyn netlist of the small top, cocotb on Poppy
# usage: gate.sh synth BUILD_DIR
#        gate.sh sim BUILD_DIR [CASE...]
set -euo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
step=$1 build=$2
shift 2
mkdir -p "$build"
build=$(cd "$build" && pwd)
rtl=$(cd "${RTL_DIR:-$repo/rtl}" && pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Small build
params=(NUM_HOSTS=1 NUM_CHANNELS=1 QUEUE_DEPTH=8 RH_ENTRIES=4)

# Synthesis
synthesize() {
  sources=()
  while read -r line; do
    case $line in ''|//*|macros/*) ;; *) sources+=("$rtl/$line") ;; esac
  done < "$rtl/mch.f"
  libs=()
  for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeregfile_32x46.lib fakeregfile_128x64.lib; do
    libs+=(--lib "$lib_dir/$lib")
  done
  start=$(date +%s)
  gatesyn --top mch_top "${params[@]/#/-G}" "${libs[@]}" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc "$repo/syn/mch_top.sdc" --same-polarity --threads "${NUM_CORES:-3}" \
    -I "$rtl" --removed "$build/removed.txt" -o "$build/mch_top_small.v" "${sources[@]}" > "$build/synth.log" 2>&1 \
    || { tail -20 "$build/synth.log"; exit 1; }
  grep -E "FLOW-040" "$build/synth.log" || true
  echo "synthesis: $(( $(date +%s) - start )) s"
}

# Simulation
simulate() {
  [ -f "$build/mch_top_small.v" ] || { echo "no netlist in $build"; exit 1; }
  # The cell models run without their specify blocks, and every register
  # starts from X.
  netlist=("$build/mch_top_small.v" "$rtl/macros/fakeregfile_32x46.sv" "$rtl/macros/fakeregfile_128x64.sv"
    "$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v "$cell_dir/empty.v" -nospecify)
  export PYTHONPATH=$repo/dv/tb:$repo/dv/tests
  export MCH_QUEUE_DEPTH=8 MCH_RH_ENTRIES=4 MCH_NUM_HOSTS=1 MCH_NUM_CHANNELS=1
  export MCH_GALOIS_COMPILE=python-calculate
  # The stuck-chip case runs for an hour, so Python writes its progress lines
  # to sim.log as they come instead of in blocks.
  export PYTHONUNBUFFERED=1
  # Each case runs in a simulation of its own, so that the reset test really
  # starts from X.
  cases=("$@")
  [ ${#cases[@]} -gt 0 ] || cases=(test_reset_from_x test_stuck_chip_correction)
  status=0
  for case in "${cases[@]}"; do
    start=$(date +%s)
    COCOTB_TEST_FILTER="(^|\\.)$case\$" \
      "$repo/tools/run_cocotb.sh" "$build/$case" mch_top test_gate 1 "${netlist[@]}" || status=1
    echo "$case: $(( $(date +%s) - start )) s"
  done
  return $status
}

case $step in
  synth) synthesize ;;
  sim) simulate "$@" ;;
  *) echo "unknown step $step"; exit 2 ;;
esac
