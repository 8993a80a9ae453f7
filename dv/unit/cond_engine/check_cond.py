#!/usr/bin/env python3
"""Compare conditioned samples with a double-precision model of the same filters."""

import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "..", "scripts"))
import design_cond  # noqa: E402

LIMIT_LSB = 2.0
# Final rounding plus the worst rounding bound of the conditioning page, with margin
ANALYSIS_LSB = 0.501
SAMPLE_MAX = (1 << 23) - 1
SAMPLE_MIN = -(1 << 23)


def coefficient(word):
    mantissa, shift = design_cond.unpack_word(word)
    return mantissa * 2.0**-shift


STATE_BITS = 52
FRACTION_BITS = 24
PLUS_ONE = (1024, 10)
MINUS_ONE = (-1024, 10)


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def term(coef, operand):
    """Rounded, saturated product of the conditioning page."""
    mantissa, shift = coef
    product = mantissa * operand
    if shift:
        product = (product + (1 << (shift - 1))) >> shift
    return saturate(product, STATE_BITS)


def accumulate(pairs):
    total = term(*pairs[0])
    for pair in pairs[1:]:
        total = saturate(total + term(*pair), STATE_BITS)
    return total


def exact_tick(states, sections, bypass, sample, restore=False):
    """One lead through the microprogram in integer arithmetic."""
    v = accumulate([(PLUS_ONE, sample << FRACTION_BITS)])
    for section in range(3):
        if (bypass >> section) & 1:
            continue
        a1, a2, d, c1, c2 = sections[section]
        if restore:
            states[section] = [v, 0]
        x1, x2 = states[section]
        sigma = accumulate([(PLUS_ONE, v), (MINUS_ONE, x1), (MINUS_ONE, x2)])
        v = accumulate([(c1, x1), (c2, x2), (d, sigma)])
        states[section][0] = accumulate([(PLUS_ONE, x1), (a1, x2)])
        states[section][1] = accumulate([(PLUS_ONE, x2), (a2, sigma)])
    return saturate((v + (1 << (FRACTION_BITS - 1))) >> FRACTION_BITS, 24)


def read_epochs(path):
    epochs = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            number, restart, bypass, exact_only = (int(f) for f in fields[:4])
            words = [int(f, 16) for f in fields[4:]]
            if len(words) != 15:
                raise ValueError(f"bad epoch line: {line.strip()}")
            epochs[number] = (restart, bypass, exact_only, words)
    return epochs


def label(bypass, words):
    """Name a coefficient set by its select value, or as edited."""
    for select in range(128):
        if select & 8 or (select >> 4) != bypass:
            continue
        standard, _ = design_cond.standard_words(select)
        if [standard[8 * (k // 5) + k % 5] for k in range(15)] == words:
            return f"select 0x{select:02x}"
    return f"edited, bypass {bypass}"


def main():
    if len(sys.argv) != 2:
        print("usage: check_cond.py OUTDIR")
        return 2
    outdir = sys.argv[1]
    epochs = read_epochs(os.path.join(outdir, "epochs.txt"))
    ticks = np.loadtxt(os.path.join(outdir, "ticks.txt"), dtype=np.int64, ndmin=2)
    if ticks.size == 0:
        print("no ticks to check")
        print("TEST FAILED")
        return 1
    print(f"checking {len(ticks)} ticks in {len(epochs)} coefficient epochs")

    states = np.zeros((3, 2, 3))
    exact_states = [[[0, 0] for _ in range(3)] for _ in range(3)]
    mismatches = 0
    unsteady = 0
    restores = 0
    steady = [None] * 3
    current = None
    worst = {}
    worst_all = 0.0
    worst_tick = None
    for row in ticks:
        number = int(row[0])
        restart, bypass, exact_only, words = epochs[number]
        if number != current:
            if restart:
                states[:] = 0.0
                exact_states = [[[0, 0] for _ in range(3)] for _ in range(3)]
            coef = [[coefficient(words[5 * s + k]) for k in range(5)] for s in range(3)]
            pairs = [[design_cond.unpack_word(words[5 * s + k]) for k in range(5)] for s in range(3)]
            name = label(bypass, words)
            current = number

        # Restore mask of the tick, absent in files without restores
        restore = int(row[9]) if len(row) > 9 else 0

        # Run the three sections in double precision
        value = row[2:5].astype(float)
        for section in range(3):
            if (bypass >> section) & 1:
                continue
            a1, a2, d, c1, c2 = coef[section]
            for lead in range(3):
                if (restore >> lead) & 1:
                    states[section, :, lead] = (value[lead], 0.0)
            x1, x2 = states[section]
            sigma = value - x1 - x2
            value = d * sigma + c1 * x1 + c2 * x2
            states[section, 0] = x1 + a1 * x2
            states[section, 1] = x2 + a2 * sigma
        expected = np.clip(value, SAMPLE_MIN, SAMPLE_MAX)

        # Integer model of the same program
        for lead in range(3):
            restored = bool((restore >> lead) & 1)
            restores += restored
            exact = exact_tick(exact_states[lead], pairs, bypass, int(row[2 + lead]), restored)
            if exact != row[5 + lead]:
                if mismatches < 5:
                    print(f"tick {row[1]} lead {lead}: got {row[5 + lead]}, bit-exact {exact}")
                mismatches += 1

            # A constant input keeps the output of its restore tick within one epoch
            if restored:
                steady[lead] = (number, int(row[2 + lead]), int(row[5 + lead]))
            elif steady[lead] is not None:
                if steady[lead][:2] != (number, int(row[2 + lead])):
                    steady[lead] = None
                elif int(row[5 + lead]) != steady[lead][2]:
                    if unsteady < 5:
                        print(f"tick {row[1]} lead {lead}: output {row[5 + lead]} moved from "
                              f"{steady[lead][2]} after a restore at a constant input")
                    unsteady += 1
                    steady[lead] = None

        # Saturating coefficient sets are held to the integer model only
        if exact_only:
            count, _ = worst.get("saturating gains", (0, 0.0))
            worst["saturating gains"] = (count + 1, float("nan"))
            continue
        error = np.abs(row[5:8] - expected).max()
        count, previous = worst.get(name, (0, 0.0))
        worst[name] = (count + 1, max(previous, error))
        if error > worst_all:
            worst_all = error
            worst_tick = (int(row[1]), row[5:8].tolist(), expected.tolist())

    for name in sorted(worst):
        count, error = worst[name]
        if np.isnan(error):
            print(f"  {name:24s} {count:6d} ticks  integer model only")
        else:
            print(f"  {name:24s} {count:6d} ticks  worst error {error:.3f} LSB")
    print(f"worst error {worst_all:.3f} LSB over all settings (limit {LIMIT_LSB} LSB)")
    print(f"analysis bound {ANALYSIS_LSB} LSB: {'met' if worst_all <= ANALYSIS_LSB else 'exceeded'}")
    print(f"output latency {ticks[:, 8].min()} to {ticks[:, 8].max()} cycles after in_valid_i")
    print(f"bit-exact integer model: {mismatches} mismatching samples")
    print(f"restores: {restores} lead ticks, {unsteady} outputs that moved at a constant input")
    if mismatches or unsteady:
        print("TEST FAILED")
        return 1
    if worst_all > LIMIT_LSB or worst_all > ANALYSIS_LSB:
        index, got, expected = worst_tick
        print(f"tick {index}: got {got}, expected {[round(e, 3) for e in expected]}")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
