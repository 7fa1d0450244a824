#!/usr/bin/env bash
# Gate-level simulation of one test on a netlist
# gls_run.sh LOG FILELIST NETLIST CELL_DIR TOP SEED [+define+NAME=VALUE ...] [+PLUSARG ...]
set -u
log=$1
file_list=$2
netlist=$3
cell_dir=$4
top=$5
seed=$6
shift 6
here=$(cd "$(dirname "$0")" && pwd)

if [ ! -s "$netlist" ]; then
  echo "gls: no netlist at $netlist"
  exit 1
fi
cells=("$cell_dir"/asap7sc7p5t_*_RVT_*.v "$cell_dir/empty.v")
for cell in "${cells[@]}"; do
  if [ ! -s "$cell" ]; then
    echo "gls: no cell model $cell"
    exit 1
  fi
done

# Compile the cells as a library with timing off, so that every flop starts
# unknown and only the reset makes it known
mkdir -p "$(dirname "$log")"
gate_list=${log%.log}.f
{
  echo "-f $file_list"
  echo "-nospecify"
  for cell in "${cells[@]}"; do echo "-v $cell"; done
  echo "$netlist"
} >"$gate_list"
echo "gls: $top on $netlist, log in $log"
start=$(date +%s)
"$here/sim_run.sh" "$log" "$gate_list" "$top" "$seed" "$@"
status=$?
echo "gls: ended with status $status after $(($(date +%s) - start)) s"
exit $status
