#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : apply mutants to repository copies and run their tests
# =============================================================================
#
# Usage: mutants_run.sh [--table FILE] [--build DIR] [--jobs N] [--build-jobs N]
#                       [--timeout S] [--units "UNIT ..."] [--baseline-dir DIR] [ID ...]
# --baseline-dir takes each test's unmutated result from DIR/TEST/status, as
# written by `make test`, instead of running the test again.

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=$root/build/mutants
jobs=2
build_jobs=2
limit=3600
units=""
baseline_dir=""
ids=()

while [ $# -gt 0 ]; do
  case $1 in
    --table)       table=$2; shift 2 ;;
    --build)       build=$2; shift 2 ;;
    --jobs)        jobs=$2; shift 2 ;;
    --build-jobs)  build_jobs=$2; shift 2 ;;
    --timeout)     limit=$2; shift 2 ;;
    --units)       units=$2; shift 2 ;;
    --baseline-dir) baseline_dir=$2; shift 2 ;;
    -*)            echo "mutants: unknown option $1"; exit 2 ;;
    *)             ids+=("$1"); shift ;;
  esac
done

# Three builds at once is the most the machine's memory takes
[ "$jobs" -ge 1 ] && [ "$jobs" -le 3 ] || { echo "mutants: --jobs must be 1 to 3"; exit 2; }
[ -f "$table" ] || { echo "mutants: table $table not found"; exit 2; }
table=$(cd "$(dirname "$table")" && pwd)/$(basename "$table")
mkdir -p "$build/ccache"
build=$(cd "$build" && pwd)

# -----------------------------------------------------------------------------
# Rows to run
# -----------------------------------------------------------------------------
declare -A row_unit row_file row_line row_old row_new row_test row_waiver
selected=()
while IFS=$'\t' read -r id unit file line class operator old new test waiver; do
  case $id in m[0-9]*) ;; *) continue ;; esac
  if [ ${#ids[@]} -gt 0 ] && [[ " ${ids[*]} " != *" $id "* ]]; then
    continue
  fi
  if [ -n "$units" ] && [[ " $units " != *" $unit "* ]]; then
    continue
  fi
  row_unit[$id]=$unit
  row_file[$id]=$file
  row_line[$id]=$line
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_waiver[$id]=${waiver:-}
  selected+=("$id")
done < "$table"

[ ${#selected[@]} -gt 0 ] || { echo "mutants: no rows selected from $table"; exit 1; }

# At most two rows of the whole table may carry a waiver
waivers=$(awk -F'\t' '$1 ~ /^m[0-9]/ && $10 != ""' "$table" | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers waived rows in $table, at most two are allowed"
  exit 1
fi

# -----------------------------------------------------------------------------
# One copy, optionally mutated, and its test
# -----------------------------------------------------------------------------
# Writes NAME/result as "RESULT<tab>SECONDS<tab>DETAIL". A wall-clock time-out
# is its own result, never a kill.
run_copy() {
  local name=$1 test=$2 file=$3 line=$4 old=$5 new=$6
  local work=$build/$name
  local start=$SECONDS
  local moved=""
  rm -rf "$work"
  mkdir -p "$work/src" "$work/build/test"
  ln -s "$build/ccache" "$work/build/test/ccache"

  (cd "$root" && git ls-files -z --cached --others --exclude-standard |
     xargs -0 cp --parents -t "$work/src" 2> /dev/null)
  if [ ! -f "$work/src/Makefile" ]; then
    printf 'error\t0\tcopy of the repository failed\n' > "$work/result"
    return
  fi

  if [ -n "$file" ]; then
    local current
    if [ ! -f "$work/src/$file" ]; then
      printf 'gone\t0\t%s no longer exists\n' "$file" > "$work/result"
      return
    fi
    # A line moved by edits above it is followed to the nearest line with the
    # same text, and a tie between two such lines counts as gone
    local -a text
    local index distance nearest="" best="" tie=0
    mapfile -t text < "$work/src/$file"
    for index in "${!text[@]}"; do
      current=${text[index]}
      current=${current%"${current##*[![:space:]]}"}
      [ "$current" = "$old" ] || continue
      distance=$((index + 1 - line))
      distance=${distance#-}
      if [ -z "$best" ] || [ "$distance" -lt "$best" ]; then
        best=$distance
        nearest=$((index + 1))
        tie=0
      elif [ "$distance" -eq "$best" ]; then
        tie=1
      fi
    done
    if [ -z "$nearest" ] || [ $tie -eq 1 ]; then
      printf 'gone\t0\tline %s of %s no longer holds the old text\n' "$line" "$file" \
        > "$work/result"
      return
    fi
    if [ "$nearest" -ne "$line" ]; then
      moved=" (line moved from $line to $nearest)"
      line=$nearest
    fi
    text[line - 1]=$new
    printf '%s\n' "${text[@]}" > "$work/src/$file"
  fi

  timeout "$limit" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$work/src" test TESTS="$test" BUILD="$work/build" JOBS=1 \
    TEST_BUILD_JOBS="$build_jobs" > "$work/make.log" 2>&1
  local rc=$?
  local seconds=$((SECONDS - start))
  local status build_status
  status=$(cat "$work/build/test/$test/status" 2> /dev/null || echo "")
  build_status=$(cat "$work/build/test/build"/*/status 2> /dev/null | head -n 1)

  if [ $rc -eq 124 ]; then
    printf 'time-out\t%s\tno result within %s s\n' "$seconds" "$limit" > "$work/result"
  elif [ -z "$status" ]; then
    printf 'error\t%s\tno test status, see %s\n' "$seconds" "$work/make.log" > "$work/result"
  elif [ "$build_status" != "PASS" ]; then
    printf 'no-build\t%s\t%s\n' "$seconds" "$build_status" > "$work/result"
  elif [ "$status" = "PASS" ]; then
    printf 'survived\t%s\ttest passed\n' "$seconds" > "$work/result"
  elif [[ $status == *"wall-clock time-out"* ]]; then
    printf 'time-out\t%s\t%s\n' "$seconds" "$status" > "$work/result"
  elif [[ $status == *"not a registered test"* ]]; then
    printf 'error\t%s\t%s\n' "$seconds" "$status" > "$work/result"
  else
    printf 'killed\t%s\t%s\n' "$seconds" "${status#FAIL }" > "$work/result"
  fi
  if [ -n "$moved" ] && [ -f "$work/result" ]; then
    sed -i "s|\$|$moved|" "$work/result"
  fi

  # Keep the logs and drop the copy and the objects
  rm -rf "$work/src" "$work/build/test/build"/*/obj
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

result_of() {
  cut -f"$2" "$build/$1/result" 2> /dev/null || { [ "$2" -eq 1 ] && echo "error"; }
}

# -----------------------------------------------------------------------------
# Baselines, one unmutated run per named test
# -----------------------------------------------------------------------------
# A kill counts only against a test that passes on the unmutated copy.
start=$SECONDS
declare -A baseline_ok
tests=$(for id in "${selected[@]}"; do echo "${row_test[$id]}"; done | sort -u)
if [ -z "$baseline_dir" ]; then
  for test in $tests; do
    throttle
    run_copy "baseline_$test" "$test" "" "" "" "" &
  done
  wait
  for test in $tests; do
    result=$(result_of "baseline_$test" 1)
    if [ "$result" = "survived" ]; then
      baseline_ok[$test]=1
      printf 'baseline %-22s passed in %s s\n' "$test" "$(result_of "baseline_$test" 2)"
    else
      printf 'baseline %-22s FAILED (%s: %s)\n' "$test" "$result" "$(result_of "baseline_$test" 3)"
    fi
  done
else
  for test in $tests; do
    status=$(cat "$baseline_dir/$test/status" 2> /dev/null || echo "FAIL no status in $baseline_dir")
    if [ "$status" = "PASS" ]; then
      baseline_ok[$test]=1
      printf 'baseline %-22s passed in %s\n' "$test" "$baseline_dir"
    else
      printf 'baseline %-22s FAILED in %s (%s)\n' "$test" "$baseline_dir" "${status#FAIL }"
    fi
  done
fi

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
for id in "${selected[@]}"; do
  rm -f "$build/$id/result"
  [ -n "${baseline_ok[${row_test[$id]}]:-}" ] || continue
  throttle
  run_copy "$id" "${row_test[$id]}" "${row_file[$id]}" "${row_line[$id]}" \
    "${row_old[$id]}" "${row_new[$id]}" &
done
wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
results=$build/results.tsv
printf 'id\tunit\ttest\tresult\tseconds\tdetail\n' > "$results"
declare -A count
failed=0
for id in "${selected[@]}"; do
  test=${row_test[$id]}
  if [ -z "${baseline_ok[$test]:-}" ]; then
    result="not-run"
    seconds=0
    detail="$test fails unmutated"
  else
    result=$(result_of "$id" 1)
    seconds=$(result_of "$id" 2)
    detail=$(result_of "$id" 3)
  fi
  if [ "$result" = "survived" ] && [ -n "${row_waiver[$id]}" ]; then
    result="waived"
    detail=${row_waiver[$id]}
  fi
  count[$result]=$((${count[$result]:-0} + 1))
  [ "$result" = "killed" ] || [ "$result" = "waived" ] || failed=1
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${row_unit[$id]}" "$test" "$result" "${seconds:-0}" \
    "$detail" >> "$results"
  printf '%-4s %-8s %-22s %-9s %5s s  %s\n' "$id" "${row_unit[$id]}" "$test" "$result" \
    "${seconds:-0}" "$detail"
done

echo "mutants: ${#selected[@]} rows, ${count[killed]:-0} killed, ${count[survived]:-0} survived," \
  "${count[waived]:-0} waived, ${count[no-build]:-0} no-build, ${count[gone]:-0} line gone," \
  "${count[time-out]:-0} time-out, ${count[not-run]:-0} not run, ${count[error]:-0} error" \
  "in $((SECONDS - start)) s"
exit $failed
