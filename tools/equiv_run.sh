#!/usr/bin/env bash
# Equivalence of one netlist against its RTL
# equiv_run.sh UNIT NETLIST WORK_DIR FILE_LIST [HINTS_DIR ...]
set -u
unit=$1
netlist=$2
work=$3
file_list=$4
shift 4
hints=("$@")
budget=${EQUIV_BUDGET:-1800}
threads=${EQUIV_THREADS:-2}
clocks=${EQUIV_CLOCKS:-clk_i}
macros=${EQUIV_MACROS:-fakeram7_128x64}
# Reset held at the start, as NAME=VALUE words, and the checker's memory limit in GB
resets=${EQUIV_RESET:-}
reset_cycles=${EQUIV_RESET_CYCLES:-2}
rss_gb=${EQUIV_RSS_GB:-}
# What registers that the reset leaves unset may power up as
unset_registers=${EQUIV_UNSET_REGISTERS:-}
# Physical cells of the layout carry no logic and have no timing library
ignored=${EQUIV_IGNORED_CELLS:-TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R}

echo "equiv: $unit against $netlist"
if [ ! -s "$netlist" ]; then
  echo "equiv: FAIL $unit: no netlist at $netlist"
  exit 1
fi
for hint in "${hints[@]}"; do
  if [ ! -e "$hint" ]; then
    echo "equiv: FAIL $unit: no hints at $hint"
    exit 1
  fi
done

# Lay out a real folder with the inputs one level below, since the checker
# refuses symbolic links on its paths and inputs in its working folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd -P "$work" && pwd)
cp "$netlist" "$work/in/net.v"
instances=$(grep -E '^ *[A-Za-z_][A-Za-z0-9_]* +[^ ]+ *\(' "$work/in/net.v" | grep -c -v -E '^ *(module|assign) ')
echo "equiv: $unit netlist sha256 $(sha256sum "$work/in/net.v" | cut -c1-16), $instances instances"
hint_paths=()
index=0
for hint in "${hints[@]}"; do
  cp -rL "$hint" "$work/in/hints$index"
  hint_paths+=("'in/hints$index'")
  index=$((index + 1))
done
start=$(date +%s)

# Write the reference from the RTL
lib_args=()
lib_list=()
for lib in $EQUIV_LIBS; do
  lib_args+=(--lib "$lib")
  lib_list+=("'$lib'")
done
box_args=()
for macro in $macros; do box_args+=(--blackbox "$macro"); done
define_args=()
for define in ${EQUIV_DEFINES:-}; do define_args+=(-D "$define"); done
root=$(cd "$(dirname "$file_list")/.." && pwd)
if ! (cd "$root" && gatesyn ref --top "$unit" "${lib_args[@]}" "${box_args[@]}" "${define_args[@]}" \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" -I rtl -f "$file_list") \
  >"$work/ref.log" 2>&1; then
  echo "equiv: FAIL $unit: the reference was not written"
  grep -E '^(ERROR|Error)' "$work/ref.log" | head -10
  exit 1
fi
if grep -q '^stop' "$work/in/findings.txt"; then
  echo "equiv: FAIL $unit: the reference stopped"
  grep '^stop' "$work/in/findings.txt" | head -10
  exit 1
fi
findings=$(grep -v -E '^(wire|file|module|memory|box) ' "$work/in/findings.txt" | awk '{print $1}' |
  sort | uniq -c | tr -s ' \n' ' ')
echo "equiv: $unit reference findings: ${findings:-none}"

# Take the keys that the hints ask for
needs=()
for index in "${!hints[@]}"; do
  lec="$work/in/hints$index/hints.lec"
  [ -f "$lec" ] || continue
  while IFS= read -r key; do
    case $key in
      "clock_gates: as_enables") ;;
      *) needs+=("$key") ;;
    esac
  done < <(sed -n 's/^# the job needs //p' "$lec")
done
[ ${#needs[@]} -gt 0 ] && echo "equiv: $unit hints ask for: ${needs[*]}"

# Write the job
join() {
  local IFS=,
  echo "$*"
}
clock_list=()
for clock in $clocks; do clock_list+=("'$clock'"); done
ignored_list=()
for cell in $ignored; do
  grep -q "^ *$cell " "$work/in/net.v" && ignored_list+=("'$cell'")
done
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(join "${lib_list[@]}")]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [$(join "${clock_list[@]}")]"
  [ ${#ignored_list[@]} -gt 0 ] && echo "ignored_cells: [$(join "${ignored_list[@]}")]"
  echo "clock_gates: as_enables"
  if [ -n "$resets" ]; then
    reset_list=()
    for reset in $resets; do reset_list+=("${reset%%=*}: ${reset#*=}"); done
    echo "reset: {$(join "${reset_list[@]}")}"
    echo "reset_cycles: $reset_cycles"
  fi
  [ -n "$unset_registers" ] && echo "unset_registers: $unset_registers"
  [ -n "$rss_gb" ] && echo "budget_rss_gb: $rss_gb"
  for key in "${needs[@]}"; do echo "$key"; done
  [ ${#hint_paths[@]} -gt 0 ] && echo "hints: [$(join "${hint_paths[@]}")]"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'check.log'"
} >"$work/job.yaml"

# Run the check; only a proof of equivalence passes
(cd "$work" && timeout --signal=TERM $((budget + 300)) eqcheck --config job.yaml) \
  >"$work/run.log" 2>&1
status=$?
verdict=$(grep -o 'Verdict: .*' "$work/run.log" | tail -1)
elapsed=$(($(date +%s) - start))
if [ $status -eq 0 ] && [[ $verdict == "Verdict: EQUIVALENT (exit 0)"* ]]; then
  echo "equiv: PASS $unit in $elapsed s"
  echo "equiv: $verdict"
  [ -n "$resets" ] && echo "equiv: $unit compared from a reset of $resets held for $reset_cycles cycles"
  exit 0
fi
case $status in
  1) reason="not equivalent" ;;
  2) reason="no answer" ;;
  3) reason="netlist refused" ;;
  4) reason="job, library or reference refused" ;;
  124) reason="stopped at the time limit" ;;
  *) reason="checker could not run" ;;
esac
echo "equiv: FAIL $unit in $elapsed s: $reason (status $status)"
[ -n "$verdict" ] && echo "equiv: ${verdict:0:400}"
grep -E 'diagnosis|differs|suspect' "$work/run.log" | head -8
[ $status -eq 0 ] && exit 1
exit $status
