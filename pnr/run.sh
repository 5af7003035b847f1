#!/usr/bin/env bash
set -euo pipefail
run=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=${BUILD:-$root/build}/pnr
mkdir -p "$work"
export TMPDIR=/tmp

# A run is named after its block, with the flow variant appended for -R (_r), a stage pair of
# the transform (_s1 to _s5) and the logic of a unit outside its submodule blocks (_glue).
block=$run
variant=base
if [[ $run =~ ^(.+)_(r|s[1-5]|glue)$ ]]; then
  block=${BASH_REMATCH[1]}
  variant=${BASH_REMATCH[2]}
fi

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/pnr/config.mk" DESIGN_NAME="$block" LH_ROOT="$root" \
  WORK_HOME="$work" FLOW_VARIANT="$variant" NUM_CORES="${NUM_CORES:-2}" finish \
  > "$work/$run.log" 2>&1 || { tail -30 "$work/$run.log"; echo "pnr $run: the flow failed" >&2; exit 1; }
