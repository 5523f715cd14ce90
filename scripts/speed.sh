#!/usr/bin/env bash
# =============================================================================
# speed.sh : build time and simulation rate of one test
# =============================================================================
#
# Usage: speed.sh DIR CLOCK_NS SEED PLUSARGS -- TOP VERILATOR_ARGS...
# Builds into DIR/build through run_test.sh with ccache off, then runs the
# binary once with PLUSARGS. Exits non-zero when a figure cannot be read.

set -u
dir=$1
clock_ns=$2
seed=$3
plusargs=$4
shift 4
[ "${1:-}" = "--" ] || { echo "speed: usage error"; exit 2; }
shift

fail() {
  echo "speed: $*"
  exit 1
}

command -v /usr/bin/time > /dev/null || fail "/usr/bin/time not found (apt-get install time)"
rm -rf "$dir"
mkdir -p "$dir"

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
CCACHE_DISABLE=1 /usr/bin/time -f "%M %U %S" -o "$dir/build.usage" \
  "$(dirname "$0")/run_test.sh" build "$dir/build" "$@"
status=$(cat "$dir/build/status" 2> /dev/null)
[ "$status" = "PASS" ] || fail "build: ${status:-no status}"

# Verilator reports elab and cvt for the Verilation and bld for the compile
report=$(grep -m1 "Verilator: Walltime" "$dir/build/build.log")
[ -n "$report" ] || fail "no Verilation report in $dir/build/build.log"
elab=$(sed -n 's/.*elab=\([0-9.]*\).*/\1/p' <<< "$report")
cvt=$(sed -n 's/.*cvt=\([0-9.]*\).*/\1/p' <<< "$report")
bld=$(sed -n 's/.*bld=\([0-9.]*\).*/\1/p' <<< "$report")
allocated=$(sed -n 's/.*allocated \([0-9.]*\) MB.*/\1/p' <<< "$report")
verilate_cpu=$(sed -n 's/.*; cpu \([0-9.]*\) s.*/\1/p' <<< "$report")
read -r rss_kb user sys < <(tail -n 1 "$dir/build.usage")
[ -n "$elab" ] && [ -n "$cvt" ] && [ -n "$bld" ] && [ -n "$allocated" ] && [ -n "$verilate_cpu" ] &&
  [ -n "${sys:-}" ] || fail "unreadable Verilation report or usage: $report"
awk -v elab="$elab" -v cvt="$cvt" -v bld="$bld" -v mb="$allocated" -v kb="$rss_kb" -v vcpu="$verilate_cpu" \
    -v cpu="$user + $sys" -v load="$(cut -d' ' -f1 /proc/loadavg)" 'BEGIN {
  split(cpu, part, " + ")
  printf "speed build: Verilation %.0f s (%.0f s CPU, %.1f GB allocated), compile %.0f s (%.0f s CPU),"  \
         " largest process %.1f GB, load %s\n", elab + cvt, vcpu, mb / 1024, bld, part[1] + part[2] - vcpu,
         kb / 1048576, load }'

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
# A passing run ends on the simulation report, a failing one on a message
# stamped with the time in ps
/usr/bin/time -f "%e %U %S" -o "$dir/run.usage" \
  "$dir/build/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 $plusargs > "$dir/run.log" 2>&1
rc=$?
read -r wall user sys < <(tail -n 1 "$dir/run.usage")
[ -n "${sys:-}" ] || fail "no usage of the run, see $dir/run.usage"
if [ $rc -eq 0 ] && grep -qx "TEST PASSED" "$dir/run.log"; then
  outcome="test passed"
else
  outcome="test failed, see $dir/run.log"
fi
finish=$(grep -m1 "Verilator: \$finish at" "$dir/run.log" | sed -n 's/.*finish at \([0-9.]*[a-z]*\);.*/\1/p')
stamp=$(grep -m1 -o '^\[[0-9]*\] %\(Fatal\|Error\)' "$dir/run.log" | sed -n 's/^\[\([0-9]*\)\].*/\1ps/p')
end_time=${finish:-$stamp}
[ -n "$end_time" ] || fail "no end time in $dir/run.log (exit code $rc)"
awk -v at="$end_time" -v wall="$wall" -v cpu="$user + $sys" -v clock="$clock_ns" -v outcome="$outcome" \
    -v plusargs="$plusargs" -v load="$(cut -d' ' -f1 /proc/loadavg)" 'BEGIN {
  match(at, /[a-z]+$/)
  unit = substr(at, RSTART)
  value = substr(at, 1, RSTART - 1)
  scale["ps"] = 1e-3; scale["ns"] = 1; scale["us"] = 1e3; scale["ms"] = 1e6; scale["s"] = 1e9
  if (!(unit in scale) || value == "") { print "speed: unreadable end time " at; exit 1 }
  split(cpu, part, " + ")
  cycles = value * scale[unit] / clock
  seconds = part[1] + part[2]
  if (wall < 0.01) wall = 0.01
  if (seconds < 0.01) seconds = 0.01
  printf "speed run %s: %.0f cycles in %.1f s (%.1f s CPU), %.0f cycles per second (%.0f per CPU second)," \
         " load %s, %s\n", plusargs, cycles, wall, seconds, cycles / wall, cycles / seconds, load, outcome }'
