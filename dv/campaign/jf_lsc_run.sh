#!/usr/bin/env bash
set -euo pipefail

: "${CAMPAIGN_OUT:?}" "${CAMPAIGN_SYNTH:?}" "${PARAMS:?}"
: "${RUNS:=2000}" "${SEED:=20240611}" "${JOBS:=3}" "${SIM_JOBS:=2}" "${VERILATOR:=verilator}"
: "${WEIBULL:=0.8 1.25 ns}" "${PERIOD_NS:=1.25}"
read -r shape scale unit <<< "$WEIBULL"

root=$(cd "$(dirname "$0")/../.." && pwd)
start=$(date +%s)

# The RTL and testbench are copied first, so synthesis and simulation see
# the same files while the working copy changes.
rm -rf "$CAMPAIGN_OUT"
mkdir -p "$CAMPAIGN_OUT/src/dv"
cp -r "$root/rtl" "$CAMPAIGN_OUT/src/"
cp -r "$root/dv/lsc" "$root/dv/tests" "$root/dv/models" "$root/dv/campaign" "$CAMPAIGN_OUT/src/dv/"
src=$CAMPAIGN_OUT/src
{ git -C "$root" rev-parse HEAD; git -C "$root" diff --stat -- rtl dv/lsc dv/tests; } > "$CAMPAIGN_OUT/source.txt"

# sites and faults
python3 "$src/dv/campaign/jf_sites.py" --top jf_lsc --period-ns "$PERIOD_NS" --synth-options=-nofsm \
  --filelist "$src/rtl/jf_lsc.f" --macro-model "$src/dv/models/fakeregfile_64x64.v" --out "$CAMPAIGN_SYNTH" \
  --params "$PARAMS" --runs "$RUNS" --seed "$SEED" --shape "$shape" --scale "$scale" --unit "$unit"

# harness
echo "campaign: building the harness"
if ! "$VERILATOR" --cc --exe --build --timing -j "$SIM_JOBS" -Wno-fatal -fno-dfg \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --top-module jf_lsc_campaign_top \
  -Mdir "$CAMPAIGN_OUT/obj" -F "$src/rtl/jf_lsc.f" -F "$src/dv/lsc/tb/tb.f" \
  "$src/dv/campaign/jf_lsc_campaign_top.sv" "$CAMPAIGN_SYNTH/flops.vlt" $(sed 's/\([^ ]*\)/-G\1/g' <<< "$PARAMS") \
  -CFLAGS -O2 "$src/dv/campaign/jf_lsc_campaign.cpp" -o jf_lsc_campaign > "$CAMPAIGN_OUT/build.log" 2>&1; then
  echo "campaign: harness build failed, see $CAMPAIGN_OUT/build.log" >&2
  exit 1
fi

# runs and summary
status=0
python3 "$src/dv/campaign/jf_lsc_runs.py" --harness "$CAMPAIGN_OUT/obj/jf_lsc_campaign" \
  --sites "$CAMPAIGN_SYNTH" --out "$CAMPAIGN_OUT" --runs "$RUNS" --jobs "$JOBS" || status=$?
cat "$CAMPAIGN_OUT/source.txt" >> "$CAMPAIGN_OUT/summary.txt" 2>/dev/null || true
echo "campaign: $(( $(date +%s) - start )) s in all"
exit $status
