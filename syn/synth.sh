#!/usr/bin/env bash
# Synthesize rbl_top with the OpenROAD flow and time it at the slow corner
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${1:-$root/build/synth}
mkdir -p "$work"
export RBL_ROOT=$root TMPDIR=/tmp

echo "synth: running the flow's synthesis step in $work"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$work" NUM_CORES="$(nproc)" synth > "$work/synth.log" 2>&1 \
  || { tail -30 "$work/synth.log"; echo "synth: flow failed"; exit 1; }

netlist=$work/results/asap7/rbl/base/1_synth.v
[[ -s $netlist ]] || netlist=$work/results/asap7/rbl/base/1_2_yosys.v
stat=$(ls "$work"/reports/asap7/rbl/base/synth_stat.txt 2> /dev/null || true)
[[ -s $netlist ]] || { echo "synth: no netlist"; exit 1; }
[[ -n $stat && -s $stat ]] || { echo "synth: no cell report"; exit 1; }

echo "synth: timing the netlist at the slow corner"
# Ask the flow for its slow-corner libraries, without the settings of a calling make
libs=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" print-LIB_FILES 2> /dev/null \
  | sed -n 's/^LIB_FILES: //p' || true)
[[ -n $libs ]] || { echo "synth: no slow-corner libraries"; exit 1; }
gz=$work/lib
mkdir -p "$gz"
sta_libs=()
for lib in $libs; do
  case $lib in
    *.gz) gunzip -c "$lib" > "$gz/$(basename "${lib%.gz}")"; sta_libs+=("$gz/$(basename "${lib%.gz}")") ;;
    *) sta_libs+=("$lib") ;;
  esac
done
STA_LIBS="${sta_libs[*]}" STA_NETLIST=$netlist sta -no_init -exit "$root/syn/sta.tcl" \
  > "$work/sta.log" 2>&1 || { tail -30 "$work/sta.log"; echo "synth: sta failed"; exit 1; }

# Summarize cells, area, macros and the worst paths
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$stat")
area=$(grep -m1 -E "Chip area" "$stat" | awk '{print $NF}')
macros=$(grep -c "fakeram7_2048x39 " "$netlist" || true)
small_macros=$(grep -c "fakeram7_128x64 " "$netlist" || true)
memories=$(grep -cE '\$mem|\$mem_v2' "$stat" || true)
worst_setup=$(grep -m1 "^worst slack max" "$work/sta.log" | awk '{print $NF}')
worst_hold=$(grep -m1 "^worst slack min" "$work/sta.log" | awk '{print $NF}')
echo "synth: cells $cells, area $area um2, macros $macros fakeram7_2048x39 and $small_macros fakeram7_128x64"
echo "synth: worst setup slack $worst_setup ps, worst hold slack $worst_hold ps at the slow corner"
grep -E "^Startpoint|^Endpoint|slack \(" "$work/sta.log" | head -30

status=0
[[ -n $cells && -n $area ]] || { echo "synth: cell report unparsed"; status=1; }
[[ -n $worst_setup && -n $worst_hold ]] || { echo "synth: timing report unparsed"; status=1; }
[[ $macros -eq 10 ]] || { echo "synth: $macros fakeram7_2048x39 macros, expected 10"; status=1; }
[[ $small_macros -eq 10 ]] || { echo "synth: $small_macros fakeram7_128x64 macros, expected 10"; status=1; }
[[ $memories -eq 0 ]] || { echo "synth: unmapped memory in the netlist"; status=1; }
if [[ -n $worst_setup ]] && awk "BEGIN{exit !($worst_setup < 0)}"; then
  echo "synth: negative setup slack"; status=1
fi
if [[ -n $worst_hold ]] && awk "BEGIN{exit !($worst_hold < 0)}"; then
  echo "synth: negative hold slack"; status=1
fi
[[ $status -eq 0 ]] && echo "synth: PASS" || echo "synth: FAIL"
exit $status
