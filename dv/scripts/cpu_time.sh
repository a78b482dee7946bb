#!/usr/bin/env bash
# Run a command and write the CPU seconds (user and system) that it took to FILE
set -u

if [ $# -lt 2 ]; then
  echo "usage: cpu_time.sh FILE COMMAND..." >&2
  exit 2
fi
out=$1
shift

"$@"
status=$?

# The second line of times holds the children, which are the command and
# every process it waited for. Run in a pipe, times would report a subshell,
# so it goes through a file. FILE is written last because the command may
# remove and remake its folder.
mkdir -p "$(dirname "$out")"
times > "$out.tmp"
awk 'NR == 2 {
  total = 0
  for (i = 1; i <= 2; i++) {
    split($i, part, "m")
    sub("s", "", part[2])
    total += part[1] * 60 + part[2]
  }
  printf "%.1f\n", total
}' "$out.tmp" > "$out" 2> /dev/null
rm -f "$out.tmp"

exit $status
