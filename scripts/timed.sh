#!/usr/bin/env bash
# =============================================================================
# timed.sh : time one command in wall-clock and CPU seconds
# =============================================================================
#
# Usage: timed.sh FILE LABEL COMMAND...
# Writes "WALL CPU LABEL" to FILE and exits with the command's status. CPU
# seconds count the command and every child it waited for.

set -u
file=$1
label=$2
shift 2

began=$(date +%s.%N)
TIMEFORMAT='%U %S'
{ time "$@" 2>&3; } 3>&2 2> "$file.cpu"
rc=$?
awk -v began="$began" -v now="$(date +%s.%N)" -v label="$label" '{
  printf "%.1f %.1f %s\n", now - began, $1 + $2, label }' "$file.cpu" > "$file"
rm -f "$file.cpu"
exit $rc
