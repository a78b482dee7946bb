#!/usr/bin/env bash
# Prove a gate netlist equal to the RTL with eqcheck
set -u

top=""
params=""
files=""
models=""
netlist=""
stages=""
libs=""
dir=""
wall=1800

while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --params) params=$2; shift 2 ;;
    --files) files=$2; shift 2 ;;
    --models) models=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --stages) stages=$2; shift 2 ;;
    --libs) libs=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --wall) wall=$2; shift 2 ;;
    *) echo "run_eqcheck.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

for input in "$netlist" "$files"; do
  if [ ! -s "$input" ]; then
    echo "run_eqcheck.sh: $input is missing"
    exit 1
  fi
done

# eqcheck wants its inputs one folder below its working folder, on a real
# path, so everything is copied into dir/in.
mkdir -p "$dir"
dir=$(cd "$dir" && pwd -P)
rm -rf "$dir/in" "$dir/job.yaml" "$dir/report.json" "$dir/eqcheck.log"
mkdir -p "$dir/in"
cp "$netlist" "$dir/in/net.v"

parameter_args=()
for parameter in $params; do
  parameter_args+=(-G "$parameter")
done
box_args=()
for model in $models; do
  box_args+=(--blackbox "$(basename "$model" .v)")
done

gatesyn ref --top "$top" --language 1364-2005 "${parameter_args[@]}" "${box_args[@]}" -o "$dir/in/ref.v" \
  --findings "$dir/in/findings.txt" -f "$files" $models > "$dir/ref.log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  grep -E '^(ERROR|Error)' "$dir/ref.log" | head -n 20
  echo "the reference could not be written, see $dir/ref.log"
  exit 1
fi

# The synthesis stages guide the search. They name the macros without
# declaring them, so each gets the declarations of the reference's boxes.
if [ -d "$stages" ]; then
  cp -r "$stages" "$dir/in/stages"
  if grep -q '^module' "$dir/in/ref.v.boxes"; then
    for stage in "$dir"/in/stages/*.v; do
      cat "$dir/in/ref.v.boxes" >> "$stage"
    done
  fi
fi

# An x of the RTL (a read past the end of an array, say) may take any value
# in the netlist. Without such findings every x must match.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$dir/in/findings.txt"; then
  golden_x=dont_care
  echo "the RTL holds values left open, so golden_x is dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$dir/in/findings.txt" | head -n 10
fi

quote_list() {
  local first=1
  printf '['
  for item in "$@"; do
    [ $first -eq 1 ] || printf ', '
    printf "'%s'" "$item"
    first=0
  done
  printf ']'
}

clock_line=""
if grep -q -E '^\s*input\s+clk\s*;' "$dir/in/net.v"; then
  clock_line="clock: ['clk']"
fi
hints_line=""
if [ -d "$dir/in/stages" ]; then
  hints_line="hints: ['in/stages']"
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  # shellcheck disable=SC2086
  echo "liberty_files: $(quote_list $libs)"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  [ -z "$clock_line" ] || echo "$clock_line"
  [ -z "$hints_line" ] || echo "$hints_line"
  echo "budget_wall_s: $wall"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$dir/job.yaml"

cd "$dir" || exit 1
eqcheck --config job.yaml
status=$?
echo "eqcheck exited with $status"
exit $status
