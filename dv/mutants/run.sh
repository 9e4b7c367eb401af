#!/usr/bin/env bash
# usage: [BUILD=dir] [JOBS=n] [BUILD_JOBS=n] [TIMEOUT=s] [EQY_TIMEOUT=s] [KEEP=1] dv/mutants/run.sh [id ...]
#
# Each mutant's copy and objects are removed once its result is written, and
# the unmutated objects at the end, so that a run holds at most one build per
# job on disk; its logs and result stay. KEEP=1 keeps everything.
#
# Every row of the table is a deliberate bug. It is applied to a private copy of
# the RTL under $BUILD and never to the design itself.
set -uo pipefail
self=$(realpath "$0")
cd "$(dirname "$self")/../.."

table=$(realpath -m "${TABLE:-dv/mutants/mutants.tsv}")
build=$(realpath -m "${BUILD:-build/mutants}")
jobs=${JOBS:-$(nproc)}
limit=${TIMEOUT:-600}
# the pdr proofs take up to six minutes alone and longer beside a busy CI run
eqy_limit=${EQY_TIMEOUT:-1800}
base=$build/base
snapshot=$base/src

# Same simulator options and run arguments as the test target of the Makefile.
# The C++ is compiled at -O1, because every run is short and the compile of
# the one changed file is most of the time a mutant takes.
verilate() {
  verilator --cc --exe --main --timing --assert -Wno-fatal -fno-dfg \
    --x-assign unique --x-initial unique "$@"
}
compile() {
  make -s -C "$1" -f "V$2.mk" -j "$3" OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1
}
sim_args=(+SEED=1 +verilator+seed+1 +verilator+rand+reset+2)

declare -A params=(
  [top/min]="NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8"
  [top/default]="NUM_FAULTS=256 NUM_PAIRS=8 LOG_DEPTH=32"
  [top/max]="NUM_FAULTS=512 NUM_PAIRS=8 LOG_DEPTH=64"
  [rollback/min]="NUM_PAIRS=1"
  [rollback/default]="NUM_PAIRS=8"
  [log/min]="NUM_FAULTS=16 LOG_DEPTH=8"
  [log/default]="NUM_FAULTS=256 LOG_DEPTH=32"
  [log/max]="NUM_FAULTS=512 LOG_DEPTH=64"
  [lsc/min]="LAG=1 STATE_WORDS=16 MISC_W=8 IN_W=1 STORE_DEPTH=4 MAX_READS=1"
  [lsc/default]="LAG=2"
  [lsc/max]="LAG=4 STATE_WORDS=64 MISC_W=128 IN_W=32 STORE_DEPTH=16 MAX_READS=8"
  [lsc_bus/min]="STORE_DEPTH=4 MAX_READS=1 LAG=1 RETIRE_DIST=2"
  [lsc_bus/default]="STORE_DEPTH=8 MAX_READS=4 LAG=2 RETIRE_DIST=2"
  [lsc_bus/max]="STORE_DEPTH=16 MAX_READS=8 LAG=4 RETIRE_DIST=2"
  [lbist/min]="NUM_CHAINS=8 CHAIN_LEN_W=6 PATTERN_W=8"
  [lbist/default]="NUM_CHAINS=32 CHAIN_LEN_W=10 PATTERN_W=20"
  [lbist/max]="NUM_CHAINS=64 CHAIN_LEN_W=12 PATTERN_W=24"
  [lbist_data/min]="NUM_CHAINS=8 CHAIN_LEN_W=6 PATTERN_W=8"
  [lbist_data/default]="NUM_CHAINS=32 CHAIN_LEN_W=10 PATTERN_W=20"
  [lbist_data/max]="NUM_CHAINS=64 CHAIN_LEN_W=12 PATTERN_W=24"
)

# benches whose tests are named, one per run
named() { [ "$1" = top ] || [ "$1" = lsc ] || [ "$1" = lbist ]; }

row() { awk -F '\t' -v id="$1" '$1 == id' "$table"; }

# line numbers in a file whose trimmed text is exactly $2
lines_reading() {
  OLD=$2 awk '{ t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t\r]+$/, "", t) } t == ENVIRON["OLD"] { print FNR }' \
    "$1" 2> /dev/null
}

split_test() {
  bench=${1%%/*}
  local rest=${1#*/}
  config=${rest%%/*}
  name=${rest#*/}
  [ "$name" = "$rest" ] && name=
}

top_of() {
  case $1 in
    top) echo jf_tb_top ;;
    lsc) echo jf_lsc_tb_top ;;
    lbist) echo jf_lbist_tb_top ;;
    *) echo "jf_${1}_tb" ;;
  esac
}

sources_of() {
  case $1 in
    top) echo -F dv/tb/tb.f -F rtl/jf_fcu.f -F dv/checkers/checkers.f dv/models/fakeregfile_64x64.v ;;
    lsc) echo -F dv/lsc/tb/tb.f -F rtl/jf_lsc.f -F dv/lsc/checkers/checkers.f ;;
    lsc_bus) echo -F dv/lsc/unit/bus/tb.f ;;
    lbist) echo -F dv/lbist/tb/tb.f -F rtl/jf_lbist.f -F dv/lbist/checkers/checkers.f ;;
    lbist_data) echo -F dv/lbist/unit/data/tb.f ;;
    *) echo -F "dv/unit/$1/tb.f" ;;
  esac
}

# build in $1 (holding rtl and dv) for bench $2 and build $3
build_in() {
  local dir=$1 top
  top=$(top_of "$2")
  local -a gparams=()
  for param in ${params[$2/$3]}; do gparams+=("-G$param"); done
  # shellcheck disable=SC2046
  (cd "$dir" && verilate --top-module "$top" -Mdir obj $(sources_of "$2") "${gparams[@]}")
}

# run a built bench in $1, named test $3 on the top bench, and judge the log
run_in() {
  local dir=$1 bench=$2 name=$3 log=$4 top rc=0
  top=$(top_of "$bench")
  (cd "$dir" && timeout "$limit" "obj/V$top" ${name:++TEST=$name} "${sim_args[@]}") > "$log" 2>&1 || rc=$?
  if [ $rc -eq 0 ] && { { named "$bench" && grep -q -x "PASS $name" "$log"; } ||
    { ! named "$bench" && grep -q -E "^$top: [1-9][0-9]* passed, 0 failed$" "$log"; }; }; then
    echo PASS
  elif [ $rc -eq 124 ]; then
    echo TIMEOUT
  elif grep -q -E "^FAIL |%Error|%Fatal|Assertion failed|watchdog|[1-9][0-9]* failed$" "$log"; then
    echo FAIL
  else
    echo "NO-VERDICT exit $rc"
  fi
}

# unmutated build of one bench and build, and its verdict on every test named
baseline() {
  local key=$1 bench config name dir=$base/${1/\//-}
  split_test "$key/x"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$snapshot/rtl" "$snapshot/dv" "$dir/"
  if ! { build_in "$dir" "$bench" "$config" && compile "$dir/obj" "$(top_of "$bench")" "$BUILD_JOBS"; } \
    > "$dir/build.log" 2>&1; then
    echo "baseline $key: build failed, see $dir/build.log"
    return
  fi
  awk -F '\t' -v key="$key" '$1 ~ /^[0-9]+$/ && (index($8, key "/") == 1 || $8 == key) { print $8 }' "$table" |
    sort -u | while read -r test; do
      split_test "$test"
      verdict=$(run_in "$dir" "$bench" "$name" "$dir/${name:-$bench}.log")
      echo "$verdict" > "$dir/${name:-$bench}.verdict"
      echo "baseline $test: $verdict"
    done
}

# one mutant: copy, change one line, build, run, judge
one() {
  local id unit file line class old new test
  IFS=$'\t' read -r id unit file line class old new test <<< "$(row "$1")"
  local dir=$build/$id bench config name

  rm -rf "$dir"
  mkdir -p "$dir"
  report() {
    echo "$1 $id $file:$line $test${2:+ ($2)}" | tee "$dir/result"
  }

  if [[ $test == waived:* ]]; then
    if [[ $test =~ ^waived:\ *[^\ ] ]]; then
      report WAIVED
    else
      report NO-TEST "a waiver needs its reason"
    fi
    return
  fi
  split_test "$test"
  if [ "$bench" != eqy ] && { [ -z "${params[$bench/$config]:-}" ] || { named "$bench" && [ -z "$name" ]; }; }; then
    report NO-TEST "no test named"
    return
  fi

  cp -r "$snapshot/rtl" "$snapshot/dv" "$dir/"
  if ! OLD=$old NEW=$new awk -v n="$line" '
      FNR == n {
        text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t\r]+$/, "", text)
        if (text != ENVIRON["OLD"]) exit 1
        match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; found = 1
      }
      { print }
      END { exit !found }' "$snapshot/$file" > "$dir/$file"; then
    local count
    count=$(lines_reading "$snapshot/$file" "$old" | wc -l)
    if [ "$count" -eq 0 ]; then
      report LINE-GONE "$file no longer holds the text of the table"
    else
      report LINE-MOVED "$file holds the text $count times, but not at line $line"
    fi
    return
  fi

  # equivalence proof against the unmutated copy
  if [ "$bench" = eqy ]; then
    ln -s "$snapshot" "$dir/gold"
    ln -s . "$dir/gate"
    if [ ! -f "$dir/dv/mutants/$config.eqy" ]; then
      report NOT-PROVED "dv/mutants/$config.eqy is missing"
      return
    fi
    (cd "$dir" && timeout "$eqy_limit" eqy -f -j "$BUILD_JOBS" -d eqy "dv/mutants/$config.eqy") > "$dir/eqy.log" 2>&1
    if [ -f "$dir/eqy/PASS" ] && grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
      report EQUIVALENT
    else
      report NOT-PROVED "see $dir/eqy.log"
    fi
    return
  fi

  # the unmutated test must pass, or a failure says nothing about the mutant
  local key=$bench/$config top
  local basedir=$base/${key/\//-}
  top=$(top_of "$bench")
  if [ "$(cat "$basedir/${name:-$bench}.verdict" 2> /dev/null)" != PASS ]; then
    report NO-VERDICT "the unmutated design does not pass $test, see $basedir"
    return
  fi

  # Start from the unmutated objects and put back the old time stamp on every
  # generated file that came out identical, so make compiles only what the
  # mutant changed.
  cp -a "$basedir/obj" "$dir/obj"
  if ! build_in "$dir" "$bench" "$config" > "$dir/build.log" 2>&1; then
    report BUILD-ERROR "see $dir/build.log"
    return
  fi
  for generated in "$dir"/obj/*.cpp "$dir"/obj/*.h "$dir"/obj/*.mk; do
    reference=$basedir/obj/${generated##*/}
    cmp -s "$generated" "$reference" && touch -r "$reference" "$generated"
  done
  if ! compile "$dir/obj" "$top" "$BUILD_JOBS" >> "$dir/build.log" 2>&1 || [ ! -x "$dir/obj/V$top" ]; then
    report BUILD-ERROR "see $dir/build.log"
    return
  fi

  # A kill needs a failure the testbench or a checker reported; a crash or a
  # hang stopped by the wall clock says nothing about the test.
  local verdict
  verdict=$(run_in "$dir" "$bench" "$name" "$dir/run.log")
  case $verdict in
    PASS) report SURVIVED ;;
    FAIL) report KILLED ;;
    TIMEOUT) report TIMEOUT "after ${limit}s" ;;
    *) report NO-VERDICT "${verdict#NO-VERDICT }, see $dir/run.log" ;;
  esac
}

share_cores() {
  local running=$(($1 < jobs ? $1 : jobs))
  running=$((running > 0 ? running : 1))
  echo $(($(nproc) / running > 1 ? $(nproc) / running : 1))
}

# drop a finished mutant's copy and objects, keeping its logs and result
tidy() {
  [ -n "${KEEP:-}" ] && return
  rm -rf "$build/$1/obj" "$build/$1/eqy" "$build/$1/rtl" "$build/$1/dv" "$build/$1/gold" "$build/$1/gate"
}

case "${1:-}" in
  --one)
    one "$2"
    tidy "$2"
    exit 0
    ;;
  --baseline)
    baseline "$2"
    exit 0
    ;;
esac

if [ ! -f "$table" ]; then
  echo "$table is missing"
  exit 1
fi
if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F '\t' '$1 ~ /^[0-9]+$/ { print $1 }' "$table")
fi
for id in "${ids[@]}"; do
  [ -n "$(row "$id")" ] || { echo "no mutant $id in $table"; exit 1; }
done

start=$(date +%s)
echo "mutants: ${#ids[@]} deliberate one-line bugs, each in its own copy under $build"
mkdir -p "$build"
rm -rf "$base"
mkdir -p "$snapshot"
cp -r rtl dv "$snapshot/"

# A line that moved keeps its row. Its text is looked up, and when it occurs
# exactly once the table takes the new line number.
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ _ file line _ old _ _ <<< "$(row "$id")"
  found=$(lines_reading "$snapshot/$file" "$old")
  if ! grep -q -x "$line" <<< "$found" && [ "$(wc -w <<< "$found")" -eq 1 ]; then
    awk -F '\t' -v OFS='\t' -v id="$id" -v n="$found" '$1 == id { $4 = n } { print }' "$table" > "$table.new" &&
      mv "$table.new" "$table"
    echo "moved $id $file:$line to line $found"
  fi
done

# unmutated builds first, with a verdict on every test named
mapfile -t keys < <(for id in "${ids[@]}"; do row "$id"; done |
  awk -F '\t' '$8 ~ /^(top|log|rollback|lsc|lsc_bus|lbist|lbist_data)\// { split($8, part, "/"); print part[1] "/" part[2] }' | sort -u)
given_jobs=${BUILD_JOBS:-}
if [ ${#keys[@]} -gt 0 ]; then
  export BUILD_JOBS=${given_jobs:-$(share_cores ${#keys[@]})}
  printf '%s\n' "${keys[@]}" | xargs -P "$jobs" -I {} "$self" --baseline {}
fi

export BUILD_JOBS=${given_jobs:-$(share_cores ${#ids[@]})}
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I {} "$self" --one {}

[ -n "${KEEP:-}" ] || rm -rf "$base"/*/obj "$base"/*/rtl "$base"/*/dv "$snapshot"

passed=0
failed=0
for id in "${ids[@]}"; do
  verdict=$(cut -d ' ' -f 1 "$build/$id/result" 2> /dev/null)
  case $verdict in
    KILLED | EQUIVALENT | WAIVED) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
waived=$(awk -F '\t' '$1 ~ /^[0-9]+$/ && $8 ~ /^waived:/' "$table" | wc -l)
results=$(for id in "${ids[@]}"; do cat "$build/$id/result" 2> /dev/null || echo "NO-RESULT $id"; done)
echo
sort -k 1,1 -k 2n <<< "$results"
echo
cut -d ' ' -f 1 <<< "$results" | sort | uniq -c
echo "mutants: $(($(date +%s) - start)) s with $jobs at once"
echo "$passed passed, $failed failed"
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows of the table are waived, at most 2 are allowed"
  exit 1
fi
[ $failed -eq 0 ]
