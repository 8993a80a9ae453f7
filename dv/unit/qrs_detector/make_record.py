#!/usr/bin/env python3
"""Detector test records with lead returns."""

import os
import shutil
import subprocess
import sys
import tempfile

GENERATOR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "scripts",
                         "make_ecg.py")
LEADS = 3


def main():
    if len(sys.argv) != 4 or sys.argv[2] != "--out":
        print("usage: make_record.py SPEC --out FOLDER")
        return 2
    spec, out = sys.argv[1], sys.argv[3]
    items = [item for item in spec.split(",") if item]
    returns = [item.partition(":")[2] for item in items if item.startswith("returns:")]
    base = [item for item in items if not item.startswith("returns:")]

    # Pass a record without returns straight through
    if not returns:
        return subprocess.call([sys.executable, GENERATOR, spec, "--out", out])

    # Make one record per railed lead from the same seed, so the other leads are identical
    spans = [span for span in returns[0].split(";") if span]
    folders = []
    scratch = tempfile.mkdtemp(prefix="make_record_")
    try:
        for number, span in enumerate(spans):
            folder = os.path.join(scratch, str(number))
            status = subprocess.call([sys.executable, GENERATOR, ",".join(base + [f"offraw:{span}"]),
                                      "--out", folder])
            if status:
                return status
            folders.append((int(span.split("/")[0]), folder))

        # Take each railed lead's samples, usable bit and timing samples from its own record
        rows = [line.split() for line in open(os.path.join(folders[0][1], "stim.txt"))]
        for lead, folder in folders:
            with open(os.path.join(folder, "stim.txt")) as handle:
                for row, line in zip(rows, handle):
                    fields = line.split()
                    row[1 + lead] = fields[1 + lead]
                    row[5 + lead] = fields[5 + lead]
                    bit = 1 << lead
                    row[4] = str((int(row[4]) & ~bit) | (int(fields[4]) & bit))
        os.makedirs(out, exist_ok=True)
        for name in ("ann.txt", "blank.txt"):
            shutil.copy(os.path.join(folders[0][1], name), os.path.join(out, name))
        with open(os.path.join(out, "stim.txt"), "w") as handle:
            for row in rows:
                handle.write(" ".join(row) + "\n")
        print(f"make_record: {len(spans)} railed leads merged into {out}")
    finally:
        shutil.rmtree(scratch, ignore_errors=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
