#!/usr/bin/env bash
# =============================================================================
# summary.sh : table of the formal proofs and the bound-property runs
# =============================================================================
#
# Usage: summary.sh FORMAL_DIR PROOF... -- SIM...
# Exits 1 when any proof or run did not pass or left no status.

set -u
dir=$1
shift

proofs=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  proofs+=("$1")
  shift
done
[ $# -gt 0 ] && shift
sims=("$@")

failed=0
printf '%-44s %s\n' "proof" "result"
for name in "${proofs[@]}"; do
  status=$(cat "$dir/proof/$name.status" 2> /dev/null || echo "FAIL no status written")
  case "$status" in PASS*) ;; *) failed=$((failed + 1)) ;; esac
  printf '%-44s %s\n' "$name" "$status"
done

printf '\n%-44s %s\n' "Verilator run with the bound properties" "result"
for name in "${sims[@]}"; do
  status=$(cat "$dir/sim/$name/status" 2> /dev/null || echo "FAIL no status written")
  case "$status" in PASS*) ;; *) failed=$((failed + 1)) ;; esac
  printf '%-44s %s\n' "$name" "$status"
done

total=$((${#proofs[@]} + ${#sims[@]}))
echo "formal: $((total - failed)) passed, $failed failed"
[ $failed -eq 0 ]
