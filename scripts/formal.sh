#!/usr/bin/env bash
# Run every SymbiYosys job in formal/ and pass only if every task passes.
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)

# Yosys's abc can hang under a long TMPDIR
export TMPDIR=/tmp

# Tasks of one file run side by side, at most this many at once
jobs=${FORMAL_JOBS:-3}

# First line of the [engines] section and the depth a task ran to
engine_of() {
  awk '/^\[engines\]/ { in_section = 1; next }
       /^\[/ { in_section = 0 }
       in_section && NF { print; exit }' "$1"
}

option_of() {
  awk -v key="$2" '/^\[options\]/ { in_section = 1; next }
                   /^\[/ { in_section = 0 }
                   in_section && $1 == key { print $2; exit }' "$1"
}

describe_depth() {
  local config=$1 log=$2 result=$3
  local mode engine depth steps
  mode=$(option_of "$config" mode)
  engine=$(engine_of "$config")
  depth=$(option_of "$config" depth)
  depth=${depth:-20}
  case "$mode" in
    prove)
      case "$engine" in
        abc\ pdr*) echo "unbounded proof" ;;
        smtbmc*) echo "unbounded proof, k-induction depth $depth" ;;
        *) echo "proof, depth $depth" ;;
      esac
      ;;
    bmc) echo "bounded, depth $depth" ;;
    cover)
      steps=$(grep -io 'reached cover statement in step [0-9]*' "$log" | awk '{print $NF}' | sort -n | tail -1)
      if [ "$result" = PASS ]; then
        echo "cover, every point reached within depth $depth (deepest step ${steps:-none})"
      else
        echo "cover, depth $depth, not every point reached (deepest step ${steps:-none})"
      fi
      ;;
    *) echo "mode $mode" ;;
  esac
}

status=0
printf '%-28s %-8s %-18s %-8s %s\n' "proof" "result" "engine" "time" "depth"

cd "$root/formal" || exit 1
for job in *.sby; do
  name=${job%.sby}
  tasks=$(sby --dumptasks "$job")
  if [ -z "$tasks" ]; then
    sby -f -j "$jobs" -d "$build/$name" "$job" > "$build/$name.log" 2>&1
    workdirs=("$build/$name")
  else
    sby -f -j "$jobs" --prefix "$build/$name" "$job" > "$build/$name.log" 2>&1
    workdirs=()
    for task in $tasks; do
      workdirs+=("$build/${name}_$task")
    done
  fi

  for workdir in "${workdirs[@]}"; do
    proof=${workdir#"$build/"}
    result=ERROR
    engine="-"
    seconds="-"
    depth="-"
    if [ -f "$workdir/status" ]; then
      result=$(awk '{print $1; exit}' "$workdir/status")
    fi
    if [ -f "$workdir/config.sby" ]; then
      engine=$(engine_of "$workdir/config.sby")
      depth=$(describe_depth "$workdir/config.sby" "$workdir/logfile.txt" "$result")
    fi
    if [ -f "$workdir/logfile.txt" ]; then
      seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1 s/p' "$workdir/logfile.txt" | tail -1)
    fi
    printf '%-28s %-8s %-18s %-8s %s\n' "$proof" "$result" "$engine" "${seconds:--}" "$depth"
    if [ "$result" != "PASS" ]; then
      status=1
      grep -h 'failed assertion\|failed cover\|unreached cover' "$workdir/logfile.txt" 2>/dev/null | sed 's/.*\] /    /'
    fi
  done
done

if [ $status -ne 0 ]; then
  echo "formal: some proofs failed or were not decided (logs in $build)"
fi
exit $status
