#!/usr/bin/env bash
# Run one check under a time limit and record its outcome in DIR/result
set -u

name=""
dir=""
timeout_seconds=600
needs=""
pass_line=0
expect_failure=""
known_issue=""

while [ $# -gt 0 ]; do
  case "$1" in
    --name) name=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --needs) needs=$2; shift 2 ;;
    --pass-line) pass_line=1; shift ;;
    --expect-failure) expect_failure=$2; shift 2 ;;
    --known-issue) known_issue=$2; shift 2 ;;
    --) shift; break ;;
    *) echo "run_check.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ -z "$name" ] || [ -z "$dir" ] || [ $# -eq 0 ]; then
  echo "run_check.sh: --name, --dir and a command are required" >&2
  exit 2
fi

mkdir -p "$dir"
log="$dir/log"
result="$dir/result"
cpu="$dir/cpu"
rm -f "$result" "$cpu"

record() {
  local status=$1
  local detail=$2
  if [ -s "$cpu" ]; then
    detail="$detail, CPU $(cat "$cpu") s"
  fi
  if [ -n "$known_issue" ]; then
    if [ "$status" = FAIL ]; then
      status=KNOWN
      detail="$detail (known issue: $known_issue)"
    else
      status=XPASS
      detail="$detail, but it is listed as a known issue"
    fi
  fi
  echo "$status $name: $detail" > "$result"
  echo "$status $name: $detail"
  if [ "$status" != PASS ] && [ -s "$log" ]; then
    tail -n 15 "$log" | sed 's/^/    /'
  fi
}

if [ -n "$needs" ] && [ ! -e "$needs" ]; then
  : > "$log"
  record FAIL "not built, see $(dirname "$needs")/build.log"
  exit 0
fi

start=$(date +%s)
"$(dirname "$0")/cpu_time.sh" "$cpu" timeout --kill-after=10 "$timeout_seconds" "$@" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  record FAIL "timed out after $timeout_seconds s, see $log"
elif [ -n "$expect_failure" ]; then
  # A planted fault must make the run fail, and for the expected reason.
  if [ $status -ne 0 ] && grep -E -q -- "$expect_failure" "$log"; then
    record PASS "failed as intended in $seconds s"
  elif [ $status -eq 0 ]; then
    record FAIL "was meant to fail but exited 0, see $log"
  else
    record FAIL "failed without matching '$expect_failure', see $log"
  fi
elif [ $status -ne 0 ]; then
  record FAIL "exit status $status, see $log"
elif [ $pass_line -eq 1 ] && ! grep -q '^PASS ' "$log"; then
  # A testbench that stops early without an error still fails here.
  record FAIL "no PASS line, see $log"
else
  record PASS "$seconds s"
fi
exit 0
