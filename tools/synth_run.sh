#!/usr/bin/env bash
# Synthesis of one design unit
set -u
top=$1
out_dir=$2
sdc=$3
file_list=$4
mode=$5
shift 5
here=$(cd "$(dirname "$0")" && pwd)

rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/synth.log
echo "synth: $mode $top into $out_dir"
start=$(date +%s)

# Run under a time limit; a run that is cut off has failed
timeout --signal=TERM "${SYNTH_TIMEOUT:-3600}" \
  gatesyn --run-record "$out_dir/run.json" "$here/synth.tcl" "$top" "$out_dir" "$sdc" "$file_list" \
  "${SYNTH_THREADS:-4}" "$mode" "$@" >"$log" 2>&1
status=$?
echo "synth: $top ended with status $status after $(($(date +%s) - start)) s"

# Require a run record that agrees with the status. The run record passes a
# netlist that misses the clock, so the summary judges the slack.
if [ $status -eq 0 ]; then
  if ! grep -q '"exit_code": *0' "$out_dir/run.json" 2>/dev/null; then
    echo "synth: $top run record missing or not a pass"
    status=1
  fi
fi
if [ $status -eq 124 ]; then
  echo "synth: $top stopped at the time limit of ${SYNTH_TIMEOUT:-3600} s"
fi
if [ $status -ne 0 ]; then
  grep -E '^(ERROR|Warning)' "$log" | head -20
fi
exit $status
