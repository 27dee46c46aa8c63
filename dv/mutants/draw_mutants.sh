#!/usr/bin/env bash
# ============================================================================
# draw_mutants.sh : draw one-line RTL faults for a unit
# ============================================================================
# Usage: dv/mutants/draw_mutants.sh UNIT TEST
# Draws the unit's share from allocation.txt with shuf on a fixed seed and
# appends the rows to mutants.tsv. Rows already drawn count toward the share
# and their lines are skipped, so a later draw only adds rows. MUTANT_SET=spad
# draws the SPAD histogrammer's own 30 from spad_allocation.txt into
# spad_mutants.tsv, with ids starting with S.
set -euo pipefail

cd "$(git -C "$(dirname "$0")" rev-parse --show-toplevel)"
here=dv/mutants
unit=$1
test=$2
set=${MUTANT_SET:-}
prefix=${set:+${set}_}
table=$here/${prefix}mutants.tsv
left=$here/${prefix}left.tsv
allocation=$here/${prefix}allocation.txt
letter=M
[ -z "$set" ] || letter=S
seed="sliders-lrp-mutants-$unit"

if [ ! -f "$table" ]; then
  {
    printf '# Deliberate test bugs: one-line RTL faults, each applied to a copy of\n'
    printf '# the design and run against its catching test. Drawn by draw_mutants.sh.\n'
    printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\n'
  } > "$table"
fi

# Rows already in the table count toward the share, so a later draw only
# tops a unit up after a row has left the table
drawn() {
  awk -F'\t' -v u="$unit" -v c="$1" '$2 == u && $3 == c { n++ } END { print n + 0 }' "$table"
}

if [ ! -f "$left" ]; then
  {
    printf '# Rows that left the mutant table, with the reason. Drawing skips their lines.\n'
    printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\treason\n'
  } > "$left"
fi

read -r glob control datapath < <(awk -v u="$unit" '$1 == u { print $2, $3, $4 }' "$allocation")
[ -n "${glob:-}" ] || { echo "draw_mutants: unit $unit not in $allocation" >&2; exit 1; }
# shellcheck disable=SC2086
files=$(ls $glob 2>/dev/null || true)
[ -n "$files" ] || { echo "draw_mutants: no files for $unit" >&2; exit 1; }

next_id=$(awk -F'\t' -v l="$letter" '$1 ~ ("^" l "[0-9]+$") { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table" "$left")

# Candidate lines: logic only, no comments, declarations or assertions
candidates() {
  grep -n -H -v -E '^\s*(//|$)|^\s*(logic|localparam|parameter|input|output|typedef|import|module|endmodule|assert|assume|cover|property|`)' $files |
    grep -v -E '\$(error|fatal|display)' || true
}

apply_operator() {
  local class=$1 text=$2 id _class expr new
  while read -r id _class expr; do
    [ "$_class" = "$class" ] || continue
    new=$(printf '%s\n' "$text" | sed -e "$expr")
    if [ "$new" != "$text" ]; then
      printf '%s\t%s\n' "$id" "$new"
      return 0
    fi
  done < <(grep -v -E '^\s*(#|$)' $here/operators.txt)
  return 1
}

draw_class() {
  local class=$1 count=$2 taken=0 location file line text result
  count=$((count - $(drawn "$class")))
  [ "$count" -gt 0 ] || return 0
  while IFS= read -r location; do
    file=${location%%:*}
    line=${location#*:}
    line=${line%%:*}
    text=$(sed -n "${line}p" "$file")
    if awk -F'\t' -v f="$file" -v t="$text" '$4 == f && $7 == t { found = 1 } END { exit !found }' "$table" "$left"; then
      continue
    fi
    if result=$(apply_operator "$class" "$text"); then
      printf '%s%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$letter" "$next_id" "$unit" "$class" "$file" "$line" \
        "${result%%$'\t'*}" "$text" "${result#*$'\t'}" "$test" >> "$table"
      next_id=$((next_id + 1))
      taken=$((taken + 1))
      [ "$taken" -lt "$count" ] || return 0
    fi
  done < <(candidates | cut -d: -f1,2 | shuf --random-source=<(yes "$seed-$class"))
  echo "draw_mutants: only $taken of $count $class lines found for $unit" >&2
  return 1
}

draw_class control "$control"
draw_class datapath "$datapath"
