#!/usr/bin/env bash
# Test runner: run_tests.sh LIST BUILD_DIR [JOBS]
# Each line of LIST: name filelist top seed [+define+X=Y ...] [+plusarg ...]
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

run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4
  shift 4
  local log="$build/logs/$name.log"
  slot_take "$build"
  local start=$SECONDS
  timeout "$time_limit" "$sim" "$log" "$top_dir/$filelist" "$top" "$seed" "$@"
  local status=$?
  slot_give "$build"
  # Require the test's own PASS line, so a crash or silent stop never passes
  if [ $status -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    echo "PASS $name ($((SECONDS - start)) s)"
  else
    echo "FAIL $name (status $status, log $log)"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
}
export -f run_one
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
