#!/usr/bin/env python3
"""Tick-level model of the QRS detector, written from its specification page."""

import argparse
import os
import sys

LEADS = 3
CONFIRM = 24
LEARN_TICKS = 2560
LEARN_TICKS_MIN = 674
LEARN_SETTLE_TICKS = 384
THRESHOLD_FLOOR = 16
JOIN_TICKS = 255
JOIN_WAIT_TICKS = 4095
JOIN_QUIET_SHIFT = 5
JOIN_QUIET = 64
QUIET_MAX = 255
LATE_MAX = 0xFFFF
SPAN_AFTER = 63
RR_INITIAL = 1000
DROP_AGE = 4096 - 1 - 128
MASK38 = (1 << 38) - 1
TIMING_TAPS = 21
TIMING_DELAY = (10, 10)
TIMING_DELAY_MAX = max(TIMING_DELAY)
DELAY_MIN = CONFIRM + 1
EXCISION_HALF_TICKS = 8
DELAY_MAX = (84 - EXCISION_HALF_TICKS - TIMING_TAPS) // 2 - 2
WIDTH_MAX = 191
FIT_HALF = 6
FIT_POINTS = 2 * FIT_HALF + 1
LINE_LENGTH = DELAY_MAX + FIT_HALF
SINCE_MAX = 0xFFFF
CHANGE_MAX = 255
OUTPUT_LATENCY = 28
HALF_TICK = 4096


def clamp(value, low, high):
    return max(low, min(high, value))


def fit_fraction(values):
    """Least-squares apex offset of 13 peak values in cycles, -4096..4095."""
    slope = sum(t * values[t + FIT_HALF] for t in range(-FIT_HALF, FIT_HALF + 1))
    curve = sum((t * t - 14) * values[t + FIT_HALF] for t in range(-FIT_HALF, FIT_HALF + 1))
    if curve >= 0:
        return 0
    numerator = 11 * abs(slope)
    divisor = -curve
    if numerator >= divisor:
        quotient = HALF_TICK
    else:
        quotient = (numerator * HALF_TICK) // divisor
    return min(quotient, HALF_TICK - 1) if slope >= 0 else -quotient


class Detector:
    def __init__(self, settings, windows):
        self.settings = settings
        self.windows = windows
        self.fiducials = []
        self.watermarks = []
        self.pulses = []
        self.watermark = 0
        self.joins = []
        self.lates = []
        self.joined_mask = 0
        self.late_seen = 0
        self.errors = []
        self.reset(None)

    def reset(self, tick):
        if tick is not None and self.watermark != 0:
            self.watermarks.append((tick, 0))
        if tick is not None and self.joined_mask != 0:
            self.joins.append((tick, 0))
        if tick is not None and self.late_seen != 0:
            self.lates.append((tick, 0))
        self.joined_mask = 0
        self.late_seen = 0
        self.first_tick = tick
        self.filtered = [0] * LEADS
        self.older = [0] * LEADS
        self.use_count = [0] * LEADS
        self.quiet_count = [0] * LEADS
        self.joined = [False] * LEADS
        self.late_count = 0
        self.baseline = [0] * LEADS
        self.high = [0] * LEADS
        self.low = [0] * LEADS
        self.score = [0] * LEADS
        self.smooth = 0
        self.learn_count = 0
        self.learning = True
        self.smooth_max = 0
        self.unjoined = False
        self.smooth_previous = 0
        self.smooth_older = 0
        self.blank_previous = False
        self.timing_blank_previous = False
        self.spk = 0
        self.npk = 0
        self.eligible_start = 0
        self.armed = False
        self.blocks = [None, None, None]
        self.line = {}
        self.open = False
        self.cand = None
        self.fallback = None
        self.held = None
        self.anchor = 0
        self.anchor_real = False
        self.stage = 0
        self.rr = [RR_INITIAL] * 8
        self.rr_pointer = 0
        self.watermark = 0
        self.rise = None
        self.since = SINCE_MAX
        self.change_count = CHANGE_MAX
        self.mains_previous = None
        self.search_back_count = 0
        self.drop_count = 0

    def level_threshold(self):
        if self.spk > self.npk:
            return self.npk + ((self.spk - self.npk) >> 2)
        return self.npk

    def threshold(self):
        return max(self.level_threshold(), THRESHOLD_FLOOR)

    def set_watermark(self, tick, value):
        self.watermark = value
        self.watermarks.append((tick, value))

    def window_at(self, n):
        """Latest window received before the strobe of tick n, since the last restart."""
        chosen = None
        for window in self.windows:
            arrival = window[0]
            if arrival > n:
                break
            if self.first_tick is not None and arrival <= self.first_tick:
                continue
            chosen = window
        return chosen

    def config(self, n):
        cfg = self.settings
        if 0 <= cfg.get("change_at", -1) <= n:
            cfg = {key: cfg.get(key + "_after", value) for key, value in cfg.items()}
        return cfg

    def learn_length(self, n):
        """Clamped learning length captured with tick n, after every write up to that tick."""
        length = self.settings.get("learn", LEARN_TICKS)
        for tick, value in self.settings.get("learn_writes", []):
            if tick <= n:
                length = value
        return max(length, LEARN_TICKS_MIN)

    def step(self, n, samples, usable, timing, mains):
        if self.first_tick is None:
            self.first_tick = n - 1
        cfg = self.config(n)
        delay = clamp(cfg["delay"], DELAY_MIN, DELAY_MAX)
        refractory = max(cfg["refractory"], 198)
        pause = clamp(cfg["pause"], 400, 3000)
        in_use = [bool(usable >> k & 1) and bool(cfg["enable"] >> k & 1) for k in range(LEADS)]

        # Window in force: zero stored peaks of its timing range, count marked ticks
        window = self.window_at(n)
        energy_blank = timing_blank = False
        self.since = min(self.since + 1, SINCE_MAX)
        if window is not None:
            _, energy_first, energy_last, timing_first, timing_last = window
            energy_blank = energy_first <= n <= energy_last
            timing_blank = timing_first <= n <= timing_last

            def covered(tick):
                return timing_first <= tick <= timing_last

            for tick in self.line:
                if covered(tick):
                    self.line[tick] = 0
            self.blocks = [(0, e[1]) if e is not None and covered(e[1]) else e for e in self.blocks]
            if self.open and covered(self.cand[1]):
                self.cand = (0, self.cand[1])
            if self.open and self.fallback is not None and covered(self.fallback[1]):
                self.fallback = (0, self.fallback[1])
            for first, last in ((energy_first, energy_last), (timing_first, timing_last)):
                if first <= n:
                    self.since = min(self.since, min(n - min(last, n), SINCE_MAX))

        # Mains setting change
        if self.mains_previous is not None and mains != self.mains_previous:
            self.change_count = 0
        elif self.mains_previous is not None:
            self.change_count = min(self.change_count + 1, CHANGE_MAX)
        self.mains_previous = mains

        # Quiet rule, with the levels and the open detection as they stand before the tick
        quiet_span = cfg.get("join_quiet", JOIN_QUIET)
        levels_known = quiet_span != 0 and not self.learning and self.level_threshold() != 0
        quiet_limit = self.threshold() >> JOIN_QUIET_SHIFT
        joined_before = list(self.joined)
        join_allowed = (not self.open and self.smooth_previous < (self.threshold() >> 1)
                        and not energy_blank and not timing_blank
                        and not self.blank_previous and not self.timing_blank_previous)

        # Energy, timing peak signal, baselines and extremes
        track = self.learning or (not self.open and self.smooth_previous < (self.threshold() >> 1))
        settled_learning = self.learning and self.learn_count >= LEARN_SETTLE_TICKS
        energy = 0
        total = 0
        for k in range(LEADS):
            x = samples[k]
            z = timing[k]

            # Use count, quiet count and join, under the rule only while another lead was joined
            rule = levels_known and any(joined_before[j] for j in range(LEADS) if j != k)
            waiting = False
            if not in_use[k]:
                self.use_count[k] = 0
                self.quiet_count[k] = 0
                self.joined[k] = False
            else:
                self.use_count[k] = min(self.use_count[k] + 1, JOIN_WAIT_TICKS)
                if self.joined[k]:
                    self.quiet_count[k] = 0
                else:
                    waiting = rule
            lowpass = self.filtered[k] + x - (self.filtered[k] >> 3)
            slope = abs(lowpass - self.older[k]) >> 11
            if in_use[k] and not self.joined[k]:
                if not rule:
                    self.quiet_count[k] = 0
                elif not energy_blank:
                    quiet = slope * slope <= quiet_limit
                    self.quiet_count[k] = min(self.quiet_count[k] + 1, QUIET_MAX) if quiet else 0
                if self.use_count[k] >= JOIN_TICKS and (
                        not rule or (join_allowed and (
                            self.quiet_count[k] >= quiet_span
                            or self.use_count[k] == JOIN_WAIT_TICKS))):
                    self.joined[k] = True
            joined = self.joined[k]
            if joined:
                filtered = lowpass
                energy += slope * slope
                deviation = z - (self.baseline[k] >> 6)
                mode = cfg.get("polarity", 0) >> (2 * k) & 3
                negative = mode == 2 or (mode in (0, 3) and self.score[k] < 0)
                total += max(-deviation if negative else deviation, 0)
                if track:
                    self.baseline[k] = self.baseline[k] + z - (self.baseline[k] >> 6)
                if not track or settled_learning:
                    self.high[k] = max(self.high[k], deviation)
                    self.low[k] = max(self.low[k], -deviation)
            else:
                filtered = lowpass if waiting else x << 3
                self.baseline[k] = z << 6
                self.score[k] = 0
            self.older[k] = self.filtered[k]
            self.filtered[k] = filtered
        if energy_blank:
            energy = 0
        peak = 0 if timing_blank else total
        s = self.smooth - (self.smooth >> 4) + energy
        self.smooth = s

        threshold = self.threshold()
        half = threshold >> 1
        was_learning = self.learning
        eligible = not was_learning and n >= self.eligible_start

        # Blocks and delay line
        if n % 16 == 0:
            self.blocks = [None, self.blocks[0], self.blocks[1]]
        if eligible and (self.blocks[0] is None or peak > self.blocks[0][0]):
            self.blocks[0] = (peak, n)
        span = None
        for entry in reversed(self.blocks):
            if entry is not None and (span is None or entry[0] > span[0]):
                span = entry
        self.line[n] = peak
        self.line.pop(n - LINE_LENGTH, None)

        spk_next = self.spk
        npk_next = self.npk
        report = None
        decided = False
        real_time = False
        restart = False
        if not was_learning and self.level_threshold() == 0:
            self.errors.append(f"level threshold zero at tick {n}, past learning")

        if self.learning:
            # Skip the filter start-up transient
            if self.learn_count >= LEARN_SETTLE_TICKS:
                self.smooth_max = max(self.smooth_max, s)
                if not any(self.joined):
                    self.unjoined = True
            last = self.learn_count >= self.learn_length(n) - 1
            self.learn_count += 1
            if last:
                self.learning = False
                spk_next = self.smooth_max >> 1
                npk_next = self.smooth_max >> 4
                self.anchor = n
                self.anchor_real = False
                self.eligible_start = n + 1
                self.set_watermark(n, n - TIMING_DELAY_MAX)
                self.score = [self.high[k] - self.low[k] for k in range(LEADS)]
                self.high = [0] * LEADS
                self.low = [0] * LEADS

                # Learn again when no level came from a lead in use
                restart = self.smooth_max < THRESHOLD_FLOOR or self.unjoined
        else:
            # Noise peak and candidate
            sp = self.smooth_previous
            if (sp > self.smooth_older and sp >= s and n - 1 >= self.eligible_start
                    and not self.blank_previous and not self.open and sp < threshold):
                npk_next = self.npk + ((sp - self.npk) >> 3)
                if sp >= half and (self.held is None or sp > self.held[0]):
                    self.held = (sp, span[1])

            # Open detection
            if self.open:
                self.epk = max(self.epk, s)
                if n <= self.n0 + SPAN_AFTER and peak > self.cand[0]:
                    self.cand = (peak, n)
            elif eligible and not energy_blank and self.armed and s >= threshold:
                self.open = True
                self.n0 = n
                self.cand = span
                self.epk = s
                self.fallback = None
                if n - span[1] > delay or self.since < n - span[1]:
                    self.fallback = span
                    self.cand = (peak, n)
            if self.open and n - self.cand[1] >= CONFIRM:
                decided = True
                real_time = True
                self.open = False
                chosen = self.cand
                if self.fallback is not None and self.fallback[0] >= self.cand[0]:
                    chosen = self.fallback
                apex = chosen[1]
                late = n - apex > delay - 1
                paced = self.since <= n - apex + FIT_HALF
                settling = n - apex - FIT_HALF <= self.change_count <= n - apex + FIT_HALF - 1
                fraction = 0
                if not late:
                    fraction = fit_fraction([self.line.get(apex + t, 0)
                                             for t in range(-FIT_HALF, FIT_HALF + 1)])
                report = (apex, 0, int(late), int(paced), int(settling), fraction)
                if late:
                    self.late_count = min(self.late_count + 1, LATE_MAX)
                spk_next = self.spk + ((self.epk - self.spk) >> 3)
                if not late and not paced and not settling:
                    self.rise = (apex + delay - 1, HALF_TICK + fraction)

            # Search-back deadline
            elapsed = n - self.anchor
            avg = sum(self.rr) >> 3
            rr166 = avg + (avg >> 1) + (avg >> 3) + (avg >> 5) + (avg >> 7)
            deadline = (min(rr166, pause) if self.stage == 0 else pause) + CONFIRM
            if not decided and not self.open and elapsed >= deadline:
                held = self.held
                if held is not None and n - held[1] > DROP_AGE:
                    self.drop_count = min(self.drop_count + 1, 0xFFFF)
                    self.held = None
                    held = None
                if held is not None:
                    report = (held[1], 1, 0, 0, 0, 0)
                    spk_next = self.spk + ((held[0] - self.spk) >> 2)
                    self.search_back_count = min(self.search_back_count + 1, 0xFFFF)
                elif self.stage == 0 and rr166 < pause:
                    self.stage = 1
                else:
                    self.set_watermark(n, self.anchor + pause - TIMING_DELAY[mains])
                    self.anchor += pause
                    self.anchor_real = False
                    self.stage = 0
                    self.eligible_start = max(self.eligible_start, n + 1)
                    self.blocks = [None, None, None]
                    self.high = [0] * LEADS
                    self.low = [0] * LEADS
                    if self.spk > self.npk:
                        spk_next = self.npk + ((self.spk - self.npk) >> 1)

        # Report
        if report is not None:
            apex = report[0]
            tick = apex - TIMING_DELAY[mains]
            self.fiducials.append((n, tick) + report[1:])
            self.set_watermark(n, tick)
            if self.anchor_real:
                self.rr[self.rr_pointer] = min(apex - self.anchor, 4095)
                self.rr_pointer = (self.rr_pointer + 1) % 8
            self.anchor = apex
            self.anchor_real = True
            self.stage = 0
            self.eligible_start = max(apex + refractory, n + 1)
            self.blocks = [None, None, None]
            self.held = None
            self.armed = False
            if real_time:
                for k in range(LEADS):
                    if self.joined[k]:
                        self.score[k] = self.score[k] - (self.score[k] >> 3) + self.high[k] - self.low[k]
            self.high = [0] * LEADS
            self.low = [0] * LEADS
        elif not was_learning and s < threshold:
            self.armed = True

        # R-sync rise event of this tick
        if self.rise is not None and self.rise[0] == n:
            width = clamp(cfg["width"], 1, WIDTH_MAX)
            self.pulses.append((n, self.rise[1], n + width))
            self.rise = None

        # Joined leads and late count as the output cycle of the tick shows them
        mask = sum(1 << k for k in range(LEADS) if self.joined[k])
        if mask != self.joined_mask:
            self.joins.append((n, mask))
            self.joined_mask = mask
        if self.late_count != self.late_seen:
            self.lates.append((n, self.late_count))
            self.late_seen = self.late_count

        self.spk = spk_next & MASK38
        self.npk = npk_next & MASK38
        self.smooth_older = self.smooth_previous
        self.smooth_previous = s
        self.blank_previous = energy_blank
        self.timing_blank_previous = timing_blank

        # Restart learning from the detection state of a reset, as the last step of the tick. The
        # anchor, E and watermark keep the values of the learning end.
        if restart:
            self.restart_learning()

    def restart_learning(self):
        self.learning = True
        self.learn_count = 0
        self.smooth_max = 0
        self.unjoined = False
        self.spk = 0
        self.npk = 0
        self.armed = False
        self.open = False
        self.cand = None
        self.fallback = None
        self.epk = 0
        self.blocks = [None, None, None]
        self.high = [0] * LEADS
        self.low = [0] * LEADS
        self.held = None
        self.stage = 0


def read_settings(folder):
    settings = {}
    with open(os.path.join(folder, "settings.txt")) as handle:
        for line in handle:
            key, *values = line.split()
            if key == "learn_write":
                # Tick whose strobe first carries the new length, and the length
                settings.setdefault("learn_writes", []).append((int(values[0]), int(values[1])))
            else:
                settings[key] = int(values[0])
    return settings


def read_windows(folder):
    windows = []
    path = os.path.join(folder, "blank.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                windows.append(tuple(int(value) for value in line.split()))
    return sorted(windows, key=lambda window: window[0])


def read_cycles(folder):
    cycles = {}
    path = os.path.join(folder, "cycles.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                index, cycle = line.split()
                cycles[int(index)] = int(cycle)
    return cycles


def event_cycle(cycles, tick, offset):
    """Cycle of an R-sync event: offset cycles after the output cycle, at most the next one."""
    if tick not in cycles:
        return None
    cycle = cycles[tick] + OUTPUT_LATENCY + offset
    if tick + 1 in cycles:
        cycle = min(cycle, cycles[tick + 1] + OUTPUT_LATENCY)
    return cycle


def pulse_edges(model, cycles, clear_cycle):
    """Merge the rise and fall events into observed edges of the pin."""
    clear_at = model.settings.get("clear_at", -1)
    edges = []
    for rise_tick, offset, fall_tick in model.pulses:
        rise = event_cycle(cycles, rise_tick, offset)
        fall = event_cycle(cycles, fall_tick, offset)
        if rise is None:
            continue
        restarted = False
        if clear_cycle is not None and rise_tick < clear_at:
            # A clear drops events not yet due and ends a running pulse
            if rise >= clear_cycle:
                continue
            if fall is None or fall >= clear_cycle:
                fall = "clear"
        elif clear_cycle is not None:
            restarted = bool(edges) and edges[-1][1] == "clear"

        # A rise at or before the pending fall stretches the running pulse
        if edges and not restarted and edges[-1][1] not in (None, "clear") and rise <= edges[-1][1]:
            edges[-1][1] = fall
        else:
            edges.append([rise, fall])
    return edges


def run(folder):
    settings = read_settings(folder)
    model = Detector(settings, read_windows(folder))
    clear_at = settings.get("clear_at", -1)
    with open(os.path.join(folder, "stim.txt")) as handle:
        for line in handle:
            fields = [int(value) for value in line.split()]
            n = fields[0]
            if n == clear_at:
                model.reset(n)
            model.step(n, fields[1:4], fields[4], fields[5:8], fields[8])
    return model


def write(model, folder):
    with open(os.path.join(folder, "fid_model.txt"), "w") as handle:
        for entry in model.fiducials:
            handle.write(" ".join(str(value) for value in entry) + "\n")
    with open(os.path.join(folder, "wm_model.txt"), "w") as handle:
        for tick, value in model.watermarks:
            handle.write(f"{tick} {value}\n")
    cycles = read_cycles(folder)
    clear_cycle = model.settings.get("clear_cycle", -1)
    edges = pulse_edges(model, cycles, clear_cycle if clear_cycle >= 0 else None)
    with open(os.path.join(folder, "rsync_model.txt"), "w") as handle:
        for rise, fall in edges:
            handle.write(f"{rise} {fall if fall is not None else -1}\n")
    with open(os.path.join(folder, "count_model.txt"), "w") as handle:
        handle.write(f"{model.search_back_count} {model.drop_count}\n")
    with open(os.path.join(folder, "join_model.txt"), "w") as handle:
        for tick, mask in model.joins:
            handle.write(f"{tick} {mask}\n")
    with open(os.path.join(folder, "late_model.txt"), "w") as handle:
        for tick, count in model.lates:
            handle.write(f"{tick} {count}\n")


def compare(folder, name):
    with open(os.path.join(folder, f"{name}_model.txt")) as handle:
        expected = handle.read().split("\n")
    with open(os.path.join(folder, f"{name}_rtl.txt")) as handle:
        actual = handle.read().split("\n")
    errors = 0
    for line, (want, got) in enumerate(zip(expected, actual)):
        if want != got:
            errors += 1
            if errors <= 10:
                print(f"qrs_model: {name} line {line + 1}: model '{want}', rtl '{got}'")
    if len(expected) != len(actual):
        errors += 1
        print(f"qrs_model: {name}: model has {len(expected) - 1} lines, rtl {len(actual) - 1}")
    print(f"qrs_model: {name}: {len(expected) - 1} lines compared, {errors} mismatches")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="test output folder with stim.txt and settings.txt")
    parser.add_argument("--check", action="store_true", help="compare with the RTL dump")
    args = parser.parse_args()
    print(f"qrs_model: running {args.folder}")
    model = run(args.folder)
    write(model, args.folder)
    print(f"qrs_model: {len(model.fiducials)} fiducials, "
          f"{model.search_back_count} search-back, {model.drop_count} dropped, "
          f"{model.late_count} late, {len(model.joins)} joined changes")
    for message in model.errors[:10]:
        print(f"qrs_model: {message}")
    if model.errors:
        print(f"qrs_model: {len(model.errors)} ticks break the model's own rules")
        return 1
    if not args.check:
        return 0
    errors = sum(compare(args.folder, name)
                 for name in ("fid", "wm", "rsync", "count", "join", "late"))
    print("qrs_model: RTL matches the model" if errors == 0 else
          f"qrs_model: {errors} differences from the model")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
