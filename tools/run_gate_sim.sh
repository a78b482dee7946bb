#!/usr/bin/env bash
# A gate netlist in Poppy, from unknown values, with the kit's cell models and
# the project's macro models: the reset run of eb_gate_tb, or with --testbench
# a top-level testbench that takes a wrapper of the netlist for the RTL top
set -u

top=""
netlist=""
cells=""
models=""
dir=""
seed=1
testbench=""
files=""
wrapper=""
params=""

while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --cells) cells=$2; shift 2 ;;
    --models) models=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --testbench) testbench=$2; shift 2 ;;
    --files) files=$2; shift 2 ;;
    --wrapper) wrapper=$2; shift 2 ;;
    --params) params=$2; shift 2 ;;
    *) echo "run_gate_sim.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ ! -s "$netlist" ]; then
  echo "run_gate_sim.sh: $netlist is missing"
  exit 1
fi
if [ -n "$testbench" ] && { [ -z "$files" ] || [ -z "$wrapper" ]; }; then
  echo "run_gate_sim.sh: --testbench needs --files and --wrapper" >&2
  exit 2
fi

mkdir -p "$dir"

cell_args=()
for file in $cells; do
  cell_args+=(-v "$file")
done

if [ -z "$testbench" ]; then
  python3 dv/gate/make_harness.py --netlist "$netlist" --top "$top" -o "$dir/eb_gate_dut.svh" || exit 1
  exec poppy sim --timescale 1ns/1ps -nospecify +incdir+"$dir" dv/gate/eb_gate_tb.sv "$netlist" \
    "${cell_args[@]}" $models --top eb_gate_tb --seed "$seed"
fi

# The build's parameters go to the testbench, and the wrapper stops the run
# if they differ from those of the netlist.
harness_args=()
param_args=()
for parameter in $params; do
  harness_args+=(--param "$parameter")
  param_args+=(-G "$parameter")
done
python3 dv/gate/make_harness.py --netlist "$netlist" --top "$top" --wrapper "$wrapper" \
  "${harness_args[@]}" -o "$dir/$wrapper.sv" || exit 1

exec poppy sim --timescale 1ns/1ps -nospecify $files "$dir/$wrapper.sv" "$netlist" \
  "${cell_args[@]}" $models --top "$testbench" "${param_args[@]}" --seed "$seed"
