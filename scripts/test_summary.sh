#!/usr/bin/env bash
# =============================================================================
# test_summary.sh : report test results against the known-failures list
# =============================================================================
#
# Usage: test_summary.sh TEST_DIR KNOWN_FAILURES TEST...
# REGISTERED_TESTS in the environment holds every registered test name.
# Known-failures lines hold a test name and a reason. Blank lines and lines
# starting with # are ignored.

set -u
test_dir=$1
known_file=$2
shift 2

declare -A known
bad_list=0
if [ -f "$known_file" ]; then
  while read -r name reason; do
    case "$name" in "" | "#"*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "known-failures: $name has no reason"
      bad_list=1
    fi
    known[$name]=$reason
  done < "$known_file"
else
  echo "known-failures: no list at $known_file, so every failure counts"
fi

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
    if [ -n "${known[$name]+set}" ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN $name: ${status#FAIL } (known issue: ${known[$name]})"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL  $name: ${status#FAIL }"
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
