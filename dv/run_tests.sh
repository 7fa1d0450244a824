#!/usr/bin/env bash
# Test runner: run_tests.sh LIST BUILD_DIR [JOBS]
# Each line of LIST: name filelist top seed [+define+X=Y ...] [+plusarg ...] [expect_miss=TARGET]
set -u
list=$1
build=$2
jobs=${3:-$(nproc)}
top_dir=$(cd "$(dirname "$0")/.." && pwd)
sim=${SIM:?SIM must name the simulator wrapper}
time_limit=${TEST_TIME_LIMIT:-600}
mkdir -p "$build/logs"

# Share the job count of a parallel make
source "$top_dir/dv/job_slots.sh"
slot_reset "$build"

# Tell whether a run failed on one missed target and nothing else
# The simulation must end in error, not by the time limit, with the testbench's
# FAIL line counting exactly the errors that name the target, and the wrapper's
# closing count of error messages must be the same.
missed_alone() {
  local log=$1 status=$2 target=$3
  local misses counted reported
  [ -f "$log" ] || return 1
  [ "$status" -ne 0 ] && [ "$status" -ne 124 ] || return 1
  grep -q "^PASS" "$log" && return 1
  misses=$(grep -cF "target $target missed:" "$log")
  counted=$(sed -n 's/^FAIL .*: \([0-9][0-9]*\) errors$/\1/p' "$log" | tail -n 1)
  reported=$(sed -n 's/^simulator errors: \([0-9][0-9]*\)$/\1/p' "$log" | tail -n 1)
  [ "$misses" -gt 0 ] && [ "$counted" = "$misses" ] && [ "$reported" = "$misses" ]
}

run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4
  shift 4
  local log="$build/logs/$name.log"

  # Keep the expected miss out of the simulator's arguments
  local target="" args=()
  for word in "$@"; do
    case "$word" in
      expect_miss=*) target=${word#expect_miss=} ;;
      *) args+=("$word") ;;
    esac
  done

  slot_take "$build"
  local start=$SECONDS
  timeout "$time_limit" "$sim" "$log" "$top_dir/$filelist" "$top" "$seed" "${args[@]}"
  local status=$?
  slot_give "$build"

  # Judge a marked line by its missed target and any other by its own PASS line,
  # so a crash or silent stop never passes
  if [ -n "$target" ]; then
    if missed_alone "$log" "$status" "$target"; then
      echo "PASS $name ($((SECONDS - start)) s, failed on target $target as expected)"
    else
      echo "FAIL $name (status $status, expected to fail on target $target alone, log $log)"
      tail -n 20 "$log" | sed 's/^/    /'
    fi
  elif [ $status -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    echo "PASS $name ($((SECONDS - start)) s)"
  else
    echo "FAIL $name (status $status, log $log)"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
}
export -f run_one missed_alone
export top_dir sim build time_limit

# Run the list in parallel, keep the order of the report
grep -Ev '^[[:space:]]*(#|$)' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ >"$build/results.txt"
sort -k2 "$build/results.txt" | cat
passed=$(grep -c '^PASS' "$build/results.txt")
failed=0
known=0
while read -r line; do
  name=$(echo "$line" | awk '{print $2}')
  if [ -f "$top_dir/dv/known_failing.txt" ] &&
    grep -Eq "^$name([[:space:]]|$)" "$top_dir/dv/known_failing.txt"; then
    known=$((known + 1))
    echo "known issue, listed in doc/known_issues.rst: $name"
  else
    failed=$((failed + 1))
  fi
done < <(grep '^FAIL' "$build/results.txt")
echo "$known known failing tests"
echo "$passed passed, $failed failed"
[ "$passed" -gt 0 ] && [ "$failed" -eq 0 ]
