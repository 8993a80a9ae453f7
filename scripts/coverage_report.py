#!/usr/bin/env python3
# RTL coverage report

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

UNITS = [
    ("decimator", ["rbl_cic.sv", "rbl_fir_*.sv", "rbl_decimator.sv"]),
    ("pacer detector", ["rbl_pacer_*.sv"]),
    ("conditioning engine", ["rbl_cond_*.sv"]),
    ("signal quality", ["rbl_signal_quality.sv"]),
    ("QRS detector", ["rbl_qrs_*.sv"]),
    ("lifting engine", ["rbl_lifting_*.sv"]),
    ("beat tracker", ["rbl_beat_*.sv", "rbl_feature_*.sv"]),
    ("tree engine", ["rbl_tree_*.sv"]),
    ("model store", ["rbl_model_*.sv", "rbl_loader.sv", "rbl_crc32.sv"]),
    ("rhythm", ["rbl_rhythm.sv"]),
    ("record writer", ["rbl_record_*.sv", "rbl_ring_state.sv", "rbl_snippet_reader.sv"]),
    ("registers", ["rbl_regs*.sv"]),
    ("common", ["*.sv"]),
]
TARGET = 90.0


def unit_of(path):
    name = Path(path).name
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return "common"


def read_points(path):
    points = {}
    with open(path, encoding="utf-8", errors="replace") as stream:
        for line in stream:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points[match.group(1)] = (fields, int(match.group(2)))
    return points


def source_lines(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def rtl_path(path):
    """Return the path from rtl/ on, or None for a point outside the design."""
    match = re.search(r"(?:^|/)(rtl/.*)$", path)
    return match.group(1) if match else None


cover_waivers = []


def read_waivers(path, root):
    """Return the excluded lines per file and a list of problems."""
    excluded = defaultdict(set)
    problems = []
    cover_waivers.clear()
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in raw.split("|")]
        if len(parts) != 3 or not parts[2]:
            problems.append(f"{path}:{number}: need file | lines | reason")
            continue
        pattern, lines, _ = parts
        if pattern == "cover":
            cover_waivers.append(lines)
            continue
        files = sorted(root.glob(pattern))
        hits = 0
        for file in files:
            text = [line.strip() for line in file.read_text().splitlines()]
            relative = str(file.relative_to(root))
            if lines == "all":
                excluded[relative].update(range(1, len(text) + 1))
                hits += 1
            elif " .. " in lines:
                start, end = lines.split(" .. ")
                inside = False
                for index, line in enumerate(text, 1):
                    if not inside and line == start:
                        inside = True
                    if inside:
                        excluded[relative].add(index)
                        if line == end and index > 0:
                            inside = False
                            hits += 1
            else:
                for index, line in enumerate(text, 1):
                    if line == lines:
                        excluded[relative].add(index)
                        hits += 1
        if hits == 0:
            problems.append(f"{path}:{number}: matches nothing: {raw}")
    return excluded, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--uncounted", nargs="*", default=[])
    args = parser.parse_args()
    root = Path.cwd()
    build = Path(args.build)
    failures = []

    # Collect the coverage file of every listed test
    tests = []
    uncounted = 0
    for list_file in args.lists:
        for line in Path(list_file).read_text().splitlines():
            fields = [field.strip() for field in line.split("|")]
            if not fields[0] or fields[0].startswith("#"):
                continue
            if len(fields) > 1 and fields[1] in args.uncounted:
                uncounted += 1
            else:
                tests.append(fields[0])
    files = []
    for name in tests:
        data = build / "out" / name / "coverage.dat"
        if data.is_file():
            files.append(str(data))
        else:
            failures.append(f"no coverage data from {name}")
    print(f"coverage: {len(files)} coverage files from {len(tests)} tests, "
          f"{uncounted} tests of {' '.join(args.uncounted) or 'no bench'} not counted")
    if not files:
        print("coverage: FAIL, nothing to report")
        return 1

    # Merge them with the Verilator tool
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + files, check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )
    points = read_points(merged)
    excluded, problems = read_waivers(args.waivers, root)
    failures += problems

    # Sum line and branch points over instances and testbenches
    line_hits = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    cover_where = {}
    unit_points = []
    for key, (fields, count) in points.items():
        kind = fields.get("t")
        if kind in ("user", "covergroup"):
            unit_points.append((fields, count))
            continue
        path = rtl_path(fields.get("f", ""))
        if path is None or kind not in ("line", "branch"):
            continue
        line = int(fields.get("l", 0))
        if line in excluded.get(path, ()):
            continue
        if kind == "branch" or fields.get("o") == "case":
            branch_hits[path][(line, fields.get("n"), fields.get("o"))] += count
        if kind == "line":
            for number in source_lines(fields):
                if number not in excluded.get(path, ()):
                    line_hits[path][number] += count

    # Key each cover point by its place in the whole design where the top bench shows it, so a
    # unit testbench's hits count for the same instance
    top_paths = defaultdict(list)
    for fields, _ in unit_points:
        hierarchy = fields.get("h", "")
        if hierarchy.startswith("tb_top."):
            top_paths[(fields.get("f"), fields.get("l"))].append(hierarchy)
    for fields, count in unit_points:
        hierarchy = fields.get("h", "")
        place = (fields.get("f"), fields.get("l"))
        names = [hierarchy]
        if rtl_path(fields.get("f", "")) and not hierarchy.startswith("tb_top."):
            below = ".".join(hierarchy.split(".")[2:])
            names = [top for top in top_paths.get(place, []) if below and top.endswith("." + below)]
            names = names or [hierarchy]
        for name in names:
            label = name
            covers[label] += count
            cover_where[label] = rtl_path(fields.get("f", "")) or fields.get("f", "")

    # Report per unit and file
    units = defaultdict(lambda: [0, 0, 0, 0])
    print()
    print(f"{'file':42} {'lines':>17} {'branches':>17}")
    for path in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[path]
        branches = branch_hits[path]
        line_done = sum(1 for count in lines.values() if count)
        branch_done = sum(1 for count in branches.values() if count)
        total = units[unit_of(path)]
        total[0] += line_done
        total[1] += len(lines)
        total[2] += branch_done
        total[3] += len(branches)
        print(f"{path:42} {line_done:6}/{len(lines):<5} {percent(line_done, len(lines)):>4}"
              f" {branch_done:6}/{len(branches):<5} {percent(branch_done, len(branches)):>4}")
    print()
    print(f"{'unit':42} {'lines':>17} {'branches':>17}")
    whole = [0, 0, 0, 0]
    for unit, _ in UNITS:
        if unit not in units:
            continue
        done_lines, all_lines, done_branches, all_branches = units[unit]
        for index, value in enumerate(units[unit]):
            whole[index] += value
        below = ""
        if ratio(done_lines, all_lines) < TARGET or ratio(done_branches, all_branches) < TARGET:
            below = "  below target"
        print(f"{unit:42} {done_lines:6}/{all_lines:<5} {percent(done_lines, all_lines):>4}"
              f" {done_branches:6}/{all_branches:<5} {percent(done_branches, all_branches):>4}{below}")
    line_ratio = ratio(whole[0], whole[1])
    branch_ratio = ratio(whole[2], whole[3])
    print(f"{'whole design':42} {whole[0]:6}/{whole[1]:<5} {percent(whole[0], whole[1]):>4}"
          f" {whole[2]:6}/{whole[3]:<5} {percent(whole[2], whole[3]):>4}")
    if line_ratio < TARGET:
        failures.append(f"line coverage {line_ratio:.1f} % is below {TARGET:.0f} %")
    if branch_ratio < TARGET:
        failures.append(f"branch coverage {branch_ratio:.1f} % is below {TARGET:.0f} %")

    # List the cover points
    print()
    print(f"cover points: {len(covers)}")
    used = set()
    for label in sorted(covers):
        waived = [name for name in cover_waivers if name in label]
        used.update(waived)
        note = "  waived" if waived else ""
        print(f"{covers[label]:10}  {label}  ({cover_where[label]}){note}")
        if covers[label] == 0 and not waived:
            failures.append(f"cover point {label} has no hits")
    for name in cover_waivers:
        if name not in used:
            failures.append(f"cover waiver matches no cover point: {name}")
    print()
    print(f"annotated sources in {out / 'annotated'}")
    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


def ratio(done, total):
    return 100.0 * done / total if total else 100.0


def percent(done, total):
    return f"{ratio(done, total):.0f}%"


if __name__ == "__main__":
    sys.exit(main())
