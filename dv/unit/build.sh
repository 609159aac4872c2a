#!/usr/bin/env bash
# Builds a unit testbench as verilator --binary does, with the same arguments
set -euo pipefail

jobs=1
mdir=obj_dir
top=
settings=()
arguments=()
while [ $# -gt 0 ]; do
  case "$1" in
    -j) jobs=$2; shift 2 ;;
    -MAKEFLAGS) settings+=("$2"); shift 2 ;;
    --Mdir) mdir=$2; shift 2 ;;
    --top-module) top=$2; arguments+=("$1" "$2"); shift 2 ;;
    *) arguments+=("$1"); shift ;;
  esac
done
[ -n "$top" ] || { echo "build.sh: no --top-module" >&2; exit 1; }

# Verilate beside the object folder and copy over only the files whose text
# changed. Verilator rewrites its makefile on every run, and the runtime
# objects depend on it, so a mutant rebuild would otherwise compile them all.
mkdir -p "$mdir" "${mdir}_verilated"
verilator --cc --exe --main "${arguments[@]}" --Mdir "${mdir}_verilated"
for file in "${mdir}_verilated"/*; do
  cmp -s "$file" "$mdir/${file##*/}" || cp "$file" "$mdir"/
done

make -s --no-print-directory -C "$mdir" -f "V$top.mk" -j "$jobs" ${settings[@]+"${settings[@]}"}
