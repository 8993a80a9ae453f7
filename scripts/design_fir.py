#!/usr/bin/env python3
"""Design the decimator and timing FIR stages and write rtl/rbl_fir_table.sv."""

import argparse
import sys

import numpy as np
from scipy import signal

# Sample rates in Hz
MOD_RATE = 512_000
CIC_RATE = 16_000
MID_RATE = 4_000
OUT_RATE = 1_000

# CIC shape
CIC_ORDER = 4
CIC_DECIMATION = 32

# Stage 1, 16 kHz to 4 kHz
STAGE1_TAPS = 31
STAGE1_PASS = 500.0
STAGE1_STOP = 3_500.0
STAGE1_SHIFT = 16
STAGE1_SUM = 1 << 18

# Stage 2, 4 kHz to 1 kHz with droop compensation
STAGE2_TAPS = 63
STAGE2_PASS = 150.0
STAGE2_STOP = 500.0
STAGE2_SHIFT = 18
STAGE2_SUM = 9 << 16

# Timing branch at 1 kHz, one set per mains setting
TIMING_TAPS = 21
TIMING_SHIFT = 20
TIMING_SUM = 1 << TIMING_SHIFT
TIMING_FLAT = 25.0
TIMING_STOP = 65.0
TIMING_STOP_WEIGHT = 0.03
MAINS = (50, 60)

COEF_WIDTH = 18
DATA_WIDTH = 24
CIC_WIDTH = 22


def cic_response(freq):
    """Magnitude of the normalized CIC at freq (Hz, input rate MOD_RATE)."""
    x = np.asarray(freq, dtype=float) / MOD_RATE
    num = np.sin(np.pi * x * CIC_DECIMATION)
    den = CIC_DECIMATION * np.sin(np.pi * x)
    with np.errstate(invalid="ignore", divide="ignore"):
        ratio = np.where(x == 0, 1.0, num / den)
    return np.abs(ratio) ** CIC_ORDER


def fir_response(taps, freq, rate):
    _, h = signal.freqz(taps, worN=np.asarray(freq, dtype=float), fs=rate)
    return h


def quantize(taps, total):
    """Round to integers, then move the rounding error into the centre tap."""
    scaled = np.round(np.asarray(taps) / np.sum(taps) * total).astype(np.int64)
    centre = len(scaled) // 2
    scaled[centre] += total - int(np.sum(scaled))
    assert np.array_equal(scaled, scaled[::-1]), "lost symmetry"
    return scaled


def design_stage1():
    taps = signal.remez(
        STAGE1_TAPS,
        [0, STAGE1_PASS, STAGE1_STOP, CIC_RATE / 2],
        [1, 0],
        weight=[1, 20],
        fs=CIC_RATE,
    )
    return quantize(taps, STAGE1_SUM)


def design_stage2(stage1):
    # Target 1 / (CIC x stage 1) across the passband, split into short bands
    edges = np.linspace(0, STAGE2_PASS, 16)
    bands = []
    desired = []
    stage1_norm = stage1 / np.sum(stage1)
    for low, high in zip(edges[:-1], edges[1:]):
        pair = np.array([low, high])
        droop = cic_response(pair) * np.abs(fir_response(stage1_norm, pair, CIC_RATE))
        bands += [low, high]
        desired += list(1.0 / droop)
    bands += [STAGE2_STOP, MID_RATE / 2]
    desired += [0.0, 0.0]
    weight = [1.0] * (len(edges) - 1) + [30.0]
    taps = signal.firls(STAGE2_TAPS, bands, desired, weight=weight, fs=MID_RATE)
    return quantize(taps, STAGE2_SUM)


def mains_zeros(mains):
    """Polynomial with a unit-circle zero pair on every mains harmonic below Nyquist."""
    poly = np.array([1.0])
    for harmonic in range(mains, OUT_RATE // 2, mains):
        omega = 2 * np.pi * harmonic / OUT_RATE
        poly = np.convolve(poly, [1.0, -2.0 * np.cos(omega), 1.0])
    if (OUT_RATE // 2) % mains == 0:
        poly = np.convolve(poly, [1.0, 1.0])
    return poly


def zero_phase(taps, freq):
    """Real amplitude of a symmetric odd-length filter."""
    middle = (len(taps) - 1) // 2
    omega = 2 * np.pi * np.asarray(freq, dtype=float) / OUT_RATE
    offsets = np.arange(len(taps)) - middle
    return np.cos(np.outer(omega, offsets)) @ np.asarray(taps, dtype=float)


def design_timing(mains):
    """Fill the taps left over after the mains zeros.

    The 50 Hz zeros make a 20-tap moving sum, and the one zero left goes to 500 Hz
    as well. The 60 Hz set has four left, placed as a symmetric five-tap factor by
    least squares for a flat passband up to TIMING_FLAT and a low stopband.
    """
    base = mains_zeros(mains)
    base = base / np.sum(base)
    spare = TIMING_TAPS - len(base)
    if spare == 1:
        return quantize(np.convolve(base, [0.5, 0.5]), TIMING_SUM)
    assert spare == 4, "the spare factor is built for four zeros"

    # The factor is 1 + 2b (cos w - 1) + 2a (cos 2w - 1), unity at DC
    passband = np.linspace(0.0, TIMING_FLAT, 26)
    stopband = np.linspace(TIMING_STOP, OUT_RATE / 2, 436)
    rows = []
    target = []
    for freq, weight, want in ((passband, 1.0, 1.0), (stopband, np.sqrt(TIMING_STOP_WEIGHT), 0.0)):
        omega = 2 * np.pi * freq / OUT_RATE
        amplitude = zero_phase(base, freq)
        rows.append(weight * np.column_stack([amplitude * 2 * (np.cos(2 * omega) - 1),
                                              amplitude * 2 * (np.cos(omega) - 1)]))
        target.append(weight * (want - amplitude))
    (outer, inner), *_ = np.linalg.lstsq(np.vstack(rows), np.concatenate(target), rcond=None)
    factor = [outer, inner, 1 - 2 * outer - 2 * inner, inner, outer]
    return quantize(np.convolve(base, factor), TIMING_SUM)


def report_timing(sets, out):
    for mains, taps in zip(MAINS, sets):
        gain = np.asarray(taps, dtype=float) / TIMING_SUM
        freq = np.linspace(0, 100, 10001)
        level = np.abs(fir_response(gain, freq, OUT_RATE))
        corner = freq[np.argmax(level < np.sqrt(0.5))]
        harmonics = np.arange(mains, OUT_RATE // 2 + 1, mains)
        rejection = 20 * np.log10(np.abs(fir_response(gain, harmonics, OUT_RATE)) + 1e-30)
        between = np.linspace(mains * 1.1, OUT_RATE / 2, 2001)
        side = 20 * np.log10(np.abs(fir_response(gain, between, OUT_RATE)).max())
        out.write(f"timing {mains} Hz: {len(taps)} taps, delay {(len(taps) - 1) // 2} ticks, "
                  f"dc gain {np.sum(taps)}/2^{TIMING_SHIFT}, -3 dB at {corner:.2f} Hz\n")
        out.write(f"timing {mains} Hz: harmonics {mains} to {harmonics[-1]} Hz at "
                  f"{rejection.max():.1f} dB or less, largest gain above {mains * 1.1:.0f} Hz "
                  f"{side:.1f} dB, noise gain {np.sqrt(np.sum(gain ** 2)):.4f}\n")
        out.write(f"timing {mains} Hz: sum of magnitudes {int(np.sum(np.abs(taps)))} "
                  f"(2^{np.log2(np.sum(np.abs(taps))):.3f}), largest {int(np.max(np.abs(taps)))}\n")
        out.write(f"timing {mains} Hz taps: {' '.join(str(int(v)) for v in taps)}\n")
        assert len(taps) == TIMING_TAPS and np.array_equal(taps, taps[::-1])
        assert np.max(np.abs(taps)) < (1 << (COEF_WIDTH - 1))


def overall_response(stage1, stage2, freq):
    """Gain from the modulator bit (+-1) to the 24-bit output, per Hz."""
    cic = cic_response(freq) * float(1 << (CIC_ORDER * 5))
    h1 = fir_response(stage1, freq, CIC_RATE) / (1 << STAGE1_SHIFT)
    h2 = fir_response(stage2, freq, MID_RATE) / (1 << STAGE2_SHIFT)
    return cic * h1 * h2


def report(stage1, stage2, out):
    full = overall_response(stage1, stage2, [0.0])[0].real
    out.write(f"dc gain from +-1 input to output: {full:.1f} "
              f"({full / (1 << 23):.4f} x 2^23)\n")

    passband = np.linspace(0, STAGE2_PASS, 301)
    gain = np.abs(overall_response(stage1, stage2, passband)) / full
    ripple = 20 * np.log10(gain)
    out.write(f"passband 0-{STAGE2_PASS:.0f} Hz: {ripple.min():+.4f} to "
              f"{ripple.max():+.4f} dB\n")

    # Worst alias into the passband from every band that folds onto it
    alias_worst = -np.inf
    probe = np.linspace(0, STAGE2_PASS, 151)
    for fold in range(1, MOD_RATE // (2 * OUT_RATE) + 1):
        for sign in (-1, 1):
            freq = fold * OUT_RATE + sign * probe
            freq = freq[(freq > 0) & (freq < MOD_RATE / 2)]
            if freq.size:
                level = np.abs(overall_response(stage1, stage2, freq)) / full
                alias_worst = max(alias_worst, 20 * np.log10(level.max()))
    out.write(f"worst alias into 0-{STAGE2_PASS:.0f} Hz: {alias_worst:.1f} dB\n")

    stop = np.linspace(STAGE2_STOP, MOD_RATE / 2, 200_001)
    level = 20 * np.log10(np.abs(overall_response(stage1, stage2, stop)) / full + 1e-30)
    out.write(f"stopband {STAGE2_STOP:.0f} Hz and up: {level.max():.1f} dB\n")

    delay_bits = (CIC_ORDER * (CIC_DECIMATION - 1) // 2
                  + (STAGE1_TAPS - 1) // 2 * CIC_DECIMATION
                  + (STAGE2_TAPS - 1) // 2 * CIC_DECIMATION * 4)
    out.write(f"group delay: {delay_bits} modulator bits, "
              f"{delay_bits * 1000 / MOD_RATE:.4f} ms, "
              f"{delay_bits / (MOD_RATE // OUT_RATE):.4f} ticks\n")

    # Largest stage 1 output and largest accumulator magnitude
    stage1_peak = (1 << 20) * int(np.sum(np.abs(stage1)))
    stage1_out = (stage1_peak + (1 << (STAGE1_SHIFT - 1))) >> STAGE1_SHIFT
    stage2_peak = stage1_out * int(np.sum(np.abs(stage2)))
    out.write(f"stage 1 output bound: {stage1_out} (< 2^{DATA_WIDTH - 1} = {1 << (DATA_WIDTH - 1)})\n")
    out.write(f"accumulator bound: {max(stage1_peak, stage2_peak)} "
              f"(2^{np.log2(max(stage1_peak, stage2_peak)):.2f})\n")
    out.write(f"largest coefficient: {max(np.abs(stage1).max(), np.abs(stage2).max())} "
              f"(< 2^{COEF_WIDTH - 1})\n")
    # Reach of the kernel from a CIC sample to a tick sample, for the pacer blanking windows
    spread = np.zeros(len(stage2) * 4 - 3)
    spread[::4] = stage2
    kernel = np.abs(np.convolve(stage1, spread))
    centre = (len(kernel) - 1) // 2
    significant = np.nonzero(kernel > 0.01 * kernel.max())[0]
    out.write(f"kernel from a CIC sample to a tick sample: {len(kernel)} taps, centre {centre}, "
              f"taps {significant[0]} to {significant[-1]} above 1 % of the largest "
              f"(reach {centre - significant[0]})\n")
    assert stage1_out < (1 << (DATA_WIDTH - 1))
    assert max(np.abs(stage1).max(), np.abs(stage2).max()) < (1 << (COEF_WIDTH - 1))


def write_table(stage1, stage2, timing, path):
    lines = [
        "// Decimator FIR coefficients, generated by scripts/design_fir.py",
        "",
        "module rbl_fir_table #(",
        f"    localparam int unsigned CoefWidth = {COEF_WIDTH}",
        ") (",
        "    input  logic        [          1:0] stage_i,",
        "    input  logic                        mains_60_i,",
        "    input  logic        [          5:0] tap_i,",
        "    output logic signed [CoefWidth-1:0] coef_o",
        ");",
        "",
        "  always_comb begin",
        "    coef_o = '0;",
    ]
    blocks = [
        ("if (stage_i == 2'd0) begin", "Stage 1, 16 kHz to 4 kHz", stage1),
        ("end else if (stage_i == 2'd1) begin", "Stage 2, 4 kHz to 1 kHz", stage2),
        ("end else if (!mains_60_i) begin", "Timing, 50 Hz mains", timing[0]),
        ("end else begin", "Timing, 60 Hz mains", timing[1]),
    ]
    for opening, label, taps in blocks:
        lines += [f"    {opening}", f"      // {label}", "      unique case (tap_i)"]
        for index, value in enumerate(taps):
            lines.append(f"        6'd{index}: coef_o = {fmt(value)};")
        lines += ["        default: coef_o = '0;", "      endcase"]
    lines += [
        "    end",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


def fmt(value):
    value = int(value)
    if value < 0:
        return f"-{COEF_WIDTH}'sd{-value}"
    return f"{COEF_WIDTH}'sd{value}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="rtl/rbl_fir_table.sv",
                        help="SystemVerilog table to write")
    parser.add_argument("--response", help="write the overall response (Hz, dB) as CSV")
    parser.add_argument("--coefficients",
                        help="write the stages and the two timing sets as text, one set a line")
    args = parser.parse_args()

    print("design stage 1")
    stage1 = design_stage1()
    print("design stage 2")
    stage2 = design_stage2(stage1)
    report(stage1, stage2, sys.stdout)
    print("design timing branch")
    timing = [design_timing(mains) for mains in MAINS]
    report_timing(timing, sys.stdout)

    write_table(stage1, stage2, timing, args.table)
    print(f"wrote {args.table}")

    if args.coefficients:
        with open(args.coefficients, "w", encoding="ascii") as handle:
            handle.write(" ".join(str(int(v)) for v in stage1) + "\n")
            handle.write(" ".join(str(int(v)) for v in stage2) + "\n")
            for taps in timing:
                handle.write(" ".join(str(int(v)) for v in taps) + "\n")
        print(f"wrote {args.coefficients}")

    if args.response:
        freq = np.linspace(0, CIC_RATE / 2, 4001)
        full = overall_response(stage1, stage2, [0.0])[0].real
        level = 20 * np.log10(np.abs(overall_response(stage1, stage2, freq)) / full + 1e-30)
        np.savetxt(args.response, np.column_stack([freq, level]), fmt="%.3f",
                   delimiter=",", header="hz,db", comments="")
        print(f"wrote {args.response}")


if __name__ == "__main__":
    main()
