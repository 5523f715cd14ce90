#!/usr/bin/env bash
# =============================================================================
# summary.sh : table of the formal proofs and the bound-property runs
# =============================================================================
#
# Usage: summary.sh FORMAL_DIR KNOWN_FAILURES PROOF... -- NAME=STATUS_FILE...
# A proof listed in KNOWN_FAILURES that fails is reported as known and does
# not fail the target. Exits 1 on any other failure or missing status.

set -u
dir=$1
known_file=$2
shift 2

proofs=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  proofs+=("$1")
  shift
done
[ $# -gt 0 ] && shift
sims=("$@")

declare -A known
bad_list=0
while read -r name reason; do
  case "$name" in "" | "#"*) continue ;; esac
  if [ -z "$reason" ]; then
    echo "formal: known failure $name has no reason"
    bad_list=1
  fi
  known[$name]=$reason
done < "$known_file"

passed=0
failed=0
known_failed=0
printf '%-40s %s\n' "proof" "result"
for name in "${proofs[@]}"; do
  status=$(cat "$dir/proof/$name.status" 2> /dev/null || echo "FAIL no status written")
  case "$status" in
    PASS*)
      passed=$((passed + 1))
      note=""
      [ -n "${known[$name]+set}" ] && note=" (listed as a known failure, remove it from the list)"
      printf '%-40s %s%s\n' "$name" "$status" "$note"
      ;;
    *)
      if [ -n "${known[$name]+set}" ]; then
        known_failed=$((known_failed + 1))
        printf '%-40s KNOWN %s (%s)\n' "$name" "${status#FAIL }" "${known[$name]}"
      else
        failed=$((failed + 1))
        printf '%-40s %s\n' "$name" "$status"
      fi
      ;;
  esac
done

for name in "${!known[@]}"; do
  if ! printf '%s\n' "${proofs[@]}" | grep -qx "$name"; then
    echo "formal: known failure $name is not a proof of make formal"
    bad_list=1
  fi
done

printf '\n%-40s %s\n' "Verilator run with the bound properties" "result"
for sim in "${sims[@]}"; do
  name=${sim%%=*}
  status=$(cat "${sim#*=}" 2> /dev/null || echo "FAIL no status written")
  case "$status" in PASS*) passed=$((passed + 1)) ;; *) failed=$((failed + 1)) ;; esac
  printf '%-40s %s\n' "$name" "$status"
done

echo "formal: $passed passed, $failed failed, $known_failed known failures"
[ $failed -eq 0 ] && [ $bad_list -eq 0 ]
