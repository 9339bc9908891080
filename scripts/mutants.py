#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants.tsv."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "waiver", "known"]
TIMEOUT = 3000
NOTICE = ("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py applies to a copy\n"
          "# of the tree and runs against the named test, which must fail. The shipped RTL never has them.\n"
          "# waiver: why a surviving fault is equivalent (two at most). known: a survivor that still needs\n"
          "# a test, listed in the known issues; it is reported but does not fail the run.\n")
MAX_WAIVED = 2

# wall minutes of the longer unit test files on a loaded 8-core machine, every geometry included
TEST_MINUTES = {
    "dv/unit/alloc/test_alloc.py": 27,
    "dv/unit/gc/test_victim_select.py": 11,
    "dv/unit/frontend/test_frontend.py": 10,
    "dv/unit/mount/test_mount.py": 8,
    "dv/unit/checkpoint/test_checkpoint.py": 6,
    "dv/unit/gc_engine/test_gc_engine.py": 6,
    "dv/unit/map/test_map_cache.py": 6,
    "dv/unit/health/test_health.py": 5,
    "dv/unit/mount/test_format.py": 5,
    "dv/unit/valid/test_valid_tracker.py": 3,
    "dv/unit/journal/test_journal.py": 3,
}

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("eq", r" == ", " != "),
    ("ne", r" != ", " == "),
    ("and", r" && ", " || "),
    ("or", r" \|\| ", " && "),
    ("not", r"!(?!=)", ""),
    ("lt", r" < ", " <= "),
    ("ge", r" >= ", " > "),
    ("gt", r" > ", " >= "),
    ("one", r"1'b1", "1'b0"),
    ("zero", r"1'b0", "1'b1"),
    ("fill", r"'0\b", "'1"),
    ("add", r" \+ ", " - "),
    ("sub", r" - ", " + "),
    ("band", r" & ", " | "),
    ("bor", r" \| ", " & "),
    ("inv", r"~", ""),
]

CONTROL = re.compile(r"\bif \(|\bcase\b|\?|valid|ready|state|busy|done|grant|full|empty|last|first")
SKIP = re.compile(r"^\s*(//|`|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|import\b|"
                  r"for \(|genvar\b|module\b|function\b|endfunction\b|return\b)")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(NOTICE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate(text):
    code, sep, comment = text.partition("//")
    for _, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def candidates(files):
    found = []
    for path in files:
        in_checks = False
        for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if text.strip().startswith("endmodule"):
                in_checks = False
            if in_checks or not text.strip() or SKIP.match(text):
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text.partition("//")[0]) else "data"
            found.append((kind, path, number, text))
    return found


def shuf(lines, count, seed):
    source = WORK / f"seed_{seed}"
    WORK.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def test_for(tests, path):
    for entry in tests:
        pattern, _, test = entry.rpartition("=")
        if not pattern or pattern in path:
            return test
    sys.exit(f"no test given for {path}")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / args.unit).glob("*.sv"))
    if not files:
        sys.exit(f"no RTL under rtl/{args.unit}")
    pool = [item for item in candidates(files) if (item[1], str(item[2])) not in taken]
    control = [f"{path}:{number}" for kind, path, number, _ in pool if kind == "control"]
    data = [f"{path}:{number}" for kind, path, number, _ in pool if kind == "data"]
    half = (args.count + 1) // 2
    picked = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed)
    if len(picked) != args.count:
        sys.exit(f"only {len(picked)} lines available in rtl/{args.unit}")
    texts = {f"{path}:{number}": text for _, path, number, text in pool}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for key in picked:
        path, number = key.rsplit(":", 1)
        old = texts[key]
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": number,
                     "old": old.strip(), "new": mutate(old).strip(), "test": test_for(args.test, path),
                     "waiver": "", "known": ""})
        next_id += 1
    write_table(rows)


def locate(lines, index, old):
    """The drawn line, followed when edits above it have moved it."""
    places = [number for number, text in enumerate(lines) if text.strip() == old]
    if not places:
        return None
    return min(places, key=lambda number: abs(number - index))


def run_one(row):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return row, "line gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    # every copy shares the Verilator run-time objects of this tree, which no mutant changes
    # and the simulation ends at its first failing test, which is all a kill needs
    env = dict(os.environ, DCF_MUTANT=row["id"], DCF_RUNTIME_CACHE=str(ROOT / "build" / "verilator_runtime"),
               COCOTB_MAX_FAILURES="1")

    # the run gets its own process group, so a time-out also stops the simulator that pytest started
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-s", "-p", "no:cacheprovider", row["test"]]
    with subprocess.Popen(command, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          env=env, start_new_session=True) as process:
        try:
            log, _ = process.communicate(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return row, "time-out", ""
    (WORK / f"{row['id']}.log").write_text(log)
    if process.returncode == 0:
        return row, "survived", log
    started = "Running on " in log
    if not started:
        return row, "build error", log
    if process.returncode == 1:
        return row, "killed", log
    return row, "no result", log


def timed(row):
    start = time.monotonic()
    row, outcome, _ = run_one(row)
    return row, outcome, time.monotonic() - start


def run(args):
    rows = read_table()
    if not rows:
        sys.exit("the mutant table is empty")
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    waived = [row for row in read_table() if row["waiver"]]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{len(waived)} mutants waived, at most {MAX_WAIVED} allowed")
    WORK.mkdir(parents=True, exist_ok=True)
    failures = 0

    # longest tests first, so that no long run starts last
    order = sorted(rows, key=lambda row: -TEST_MINUTES.get(row["test"], 1))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, seconds in pool.map(timed, order):
            verdict = outcome
            if outcome == "survived" and row["waiver"]:
                verdict = "survived, waived"
            elif outcome != "killed" and row.get("known"):
                verdict = f"{outcome}, known issue"
            elif outcome != "killed":
                failures += 1
            print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{verdict}\t{seconds:.0f} s", flush=True)
    killed = len(rows) - failures
    print(f"mutants: {killed} passed, {failures} failed")
    sys.exit(1 if failures else 0)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--unit", required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--test", action="append", required=True,
                         help="TEST, or PATTERN=TEST for files whose path contains PATTERN")
    drawing.add_argument("--seed", type=int, default=1)
    running = commands.add_parser("run")
    running.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    running.add_argument("--unit", action="append")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
