#!/usr/bin/env bash
# Gates and flops of every plm_hash_bank of plm_ds, each counted alone by
# Yosys with its hierarchy kept, through the coarse and fine steps of the flow
# and before ABC, and the sums per group.
#   syn/count_banks.sh WORK
set -euo pipefail
work=${1:?work folder}
yosys=${YOSYS:-yosys}
mkdir -p "$work"

files="rtl/plm_pkg.sv rtl/plm_pipe_if.sv rtl/plm_mem_if.sv rtl/plm_stash_if.sv rtl/plm_keep_reg.sv rtl/plm_ram.sv
  rtl/plm_hash_bank.sv syn/plm_count_bank.sv"

# Name, key bits, data bits, buckets, issue stage and prefix length of every
# bank, at the plm_ds depths
banks=()
for len in $(seq 25 32); do banks+=("v4_$len 32 20 512 6 $len"); done
for len in $(seq 49 64); do banks+=("v6_$len 64 20 256 9 $len"); done
banks+=("root 32 50 4096 2 32")
for slot in 0 1 2 3; do banks+=("link_$slot 136 20 256 7 136"); done

count() {
  local name=$1 key=$2 data=$3 buckets=$4 issue=$5 len=$6
  rm -f "$work/$name.json" "$work/$name.txt"
  "$yosys" -q -l "$work/$name.log" -p "read_verilog -lib syn/fakeram7_2048x39_bb.v; \
    read_slang -DPLM_MACROS -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
    --top plm_count_bank -G KEY_BITS=$key -G DATA_BITS=$data -G BUCKETS=$buckets \
    -G ISSUE_STAGE=$issue -G PREFIX_LEN=$len $(echo $files); \
    hierarchy -check -top plm_count_bank; synth -top plm_count_bank -run :fine; \
    synth -top plm_count_bank -noabc -run fine:check; \
    tee -q -o $work/$name.json stat -json"
  python3 syn/count_units.py "$work/$name.json" plm_count_bank | awk '$1 == "total"' \
    > "$work/$name.txt"
  [ -s "$work/$name.txt" ] || { echo "no count for $name"; exit 1; }
}

for bank in "${banks[@]}"; do
  # shellcheck disable=SC2086
  count $bank
done

printf '%-8s %15s %8s\n' group "gates and flops" flops
for group in v4 v6 root link; do
  cat "$work/${group}"*.txt | tr -d , | awk -v group="$group" \
    '{ gates += $2; flops += $3 } END { printf "%-8s %15d %8d\n", group, gates, flops }'
done
