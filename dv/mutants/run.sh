#!/usr/bin/env bash
# Planted faults of dv/mutants/table.tsv, run from the repository root.
#   dv/mutants/run.sh ID BINARY...     apply the fault of row ID to a copy of the
#                                      repository, rebuild every BINARY there and run the test
#   dv/mutants/run.sh --summary ID...  report the verdicts, fail unless every row is killed or waived
# make mutants calls both after building the baseline testbenches.
set -uo pipefail

table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
work=${MUTANT_WORK:-build/mutants}
limit=${MUTANT_TIMEOUT:-1200}
mkdir -p "$work"

# Summary
if [ "${1:-}" = --summary ]; then
  shift
  killed=0
  survived=0
  waived=0
  invalid=0
  for id in "$@"; do
    verdict=$(cut -f2 "$work/$id.result" 2>/dev/null)
    [ -n "$verdict" ] || verdict="no result"
    case "$verdict" in
      killed) killed=$((killed + 1)) ;;
      "survived, waived") waived=$((waived + 1)) ;;
      survived) survived=$((survived + 1)) ;;
      *) invalid=$((invalid + 1)) ;;
    esac
    if [ -f "$work/$id.result" ]; then
      IFS=$'\t' read -r _ _ unit test seconds < "$work/$id.result"
      printf '%-4s %-17s %-19s %-14s %5s s\n' "$id" "$verdict" "$unit" "$test" "$seconds"
    else
      printf '%-4s %s\n' "$id" "$verdict"
    fi
  done
  echo "mutants: $killed killed, $survived survived, $waived waived, $invalid not run"
  [ "$survived" -eq 0 ] && [ "$invalid" -eq 0 ] && [ "$waived" -le 2 ]
  exit
fi

id=${1:?row id}
binary=${2:?baseline binary}
binaries=("${@:2}")
start=$(date +%s)
unit=-
test=-
result_file=$work/$id.result
rm -f "$result_file"

record() {
  local seconds=$(( $(date +%s) - start ))
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$1" "$unit" "$test" "$seconds" > "$result_file"
  echo "$id: $1 ($unit, $test, $seconds s)"
  exit 0
}

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
[ -n "$row" ] || record "not in the table"
IFS=$'\t' read -r _ unit file line _ old new test <<< "$row"

# The baseline is copied to the same relative place in the copy. The root,
# IPv6 probe and part-two benches keep one folder per build under their own
# folder.
base=$(dirname "$binary")
case "$test" in
  unit_root | unit_probe_v6 | unit_part2) base=$(dirname "$base") ;;
esac

# The folders of the other binaries are copied as well, so that they too
# compile only what the fault changes
folders=("$base")
for each in "${binaries[@]}"; do
  folder=$(dirname "$each")
  case "$folder" in
    "$base" | "$base"/*) ;;
    *) folders+=("$folder") ;;
  esac
done
for folder in "${folders[@]}"; do
  case "$folder" in
    /* | *..*) record "baseline folder $folder is not inside the repository" ;;
  esac
done
for each in "${binaries[@]}"; do
  [ -x "$each" ] || record "no baseline build $each"
done
case "$test" in
  unit_allocator) target=$test; settings=(UNIT_ALLOC_DIR="$base") ;;
  unit_alloc_mux) target=$test; settings=(UNIT_ALLOC_MUX_DIR="$base") ;;
  unit_csr) target=$test; settings=(UNIT_CSR_DIR="$base") ;;
  unit_part2) target=$test; settings=(UNIT_PART2_DIR="$base") ;;
  unit_root) target=$test; settings=(UNIT_ROOT_DIR="$base") ;;
  unit_probe_v6) target=$test; settings=(UNIT_PROBE_V6_DIR="$base") ;;
  *)
    target=dv-run-$test
    dv_build=$(dirname "$base")
    settings=(DV_BUILD="$dv_build")
    grep -q -x pass "$dv_build/$test.result" 2>/dev/null || record "test fails without the fault"
    ;;
esac

copy=$work/$id
rm -rf "$copy"
mkdir -p "$copy"
for part in Makefile rtl dv formal model syn; do
  [ -e "$part" ] && cp -r "$part" "$copy"/
done

# The drawn line must still be there, unchanged. Edits above it may have
# moved it, so the nearest exact match in the same file is taken.
moved=$(OLD_TEXT="$old" awk -v want="$line" '{ text = $0; sub(/^[ \t]*/, "", text) }
  text == ENVIRON["OLD_TEXT"] { d = NR - want; if (d < 0) d = -d
    if (best == "" || d < bestd) { best = NR; bestd = d } }
  END { print best }' "$file")
[ -n "$moved" ] || record "line gone"
indent=$(sed -n "${moved}p" "$file" | sed 's/\S.*//')
NEW_TEXT="$indent$new" awk -v n="$moved" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
  "$file" > "$copy/$file"

# Start from the baseline objects. Verilator leaves output files whose text
# is unchanged alone, so only the C++ files that the fault touches compile.
for folder in "${folders[@]}"; do
  mkdir -p "$copy/$folder"
  cp -a "$folder"/. "$copy/$folder"/
  find "$copy/$folder" -name '*.log' ! -name build.log -delete
done

# Build errors, crashes and wall-clock time-outs are never kills
timeout "$limit" make -C "$copy" -s --no-print-directory "${settings[@]}" "${binaries[@]}" \
  > "$copy/build.log" 2>&1
status=$?
[ $status -eq 124 ] && record "time-out"
[ $status -eq 0 ] || record "build error"

timeout "$limit" make -C "$copy" -s --no-print-directory "${settings[@]}" "$target" \
  > "$copy/run.log" 2>&1
status=$?
case "$test" in
  unit_*)
    logs=("$copy/$base"/seed*.log "$copy/run.log")
    if [ $status -eq 0 ]; then result=pass; else result=fail; fi
    ;;
  *)
    logs=("$copy/$dv_build/$test.log")
    result=$(cat "$copy/$dv_build/$test.result" 2>/dev/null || echo none)
    ;;
esac
for folder in "${folders[@]}"; do
  find "$copy/$folder" -type f ! -name '*.log' -delete
done

[ $status -eq 124 ] && record "time-out"
if [ "$result" = fail ]; then
  if grep -q -E '^(ERROR|FAIL|%Error)|%Fatal|[Ww]atchdog|Assertion failed|deadlock|never' \
      "${logs[@]}" 2>/dev/null; then
    record "killed"
  fi
  record "crash"
fi
[ "$result" = pass ] || record "no test result"
if awk -F'\t' -v id="$id" 'NR > 1 && $1 == id && $2 != "" { found = 1 } END { exit !found }' \
    "$waivers"; then
  record "survived, waived"
fi
record "survived"
