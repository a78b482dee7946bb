#!/usr/bin/env bash
# Layout of one synthesized block with laypnr under OpenROAD-flow-scripts,
# then the sign-off figures and the layout checks
set -u

name=""
top=""
netlist=""
config=""
signoff=""
check=""
dir=""
cores=4
laypnr=/usr/local/bin/laypnr

while [ $# -gt 0 ]; do
  case "$1" in
    --name) name=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --config) config=$2; shift 2 ;;
    --signoff) signoff=$2; shift 2 ;;
    --check) check=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --cores) cores=$2; shift 2 ;;
    --laypnr) laypnr=$2; shift 2 ;;
    *) echo "run_pnr.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ ! -s "$netlist" ]; then
  echo "run_pnr.sh: $netlist is missing"
  exit 1
fi
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "run_pnr.sh: FLOW_HOME does not hold OpenROAD-flow-scripts"
  exit 1
fi

for input in "$config" "$signoff" "$check"; do
  if [ ! -f "$input" ]; then
    echo "run_pnr.sh: $input is missing"
    exit 1
  fi
done
config=$(realpath "$config")
signoff=$(realpath "$signoff")
check=$(realpath "$check")
netlist=$(realpath "$netlist")

mkdir -p "$dir"
work=$(cd "$dir" && pwd -P)/flow
rm -rf "$work"
mkdir -p "$work"

# The flow is a make of its own, so the settings of the calling make must
# not reach it.
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

flow_args=(
  -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$config"
  WORK_HOME="$work"
  DESIGN_NAME="$top"
  FLOW_VARIANT="$name"
  SYNTH_NETLIST_FILES="$netlist"
  OPENROAD_EXE="$laypnr"
  NUM_CORES="$cores"
)

echo "layout of $top ($name) in $work"
(cd "$work" && make "${flow_args[@]}" finish) > "$work/flow.log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  grep -E '(ERROR|Error)' "$work/flow.log" | head -n 20
  echo "the flow stopped with $status, see $work/flow.log"
  exit 1
fi

(cd "$work" && make "${flow_args[@]}" SIGNOFF_DIR="$work/signoff" run \
  RUN_SCRIPT="$signoff") > "$work/signoff.log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  grep -E '(ERROR|Error)' "$work/signoff.log" | head -n 20
  echo "the sign-off script stopped with $status, see $work/signoff.log"
  exit 1
fi

python3 "$check" --flow "$work" --top "$top" --variant "$name" --out "$dir/summary.txt"
