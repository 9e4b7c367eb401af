#!/usr/bin/env bash
# Runs the SymbiYosys tasks of jf_lbist, two at a time, and fails unless each
# one ends in PASS. A failure, an error, a timeout or an undecided induction
# all count as failed.
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${FORMAL_OUT:-build/formal-lbist}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
sby=${SBY:-sby}

tasks="
jf_lbist.sby prove
jf_lbist.sby reset
jf_lbist.sby bound
jf_lbist.sby boot
jf_lbist.sby cover
"

command -v "$sby" > /dev/null || { echo "formal-lbist: $sby not found"; exit 1; }
mkdir -p "$out"
rm -f "$out"/*.result

run_one() {
  local file=$1 task=$2
  local name=${file%.sby}_$task
  local start=$(date +%s)
  (cd "$here" && timeout --kill-after=10 "$limit" "$sby" -f -d "$out/$name" "$file" "$task") \
    > "$out/$name.log" 2>&1
  local rc=$?
  local seconds=$(($(date +%s) - start))
  local status
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    status=TIMEOUT
  elif [ $rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$out/$name.log"; then
    status=PASS
  else
    status=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -1 | sed 's/DONE (//')
    [ -n "$status" ] || status=ERROR
  fi
  local mode depth reach
  mode=$(awk '$1 == "mode" { print $2; exit }' "$out/$name/config.sby" 2> /dev/null)
  depth=$(awk '$1 == "depth" { print $2; exit }' "$out/$name/config.sby" 2> /dev/null)
  case "$mode" in
    prove) reach="unbounded (k-induction, depth ${depth:-?})" ;;
    bmc) reach="bounded, depth ${depth:-?}" ;;
    cover) reach="cover, depth ${depth:-?}" ;;
    *) reach="unknown mode" ;;
  esac
  printf '%-8s %-24s %4ss  %-36s %s\n' "$status" "$name" "$seconds" "$reach" "$out/$name" \
    > "$out/$name.result"
  # the failed properties, by name
  grep -o 'failed assertion [^ ]*' "$out/$name.log" | sed 's/.*\.\\\?/         failed: /' | sort -u \
    >> "$out/$name.result"
  cat "$out/$name.result"
}
export -f run_one
export here out limit sby

echo "$tasks" | grep -v '^$' | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

failed=0
total=0
while read -r file task; do
  [ -n "$file" ] || continue
  total=$((total + 1))
  result="$out/${file%.sby}_$task.result"
  if [ ! -f "$result" ] || ! grep -q '^PASS ' "$result"; then
    failed=$((failed + 1))
  fi
done <<< "$tasks"

echo "formal-lbist: $((total - failed)) of $total tasks passed"
[ $failed -eq 0 ]
