#!/usr/bin/env bash
set -euo pipefail

: "${CAMPAIGN_OUT:?}" "${CAMPAIGN_SYNTH:?}" "${RTL_F:?}" "${MACRO_MODEL:?}" "${PARAMS:?}"
: "${RUNS:=2000}" "${SEED:=20240611}" "${JOBS:=3}" "${SIM_JOBS:=2}" "${VERILATOR:=verilator}"
read -r shape scale unit extra <<< "${WEIBULL:-}"
if [ -z "${unit:-}" ] || [ -n "${extra:-}" ]; then
  echo "campaign: WEIBULL must give the shape, the scale and the scale's unit (cycles or ns)" >&2
  exit 1
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
start=$(date +%s)
define() { sed -n "s/.*\b$1=\([0-9]*\).*/\1/p" <<< "$PARAMS"; }

# sites and faults
python3 "$root/dv/campaign/jf_sites.py" --filelist "$RTL_F" --macro-model "$MACRO_MODEL" \
  --out "$CAMPAIGN_SYNTH" --params "$PARAMS" --runs "$RUNS" --seed "$SEED" \
  --shape "$shape" --scale "$scale" --unit "$unit"

# The harness does not depend on the durations, so it is built beside the sites and a
# second campaign on the same sites reuses it. CAMPAIGN_HARNESS names another folder.
harness="${CAMPAIGN_HARNESS:-$CAMPAIGN_SYNTH/harness}"
rm -rf "$CAMPAIGN_OUT/runs"
mkdir -p "$harness" "$CAMPAIGN_OUT/runs"
echo "campaign: building the harness in $harness"
if ! "$VERILATOR" --cc --exe --build -j "$SIM_JOBS" -Wno-fatal --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --top-module jf_fcu -Mdir "$harness" \
  -F "$RTL_F" "$MACRO_MODEL" "$CAMPAIGN_SYNTH/flops.vlt" $(sed 's/\([^ ]*\)/-G\1/g' <<< "$PARAMS") \
  -CFLAGS "-O2 -I$root/sw -DNUM_FAULTS=$(define NUM_FAULTS) -DNUM_PAIRS=$(define NUM_PAIRS) -DLOG_DEPTH=$(define LOG_DEPTH)" \
  "$root/dv/campaign/jf_campaign.cpp" -o jf_campaign > "$CAMPAIGN_OUT/build.log" 2>&1; then
  echo "campaign: harness build failed, see $CAMPAIGN_OUT/build.log" >&2
  exit 1
fi

# runs and summary
cp "$CAMPAIGN_SYNTH/sites.txt" "$CAMPAIGN_SYNTH/sites.csv" "$CAMPAIGN_SYNTH/faults.csv" \
  "$CAMPAIGN_SYNTH/registers.txt" "$CAMPAIGN_OUT/runs/"
"$harness/jf_campaign" --flops "$CAMPAIGN_SYNTH/flops.txt" --faults "$CAMPAIGN_OUT/runs/faults.csv" \
  --runs "$RUNS" --out "$CAMPAIGN_OUT/runs" --jobs "$JOBS"
status=0
python3 "$root/dv/campaign/jf_summary.py" --out "$CAMPAIGN_OUT/runs" --runs "$RUNS" || status=$?
echo "campaign: $(( $(date +%s) - start )) s in all"
exit $status
