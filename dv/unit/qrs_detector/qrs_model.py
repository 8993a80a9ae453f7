#!/usr/bin/env python3
"""Tick-level model of the QRS detector."""

import argparse
import os
import sys

LEADS = 3
CONFIRM = 24
LEARN_TICKS = 2048
LEARN_SETTLE_TICKS = 384
THRESHOLD_FLOOR = 16
JOIN_TICKS = 255
SPAN_AFTER = 63
RR_INITIAL = 1000
DROP_AGE = 4096 - 1 - 128
MASK38 = (1 << 38) - 1


def clamp(value, low, high):
    return max(low, min(high, value))


class Detector:
    def __init__(self, settings):
        self.settings = settings
        self.fiducials = []
        self.watermarks = []
        self.pulses = []
        self.reset(None)

    def reset(self, tick):
        if tick is not None and self.rsync_count:
            self.pulses[-1][1] = tick
        if tick is not None and self.watermark != 0:
            self.watermarks.append((tick, 0))
        self.filtered = [0] * LEADS
        self.older = [0] * LEADS
        self.use_count = [0] * LEADS
        self.baseline = [0] * LEADS
        self.smooth = 0
        self.learn_count = 0
        self.learning = True
        self.smooth_max = 0
        self.smooth_previous = 0
        self.smooth_older = 0
        self.blank_previous = 0
        self.spk = 0
        self.npk = 0
        self.eligible_start = 0
        self.armed = False
        self.blocks = [None, None, None]
        self.open = False
        self.held = None
        self.anchor = 0
        self.anchor_real = False
        self.stage = 0
        self.rr = [RR_INITIAL] * 8
        self.rr_pointer = 0
        self.watermark = 0
        self.rsync_pending = None
        self.rsync_count = 0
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

    def step(self, n, samples, usable, blank):
        cfg = self.settings
        if 0 <= cfg.get("change_at", -1) <= n:
            cfg = {key: cfg.get(key + "_after", value) for key, value in cfg.items()}
        delay = clamp(cfg["delay"], 24, 32)
        width = max(cfg["width"], 1)
        refractory = max(cfg["refractory"], 198)
        pause = clamp(cfg["pause"], 400, 3000)
        in_use = [bool(usable >> k & 1) and bool(cfg["enable"] >> k & 1) for k in range(LEADS)]

        # Energy, peak signal and baselines
        track = self.learning or (not self.open and self.smooth_previous < (self.threshold() >> 1))
        energy = 0
        peak = 0
        for k in range(LEADS):
            x = samples[k]
            self.use_count[k] = min(self.use_count[k] + 1, JOIN_TICKS) if in_use[k] else 0
            joined = self.use_count[k] == JOIN_TICKS
            if joined:
                filtered = self.filtered[k] + x - (self.filtered[k] >> 3)
            else:
                filtered = x << 3
            if joined:
                slope = abs(filtered - self.older[k]) >> 11
                energy += slope * slope
            if joined:
                peak += abs(x - (self.baseline[k] >> 6))
                if track:
                    self.baseline[k] = self.baseline[k] + x - (self.baseline[k] >> 6)
            else:
                self.baseline[k] = x << 6
            self.older[k] = self.filtered[k]
            self.filtered[k] = filtered
        s = self.smooth - (self.smooth >> 4) + energy
        self.smooth = s

        threshold = self.threshold()
        half = threshold >> 1
        was_learning = self.learning
        eligible = not was_learning and n >= self.eligible_start

        # Blocks
        if n % 16 == 0:
            self.blocks = [None, self.blocks[0], self.blocks[1]]
        if eligible and (self.blocks[0] is None or peak > self.blocks[0][0]):
            self.blocks[0] = (peak, n, blank)
        span = None
        for entry in reversed(self.blocks):
            if entry is not None and (span is None or entry[0] > span[0]):
                span = entry

        spk_next = self.spk
        npk_next = self.npk
        report = None
        decided = False

        if self.learning:
            # Skip the filter start-up transient
            if self.learn_count >= LEARN_SETTLE_TICKS:
                self.smooth_max = max(self.smooth_max, s)
            self.learn_count += 1
            if self.learn_count == LEARN_TICKS:
                self.learning = False
                spk_next = self.smooth_max >> 1
                npk_next = self.smooth_max >> 4
                self.anchor = n
                self.anchor_real = False
                self.eligible_start = n + 1
                self.set_watermark(n, n)
        else:
            # Noise peak and candidate
            sp = self.smooth_previous
            if (sp > self.smooth_older and sp >= s and n - 1 >= self.eligible_start
                    and not self.blank_previous and not self.open and sp < threshold):
                npk_next = self.npk + ((sp - self.npk) >> 3)
                if sp >= half and (self.held is None or sp > self.held[0]):
                    self.held = (sp, span[1], span[2])

            # Open detection
            if self.open:
                self.epk = max(self.epk, s)
                if n <= self.n0 + SPAN_AFTER and peak > self.cand[0]:
                    self.cand = (peak, n, blank)
            elif eligible and not blank and self.armed and s >= threshold:
                self.open = True
                self.n0 = n
                self.cand = span
                self.epk = s
                self.fallback = None
                if n - span[1] > delay:
                    self.fallback = span
                    self.cand = (peak, n, blank)
            if self.open and n - self.cand[1] >= CONFIRM:
                decided = True
                self.open = False
                chosen = self.cand
                if self.fallback is not None and self.fallback[0] >= self.cand[0]:
                    chosen = self.fallback
                late = n - chosen[1] > delay
                report = (chosen[1], 0, int(late), chosen[2])
                spk_next = self.spk + ((self.epk - self.spk) >> 3)
                if not late:
                    start = chosen[1] + delay
                    if start == n:
                        self.rsync_pending = None
                        self.start_rsync(n, width)
                        width = None
                    else:
                        self.rsync_pending = start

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
                    report = (held[1], 1, 0, held[2])
                    spk_next = self.spk + ((held[0] - self.spk) >> 2)
                    self.search_back_count = min(self.search_back_count + 1, 0xFFFF)
                elif self.stage == 0 and rr166 < pause:
                    self.stage = 1
                else:
                    self.anchor += pause
                    self.anchor_real = False
                    self.stage = 0
                    self.set_watermark(n, self.anchor)
                    self.eligible_start = max(self.eligible_start, n + 1)
                    self.blocks = [None, None, None]
                    if self.spk > self.npk:
                        spk_next = self.npk + ((self.spk - self.npk) >> 1)
                    if self.level_threshold() == 0:
                        self.learning = True
                        self.learn_count = 0
                        self.smooth_max = 0

        # Report
        if report is not None:
            tick = report[0]
            self.fiducials.append((n,) + report)
            self.set_watermark(n, tick)
            if self.anchor_real:
                self.rr[self.rr_pointer] = min(tick - self.anchor, 4095)
                self.rr_pointer = (self.rr_pointer + 1) % 8
            self.anchor = tick
            self.anchor_real = True
            self.stage = 0
            self.eligible_start = max(tick + refractory, n + 1)
            self.blocks = [None, None, None]
            self.held = None
            self.armed = False
        elif not was_learning and s < threshold:
            self.armed = True

        # R-sync counter
        if width is not None:
            if self.rsync_pending is not None and self.rsync_pending == n:
                self.rsync_pending = None
                self.start_rsync(n, width)
            elif self.rsync_count:
                self.rsync_count -= 1
                if self.rsync_count == 0:
                    self.pulses[-1][1] = n

        self.spk = spk_next & MASK38
        self.npk = npk_next & MASK38
        self.smooth_older = self.smooth_previous
        self.smooth_previous = s
        self.blank_previous = blank

    def start_rsync(self, n, width):
        # A reload while the pin is high stretches the running pulse
        if not self.rsync_count:
            self.pulses.append([n, None])
        self.rsync_count = width


def read_settings(folder):
    settings = {}
    with open(os.path.join(folder, "settings.txt")) as handle:
        for line in handle:
            key, value = line.split()
            settings[key] = int(value)
    return settings


def run(folder):
    settings = read_settings(folder)
    model = Detector(settings)
    clear_at = settings.get("clear_at", -1)
    with open(os.path.join(folder, "stim.txt")) as handle:
        for line in handle:
            fields = [int(value) for value in line.split()]
            n = fields[0]
            if n == clear_at:
                model.reset(n)
            model.step(n, fields[1:4], fields[4], fields[5])
    return model


def write(model, folder):
    with open(os.path.join(folder, "fid_model.txt"), "w") as handle:
        for entry in model.fiducials:
            handle.write(" ".join(str(value) for value in entry) + "\n")
    with open(os.path.join(folder, "wm_model.txt"), "w") as handle:
        for tick, value in model.watermarks:
            handle.write(f"{tick} {value}\n")
    with open(os.path.join(folder, "rsync_model.txt"), "w") as handle:
        for rise, fall in model.pulses:
            handle.write(f"{rise} {fall if fall is not None else -1}\n")
    with open(os.path.join(folder, "count_model.txt"), "w") as handle:
        handle.write(f"{model.search_back_count} {model.drop_count}\n")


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
          f"{model.search_back_count} search-back, {model.drop_count} dropped")
    if not args.check:
        return 0
    errors = sum(compare(args.folder, name) for name in ("fid", "wm", "rsync", "count"))
    print("qrs_model: RTL matches the model" if errors == 0 else
          f"qrs_model: {errors} differences from the model")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
