#!/usr/bin/env bash
# =============================================================================
# prove.sh : run one SymbiYosys task and write its status line
# =============================================================================
#
# Usage: prove.sh SBY_FILE TASK WORK_DIR TIMEOUT
# Writes WORK_DIR.status as "PASS <what was shown>" or "FAIL <reason>" and
# exits 0 once it is written, so that one failing proof does not stop the rest.

set -u
sby_file=$1
task=$2
work=$3
limit=$4

mkdir -p "$(dirname "$work")"
status_file=$work.status
log=$work.log
rm -f "$status_file"

status() {
  echo "$*" > "$status_file"
  exit 0
}

command -v sby > /dev/null || status "FAIL sby not found"
[ -f "$sby_file" ] || status "FAIL $sby_file not found"

# -----------------------------------------------------------------------------
# Mode and depth of the task
# -----------------------------------------------------------------------------
folder=$(dirname "$sby_file")
file=$(basename "$sby_file")
config=$(cd "$folder" && sby --dumpcfg "$file" "$task" 2> /dev/null) || status "FAIL no task $task in $sby_file"
option() {
  awk -v key="$1" '/^\[/ { inside = ($0 == "[options]") } inside && $1 == key { print $2 }' <<< "$config"
}
mode=$(option mode)
depth=$(option depth)
engine=$(awk '/^\[/ { inside = ($0 == "[engines]") } inside && NF && !/^\[/ { print $1, $2; exit }' <<< "$config")
[ -n "$mode" ] && [ -n "$depth" ] || status "FAIL $sby_file task $task sets no mode or depth"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
start=$SECONDS
began=$(date +%s.%N)
TIMEFORMAT='%U %S'
{ time { (cd "$folder" && timeout "$limit" sby -f -d "$work" "$file" "$task") > "$log" 2>&1; }; } 2> "$work.cpu"
rc=$?
seconds=$((SECONDS - start))
awk -v began="$began" -v now="$(date +%s.%N)" -v label="$(basename "$work")" '{
  printf "%.1f %.1f %s\n", now - began, $1 + $2, label }' "$work.cpu" > "$work.seconds"
rm -f "$work.cpu"

if [ $rc -eq 124 ]; then
  status "FAIL time-out after $limit s, undecided, see $log"
fi

failed=$(grep -m1 -o "failed assertion .*" "$log" | sed 's/ at .*//')
unreached=$(grep -m1 -o "unreached cover statement .*" "$log" | sed 's/ at .*//')

case "$mode" in
  prove)
    if [ $rc -eq 0 ] && grep -q "successful proof by k-induction" "$log"; then
      status "PASS unbounded, k-induction of depth $depth, $seconds s"
    elif [ $rc -eq 0 ] && [ "$engine" = "abc pdr" ] && grep -q "DONE (PASS" "$log"; then
      status "PASS unbounded, property-directed reachability (abc pdr), $seconds s"
    elif [ -n "$failed" ] && grep -q "returned FAIL for basecase" "$log"; then
      status "FAIL counterexample within $depth cycles, $failed, see $log"
    elif [ -n "$failed" ] && [ "$engine" != "abc pdr" ]; then
      status "FAIL undecided, induction of depth $depth fails on $failed, see $log"
    elif [ -n "$failed" ]; then
      status "FAIL counterexample, $failed, see $log"
    fi
    ;;
  bmc)
    if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$log"; then
      status "PASS bounded, $depth cycles from reset, $seconds s"
    elif [ -n "$failed" ]; then
      status "FAIL counterexample within $depth cycles, $failed, see $log"
    fi
    ;;
  cover)
    if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$log"; then
      status "PASS every cover reached within $depth cycles, $seconds s"
    elif [ -n "$unreached" ]; then
      status "FAIL $unreached within $depth cycles, see $log"
    fi
    ;;
  *)
    status "FAIL unknown mode $mode in $sby_file task $task"
    ;;
esac
status "FAIL sby exit code $rc, $(grep -m1 -o 'DONE (.*' "$log" || echo 'no result'), see $log"
