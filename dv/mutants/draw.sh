#!/usr/bin/env bash
# draws one unit's share of mutants and appends them to the table
# usage: [DRAW_ROUND=N] [DRAW_LINES=FIRST-LAST] draw.sh UNIT CONTROL_COUNT DATA_COUNT TEST FILES...
# DRAW_LINES keeps the draw to one range of lines of every file, such as a change's lines
set -euo pipefail

unit=$1
control_count=$2
data_count=$3
test=$4
shift 4
table=dv/mutants/mutants.tsv
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT
# a fixed stream of bytes per unit, so every draw can be repeated
for block in $(seq 1 2000); do
  printf '%s-%s-%s' "agr-mutants-$unit" "${DRAW_ROUND:-1}" "$block" | sha256sum
done > "$seed_file"

# fixed list of operators: pattern, replacement
operators=(
  ' == => != '
  ' != => == '
  ' && => || '
  ' || => && '
  ' < => <= '
  ' > => >= '
  ' + => - '
  ' - => + '
  "1'b1=>1'b0"
  "1'b0=>1'b1"
  "'0;=>'1;"
  '(!=>('
  '(~=>('
  ' & => | '
  ' | => & '
)

candidates() {
  for file in "$@"; do
    awk -v file="$file" -v lines="${DRAW_LINES:-}" '
      BEGIN { first = 1; last = 0; if (lines != "") { split(lines, bound, "-"); first = bound[1]; last = bound[2] } }
      /^[[:space:]]*\/\/ assertions/ { stop = 1 }
      FNR < first || (last > 0 && FNR > last) { next }
      stop { next }
      /^[[:space:]]*(\/\/|import|localparam|parameter|input|output|typedef|logic|module|endmodule|function|endfunction|`)/ { next }
      /assert|cover|\$error|\$fatal|\$display/ { next }
      { print file ":" FNR ":" $0 }
    ' "$file"
  done
}

applicable() {
  local text=$1
  local operator
  for operator in "${operators[@]}"; do
    local from=${operator%%=>*}
    [[ $text == *"$from"* ]] && echo "$operator"
  done
  return 0
}

next_id() {
  grep -v -E '^(#|id)' "$table" | cut -f1 | sort -n | tail -1 | awk '{ last = $1 } END { print last + 1 }'
}

[ -s "$table" ] || printf '# deliberate test bugs: one-line faults applied only to copies of the tree by run.sh, never to the design\nid\tunit\tclass\tfile\tline\told\tnew\ttest\n' > "$table"

draw_class() {
  local class=$1 count=$2 pattern=$3 invert=$4
  shift 4
  local picked=0
  local grep_flags=(-E)
  [ "$invert" = yes ] && grep_flags+=(-v)
  while IFS= read -r entry; do
    [ "$picked" -ge "$count" ] && break
    local file=${entry%%:*}
    local rest=${entry#*:}
    local line=${rest%%:*}
    local text=${rest#*:}
    mapfile -t choices < <(applicable "$text")
    [ "${#choices[@]}" -gt 0 ] || continue
    local operator
    operator=$(printf '%s\n' "${choices[@]}" | shuf -n 1 --random-source="$seed_file")
    local from=${operator%%=>*}
    local to=${operator#*=>}
    local new=${text/"$from"/"$to"}
    local old_trim new_trim
    old_trim=$(echo "$text" | sed -E 's/^[[:space:]]+//')
    new_trim=$(echo "$new" | sed -E 's/^[[:space:]]+//')
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(next_id)" "$unit" "$class" "$file" "$line" \
      "$old_trim" "$new_trim" "$test" >> "$table"
    picked=$((picked + 1))
  done < <(candidates "$@" | grep "${grep_flags[@]}" "$pattern" | shuf --random-source="$seed_file")
  if [ "$picked" -lt "$count" ]; then
    echo "draw: only $picked $class lines for $unit" >&2
    exit 1
  fi
}

control_pattern='if \(|else if|case|state|_q <=|\? '
draw_class control "$control_count" "$control_pattern" no "$@"
draw_class data "$data_count" "$control_pattern" yes "$@"
