#!/usr/bin/env bash
# Synthesizes one variant with the OpenROAD flow's Yosys step and times it with OpenROAD's STA.
set -euo pipefail
variant=$1
root=$(cd "$(dirname "$0")/.." && pwd)
design=lh_psd_${variant}
work=${BUILD:-$root/build}/syn_${variant}
mkdir -p "$work"
export TMPDIR=/tmp

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$design" \
  LH_ROOT="$root" WORK_HOME="$work" FLOW_VARIANT=base synth > "$work/flow.log" 2>&1 \
  || { tail -30 "$work/flow.log"; exit 1; }

netlist="$work"/results/ihp-sg13g2/"$design"/base/1_2_yosys.v
sram_libs=$(make -s -f "$root/syn/config.mk" LH_ROOT="$root" DESIGN_NAME="$design" \
  --eval 'print: ; @echo $(ADDITIONAL_SLOW_LIBS)' print)

platform="$FLOW_HOME/platforms/ihp-sg13g2"
sram_lefs=$(echo "$sram_libs" | tr ' ' '\n' | sed 's@/lib/\(.*\)_slow_1p08V_125C.lib@/lef/\1.lef@')
DESIGN="$design" NETLIST="$netlist" SRAM_LIBS="$sram_libs" SRAM_LEFS="$sram_lefs" \
  TECH_LEF="$platform/lef/sg13g2_tech.lef" SC_LEF="$platform/lef/sg13g2_stdcell.lef" \
  STDCELL_LIB="$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib" \
  SDC="$root/syn/constraint.sdc" openroad -exit "$root/syn/timing.tcl" > "$work/timing.log" 2>&1 \
  || { tail -30 "$work/timing.log"; exit 1; }

stat="$work"/reports/ihp-sg13g2/"$design"/base/synth_stat.txt
cells=$(awk -v top="$design" '/=== design hierarchy ===/ {h = 1} h && $3 == top {print $1; exit}' "$stat")
area=$(awk -F': ' '/Chip area for top module/ {printf "%.0f", $2}' "$stat")
slack=$(awk '/^worst slack/ {print $3}' "$work/timing.log")
buffered=$(awk '/^buffered worst slack/ {print $4}' "$work/timing.log")
if [ -z "$cells" ] || [ -z "$area" ] || [ -z "$slack" ] || [ -z "$buffered" ]; then
  echo "synth ${variant}: a figure is missing from the reports in $work" >&2
  exit 1
fi
echo "synth ${variant}: ${cells} cells, ${area} um2 with macros, at 64 MHz and the slow corner"
echo "synth ${variant}: worst setup slack ${slack} ns unbuffered, ${buffered} ns with high-fanout nets buffered"
python3 "$root/syn/tmr_check.py" "$netlist"
grep -A 14 "^Ten worst buffered" "$work/timing.log"
