#!/usr/bin/env bash
# Gate-level checks of the synthesized netlist
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build}
jobs=${JOBS:-$(nproc)}
seed=${SEED:-1}
work=$build/gates
netlist=$build/synth/results/asap7/rbl/base/1_synth.v
[[ -s $netlist ]] || netlist=$build/synth/results/asap7/rbl/base/1_2_yosys.v
stdcell=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
libs=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
ram_model=$root/rtl/models/fakeram7_2048x39.sv
reset_timeout=${GATES_RESET_TIMEOUT:-1800}
build_timeout=${GATES_BUILD_TIMEOUT:-10800}
test_timeout=${GATES_TEST_TIMEOUT:-21600}
cd "$root"
mkdir -p "$work"

fail() {
  echo "gates: $1"
  echo "gates: FAIL"
  exit 1
}

# Find the netlist and the cell models. The flow reads the RTL into its first result file.
[[ -s $netlist ]] || fail "no netlist in $build/synth, run make synth BUILD=$build first"
read_mark=$(dirname "$netlist")/1_1_yosys_canonicalize.rtlil
[[ -e $read_mark ]] || read_mark=$netlist
newer=$(find rtl -name '*.sv' -newer "$read_mark" | head -3 | tr '\n' ' ')
[[ -z $newer ]] || fail "netlist older than $newer, run make synth BUILD=$build again"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
cells=$(ls "$stdcell"/*RVT*.v 2> /dev/null)
sequential=$(ls "$stdcell"/*SEQ_RVT*.v 2> /dev/null)
sequential_lib=$(ls "$libs"/asap7sc7p5t_SEQ_RVT_TT_*.lib 2> /dev/null | head -1)
[[ -n $cells && -n $sequential && -s $stdcell/empty.v ]] || fail "no ASAP7 cell models in $stdcell"
[[ -n $sequential_lib && -s $libs/fakeram7_2048x39.lib ]] || fail "no ASAP7 libraries in $libs"
cells="$cells $stdcell/empty.v"
instances=$(grep -cE '^\s+[A-Za-z0-9_]+_ASAP7_75t_R\s' "$netlist")
macros=$(grep -cE '^\s+fakeram7_2048x39\s' "$netlist")
echo "gates: $netlist, $instances cells and $macros RAM macros"

# Reset from X in Icarus, which keeps four states
echo "gates: building the reset check with Icarus"
start=$(date +%s)
# shellcheck disable=SC2086
timeout "$build_timeout" iverilog -g2012 -o "$work/reset.vvp" -s tb_gates_reset -I dv/gates \
  dv/gates/tb_gates_reset.sv "$netlist" "$ram_model" $cells > "$work/reset_build.log" 2>&1
status=$?
grep -v "sorry: ifnone with an edge-sensitive path" "$work/reset_build.log" | tail -20
[[ $status -eq 0 && -s $work/reset.vvp ]] || fail "Icarus build failed (status $status)"
echo "gates: running the reset check"
timeout "$reset_timeout" vvp -n "$work/reset.vvp" | tee "$work/reset.log"
status=${PIPESTATUS[0]}
reset_seconds=$(($(date +%s) - start))
reset_result=FAIL
[[ $status -eq 0 ]] && grep -q "^gates reset: PASS" "$work/reset.log" && reset_result=PASS
[[ $status -eq 124 ]] && echo "gates: reset check timed out after $reset_timeout s"
echo "gates: reset check $reset_result in $reset_seconds s"

# Flatten the cells into the netlist, because Verilator takes hours to inline 350,000 cell
# instances. Yosys reads neither the specify blocks nor the UDP tables of the cell models, so the
# combinational models are read from copies without specify blocks, the UDP definitions are
# skipped through their include guards, and the flops take the functions of the Liberty file.
echo "gates: flattening the cells with Yosys"
start=$(date +%s)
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
timeout "$build_timeout" yosys -q -l "$work/flatten.log" -p "read_verilog $guards $combinational; \
  read_liberty -ignore_miss_func $sequential_lib; read_liberty -lib $libs/fakeram7_2048x39.lib; \
  read_verilog $netlist; hierarchy -top rbl_top; flatten -noscopeinfo; opt_clean; \
  write_verilog -noattr $flat" > /dev/null 2>&1
status=$?
[[ $status -eq 0 && -s $flat ]] || { tail -20 "$work/flatten.log"; fail "Yosys flattening failed (status $status)"; }
echo "gates: flattened in $(($(date +%s) - start)) s"

# One top-level test in Verilator. The model code is about 180 MB of C++, so it is compiled in
# many small groups, and the code that runs once at start-up without optimisation.
echo "gates: building the top-level test with Verilator on $jobs jobs"
start=$(date +%s)
mkdir -p "$work/tb_gates"
timeout "$build_timeout" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-SPECIFYIGN --timescale 1ns/1ps --x-assign unique --x-initial unique -O2 -j "$jobs" \
  --output-groups $((jobs * 16)) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -CFLAGS -fno-var-tracking \
  -f dv/gates/tb_gates.f "$flat" "$ram_model" --top-module tb_gates -Mdir "$work/tb_gates" \
  -o Vtb_gates > "$work/tb_gates/build.log" 2>&1
status=$?
build_seconds=$(($(date +%s) - start))
test_result=FAIL
test_seconds=0
if [[ $status -ne 0 || ! -x $work/tb_gates/Vtb_gates ]]; then
  grep -E "%Error|error:" "$work/tb_gates/build.log" | head -20
  echo "gates: Verilator build failed (status $status) after $build_seconds s"
else
  echo "gates: built in $build_seconds s, running the test"
  start=$(date +%s)
  timeout "$test_timeout" "$work/tb_gates/Vtb_gates" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    | tee "$work/tb_gates.log"
  status=${PIPESTATUS[0]}
  test_seconds=$(($(date +%s) - start))
  [[ $status -eq 0 ]] && grep -q "^TEST PASSED" "$work/tb_gates.log" && test_result=PASS
  [[ $status -eq 124 ]] && echo "gates: top-level test timed out after $test_timeout s"
fi
echo "gates: top-level test $test_result in $test_seconds s of wall time"

echo "gates: $instances cells, reset check $reset_result, top-level test $test_result"
[[ $reset_result == PASS && $test_result == PASS ]] || { echo "gates: FAIL"; exit 1; }
echo "gates: PASS"
