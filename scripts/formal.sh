#!/usr/bin/env bash
# Run every SymbiYosys job in formal/ and pass only if every task passes.
set -uo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [JOB...]" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
shift
selected=("$@")

# Yosys's abc can hang under a long TMPDIR
export TMPDIR=/tmp

# Tasks run side by side, at most this many at once
jobs=${FORMAL_JOBS:-3}

# First line of the [engines] section and the depth a task ran to
engine_of() {
  awk '/^\[engines\]/ { in_section = 1; next }
       /^\[/ { in_section = 0 }
       in_section && NF && $1 !~ /^#/ { print; exit }' "$1"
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
        abc\ pdr*) echo "full proof (PDR)" ;;
        smtbmc*) echo "full proof, k-induction depth $depth" ;;
        *) echo "proof, depth $depth" ;;
      esac
      ;;
    bmc) echo "bounded to depth $depth, not a full proof" ;;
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

# Size of the model that the solver saw: cells, flop bits and assertions
model_size() {
  local netlist=$1/model/design_prep.il
  [ -f "$netlist" ] || { echo "-"; return; }
  awk '$1 == "cell" { cells++; type = $2; if (type == "$assert") asserts++ }
       $1 == "parameter" && $2 == "\\WIDTH" && (type == "$ff" || type == "$anyinit") { bits += $3 }
       $1 == "end" { type = "" }
       END { printf "%d cells, %d flop bits, %d asserts\n", cells, bits, asserts }' "$netlist"
}

status=0
printf '%-28s %-8s %-18s %-14s %-36s %s\n' "proof" "result" "engine" "wall (CPU)" "size" "depth"

cd "$root/formal" || exit 1
jobs_to_run=()
if [ ${#selected[@]} -eq 0 ]; then
  jobs_to_run=(*.sby)
else
  for name in "${selected[@]}"; do
    [ -f "${name%.sby}.sby" ] || { echo "no job formal/${name%.sby}.sby"; exit 2; }
    jobs_to_run+=("${name%.sby}.sby")
  done
fi

# Every task of every job goes into one pool. The longest tasks start first,
# so that two cores finish at about the same time.
long_first=(refresh_debt_interval refresh_debt_cover_timed arbiter_age_cover
            refresh_debt_lowered arbiter_age_prove refresh_debt_cover)
entries=()
for job in "${jobs_to_run[@]}"; do
  name=${job%.sby}
  tasks=$(sby --dumptasks "$job")
  if [ -z "$tasks" ]; then
    entries+=("$name")
  else
    for task in $tasks; do
      entries+=("${name}_$task")
    done
  fi
done

ordered=()
for entry in "${long_first[@]}"; do
  for candidate in "${entries[@]}"; do
    [ "$candidate" = "$entry" ] && ordered+=("$entry")
  done
done
for candidate in "${entries[@]}"; do
  case " ${long_first[*]} " in
    *" $candidate "*) ;;
    *) ordered+=("$candidate") ;;
  esac
done

run_entry() {
  local entry=$1 job task
  for job in "${jobs_to_run[@]}"; do
    if [ "$entry" = "${job%.sby}" ]; then
      sby -f -d "$build/$entry" "$job" > "$build/$entry.log" 2>&1
      return
    fi
    task=${entry#"${job%.sby}_"}
    # A folder per task, so that no two runs share the status database
    if [ "$task" != "$entry" ] && sby --dumptasks "$job" | grep -x "$task" > /dev/null; then
      sby -f -d "$build/$entry" "$job" "$task" > "$build/$entry.log" 2>&1
      return
    fi
  done
}

started=$(date +%s)
for entry in "${ordered[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_entry "$entry" &
done
wait
finished=$(date +%s)

for entry in "${entries[@]}"; do
  workdir=$build/$entry
  proof=${workdir#"$build/"}
  result=ERROR
  engine="-"
  seconds="-"
  depth="-"
  size=$(model_size "$workdir")
  if [ -f "$workdir/status" ]; then
    result=$(awk '{print $1; exit}' "$workdir/status")
  fi
  if [ -f "$workdir/config.sby" ]; then
    engine=$(engine_of "$workdir/config.sby")
    depth=$(describe_depth "$workdir/config.sby" "$workdir/logfile.txt" "$result")
  fi
  if [ -f "$workdir/logfile.txt" ]; then
    seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$workdir/logfile.txt" | tail -1)
    cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$workdir/logfile.txt" | tail -1)
    [ -n "$seconds" ] && seconds="$seconds s (${cpu:-?})"
  fi
  printf '%-28s %-8s %-18s %-14s %-36s %s\n' "$proof" "$result" "$engine" "${seconds:--}" \
    "$size" "$depth"
  if [ "$result" != "PASS" ]; then
    status=1
    grep -h 'failed assertion\|failed cover\|unreached cover' "$workdir/logfile.txt" 2>/dev/null | sed 's/.*\] /    /'
  fi
done

echo "formal: ${#entries[@]} tasks, $((finished - started)) s wall at $jobs at a time"

if [ $status -ne 0 ]; then
  echo "formal: some proofs failed or were not decided (logs in $build)"
fi
exit $status
