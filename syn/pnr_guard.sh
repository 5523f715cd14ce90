#!/usr/bin/env bash
# =============================================================================
# pnr_guard.sh : run a command with a memory ceiling
# =============================================================================
#
# Usage: syn/pnr_guard.sh <limit in MB> <command> [arguments]
# The command runs in its own session. When the resident memory of the whole
# session passes the limit, the session is stopped and the script exits 3.

set -u

limit_mb=$1
shift

setsid "$@" &
leader=$!

peak_mb=0
while kill -0 "$leader" 2>/dev/null; do
  used_kb=$(ps -s "$leader" -o rss= 2>/dev/null | awk '{ total += $1 } END { print total + 0 }')
  used_mb=$((used_kb / 1024))
  [ "$used_mb" -gt "$peak_mb" ] && peak_mb=$used_mb
  if [ "$used_mb" -gt "$limit_mb" ]; then
    echo "pnr_guard: $used_mb MB in use, above the $limit_mb MB limit, run stopped"
    kill -TERM -- "-$leader" 2>/dev/null
    sleep 5
    kill -KILL -- "-$leader" 2>/dev/null
    wait "$leader" 2>/dev/null
    exit 3
  fi
  sleep 5
done

wait "$leader"
status=$?
echo "pnr_guard: session peak $peak_mb MB"
exit $status
