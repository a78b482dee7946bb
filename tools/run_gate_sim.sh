#!/usr/bin/env bash
# Reset run of a gate netlist in Poppy, from unknown values, with the kit's
# cell models and the project's macro models
set -u

top=""
netlist=""
cells=""
models=""
dir=""
seed=1

while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --cells) cells=$2; shift 2 ;;
    --models) models=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    *) echo "run_gate_sim.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ ! -s "$netlist" ]; then
  echo "run_gate_sim.sh: $netlist is missing"
  exit 1
fi

mkdir -p "$dir"
python3 dv/gate/make_harness.py --netlist "$netlist" --top "$top" -o "$dir/eb_gate_dut.svh" || exit 1

cell_args=()
for file in $cells; do
  cell_args+=(-v "$file")
done

poppy sim --timescale 1ns/1ps -nospecify +incdir+"$dir" dv/gate/eb_gate_tb.sv "$netlist" \
  "${cell_args[@]}" $models --top eb_gate_tb --seed "$seed"
