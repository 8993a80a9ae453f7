#!/usr/bin/env python3
"""Recompute the excision model's record from its inputs and compare every word that left the line."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from excision_model import Excision  # noqa: E402


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUTDIR", ".")
    path = os.path.join(outdir, "excision.log")
    print(f"check {path}")
    model = Excision()
    errors = 0
    rows = 0
    with open(path, encoding="ascii") as handle:
        for line in handle:
            field = [int(v) for v in line.split()]
            n, values, usable = field[0], field[1:4], field[4]
            is_open, close, onset, edge, mains_60 = field[5], field[6], field[7], field[8], field[9]
            got = field[10:13]
            if n != model.n:
                print(f"sample {n} out of order")
                return 1
            want = model.push(values, usable, is_open, (onset, edge) if close else None, mains_60)
            rows += 1
            if want != got:
                errors += 1
                if errors <= 10:
                    print(f"sample {n}: model gave {got}, recomputed {want}")
    print(f"{rows} samples, {model.counts['spans']} spans, {model.counts['tails']} tails, {model.counts['kept']} kept, "
          f"{model.counts['rejected']} rejected, {model.counts['early']} early measurements")
    if rows == 0 or model.counts["spans"] == 0:
        print("nothing was excised")
        errors += 1
    print("CHECK PASSED" if errors == 0 else f"CHECK FAILED: {errors} samples differ")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
