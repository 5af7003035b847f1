#!/usr/bin/env bash
set -euo pipefail
run=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=${BUILD:-$root/build}/pnr
mkdir -p "$work"
export TMPDIR=/tmp

# A run named after a block with _r appended builds the block as in Linhares-PSD-R.
block=${run%_r}
variant=base
if [[ $block != "$run" ]]; then
  variant=r
fi

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/pnr/config.mk" DESIGN_NAME="$block" LH_ROOT="$root" \
  WORK_HOME="$work" FLOW_VARIANT="$variant" NUM_CORES="${NUM_CORES:-2}" finish \
  > "$work/$run.log" 2>&1 || { tail -30 "$work/$run.log"; echo "pnr $run: the flow failed" >&2; exit 1; }
