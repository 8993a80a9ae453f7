#!/usr/bin/env python3
"""Synthetic three-lead ECG records for the QRS detector testbench."""

import argparse
import os
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import design_fir  # noqa: E402

RATE = 1000
LEADS = 3
SAMPLE_MAX = (1 << 23) - 1
LSB_PER_MV = 1 << 20
APEX_SPAN = 60
CYCLES_PER_TICK = 8192
TIMING_SHIFT = 20
TIMING_DELAY = 10
FINE_STEP = 1.0 / (RATE * 256)
PACER_MARK_LAG = 12
PACER_BLANK_START = 7
PACER_BLANK_LENGTH = 24
PACER_TIMING_EXTRA = 2 * TIMING_DELAY
PACER_MERGE_TICKS = 9


def parse_spec(text):
    """Turn 'key:value,key:value' into a dictionary of strings."""
    spec = {}
    for item in filter(None, text.split(",")):
        key, _, value = item.partition(":")
        spec[key] = value
    return spec


def number_list(text):
    return [int(item) for item in filter(None, text.split("/"))]


class Morphology:
    """Waves of one beat shape as (centre s, width s, amplitude mV, lead gains)."""

    def __init__(self, rng, kind, axis=None):
        self.waves = []
        if axis is None:
            axis = rng.uniform(0.5, 1.0, LEADS) * rng.choice([-1.0, 1.0], LEADS, p=[0.25, 0.75])
            axis[0] = abs(axis[0])
        self.axis = np.array(axis, dtype=float)
        if kind == "broad":
            # Very wide ventricular complex with a large opposite T wave
            self.add(0.0, rng.uniform(0.022, 0.035), rng.uniform(2.0, 2.6), axis)
            self.add(rng.uniform(0.2, 0.26), rng.uniform(0.05, 0.07),
                     -rng.uniform(0.6, 1.0), axis)
        elif kind == "wide":
            r_width = rng.uniform(0.014, 0.022)
            self.add(0.0, r_width, rng.uniform(1.2, 2.0), axis)
            self.add(rng.uniform(0.045, 0.06), rng.uniform(0.015, 0.025),
                     -rng.uniform(0.2, 0.5), axis * rng.uniform(0.5, 1.0, LEADS))
            self.add(rng.uniform(0.22, 0.3), rng.uniform(0.05, 0.07),
                     -rng.uniform(0.3, 0.5), axis)
        elif kind == "biphasic":
            # R and a deep S of nearly equal size 20 ms apart
            r_width = rng.uniform(0.007, 0.009)
            amplitude = rng.uniform(0.9, 1.2)
            self.add(0.0, r_width, amplitude, axis)
            self.add(rng.uniform(0.018, 0.022), rng.uniform(0.007, 0.009),
                     -amplitude * rng.uniform(0.9, 0.97), axis)
            self.add(-rng.uniform(0.14, 0.18), rng.uniform(0.02, 0.03),
                     rng.uniform(0.1, 0.2), np.abs(axis))
            self.add(rng.uniform(0.22, 0.3), rng.uniform(0.035, 0.05),
                     rng.uniform(0.2, 0.4), np.abs(axis))
        else:
            r_width = rng.uniform(0.007, 0.011)
            self.add(0.0, r_width, rng.uniform(0.8, 1.5), axis)
            if kind != "narrow":
                self.add(-rng.uniform(0.018, 0.025), rng.uniform(0.005, 0.008),
                         -rng.uniform(0.05, 0.15), axis)
                self.add(rng.uniform(0.02, 0.03), rng.uniform(0.006, 0.01),
                         -rng.uniform(0.1, 0.3), axis * rng.uniform(0.3, 1.0, LEADS))
            self.add(-rng.uniform(0.14, 0.18), rng.uniform(0.02, 0.03),
                     rng.uniform(0.1, 0.2), np.abs(axis))
            self.add(rng.uniform(0.22, 0.3), rng.uniform(0.035, 0.05),
                     rng.uniform(0.2, 0.4), np.abs(axis))

    def add(self, centre, width, amplitude, gains):
        self.waves.append((centre, width, amplitude, np.array(gains, dtype=float)))

    def render(self, record, time, scale, rr, placed):
        """Add one beat centred on its R wave at the given time (s)."""
        for centre, width, amplitude, gains in self.waves:
            # Shorten late waves at fast rates
            if centre > 0.1:
                centre *= min(1.0, np.sqrt(rr))
            middle = time + centre
            placed.append((middle, width, amplitude * scale, gains))
            first = max(0, int((middle - 5 * width) * RATE))
            last = min(record.shape[1], int((middle + 5 * width) * RATE) + 1)
            if first >= last:
                continue
            t = np.arange(first, last) / RATE
            wave = amplitude * scale * np.exp(-0.5 * ((t - middle) / width) ** 2)
            record[:, first:last] += gains[:, None] * wave[None, :]


def input_apex(placed, time, signs):
    """Time (s) of the largest sign-weighted lead sum of the clean input near an R wave."""
    fine = time + np.arange(-0.03, 0.03, FINE_STEP)
    total = np.zeros_like(fine)
    for middle, width, amplitude, gains in placed:
        if abs(middle - time) > 0.5:
            continue
        weight = float(np.dot(signs, gains)) * amplitude
        total += weight * np.exp(-0.5 * ((fine - middle) / width) ** 2)
    return float(fine[int(np.argmax(total))])


def beat_times(spec, rng, seconds):
    """R times (s), RR (s), kind and strength of every beat."""
    beats = []
    start = float(spec.get("first", "0.4"))
    if "rr" in spec:
        rr_list = [value / 1000 for value in number_list(spec["rr"])]
        time = start
        index = 0
        while time < seconds - 0.5:
            rr = rr_list[min(index, len(rr_list) - 1)] if "repeat" not in spec \
                else rr_list[index % len(rr_list)]
            beats.append([time, rr, "N"])
            time += rr
            index += 1
        return beats

    rr_low = float(spec.get("rrmin", "300")) / 1000
    rr_high = float(spec.get("rrmax", "2000")) / 1000
    premature = float(spec.get("pvc", "0"))
    base = rng.uniform(rr_low, rr_high)
    time = start
    while time < seconds - 0.5:
        base = float(np.clip(base * np.exp(rng.normal(0, 0.04)), rr_low, rr_high))
        if rng.uniform() < 0.02:
            base = rng.uniform(rr_low, rr_high)
        rr = float(np.clip(base * (1 + rng.normal(0, 0.03)), rr_low, rr_high))
        if rng.uniform() < premature and base > 0.5:
            # Premature beat and its compensatory pause
            coupling = max(0.3, base * rng.uniform(0.55, 0.75))
            kind = "V" if rng.uniform() < 0.8 else "S"
            beats.append([time, coupling, "N"])
            time += coupling
            rr = min(rr_high, 2 * base - coupling)
            beats.append([time, rr, kind])
        else:
            beats.append([time, rr, "N"])
        time += rr
    return beats


def condition(record, spec, mains_at):
    """Causal high-pass, notch and low-pass at 1 kHz, as in the conditioning engine."""
    high = float(spec.get("hp", "0.5"))
    low = float(spec.get("lp", "40"))
    b_hp, a_hp = signal.butter(2, high, "highpass", fs=RATE)
    b_lp, a_lp = signal.butter(2, low, "lowpass", fs=RATE)
    out = signal.lfilter(b_hp, a_hp, record, axis=1)

    # Switch the notch with the mains setting and keep its state
    notched = np.zeros_like(out)
    state = np.zeros((record.shape[0], 2))
    edges = [0] + [tick for tick in range(1, record.shape[1]) if mains_at[tick] != mains_at[tick - 1]]
    edges.append(record.shape[1])
    for first, last in zip(edges[:-1], edges[1:]):
        b_notch, a_notch = signal.iirnotch(60 if mains_at[first] else 50,
                                           float(spec.get("notchq", "30")), fs=RATE)
        notched[:, first:last], state = signal.lfilter(b_notch, a_notch, out[:, first:last],
                                                       axis=1, zi=state)
    return signal.lfilter(b_lp, a_lp, notched, axis=1)


def timing_branch(decimated, mains_at):
    """Timing samples: the decimator's timing FIR, switched per tick with the mains setting."""
    out = np.zeros_like(decimated)
    for setting, mains in enumerate((50, 60)):
        taps = np.array(design_fir.design_timing(mains), dtype=np.int64)
        chosen = mains_at == setting
        for lead in range(LEADS):
            total = np.convolve(decimated[lead], taps)[:decimated.shape[1]]
            values = (total + (1 << (TIMING_SHIFT - 1))) >> TIMING_SHIFT
            out[lead, chosen] = np.clip(values, -SAMPLE_MAX - 1, SAMPLE_MAX)[chosen]
    return out


def add_window(windows, arrival, first, last):
    """Open a window, or merge it with the last one as the pacer detector does."""
    if windows and first <= windows[-1][2] + PACER_MERGE_TICKS + PACER_TIMING_EXTRA:
        _, first_energy, last_energy, first_timing, _ = windows[-1]
        if first <= last_energy + PACER_MERGE_TICKS:
            first, last = first_energy, max(last_energy, last)
        windows.append((arrival, first, last, first_timing, last + PACER_TIMING_EXTRA))
    else:
        windows.append((arrival, first, last, first, last + PACER_TIMING_EXTRA))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("spec", help="key:value list, for example seconds:120,seed:3,pvc:0.1")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()
    spec = parse_spec(args.spec)
    rng = np.random.default_rng(int(spec.get("seed", "1")))
    seconds = float(spec.get("seconds", "60"))
    ticks = int(seconds * RATE)
    first_index = int(spec.get("index", "1000"))
    print(f"make_ecg: {seconds:.0f} s, spec {args.spec}")

    beats = beat_times(spec, rng, seconds)
    shape = spec.get("shape", "normal")
    if shape == "mix":
        # Narrow, wide, broad ventricular and biphasic complexes with one lead sign pattern
        normal = Morphology(rng, "normal")
        signs = np.sign(normal.axis)
        mixed = [normal, Morphology(rng, "wide", signs * rng.uniform(0.5, 1.0, LEADS)),
                 Morphology(rng, "broad", signs * rng.uniform(0.5, 1.0, LEADS)),
                 Morphology(rng, "biphasic", signs * rng.uniform(0.5, 1.0, LEADS))]
        for number in range(len(beats)):
            beats[number][2] = "NVVB"[number % 4]
    else:
        normal = Morphology(rng, shape)
    broad = spec.get("vshape") == "broad"
    ventricular = [Morphology(rng, "broad" if broad else "wide") for _ in range(2)]
    every = int(spec.get("vevery", "0"))
    if every:
        for number in range(1, len(beats), every):
            beats[number][2] = "V"
    weak = set(number_list(spec.get("weak", "")))
    spiked = set(number_list(spec.get("spike", "")))
    if "spikeevery" in spec:
        spiked |= set(range(2, len(beats), int(spec["spikeevery"])))
    weak_scale = float(spec.get("weakscale", "0.42"))
    drop = set(number_list(spec.get("drop", "")))

    # Leave out every k-th paced beat, as a pulse that fails to capture
    if "missevery" in spec:
        every = int(spec["missevery"])
        drop |= set(sorted(spiked)[every - 1::every])

    clean = np.zeros((LEADS, ticks))
    kinds = []
    placed = []
    shapes = []
    for number, (time, rr, kind) in enumerate(beats):
        if shape == "mix":
            chosen = mixed[number % 4]
        elif kind == "V" or number in spiked:
            chosen = ventricular[number % 2]
        else:
            chosen = normal
        shapes.append(chosen)
        if number in drop:
            kinds.append(None)
            continue
        scale = weak_scale if number in weak else 1.0
        scale *= float(spec.get("gain", "1"))
        if kind == "V":
            scale *= float(spec.get("vgain", "1"))
        if number in spiked:
            scale *= float(spec.get("spikegain", "1"))
        scale *= rng.uniform(0.9, 1.1) if "rr" not in spec else 1.0
        chosen.render(clean, time, scale, rr, placed)
        kinds.append(kind)

    # Mains setting per tick, switched at the listed positions
    mains = float(spec.get("mains", "50"))
    mains_at = np.full(ticks, 1 if mains == 60 else 0, dtype=np.int64)
    for position in number_list(spec.get("mainsswitch", "")):
        mains_at[position:] ^= 1

    # Interference
    t = np.arange(ticks) / RATE
    noisy = clean.copy()
    noise = float(spec.get("noise", "0.01"))
    wander = float(spec.get("wander", "0"))
    mains_level = float(spec.get("mainslevel", "0"))
    mains_freq = np.where(mains_at == 1, 60.0, 50.0)
    mains_phase = 2 * np.pi * np.cumsum(mains_freq) / RATE
    for lead in range(LEADS):
        noisy[lead] += rng.normal(0, noise, ticks)
        if wander > 0:
            for _ in range(3):
                noisy[lead] += wander / 3 * np.sin(2 * np.pi * rng.uniform(0.05, 0.5) * t
                                                   + rng.uniform(0, 2 * np.pi))
        if mains_level > 0:
            noisy[lead] += mains_level * np.sin(mains_phase + rng.uniform(0, 2 * np.pi))
    bursts = int(spec.get("bursts", "0"))
    for _ in range(bursts):
        start = rng.integers(0, ticks - 2000)
        length = rng.integers(200, 1500)
        lead = rng.integers(0, LEADS)
        noisy[lead, start:start + length] += rng.normal(0, 4 * noise, length)

    # Pacing spikes, 40 ms before the R wave unless an offset is given
    spike_ticks = []
    spike_offset = int(spec.get("spikeat", "-40"))
    for number in sorted(spiked):
        spike_ticks.append(int(round(beats[number][0] * RATE)) + spike_offset)
    spike_ticks += number_list(spec.get("spiketick", ""))

    # Atrial pulses of dual-chamber pacing, at an offset (ms) from the R wave of each paced beat
    if "atrial" in spec:
        for number in sorted(spiked):
            spike_ticks.append(int(round(beats[number][0] * RATE)) + int(spec["atrial"]))

    # Pulses without capture at a fixed offset (ms) after the R wave of every k-th beat
    pulse_rng = np.random.default_rng([int(spec.get("seed", "1")), 1])
    if "loose" in spec:
        every, offset = number_list(spec["loose"])
        for number in range(1, len(beats), every):
            spike_ticks.append(int(round(beats[number][0] * RATE)) + offset)

    # Pulses without capture at a random point of the cycle, clear of both R waves
    if "loosemix" in spec:
        share = float(spec["loosemix"])
        for time, rr, kind in beats[1:-1]:
            if pulse_rng.uniform() < share:
                spike_ticks.append(int(round((time + pulse_rng.uniform(0.15, rr - 0.15)) * RATE)))
    spike_ticks = [position for position in spike_ticks if 0 <= position < ticks]

    # Height (mV), width (ms) and recharge time constant (ms) of each pulse
    pulses = []
    for position in spike_ticks:
        if "spikemix" in spec:
            level = pulse_rng.uniform(5, 40) * pulse_rng.choice([-1.0, 1.0])
            width = pulse_rng.choice([0.1, 0.2, 0.5, 1.0, 2.0])
            tau = pulse_rng.choice([0.0, 2.0, 4.0, 8.0])
        else:
            level = float(spec.get("spikemv", "5"))
            width = float(spec.get("spikewidth", "2"))
            tau = float(spec.get("spiketail", "0"))
        pulses.append((position, level, width, tau / 1000))

    # Add each pulse as the charge it leaves in each tick, so a pulse shorter than a tick lands
    # on one tick with its area. A recharge tail of the opposite sign carries the charge back.
    for position, level, width, tail_tau in pulses:
        whole = int(np.ceil(width))
        for offset in range(min(whole, ticks - position)):
            noisy[:, position + offset] += level * min(1.0, width - offset)
        if tail_tau > 0:
            after = np.arange(int(8 * tail_tau * RATE)) / RATE
            tail = level * width / (RATE * tail_tau) * np.exp(-after / tail_tau)
            stop = min(ticks, position + whole + len(tail))
            noisy[:, position + whole:stop] -= tail[:max(0, stop - position - whole)]
    if pulses:
        print(f"make_ecg: {len(pulses)} pacing pulses, {len(spiked & drop)} without capture")

    # Electrode off: the front end rails, and the filters ring when it returns
    if "offraw" in spec:
        lead, start, stop = number_list(spec["offraw"])
        noisy[lead, start:stop] = SAMPLE_MAX / LSB_PER_MV

    # Blanking windows, energy and timing ranges in positions, as the pacer detector gives them
    ranges = []
    for number in set(number_list(spec.get("pace", ""))):
        r_tick = int(round(beats[number][0] * RATE))
        ranges.append((r_tick - 15, r_tick + 8))

    # Stamp each pulse with the tick of its mark. The record is on the decimator's output time
    # base, and the kernel centre of tick n, behind the excision delay line, lies among the CIC samples
    # of tick n - 12.
    for spike in spike_ticks:
        first = spike - PACER_MARK_LAG + PACER_BLANK_START
        ranges.append((first, first + PACER_BLANK_LENGTH - 1))
    windows = []
    arrive = int(spec.get("blankarrive", "8"))
    for first, last in sorted(ranges):
        add_window(windows, first - arrive, first, last)

    conditioned = condition(noisy, spec, mains_at)
    reference = condition(clean, spec, mains_at)
    # Add the start-up ringing of the filters after a reset
    if "startup" in spec:
        ring = float(spec["startup"]) * np.exp(-t / 0.06) * np.sin(2 * np.pi * 25 * t)
        conditioned += ring[None, :] * rng.uniform(0.5, 1.0, LEADS)[:, None]
    samples = np.clip(np.round(conditioned * LSB_PER_MV), -SAMPLE_MAX - 1, SAMPLE_MAX)
    samples = samples.astype(np.int64)
    decimated = np.clip(np.round(noisy * LSB_PER_MV), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)

    # Lead off: rail the lead and clear its usable bit
    usable = np.full((LEADS, ticks), 1, dtype=np.int64)
    if "off" in spec:
        lead, start, stop = number_list(spec["off"])
        usable[lead, start:stop] = 0
        railed = SAMPLE_MAX - rng.integers(0, 1 << 16, stop - start)
        samples[lead, start:stop] = railed
        decimated[lead, start:stop] = railed
    if "offraw" in spec:
        lead, start, stop = number_list(spec["offraw"])
        usable[lead, start:stop] = 0
    for item in spec.get("alloff", "").split(";"):
        if item:
            start, stop = number_list(item)
            usable[:, start:stop] = 0
            samples[:, start:stop] = SAMPLE_MAX
            decimated[:, start:stop] = SAMPLE_MAX
    if "garbage" in spec:
        lead = int(spec["garbage"])
        samples[lead] = rng.integers(-SAMPLE_MAX, SAMPLE_MAX, ticks)
        decimated[lead] = rng.integers(-SAMPLE_MAX, SAMPLE_MAX, ticks)
    timing = timing_branch(decimated, mains_at)

    # Expected flags: paced when a window touches the fit points or the confirmation span
    paced = set()
    for number, (time, rr, kind) in enumerate(beats):
        apex = int(round(time * RATE)) + TIMING_DELAY
        for _, first_energy, last_energy, first_timing, last_timing in windows:
            if (first_energy <= apex + 24 and last_energy >= apex - 6) or \
               (first_timing <= apex + 24 and last_timing >= apex - 6):
                paced.add(number)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "ann.txt"), "w") as ann:
        summed = np.abs(reference).sum(axis=0)
        for number, (time, rr, kind) in enumerate(beats):
            if kinds[number] is None:
                continue
            r_tick = int(round(time * RATE))
            low = max(0, r_tick - APEX_SPAN)
            high = min(ticks, r_tick + APEX_SPAN + 1)
            if high - low < APEX_SPAN:
                continue
            apex = low + int(np.argmax(summed[low:high]))
            signs = np.sign(shapes[number].axis)
            source = input_apex(placed, time, signs)
            source_cycles = int(round((source * RATE + first_index) * CYCLES_PER_TICK))
            expect = "S" if number in weak else "P" if number in paced else "R"
            ann.write(f"beat {r_tick + first_index} {apex + first_index} {kind} {expect} "
                      f"{source_cycles}\n")
        for number in number_list(spec.get("pauses", "")):
            r_tick = int(round(beats[number][0] * RATE))
            ann.write(f"pause {r_tick + first_index} 0 N R 0\n")
    with open(os.path.join(args.out, "blank.txt"), "w") as handle:
        for arrival, first_energy, last_energy, first_timing, last_timing in windows:
            values = (arrival, first_energy, last_energy, first_timing, last_timing)
            handle.write(" ".join(str(value + first_index) for value in values) + "\n")
    mask = usable[0] | usable[1] << 1 | usable[2] << 2
    table = np.column_stack([np.arange(ticks) + first_index, samples.T, mask, timing.T, mains_at])
    np.savetxt(os.path.join(args.out, "stim.txt"), table, fmt="%d")
    print(f"make_ecg: {len([k for k in kinds if k])} beats, {ticks} ticks, {len(windows)} "
          f"blanking windows written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
