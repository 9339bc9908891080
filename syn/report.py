#!/usr/bin/env python3
"""Check the pre-placement timing summary of make synth and print its figures."""

import argparse
import re
import sys

SECTIONS = ("summary", "worst paths", "end")
SUMMARY_KEYS = {
    "cells": int,
    "macros": int,
    "area_um2": float,
    "worst_slack_ps": float,
    "tns_ps": float,
    "failing_endpoints": int,
}
PATH_LINE = re.compile(r"^(-?\d+(?:\.\d+)?) (\d+) (\S+) (\S+)$")
NUMBER = {int: r"-?\d+", float: r"-?\d+(?:\.\d+)?"}


class ReportError(Exception):
    pass


def read_sections(path):
    sections = {}
    current = None
    with open(path, encoding="utf-8") as report:
        for number, line in enumerate(report, 1):
            line = line.rstrip("\n")
            if line.startswith("== "):
                current = line[3:]
                if current not in SECTIONS:
                    raise ReportError(f"{path}:{number}: unknown section '{current}'")
                if current in sections:
                    raise ReportError(f"{path}:{number}: section '{current}' repeated")
                sections[current] = []
            elif current is None:
                raise ReportError(f"{path}:{number}: text before the first section")
            else:
                sections[current].append((number, line))
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: missing section '{name}'")
    return sections


def parse_summary(path, lines):
    figures = {}
    for number, line in lines:
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SUMMARY_KEYS:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        key, value = fields
        kind = SUMMARY_KEYS[key]
        if not re.fullmatch(NUMBER[kind], value):
            raise ReportError(f"{path}:{number}: '{key}' is not a number: '{value}'")
        figures[key] = kind(value)
    for key in SUMMARY_KEYS:
        if key not in figures:
            raise ReportError(f"{path}: missing figure '{key}'")
    return figures


def parse_paths(path, lines):
    paths = []
    for number, line in lines:
        match = PATH_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed path line '{line}'")
        slack, levels, start, end = match.groups()
        paths.append((float(slack), int(levels), start, end))
    if not paths:
        raise ReportError(f"{path}: no path in 'worst paths'")
    return paths


def check_detail(path):
    with open(path, encoding="utf-8") as detail:
        text = detail.read()
    if not re.search(r"^\s*-?\d+(?:\.\d+)?\s+slack \((MET|VIOLATED)\)", text, re.MULTILINE):
        raise ReportError(f"{path}: no slack line in the path report")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("summary", help="summary written by syn/sta.tcl")
    parser.add_argument("detail", help="path report written by syn/sta.tcl")
    args = parser.parse_args()

    try:
        sections = read_sections(args.summary)
        figures = parse_summary(args.summary, sections["summary"])
        paths = parse_paths(args.summary, sections["worst paths"])
        check_detail(args.detail)
    except (OSError, ReportError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    print(f"cells              {figures['cells']}")
    print(f"macros             {figures['macros']}")
    print(f"area               {figures['area_um2']:.1f} um2")
    print(f"worst slack        {figures['worst_slack_ps']:.1f} ps")
    print(f"total neg. slack   {figures['tns_ps']:.1f} ps")
    print(f"failing endpoints  {figures['failing_endpoints']}")
    print()
    print(f"{'slack ps':>9} {'levels':>6}  start -> end")
    for slack, levels, start, end in paths:
        print(f"{slack:9.1f} {levels:6d}  {start} -> {end}")

    failed = False
    if figures["cells"] == 0:
        print("synth report: the netlist has no cells", file=sys.stderr)
        failed = True
    negative = [slack for slack, _, _, _ in paths if slack < 0]
    if figures["worst_slack_ps"] < 0 or negative or figures["failing_endpoints"] > 0:
        print(f"synth report: negative slack, worst {figures['worst_slack_ps']:.1f} ps on "
              f"{figures['failing_endpoints']} endpoints", file=sys.stderr)
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
