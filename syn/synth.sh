#!/usr/bin/env bash
# Synthesizes one variant with the OpenROAD flow's Yosys step, then places and times it in OpenROAD.
set -euo pipefail
variant=$1
root=$(cd "$(dirname "$0")/.." && pwd)
design=lh_psd_${variant}
work=${BUILD:-$root/build}/syn_${variant}
cores=${NUM_CORES:-4}
mkdir -p "$work"
export TMPDIR=/tmp

fail() {
  echo "synth ${variant}: $1" >&2
  exit 1
}

# SYNTHESIS
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$design" \
  LH_ROOT="$root" WORK_HOME="$work" FLOW_VARIANT=base NUM_CORES="$cores" synth \
  > "$work/flow.log" 2>&1 || { tail -30 "$work/flow.log"; fail "the flow's synthesis failed"; }

netlist="$work"/results/ihp-sg13g2/"$design"/base/1_2_yosys.v
stat="$work"/reports/ihp-sg13g2/"$design"/base/synth_stat.txt
python3 "$root/syn/unit_table.py" "$stat" "$design" "$variant" > "$work/units.txt" \
  || fail "no unit table from $stat"

# PLACEMENT AND TIMING
print_var() {
  make -s -f "$root/syn/config.mk" -f "$FLOW_HOME/platforms/ihp-sg13g2/config.mk" \
    LH_ROOT="$root" DESIGN_NAME="$design" PLATFORM_DIR="$FLOW_HOME/platforms/ihp-sg13g2" \
    --eval "print: ; @echo \$($1)" print
}
platform="$FLOW_HOME/platforms/ihp-sg13g2"
sram_libs=$(print_var ADDITIONAL_SLOW_LIBS)
sram_lefs=$(print_var ADDITIONAL_LEFS)
dont_use=$(print_var DONT_USE_CELLS)
[ -n "$sram_libs" ] && [ -n "$sram_lefs" ] && [ -n "$dont_use" ] || fail "no macro views or dont-use list"
DESIGN="$design" NETLIST="$netlist" SRAM_LIBS="$sram_libs" SRAM_LEFS="$sram_lefs" \
  TECH_LEF="$platform/lef/sg13g2_tech.lef" SC_LEF="$platform/lef/sg13g2_stdcell.lef" \
  STDCELL_LIB="$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib" PLATFORM_DIR="$platform" \
  DONT_USE_CELLS="$dont_use" REPAIR_TIMING="${REPAIR_TIMING:-1}" SDC="$root/syn/constraint.sdc" \
  openroad -threads "$cores" -exit "$root/syn/timing.tcl" > "$work/timing.log" 2>&1 \
  || { tail -30 "$work/timing.log"; fail "placement or timing failed"; }

# FIGURES
log=$work/timing.log
cells=$(awk '$1 == "total" {print $2}' "$work/units.txt")
area=$(awk '$1 == "total" {print $NF}' "$work/units.txt")
floorplan=$(grep -m1 '^floorplan: ' "$log" || true)
rows=$(grep -m1 '^macro rows: ' "$log" || true)
buffered=$(awk '/^buffers added after the design repair: / {n = $NF} END {print n}' "$log")
fanout=$(grep -m1 '^nets above a fanout of [0-9]*: 0$' "$log" || true)
stages=repaired
[ "${REPAIR_TIMING:-1}" = 1 ] && stages="repaired|timing repaired"
[ -n "$cells" ] && [ -n "$area" ] && [ -n "$floorplan" ] && [ -n "$rows" ] && [ -n "$buffered" ] \
  && [ -n "$fanout" ] \
  || fail "a figure is missing from the reports in $work"

echo "synth ${variant}: ${cells} cells, ${area} mm2 with macros, per unit:"
sed 's/^/  /' "$work/units.txt"
echo "synth ${variant}: ${floorplan#floorplan: }, placed at density 0.65"
echo "synth ${variant}: ${rows}"
echo "synth ${variant}: ${buffered} buffers added on nets that repair_design left above the fanout limit"
echo "synth ${variant}: wire parasitics estimated from the global placement, slow corner, 64 MHz"
IFS='|' read -r -a names <<< "$stages"
missed=()
for stage in "${names[@]}"; do
  slack=$(awk -v s="$stage worst slack " 'index($0, s) == 1 {print $(NF - 1)}' "$log")
  total=$(awk -v s="$stage total negative slack " 'index($0, s) == 1 {print $(NF - 1)}' "$log")
  failing=$(awk -v s="$stage failing endpoints " 'index($0, s) == 1 {print $NF}' "$log")
  placed=$(awk -v s="$stage cell area " 'index($0, s) == 1 {print $(NF - 1)}' "$log")
  paths=$(grep -c "^$stage path [0-9]*: slack " "$log" || true)
  units=$(grep -c "^$stage unit " "$log" || true)
  [ -n "$slack" ] && [ -n "$total" ] && [ -n "$failing" ] && [ -n "$placed" ] && [ "$paths" = 10 ] \
    && [ "$units" = 9 ] || fail "a $stage figure is missing from $log"
  echo "synth ${variant}: ${stage}, worst setup slack ${slack} ns, total ${total} ns," \
    "${failing} failing endpoints, ${placed} mm2 of cells and macros"
  grep "^$stage path [0-9]*: slack " "$log" | sed 's/^/  /'
  grep "^$stage unit " "$log" | sed 's/^/  /'
  if [ "$stage" = "${names[-1]}" ] && awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
    missed+=("worst setup slack ${slack} ns after the ${stage} step")
  fi
done

# CHECKS
# Every check runs and prints before the run fails, so that one report shows every miss.
python3 "$root/syn/tmr_check.py" "$netlist" || missed+=("a voted copy was lost")
python3 "$root/syn/pair_check.py" "$netlist" || missed+=("a compared register pair was lost")
for miss in "${missed[@]}"; do
  echo "synth ${variant}: FAIL: ${miss}" >&2
done
[ "${#missed[@]}" = 0 ] || exit 1
echo "synth ${variant}: passed"
