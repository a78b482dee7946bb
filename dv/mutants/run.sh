#!/usr/bin/env bash
# Mutation runs of dv/mutants/mutants.tsv, on one planted copy of rtl/ per build
set -u

cd "$(dirname "$0")/../.."
root=$(pwd)

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
scopes=${MUTANT_SCOPES:-dv/mutants/scopes.tsv}
own_copies=${MUTANT_OWN_COPIES:-dv/mutants/own_copy.tsv}
out=${MUTANT_DIR:-build/mutants}
mkdir -p "$out"
out=$(cd "$out" && pwd)
timeout_seconds=${MUTANT_TIMEOUT:-180}
build_jobs=${MUTANT_SIM_BUILD_JOBS:-1}
quick_tops=${MUTANT_QUICK_TOPS:-}
eqy_timeout=${MUTANT_EQY_TIMEOUT:-300}
eqy_jobs=${MUTANT_EQY_JOBS:-4}
proof_timeout=${MUTANT_PROOF_TIMEOUT:-900}
scope_timeout=${MUTANT_SCOPE_TIMEOUT:-2400}
max_waivers=2

row_of() {
  awk -F'\t' -v id="$1" '$1 == id' "$table"
}

field() {
  local row=$1
  local index=$2
  printf '%s\n' "$row" | awk -F'\t' -v i="$index" '{ print $i }'
}

# A copy holds its own rtl/ and links to everything else, so that the test
# definitions and file lists are used unchanged, against the copy.
prepare_tree() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir" && cp -r rtl "$dir/rtl" || return 1
  local entry
  for entry in * .[!.]*; do
    case "$entry" in
      rtl | build | .git | '.[!.]*') continue ;;
    esac
    ln -s "$root/$entry" "$dir/$entry"
  done
}

sim_make() {
  local dir=$1
  shift
  local quick=()
  [ -n "$quick_tops" ] && quick=(SIM_QUICK_TOPS="$quick_tops")
  # The goals that run beside this one reach us through the environment, and
  # with coverage among them a copy would build instrumented testbenches that
  # write their coverage where the row runs do not look.
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u CHECKS_TOGETHER \
    make -C "$dir" --no-print-directory BUILD=build SIM_TIMEOUT="$timeout_seconds" \
    SIM_BUILD_JOBS="$build_jobs" "${quick[@]}" "$@"
}

run_test() {
  local dir=$1
  local test=$2
  sim_make "$dir" "build/test/$test/result" > "$dir/make.log" 2>&1
}

# input files that the runs of the given tests read, relative to the copy
test_deps() {
  local dir=$1
  shift
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u CHECKS_TOGETHER make -C "$dir" --no-print-directory -s BUILD=build \
    --eval="print-deps: ; @echo \$(foreach test,$*,\$(test.\$(test).deps))" print-deps 2> /dev/null
}

# first line of a failed run that says why
failure_line() {
  local log=$1
  grep -m 1 -E '%Error|%Fatal|FAIL|[Aa]ssert|timeout|timed out' "$log" 2>/dev/null | cut -c 1-160
}

# outcome of a finished test run, one word and a detail
judge() {
  local dir=$1
  local test=$2
  local results=${3:-$dir/build/test}
  local sim=${4:-$dir/build/sim}
  local result="$results/$test/result"
  local log="$results/$test/log"
  local line
  if [ ! -s "$result" ]; then
    if out_of_space "$dir/make.log"; then
      echo "error no result from $test, the disk was full, see $dir/make.log"
    else
      echo "error no result from $test, see $dir/make.log"
    fi
    return
  fi
  line=$(head -n 1 "$result")
  case "$line" in
    PASS*) echo "passed $test" ;;
    *"not built"*)
      if out_of_space "$sim"/*/build.log; then
        echo "error $test was not built because the disk was full, see $sim"
      else
        echo "not-built $test, see $sim/$test/build.log"
      fi
      ;;
    *"timed out"*) echo "timed-out $test ran past $timeout_seconds s" ;;
    *) echo "failed $test: $(failure_line "$log")" ;;
  esac
}

out_of_space() {
  grep -q -s -i 'No space left on device' "$@"
}

# Prove the mutated module equal to the original one, with registers matched
# by name, so that a survivor can be closed as an equivalent mutant. Arrays
# are mapped to registers first because a constant written into a memory
# port (a reset loop) is otherwise left out of the comparison. The macro
# models stay black boxes, so their inputs are compared instead.
prove_equivalent() {
  local dir=$1
  local file=$2
  local test=$3
  local module
  module=$(basename "$file" .v)
  local list
  list=$(awk -v f="$file" '
    /^rtl\/.*\.v$/ { print }
    END { print f }' "$(test_file_list "$test")" | sort -u)
  local eqy_dir="$dir/eqy"
  mkdir -p "$eqy_dir"
  dir=$(cd "$dir" && pwd)
  local sources
  sources=$(printf '%s\n' $list | grep -v '^rtl/models/')
  local models
  models=$(printf '%s\n' $list | grep '^rtl/models/')
  {
    local side
    for side in gold gate; do
      local folder="$dir/$side"
      [ $side = gate ] && folder="$dir/rtl"
      echo "[$side]"
      echo "read_verilog -I$folder $(printf "$folder/%s " ${sources//rtl\//})"
      [ -n "$models" ] && echo "read_verilog -lib $(printf "$folder/%s " ${models//rtl\//})"
      echo "prep -top $module"
      echo "memory_map"
      echo
    done
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 5"
  } > "$eqy_dir/equiv.eqy"
  (cd "$eqy_dir" && timeout "$eqy_timeout" eqy -f -j "$eqy_jobs" -d work equiv.eqy > eqy.log 2>&1)
  local status=$?
  if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$eqy_dir/eqy.log"; then
    return 0
  fi
  return 1
}

# A changed reset value skips eqy and goes to this proof, because eqy was
# seen to pass one whose module output differs two cycles after reset. The
# miter proof runs both copies from a common reset, first on the mutated
# module and then on the unit under test, which is the last RTL file of the
# test's list, when that unit holds the mutated module. A testbench of several
# units (eb_satdecide_tb, eb_spy_tb) has one as its last file that holds none
# of the others.
prove_from_reset() {
  local dir=$1
  local file=$2
  local test=$3
  local list
  list=$(awk -v f="$file" '
    /^rtl\/.*\.v$/ { print }
    END { print f }' "$(test_file_list "$test")" | sort -u)
  local unit
  unit=$(grep '^rtl/.*\.v$' "$(test_file_list "$test")" | tail -n 1)
  local top
  mkdir -p "$dir/miter"
  for top in $(printf '%s\n' "$(basename "$file" .v)" "$(basename "${unit:-$file}" .v)" | uniq); do
    if timeout "$proof_timeout" python3 dv/mutants/prove_seq.py --gold "$dir/gold" --gate "$dir/rtl" \
      --top "$top" --require "$(basename "$file" .v)" --work "$dir/miter/$top" ${list//rtl\//} \
      > "$dir/miter/$top.log" 2>&1; then
      return 0
    fi
  done
  return 1
}

# A row of scopes.tsv names a top above the unit, its parameters and the
# modules kept whole, for a changed reset value that only the chip around the
# unit hides. Every other module under that top is cut, and registers without
# a reset start at zero in both copies.
scope_of() {
  [ -f "$scopes" ] || return 0
  awk -F'\t' -v id="$1" '$1 == id { print $2 "\t" $3 "\t" $4 }' "$scopes"
}

prove_in_scope() {
  local dir=$1
  local file=$2
  local id=$3
  local scope top params keep
  scope=$(scope_of "$id")
  top=$(printf '%s\n' "$scope" | cut -f 1)
  params=$(printf '%s\n' "$scope" | cut -f 2)
  keep=$(printf '%s\n' "$scope" | cut -f 3)
  local list
  list=$(grep '^rtl/.*\.v$' rtl/eb.f)
  local param_args=()
  local param
  for param in ${params//,/ }; do
    [ "$param" = - ] || param_args+=(--param "$param")
  done
  mkdir -p "$dir/miter"
  timeout "$scope_timeout" python3 dv/mutants/prove_seq.py --gold "$dir/gold" --gate "$dir/rtl" \
    --top "$top" "${param_args[@]}" --require "$(basename "$file" .v)" --keep "$keep" --zero-init \
    --work "$dir/miter/$top" ${list//rtl\//} > "$dir/miter/$top.log" 2>&1
}

# the .f list that the test's build reads
test_file_list() {
  local test=$1
  make --no-print-directory -s --eval="print-files: ; @echo \$(build.\$(test.$test.build).files)" \
    print-files 2>/dev/null | tr ' ' '\n' | grep '\.f$' | head -n 1
}

plant() {
  local dir=$1
  local file=$2
  local line=$3
  local old=$4
  local new=$5
  local target="$dir/$file"
  if [ ! -f "$target" ]; then
    echo "not-applicable $file is gone"
    return 1
  fi
  local at
  at=$(sed -n "${line}p" "$target")
  if [ "$at" != "$old" ]; then
    # An edit above the line moves it, so a unique exact match elsewhere still counts.
    local matches
    matches=$(grep -n -F -x -- "$old" "$target" | cut -d: -f1)
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
      echo "not-applicable line $line of $file is gone"
      return 1
    fi
    line=$matches
  fi
  NEW_TEXT=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$target" > "$target.mutant" && mv "$target.mutant" "$target"
  echo "$line"
}

# A copy's compiled model takes 150 to 250 MB and is of no use once its
# outcome is written; the logs stay for reading.
trim_build() {
  local dir=$1
  [ -d "$dir/build/sim" ] || return 0
  find "$dir/build/sim" -type f ! -name '*.log' -delete
}

# Verdict of a row from the outcome of its test run. A survivor is proved on
# DIR/gold and DIR/rtl, the original and the single changed line.
verdict() {
  local dir=$1
  local id=$2
  local result=$3
  local row file test operator
  row=$(row_of "$id")
  file=$(field "$row" 2)
  test=$(field "$row" 7)
  operator=$(field "$row" 8)
  local detail=${result#* }
  case "${result%% *}" in
    failed) echo "killed by $detail" ;;
    not-built) echo "not-applicable the mutant does not build: $detail" ;;
    timed-out) echo "timed-out $detail, which is no kill" ;;
    passed)
      if [ -n "$(waiver_of "$id")" ]; then
        echo "survived $test"
      elif [ -n "$(scope_of "$id")" ]; then
        if prove_in_scope "$dir" "$file" "$id"; then
          echo "equivalent, $test passes and a miter proof from reset on $(scope_of "$id" | cut -f 1) shows no output differs"
        else
          echo "survived $test, and the miter proof on $(scope_of "$id" | cut -f 1) does not show it equivalent, see $dir/miter"
        fi
      elif [ "$operator" != reset-value ] && prove_equivalent "$dir" "$file" "$test"; then
        echo "equivalent, $test passes and eqy proves the mutant equal to the original"
      elif prove_from_reset "$dir" "$file" "$test"; then
        echo "equivalent, $test passes and a miter proof from reset shows no output differs"
      else
        echo "survived $test, and neither eqy nor the miter proof shows it equivalent, see $dir/eqy and $dir/miter"
      fi
      ;;
    *) echo "$result" ;;
  esac
}

# A row on a copy of its own, with the whole testbench built for it
run_mutant() {
  local id=$1
  local dir="$out/$id"
  local row
  row=$(row_of "$id")
  mkdir -p "$dir"
  if [ -z "$row" ]; then
    echo "error no row $id in $table" > "$dir/outcome"
    return
  fi
  local file line old new test
  file=$(field "$row" 2)
  line=$(field "$row" 3)
  old=$(field "$row" 4)
  new=$(field "$row" 5)
  test=$(field "$row" 7)

  # A copy cut short by a full disk would make its line look gone.
  if ! { prepare_tree "$dir" && cp -r "$dir/rtl" "$dir/gold"; } 2> "$dir.copy.log"; then
    mkdir -p "$dir"
    echo "error the copy of rtl/ could not be made: $(head -n 1 "$dir.copy.log")" > "$dir/outcome"
    rm -f "$dir.copy.log"
    return
  fi
  rm -f "$dir.copy.log"
  local planted
  if ! planted=$(plant "$dir" "$file" "$line" "$old" "$new"); then
    echo "$planted" > "$dir/outcome"
    return
  fi
  local moved=""
  if [ "$planted" != "$line" ]; then
    moved=" (line moved to $planted)"
  fi

  run_test "$dir" "$test"
  echo "$(verdict "$dir" "$id" "$(judge "$dir" "$test")")$moved" > "$dir/outcome"
  trim_build "$dir"
}

run_baseline() {
  local test=$1
  local dir="$out/baseline/$test"
  mkdir -p "$dir"
  prepare_tree "$dir"
  run_test "$dir" "$test"
  judge "$dir" "$test" > "$dir/outcome"
  trim_build "$dir"
}

own_copy_of() {
  [ -f "$own_copies" ] || return 0
  awk -F'\t' -v id="$1" '$1 == id { print $2 }' "$own_copies"
}

# One copy of rtl/ per simulation build holds every row of that build that
# plant.py can put behind a select. The copy is built once, with the input
# files of its tests, and its status file then starts with "built", or with
# "error" or "failed" and the reason. A failed copy sends its rows to copies of
# their own, and an error (a full disk) is an error for every row.
build_shared() {
  local build=$1
  shift
  local dir="$out/shared/$build"
  rm -rf "$dir"
  mkdir -p "$out/shared"
  if ! prepare_tree "$dir" 2> "$out/shared/$build.copy.log"; then
    mkdir -p "$dir"
    echo "error the copy of rtl/ for $build could not be made: $(head -n 1 "$out/shared/$build.copy.log")" \
      > "$dir/status"
    return
  fi
  rm -f "$out/shared/$build.copy.log"
  : > "$dir/plant.tsv"

  local ids=()
  local tests=()
  local id reason
  for id in "$@"; do
    reason=$(own_copy_of "$id")
    if [ -n "$reason" ]; then
      printf '%s\town\t\t%s\n' "$id" "$reason" >> "$dir/plant.tsv"
    else
      ids+=("$id")
    fi
    tests+=("$(field "$(row_of "$id")" 7)")
  done
  if ! python3 dv/mutants/plant.py --table "$table" --rtl "$dir/rtl" --report "$dir/plant.part" \
    "${ids[@]}" > "$dir/plant.log" 2>&1; then
    if out_of_space "$dir/plant.log"; then
      echo "error plant.py ran out of disk space, see $dir/plant.log" > "$dir/status"
    else
      echo "failed plant.py stopped, see $dir/plant.log" > "$dir/status"
    fi
    return
  fi
  cat "$dir/plant.part" >> "$dir/plant.tsv"
  rm -f "$dir/plant.part"

  local deps=""
  local test
  for test in $(printf '%s\n' "${tests[@]}" | sort -u); do
    test_deps "$dir" "$test" > "$dir/deps.$test"
    deps="$deps $(cat "$dir/deps.$test")"
  done
  sim_make "$dir" "build/sim/$build/build.ok" $deps > "$dir/make.log" 2>&1
  local missing=""
  local file
  for file in "build/sim/$build/build.ok" $deps; do
    [ -e "$dir/$file" ] || missing="$missing $file"
  done
  if [ -z "$missing" ]; then
    # The runs need only the simulator, and the objects would hold 150 to 300 MB
    # of disk for every build until its last row is done.
    find "$dir/build/sim/$build" -type f ! -name sim ! -name build.ok ! -name cpu ! -name '*.log' -delete
    echo "built $build" > "$dir/status"
  elif out_of_space "$dir/make.log" "$dir/build/sim/$build/build.log"; then
    echo "error the build of $build ran out of disk space, see $dir/build/sim/$build/build.log" > "$dir/status"
  else
    echo "failed the planted copy of $build did not make$missing, see $dir/make.log" > "$dir/status"
  fi
}

# Run a test of the planted copy into DIR/test, with the select of ROW (0 for none)
run_shared() {
  local dir=$1
  local build=$2
  local test=$3
  local number=$4
  local shared="$out/shared/$build"
  local keep=()
  local file
  for file in "build/sim/$build/build.ok" $(cat "$shared/deps.$test" 2> /dev/null); do
    keep+=(-o "$file")
  done
  local select=()
  [ "$number" -gt 0 ] && select=(SIM_EXTRA_PLUSARGS="+EB_MUTANT_ROW=$number")
  sim_make "$shared" "${keep[@]}" SIM_RESULT_DIR="$dir/test" "${select[@]}" "$dir/test/$test/result" \
    > "$dir/make.log" 2>&1
}

# A row on the planted copy of its build. A row that plant.py left out, and
# every row of a copy that did not build for another reason than a full
# disk, goes to a copy of its own instead.
run_row() {
  local id=$1
  local build=$2
  local dir="$out/$id"
  local shared="$out/shared/$build"
  local row
  row=$(row_of "$id")
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ -z "$row" ]; then
    echo "error no row $id in $table" > "$dir/outcome"
    return
  fi
  local status placed
  status=$(head -n 1 "$shared/status" 2> /dev/null)
  placed=$(awk -F'\t' -v id="$id" '$1 == id' "$shared/plant.tsv" 2> /dev/null)
  case "${status%% *}" in
    built) ;;
    error)
      echo "error ${status#* }" > "$dir/outcome"
      return
      ;;
    *)
      run_mutant "$id"
      return
      ;;
  esac
  case "$(field "$placed" 2)" in
    shared) ;;
    not-applicable)
      echo "not-applicable $(field "$placed" 4)" > "$dir/outcome"
      return
      ;;
    *)
      run_mutant "$id"
      return
      ;;
  esac

  local file line old new test planted
  file=$(field "$row" 2)
  line=$(field "$row" 3)
  old=$(field "$row" 4)
  new=$(field "$row" 5)
  test=$(field "$row" 7)
  planted=$(field "$placed" 3)
  local moved=""
  if [ "$planted" != "$line" ]; then
    moved=" (line moved to $planted)"
  fi

  run_shared "$dir" "$build" "$test" $((10#${id#m}))
  local result
  result=$(judge "$dir" "$test" "$dir/test" "$shared/build/sim")
  # An unchanged rtl/ beside gold/ would prove any survivor equivalent, so the
  # proof folders must hold the planted line.
  if [ "${result%% *}" = passed ] &&
    ! { cp -r rtl "$dir/gold" && cp -r rtl "$dir/rtl" && plant "$dir" "$file" "$line" "$old" "$new" > /dev/null; }; then
    echo "error the proof copies of $id could not be made or planted$moved" > "$dir/outcome"
    return
  fi
  echo "$(verdict "$dir" "$id" "$result")$moved" > "$dir/outcome"
}

run_baseline_shared() {
  local test=$1
  local build=$2
  local dir="$out/baseline/$test"
  local shared="$out/shared/$build"
  local status
  status=$(head -n 1 "$shared/status" 2> /dev/null)
  case "${status%% *}" in
    built)
      rm -rf "$dir"
      mkdir -p "$dir"
      run_shared "$dir" "$build" "$test" 0
      judge "$dir" "$test" "$dir/test" "$shared/build/sim" > "$dir/outcome"
      ;;
    error)
      mkdir -p "$dir"
      echo "error ${status#* }" > "$dir/outcome"
      ;;
    *) run_baseline "$test" ;;
  esac
}

# Once every row of a build has its outcome, its copy goes, and the logs stay.
clean_shared() {
  local dir="$out/shared/$1"
  rm -rf "$dir/rtl"
  [ -d "$dir/build" ] && find "$dir/build" -type f ! -name '*.log' -delete
  return 0
}

waiver_of() {
  [ -f "$waivers" ] || return 0
  awk -F'\t' -v id="$1" '$1 == id { print $2 }' "$waivers"
}

summary() {
  local passed=0
  local failed=0
  local waived=0
  local id test outcome word verdict reason base
  if [ -f "$waivers" ]; then
    waived=$(awk -F'\t' '$1 ~ /^m[0-9]/' "$waivers" | wc -l)
  fi
  for id in $(awk -F'\t' '/^m[0-9]/ { print $1 }' "$table"); do
    test=$(field "$(row_of "$id")" 7)
    outcome=$(head -n 1 "$out/$id/outcome" 2>/dev/null)
    [ -n "$outcome" ] || outcome="error no outcome, the run did not finish"
    word=${outcome%% *}
    word=${word%,}
    base=$(head -n 1 "$out/baseline/$test/outcome" 2>/dev/null)
    verdict=FAIL
    case "$word" in
      killed | equivalent) verdict=PASS ;;
      survived)
        reason=$(waiver_of "$id")
        if [ -n "$reason" ] && [ "$waived" -le $max_waivers ]; then
          verdict=PASS
          outcome="$outcome (waived: $reason)"
        fi
        ;;
    esac
    # A kill means nothing when the test fails on the unchanged copy as well.
    if [ "${base%% *}" != passed ]; then
      verdict=FAIL
      outcome="$outcome (the test does not pass unchanged: ${base:-no baseline run})"
    fi
    if [ $verdict = PASS ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    printf '%s %s: %s\n' "$verdict" "$id" "$outcome"
  done
  if [ "$waived" -gt $max_waivers ]; then
    echo "mutants: $waived waivers in $waivers, and at most $max_waivers are allowed"
    failed=$((failed + 1))
  fi
  local started=${MUTANT_STARTED:-}
  local last
  last=$(find "$out" -maxdepth 3 -name outcome -printf '%T@\n' 2> /dev/null | sort -n | tail -n 1)
  if [ -n "$started" ] && [ -e "$started" ] && [ -n "$last" ]; then
    echo "mutants: last result $((${last%.*} - $(stat -c %Y "$started"))) s after the checks started"
  fi
  echo "mutants: CPU $(cat "$out"/m*/cpu 2> /dev/null | awk '{ total += $1 } END { printf "%.1f", total }') s in the rows and $(cat "$out"/baseline/*/cpu "$out"/shared/*/cpu 2> /dev/null | awk '{ total += $1 } END { printf "%.1f", total }') s in the unchanged copies"
  echo "mutants: $passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

case "${1:-}" in
  build)
    shift
    build_shared "$@"
    ;;
  row) run_row "$2" "$3" ;;
  mutant) run_mutant "$2" ;;
  baseline) run_baseline_shared "$2" "$3" ;;
  clean) clean_shared "$2" ;;
  summary) summary ;;
  *)
    echo "usage: run.sh build BUILD ID... | row ID BUILD | mutant ID | baseline TEST BUILD | clean BUILD | summary" >&2
    exit 2
    ;;
esac
