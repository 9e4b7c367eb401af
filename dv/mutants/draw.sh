#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [--list]
#
# A later run only appends. It walks the same shuffled order until each class
# again holds its share of live rows, so a row commented out because it did not
# build or its line is gone gets a successor and no other row moves.
set -euo pipefail
export LC_ALL=C
cd "$(dirname "$0")/../.."

seed=${SEED:-jackfish-fcu-mutants}
table=${TABLE:-dv/mutants/mutants.tsv}
per_class=${PER_CLASS:-15}

# Random bytes for shuf come from a seed. The stream is cut to a fixed length,
# because openssl ignores SIGPIPE and would keep the draw waiting.
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -md sha256 < /dev/zero 2> /dev/null | head -c 65536
}

files=${FILES:-$(ls rtl/jf_input.v rtl/jf_policy.v rtl/jf_reaction.v rtl/jf_errout.v rtl/jf_core.v \
  rtl/jf_rollback*.v rtl/jf_log*.v rtl/jf_regs*.v)}

# candidate lines as: file line class old op new [op new ...]
candidates=$(awk '
function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t\r]+$/, "", s); return s }

# hide part selects, so that no operator lands inside an index
function mask(s,   out, i, c, depth) {
  out = ""; depth = 0
  for (i = 1; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c == "[") depth++
    out = out (depth > 0 ? "@" : c)
    if (c == "]" && depth > 0) depth--
  }
  while (match(out, /\{\([^(){}]*\) *\{|\{[A-Za-z_0-9 *+-]+\{/))
    out = substr(out, 1, RSTART) sprintf("%" (RLENGTH - 2) "s", "") "\001" substr(out, RSTART + RLENGTH)
  gsub(/\001/, "{", out)
  return out
}

function edit(s, pos, len, text) { return substr(s, 1, pos - 1) text substr(s, pos + len) }

function add(name, text) {
  if (text == "" || text == code || index(ops "\t", "\t" text comment "\t")) return
  ops = ops "\t" name "\t" text comment
}

# operators, each on the first place it fits inside [lo, hi] of the code
function first(re,   r) {
  r = substr(masked, lo, hi - lo + 1)
  if (!match(r, re)) return 0
  return lo + RSTART - 1
}

function eq_ne(   p) {
  p = first("[=!]=")
  if (!p) return ""
  return edit(code, p, 2, substr(code, p, 1) == "=" ? "!=" : "==")
}

function relational(   r, i, c, n, before, after) {
  r = substr(masked, lo, hi - lo + 1)
  for (i = 1; i <= length(r); i++) {
    c = substr(r, i, 1)
    if (c != "<" && c != ">") continue
    before = substr(r, i - 1, 1); after = substr(r, i + 1, 1)
    if (before == "<" || before == ">" || before == "-" || after == "<" || after == ">") continue
    n = lo + i - 1
    if (after == "=") return edit(code, n, 2, c)
    return edit(code, n, 1, c "=")
  }
  return ""
}

function and_or(   p, t) {
  p = first("&&|\\|\\||[&|]")
  if (!p) return ""
  t = substr(code, p, RLENGTH)
  if (t == "&&") return edit(code, p, 2, "||")
  if (t == "||") return edit(code, p, 2, "&&")
  return edit(code, p, 1, t == "&" ? "|" : "&")
}

function incr_zero(   p, t) {
  p = first("[-+] *(1'\''b1|1'\''d1|1|[A-Z_]*_ONE)([^A-Za-z0-9_'\'']|$)")
  if (!p) return ""
  t = substr(code, p, RLENGTH)
  sub(/^[-+] */, "", t); sub(/[^A-Za-z0-9_'\'']$/, "", t)
  return edit(code, p + index(substr(code, p), t) - 1, length(t), "1'\''b0")
}

function drop_or(   r, i, rest, prev, stop) {
  r = substr(masked, lo, hi - lo + 1)
  rest = r
  i = 0
  while (match(rest, / *\|\|? *[~!]?[A-Za-z_][A-Za-z0-9_]*@*/)) {
    i += RSTART
    prev = substr(r, 1, i - 1); sub(/ +$/, "", prev)
    stop = substr(r, i + RLENGTH, 1)
    if (prev ~ /[A-Za-z0-9_)@}'\'']$/ && (stop == "" || stop ~ /[);|?,: ]/) && \
        substr(r, i + RLENGTH) !~ /^ *[&^=<>+*-]/)
      return edit(code, lo + i - 1, RLENGTH, "")
    rest = substr(r, i + 1)
  }
  return ""
}

function const_flip(   p) {
  p = first("1'\''b[01]")
  if (!p) return ""
  return edit(code, p + 3, 1, substr(code, p + 3, 1) == "0" ? "1" : "0")
}

function drop_not(   p) {
  p = first("~|![^=]")
  if (!p) return ""
  return edit(code, p, 1, "")
}

function ternary_swap(   r, q, c, a, b) {
  r = substr(masked, lo, hi - lo + 1)
  if (gsub(/\?/, "?", r) != 1 || gsub(/:/, ":", r) != 1 || r !~ /; *$/) return ""
  q = lo + index(r, "?"); c = lo + index(r, ":") - 1
  a = trim(substr(code, q, c - q)); b = substr(code, c + 1, hi - c)
  sub(/; *$/, "", b); b = trim(b)
  return substr(code, 1, q - 1) " " b " : " a ";"
}

function invert_if(   i, depth, c) {
  depth = 0
  for (i = lo - 1; i <= length(code); i++) {
    c = substr(code, i, 1)
    if (c == "(") depth++
    if (c == ")" && --depth == 0) break
  }
  return substr(code, 1, lo - 1) "!(" substr(code, lo, i - lo) ")" substr(code, i)
}

{
  line = trim($0)
  code = line; comment = ""
  if (match(code, /[ \t]*\/\/.*/)) { comment = substr(code, RSTART); code = substr(code, 1, RSTART - 1) }
  if (code == "" || code ~ /^(begin|end|default *: *begin|endcase)/) next
  masked = mask(code)
  kind = ""
  if (code ~ /^(end +)?(else +)?if *\(/ && code !~ /rst_n\)/) {
    kind = "if"; lo = index(code, "(") + 1; hi = length(code)
  } else if (code ~ /^assign +[A-Za-z_][A-Za-z0-9_]*[@ ]*=[^=]/ || \
             code ~ /^[A-Za-z_][A-Za-z0-9_]* *:[^=]*[A-Za-z_][A-Za-z0-9_]*[@ ]*(<)?=[^=]/ && code !~ /^default *: *$/ || \
             masked ~ /^[A-Za-z_][A-Za-z0-9_]*[@ ]*<?=[^=]/) {
    kind = (code ~ /^[A-Za-z_][A-Za-z0-9_]* *:/ && code !~ /^assign/) ? "case" : "assign"
    match(masked, /<?=[^=]/); lo = RSTART + RLENGTH - 1; hi = length(code)
  }
  if (kind == "") next

  # control: conditions, case items, and targets that are not counters,
  # parity, codes or data words
  target = code; sub(/^assign +/, "", target); sub(/^[A-Za-z_0-9]+ *: */, "", target)
  sub(/[@ \[<=].*/, "", target)
  right = substr(masked, lo)
  class = "control"
  if (kind == "assign" && (tolower(target) ~ /count|cnt|timer|(^|_)ts(_|$)|stamp|parity|(^|_)par(_|$)|data|code|bucket|sum|total|ptr|addr|word|value|(^|_)inc(_|$)|half|(^|_)(ht|wt)(_|$)|vec|pad|index|bits|(^|_)(head|second|tail)_[dq]$/ || \
      right ~ /[-+^]/ || right ~ /(^|[({,~]) *[&|][^&|]/)) class = "data"

  ops = ""
  if (kind == "if") add("invert-if", invert_if())
  add("eq-ne", eq_ne())
  add("relational", relational())
  add("and-or", and_or())
  add("incr-zero", incr_zero())
  add("drop-or-term", drop_or())
  add("const-flip", const_flip())
  add("ternary-swap", ternary_swap())
  add("drop-not", drop_not())
  if (ops != "") print FILENAME "\t" FNR "\t" class "\t" line ops
}' $files)

if [ "${1:-}" = "--list" ]; then
  printf '%s\n' "$candidates"
  exit 0
fi

if [ ! -f "$table" ]; then
  {
    echo "# one-line RTL faults, see dv/mutants/run.sh; test is <bench>/<build>/<test> or waived: <reason>"
    printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
  } > "$table"
fi

# live rows per class, and every line ever drawn, commented rows included
have_control=$(awk -F '\t' '$1 ~ /^[0-9]+$/ && $5 == "control"' "$table" | wc -l)
have_data=$(awk -F '\t' '$1 ~ /^[0-9]+$/ && $5 == "data"' "$table" | wc -l)
next_id=$(awk -F '\t' '{ id = $1; sub(/^# */, "", id) } id ~ /^[0-9]+$/ && id + 0 > max { max = id + 0 } END { print max + 1 }' "$table")
drawn=$(awk -F '\t' '{ id = $1; sub(/^# */, "", id) } id ~ /^[0-9]+$/ { print $3 "\t" $6 }' "$table")

while IFS= read -r candidate; do
  [ "$have_control" -ge "$per_class" ] && [ "$have_data" -ge "$per_class" ] && break
  IFS=$'\t' read -r -a field <<< "$candidate"
  file=${field[0]} line=${field[1]} class=${field[2]} old=${field[3]}
  [ "$class" = control ] && [ "$have_control" -ge "$per_class" ] && continue
  [ "$class" = data ] && [ "$have_data" -ge "$per_class" ] && continue
  grep -q -x -F "$file"$'\t'"$old" <<< "$drawn" && continue

  # one operator among those that fit the line
  choice=$(seq 4 2 $((${#field[@]} - 1)) | shuf -n 1 --random-source=<(stream "$seed:$file:$old"))
  op=${field[$choice]} new=${field[$((choice + 1))]}

  unit=$(basename "$file" .v)
  unit=${unit#jf_}
  case $unit in
    lsc_*) unit=${unit#lsc_} && unit=lsc_${unit%%_*} ;;
    lbist_*) unit=lbist_${unit#lbist_} ;;
    *) unit=${unit%%_*} ;;
  esac
  printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\t-\n' "$next_id" "$unit" "$file" "$line" "$class" "$old" "$new" >> "$table"
  echo "drew $next_id $class $file:$line $op"
  next_id=$((next_id + 1))
  if [ "$class" = control ]; then have_control=$((have_control + 1)); else have_data=$((have_data + 1)); fi
done < <(printf '%s\n' "$candidates" | shuf --random-source=<(stream "$seed"))

echo "$table: $have_control control, $have_data data"
