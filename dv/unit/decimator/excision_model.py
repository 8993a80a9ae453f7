"""Pacer pulse excision of the decimator page, on the CIC samples of one run."""

import math

DEPTH = 64
ONSET_LEAD = 4
SETTLE = 4
ONSET_REACH = 44
BASE = 8
WINDOW = 8
GAPS = (8, 16, 32)
TABLE = 64
OVERSHOOT_MIN = 256
TAIL_LIMIT = 16384
HANDOVER = 4
LIMIT = 1 << 20
RAIL = 1 << 19
STEPS = 1600
QUARTER = 400


def round_half_up(value):
    return int(math.floor(value + 0.5))


def tables():
    """Factors, ratio bounds per gap and the sine, from a quarter wave."""
    tau = [32.0 * 64.0 ** (i / 63.0) for i in range(TABLE)]
    factor = [round_half_up(math.exp(-1.0 / t) * (1 << 18)) for t in tau]
    bounds = [[round_half_up(math.exp(-gap / math.sqrt(tau[j] * tau[j + 1])) * (1 << 16))
               for j in range(TABLE - 1)] for gap in GAPS]
    quarter = [round_half_up(math.sin(6.283185307179586 * i / STEPS) * 32767.0) for i in range(QUARTER + 1)]
    sine = []
    for p in range(STEPS):
        if p <= QUARTER:
            sine.append(quarter[p])
        elif p < 2 * QUARTER:
            sine.append(quarter[2 * QUARTER - p])
        elif p <= 3 * QUARTER:
            sine.append(-quarter[p - 2 * QUARTER])
        else:
            sine.append(-quarter[STEPS - p])
    return factor, bounds, sine


FACTOR, BOUNDS, SINE = tables()


def clamp(value):
    return max(-LIMIT, min(LIMIT, value))


def rho(value):
    return (value + 128) >> 8


def step(value, scale):
    shrunk = (abs(value) * scale) >> 18
    return -shrunk if value < 0 else shrunk


def floor_div(numerator, denominator):
    return numerator // denominator


class Excision:
    """State of the three leads; push() takes one strobe and returns the words leaving the line."""

    def __init__(self, leads=3):
        self.leads = leads
        self.words = {}
        self.n = 0
        self.slots = [[[0, 0, 0], [0, 0, 0]] for _ in range(leads)]
        self.new = [[0, 0, 0] for _ in range(leads)]
        self.handover_at = None
        self.kept = [0] * leads
        self.wc = [0] * leads
        self.ws = [0] * leads
        self.mean = [0] * leads
        self.open_60 = 0
        self.span = None
        self.decay = None
        self.counts = {"spans": 0, "tails": 0, "kept": 0, "rejected": 0, "early": 0}

    def mains(self, lead, j, setting):
        phase = (j * (6 if setting else 5)) % STEPS
        return (self.wc[lead] * SINE[(phase + QUARTER) % STEPS] + self.ws[lead] * SINE[phase]) >> 27

    def write(self, lead, j, value):
        self.words[(lead, j)] = clamp(value)

    def word(self, lead, j):
        return self.words[(lead, j)]

    def push(self, values, usable, is_open, close, mains_60):
        n = self.n
        out = [self.words.pop((lead, n - DEPTH)) if n >= DEPTH else 0 for lead in range(self.leads)]

        # Unusable leads lose their tails
        for lead in range(self.leads):
            if not (usable >> lead) & 1:
                for slot in self.slots[lead]:
                    slot[0] = 0
                self.new[lead][0] = 0

        # Hand the new tails to their slots
        if self.handover_at == n:
            for lead in range(self.leads):
                if self.new[lead][0] != 0:
                    self.take_slot(lead)
            self.handover_at = None

        # Input word less the running tails, then the tail not yet handed over
        for lead in range(self.leads):
            value = values[lead]
            for slot in self.slots[lead]:
                if slot[0] != 0:
                    value -= rho(slot[0])
                    self.advance(slot)
            self.write(lead, n, value)
            if self.handover_at is not None and self.new[lead][0] != 0:
                self.write(lead, n, self.word(lead, n) - rho(self.new[lead][0]))
                self.advance(self.new[lead])

        if is_open:
            self.open_60 = mains_60

        if close is not None:
            onset, edge = close
            onset = max(onset, n - ONSET_REACH)
            start = onset - ONSET_LEAD
            if self.decay is not None:
                self.counts["early"] += 1
                fits = [g for g in range(len(GAPS)) if self.decay["start"] + GAPS[g] + WINDOW - 1 <= start]
                self.measure(fits[-1] if fits else None, n)
                self.decay = None
            end = edge + SETTLE
            assert 0 < end - start <= 52, (start, end)
            sums = []
            for lead in range(self.leads):
                s = sum(self.word(lead, start - k) for k in range(BASE))
                m = sum(self.mains(lead, start - k, self.open_60) for k in range(BASE))
                sums.append((s, m))
            self.span = {"start": start, "end": end, "sums": sums, "mains": self.open_60}
            self.counts["spans"] += 1

        if self.span is not None and n >= self.span["end"]:
            self.fill(usable)
            self.span = None

        if self.decay is not None and n >= self.decay["start"] + GAPS[-1] + WINDOW - 1:
            self.measure(len(GAPS) - 1, n)
            self.decay = None

        if n >= DEPTH:
            for lead in range(self.leads):
                self.track(lead, n - DEPTH, out[lead], mains_60)
        self.n += 1
        return out

    def advance(self, tail):
        tail[0] = step(tail[0], tail[1])
        tail[2] += 1
        if abs(tail[0]) < 256 or tail[2] >= TAIL_LIMIT:
            tail[0] = 0

    def take_slot(self, lead):
        slots = self.slots[lead]
        if slots[0][0] == 0:
            free = 0
        elif slots[1][0] == 0:
            free = 1
        else:
            free = 0 if abs(slots[0][0]) < abs(slots[1][0]) else 1
            slots[1 - free][0] += slots[free][0]
        slots[free] = list(self.new[lead])
        self.new[lead] = [0, 0, 0]

    def baseline(self, lead, j, sums, setting):
        s, m = sums[lead]
        return (s >> 3) + self.mains(lead, j, setting) - (m >> 3)

    def fill(self, usable):
        span = self.span
        start, end, setting = span["start"], span["end"], span["mains"]
        length = end - start
        overshoots = []
        for lead in range(self.leads):
            x_end = self.word(lead, end)
            excess = x_end - self.baseline(lead, end, span["sums"], setting)
            keep = abs(excess) >= OVERSHOOT_MIN and abs(x_end) < RAIL and (usable >> lead) & 1
            overshoot = excess if keep else 0
            x0 = self.word(lead, start) - self.mains(lead, start, setting)
            x1 = x_end - overshoot - self.mains(lead, end, setting)
            for k in range(1, length + 1):
                self.write(lead, start + k, x0 + floor_div((x1 - x0) * k, length) + self.mains(lead, start + k, setting))
            overshoots.append(overshoot)
        self.decay = {"start": end, "overshoot": overshoots, "sums": span["sums"], "mains": setting}

    def measure(self, gap, n):
        decay = self.decay
        start, setting = decay["start"], decay["mains"]
        for lead in range(self.leads):
            self.new[lead] = [0, 0, 0]
            overshoot = decay["overshoot"][lead]
            if overshoot == 0:
                continue
            if gap is None:
                index = self.kept[lead]
                self.counts["kept"] += 1
            else:
                first = overshoot + sum(self.word(lead, start + k) - self.baseline(lead, start + k, decay["sums"], setting)
                                        for k in range(WINDOW))
                second = sum(self.word(lead, start + GAPS[gap] + k)
                             - self.baseline(lead, start + GAPS[gap] + k, decay["sums"], setting) for k in range(WINDOW))
                if overshoot < 0:
                    first, second = -first, -second
                if first > 0 and first <= second <= first + (first >> 3):
                    second = first - 1
                if not 0 < second < first:
                    self.counts["rejected"] += 1
                    continue
                ratio = (second << 16) // first
                if ratio < BOUNDS[gap][0]:
                    self.counts["rejected"] += 1
                    continue
                index = sum(1 for bound in BOUNDS[gap] if bound <= ratio)
                self.kept[lead] = index
            self.counts["tails"] += 1
            tail = [overshoot << 8, FACTOR[index], 0]
            self.advance(tail)
            for j in range(start + 1, n + 1):
                self.write(lead, j, self.word(lead, j) - rho(tail[0]))
                self.advance(tail)
            self.new[lead] = tail
        self.handover_at = n + HANDOVER

    def track(self, lead, j, y, setting):
        phase = (j * (6 if setting else 5)) % STEPS
        cosine = SINE[(phase + QUARTER) % STEPS]
        sine = SINE[phase]
        self.mean[lead] += y - (self.mean[lead] >> 12)
        error = y - (self.mean[lead] >> 12) - self.mains(lead, j, setting)
        self.wc[lead] += (error * cosine) >> 15
        self.ws[lead] += (error * sine) >> 15
