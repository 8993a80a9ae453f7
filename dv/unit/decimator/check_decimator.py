#!/usr/bin/env python3
"""Check a decimator test log against an integer model of the decimator."""

import os
import re
import subprocess
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from excision_model import Excision  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
LEADS = 3
CIC_LATENCY = 2
DELAY_SAMPLES = 64
TICK_LATENCY = 288
TIMING_OFFSET = 68
TIMING_TAPS = 21
TIMING_SHIFT = 20
TIMING_DELAY = 10
CYCLES_PER_TICK = 8192
SAMPLE_MAX = (1 << 23) - 1
SAMPLE_MIN = -(1 << 23)
FULL_SCALE = 9 << 20

# Design figures of the quantized filters, with room for modulator noise
PASSBAND_LOW_DB = -0.0013 - 0.005
PASSBAND_HIGH_DB = 0.0009 + 0.005
ALIAS_LIMIT_DB = -84.3 + 1.0

# Timing branch mains rejection, designed below -107 dB, measured against the tick samples
MAINS_LIMIT_DB = -90.0


def read_table(path):
    """Coefficient sets from the generated table, in the order of its labelled blocks."""
    sets = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            if re.search(r"//\s*(Stage|Timing)", line):
                sets.append({})
            match = re.search(r"6'd(\d+):\s*coef_o\s*=\s*(-?)18'sd(\d+);", line)
            if match and sets:
                value = int(match.group(3)) * (-1 if match.group(2) else 1)
                sets[-1][int(match.group(1))] = value
    lengths = (31, 63, TIMING_TAPS, TIMING_TAPS)
    assert len(sets) == len(lengths), f"table has {len(sets)} coefficient sets"
    return tuple([table[k] for k in range(length)] for table, length in zip(sets, lengths))


def designed_coefficients():
    """Coefficients that scripts/design_fir.py produces now."""
    with tempfile.TemporaryDirectory() as scratch:
        table = os.path.join(scratch, "table.sv")
        text = os.path.join(scratch, "coef.txt")
        subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "design_fir.py"),
                        "--table", table, "--coefficients", text],
                       check=True, stdout=subprocess.DEVNULL)
        with open(text, encoding="ascii") as handle:
            rows = [list(map(int, line.split())) for line in handle]
    return tuple(rows[:4])


def cic_kernel():
    box = np.ones(32, dtype=np.int64)
    kernel = np.array([1], dtype=np.int64)
    for _ in range(4):
        kernel = np.convolve(kernel, box)
    return kernel


def model(bits, first, second):
    """CIC samples, tick samples and flags of one lead from its bit list."""
    x = np.where(np.asarray(bits) == 1, 1, -1).astype(np.int64)
    count = len(x)
    full = np.convolve(x, cic_kernel())[:count]
    cic = full[31::32]

    # Delay the FIR input by the excision line, which starts every run with zero words
    delayed = np.concatenate([np.zeros(DELAY_SAMPLES, dtype=np.int64), cic])[:len(cic)]
    return (cic,) + fir(delayed, first, second)


def fir(delayed, first, second):
    """Tick samples and flags of one lead from the words leaving the excision line."""
    stage1_sum = np.convolve(delayed, np.asarray(first, dtype=np.int64))[:len(delayed)]
    stage1 = (stage1_sum[3::4] + (1 << 15)) >> 16
    assert np.all(np.abs(stage1) < (1 << 23)), "stage 1 left 24 bits"

    stage2_sum = np.convolve(stage1, np.asarray(second, dtype=np.int64))[:len(stage1)]
    raw = (stage2_sum[3::4] + (1 << 17)) >> 18
    clipped = np.clip(raw, SAMPLE_MIN, SAMPLE_MAX)
    return clipped, (clipped != raw).astype(int)


def excise(run, models, first, second, changes, usable_changes):
    """Run the logged span messages through the excision model and filter its words instead."""
    bit_cycles = [cycle for cycle, _ in run["bits"]]
    spans = {n: (onset, edge) for _, n, onset, edge in run["spans"]}
    opens = {n for _, n in run["opens"]}
    excision = Excision()
    words = []
    for j in range(len(bit_cycles) // 32):
        cycle = bit_cycles[32 * j + 31] + CIC_LATENCY
        values = [int(models[lead][0][j]) for lead in range(LEADS)]
        words.append(excision.push(values, mains_at(usable_changes, cycle, 7), j in opens, spans.get(j),
                                   mains_at(changes, cycle)))
    print(f"excision: {excision.counts['spans']} spans, {excision.counts['tails']} tails, "
          f"{excision.counts['kept']} kept, {excision.counts['rejected']} rejected, "
          f"{excision.counts['early']} measured at a close")
    result = []
    for lead in range(LEADS):
        delayed = np.array([w[lead] for w in words], dtype=np.int64)
        result.append((models[lead][0],) + fir(delayed, first, second))
    return result, excision.counts


def timing_model(ticks, mains, timing_sets):
    """Timing branch samples of one lead, with the setting of every tick."""
    ticks = [int(v) for v in ticks]
    out = []
    for t in range(len(ticks)):
        taps = timing_sets[mains[t]]
        total = sum(taps[k] * ticks[t - k] for k in range(TIMING_TAPS) if t - k >= 0)
        value = (total + (1 << (TIMING_SHIFT - 1))) >> TIMING_SHIFT
        out.append(min(max(value, SAMPLE_MIN), SAMPLE_MAX))
    return out


def mains_at(changes, cycle, value=0):
    """Setting the design saw in a cycle, from the logged changes."""
    for when, setting in changes:
        if when > cycle:
            break
        value = setting
    return value


def parse(path):
    runs = []
    current = {"bits": [], "cic": [], "ticks": [], "timing": [], "params": {}, "spans": [], "opens": []}
    params = {}
    changes = []
    usable_changes = []
    name = ""
    with open(path, encoding="ascii") as handle:
        for line in handle:
            field = line.split()
            if not field:
                continue
            tag = field[0]
            if tag == "N":
                name = field[1]
            elif tag == "P":
                params[int(field[1])] = (field[2], float(field[3]), float(field[4]))
                current["params"][int(field[1])] = params[int(field[1])]
            elif tag == "M":
                changes.append((int(field[1]), int(field[2])))
            elif tag == "V":
                usable_changes.append((int(field[1]), int(field[2])))
            elif tag == "X":
                current["spans"].append(tuple(int(v) for v in field[1:5]))
            elif tag == "O":
                current["opens"].append((int(field[1]), int(field[2])))
            elif tag == "U":
                # A stopped tick's timing sample follows the end of its run, before the next run's ticks
                owner = runs[-1] if runs and not current["ticks"] else current
                owner["timing"].append((int(field[1]), [int(v) for v in field[2:5]], int(field[5])))
            elif tag == "B":
                current["bits"].append((int(field[1]), int(field[2])))
            elif tag == "C":
                current["cic"].append((int(field[1]), [int(v) for v in field[2:5]]))
            elif tag == "S":
                current["ticks"].append((int(field[1]), [int(v) for v in field[2:5]],
                                         [int(v) for v in field[5:8]]))
            elif tag == "E":
                current["end"] = int(field[1])
                current["reason"] = field[2]
                runs.append(current)
                current = {"bits": [], "cic": [], "ticks": [], "timing": [], "params": {}, "spans": [],
                           "opens": []}
    return name, params, runs, changes, usable_changes


def timing_horizons(runs):
    """Cycle of the clear, reset or end of the log that ends each run's timing samples.

    A stop leaves the timing passes of a tick already out running, so only the next clear, reset or
    the end of the log cuts them off.
    """
    horizons = []
    for index, run in enumerate(runs):
        later = [r["end"] for r in runs[index:] if r["reason"] != "stop"]
        horizons.append(later[0] if later else run["end"])
    return horizons


def check_run(index, run, first, second, timing_sets, changes, usable_changes, name="", horizon=None):
    errors = 0
    if horizon is None:
        horizon = run["end"]
    bit_cycles = [cycle for cycle, _ in run["bits"]]
    if not bit_cycles:
        for kind in ("cic", "ticks", "timing"):
            if run[kind]:
                print(f"run {index}: {len(run[kind])} {kind} outputs without an accepted bit")
                errors += 1
        print(f"run {index}: no bits, ended by {run['reason']}")
        return errors
    lead_bits = [[(word >> lead) & 1 for _, word in run["bits"]] for lead in range(LEADS)]
    models = [model(bits, first, second) for bits in lead_bits]
    if name == "excision":
        models, counts = excise(run, models, first, second, changes, usable_changes)
        if counts["spans"] == 0 or counts["tails"] == 0:
            print(f"run {index}: nothing was excised")
            errors += 1

    # CIC samples
    expected_cic = []
    for j in range(len(bit_cycles) // 32):
        cycle = bit_cycles[32 * j + 31] + CIC_LATENCY
        if cycle <= run["end"]:
            expected_cic.append((cycle, [int(models[lead][0][j]) for lead in range(LEADS)]))
    if len(expected_cic) != len(run["cic"]):
        print(f"run {index}: {len(run['cic'])} CIC samples, model has {len(expected_cic)}")
        errors += 1
    for number, (want, got) in enumerate(zip(expected_cic, run["cic"])):
        if want != got:
            print(f"run {index} CIC {number}: got {got}, expected {want}")
            errors += 1
            if errors > 10:
                return errors

    # Tick samples and flags
    expected_ticks = []
    for t in range(len(bit_cycles) // 512):
        cycle = bit_cycles[512 * t + 511] + TICK_LATENCY
        if cycle <= run["end"]:
            expected_ticks.append((cycle, [int(models[lead][1][t]) for lead in range(LEADS)],
                                   [int(models[lead][2][t]) for lead in range(LEADS)]))
    if len(expected_ticks) != len(run["ticks"]):
        print(f"run {index}: {len(run['ticks'])} ticks, model has {len(expected_ticks)}")
        errors += 1
    for number, (want, got) in enumerate(zip(expected_ticks, run["ticks"])):
        if want != got:
            print(f"run {index} tick {number}: got {got}, expected {want}")
            errors += 1
            if errors > 10:
                return errors
    for number in range(1, len(run["ticks"])):
        gap = run["ticks"][number][0] - run["ticks"][number - 1][0]
        if gap != CYCLES_PER_TICK:
            print(f"run {index} tick {number}: spacing {gap}")
            errors += 1

    # Timing branch, with the setting sampled in the cycle after each tick strobe
    settings = [mains_at(changes, cycle + 1) for cycle, _, _ in expected_ticks]
    timing = [timing_model(models[lead][1][:len(expected_ticks)], settings, timing_sets)
              for lead in range(LEADS)]
    expected_timing = []
    for t, (cycle, _, _) in enumerate(expected_ticks):
        if cycle + TIMING_OFFSET <= horizon:
            expected_timing.append((cycle + TIMING_OFFSET, [timing[lead][t] for lead in range(LEADS)],
                                    settings[t]))
    if len(expected_timing) != len(run["timing"]):
        print(f"run {index}: {len(run['timing'])} timing samples, model has {len(expected_timing)}")
        errors += 1
    for number, (want, got) in enumerate(zip(expected_timing, run["timing"])):
        if want != got:
            print(f"run {index} timing {number}: got {got}, expected {want}")
            errors += 1
            if errors > 10:
                return errors
    switched = sum(1 for a, b in zip(settings, settings[1:]) if a != b)
    print(f"run {index}: {len(bit_cycles)} bits, {len(run['cic'])} CIC samples, "
          f"{len(run['ticks'])} ticks and {len(run['timing'])} timing samples compared, "
          f"{switched} mains switches, ended by {run['reason']}")
    return errors


def check_stops(runs, horizons, name):
    """Offsets from the last tick strobe to each stop, and the timing samples that followed the stop."""
    errors = 0
    kept = set()
    cut = set()
    for run, horizon in zip(runs, horizons):
        if run["reason"] != "stop" or not run["ticks"]:
            continue
        tick = run["ticks"][-1][0]
        offset = run["end"] - tick
        if offset >= TIMING_OFFSET:
            continue
        if any(cycle == tick + TIMING_OFFSET for cycle, _, _ in run["timing"]):
            kept.add(offset)
        elif tick + TIMING_OFFSET > horizon:
            cut.add(offset)
    print(f"stops after a tick strobe: timing sample kept at offsets {sorted(kept)}, "
          f"dropped by a clear at {sorted(cut)}")
    wanted = set(range(TIMING_OFFSET)) if name == "stop_sweep" else {0, 67}
    if not wanted <= kept:
        print(f"no kept timing sample for a stop at offsets {sorted(wanted - kept)}")
        errors += 1
    if name == "stop_restart" and len(cut) < 3:
        print(f"only {len(cut)} timing samples dropped by a clear during a stop")
        errors += 1
    return errors


def check_timing_delay(run):
    """Shift of each pulse's centroid from the tick samples to the timing samples."""
    errors = 0
    ticks = np.array([values[0] for _, values, _ in run["ticks"]], dtype=float)
    timing = np.array([values[0] for _, values, _ in run["timing"]], dtype=float)
    settings = [setting for _, _, setting in run["timing"]]
    count = min(len(ticks), len(timing))
    shifts = {0: [], 1: []}
    for start in range(100, count - 100, 100):
        window = slice(start - 30, start + 50)
        index = np.arange(count)[window]
        tick_part = ticks[window] - np.median(ticks[window])
        timing_part = timing[window] - np.median(timing[window])
        if len(set(settings[start - 30:start + 50])) != 1:
            continue
        shift = (np.sum(index * timing_part) / np.sum(timing_part)
                 - np.sum(index * tick_part) / np.sum(tick_part))
        shifts[settings[start]].append(shift)
    for setting, values in shifts.items():
        if not values:
            print(f"no pulse measured at {60 if setting else 50} Hz")
            errors += 1
            continue
        worst = max(abs(v - TIMING_DELAY) for v in values)
        print(f"{60 if setting else 50} Hz: {len(values)} pulses, centroid shift "
              f"{np.mean(values):.4f} ticks, worst deviation from {TIMING_DELAY} {worst:.4f}")
        if worst > 0.02:
            errors += 1
    return errors


def check_mains_rejection(run, timing_sets):
    """Tone level in the timing samples against the same tone in the tick samples."""
    errors = 0
    for lead, (kind, amplitude, frequency) in sorted(run["params"].items()):
        if kind != "KindSine":
            continue
        tick_level, _ = tone_level([values[lead] for _, values, _ in run["ticks"]], frequency)
        timing_level, _ = tone_level([values[lead] for _, values, _ in run["timing"]],
                                     frequency)
        gain_db = 20 * np.log10(timing_level / tick_level + 1e-30)
        setting = run["timing"][-1][2]
        taps = np.asarray(timing_sets[setting], dtype=float) / (1 << TIMING_SHIFT)
        design = np.abs(np.sum(taps * np.exp(-2j * np.pi * frequency / 1000.0 *
                                             np.arange(len(taps)))))
        design_db = 20 * np.log10(design + 1e-30)
        mains = 60 if setting else 50
        if frequency % mains == 0:
            verdict = gain_db <= MAINS_LIMIT_DB
            limit = f"limit {MAINS_LIMIT_DB:.1f} dB"
        else:
            verdict = abs(gain_db - design_db) <= 0.01
            limit = f"design {design_db:.4f} dB"
        print(f"{mains} Hz setting, lead {lead}: {frequency:.0f} Hz timing gain {gain_db:.2f} dB, "
              f"{limit}")
        if not verdict:
            errors += 1
    return errors


def tone_level(samples, frequency, skip=40):
    """Amplitude of a tone in the ticks, by least squares at its aliased frequency."""
    y = np.asarray(samples[skip:], dtype=float)
    t = np.arange(len(y)) / 1000.0
    alias = abs(frequency - 1000.0 * round(frequency / 1000.0))
    basis = np.column_stack([np.sin(2 * np.pi * alias * t), np.cos(2 * np.pi * alias * t),
                             np.ones_like(t)])
    fit, *_ = np.linalg.lstsq(basis, y, rcond=None)
    return float(np.hypot(fit[0], fit[1])), alias


def check_response(name, params, run):
    errors = 0
    for lead, (kind, amplitude, frequency) in sorted(params.items()):
        if kind != "KindSine":
            continue
        samples = [values[lead] for _, values, _ in run["ticks"]]
        level, alias = tone_level(samples, frequency)
        gain_db = 20 * np.log10(level / (amplitude * FULL_SCALE) + 1e-30)
        if name == "stopband":
            verdict = gain_db <= ALIAS_LIMIT_DB
            limit = f"limit {ALIAS_LIMIT_DB:.1f} dB"
        elif frequency <= 150.0:
            verdict = PASSBAND_LOW_DB <= gain_db <= PASSBAND_HIGH_DB
            limit = f"limits {PASSBAND_LOW_DB:.4f} to {PASSBAND_HIGH_DB:.4f} dB"
        else:
            continue
        print(f"lead {lead}: {frequency:.1f} Hz at {alias:.1f} Hz, gain {gain_db:.4f} dB, {limit}")
        if not verdict:
            errors += 1
    return errors


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUTDIR", ".")
    log = os.path.join(outdir, "decimator.log")
    print(f"check {log}")

    first, second, timing50, timing60 = read_table(os.path.join(ROOT, "rtl", "rbl_fir_table.sv"))
    errors = 0
    if (first, second, timing50, timing60) != designed_coefficients():
        print("rtl/rbl_fir_table.sv differs from scripts/design_fir.py")
        errors += 1
    if sum(first) != 1 << 18 or sum(second) != 9 << 16:
        print("coefficient sums differ from the documented values")
        errors += 1
    for taps in (timing50, timing60):
        if sum(taps) != 1 << TIMING_SHIFT or taps != taps[::-1]:
            print("a timing set is not symmetric with a sum of 2^20")
            errors += 1

    name, params, runs, changes, usable_changes = parse(log)
    if not runs:
        print("no runs in the log")
        errors += 1
    horizons = timing_horizons(runs)
    for index, run in enumerate(runs):
        errors += check_run(index, run, first, second, (timing50, timing60), changes, usable_changes, name,
                            horizons[index])
    if name in ("sine", "stopband") and runs:
        errors += check_response(name, params, runs[0])
    if name in ("stop_sweep", "stop_restart"):
        errors += check_stops(runs, horizons, name)
    if name == "timing_impulse" and runs:
        errors += check_timing_delay(runs[0])
    if name in ("timing_mains50", "timing_mains60"):
        for run in runs:
            if run["timing"]:
                errors += check_mains_rejection(run, (timing50, timing60))

    print("CHECK PASSED" if errors == 0 else f"CHECK FAILED: {errors} errors")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
