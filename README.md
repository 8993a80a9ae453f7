# Roblin-ECG

Roblin-ECG is a three-lead heartbeat classification subsystem for a wearable
ECG patch, written in SystemVerilog for one 8.192 MHz clock. It takes the
bitstreams of three delta-sigma modulators, decimates and conditions them,
detects every QRS complex with a fixed-latency R-sync output, computes
integer LeGall 5/3 wavelet features in place, classifies each beat with a
boosted tree ensemble and writes beat records to ring buffers in system
memory over AXI4. Software controls it over APB4.

```
 mod_data_i --> decimator --1 kHz--> cond_engine --> signal_quality --tick bus--> qrs_detector --> rsync_o
                 |    |                                       |                     ^    ^   |
                 |    +--timing branch--------------------------------------------------+    |   | fiducials
                 +--16 kHz--> pacer_detector --blanking windows-------------------------+    |   v
                                  |                           +--> lifting_engine <--reads-- beat_tracker --posts--> tree_engine <-- model_store <-- AXI R
                                  | marks                             (history)                 |   ^  verdicts      |
                                  v                                      ^                      |   +----------------+
                               rhythm <--------- beat records -----------|----------------------+
                                  | events                               | snippet reads        | beat records
                                  v                                      |                      v
                            record_writer <------------------------ snippet_reader <------------+
                                  |
                                  v  AXI AW/W/B (beat, event and snippet rings)

 APB4 <--> rbl_regs (registers, timebase, interrupts, soft reset) --> irq_o
```

## Features

- Modulator clock and capture, a fourth-order CIC per lead and one shared
  FIR engine for both decimation stages, with saturation flags.
- Delta-operator conditioning (0.05 or 0.5 Hz high-pass, 50 or 60 Hz notch,
  40 or 150 Hz low-pass per lead) on one multiply-shift-accumulate datapath,
  with a shadow coefficient bank and commits at the tick boundary.
- Lead-off, saturation, flat-line and muscle-noise flags per lead and tick.
- A returning lead's filter sections restored to the steady state of its
  input, and its join to the detection energy held until its slope is quiet.
- QRS detection with adaptive thresholds, refractory period, search-back,
  pause decisions, the beat-free watermark, a fixed-delay R-sync pulse and a
  count of real-time beats decided too late for it.
- In-place five-level LeGall 5/3 lifting into a 4,096-tick history per lead.
- Three beat slots with RR, coefficient, band-energy, QRS width and amplitude
  features posted the tick they become final.
- Boosted tree evaluation on two lanes as features arrive, verdicts in
  fiducial order, and a loader that checks CRC, structure and the verdict
  budget before an atomic bank swap.
- An R-sync timing branch on the decimator's FIR engine: a 21-tap
  linear-phase FIR that rejects the mains frequency of the notch setting and
  its harmonics, a 13-point least-squares sub-tick fit and R-sync timed to the
  clock cycle, independent of the high-pass and low-pass settings.
- Pacer pulse detection at 16 kHz with marks, a pulse count and blanking
  windows for the QRS detector. A pulse that rails the CIC and returns within
  the longest width is still marked, and a mark is decided only after the
  longest width has passed, so both phases of a biphasic pulse lie inside it.
- Pacer pulse excision on a 64-sample (4.0 ms) delay line per lead between
  the CIC and the FIR engine: each marked pulse is replaced by a straight
  line, and its overshoot is measured and subtracted as an exponential tail,
  against a running 50 or 60 Hz estimate, before the samples reach the FIR
  stages.
- Heart-rate, pause, ventricular-run, bigeminy and pacer events.
- Beat, event and snippet records in three AXI4 rings with drop and error
  accounting, APB4 registers, a 48-bit timebase, interrupts and a draining
  soft reset.

The documents in `doc/` specify the block. Roblin-ECG design covers the
units, the tick schedule and the messages, and Roblin-ECG interface the ports,
registers, resets and start-up. Model image and Records and rings give the
memory formats, and one page per unit follows. Design review, Test plan,
Formal proofs and Known issues complete the set. The C header
`sw/rbl_regs.h` holds the register offsets, fields, reset values and record
fields of the interface.

## Tools

The flow needs GNU Make, GCC, Python 3, Verilator with `verilator_coverage`,
slang, Yosys, SymbiYosys and `shuf`, and uses ccache where it is installed.
The filter design scripts and the conditioning checks import NumPy and SciPy
(`scripts/requirements.txt`). `.ci/run` installs them into `build/venv` and
puts its `bin` folder first on `PATH`, and you can do the same by hand.
`make synth`, `make pnr` and `make gates` also need the OpenROAD flow for
ASAP7, OpenSTA and Icarus Verilog.

The make targets read `BUILD` (build folder, `build` by default), `JOBS`
(parallel jobs, every core by default) and `SEED` (1 by default) where they
use them.

## Tests

The test command, which `.ci/run` calls, is

```
make lint elab test coverage formal mutants
```

- `make lint` runs Verilator `-Wall` and slang on the shipped build
  (`rtl/rbl_sim.f`); every waiver in `rtl/lint.vlt` carries its reason.
- `make test` is the CI tier. It builds every testbench once with Verilator
  (assertions on, random initial state, line, branch and cover point counts)
  and runs every test listed in `dv/lists/*.txt` on fixed seeds, in parallel,
  longest first: every unit bench's directed and random tests, a shorter test
  for every target of the requirements, the shortest signal path records and,
  at the top level, the end-to-end path, the corner cases, the resets, the
  verdict budget, one R-sync rate and one paced record. A test named in
  `dv/known_failures.txt` is listed in the known issues, and the file gives
  the message with which it is expected to fail. The runner reports it as a
  known failure, without failing the run, only when every failure line of its
  log matches that message and its post-check passes. A timeout, a crash, a
  missing build or any other failure fails the run. The runner prints each test's CPU seconds, the CPU
  seconds of every build, the ten longest tests and the sums.
- `make coverage` merges the coverage data of the last `make test` and fails
  below 90 % of lines or branches for the whole design, or on a cover point
  with no hits. It reports every unit and every cover point, and every
  exclusion is in `dv/coverage_waivers.txt` with its reason.
- `make formal` runs the SymbiYosys proofs of `formal/` (see Formal proofs),
  and an undecided or timed-out proof fails.
- `make regress` (outside CI) runs every test of the project: the CI tier
  and the lists of `dv/lists/regress/`, which hold the long statistical
  records (QRS statistics, R-sync spread on mixed records and over every
  filter setting, the paced records through the pacer path, pacer marks in
  noise), the signal path records past about 100 CPU seconds and the other
  top-level tests. Run it in full before a release, and the lists behind a
  unit or model whenever that unit or model changes. The test plan gives the
  tier of every test.
- `make elab` reads the whole design into Yosys and fails on a latch, a
  combinational loop, or an undriven or multiply driven net.
- `make mutants` applies each deliberate test bug of `dv/mutants.tsv` to a
  copy of the RTL, builds that copy's unit bench without coverage counters or
  C++ optimisation and runs the one unit test that should catch it, several at
  a time. It prints the build and test CPU seconds of every row, and the test
  plan lists them.
- `make synth` (outside CI) synthesizes the whole design with the OpenROAD
  flow's synthesis step for ASAP7, repairs hold on the netlist at the slow
  (WC) and fast (BC) corners with OpenROAD (`syn/hold.tcl`) and times the
  repaired netlist with OpenSTA at both corners. Nothing is placed at this
  point, so the clock is ideal, wires count as zero, and the repair only
  delays the paths that the port minimum delays and the 50 ps hold
  uncertainty leave short (an input that reaches a flop or a RAM pin through
  one gate or none, for example). The ports are timed like those of a unit
  (see Layout), against the clock edge instead of a reference flop.
  `rbl_ram_sp` places the lifting histories and the node RAMs on
  10 `fakeram7_2048x39` macros, and the FIR histories, the excision delay
  lines and the 64 node words past 2,048 in each lane on 10 `fakeram7_128x64`
  macros. It fails on negative setup or hold slack at either corner, a
  missing or unparsed report, another count of either macro, or an unmapped
  memory.

To run part of the tests, pass list files to the runner, which builds the
testbenches they name and prints a result per test, for example
`bash scripts/run_tests.sh dv/lists/regs.txt` (it reads `BUILD`, `JOBS` and
`SEED` from the environment). `make tb TB=tb_regs` builds one testbench and
`make sim TB=tb_regs ARGS=+test=access` runs one of its tests.

## Measured results

Every figure below was measured by `make test` in the test named, except where the row names `make regress` or another target. The `make regress` figures come from the last run of those tests, which were unchanged when they moved out of CI; `make regress` itself was not run after the move.

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Conditioned sample error against a double-precision model | 2 LSB | 0.5 LSB, every setting, 1-LSB step into 0.05 Hz included | `cond_*` |
| QRS sensitivity and positive predictivity, detector bench | 99.5 % each | 100 % and 100 % over 1,251 beats of the listed records, the paced record `qrs_stats_paced` included. Pulses in diastole, on T waves, in learning and without capture, and weak broad complexes, miss the target in 15 of the 20 `qrs_pacer_*` and `qrs_energy_spread` records (see the known issues) | `make regress`: `qrs_stats_*` (the 40 s `qrs_stats_*_short` records in `make test`); `make test`: `qrs_pacer_*`, `qrs_energy_spread` |
| Pacer marks in muscle noise bursts of 100 µV RMS | none | none in the listed records, with power up to 8 kHz | `make regress`: `signal_path_pacer_false`, `signal_path_pacer_false_b`; `make test`: `pacer_wideband_*` |
| QRS sensitivity and positive predictivity, paced records through the pacer path | 99.5 % each | 94.8 % and 99.3 % over 2,824 beats (ten paced records of 24 s at each of the eight filter settings, pacer detector and excision models, signal model alone, which the RTL signal path matches bit for bit in the excision tests); every miss is a broad complex (missed, see the known issues) | `make regress`: `signal_path_paced_sweep_00` to `signal_path_paced_sweep_07`; `make test`: `signal_path_paced_sweep_short` (84.0 % and 93.3 % over 50 beats) |
| R-sync latency from the R apex at the modulator input | under 50 ms | 47.13 to 47.47 ms at 30 to 240 bpm (47.26 to 47.47 ms on narrow and 47.13 to 47.38 ms on wide complexes), 45.49 to 47.08 ms on the mixed record of `top_rsync_60_short`, and 45.19 to 48.06 ms on the mixed records of `qrs_apex_mix_*` in `make regress`. Each of these tests fails on a pulse at 50 ms or later | `make test`: `qrs_apex_narrow_*`, `qrs_apex_wide_*`, `top_rsync_60_short`; `make regress`: `qrs_apex_mix_*`, `signal_path_rsync_*` |
| R-sync jitter | one tick | 0.22 ms on narrow complexes, 1.58 ms on the mixed record of `top_rsync_60_short`, 1.3 to 2.9 ms on the mixed records of `make regress` (missed, see the known issues) | `make test`: `qrs_apex_narrow_low_noise`, `top_rsync_60_short`; `make regress`: `qrs_apex_mix_*`, `signal_path_rsync_*`, `top_rsync_60`, `top_rsync_120`, `top_rsync_240` |
| Verdict after the beat's last feature | 256 cycles | 224 cycles with budget-edge models swapped during 240 ms RR and AXI stalls, 47 cycles with random accepted models | `top_budget_edge`, `top_budget_random`, `tree_latency` |
| Decimator delay | 9 ms for the CIC and FIR stages | 8.81 ms, the group delay of the linear-phase CIC and FIR tables, computed by `scripts/design_fir.py` (not measured), plus exactly 4.0 ms (32,768 cycles) in the excision delay line | |
| Timing branch delay | | 10 ticks at 50 and 60 Hz, every mains harmonic below -107 dB | `decimator_timing_impulse`, `decimator_timing_mains50`, `decimator_timing_mains60` |
| Largest level-5 lifting detail (19-bit field) | below 2^18 | 92,399 | `lifting_full_scale` |
| Cells and area after synthesis for ASAP7 | | 304,079 cells, 75,707 um2 with 10 `fakeram7_2048x39` and 10 `fakeram7_128x64` macros, and 5,951 hold buffers (0.8 % of the area) after the hold repair, on RTL a7c2601 | `make synth` |
| Worst setup slack at 8.192 MHz | 0 or more | 9.2 ns at WC and 73.7 ns at BC, on RTL a7c2601. The worst paths all start at the reset synchronizer, whose output net has no buffer before placement | `make synth` |
| Worst hold slack, ports at 30 ps minimum input and -10 ps minimum output delay | 0 or more | 22.6 ps at WC and 6.2 ps at BC after the hold repair, on RTL a7c2601. Before the repair the worst was -70.0 ps at WC (an AXI read data input straight into a RAM macro) with 6,318 endpoints short at one corner or the other | `make synth` |
| Top-level simulation speed | | 130 CPU seconds per simulated second with coverage counting and 149 without, against 151 and 168 for a run alongside it of the testbench without link-time optimisation and with waiting pin drivers. Measured on `top_smoke` (4.44 s simulated) by the `make test` runner, three simulations at a time on an 8-core machine loaded by other jobs, so an idle core needs fewer CPU seconds | `top_smoke` |
| Top-level testbench build | | 602 CPU seconds with coverage counting and 258 without, from an empty ccache with `JOBS=2`, against 698 and 355 without link-time optimisation, on the same loaded machine | `make tb TB=tb_top` |
| `make mutants` time | | 622 CPU seconds (504 user and 117 system) and 5.2 minutes for 39 rows, all killed, with `JOBS=2` from an empty ccache on an 8-core machine shared with other jobs (65 % ccache hits). The earlier runner, with coverage counters and the product C++ levels, took 1,866 CPU seconds and 33 minutes in the same way, 784 of them in the three pacer builds | `/usr/bin/time -v make mutants BUILD=build JOBS=2` |
| `make test` time | 10 minutes on 8 cores | 27 minutes (1,636 s) and 4,772 CPU seconds (3,684 in tests, 1,088 in builds) for 266 tests, 250 passed and 16 known failures, with `JOBS=6` on the eight cores while two unit layouts ran on three and two of them, inside a whole `.ci/run` of 1af5564 from a clean clone with an empty HOME (missed, see the known issues). That whole run took 31 minutes and 5,610 CPU seconds (5,390 user and 219 system), 258 checks passed and 0 failed | `JOBS=6 /usr/bin/time -v bash .ci/run` |
| Whole `.ci/run` | 9,000 CPU seconds, and 100 minutes under `taskset -c 0,1` | 5,348 CPU seconds (5,135 user and 213 system) and 48.1 minutes under `taskset -c 0,1`, from a clean clone of dbbb301 with an empty HOME, 258 checks passed and 0 failed. Of the total, `make test` took 2,557 s of wall time and 4,574 CPU seconds (3,574 in tests, 1,000 in builds), `make mutants` 293 s, `make formal` 17 s and lint, elab and coverage 11 s together. A unit layout ran on four of the other six cores during the run. The run of 64df345, made while two layouts filled the memory and the swap, took 10,416 CPU seconds and 93.5 minutes. The latest tree was not timed under `taskset -c 0,1`. Its run from a clean clone of b05bcad with an empty HOME and `JOBS=3` (the mutant step read the table of 3f4868c, the only later change to `rtl`, `dv` or `scripts`), on the eight cores while a unit layout and `make gates` ran beside it, took 7,384 CPU seconds (7,107 user and 277 system) and 41.3 minutes, 274 checks passed and 0 failed, of which `make test` took 2,256 s of wall time and 6,335 CPU seconds (5,159 in tests, 1,176 in builds) for 282 tests, 266 passed and 16 known failures | `taskset -c 0,1 /usr/bin/time -v bash .ci/run` |

## Layout

`make pnr` (outside CI) lays out the design unit by unit with the stock
OpenROAD flow for ASAP7, because the whole block (304,079 cells in `make synth`) is far past
the 40,000 cells that the flow routes in a session. Every unit uses one
configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/constraints.sdc`). `make pnr UNIT=rbl_regs` lays out one unit, and
`make pnr` lays out every unit, smallest first. `syn/pnr_report.sh` prints one
line per unit and fails on a missing or unparsed report, an unrouted net, a
router DRC violation, or negative setup or hold slack at the slow (WC) or fast
(BC) corner. The flow needs `FLOW_HOME`.

The clock is 8.192 MHz (122,070 ps) with 500 ps setup and 50 ps hold
uncertainty. Every port is timed as if a register on the same clock tree sat
on the other side. The port delays are referred to the clock pin of one flop
of the unit (`-reference_pin`, the first flop that OpenSTA lists). Once the
clock is propagated they start from the tree latency of that flop at each
corner, so the minimum delays are only the clock-to-output time (30 ps) and the
hold time (10 ps) of the neighbouring register.

| Delay | Value |
| --- | --- |
| Input and output, maximum | 36,621 ps (30 % of the cycle) |
| Input, minimum | 30 ps |
| Output, minimum | -10 ps |

OpenSTA keeps one reference pin for each port and clock, so the maximum delays
are referred to the same flop. Their value is unchanged, and they move by the
tree latency, well under 1 ns against 36.6 ns. The 50 ps hold uncertainty covers the skew
between the reference flop and the register of the neighbouring unit, which a
unit layout cannot see. Before clock tree synthesis the clock is ideal and the
delays start from the clock edge.

The flow keeps the reference pin in the constraints that it writes at every
stage. In `make pnr UNIT=rbl_qrs_span` the reference flop's clock arrived at
81 ps at WC and 42 ps at BC after routing, and the worst hold paths of both
corners started there. The earlier minimum delays (100 ps and -80 ps from the
ideal edge) modelled the fast corner only, so every input took hold buffers at
the slow corner. On the same RTL, hold repair of `rbl_snippet_reader` started
from a worst slack of -64 ps on 336 endpoints and inserted 972 buffers with
those delays, and from -13 ps on 345 endpoints with 904 buffers with the
delays of the table.

Hold is repaired to 25 ps, because the clock tree after extraction is up to
20 ps faster at the fast corner than the flow's estimate. The repair may insert
as many buffers as the unit has instances, instead of the flow's fifth, because
a small unit with wide registered ports needs more (`rbl_qrs_output` needed
more than half its instance count with the earlier delays).

Synthesis keeps the 512 by 15 sine table of the excision tracker (7,680 bits)
as an inferred memory, above the flow's limit of 4,096 bits. The table is
constant and maps to gates, so both configurations raise
`SYNTH_MEMORY_MAX_BITS` to exactly its size, and a larger memory outside the
RAM wrapper still stops synthesis.

The model store and the tree engine are laid out at a reduced size
(`rbl_pnr_pkg::ReducedCfg`: 16 trees, 16 features and 16 node words past the
macro in each lane), because at full size they synthesize to 50,547 and 80,566
cells. Their node RAMs keep the full 2,048-word macros, and the reduced model
store keeps its 16 node words past the macro (512 bits) in flops. The full-size
model store took 86,758 cells before its 64 node words past the macro moved to
`fakeram7_128x64` macros. The figure of 50,547 comes from the flow's `synth`
target with `syn/pnr/config.mk`, `RBL_UNIT=rbl_model_store` and
`DESIGN_NAME=rbl_model_store`.

The QRS detector (43,647 cells) is laid out by its child modules, because no
field of `rbl_cfg_t` makes it smaller. Its ports and the package types behind
them carry exactly three leads. `make pnr UNIT=rbl_qrs_detector` lays out the
seven children of the detector, and you can also name one child alone, for
example `make pnr UNIT=rbl_qrs_fit`. A child keeps its default parameters,
which are the values that its parent passes, and its ports are constrained like
those of a unit. `rbl_qrs_join` and `rbl_qrs_rsync` are not children of the detector
itself. They are laid out inside `rbl_qrs_front` and `rbl_qrs_output`, which
instantiate them. The cell counts below come from the synthesis step of
`make pnr UNIT=...` for each child.

| Parent | Child | Cells |
| --- | --- | --- |
| `rbl_qrs_detector` | `rbl_qrs_output` | 2,183 |
| | `rbl_qrs_span` | 2,184 |
| | `rbl_qrs_search` | 2,939 |
| | `rbl_qrs_fit` | 8,531 |
| | `rbl_qrs_decision` | 11,622 |
| | `rbl_qrs_timing` | 12,845 |
| | `rbl_qrs_front` | 13,018 |

Note that logic of the detector outside its children is not laid out, and a
path through it is timed only by `make synth`. This is only the lead selection
(three AND gates), because the tick capture, the signal and noise levels, the
thresholds and the detection state are in `rbl_qrs_decision`. The children
together take 53,322 cells, more than the 43,647 that the detector took
synthesized whole on earlier RTL, because synthesis of a child alone cannot share logic across its ports.

The decimator is laid out whole, with its excision unit. Its FIR engine places
each of its three 128-word histories of 24 bits on one `fakeram7_128x64`
macro, whose LEF gives 16.72 by 21.60 um (361 um2), and the excision delay
line of each lead takes one more, so the unit holds six macros. Before
excision the flow's `synth` target with `syn/pnr/config.mk` and
`RBL_UNIT=rbl_decimator` gave 18,967 cells, and with the histories in flops the
decimator took 60,555 cells.

The two-flop reset synchronizer is left to the top level.

| Unit | Cells | Area (um2) | Setup slack WC / BC | Hold slack WC / BC | Hold buffers | Result | RTL | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rbl_snippet_reader` | 2,780 | 447 | 47.8 / 48.1 ns | 69.1 / 20.2 ps | 905 | routed, 0 DRC | 1fda4ef | `make pnr UNIT=rbl_snippet_reader` |
| `rbl_regs` | 4,699 | 890 | 47.3 / 47.8 ns | 61.5 / 18.5 ps | 2,104 | routed, 0 DRC | c97be3c | `make pnr UNIT=rbl_regs` |
| `rbl_rhythm` | 5,258 | 1,037 | 84.2 / 84.6 ns | 71.3 / 18.1 ps | 237 | routed, 0 DRC | 1fda4ef | `make pnr UNIT=rbl_rhythm` |
| `rbl_signal_quality` | 10,255 | 1,396 | 83.5 / 84.3 ns | 71.9 / 16.8 ps | 718 | routed, 0 DRC | 5284330 | `make pnr UNIT=rbl_signal_quality` |
| `rbl_record_writer` | 23,253 | 3,830 | 46.8 / 47.6 ns | 52.8 / 13.9 ps | 7,141 | routed, 0 DRC | 06d9b55 | `make pnr UNIT=rbl_record_writer` |
| `rbl_cond_engine` | 23,721 | 3,463 | 47.7 / 48.0 ns | 76.7 / 20.4 ps | 329 | routed, 0 DRC | 384dbe8, a22a52c | `make pnr UNIT=rbl_cond_engine` |
| `rbl_qrs_output` (QRS detector) | 2,183 | 484 | 84.2 / 84.6 ns | 77.3 / 21.1 ps | | routed, 0 DRC | 37ba5df | `make pnr UNIT=rbl_qrs_output` |
| `rbl_qrs_span` (QRS detector) | 2,184 | 260 | 46.5 / 47.5 ns | 69.8 / 21.5 ps | | routed, 0 DRC | 37ba5df | `make pnr UNIT=rbl_qrs_span` |
| `rbl_qrs_search` (QRS detector) | 2,939 | 425 | 47.4 / 47.9 ns | 74.7 / 20.0 ps | | routed, 0 DRC | 37ba5df | `make pnr UNIT=rbl_qrs_search` |
| `rbl_qrs_fit` (QRS detector) | 8,531 | 950 | 83.6 / 84.3 ns | 84.6 / 19.3 ps | | routed, 0 DRC | 37ba5df | `make pnr UNIT=rbl_qrs_fit` |
| `rbl_qrs_decision` (QRS detector) | 11,622 | 1,391 | 45.7 / 47.1 ns | 73.7 / 19.0 ps | 1,080 | routed, 0 DRC | 70f67c2 | `make pnr UNIT=rbl_qrs_decision` |
| `rbl_qrs_front` (QRS detector) | 13,018 | 1,767 | 84.1 / 84.6 ns | 72.1 / 19.6 ps | | routed, 0 DRC | 37ba5df | `make pnr UNIT=rbl_qrs_front` |
| `rbl_qrs_timing` (QRS detector) | 12,845 | 2,029 | 47.3 / 47.8 ns | 74.4 / 15.5 ps | | routed, 0 DRC | 37ba5df | `make pnr UNIT=rbl_qrs_timing` |
| `rbl_pacer_detector` | 15,998 | 2,015 | 80.1 / 82.8 ns | 69.2 / 16.0 ps | | routed, 0 DRC | 37ba5df | `make pnr UNIT=rbl_pacer_detector` |
| `rbl_decimator` | 42,368 | 7,961 | 83.9 / 84.4 ns | 76.6 / 4.1 ps | 1,319 | routed, 0 DRC | c302978 | `make pnr UNIT=rbl_decimator` |
| `rbl_lifting_engine` | 6,491 | 21,519 | 47.8 / 48.0 ns | 46.9 / 8.9 ps | 2,906 | routed, 0 DRC | 4b8c336 | `make pnr UNIT=rbl_lifting_engine` |
| `rbl_beat_tracker` | 35,885 | 5,710 | 47.0 / 47.7 ns | 78.3 / 13.3 ps | 2,063 | routed, 0 DRC | 64df345 | `make pnr UNIT=rbl_beat_tracker` |
| `rbl_tree_engine` (reduced) | 25,198 | 3,574 | 82.8 / 84.0 ns | 73.5 / 19.3 ps | 4,694 | routed, 0 DRC | 64df345 | `make pnr UNIT=rbl_tree_engine` |
| `rbl_model_store` (reduced) | 26,354 | 18,319 | 47.4 / 47.8 ns | 73.9 / 13.7 ps | 9,070 | routed, 0 DRC | a956d52 | `make pnr UNIT=rbl_model_store` |

Cells are counted after synthesis, and the area is that of the placed cells,
hold buffers and RAM macros included. The hold buffers are those of the clock
tree step and of global routing together, and the count of the 37ba5df rows
was not recorded. The RTL column names the commit of the RTL and, where it
differs, that of the constraint file (a22a52c introduced the reference pin,
and every later commit has the constraint file of today).

The layouts were made on several commits. The record writer (06d9b55), the
decimator (c302978), the QRS decision stage (70f67c2) and the signal quality
unit (5284330) were laid out on the RTL they have today, apart from the
lead restore delay in the package, which only the signal quality unit uses.
The conditioning engine (384dbe8), the pacer detector and the other children
of the QRS detector (37ba5df) have had no RTL change since, apart from types,
functions and constants added to the package that they do not use. The
rhythm and snippet reader units were laid out again on 1fda4ef for that
reason and gave the same figures in every column. The beat tracker was laid
out on 64df345, before five functions of it and of the lifting engine were
rewritten to return once for coverage, and Yosys proved each changed module
equal before and after the rewrite (`equiv_simple` and `equiv_induct`). The
lifting engine was laid out again after the rewrite and gave the same figures
in every column. The model store (a956d52) and the register block (c97be3c)
have the RTL of today.

`make gates` (outside CI, after `make synth` with the same `BUILD`) checks the
synthesized netlist in two simulations that run side by side.

- Icarus runs the netlist with the ASAP7 cell models from an unknown state,
  with no random initial values. The check fails if `pready`, `pslverr`, any
  AXI valid or ready, `irq_o`, `rsync_o` or `mod_clk_o` is X or Z in reset or
  in the 512 cycles after, and it reads the ID register.
- Verilator runs the top-level test `gates` on a two-state copy of the
  netlist. Yosys replaces every cell by its function, gives the nets short
  names and maps the logic between the flops to simple gates with ABC. These
  steps keep the logic equivalent and shorten the Verilator build and run.
  The test covers register accesses, three model loads over AXI (a bad CRC,
  a node that points to itself and the model of the test) and a beat record
  compared with the reference model. It sets `LEARN_TICKS` to its floor of
  674 ticks, so it ends after about 1.2 s of ECG.

A missing or stale netlist, missing cell models, a crash or a step past its
limit fails. The limits count CPU seconds (`GATES_RESET_LIMIT`,
`GATES_BUILD_LIMIT` and `GATES_TEST_LIMIT`, by default 3,600, 10,800 and
21,600), so a loaded machine slows a step down without failing it. The script
prints the wall and CPU time of every step.

| Step | Result | Wall time | CPU | Peak memory |
| --- | --- | --- | --- | --- |
| Icarus build of the reset check | built | 31 s | 32 s | 3.4 GB |
| Reset check from X in Icarus | PASS, ID read back, 32 `mod_clk_o` periods in 512 cycles | 110 s | 103 s | 1.3 GB |
| Yosys flattening and ABC mapping | 321,911 Yosys cells | 342 s | 365 s | 4.9 GB |
| Verilator, with C++ functions split at 500 statements | 103 MB of C++ | 128 s | 134 s | 1.8 GB |
| C++ compile on two jobs | built | 143 s | 261 s | 0.8 GB |
| Top-level test `gates` | PASS, 9,939,542 cycles (1.21 s of ECG), two fiducials and two `rsync_o` pulses as in the model, the beat record equal to the reference model | 2,969 s | 2,950 s | 18 MB |

The rows were measured by `make gates BUILD=build JOBS=2` under `nice -n 5`
on the netlist of `make synth` for RTL a7c2601 (304,079 cells and 5,951 hold
buffers, 310,010 cells in the netlist; the synthesis and hold repair took
25.3 minutes of wall time and 5.7 GB), while unit layouts and the CI run shared
the eight cores. The whole `make gates` took 59.7 minutes and 3,847 CPU
seconds, and its largest process 5.0 GB. The reset check runs beside the
flattening, so about 6.2 GB were in use together. The later commits change no
RTL.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | design, file lists `rbl.f` (synthesis) and `rbl_sim.f` (simulation, adds the RAM macro models) |
| `dv/` | reference model, environment, unit and top-level testbenches, test lists, mutant table |
| `doc/` | specification in reStructuredText |
| `scripts/` | filter design, synthetic ECG, test runner, mutant runner |
| `syn/` | elaboration script, RAM macro black boxes, synthesis configuration, constraints, hold repair and timing scripts |
| `sw/` | C register header |
