#!/usr/bin/env python3
"""Merge the coverage of make test and check it against the targets of the test plan."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
DATA = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
TARGET = 90.0

# Figures below target that stand in the known issues. A listed figure that meets its target is
# reported as an unexpected pass; an unlisted one below target fails the run.
KNOWN_MISSES = {
    "branches": "below 90%, listed in the known issues",
    "cover properties": "not every cover property is reached, listed in the known issues",
}


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"{command[0]} failed:\n{result.stdout}{result.stderr}")
    return result.stdout


def read_exclusions():
    """Rows of file, first line, last line and reason; a row without a reason is an error."""
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            sys.exit(f"{EXCLUSIONS.name} line {number}: expected file, first line, last line and a reason")
        rows.append((fields[0], int(fields[1]), int(fields[2])))
    return rows


def rtl_records(info, exclusions):
    """The records of the RTL's own files, less the excluded lines, with paths made relative.

    An exclusion row is (file, first line, last line).
    """
    kept = []
    source = None
    for line in info.splitlines():
        if line.startswith("SF:"):
            path = line[3:]
            match = re.search(r"(?:^|/)(rtl/.*)$", path)
            source = match.group(1) if match else None
            if source:
                kept.append(f"SF:{source}")
            continue
        if source is None:
            continue
        if line.startswith(("DA:", "BRDA:")):
            number = int(line.split(":", 1)[1].split(",", 1)[0])
            if any(source == name and first <= number <= last for name, first, last in exclusions):
                continue
        kept.append(line)
    return "\n".join(kept) + "\n"


def summary(info_path):
    text = run(["lcov", "--summary", str(info_path), "--branch-coverage"])
    figures = {}
    for name in ("lines", "branches"):
        match = re.search(rf"{name}\.*: ([0-9.]+)% \((\d+) of (\d+)", text)
        if not match:
            sys.exit(f"lcov gave no {name} figure:\n{text}")
        figures[name] = (float(match.group(1)), int(match.group(2)), int(match.group(3)))
    return figures


def write_info(dat_files, path, kind="*"):
    run(["verilator_coverage", "--filter-type", kind, "--write-info", str(path), *dat_files])
    return path.read_text()


def cover_properties(records):
    """Hit and total cover properties, the places never reached and the (file, line) of each."""
    missed = []
    places = []
    source = None
    for line in records.splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            places.append((source, int(number), int(number)))
            if int(count) == 0:
                missed.append(f"{source}:{number}")
    if not places:
        sys.exit("the coverage data holds no cover property of the RTL")
    return len(places) - len(missed), len(places), missed, places


def main():
    dat_files = sorted(str(path) for path in DATA.glob("*.dat") if path.stat().st_size)
    if not dat_files:
        sys.exit(f"no coverage data under {DATA.relative_to(ROOT)}; run make test first")
    exclusions = read_exclusions()

    # Verilator writes every kind of point into one lcov file, so the lines of the cover
    # properties are taken out of the line and branch figures
    merged = DATA / "rtl.info"
    with tempfile.TemporaryDirectory() as work:
        users = rtl_records(write_info(dat_files, Path(work) / "user.info", "user"), exclusions)
        hit, total, missed, places = cover_properties(users)
        every = write_info(dat_files, Path(work) / "all.info")
        merged.write_text(rtl_records(every, exclusions + places))
    figures = summary(merged)
    figures["cover properties"] = (100.0 * hit / total, hit, total)

    print(f"coverage of {len(dat_files)} simulations, {len(exclusions)} exclusions, target {TARGET:.0f}%")
    failures = 0
    for name, (rate, covered, points) in figures.items():
        target = 100.0 if name == "cover properties" else TARGET
        met = rate >= target
        if met and name in KNOWN_MISSES:
            verdict = "met (unexpected pass, listed as a known miss)"
        elif met:
            verdict = "met"
        elif name in KNOWN_MISSES:
            verdict = f"missed, known: {KNOWN_MISSES[name]}"
        else:
            verdict = "missed"
            failures += 1
        print(f"  {name:17} {rate:5.1f}% ({covered} of {points})  {verdict}")
    for place in missed:
        print(f"  cover property never reached: {place}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
