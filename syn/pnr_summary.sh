#!/usr/bin/env bash
# =============================================================================
# pnr_summary.sh : one-line result of a place and route run
# =============================================================================
#
# Usage: syn/pnr_summary.sh <name> <pnr.rpt> <route metrics json> <time -v output> <flow log folder>
# Exits 1 when a report or one of its sections is missing or does not parse,
# and 2 when a net is unrouted, the router left violations or a slack is
# negative.

set -u

name=$1
report=$2
metrics=$3
timing=$4
logs=$5

fail() {
  echo "pnr $name: $*"
  exit 1
}

number() {
  [[ $2 =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "$1 '$2' is not a number"
}

[ -s "$report" ] || fail "$report missing or empty"
[ -s "$metrics" ] || fail "$metrics missing or empty"
[ -s "$timing" ] || fail "$timing missing or empty"

# Cells and area
read -r tag label_cells cells label_macros macros label_area area label_core core \
  label_util util extra < <(grep -m1 '^summary ' "$report")
if [ "${tag:-}" != summary ] || [ "${label_cells:-}" != cells ] || [ "${label_macros:-}" != macros ] ||
   [ "${label_area:-}" != area ] || [ "${label_core:-}" != core ] ||
   [ "${label_util:-}" != utilization ] || [ -n "${extra:-}" ]; then
  fail "no cell summary in $report"
fi
for value in cells:$cells macros:$macros area:$area core:$core utilization:$util; do
  number "${value%%:*}" "${value#*:}"
done

# Routed nets
read -r tag nets label_routed routed extra < <(grep -m1 '^nets ' "$report")
if [ "${tag:-}" != nets ] || [ "${label_routed:-}" != routed ] || [ -n "${extra:-}" ]; then
  fail "no net count in $report"
fi
number nets "$nets"
number routed "$routed"

# Router violations, as the detailed router counted them after its last pass
drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9-]*' "$metrics" | tail -n 1 | sed 's/.*: *//')
[ -n "$drc" ] || fail "no router violation count in $metrics"
number "router violations" "$drc"

# Slack per corner
declare -A slack
for corner in WC BC; do
  read -r tag label setup label_sf setup_failing label_hold hold label_hf hold_failing extra \
    < <(grep -m1 "^corner $corner " "$report" | cut -d' ' -f2-)
  if [ "${tag:-}" != "$corner" ] || [ "${label:-}" != setup ] || [ "${label_sf:-}" != setup_failing ] ||
     [ "${label_hold:-}" != hold ] || [ "${label_hf:-}" != hold_failing ] || [ -n "${extra:-}" ]; then
    fail "no slack line for corner $corner in $report"
  fi
  for value in setup:$setup setup_failing:$setup_failing hold:$hold hold_failing:$hold_failing; do
    number "$corner ${value%%:*}" "${value#*:}"
  done
  slack[$corner.setup]=$setup
  slack[$corner.hold]=$hold
  slack[$corner.setup_failing]=$setup_failing
  slack[$corner.hold_failing]=$hold_failing
done

# Run time and peak memory of the flow
wall=$(awk -F': ' '/Elapsed \(wall clock\) time/ { print $2 }' "$timing")
peak=$(awk -F': ' '/Maximum resident set size/ { print $2 }' "$timing")
[ -n "$wall" ] || fail "no wall clock time in $timing"
number "peak memory" "$peak"
seconds=$(awk -v text="$wall" 'BEGIN {
  count = split(text, part, ":"); total = 0
  for (index_part = 1; index_part <= count; index_part++) total = total * 60 + part[index_part]
  printf "%.0f", total }')

# Time and memory of every step, which a run resumed after a stop does not
# repeat
read -r step_seconds step_peak < <(cat "$logs"/[0-9]_*.log 2>/dev/null | awk '
  /^Elapsed time: / {
    split($3, part, "[[]"); count = split(part[1], field, ":"); total = 0
    for (index_field = 1; index_field <= count; index_field++) total = total * 60 + field[index_field]
    seconds += total; steps++
    memory = $NF; sub(/KB\.?$/, "", memory); if (memory + 0 > peak) peak = memory + 0
  }
  END { if (steps > 0) printf "%.0f %d\n", seconds, peak / 1024 }')
[ -n "${step_seconds:-}" ] || fail "no step times in $logs"

echo "pnr $name: $cells cells, $macros macros, area $area um2, utilization $util%," \
     "$routed of $nets nets routed, $drc router violations"
echo "pnr $name: flow steps $step_seconds s, largest step $step_peak MB;" \
     "this call $seconds s, peak $((peak / 1024)) MB"
echo "pnr $name: slow corner setup ${slack[WC.setup]} ps (${slack[WC.setup_failing]} failing)," \
     "hold ${slack[WC.hold]} ps (${slack[WC.hold_failing]} failing)"
echo "pnr $name: fast corner setup ${slack[BC.setup]} ps (${slack[BC.setup_failing]} failing)," \
     "hold ${slack[BC.hold]} ps (${slack[BC.hold_failing]} failing)"

status=0
if [ "$routed" -ne "$nets" ]; then
  echo "pnr $name: $((nets - routed)) nets unrouted"
  status=2
fi
if [ "$drc" -ne 0 ]; then
  echo "pnr $name: router violations left"
  status=2
fi
for key in WC.setup WC.hold BC.setup BC.hold; do
  if awk -v value="${slack[$key]}" 'BEGIN { exit !(value < 0) }'; then
    echo "pnr $name: negative ${key#*.} slack at the ${key%.*} corner"
    status=2
  fi
done
exit $status
