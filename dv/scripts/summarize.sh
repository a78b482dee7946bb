#!/usr/bin/env bash
# Count the recorded results of a set of checks
set -u

started=""
goal=""
cpu_also=""
count_cpu=1
while [ $# -gt 0 ]; do
  case "$1" in
    --started) started=$2; shift 2 ;;
    --goal) goal=$2; shift 2 ;;
    --cpu-also) cpu_also=$2; shift 2 ;;
    --no-cpu) count_cpu=0; shift ;;
    *) break ;;
  esac
done

label=$1
dir=$2
shift 2

prefix=""
if [ -n "$label" ]; then
  prefix="$label: "
fi
goal=${goal:-$label}

passed=0
failed=0
known=0
notes=()
last=0
cpu_files=()

# A check without a result has failed, and a known issue is reported without
# failing the set.
for name in "$@"; do
  result="$dir/$name/result"
  if [ -s "$result" ]; then
    line=$(head -n 1 "$result")
    written=$(stat -c %Y "$result")
    [ "$written" -gt "$last" ] && last=$written
  else
    line="FAIL $name: no result, the run did not finish"
  fi
  cpu_files+=("$dir/$name/cpu")
  case "$line" in
    PASS*) passed=$((passed + 1)) ;;
    XPASS*) passed=$((passed + 1)); notes+=("$line") ;;
    KNOWN*) known=$((known + 1)); notes+=("$line") ;;
    *) failed=$((failed + 1)); notes+=("$line") ;;
  esac
done

if [ ${#notes[@]} -gt 0 ]; then
  echo
  printf '%s\n' "${notes[@]}"
fi
if [ "$known" -gt 0 ]; then
  echo "${prefix}$known known issue(s) ran and failed as listed"
fi
# Goals given together run their checks side by side, so this is the time
# at which the goal's own checks were done.
if [ -n "$started" ] && [ -e "$started" ] && [ "$last" -gt 0 ]; then
  echo "$goal: last result $((last - $(stat -c %Y "$started"))) s after the checks started"
fi
# CPU seconds of the checks and of what they share (builds), from their cpu files
cpu_sum() {
  cat -- "$@" 2> /dev/null | awk '{ total += $1 } END { printf "%.1f\n", total }'
}
if [ $# -gt 0 ] && [ $count_cpu -eq 1 ]; then
  checks_cpu=$(cpu_sum "${cpu_files[@]}")
  if [ -n "$cpu_also" ]; then
    # shellcheck disable=SC2086
    shared_cpu=$(cpu_sum $cpu_also)
    echo "$goal: CPU $checks_cpu s in the checks and $shared_cpu s in their builds"
  else
    echo "$goal: CPU $checks_cpu s in the checks"
  fi
fi
if [ $# -eq 0 ]; then
  echo "${prefix}nothing to run"
  failed=1
fi
echo "${prefix}$passed passed, $failed failed"
[ "$failed" -eq 0 ]
