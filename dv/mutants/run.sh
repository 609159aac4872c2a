#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the repository and runs its
# test there. Usage: dv/mutants/run.sh [ID...], from the repository root; with
# no ID it runs the rows of the units listed in dv/mutants/ci_units.
set -uo pipefail

table=dv/mutants/table.tsv
work=${MUTANT_WORK:-build/mutants}
limit=${MUTANT_TIMEOUT:-1200}
mkdir -p "$work"
report=$work/results.tsv
: > "$report"

if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' 'NR == FNR { units[$1] = 1; next }
    FNR > 1 && ($2 in units) { print $1 }' dv/mutants/ci_units "$table")
fi

killed=0
survived=0
waived=0
invalid=0
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "$id: not in the table"; invalid=$((invalid + 1)); continue; }
  IFS=$'\t' read -r _ unit file line kind old new test <<< "$row"

  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv "$copy"/

  # The drawn line must still be there, unchanged. Edits above it may have
  # moved it, so the nearest exact match in the same file is taken.
  moved=$(OLD_TEXT="$old" awk -v want="$line" '{ text = $0; sub(/^[ \t]*/, "", text) }
    text == ENVIRON["OLD_TEXT"] { d = NR - want; if (d < 0) d = -d
      if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$file")
  if [ -z "$moved" ]; then
    echo "$id: line gone ($file:$line)"
    printf '%s\tline gone\n' "$id" >> "$report"
    invalid=$((invalid + 1))
    continue
  fi
  line=$moved
  indent=$(sed -n "${line}p" "$file" | sed 's/\S.*//')
  NEW_TEXT="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$file" > "$copy/$file"

  # Build errors and wall-clock time-outs are not kills
  case "$test" in
    stash | nospace | churn | bank_fill) build=small ;;
    *) build=full ;;
  esac
  if ! make -C "$copy" -s DV_BUILD=build/test "build/test/$build/Vplm_tb_top" \
      > "$copy/build.log" 2>&1; then
    echo "$id: build error"
    printf '%s\tbuild error\n' "$id" >> "$report"
    invalid=$((invalid + 1))
    continue
  fi
  timeout "$limit" make -C "$copy" -s DV_BUILD=build/test "dv-run-$test" > "$copy/run.log" 2>&1
  status=$?
  result=$(cat "$copy/build/test/$test.result" 2>/dev/null || echo none)
  if [ $status -eq 124 ]; then
    verdict="time-out"
    invalid=$((invalid + 1))
  elif [ "$result" = fail ] && ! grep -q -E '^(ERROR|FAIL|%Error)|[Ww]atchdog|Assertion failed' \
      "$copy/build/test/$test.log"; then
    verdict="crash"
    invalid=$((invalid + 1))
  elif [ "$result" = fail ]; then
    verdict="killed"
    killed=$((killed + 1))
  elif awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' dv/mutants/waivers.tsv; then
    verdict="survived, waived"
    waived=$((waived + 1))
  else
    verdict="survived"
    survived=$((survived + 1))
  fi
  echo "$id: $verdict ($unit, $test)"
  printf '%s\t%s\n' "$id" "$verdict" >> "$report"
done

echo "mutants: $killed killed, $survived survived, $waived waived, $invalid not run"
[ "$survived" -eq 0 ] && [ "$invalid" -eq 0 ] && [ "$waived" -le 2 ]
