#!/usr/bin/env bash
# =============================================================================
# test_summary.sh : report test results against the known-failures list
# =============================================================================
#
# Usage: test_summary.sh TEST_DIR KNOWN_FAILURES TEST...
# REGISTERED_TESTS in the environment holds every registered test name.

set -u
test_dir=$1
known_file=$2
shift 2

# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------
# Each line is NAME KIND "PATTERN" REASON. A test may have more than one line.
kinds=" figure packet data drain end-check watchdog check time-out "
entry_form='^([^[:space:]"]+)[[:space:]]+([^[:space:]"]+)[[:space:]]+"([^"]*)"[[:space:]]*(.*)$'
declare -A known
entry_kind=()
entry_pattern=()
entry_reason=()
bad_list=0
if [ -f "$known_file" ]; then
  number=0
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    case "$line" in "" | "#"*) continue ;; esac
    if ! [[ $line =~ $entry_form ]]; then
      echo "known-failures: line $number is not NAME KIND \"PATTERN\" REASON"
      bad_list=1
      continue
    fi
    name=${BASH_REMATCH[1]}
    kind=${BASH_REMATCH[2]}
    pattern=${BASH_REMATCH[3]}
    reason=${BASH_REMATCH[4]}
    problem=""
    [[ $kinds == *" $kind "* ]] || problem="the unknown kind $kind"
    [ -n "$reason" ] || problem="no reason"

    # An invalid expression returns 2, and one that matches an empty line
    # would take any failure of the test
    [[ "" =~ $pattern ]]
    case $? in
      0) problem="a pattern that matches an empty line" ;;
      2) problem="an invalid pattern" ;;
    esac
    if [ -n "$problem" ]; then
      echo "known-failures: line $number gives $name $problem"
      bad_list=1
      continue
    fi
    index=${#entry_kind[@]}
    entry_kind+=("$kind")
    entry_pattern+=("$pattern")
    entry_reason+=("$reason")
    known[$name]="${known[$name]:-}$index "
  done < "$known_file"
else
  echo "known-failures: no list at $known_file, so every failure counts"
fi

# The line a failure is matched against: the first TEST FAILED line of the
# log when the status points to the log, and the status otherwise. A failed
# build leaves the log of an earlier run in place, so the log is read only
# when the status names it.
failure_line() {
  local status=$1 log=$2 line=""
  case $status in
    "FAIL TEST FAILED"*) line=${status#FAIL } ;;
    "FAIL wall-clock time-out"*) ;;
    *", see "*/run.log) [ -f "$log" ] && line=$(grep -m1 "TEST FAILED" "$log") ;;
  esac
  echo "${line:-$status}"
}

# The index of the entry of NAME that LINE matches, or nothing. A time-out
# entry takes only a time-out, and no other entry takes one.
known_entry() {
  local name=$1 line=$2 index timed_out=0
  [[ $line == "FAIL wall-clock time-out"* ]] && timed_out=1
  for index in ${known[$name]:-}; do
    if [ "${entry_kind[index]}" = time-out ]; then
      [ $timed_out -eq 1 ] || continue
    else
      [ $timed_out -eq 0 ] || continue
    fi
    if [[ $line =~ ${entry_pattern[index]} ]]; then
      echo "$index"
      return
    fi
  done
}

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
passed=0
failed=0
known_failed=0
unexpected=0
for name in "$@"; do
  status=$(cat "$test_dir/$name/status" 2> /dev/null || echo "FAIL no status written")
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
    if [ -n "${known[$name]+set}" ]; then
      echo "PASS  $name (listed as a known failure, remove it from the list)"
    else
      echo "PASS  $name"
    fi
  else
    failed=$((failed + 1))
    line=$(failure_line "$status" "$test_dir/$name/run.log")
    shown=${line#FAIL }
    shown=${shown#TEST FAILED: }
    index=$(known_entry "$name" "$line")
    if [ -n "$index" ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN $name: $shown (known ${entry_kind[index]}: ${entry_reason[index]})"
    elif [ -n "${known[$name]+set}" ]; then
      unexpected=$((unexpected + 1))
      echo "FAIL  $name: $shown (listed as a known failure of another kind or text)"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL  $name: $shown"
    fi
  fi
done

# Names in the list that are not registered tests
for name in "${!known[@]}"; do
  if ! printf '%s\n' ${REGISTERED_TESTS:-} | grep -qx "$name"; then
    echo "known-failures: $name is not a registered test"
    bad_list=1
  fi
done

# Registered tests left out of this run, such as the long measurements
skipped=0
for name in ${REGISTERED_TESTS:-}; do
  if ! printf '%s\n' "$@" | grep -qx "$name"; then
    echo "SKIP  $name (not in this run)"
    skipped=$((skipped + 1))
  fi
done

echo "known failures: $known_failed, unexpected failures: $unexpected"
echo "$passed passed, $failed failed, $skipped skipped"
[ $unexpected -eq 0 ] && [ $bad_list -eq 0 ] && [ $# -gt 0 ]
