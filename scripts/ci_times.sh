#!/usr/bin/env bash
# =============================================================================
# ci_times.sh : largest parts of a CI run by CPU seconds
# =============================================================================
#
# Usage: ci_times.sh BUILD [COUNT]
# Reads every "seconds" file that run_test.sh, prove.sh and the lint and elab
# rules leave under BUILD, each holding wall-clock seconds, CPU seconds and a
# label, and prints the totals of each kind of part and the COUNT largest
# parts. Exits 1 on an unparsed file.

set -u
build=$1
count=${2:-10}

[ -d "$build" ] || { echo "ci times: no folder $build"; exit 1; }

find "$build" -name seconds -o -name '*.seconds' | sort | while read -r file; do
  read -r wall cpu label < "$file"
  case $file in
    "$build"/mutants/*) kind=mutant ;;
    "$build"/test/build/*) kind=build ;;
    "$build"/test/*) kind=run ;;
    "$build"/coverage/build/*) kind=build ;;
    "$build"/coverage/run/*) kind=run ;;
    "$build"/formal/proof/*) kind=proof ;;
    "$build"/formal/sim/build/*) kind=build ;;
    "$build"/formal/sim/*) kind=run ;;
    "$build"/lint/*) kind=lint ;;
    "$build"/elab/*) kind=elab ;;
    *) kind=other ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "${wall:-}" "${cpu:-}" "$kind" "${label:-}" "$file"
done | awk -F'\t' -v count="$count" '
  $1 !~ /^[0-9.]+$/ || $2 !~ /^[0-9.]+$/ { print "ci times: unparsed " $5; bad = 1; next }
  {
    wall[$3] += $1; cpu[$3] += $2; parts[$3]++
    line[NR] = sprintf("%-7s %-44s %8.0f %8.0f", $3, $4, $1, $2); key[NR] = $2
  }
  END {
    if (NR == 0) { print "ci times: no timed parts found"; exit 1 }
    printf "%-7s %6s %10s %10s\n", "kind", "parts", "wall (s)", "CPU (s)"
    for (kind in parts) { printf "%-7s %6d %10.0f %10.0f\n", kind, parts[kind], wall[kind], cpu[kind]; total += cpu[kind] }
    printf "%-7s %6s %10s %10.0f\n", "all", "", "", total
    printf "\n%-7s %-44s %8s %8s\n", "kind", "part", "wall (s)", "CPU (s)"
    for (n = 0; n < count; n++) {
      best = 0
      for (i in key) if (!(i in shown) && (best == 0 || key[i] > key[best])) best = i
      if (best == 0) break
      shown[best] = 1
      print line[best]
    }
    exit bad
  }'
