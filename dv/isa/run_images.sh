#!/usr/bin/env bash
# ISA agreement runner: run_images.sh LIST BUILD_DIR [JOBS]
# Each line of LIST: name seed [+plusarg ...]
set -u
list=$1
build=$2
jobs=${3:-$(nproc)}
top_dir=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build/logs" "$build/results"

# Fail at once when a tool is missing
for tool in riscv64-unknown-elf-gcc qemu-system-riscv64 python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL isa: $tool is not installed"
    exit 1
  fi
done

# Share the job count of a parallel make
source "$top_dir/dv/job_slots.sh"
slot_reset "$build"

run_one() {
  local name=$1 seed=$2
  shift 2
  local log="$build/logs/$name.log"
  local report="$build/results/$name.txt"
  slot_take "$build"
  local start=$SECONDS
  exec >"$report"
  "$top_dir/dv/isa/run_image.sh" "$name" "$seed" "$build" "$@" >"$log" 2>&1
  local status=$?
  slot_give "$build"
  if [ $status -eq 0 ] && grep -q "^PASS $name" "$log"; then
    echo "PASS $name ($(grep -h 'accesses,' "$log" | sed 's/^ *//') $((SECONDS - start)) s)"
  else
    echo "FAIL $name (status $status, log $log)"
    grep -E '^ *(differs|model|PTE|[0-9]+ accesses)|^FAIL' "$log" | head -n 12 | sed 's/^/    /'
  fi
}
export -f run_one
export top_dir build

# Run the images in parallel and report them in list order
names=$(grep -Ev '^[[:space:]]*(#|$)' "$list" | awk '{print $1}')
for name in $names; do rm -f "$build/results/$name.txt"; done
grep -Ev '^[[:space:]]*(#|$)' "$list" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
for name in $names; do
  if [ -f "$build/results/$name.txt" ]; then
    cat "$build/results/$name.txt"
  else
    echo "FAIL $name (no result)"
  fi
done >"$build/results.txt"
cat "$build/results.txt"
passed=$(grep -c '^PASS' "$build/results.txt")
failed=0
known=0
while read -r line; do
  name=$(echo "$line" | awk '{print $2}')
  if grep -Eq "^$name([[:space:]]|$)" "$top_dir/dv/known_failing.txt"; then
    known=$((known + 1))
    echo "known issue, listed in doc/known_issues.rst: $name"
  else
    failed=$((failed + 1))
  fi
done < <(grep '^FAIL' "$build/results.txt")
echo "$known known failing images"
echo "$passed passed, $failed failed"
[ "$passed" -gt 0 ] && [ "$failed" -eq 0 ]
