#!/usr/bin/env bash
# Runs every SymbiYosys task under dv/formal, two at a time, and fails unless
# each one ends in PASS. A failure, an error, a timeout or an undecided
# induction all count as failed.
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${FORMAL_OUT:-build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
sby=${SBY:-sby}

# sby file and task, one per line
tasks="
jf_core.sby prove
jf_core.sby reset
jf_core.sby cover
jf_rollback.sby hold
jf_rollback.sby vary
jf_rollback.sby reset
jf_rollback.sby cover
jf_log.sby prove
jf_log.sby carry
jf_log.sby flow
jf_log.sby cover
jf_log_queue.sby prove
jf_log_queue.sby cover
jf_log_queue.sby upset
jf_log_fifo.sby prove
jf_log_fifo.sby cover
jf_log_fifo.sby upset
jf_log_overflow.sby prove
jf_log_overflow.sby cover
jf_input.sby prove
jf_input.sby cover
jf_ack_sync.sby prove
jf_ack_sync.sby cover
jf_policy.sby prove
jf_policy.sby cover
jf_lsc_bus.sby prove1
jf_lsc_bus.sby prove2
jf_lsc_bus.sby reset1
jf_lsc_bus.sby reset2
jf_lsc_bus.sby bmc
jf_lsc_bus.sby cover
jf_lsc_ckpt.sby code
jf_lsc_ckpt.sby cover
jf_lsc_ctrl.sby prove
jf_lsc_ctrl.sby reset
jf_lsc_ctrl.sby upset
jf_lsc_ctrl.sby bound
jf_lsc_ctrl.sby cover
jf_lsc_ctrl.sby reach
"

command -v "$sby" > /dev/null || { echo "formal: $sby not found"; exit 1; }
mkdir -p "$out"
rm -f "$out"/*.result

# one task: its own work folder, a wall-clock limit, and a result line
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
  # reach and depth of the task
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
  cat "$out/$name.result"
}
export -f run_one
export here out limit sby

echo "$tasks" | grep -v '^$' | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

# every task must have left a PASS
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

echo "formal: $((total - failed)) of $total tasks passed"
[ $failed -eq 0 ]
