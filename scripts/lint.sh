#!/usr/bin/env bash
# Verilator -Wall and slang on the default build and on the small end of every parameter.
set -euo pipefail
cd "$(dirname "$0")/.."
builds=(
  "NUM_HOSTS=16 NUM_CHANNELS=2 QUEUE_DEPTH=32 RH_ENTRIES=16"
  "NUM_HOSTS=1 NUM_CHANNELS=1 QUEUE_DEPTH=8 RH_ENTRIES=4"
)
status=0
logs=$(mktemp -d)
pids=()
index=0
for build in "${builds[@]}"; do
  vparams=() sparams=()
  for setting in $build; do
    vparams+=("-G${setting}")
    sparams+=("-G" "${setting}")
  done
  (
    echo "== lint: $build"
    rc=0
    verilator --lint-only -Wall -Irtl lint/verilator.vlt -F rtl/mch.f --top-module mch_top "${vparams[@]}" || rc=1
    slang --quiet -F rtl/mch.f --top mch_top "${sparams[@]}" || rc=1
    exit $rc
  ) > "$logs/$index.log" 2>&1 &
  pids+=($!)
  index=$((index + 1))
done
for i in "${!pids[@]}"; do
  wait "${pids[$i]}" || status=1
  cat "$logs/$i.log"
done
[ $status -eq 0 ] && echo "lint: every build clean"
exit $status
