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
- QRS detection with adaptive thresholds, refractory period, search-back,
  pause decisions, the beat-free watermark and a fixed-delay R-sync pulse.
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
  windows for the QRS detector.
- Heart-rate, pause, ventricular-run, bigeminy and pacer events.
- Beat, event and snippet records in three AXI4 rings with drop and error
  accounting, APB4 registers, a 48-bit timebase, interrupts and a draining
  soft reset.

The documents in `doc/` specify the block: `design.rst` (units, schedule,
messages), `interface.rst` (ports and registers), `model_image.rst`,
`records.rst`, one page per unit, `design_review.rst` and
`known_issues.rst`.

## Tests

The test command, which `.ci/run` calls, is

```
make lint test elab mutants
```

- `make lint` runs Verilator `-Wall` and slang on the shipped build
  (`rtl/rbl_sim.f`); every waiver in `rtl/lint.vlt` carries its reason.
- `make test` builds every testbench with Verilator (assertions on, random
  initial state) and runs every test listed in `dv/lists/*.txt` on fixed
  seeds, in parallel, long whole-path tests first. A test named in
  `dv/known_failures.txt` is listed in the known issues and is reported
  without failing the run. Each top-level test prints the simulated seconds
  per wall second at its end.
- `make elab` reads the whole design into Yosys and fails on a latch, a
  combinational loop, or an undriven or multiply driven net.
- `make mutants` applies each deliberate test bug of `dv/mutants.tsv` to a
  copy of the RTL and runs the test that should catch it.
- `make synth` (outside CI) synthesizes the whole design with the OpenROAD
  flow's synthesis step for ASAP7, maps the history and model store arrays to
  `fakeram7_2048x39` macros, and times the netlist with OpenSTA at the slow
  corner. It fails on negative slack, a missing or unparsed report, a macro
  count other than 10, or an unmapped memory.

The filter design scripts and the conditioning checks use NumPy and SciPy,
which `.ci/run` installs into `build/venv`.

## Measured results

Every figure below was measured by `make test` in the test named, except where the row says otherwise.

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Conditioned sample error against a double-precision model | 2 LSB | 0.5 LSB, every setting, 1-LSB step into 0.05 Hz included | `cond_*` |
| QRS sensitivity and positive predictivity, detector bench | 99.5 % each | 100 % and 100 % over 1,251 beats of the listed records, the paced record `qrs_stats_paced` included. Pulses in diastole, on T waves, in learning and without capture, and weak broad complexes, miss the target in 15 of the 20 `qrs_pacer_*` and `qrs_energy_spread` records (see the known issues) | `qrs_stats_*`, `qrs_pacer_*`, `qrs_energy_spread` |
| Pacer marks in muscle noise bursts of 100 µV RMS | none | none in the listed records, with power up to 8 kHz | `signal_path_pacer_false`, `signal_path_pacer_false_b`, `pacer_wideband_*` |
| QRS sensitivity and positive predictivity, paced records through the pacer path | 99.5 % each | 88.2 % in one measure on each of two short records (missed, see the known issues) | `signal_path_paced_a`, `signal_path_paced_b` |
| R-sync latency from the R apex at the modulator input | under 50 ms | 41.1 to 48.1 ms at 30 to 240 bpm, 43.2 to 43.5 ms on narrow complexes | `qrs_apex_*`, `signal_path_rsync_*` |
| R-sync jitter | one tick | 0.22 ms on narrow complexes, 1.3 to 2.9 ms on mixed records (missed, see the known issues) | `qrs_apex_narrow_low_noise`, `qrs_apex_mix_*`, `signal_path_rsync_*` |
| Verdict after the beat's last feature | 256 cycles | 224 cycles with budget-edge models swapped during 240 ms RR and AXI stalls, 47 cycles with random accepted models | `top_budget_edge`, `top_budget_random`, `tree_latency` |
| Decimator delay | 9 ms | 8.81 ms, the group delay of the linear-phase CIC and FIR tables, computed by `scripts/design_fir.py` (not measured) | |
| Timing branch delay | | 10 ticks at 50 and 60 Hz, every mains harmonic below -107 dB | `decimator_timing_impulse`, `decimator_timing_mains50`, `decimator_timing_mains60` |
| Largest level-5 lifting detail (19-bit field) | below 2^18 | 92,399 | `lifting_full_scale` |
| Cells and area after synthesis for ASAP7 | | 341,203 cells, 79,724 um2 with 10 `fakeram7_2048x39` macros | `make synth` |
| Worst setup slack at the slow corner, 8.192 MHz | 0 or more | 24.7 ns, hold met, before placement (data pins only) | `make synth` |
| Top-level simulation speed | | 0.009 to 0.012 simulated seconds per wall second | every `top_*` test |
| `make test` time | 10 minutes on 8 cores | 3,328 s of wall time on 8 cores (missed, see the known issues) | `make test` |

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | design, file lists `rbl.f` (synthesis) and `rbl_sim.f` (simulation, adds the RAM macro model) |
| `dv/` | reference model, environment, unit and top-level testbenches, test lists, mutant table |
| `doc/` | specification in reStructuredText |
| `scripts/` | filter design, synthetic ECG, test runner, mutant runner |
| `syn/` | elaboration script, RAM macro black box, synthesis configuration, constraints and timing script |
| `sw/` | C register header |
