#!/usr/bin/env bash
# usage: dv/coverage/report.sh fcu|lsc|lbist OUT_DIR RESULT=DATA...
set -uo pipefail
cd "$(dirname "$(realpath "$0")")/../.."

block=$1
out=$2
shift 2
required=90
status=0

# Each block counts the files of its own file list in its own runs, so the
# leaves that jf_lsc and jf_lbist share with Jackfish-FCU count in each.
case $block in
  fcu)
    name=Jackfish-FCU
    file_list=rtl/jf_fcu.f
    exclusions=dv/coverage/exclusions.list
    cover_source=dv/checkers/jf_cover_points.sv
    ;;
  lsc)
    name=jf_lsc
    file_list=rtl/jf_lsc.f
    exclusions=dv/coverage/lsc_exclusions.list
    cover_source=dv/lsc/checkers/jf_lsc_cover_points.sv
    ;;
  lbist)
    name=jf_lbist
    file_list=rtl/jf_lbist.f
    exclusions=dv/coverage/lbist_exclusions.list
    cover_source=dv/lbist/checkers/jf_lbist_cover.sv
    ;;
  *)
    echo "coverage: FAIL unknown block '$block'"
    exit 1
    ;;
esac

say() {
  echo "coverage $name: $*"
}

fail() {
  say "FAIL $*"
  status=1
}

rm -rf "$out"
mkdir -p "$out/runs"

# Every run passed and left its data. A listed known failure is left out of
# the counts and named, because its run stops early.
runs=()
for pair in "$@"; do
  result=${pair%%=*}
  data=${pair#*=}
  if [ ! -f "$result" ]; then
    fail "no result $result"
  elif grep -q '^XFAIL ' "$result"; then
    say "not counted, a listed known failure: $(head -1 "$result" | cut -d: -f1)"
  elif ! grep -q '^PASS ' "$result"; then
    fail "run did not pass: $(head -1 "$result")"
  elif ! head -1 "$data" 2> /dev/null | grep -q '^# SystemC::Coverage-3'; then
    fail "missing or unreadable coverage data $data"
  else
    runs+=("$data")
  fi
done
say "${#runs[@]} of $# runs counted"

# One key per source point, so builds and parameter variants merge. The
# module variant (page) and the instance path (h) are dropped, and paths are
# taken from rtl/ or dv/ on.
n=0
normalized=()
for data in "${runs[@]}"; do
  n=$((n + 1))
  sed -E -e 's/\x01page\x02[^\x01]*//' -e "s/\x01h\x02[^\x01']*//" \
    -e 's#\x01f\x02[^\x01]*/(rtl|dv)/#\x01f\x02\1/#' "$data" > "$out/runs/$n.dat"
  normalized+=("$out/runs/$n.dat")
done
if [ $n -eq 0 ] || ! verilator_coverage --write "$out/merged.dat" "${normalized[@]}" > "$out/merge.log" 2>&1; then
  fail "could not merge coverage data, see $out/merge.log"
  exit 1
fi

# the block's RTL files, as paths from the top of the repository
grep -v -e '^+' -e '^[[:space:]]*$' "$file_list" | sed "s#^#$(dirname "$file_list")/#" > "$out/files.txt"
if [ ! -s "$out/files.txt" ]; then
  fail "no RTL files of $name in $file_list"
fi

# exclusions, tab separated: file, point kind, source text and reason
awk -F '\t' -v out="$out" '
  /^[ \t]*(#|$)/ { next }
  {
    file = $1; kind = $2; text = $3; reason = $4
    if (NF != 4 || text == "" || reason == "") { print "bad line " NR ": " $0; bad = 1; next }
    found = 0; line = 0
    while ((getline src < file) > 0) {
      line++
      if (index(src, text)) { print file "|" line "|" kind > (out "/excluded.keys"); found++ }
    }
    close(file)
    if (found != 1) { print "line " NR " matches " found " source lines: " text; bad = 1 }
  }
  END { exit bad }
' "$exclusions" > "$out/exclusions.log" 2>&1 || fail "exclusions: $(cat "$out/exclusions.log")"
touch "$out/excluded.keys"

# A data line is C '<ctrl-A>key<ctrl-B>value...' count, with keys f (file),
# l (line), t (type) and o (point kind, or the cover point's label).
parse='
  function parse(record,    body, parts, field, i) {
    delete point
    count = record; sub(/.* /, "", count)
    body = record; sub(/^C \047/, "", body); sub(/\047 [0-9]+$/, "", body)
    split(body, parts, "\001")
    for (i in parts) if (split(parts[i], field, "\002") == 2) point[field[1]] = field[2]
  }
'

# RTL line and branch points, less the exclusions
awk -v keys="$out/excluded.keys" -v files="$out/files.txt" -v out="$out" "$parse"'
  BEGIN {
    while ((getline k < keys) > 0) excluded[k] = 1
    while ((getline f < files) > 0) counted[f] = 1
  }
  /^#/ { print; next }
  {
    parse($0)
    file = point["f"]; line = point["l"]; kind = point["o"]; type = point["t"]
    if (!(file in counted) || (type != "line" && type != "branch")) next
    if ((file "|" line "|" kind) in excluded) {
      used[file "|" line "|" kind] = 1
      if (count > 0) print file ":" line " " type " " kind " is excluded but was hit " count " times" > (out "/stale.txt")
      next
    }
    print
    if (count == 0) print file ":" line " " type " " kind > (out "/misses.txt")
  }
  END { for (k in excluded) if (!(k in used)) print k " is excluded but has no coverage point" > (out "/stale.txt") }
' "$out/merged.dat" > "$out/rtl.dat"
touch "$out/stale.txt" "$out/misses.txt"
while read -r stale; do fail "$stale"; done < "$out/stale.txt"

verilator_coverage --annotate "$out/annotate" --annotate-all "$out/rtl.dat" > "$out/summary.txt" 2>&1
for type in line branch; do
  counts=$(awk -v t="$type" '$1 == t && $2 == ":" { sub(/.*\(/, ""); sub(/\).*/, ""); gsub(/ /, ""); print }' \
    "$out/summary.txt")
  if [[ ! $counts =~ ^([0-9]+)/([0-9]+)$ ]] || [ "${BASH_REMATCH[2]}" -eq 0 ]; then
    fail "no $type figure in $out/summary.txt"
    continue
  fi
  hit=${BASH_REMATCH[1]}
  total=${BASH_REMATCH[2]}
  say "rtl $type $(awk -v h="$hit" -v t="$total" 'BEGIN { printf "%.1f", 100 * h / t }')% ($hit of $total points), required $required%"
  if [ $((hit * 100)) -lt $((total * required)) ]; then
    fail "rtl $type below $required%"
  fi
done
say "$(wc -l < "$out/excluded.keys") points excluded, see $exclusions"
if [ -s "$out/misses.txt" ]; then
  say "points never hit"
  sort -t: -k1,1 -k2,2n "$out/misses.txt" | sed 's/^/  /'
fi

# cover points of the test plan, every one named in the checker must be hit
grep -oE '^[[:space:]]*cp_[a-z0-9_]+[[:space:]]*:' "$cover_source" | sed -E 's/[[:space:]:]//g' | sort -u > "$out/cover_names.txt"
awk -v source="$cover_source" "$parse"'
  /^#/ { next }
  {
    parse($0)
    if (point["t"] == "user" && point["f"] == source) hits[point["o"]] += count
  }
  END { for (name in hits) print name, hits[name] }
' "$out/merged.dat" | sort > "$out/cover_hits.txt"
if [ ! -s "$out/cover_names.txt" ]; then
  fail "no cover points found in $cover_source"
fi
while read -r point; do
  hits=$(awk -v n="$point" '$1 == n { print $2 }' "$out/cover_hits.txt")
  if [ -z "$hits" ]; then
    fail "cover point $point has no coverage data"
  elif [ "$hits" -eq 0 ]; then
    fail "cover point $point never hit"
  fi
done < "$out/cover_names.txt"
say "$(awk '$2 > 0' "$out/cover_hits.txt" | wc -l) of $(wc -l < "$out/cover_names.txt") cover points hit, counts in $out/cover_hits.txt"

[ $status -eq 0 ] && say PASS || say FAILED
exit $status
