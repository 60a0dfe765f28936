#!/usr/bin/env bash
# Builds and runs the Murphi models of the queue ordering in the folder given.
set -euo pipefail
if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
status=0
for model in mch_messages mch_queue_pipeline; do
  log=$build/$model.log
  if ! rumur "$root/dv/model/$model.m" --output "$build/$model.c" > "$log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread >> "$log" 2>&1; then
    echo "$model: does not build, see $log"
    status=1
    continue
  fi
  if "$build/$model" >> "$log" 2>&1 && grep -q "No error found" "$log"; then
    echo "$model: $(grep -E '^[[:space:]]+[0-9]+ states' "$log" | sed 's/^[[:space:]]*//')"
  else
    echo "$model: FAILED, see $log"
    status=1
  fi
done
exit $status
