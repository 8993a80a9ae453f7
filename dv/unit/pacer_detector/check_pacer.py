#!/usr/bin/env python3
"""Check a pacer detector test log against a model of the pacer detector page."""

import math
import os
import sys

LEADS = 3
SAMPLES_PER_TICK = 16
RAIL = 1 << 19
GUARD = 64
HOLD = 48
GATHER = 3
SETTLE = 4
WIDTH_LIMIT = 40
RUN_LIMIT = WIDTH_LIMIT + 1
BLANK_START = 7
TIMING_EXTRA = 20
MERGE = 9
SPAN_INDEX = 128
NOISE_MULTIPLE = 7
SHORT_SHIFT = 5
SHORT_WIDTH = 25
LONG_SHIFT = 7
LONG_WIDTH = 27
MASK48 = (1 << 48) - 1
MASK32 = (1 << 32) - 1

# A mark belongs to a pulse when its onset lies this many samples around the pulse start
ONSET_EARLY = 1
ONSET_LATE = 4

# Inside a burst, a lead that noise armed can take a pulse edge as its opposite slope, so the onset
# can lead the pulse by up to the longest width
NOISY_ONSET_EARLY = WIDTH_LIMIT

# Abrupt bursts may give false marks within this many samples of their onset, at these rates per lead
# onset, by burst level in uV
ONSET_SPAN = 25
ONSET_RATES = {200: 1 / 80, 500: 1 / 2, 1000: 1}

# Pulses inside a burst may be missed at up to these rates, by burst level in uV
INSIDE_MISS_RATES = {100: 1 / 130, 200: 2 / 60}


class Model:
    """Pacer detector state, advanced one accepted sample at a time."""

    def __init__(self):
        self.count = 0
        self.window = None
        self.decisions = []
        self.drops = []
        self.reloads = 0
        self.disabled = []
        self.spans = []
        self.restart()

    def restart(self):
        self.number = 0
        self.previous = [0] * LEADS
        self.short_sum = [0] * LEADS
        self.long_sum = [0] * LEADS
        self.guard = [GUARD] * LEADS
        self.rail_sign = [0] * LEADS
        self.run_length = [0] * LEADS
        self.armed = [False] * LEADS
        self.rising = [False] * LEADS
        self.age = [0] * LEADS
        self.onset = [(0, 0, 0)] * LEADS
        self.drop_mark()

    def drop_mark(self):
        self.hold = 0
        self.mark_open = False
        self.gather = 0
        self.gather_leads = 0
        self.gather_onset = None
        self.last_edge = 0
        self.held_settings = None

    def clear(self):
        self.count = 0
        self.window = None
        self.restart()

    @property
    def phase(self):
        return self.number % SAMPLES_PER_TICK

    def sample(self, tick, values, usable, lead_enable, enable, threshold, width_min, width_max,
               blank_length):
        """Process one sample; return (mark, window) or None."""
        number = self.number
        stamp = (tick, self.phase, number)
        self.number += 1

        # An open mark keeps the settings of its first hit, for every lead
        if self.mark_open:
            threshold, width_min, width_max, blank_length = self.held_settings
        else:
            self.held_settings = (threshold, width_min, width_max, blank_length)
        w_min = max(1, width_min)
        w_max = min(WIDTH_LIMIT, width_max)

        hits = []
        railed = 0
        returns = 0
        steep = False
        armed = list(self.armed)
        for lead in range(LEADS):
            value = values[lead]
            difference = value - self.previous[lead]
            self.previous[lead] = value
            short_sum = self.short_sum[lead]
            long_sum = self.long_sum[lead]
            noise_threshold = max((NOISE_MULTIPLE * short_sum) >> SHORT_SHIFT,
                                  (NOISE_MULTIPLE * long_sum) >> LONG_SHIFT)
            lead_threshold = max(threshold, noise_threshold)

            # Classify the rail, and test no slope inside a railed run
            sign = 1 if value >= RAIL else (-1 if value <= -RAIL else 0)
            inside_run = sign != 0 and sign == self.rail_sign[lead]
            near_rail = sign != 0 or self.rail_sign[lead] != 0
            rises = not inside_run and difference > lead_threshold
            falls = not inside_run and difference < -lead_threshold
            if enable and (lead_enable >> lead) & 1 and (usable >> lead) & 1 and (rises or falls or sign != 0):
                steep = True
            if sign != 0:
                railed |= 1 << lead
            if self.rail_sign[lead] != 0 and sign != self.rail_sign[lead]:
                returns |= 1 << lead
            if sign == 0:
                self.run_length[lead] = 0
            elif not inside_run:
                self.run_length[lead] = 1
            else:
                self.run_length[lead] = min(RUN_LIMIT, self.run_length[lead] + 1)
            self.rail_sign[lead] = sign

            # Read the guard, then restart it while a run outlasts the longest width
            guard_was = self.guard[lead]
            if sign != 0 and self.run_length[lead] > w_max:
                self.guard[lead] = GUARD
            elif self.guard[lead] > 0:
                self.guard[lead] -= 1
            in_use = (enable and (lead_enable >> lead) & 1 and (usable >> lead) & 1
                      and guard_was == 0)

            # Update the noise sums on quiet samples of a lead in use, away from a rail
            if in_use and not near_rail and not (rises or falls):
                short_sum += abs(difference) - (short_sum >> SHORT_SHIFT)
                long_sum += abs(difference) - (long_sum >> LONG_SHIFT)
                if short_sum >= 1 << SHORT_WIDTH or long_sum >= 1 << LONG_WIDTH:
                    raise ValueError(f"noise sums {short_sum} and {long_sum} of lead {lead} overflow")
                self.short_sum[lead] = short_sum
                self.long_sum[lead] = long_sum

            # Test the width, passing over an opposite slope below the shortest width
            if not in_use:
                armed[lead] = False
            elif self.armed[lead]:
                age = self.age[lead] + 1
                opposite = falls if self.rising[lead] else rises
                if age > w_max:
                    armed[lead] = False
                elif opposite and age >= w_min:
                    hits.append(lead)
                    armed[lead] = False
                else:
                    self.age[lead] = age
            elif self.hold == 0 and (rises or falls):
                armed[lead] = True
                self.rising[lead] = rises
                self.age[lead] = 0
                self.onset[lead] = stamp
        self.armed = armed

        # Drop an open mark while the detector is off, also in its decision sample
        if not enable:
            if self.mark_open:
                final = (self.gather + 1 >= GATHER
                         and number - self.gather_onset[2] >= w_max + SETTLE)
                self.disabled.append((self.gather_onset[2], number, final))
            self.armed = [False] * LEADS
            self.drop_mark()
            return None

        # Open a mark on the first hit, reload the hold on a return inside its span
        if not self.mark_open and hits:
            self.mark_open = True
            self.gather = 1
            self.gather_leads = 0
            self.gather_onset = None
            self.hold = HOLD
        else:
            if self.mark_open and self.gather <= GATHER:
                self.gather += 1
            if self.mark_open and returns:
                self.hold = HOLD
                self.reloads += 1
            elif self.hold > 0:
                self.hold -= 1

        # Gather the hits of three samples, earliest onset first
        if self.mark_open and self.gather <= GATHER:
            for lead in hits:
                self.gather_leads |= 1 << lead
                if self.gather_onset is None or self.onset[lead][2] < self.gather_onset[2]:
                    self.gather_onset = self.onset[lead]

        # Open the span on the first hit, and move its last edge while the mark is open
        if self.mark_open and self.gather == 1:
            self.spans.append(("O", number, self.gather_onset[2] % SPAN_INDEX))
            self.last_edge = number
        elif self.mark_open and steep:
            self.last_edge = number

        # Decide the mark once the longest width and the settling have passed its onset
        if not (self.mark_open and self.gather >= GATHER
                and number - self.gather_onset[2] >= w_max + SETTLE):
            return None

        # Take out the leads still railed, and drop the mark if none is left
        leads = self.gather_leads & ~railed
        self.armed = [False] * LEADS
        self.mark_open = False
        self.gather = 0
        self.gather_leads = 0
        if not leads:
            self.drops.append((self.gather_onset[2], number))
            return None
        onset_tick, onset_phase, onset_number = self.gather_onset
        self.spans.append(("X", number, onset_number % SPAN_INDEX, self.last_edge % SPAN_INDEX))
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
        self.decisions.append((onset_number, number))
        return ((onset_tick, onset_phase, leads, self.count),
                (energy_first, last, timing_first, (last + TIMING_EXTRA) & MASK48))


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
            elif tag in ("S", "K", "W", "P", "B", "L", "R", "C", "E", "O", "X"):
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
    expected_spans = []
    stamp_to_sample = {}
    cycle_to_sample = {}
    samples = 0
    previous_onset = None
    for tag, field in entries:
        if tag == "R":
            model.restart()
            previous_onset = None
        elif tag == "C":
            model.clear()
            previous_onset = None
        elif tag == "S":
            values = [int(v) for v in field]
            cycle, number, tick = values[0], values[1], values[2]
            stamp_to_sample[(tick, model.phase)] = number
            cycle_to_sample[cycle] = number
            spans_before = len(model.spans)
            result = model.sample(tick, values[3:6], *values[6:13])
            for span in model.spans[spans_before:]:
                expected_spans.append((span[0], cycle + 1) + span[2:])
            samples += 1
            if not values[8]:
                previous_onset = None
            if result:
                expected_marks.append((cycle + 1,) + result[0])
                expected_windows.append((cycle + 1,) + result[1])
                onset_number, decision_number = model.decisions[-1]
                onset = number - (decision_number - onset_number)

                # Check the model against the spacing of marks that the page promises
                if previous_onset is not None and onset - previous_onset < HOLD + 2:
                    print(f"model marks onsets at samples {previous_onset} and {onset}, "
                          f"closer than {HOLD + 2}")
                    errors += 1
                previous_onset = onset

    got_marks = [tuple(int(v) for v in field) for tag, field in entries if tag == "K"]
    got_windows = [tuple(int(v) for v in field) for tag, field in entries if tag == "W"]
    print(f"{samples} samples, model {len(expected_marks)} marks, design {len(got_marks)} marks")
    print(f"model dropped {len(model.drops)} marks whose leads were all railed, reloaded the hold "
          f"{model.reloads} times")
    print(f"model dropped {len(model.disabled)} open marks on a disable, "
          f"{sum(final for _, _, final in model.disabled)} of them in the decision sample")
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

    # Span messages to the excision unit: the open strobe at the first hit and the close strobe with the mark
    got_spans = [(tag, int(field[0])) + tuple(int(v) for v in field[1:]) for tag, field in entries
                 if tag in ("O", "X")]
    opens = sum(1 for span in expected_spans if span[0] == "O")
    print(f"model opened {opens} spans and closed {len(expected_spans) - opens}, design gave {len(got_spans)} "
          f"span strobes")
    if len(got_spans) != len(expected_spans):
        print(f"design gave {len(got_spans)} span strobes, model {len(expected_spans)}")
        errors += 1
    for want, got in zip(expected_spans, got_spans):
        if want != got:
            print(f"span: got {got}, expected {want}")
            errors += 1

    for mark, window in zip(got_marks, got_windows):
        print(f"mark at cycle {mark[0]}: tick {mark[1]} phase {mark[2]} leads {mark[3]:03b} "
              f"count {mark[4]}, energy window {window[1]} to {window[2]}, "
              f"timing window {window[3]} to {window[4]}")

    # Every pulse that must be found gets exactly one mark, and nothing else gets one
    pulses = [[int(field[0]), int(field[1]), float(field[2]), int(field[7]), 0]
              for tag, field in entries if tag == "P"]
    bursts = [(int(field[0]), int(field[1]), int(field[2]), float(field[3]), float(field[4]))
              for tag, field in entries if tag == "B"]
    steps = [(int(field[0]), int(field[1]), int(field[2]), float(field[3]))
             for tag, field in entries if tag == "L"]

    def surroundings(sample, leads=(1 << LEADS) - 1):
        """Name the bursts and lead-off steps on the given leads around a sample, for the report."""
        if sample is None:
            return ""
        names = [f"{rms:.0f} uV burst at {rate / 1000:g} kHz on lead {lead}"
                 for lead, start, stop, rms, rate in bursts
                 if start <= sample < stop and (leads >> lead) & 1]
        names += [f"lead-off step to {level:g} on lead {lead}"
                  for lead, start, stop, level in steps
                  if start - 64 <= sample < stop + 128 and (leads >> lead) & 1]
        return f", {', '.join(names)}" if names else ""

    false_marks = 0
    false_in_bursts = 0
    onset_marks = {}
    late_edges = 0
    for index, mark in enumerate(got_marks):
        onset = stamp_to_sample.get((mark[1], mark[2]))
        owner = None
        if onset is not None:
            for pulse in pulses:
                early = NOISY_ONSET_EARLY if "burst" in surroundings(pulse[0]) else ONSET_EARLY
                if pulse[0] - early <= onset <= pulse[0] + ONSET_LATE:
                    if owner is None or abs(onset - pulse[0]) < abs(onset - owner[0]):
                        owner = pulse
        if owner is None:
            context = surroundings(onset, mark[3])
            print(f"false mark at tick {mark[1]} phase {mark[2]} leads {mark[3]:03b} "
                  f"(sample {onset}){context}")
            false_marks += 1
            false_in_bursts += "burst" in context
            levels = {round(rms) for lead, start, _, rms, _ in bursts
                      if start <= onset < start + ONSET_SPAN and (mark[3] >> lead) & 1}
            if levels:
                level = max(levels)
                onset_marks[level] = onset_marks.get(level, 0) + 1
        else:
            owner[4] += 1

            # Every edge of a pulse that starts in the span must have settled by the decision
            decision = cycle_to_sample.get(mark[0] - 1)
            if decision is None:
                print(f"mark at cycle {mark[0]} follows no accepted strobe")
                late_edges += 1
            else:
                for start, stop, width, _, _ in pulses:
                    if owner[0] <= start <= decision and stop + SETTLE - 1 > decision:
                        print(f"mark of the pulse at sample {owner[0]} decided at sample "
                              f"{decision}, before the edge at sample {stop} settled")
                        late_edges += 1
    def inside_level(sample):
        levels = [round(rms) for _, start, stop, rms, _ in bursts if start <= sample < stop]
        return max(levels) if levels else None

    missed = 0
    doubled = 0
    unwanted = 0
    inside_pulses = {}
    inside_missed = {}
    for start, _, width, wanted, marks in pulses:
        level = inside_level(start)
        if wanted == 1 and level is not None:
            inside_pulses[level] = inside_pulses.get(level, 0) + 1
        if wanted == 1 and marks == 0:
            print(f"missed pulse of {width:.0f} us at sample {start}{surroundings(start)}")
            missed += 1
            if level is not None:
                inside_missed[level] = inside_missed.get(level, 0) + 1
        elif wanted == 1 and marks > 1:
            print(f"pulse of {width:.0f} us at sample {start} marked {marks} times")
            doubled += 1
        elif wanted == 0 and marks:
            print(f"pulse of {width:.0f} us at sample {start} should not be marked")
            unwanted += 1
    required = sum(1 for pulse in pulses if pulse[3] == 1)
    if bursts:
        lead_seconds = sum(stop - start for _, start, stop, _, _ in bursts) / 16000
        inside = sum(1 for pulse in pulses if "burst" in surroundings(pulse[0]))
        print(f"{len(bursts)} noise bursts over {lead_seconds:.1f} lead-seconds, {false_in_bursts} "
              f"false marks in them, {inside} pulses inside them")
    print(f"{name}: {required} pulses to find, {missed} missed, {doubled} marked twice, "
          f"{unwanted} marked against the settings, {false_marks} false marks")
    if late_edges:
        print(f"{late_edges} pulse edges outside the span of their mark")
    errors += missed + doubled + unwanted + false_marks + late_edges

    # Excuse misses inside bursts up to the allowed rate for the level
    for level, count in sorted(inside_pulses.items()):
        allowed = math.ceil(INSIDE_MISS_RATES.get(level, 0) * count)
        misses = inside_missed.get(level, 0)
        if misses or allowed:
            print(f"{level} uV bursts: {misses} of {count} pulses inside missed, {allowed} allowed")
        errors -= min(misses, allowed)

    # Excuse marks at burst onsets up to the allowed rate for the level
    for level in sorted({round(rms) for _, _, _, rms, _ in bursts}):
        onsets = sum(1 for _, _, _, rms, _ in bursts if round(rms) == level)
        allowed = math.ceil(ONSET_RATES.get(level, 0) * onsets)
        marks = onset_marks.get(level, 0)
        if marks or allowed:
            print(f"{level} uV bursts: {marks} false marks at {onsets} lead onsets, {allowed} allowed")
        errors -= min(marks, allowed)

    print("CHECK PASSED" if errors == 0 else f"CHECK FAILED: {errors} errors")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
