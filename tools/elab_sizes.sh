#!/usr/bin/env bash
# Elaboration of the top at every tested core and slice count
# elab_sizes.sh OUT_DIR MACRO_LIST RTL_LIST TOP_SOURCES...
# Fails where the reader warns that an array read can pass the end of the array
# (SV-276), which simulation answers with x and a netlist with any value.
set -u
out_dir=$1
macro_list=$2
rtl_list=$3
shift 3
mkdir -p "$out_dir"
macros=()
while read -r model; do
  [ -n "$model" ] || continue
  macros+=(--ours "$model" --blackbox "$(basename "$model" .sv)")
done <"$macro_list"

status=0
for cores in 1 2 3 4 5 6 7 8; do
  for slices in 1 2 4; do
    log=$out_dir/c${cores}s${slices}.log
    gatesyn lint --top alp_gls_top --rules chip --no-latches "${macros[@]}" \
      -DALP_CORES=$cores -DALP_SLICES=$slices -f "$rtl_list" "$@" >"$log" 2>&1
    result=$?
    past_end=$(grep -c 'SV-276' "$log")
    if [ $result -ne 0 ] || [ "$past_end" -ne 0 ]; then
      echo "elab: FAIL NumCores $cores, NumSlices $slices (status $result, $past_end reads past an end)"
      grep -E '^(ERROR|Warning: \[SV-276\])' "$log" | head -5
      status=1
    else
      echo "elab: NumCores $cores, NumSlices $slices, no read past an end"
    fi
  done
done
exit $status
