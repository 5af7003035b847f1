#!/usr/bin/env bash
# Reads one variant with Yosys and fails on latches, loops, undriven or multiply driven nets.
set -euo pipefail
variant=$1
top=lh_psd_${variant}
out=${BUILD:-build}/elab_${variant}
mkdir -p "$out"
export TMPDIR=/tmp

yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS -f rtl/${top}.f --top ${top}
  hierarchy -check -top ${top}
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
  stat
" > /dev/null

cells=$(awk '/^ *[0-9]+ +cells$/ {n=$1} END {print n}' "$out/yosys.log")
if [ -z "$cells" ]; then
  echo "elab ${variant}: no cell count in the Yosys log" >&2
  exit 1
fi
echo "elab ${variant}: no latch, loop, undriven or multiply driven net (${cells} cells before mapping)"
