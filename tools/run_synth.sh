#!/usr/bin/env bash
# One synthesis run with gatesyn, then its summary and verdict
set -u

name=""
top=""
params=""
files=""
sdc=""
out=""
period=""
libs=""
models=""
threads=1

while [ $# -gt 0 ]; do
  case "$1" in
    --name) name=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --params) params=$2; shift 2 ;;
    --files) files=$2; shift 2 ;;
    --sdc) sdc=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --period) period=$2; shift 2 ;;
    --libs) libs=$2; shift 2 ;;
    --models) models=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    *) echo "run_synth.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

tools_dir=$(dirname "$0")
mkdir -p "$out"
rm -f "$out"/netlist.v "$out"/summary.txt
rm -rf "$out"/stages

gatesyn "$tools_dir/synth.tcl" top="$top" out="$out" files="$files" sdc="$sdc" \
  libs="$libs" params="$params" models="$models" threads="$threads" \
  > "$out/gatesyn.log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  grep -E '^(ERROR|Error)' "$out/gatesyn.log" | head -n 20
  echo "gatesyn exited with $status, see $out/gatesyn.log"
  exit 1
fi

python3 "$tools_dir/synth_summary.py" --dir "$out" --name "$name" --top "$top" \
  --params "$params" --period "$period"
