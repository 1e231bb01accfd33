#!/bin/bash
# Draws mutant lines with shuf and appends them to the mutant table; rows already drawn are kept.
set -euo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
count=${1:-30}
seed=${MUTANT_SEED:-tetrad-mbist}
# Folders under rtl/ to draw from, all when empty
folders=${MUTANT_FOLDERS:-}
# When set, only lines added or changed since this commit are drawn
since=${MUTANT_SINCE:-}
# Line ranges left out of the draw, as file:first-last separated by spaces
exclude=${MUTANT_EXCLUDE:-}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Operators, tried in this order on each line: old token and new token around a #. A condition that
# starts with a negation loses it, since a doubled one does not parse as SystemVerilog.
operators=(
  " == # != "
  " != # == "
  " && # || "
  " || # && "
  "1'b1#1'b0"
  "1'b0#1'b1"
  "if (!#if ("
  "if (#if (!"
  " - 1# + 1"
  " + 1# - 1"
  " < # <= "
  " > # >= "
)

unit_of() {
  case "$1" in
    rtl/ingress/*) echo ingress ;;
    rtl/fabric/*) echo fabric ;;
    rtl/array/*) echo array ;;
    rtl/tap/*) echo tap ;;
    rtl/root/*) echo root ;;
    rtl/node/*) echo node ;;
    rtl/fail/*) echo fail ;;
    rtl/ra/*) echo ra ;;
    rtl/repair/*) echo repair ;;
    rtl/scan/*) echo scan ;;
    *) echo common ;;
  esac
}

# A drawn row names its bench only, and the runner fails it until the row names the case that kills
# it
test_of() {
  case "$1" in
    rtl/ingress/*) echo framer ;;
    rtl/fabric/*) echo router ;;
    rtl/array/* | rtl/ram/*) echo slice ;;
    rtl/tap/* | rtl/common/tmb_async_fifo.sv | rtl/common/tmb_sync.sv) echo tap ;;
    rtl/root/tmb_power_sched.sv | rtl/root/tmb_root_ctrl.sv) echo root ;;
    rtl/ra/*) echo ra ;;
    rtl/repair/*) echo repair ;;
    rtl/scan/*) echo scan ;;
    *) echo top ;;
  esac
}

# Candidate lines: logic statements holding an operator, outside declarations and comments. Generate
# loop headers and elaboration checks (a condition whose $error or $fatal follows within two lines)
# are left out, because their mutants index past an array or raise the check, and so never build.
git ls-files 'rtl/*.sv' | grep -v -E '^rtl/(pkg|if|sva|top)/' | while read -r file; do
  if [ -n "$folders" ]; then
    folder=${file#rtl/}
    [[ " $folders " == *" ${folder%%/*} "* ]] || continue
  fi
  awk '{ text[NR] = $0 } END {
    for (n = 1; n <= NR; n++) if (text[n + 1] text[n + 2] !~ /\$(error|fatal)/) print n ":" text[n]
  }' "$file" |
    grep -E "( == | != | && | \|\| |1'b[01]|if \(| - 1| \+ 1| < | > )" |
    grep -v -E '^[0-9]+:\s*(//|logic|input|output|localparam|parameter|assert|typedef|\.|for \(genvar)' |
    grep -v -E '\$(error|fatal|display)' |
    sed "s|^|$file:|" || true
done >"$work/candidates"

for range in $exclude; do
  awk -F: -v file="${range%%:*}" -v span="${range#*:}" '
    BEGIN { split(span, bound, "-") }
    !($1 == file && $2 >= bound[1] + 0 && $2 <= bound[2] + 0)' "$work/candidates" >"$work/candidates.kept"
  mv "$work/candidates.kept" "$work/candidates"
done

if [ -n "$since" ]; then
  # Line numbers of the added side of every hunk, as file:line
  git diff -U0 "$since" -- 'rtl/*.sv' | awk '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ {
      split($3, added, ",")
      first = substr(added[1], 2)
      lines = (added[2] == "") ? 1 : added[2]
      for (n = 0; n < lines; n++) print file ":" first + n
    }' | sort -u >"$work/changed"
  awk -F: 'NR == FNR { keep[$1 ":" $2] = 1; next } keep[$1 ":" $2]' "$work/changed" "$work/candidates" \
    >"$work/candidates.changed"
  mv "$work/candidates.changed" "$work/candidates"
fi

grep -E "if \(|case \(|state|valid|ready|grant|credit|busy|stop|halt" "$work/candidates" >"$work/control" || true
grep -v -E "if \(|case \(|state|valid|ready|grant|credit|busy|stop|halt" "$work/candidates" >"$work/data" || true

[ -f "$table" ] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' >"$table"
# Row ids only grow, since a row whose line is gone leaves the table
last_id() { tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -n 1 | sed 's/^0*//'; }
next=$(($(last_id) + 1))
half=$((count / 2))

for kind in control data; do
  n=$half
  [ "$kind" = data ] && n=$((count - half))
  shuf --random-source=<(yes "$seed-$kind-$next") -n "$n" "$work/$kind" | while IFS= read -r entry; do
    file=${entry%%:*}
    rest=${entry#*:}
    line=${rest%%:*}
    text=$(sed -n "${line}p" "$file")
    new=""
    for operator in "${operators[@]}"; do
      old_token=${operator%%#*}
      new_token=${operator#*#}
      if [[ "$text" == *"$old_token"* ]]; then
        new=${text/"$old_token"/"$new_token"}
        break
      fi
    done
    [ -n "$new" ] || continue
    unit=$(unit_of "$file")
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$line" "$text" "$new" \
      "$(test_of "$file")" >>"$table"
    next=$((next + 1))
  done
  next=$(($(last_id) + 1))
done
echo "$(($(wc -l <"$table") - 1)) rows in $table"
