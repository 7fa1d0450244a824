#!/usr/bin/env bash
# Simulator wrapper: sim_run.sh LOG FILELIST TOP SEED [+define+X=Y | +random_start=MODULE[,MODULE]:N | +plusarg ...]
# SIM_BUILD_ONLY=1 compiles and elaborates without running
set -u
log=$1
filelist=$2
top=$3
seed=$4
shift 4
defines=()
plusargs=()
start=()
for word in "$@"; do
  case "$word" in
    +define+*) defines+=("$word") ;;
    +random_start=*:*)
      # Start every flop of the named modules and their subtrees from a random value, seed N
      spec=${word#+random_start=}
      start=(--two-state=random:"${spec##*:}")
      IFS=, read -r -a modules <<<"${spec%%:*}"
      for module in "${modules[@]}"; do start+=(--two-state-module "$module"); done
      ;;
    *) plusargs+=("$word") ;;
  esac
done
mkdir -p "$(dirname "$log")"
build_only=()
[ "${SIM_BUILD_ONLY:-0}" = 1 ] && build_only=(--lint-only)
poppy sim "${build_only[@]}" -f "$filelist" --top "$top" --seed "$seed" --timescale 1ns/1ps \
  "${start[@]}" "${defines[@]}" "${plusargs[@]}" >"$log" 2>&1
status=$?
# Count a reported error even where the exit status missed it
if [ $status -eq 0 ] && grep -Eq '^ERROR:' "$log"; then
  status=1
fi

# Close the log with the count of error messages, for lines that must miss a target
echo "simulator errors: $(grep -c '^ERROR:' "$log")" >>"$log"
exit $status
