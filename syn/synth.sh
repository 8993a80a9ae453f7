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

# Unpack the libraries of one corner, without the settings of a calling make
corner_libs() {
  local list lib out=()
  list=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" "print-$1_LIB_FILES" 2> /dev/null \
    | sed -n "s/^$1_LIB_FILES: //p" || true)
  mkdir -p "$work/lib"
  for lib in $list; do
    case $lib in
      *.gz)
        gunzip -c "$lib" > "$work/lib/$(basename "${lib%.gz}")"
        out+=("$work/lib/$(basename "${lib%.gz}")")
        ;;
      *) out+=("$lib") ;;
    esac
  done
  echo "${out[*]}"
}
wc_libs=$(corner_libs WC)
bc_libs=$(corner_libs BC)
[[ -n $wc_libs && -n $bc_libs ]] || { echo "synth: no libraries for the WC or BC corner"; exit 1; }

echo "synth: repairing hold at both corners"
repaired=$(dirname "$netlist")/1_synth_hold.v
rm -f "$repaired"
WC_LIBS=$wc_libs BC_LIBS=$bc_libs NETLIST=$netlist HOLD_NETLIST=$repaired \
  openroad -exit -no_init "$root/syn/hold.tcl" > "$work/hold.log" 2>&1 \
  || { tail -30 "$work/hold.log"; echo "synth: hold repair failed"; exit 1; }
[[ -s $repaired ]] || { echo "synth: no netlist after hold repair"; exit 1; }
hold_buffers=$(sed -n 's/.*Inserted \([0-9]*\) hold buffers.*/\1/p' "$work/hold.log" | tail -1)
grep -q "No hold violations found\|Inserted [0-9]* hold buffers" "$work/hold.log" \
  || { echo "synth: hold repair report unparsed"; exit 1; }
netlist=$repaired

echo "synth: timing the netlist at the slow and fast corners"
WC_LIBS=$wc_libs BC_LIBS=$bc_libs NETLIST=$netlist sta -no_init -exit "$root/syn/sta.tcl" \
  > "$work/sta.log" 2>&1 || { tail -30 "$work/sta.log"; echo "synth: sta failed"; exit 1; }

# Summarize cells, area, macros and the worst paths
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$stat")
area=$(grep -m1 -E "Chip area" "$stat" | awk '{print $NF}')
macros=$(grep -c "fakeram7_2048x39 " "$netlist" || true)
small_macros=$(grep -c "fakeram7_128x64 " "$netlist" || true)
memories=$(grep -cE '\$mem|\$mem_v2' "$stat" || true)
slack() {
  grep -m1 "^worst slack $1 $2 " "$work/sta.log" | awk '{print $NF}'
}
setup_wc=$(slack WC max)
setup_bc=$(slack BC max)
hold_wc=$(slack WC min)
hold_bc=$(slack BC min)
echo "synth: cells $cells, area $area um2, macros $macros fakeram7_2048x39 and $small_macros fakeram7_128x64"
echo "synth: ${hold_buffers:-0} hold buffers inserted"
echo "synth: worst setup slack $setup_wc ps at WC and $setup_bc ps at BC"
echo "synth: worst hold slack $hold_wc ps at WC and $hold_bc ps at BC"
grep -E "^sta: corner|^Startpoint|^Endpoint|slack \(" "$work/sta.log" | sed -n '1,40p'

status=0
[[ -n $cells && -n $area ]] || { echo "synth: cell report unparsed"; status=1; }
[[ $macros -eq 10 ]] || { echo "synth: $macros fakeram7_2048x39 macros, expected 10"; status=1; }
[[ $small_macros -eq 10 ]] || { echo "synth: $small_macros fakeram7_128x64 macros, expected 10"; status=1; }
[[ $memories -eq 0 ]] || { echo "synth: unmapped memory in the netlist"; status=1; }
for value in "$setup_wc" "$setup_bc" "$hold_wc" "$hold_bc"; do
  if [[ -z $value ]]; then
    echo "synth: timing report unparsed"; status=1
  elif awk "BEGIN{exit !($value < 0)}"; then
    echo "synth: negative slack $value ps"; status=1
  fi
done
[[ $status -eq 0 ]] && echo "synth: PASS" || echo "synth: FAIL"
exit $status
