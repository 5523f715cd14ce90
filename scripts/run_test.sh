#!/usr/bin/env bash
# =============================================================================
# run_test.sh : build or run one Verilator test
# =============================================================================
#
# Usage: run_test.sh build DIR TOP VERILATOR_ARGS...
#        run_test.sh run DIR BUILD_DIR SEED TIMEOUT PLUSARGS...
# Each mode writes DIR/status as "PASS" or "FAIL <reason>" and exits 0 once the
# status is written, so that one failing test does not stop a parallel make.
# A build whose inputs are unchanged since its last PASS keeps its binary.

set -u
mode=$1
dir=$2
shift 2
mkdir -p "$dir"
rm -f "$dir/status"

status() {
  echo "$*" > "$dir/status"
  exit 0
}

# Wall-clock and CPU seconds of the step, with its label, into DIR/seconds
seconds() {
  awk -v start="$start" -v now="$(date +%s.%N)" -v label="$1" '{
    printf "%.1f %.1f %s\n", now - start, $1 + $2, label }' "$dir/cpu" > "$dir/seconds" 2> /dev/null
  rm -f "$dir/cpu"
}

# -----------------------------------------------------------------------------
# Build, sharing compiled runtime objects between builds through ccache
# -----------------------------------------------------------------------------
if [ "$mode" = "build" ]; then
  top=$1
  shift
  if command -v ccache > /dev/null; then
    export OBJCACHE=ccache
    export CCACHE_DIR=${CCACHE_DIR:-$dir/../ccache}
  fi
  command -v "${VERILATOR:-verilator}" > /dev/null || status "FAIL verilator not found"

  # Inputs of the build: Verilator and compiler versions, the arguments, and
  # the content of every file the last Verilation read (sources, includes,
  # file lists, configuration, Verilator itself) and of every file argument
  # such as C sources. A file added to a file list changes the list's
  # content, so the set of files needs no other check.
  inputs() {
    "${VERILATOR:-verilator}" --version
    "${CXX:-c++}" --version | head -n 1
    printf '%s\n' "top $top" "$@"
    {
      sed -n 's/^S .* "\([^"]*\)"$/\1/p' "$dir/obj/V${top}__verFiles.dat" 2> /dev/null
      for arg in "$@"; do
        [ -f "$arg" ] && echo "$arg"
      done
    } | sort -u | while read -r file; do
      if [ -f "$file" ]; then
        sha1sum "$file"
      else
        echo "missing $file"
      fi
    done
  }

  if [ -x "$dir/sim" ] && [ -s "$dir/inputs" ] && [ -s "$dir/obj/V${top}__verFiles.dat" ] &&
    inputs "$@" | cmp -s - "$dir/inputs"; then
    echo "run_test: inputs unchanged since the build of $(date -r "$dir/inputs" '+%F %T'), binary kept" \
      >> "$dir/build.log"
    status "PASS"
  fi
  rm -f "$dir/sim" "$dir/inputs"

  # A full-size build takes one of KIN_LARGE_SLOTS machine-wide slots, so
  # that parallel makes and mutant copies stay within the machine's memory
  if [ "${KIN_LARGE:-0}" = 1 ]; then
    command -v flock > /dev/null || status "FAIL flock not found"
    held=""
    while [ -z "$held" ]; do
      for slot in $(seq 1 "${KIN_LARGE_SLOTS:-2}"); do
        exec {slot_fd}> "${TMPDIR:-/tmp}/kin_large_build.$slot"
        if flock -n "$slot_fd"; then
          held=$slot
          break
        fi
        exec {slot_fd}>&-
      done
      [ -n "$held" ] || sleep 5
    done
  fi

  # Verilator leaves out its own -j when MAKEFLAGS names a jobserver, and its
  # compilers would then share the tokens of the calling make. The build is
  # taken out of that jobserver, so that --build-jobs holds.
  start=$(date +%s.%N)
  touch "$dir/started"
  TIMEFORMAT='%U %S'
  { time env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
      "${VERILATOR:-verilator}" "$@" --top-module "$top" -Mdir "$dir/obj" -o ../sim \
      > "$dir/build.log" 2>&1; } 2> "$dir/cpu"
  rc=$?
  seconds "$top $(basename "$dir")"
  [ $rc -eq 0 ] || status "FAIL build error, see $dir/build.log"
  [ -x "$dir/sim" ] || status "FAIL no binary, see $dir/build.log"
  # A file edited while the build ran may not be in the binary, so its
  # inputs are not recorded and the next run builds again
  inputs "$@" > "$dir/inputs.new"
  changed=$(sed -n 's/^[0-9a-f]\{40\}  //p' "$dir/inputs.new" | while read -r file; do
    [ "$file" -nt "$dir/started" ] && echo "$file"
  done)
  if [ -n "$changed" ]; then
    echo "run_test: changed during the build, inputs not recorded: $changed" >> "$dir/build.log"
    rm -f "$dir/inputs.new"
  else
    mv "$dir/inputs.new" "$dir/inputs"
  fi
  status "PASS"
fi

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
build_dir=$1
seed=$2
limit=$3
shift 3

build_status=$(cat "$build_dir/status" 2> /dev/null || echo "FAIL no build status")
[ "$build_status" = "PASS" ] || status "${build_status}"

# A build with coverage writes its counts beside the run's log
coverage=()
if grep -qs '^VM_COVERAGE = 1' "$build_dir"/obj/*_classes.mk; then
  rm -f "$dir/coverage.dat"
  coverage=(+verilator+coverage+file+"$dir/coverage.dat")
fi

start=$(date +%s.%N)
TIMEFORMAT='%U %S'
{ time timeout "$limit" "$build_dir/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 "${coverage[@]}" "$@" \
  > "$dir/run.log" 2>&1; } 2> "$dir/cpu"
rc=$?
seconds "$(basename "$dir")"
if [ $rc -eq 124 ]; then
  status "FAIL wall-clock time-out after $limit s, see $dir/run.log"
elif [ $rc -ne 0 ]; then
  status "FAIL exit code $rc, see $dir/run.log"
elif grep -q "TEST FAILED" "$dir/run.log"; then
  status "FAIL $(grep -m1 'TEST FAILED' "$dir/run.log")"
elif ! grep -qx "TEST PASSED" "$dir/run.log"; then
  status "FAIL no TEST PASSED line, see $dir/run.log"
fi
status "PASS"
