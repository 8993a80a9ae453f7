#!/usr/bin/env python3
"""Check a pacer detector test log against a model of the pacer detector page."""

import os
import sys

LEADS = 3
SAMPLES_PER_TICK = 16
RAIL = 1 << 19
GUARD = 64
HOLD = 48
GATHER = 3
WIDTH_LIMIT = 40
BLANK_START = 3
TIMING_EXTRA = 20
MERGE = 5
MASK48 = (1 << 48) - 1
MASK32 = (1 << 32) - 1

# A mark belongs to a pulse when its onset lies this many samples around the pulse start
ONSET_EARLY = 1
ONSET_LATE = 4


class Model:
    """Pacer detector state, advanced one accepted sample at a time."""

    def __init__(self):
        self.count = 0
        self.window = None
        self.restart()

    def restart(self):
        self.phase = 0
        self.previous = [0] * LEADS
        self.guard = [GUARD] * LEADS
        self.armed = [False] * LEADS
        self.rising = [False] * LEADS
        self.age = [0] * LEADS
        self.onset = [(0, 0)] * LEADS
        self.hold = 0
        self.gather = 0
        self.gather_leads = 0
        self.gather_onset = None

    def clear(self):
        self.count = 0
        self.window = None
        self.restart()

    def sample(self, tick, values, usable, lead_enable, enable, threshold, width_min, width_max,
               blank_length):
        """Process one sample; return (mark, window) or None."""
        stamp = (tick, self.phase)
        self.phase = (self.phase + 1) % SAMPLES_PER_TICK
        w_min = max(1, width_min)
        w_max = min(WIDTH_LIMIT, width_max)

        hits = []
        armed = list(self.armed)
        for lead in range(LEADS):
            value = values[lead]
            difference = value - self.previous[lead]
            self.previous[lead] = value
            rises = difference > threshold
            falls = difference < -threshold
            railed = value >= RAIL or value <= -RAIL
            guard_was = self.guard[lead]
            if railed:
                self.guard[lead] = GUARD
            elif self.guard[lead] > 0:
                self.guard[lead] -= 1
            in_use = (enable and (lead_enable >> lead) & 1 and (usable >> lead) & 1
                      and guard_was == 0 and not railed)

            if not in_use:
                armed[lead] = False
            elif self.armed[lead]:
                age = self.age[lead] + 1
                opposite = falls if self.rising[lead] else rises
                if opposite and w_min <= age <= w_max:
                    hits.append(lead)
                    armed[lead] = False
                elif opposite or age > w_max:
                    armed[lead] = False
                else:
                    self.age[lead] = age
            elif self.hold == 0 and (rises or falls):
                armed[lead] = True
                self.rising[lead] = rises
                self.age[lead] = 0
                self.onset[lead] = stamp
        self.armed = armed

        result = None
        if not enable:
            self.armed = [False] * LEADS
            self.hold = 0
            self.gather = 0
            self.gather_leads = 0
            return None

        started = False
        if self.gather == 0 and hits:
            started = True
            self.gather = 1
            self.gather_leads = sum(1 << lead for lead in hits)
            self.gather_onset = min(self.onset[lead] for lead in hits)
        elif self.gather:
            self.gather += 1
            self.gather_leads |= sum(1 << lead for lead in hits)
            for lead in hits:
                self.gather_onset = min(self.gather_onset, self.onset[lead])

        if started:
            self.hold = HOLD
        elif self.hold > 0:
            self.hold -= 1

        if self.gather == GATHER:
            onset_tick, onset_phase = self.gather_onset
            length = max(1, blank_length)
            first = (onset_tick + BLANK_START) & MASK48
            last = (first + length - 1) & MASK48
            energy_first = first
            timing_first = first
            if self.window is not None:
                previous_energy, previous_timing, previous_last = self.window
                if first <= previous_last + MERGE:
                    energy_first = previous_energy
                    last = max(previous_last, last)
                if first <= previous_last + TIMING_EXTRA + MERGE:
                    timing_first = previous_timing
            self.window = (energy_first, timing_first, last)
            self.count = (self.count + 1) & MASK32
            result = ((onset_tick, onset_phase, self.gather_leads, self.count),
                      (energy_first, last, timing_first, (last + TIMING_EXTRA) & MASK48))
            self.armed = [False] * LEADS
            self.gather = 0
            self.gather_leads = 0
        return result


def parse(path):
    entries = []
    name = ""
    with open(path, encoding="ascii") as handle:
        for line in handle:
            field = line.split()
            if not field:
                continue
            tag = field[0]
            if tag == "N":
                name = field[1]
            elif tag in ("S", "K", "W", "P", "R", "C", "E"):
                entries.append((tag, field[1:]))
    return name, entries


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUTDIR", ".")
    log = os.path.join(outdir, "pacer.log")
    print(f"check {log}")
    name, entries = parse(log)
    errors = 0

    # Run the model over the accepted samples
    model = Model()
    expected_marks = []
    expected_windows = []
    stamp_to_sample = {}
    samples = 0
    for tag, field in entries:
        if tag == "R":
            model.restart()
        elif tag == "C":
            model.clear()
        elif tag == "S":
            values = [int(v) for v in field]
            cycle, number, tick = values[0], values[1], values[2]
            stamp_to_sample[(tick, model.phase)] = number
            result = model.sample(tick, values[3:6], *values[6:13])
            samples += 1
            if result:
                expected_marks.append((cycle + 1,) + result[0])
                expected_windows.append((cycle + 1,) + result[1])

    got_marks = [tuple(int(v) for v in field) for tag, field in entries if tag == "K"]
    got_windows = [tuple(int(v) for v in field) for tag, field in entries if tag == "W"]
    print(f"{samples} samples, model {len(expected_marks)} marks, design {len(got_marks)} marks")
    if len(got_marks) != len(expected_marks) or len(got_windows) != len(expected_windows):
        print(f"design gave {len(got_marks)} marks and {len(got_windows)} windows, model "
              f"{len(expected_marks)} and {len(expected_windows)}")
        errors += 1
    for want, got in zip(expected_marks, got_marks):
        if want != got:
            print(f"mark: got {got}, expected {want}")
            errors += 1
    for want, got in zip(expected_windows, got_windows):
        if want != got:
            print(f"window: got {got}, expected {want}")
            errors += 1
    for mark, window in zip(got_marks, got_windows):
        print(f"mark at cycle {mark[0]}: tick {mark[1]} phase {mark[2]} leads {mark[3]:03b} "
              f"count {mark[4]}, energy window {window[1]} to {window[2]}, "
              f"timing window {window[3]} to {window[4]}")

    # Every pulse that must be found gets exactly one mark, and nothing else gets one
    pulses = [[int(field[0]), int(field[1]), float(field[2]), int(field[7]), 0]
              for tag, field in entries if tag == "P"]
    false_marks = 0
    for mark in got_marks:
        onset = stamp_to_sample.get((mark[1], mark[2]))
        owner = None
        if onset is not None:
            for pulse in pulses:
                if pulse[0] - ONSET_EARLY <= onset <= pulse[0] + ONSET_LATE:
                    if owner is None or abs(onset - pulse[0]) < abs(onset - owner[0]):
                        owner = pulse
        if owner is None:
            print(f"false mark at tick {mark[1]} phase {mark[2]} (sample {onset})")
            false_marks += 1
        else:
            owner[4] += 1
    missed = 0
    doubled = 0
    unwanted = 0
    for start, _, width, wanted, marks in pulses:
        if wanted == 1 and marks == 0:
            print(f"missed pulse of {width:.0f} us at sample {start}")
            missed += 1
        elif wanted == 1 and marks > 1:
            print(f"pulse of {width:.0f} us at sample {start} marked {marks} times")
            doubled += 1
        elif wanted == 0 and marks:
            print(f"pulse of {width:.0f} us at sample {start} should not be marked")
            unwanted += 1
    required = sum(1 for pulse in pulses if pulse[3] == 1)
    print(f"{name}: {required} pulses to find, {missed} missed, {doubled} marked twice, "
          f"{unwanted} marked against the settings, {false_marks} false marks")
    errors += missed + doubled + unwanted + false_marks

    print("CHECK PASSED" if errors == 0 else f"CHECK FAILED: {errors} errors")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
