#!/usr/bin/env bash
# Gate-level checks of the synthesized netlist
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build}
jobs=${JOBS:-$(nproc)}
seed=${SEED:-1}
work=$build/gates
netlist=$build/synth/results/asap7/rbl/base/1_synth_hold.v
stdcell=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
libs=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
ram_models="$root/rtl/models/fakeram7_2048x39.sv $root/rtl/models/fakeram7_128x64.sv"
reset_limit=${GATES_RESET_LIMIT:-3600}
build_limit=${GATES_BUILD_LIMIT:-10800}
test_limit=${GATES_TEST_LIMIT:-21600}
cd "$root"
mkdir -p "$work"
rm -f "$work"/*.time

# Run a step under a limit in CPU seconds rather than wall time, because the machine is shared and
# a loaded one only slows the step down. GNU time keeps the wall and CPU seconds, children
# included, and the peak memory of the largest process.
timed() {
  local name=$1
  local seconds=$2
  shift 2
  "$gnu_time" -f '%e %U %S %M' -o "$work/$name.time" \
    bash -c 'ulimit -t "$1" && shift && exec "$@"' limited "$seconds" "$@"
}

# Name a status that the CPU limit caused
over_limit() {
  [[ $1 -eq 137 || $1 -eq 152 ]]
}

# Print the wall and CPU seconds and the peak memory of a step
took() {
  tail -1 "$work/$1.time" | awk '{printf "%.0f s wall, %.0f s CPU, %.0f MB peak", $1, $2 + $3, $4 / 1024}'
}

# Stop a process and every process under it, the children first
stop_tree() {
  local child
  for child in $(pgrep -P "$1"); do
    stop_tree "$child"
  done
  kill "$1" 2> /dev/null
}

fail() {
  [[ -n ${reset_pid:-} ]] && stop_tree "$reset_pid"
  echo "gates: $1"
  echo "gates: FAIL"
  exit 1
}

# Find the netlist and the cell models. The flow reads the RTL into its first result file.
[[ -s $netlist ]] || fail "no netlist in $build/synth, run make synth BUILD=$build first"
read_mark=$(dirname "$netlist")/1_1_yosys_canonicalize.rtlil
[[ -e $read_mark ]] || read_mark=$netlist
newer=$(find rtl syn/config.mk syn/constraints.sdc syn/hold.tcl syn/read_netlist.tcl -newer "$read_mark" \
  \( -name '*.sv' -o -name '*.f' -o -name '*.mk' -o -name '*.sdc' -o -name '*.tcl' \) | head -3 | tr '\n' ' ')
[[ -z $newer ]] || fail "netlist older than $newer, run make synth BUILD=$build again"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
gnu_time=/usr/bin/time
"$gnu_time" -f '%M' -o /dev/null true 2> /dev/null || fail "no GNU time in /usr/bin to measure the steps"
cells=$(ls "$stdcell"/*RVT*.v 2> /dev/null)
sequential=$(ls "$stdcell"/*SEQ_RVT*.v 2> /dev/null)
sequential_lib=$(ls "$libs"/asap7sc7p5t_SEQ_RVT_TT_*.lib 2> /dev/null | head -1)
[[ -n $cells && -n $sequential && -s $stdcell/empty.v ]] || fail "no ASAP7 cell models in $stdcell"
[[ -n $sequential_lib && -s $libs/fakeram7_2048x39.lib && -s $libs/fakeram7_128x64.lib ]] \
  || fail "no ASAP7 libraries in $libs"
cells="$cells $stdcell/empty.v"
instances=$(grep -cE '^\s+[A-Za-z0-9_]+_ASAP7_75t_R\s' "$netlist")
macros=$(grep -cE '^\s+fakeram7_(2048x39|128x64)\s' "$netlist")
[[ $instances -gt 0 ]] || fail "no ASAP7 cells in $netlist"
echo "gates: $netlist, $instances cells and $macros RAM macros"

# Check reset from X in Icarus, which keeps four states, while Verilator builds the test
reset_check() {
  local status
  # shellcheck disable=SC2086
  timed reset_build "$build_limit" iverilog -g2012 -o "$work/reset.vvp" -s tb_gates_reset -I dv/gates \
    dv/gates/tb_gates_reset.sv "$netlist" $ram_models $cells > "$work/reset_build.log" 2>&1
  status=$?
  grep -v "sorry: ifnone with an edge-sensitive path" "$work/reset_build.log" | tail -20
  [[ $status -eq 0 && -s $work/reset.vvp ]] || { echo "gates reset: Icarus build failed (status $status)"; return 1; }
  echo "gates reset: built in $(took reset_build)"
  timed reset_run "$reset_limit" vvp -n "$work/reset.vvp"
  status=$?
  echo "gates reset: ran in $(took reset_run)"
  over_limit $status && echo "gates reset: stopped at its limit of $reset_limit CPU seconds"
  return $status
}
echo "gates: starting the reset check with Icarus in the background"
reset_check > "$work/reset.log" 2>&1 &
reset_pid=$!

# Flatten the cells into the netlist, because Verilator takes hours to inline 350,000 cell
# instances. Yosys reads neither the specify blocks nor the UDP tables of the cell models, so the
# combinational models are read from copies without specify blocks, the UDP definitions are
# skipped through their include guards, and the flops take the functions of the Liberty file.
# The nets are renamed to short private names and ABC maps the logic between the flops to simple
# gates, because Verilator time grows with name length and gate count. Both steps keep the logic
# equivalent.
echo "gates: flattening the cells with Yosys"
mkdir -p "$work/cells"
combinational=""
for model in $cells; do
  [[ $model == "$sequential" ]] && continue
  sed '/^\s*specify/,/^\s*endspecify/d' "$model" > "$work/cells/$(basename "$model")"
  combinational="$combinational $work/cells/$(basename "$model")"
done
guards=""
for udp in dff_ dff_err_ dff_r_ dff_r_err_ dff_s_ dff_s_err_ dff_sr_0 dff_sr_1 dff_sr_err_ \
  latch_ latch_r_ latch_s_ latch_sr_0 latch_sr_1; do
  guards="$guards -D_udp_def_altos_$udp"
done
flat=$work/rbl_top_flat.v
timed flatten "$build_limit" yosys -q -p "read_verilog $guards $combinational; \
  read_liberty -ignore_miss_func $sequential_lib; read_liberty -lib $libs/fakeram7_2048x39.lib; \
  read_liberty -lib $libs/fakeram7_128x64.lib; \
  read_verilog $netlist; hierarchy -top rbl_top; flatten -noscopeinfo; rename -hide w:* c:*; \
  simplemap; opt -fast; abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX; opt_clean; \
  tee -o $work/flat_stat.txt stat; write_verilog -noattr $flat" > "$work/flatten.log" 2>&1
status=$?
[[ $status -eq 0 && -s $flat ]] || { tail -20 "$work/flatten.log"; fail "Yosys flattening failed (status $status)"; }
flat_cells=$(awk '$NF == "cells" {print $1; exit}' "$work/flat_stat.txt")
echo "gates: flattened to $flat_cells Yosys cells in $(took flatten)"

# Verilate and compile the top-level test apart, to time each step. Verilator is asked for
# functions of about 500 statements, because by default it writes functions of some 12,000 lines
# for a flat netlist and GCC slows down on them far more than linearly. On a unit netlist of
# 41,000 gates this cut the C++ compile by a third and did not slow the simulation.
echo "gates: verilating the top-level test"
rm -rf "$work/tb_gates"
mkdir -p "$work/tb_gates"
# shellcheck disable=SC2086
timed verilate "$build_limit" verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -O2 -j "$jobs" --output-groups $((jobs * 8)) \
  --output-split-cfuncs 500 -CFLAGS -fno-var-tracking -f dv/gates/tb_gates.f "$flat" $ram_models \
  --top-module tb_gates -Mdir "$work/tb_gates" -o Vtb_gates > "$work/tb_gates/build.log" 2>&1
status=$?
if [[ $status -eq 0 ]]; then
  echo "gates: verilated in $(took verilate), compiling on $jobs jobs"
  timed compile "$build_limit" make -C "$work/tb_gates" -f Vtb_gates.mk -j "$jobs" \
    OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2 Vtb_gates >> "$work/tb_gates/build.log" 2>&1
  status=$?
fi
test_result=FAIL
if [[ $status -ne 0 || ! -x $work/tb_gates/Vtb_gates ]]; then
  grep -E "%Error|error:" "$work/tb_gates/build.log" | head -20
  echo "gates: Verilator build failed (status $status)"
else
  echo "gates: compiled in $(took compile), running the test"
  timed test "$test_limit" "$work/tb_gates/Vtb_gates" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    | tee "$work/tb_gates.log"
  status=${PIPESTATUS[0]}
  echo "gates: top-level test ran in $(took test)"
  [[ $status -eq 0 ]] && grep -q "^TEST PASSED" "$work/tb_gates.log" && test_result=PASS
  over_limit $status && echo "gates: top-level test stopped at its limit of $test_limit CPU seconds"
fi
echo "gates: top-level test $test_result"

# Collect the reset check
wait "$reset_pid"
status=$?
cat "$work/reset.log"
reset_result=FAIL
[[ $status -eq 0 ]] && grep -q "^gates reset: PASS" "$work/reset.log" && reset_result=PASS
echo "gates: reset check $reset_result"

# Print the figures of every step that ran
for step in reset_build reset_run flatten verilate compile test; do
  [[ -s $work/$step.time ]] && echo "gates: step $step took $(took $step)"
done

echo "gates: $instances cells, reset check $reset_result, top-level test $test_result"
[[ $reset_result == PASS && $test_result == PASS ]] || { echo "gates: FAIL"; exit 1; }
echo "gates: PASS"
