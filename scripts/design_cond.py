#!/usr/bin/env python3
"""Design the conditioning filter sections."""

import argparse
import sys

import numpy as np
from scipy import signal

SAMPLE_RATE = 1000.0
MANTISSA_BITS = 12
SHIFT_MAX = 31
FRACTION_BITS = 24
OVERFLOW_BITS = 4
INPUT_BITS = 24
NOTCH_BANDWIDTH = 5.0

SECTIONS = ("hp", "notch", "lp")
COEFFICIENTS = ("a1", "a2", "d", "c1", "c2")
SETTINGS = {
    "hp": (0.05, 0.5),
    "notch": (50.0, 60.0),
    "lp": (40.0, 150.0),
}
SECTION_TITLES = {"hp": "high-pass", "notch": "notch", "lp": "low-pass"}


def design_z(section, frequency):
    """Return the z-domain (b, a) of one standard section."""
    if section == "hp":
        return signal.butter(2, frequency, "highpass", fs=SAMPLE_RATE)
    if section == "lp":
        return signal.butter(2, frequency, "lowpass", fs=SAMPLE_RATE)
    return signal.iirnotch(frequency, frequency / NOTCH_BANDWIDTH, fs=SAMPLE_RATE)


def z_to_delta(b, a):
    """Map a normalized biquad to (a1, a2, d, c1, c2) of the delta form."""
    b = np.asarray(b, float) / a[0]
    a = np.asarray(a, float) / a[0]
    alpha2 = a[1] + 2.0
    alpha1 = (1.0 + a[1] + a[2]) / alpha2
    n2 = b[0]
    n1 = 2.0 * b[0] + b[1]
    n0 = b[0] + b[1] + b[2]
    return np.array([alpha1, alpha2, n2, n0 / (alpha1 * alpha2), n1 / alpha2])


def delta_to_z(coef):
    """Map delta-form coefficient values back to a z-domain (b, a)."""
    alpha1, alpha2, d, c1, c2 = coef
    n2, n1, n0 = d, c2 * alpha2, c1 * alpha1 * alpha2
    b = np.array([n2, n1 - 2.0 * n2, n0 - n1 + n2])
    a = np.array([1.0, alpha2 - 2.0, 1.0 - alpha2 + alpha1 * alpha2])
    return b, a


def quantize(value):
    """Return (mantissa, shift) with the largest shift whose mantissa fits."""
    limit = 1 << (MANTISSA_BITS - 1)
    if value == 0.0:
        return 0, 0
    for shift in range(SHIFT_MAX, -1, -1):
        mantissa = int(np.floor(value * 2.0**shift + 0.5))
        if -limit <= mantissa < limit:
            return mantissa, shift
    raise ValueError(f"coefficient {value} out of range")


def coef_value(mantissa, shift):
    return mantissa * 2.0**-shift


def data_word(mantissa, shift):
    """Pack one coefficient as the COND_COEF_DATA word."""
    return (shift << 16) | (mantissa & ((1 << MANTISSA_BITS) - 1))


def unpack_word(word):
    """Return (mantissa, shift) of a COND_COEF_DATA word."""
    mantissa = word & ((1 << MANTISSA_BITS) - 1)
    if mantissa >= 1 << (MANTISSA_BITS - 1):
        mantissa -= 1 << MANTISSA_BITS
    return mantissa, (word >> 16) & 0x1F


def standard_sections():
    """Return {(section, setting): [(mantissa, shift)] * 5} for all six."""
    table = {}
    for section in SECTIONS:
        for setting, frequency in enumerate(SETTINGS[section]):
            b, a = design_z(section, frequency)
            table[(section, setting)] = [quantize(v) for v in z_to_delta(b, a)]
    return table


def standard_words(select):
    """Return the 24-entry coefficient word map and bypass bits of a select."""
    table = standard_sections()
    words = [0] * 24
    for index, section in enumerate(SECTIONS):
        setting = (select >> index) & 1
        for k, (mantissa, shift) in enumerate(table[(section, setting)]):
            words[8 * index + k] = data_word(mantissa, shift)
    return words, (select >> 4) & 7


def section_values(words, index):
    return [coef_value(*unpack_word(words[8 * index + k])) for k in range(5)]


def state_space(coef):
    """Return (A, B, C, D) with outputs x1, x2, sigma and y."""
    alpha1, alpha2, d, c1, c2 = coef
    a = np.array([[1.0, alpha1], [-alpha2, 1.0 - alpha2]])
    b = np.array([[0.0], [alpha2]])
    c = np.array([[1.0, 0.0], [0.0, 1.0], [-1.0, -1.0], [c1 - d, c2 - d]])
    dd = np.array([[0.0], [0.0], [1.0], [d]])
    return a, b, c, dd


def impulse(a, b, c, dd, length):
    """Impulse responses of every output of a discrete state-space system."""
    out = []
    for row in range(c.shape[0]):
        num, den = signal.ss2tf(a, b, c[row : row + 1], dd[row : row + 1])
        pulse = np.zeros(length)
        pulse[0] = 1.0
        out.append(signal.lfilter(num[0], den, pulse))
    return np.array(out)


def state_responses(coef, length):
    """Impulse responses from the input to x1, x2, sigma and y."""
    return impulse(*state_space(coef), length)


def error_responses(coef, length):
    """Impulse responses to y of a unit error added to x1, x2 and y."""
    a, _, c, _ = state_space(coef)
    responses = []
    for target in range(2):
        b = np.zeros((2, 1))
        b[target, 0] = 1.0
        # An error added to a state reaches y one sample later
        delayed = np.concatenate(([0.0], impulse(a, b, c[3:4], np.zeros((1, 1)), length)[0, :-1]))
        responses.append(delayed)
    direct = np.zeros(length)
    direct[0] = 1.0
    responses.append(direct)
    return responses


def chain_z(select):
    """Return the z-domain (b, a) of the whole chain for a select value."""
    words, bypass = standard_words(select)
    b_total, a_total = np.array([1.0]), np.array([1.0])
    for index in range(3):
        if (bypass >> index) & 1:
            continue
        b, a = delta_to_z(section_values(words, index))
        b_total = np.convolve(b_total, b)
        a_total = np.convolve(a_total, a)
    return b_total, a_total


def error_bound(fraction_bits, length):
    """Worst output error in LSB over all selects, from the L1 norms."""
    worst = 0.0
    table = standard_sections()
    for select in range(8):
        bound = 0.0
        for index, section in enumerate(SECTIONS):
            coef = [coef_value(*q) for q in table[(section, (select >> index) & 1)]]
            later = np.array([1.0])
            for next_index in range(index + 1, 3):
                next_section = SECTIONS[next_index]
                setting = (select >> next_index) & 1
                later_coef = [coef_value(*q) for q in table[(next_section, setting)]]
                impulse = state_responses(later_coef, length)[3]
                later = signal.fftconvolve(later, impulse)[:length]
            x1_error, x2_error, y_error = error_responses(coef, length)
            # Two rounded products feed each state and three feed y
            for response, count in ((x1_error, 1), (x2_error, 1), (y_error, 3)):
                gain = np.abs(signal.fftconvolve(response, later)[:length]).sum()
                bound += count * gain
        worst = max(worst, bound * 2.0 ** -(fraction_bits + 1))
    return worst


def write_table(path):
    table = standard_sections()
    lines = [
        "// Conditioning standard coefficients",
        "// Generated by scripts/design_cond.py, do not edit",
        "",
        "package rbl_cond_table;",
        "",
        "  import rbl_cond_pkg::*;",
    ]
    for section, name in (("hp", "HighPass"), ("notch", "Notch"), ("lp", "LowPass")):
        low, high = SETTINGS[section]
        lines += [
            "",
            f"  // {SECTION_TITLES[section].capitalize()} {low:g} Hz, then {high:g} Hz",
            f"  localparam coef_t {name}[2][CoefPerSection] = '{{",
        ]
        for setting in (0, 1):
            entries = []
            for mantissa, shift in table[(section, setting)]:
                sign = "-" if mantissa < 0 else ""
                entries.append(
                    f"          '{{shift: 5'd{shift}, mantissa: {sign}12'sd{abs(mantissa)}}}"
                )
            closing = "," if setting == 0 else ""
            lines.append("      '{")
            lines.append(",\n".join(entries))
            lines.append(f"      }}{closing}")
        lines.append("  };")
    lines += ["", "endpackage"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def rst_table(header, rows):
    out = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        out.append(f"   * - {row[0]}")
        out.extend(f"     - {cell}" for cell in row[1:])
    return out


def write_response(path):
    table = standard_sections()
    frequencies = [0.05, 0.5, 1.0, 10.0, 20.0, 40.0, 50.0, 60.0, 150.0, 250.0]
    lines = [
        "Conditioning filter response",
        "============================",
        "",
        "The tables are generated by ``scripts/design_cond.py`` from the quantized",
        "coefficients of the standard sections, so they show the filters that the",
        "engine runs. Gains are in dB.",
        "",
        "Sections",
        "--------",
        "",
    ]
    rows = []
    for section in SECTIONS:
        for setting, frequency in enumerate(SETTINGS[section]):
            coef = [coef_value(*q) for q in table[(section, setting)]]
            b, a = delta_to_z(coef)
            _, h = signal.freqz(b, a, worN=frequencies, fs=SAMPLE_RATE)
            gains = 20.0 * np.log10(np.maximum(np.abs(h), 1e-12))
            name = f"{SECTION_TITLES[section]} {frequency:g} Hz"
            rows.append([name] + [f"{g:.2f}" for g in gains])
    lines += rst_table(["Section"] + [f"{f:g} Hz" for f in frequencies], rows)
    lines += [
        "",
        "Chain group delay",
        "-----------------",
        "",
        "The group delay of the whole chain (high-pass, notch and low-pass, none",
        "bypassed) is given in ms at QRS frequencies. The worst value over 10 to",
        "20 Hz is the one that enters the R-sync latency budget.",
        "",
    ]
    rows = []
    for lp_high in (0, 1):
        for hp_high in (0, 1):
            for notch_60 in (0, 1):
                select = hp_high | (notch_60 << 1) | (lp_high << 2)
                b, a = chain_z(select)
                grid = np.linspace(10.0, 20.0, 101)
                _, delay = signal.group_delay((b, a), w=grid, fs=SAMPLE_RATE)
                points = [delay[0], delay[50], delay[100]]
                rows.append(
                    [
                        f"{SETTINGS['lp'][lp_high]:g} Hz",
                        f"{SETTINGS['hp'][hp_high]:g} Hz",
                        f"{SETTINGS['notch'][notch_60]:g} Hz",
                    ]
                    + [f"{p:.2f}" for p in points]
                    + [f"{delay.max():.2f}"]
                )
    lines += rst_table(
        ["Low-pass", "High-pass", "Notch", "10 Hz", "15 Hz", "20 Hz", "worst 10-20 Hz"],
        rows,
    )
    lines += [
        "",
        "Section state gains",
        "-------------------",
        "",
        "The L1 norm of the impulse response from the section input to each",
        "state bounds the state magnitude as a multiple of the input magnitude.",
        "",
    ]
    rows = []
    for section in SECTIONS:
        for setting, frequency in enumerate(SETTINGS[section]):
            coef = [coef_value(*q) for q in table[(section, setting)]]
            norms = np.abs(state_responses(coef, 50000)).sum(axis=1)
            name = f"{SECTION_TITLES[section]} {frequency:g} Hz"
            rows.append([name] + [f"{n:.2f}" for n in norms])
    lines += rst_table(["Section", "x1", "x2", "sigma", "y"], rows)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", help="write the SystemVerilog table here")
    parser.add_argument("--response", help="write the response page here")
    parser.add_argument("--bound", action="store_true", help="print error bounds")
    args = parser.parse_args()

    table = standard_sections()
    print("standard sections (mantissa, shift):")
    for (section, setting), values in table.items():
        frequency = SETTINGS[section][setting]
        words = " ".join(f"{m:6d}/{s:2d}" for m, s in values)
        print(f"  {section:5s} {frequency:6g} Hz  {words}")
    if args.table:
        print(f"writing {args.table}")
        write_table(args.table)
    if args.response:
        print(f"writing {args.response}")
        write_response(args.response)
    if args.bound:
        for fraction_bits in (12, 14, 16, 20, 24):
            bound = error_bound(fraction_bits, 50000)
            print(f"  fraction bits {fraction_bits:2d}: worst state error bound "
                  f"{bound:.3g} LSB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
