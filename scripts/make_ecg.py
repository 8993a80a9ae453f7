#!/usr/bin/env python3
"""Synthetic three-lead ECG records for the QRS detector testbench."""

import argparse
import os
import sys

import numpy as np
from scipy import signal

RATE = 1000
LEADS = 3
SAMPLE_MAX = (1 << 23) - 1
LSB_PER_MV = 1 << 20
APEX_SPAN = 60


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

    def __init__(self, rng, wide, narrow_only=False, broad=False):
        self.waves = []
        axis = rng.uniform(0.5, 1.0, LEADS) * rng.choice([-1.0, 1.0], LEADS, p=[0.25, 0.75])
        axis[0] = abs(axis[0])
        if broad:
            # Very wide ventricular complex with a large opposite T wave
            self.add(0.0, rng.uniform(0.022, 0.035), rng.uniform(2.0, 2.6), axis)
            self.add(rng.uniform(0.2, 0.26), rng.uniform(0.05, 0.07),
                     -rng.uniform(0.6, 1.0), axis)
        elif wide:
            r_width = rng.uniform(0.014, 0.022)
            self.add(0.0, r_width, rng.uniform(1.2, 2.0), axis)
            self.add(rng.uniform(0.045, 0.06), rng.uniform(0.015, 0.025),
                     -rng.uniform(0.2, 0.5), axis * rng.uniform(0.5, 1.0, LEADS))
            self.add(rng.uniform(0.22, 0.3), rng.uniform(0.05, 0.07),
                     -rng.uniform(0.3, 0.5), axis)
        else:
            r_width = rng.uniform(0.007, 0.011)
            self.add(0.0, r_width, rng.uniform(0.8, 1.5), axis)
            if not narrow_only:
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

    def render(self, record, time, scale, rr):
        """Add one beat centred on its R wave at the given time (s)."""
        for centre, width, amplitude, gains in self.waves:
            # Shorten late waves at fast rates
            if centre > 0.1:
                centre *= min(1.0, np.sqrt(rr))
            middle = time + centre
            first = max(0, int((middle - 5 * width) * RATE))
            last = min(record.shape[1], int((middle + 5 * width) * RATE) + 1)
            if first >= last:
                continue
            t = np.arange(first, last) / RATE
            wave = amplitude * scale * np.exp(-0.5 * ((t - middle) / width) ** 2)
            record[:, first:last] += gains[:, None] * wave[None, :]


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


def condition(record, spec):
    """Causal high-pass, notch and low-pass at 1 kHz, as in the conditioning engine."""
    high = float(spec.get("hp", "0.5"))
    mains = float(spec.get("mains", "50"))
    low = float(spec.get("lp", "40"))
    b_hp, a_hp = signal.butter(2, high, "highpass", fs=RATE)
    b_notch, a_notch = signal.iirnotch(mains, 30, fs=RATE)
    b_lp, a_lp = signal.butter(2, low, "lowpass", fs=RATE)
    out = signal.lfilter(b_hp, a_hp, record, axis=1)
    out = signal.lfilter(b_notch, a_notch, out, axis=1)
    return signal.lfilter(b_lp, a_lp, out, axis=1)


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
    wide_all = spec.get("shape") == "wide"
    normal = Morphology(rng, wide_all, narrow_only=spec.get("shape") == "narrow")
    broad = spec.get("vshape") == "broad"
    ventricular = [Morphology(rng, True, broad=broad) for _ in range(2)]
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

    clean = np.zeros((LEADS, ticks))
    kinds = []
    for number, (time, rr, kind) in enumerate(beats):
        if number in drop:
            kinds.append(None)
            continue
        scale = weak_scale if number in weak else 1.0
        scale *= float(spec.get("gain", "1"))
        scale *= rng.uniform(0.9, 1.1) if "rr" not in spec else 1.0
        shape = ventricular[number % 2] if kind == "V" or number in spiked else normal
        shape.render(clean, time, scale, rr)
        kinds.append(kind)

    # Interference
    t = np.arange(ticks) / RATE
    noisy = clean.copy()
    noise = float(spec.get("noise", "0.01"))
    wander = float(spec.get("wander", "0"))
    mains = float(spec.get("mains", "50"))
    mains_level = float(spec.get("mainslevel", "0"))
    for lead in range(LEADS):
        noisy[lead] += rng.normal(0, noise, ticks)
        if wander > 0:
            for _ in range(3):
                noisy[lead] += wander / 3 * np.sin(2 * np.pi * rng.uniform(0.05, 0.5) * t
                                                   + rng.uniform(0, 2 * np.pi))
        if mains_level > 0:
            noisy[lead] += mains_level * np.sin(2 * np.pi * mains * t + rng.uniform(0, 2 * np.pi))
    bursts = int(spec.get("bursts", "0"))
    for _ in range(bursts):
        start = rng.integers(0, ticks - 2000)
        length = rng.integers(200, 1500)
        lead = rng.integers(0, LEADS)
        noisy[lead, start:start + length] += rng.normal(0, 4 * noise, length)

    # Pacing spikes 40 ms before the R wave of paced beats
    spike_ticks = []
    for number in sorted(spiked):
        spike = int(round(beats[number][0] * RATE)) - 40
        noisy[:, spike:spike + 2] += 5.0
        spike_ticks.append(spike)

    # Electrode off: the front end rails, and the filters ring when it returns
    if "offraw" in spec:
        lead, start, stop = number_list(spec["offraw"])
        noisy[lead, start:stop] = SAMPLE_MAX / LSB_PER_MV

    conditioned = condition(noisy, spec)
    reference = condition(clean, spec)
    # Add the start-up ringing of the filters after a reset
    if "startup" in spec:
        ring = float(spec["startup"]) * np.exp(-t / 0.06) * np.sin(2 * np.pi * 25 * t)
        conditioned += ring[None, :] * rng.uniform(0.5, 1.0, LEADS)[:, None]
    samples = np.clip(np.round(conditioned * LSB_PER_MV), -SAMPLE_MAX - 1, SAMPLE_MAX)
    samples = samples.astype(np.int64)

    # Lead off: rail the lead and clear its usable bit
    usable = np.full((LEADS, ticks), 1, dtype=np.int64)
    if "off" in spec:
        lead, start, stop = number_list(spec["off"])
        usable[lead, start:stop] = 0
        samples[lead, start:stop] = SAMPLE_MAX - rng.integers(0, 1 << 16, stop - start)
    # Blank the span around each paced beat, as the pacer detector will
    if "offraw" in spec:
        lead, start, stop = number_list(spec["offraw"])
        usable[lead, start:stop] = 0
    if "alloff" in spec:
        start, stop = number_list(spec["alloff"])
        usable[:, start:stop] = 0
        samples[:, start:stop] = SAMPLE_MAX
    if "garbage" in spec:
        lead = int(spec["garbage"])
        samples[lead] = rng.integers(-SAMPLE_MAX, SAMPLE_MAX, ticks)
    blank = np.zeros(ticks, dtype=np.int64)
    paced = set(number_list(spec.get("pace", "")))
    for number in paced:
        r_tick = int(round(beats[number][0] * RATE))
        blank[max(0, r_tick - 15):r_tick + 9] = 1
    for spike in spike_ticks:
        blank[max(0, spike - 2):spike + 20] = 1

    # Apex of the clean conditioned signal near each R
    summed = np.abs(reference).sum(axis=0)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "ann.txt"), "w") as ann:
        for number, (time, rr, kind) in enumerate(beats):
            if kinds[number] is None:
                continue
            r_tick = int(round(time * RATE))
            low = max(0, r_tick - APEX_SPAN)
            high = min(ticks, r_tick + APEX_SPAN + 1)
            if high - low < APEX_SPAN:
                continue
            apex = low + int(np.argmax(summed[low:high]))
            expect = "S" if number in weak else "P" if number in paced | spiked else "R"
            ann.write(f"beat {r_tick + first_index} {apex + first_index} {kind} {expect}\n")
        for number in number_list(spec.get("pauses", "")):
            r_tick = int(round(beats[number][0] * RATE))
            ann.write(f"pause {r_tick + first_index} 0 N R\n")
    mask = usable[0] | usable[1] << 1 | usable[2] << 2
    table = np.column_stack([np.arange(ticks) + first_index, samples.T, mask, blank])
    np.savetxt(os.path.join(args.out, "stim.txt"), table, fmt="%d")
    print(f"make_ecg: {len([k for k in kinds if k])} beats, {ticks} ticks written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
