#!/usr/bin/env bash
# Draws the mutant lines once and writes the table. Later draws only add rows.
# Usage: dv/mutants/draw.sh COUNT [FILE...]   (run from the repository root)
set -euo pipefail

count=${1:?count}
shift
files=("$@")
table=dv/mutants/table.tsv
seed_source=dv/mutants/seed

# Fault operators (old@new), tried in this order on the drawn line
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  ' + @ - '
  ' - @ + '
  ' < @ >= '
  ' > @ <= '
  '!@'
  '~@'
  ' & @ | '
  ' | @ & '
)

apply_operator() {
  local text=$1 entry from to
  for entry in "${operators[@]}"; do
    from=${entry%%@*}
    to=${entry#*@}
    if [[ "$text" == *"$from"* ]]; then
      printf '%s' "${text/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

# Logic lines only: no comments, declarations, ports or instance connections
candidates() {
  grep -nH -E '(==|!=|&&|\|\||1'"'"'b[01]| \+ | - | < | > |!|~| & | \| )' "${files[@]}" |
    grep -v -E ':[0-9]+:\s*(//|logic|input|output|localparam|parameter|typedef|\.|assert|cover)' |
    grep -v -E ':[0-9]+:.*(\$clog2|\$bits)'
}

control_pattern='state|valid|ready|req|busy|done|slot|advance|accept|retire|full|empty|fence|pending'

touch "$table"
[ -s "$table" ] || printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
half=$(( count / 2 ))
for kind in control data; do
  if [ "$kind" = control ]; then
    pool=$(candidates | grep -E "$control_pattern" || true)
    want=$half
  else
    pool=$(candidates | grep -v -E "$control_pattern" || true)
    want=$(( count - half ))
  fi
  printf '%s\n' "$pool" | shuf --random-source="$seed_source" |
    while IFS= read -r hit && [ "$want" -gt 0 ]; do
      file=${hit%%:*}
      rest=${hit#*:}
      line=${rest%%:*}
      text=${rest#*:}
      grep -q -P "^[^\t]*\t[^\t]*\t\Q$file\E\t$line\t" "$table" && continue
      new=$(apply_operator "$text") || continue
      unit=$(basename "$file" .sv)
      next_id=$(( $(awk -F'\t' 'NR > 1 { id = substr($1, 2) + 0; if (id > top) top = id } END { print top + 0 }' "$table") + 1 ))
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" \
        "$(echo "$text" | sed 's/^\s*//')" "$(echo "$new" | sed 's/^\s*//')" "tbd" >> "$table"
      want=$((want - 1))
    done
done
