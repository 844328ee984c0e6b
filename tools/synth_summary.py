#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

RESULT_KEYS = {
    "cells": int,
    "registers": int,
    "area": float,
    "worst slack": float,
    "total negative slack": float,
    "cpu": str,
    "peak memory": str,
}

# lines of report_results that carry no figure
RESULT_NOTES = (
    "slacks are by ideal clocks and wires by fan-out alone",
)

ESTIMATE_NOTE = re.compile(
    r"\[FLOW-040\] (?P<cells>\d+) cells, (?P<registers>\d+) of them registers, "
    r"area (?P<area>[\d.]+); the clock of (?P<period>[\d.]+) ps is "
    r"(?P<verdict>met with|missed by) (?P<slack>[\d.]+) ps"
)
PATH_HEAD = re.compile(
    r"^Path from (?P<start>\S+) to (?P<end>\S+): starts at [-\d.]+, "
    r"arrives at (?P<arrival>[-\d.]+), is needed at (?P<required>[-\d.]+), "
    r"slack (?P<slack>[-\d.]+)$"
)
PATH_ROW = re.compile(
    r"^\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+\s+(?P<cell>\S+) \((?P<instance>.*)\)$"
)
CHECK_END = re.compile(r"^Endpoint (?P<end>\S+), slack [-\d.]+$")
CHECK_START = re.compile(r"^Startpoint (?P<start>\S+), (rising|falling) edge of \S+$")
CHECK_ROW = re.compile(r"^\s+[-\d.]+\s+[-\d.]+\s")
CHECK_SLACK = re.compile(r"^\s+[-\d.]+\s+slack \((met|violated)\)$")
CHECK_TIME = re.compile(r"^\s+[-\d.]+\s+(arrival at \S+ .*|required)$")
ESTIMATE_PROSE = ("Module ", "Figures ", "Times count", "Cells have no names here")
CELL_ROW = re.compile(r"^\s+(?P<count>\d+)\s+(?P<area>[\d.]+)\s+(?P<cell>\S+)$")
MACRO = re.compile(r"^fake(ram|regfile)")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = path.read_text().splitlines()
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path}: empty")
    return lines


def parse_results(path):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or line.startswith("#") or line.startswith(RESULT_NOTES):
            continue
        for key, kind in RESULT_KEYS.items():
            if line.startswith(key + " "):
                text = line[len(key) + 1:].strip()
                try:
                    figures[key] = kind(text)
                except ValueError:
                    raise ReportError(f"{path}:{number}: cannot read '{line}'")
                break
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    missing = [key for key in RESULT_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def parse_log(path):
    notes = [ESTIMATE_NOTE.search(line) for line in read_lines(path)]
    notes = [note for note in notes if note]
    if len(notes) != 1:
        raise ReportError(f"{path}: expected one layout estimate, found {len(notes)}")
    note = notes[0]
    slack = float(note["slack"])
    if note["verdict"] == "missed by":
        slack = -slack
    return {
        "cells": int(note["cells"]),
        "registers": int(note["registers"]),
        "area": float(note["area"]),
        "period": float(note["period"]),
        "slack": slack,
    }


def parse_paths(path):
    paths = []
    current = None
    in_operators = False
    for number, line in enumerate(read_lines(path), 1):
        head = PATH_HEAD.match(line)
        if head:
            current = {
                "start": head["start"],
                "end": head["end"],
                "slack": float(head["slack"]),
                "depth": None,
            }
            paths.append(current)
            in_operators = False
            continue
        if line.startswith("Operators that were built whole"):
            current = None
            in_operators = True
            continue
        if not line.strip():
            current = None
            continue
        if current is not None:
            if line.split() == ["arrival", "load", "slew", "pins", "cell"]:
                continue
            if not PATH_ROW.match(line):
                raise ReportError(f"{path}:{number}: cannot read '{line}'")
        elif not (in_operators or line.startswith(ESTIMATE_PROSE)):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    if not paths:
        raise ReportError(f"{path}: no paths")
    return sorted(paths, key=lambda item: item["slack"])


def parse_checks(path):
    depths = {}
    end = start = None
    cells = 0
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if not words:
            continue
        endpoint = CHECK_END.match(line)
        if endpoint:
            end, start, cells = endpoint["end"], None, 0
            continue
        startpoint = CHECK_START.match(line)
        if startpoint and end is not None:
            start = startpoint["start"]
            continue
        if start is None:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        if words == ["delay", "time", "fanout", "load", "slew", "pins", "(cell)", "net"]:
            continue
        if CHECK_TIME.match(line):
            continue
        if CHECK_ROW.match(line):
            if "->" in words:
                cells += 1
            continue
        closing = CHECK_SLACK.match(line)
        if closing:
            launch = 1 if "/" in start else 0
            depths[(instance(start), end)] = cells - launch
            end = start = None
            continue
        raise ReportError(f"{path}:{number}: cannot read '{line}'")
    if end is not None:
        raise ReportError(f"{path}: the path to {end} has no slack")
    return depths


def instance(pin):
    return pin.rsplit("/", 1)[0]


def parse_cells(path):
    macros = {}
    total = None
    for number, line in enumerate(read_lines(path), 1):
        row = CELL_ROW.match(line)
        if row and MACRO.match(row["cell"]):
            macros[row["cell"]] = macros.get(row["cell"], 0) + int(row["count"])
        elif line.strip().endswith(" cells") and total is None:
            words = line.split()
            try:
                total = (int(words[0]), float(words[1]))
            except (ValueError, IndexError):
                raise ReportError(f"{path}:{number}: cannot read '{line}'")
    if total is None:
        raise ReportError(f"{path}: no cell total")
    return total, macros


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--paths", type=int, default=10)
    args = parser.parse_args()

    try:
        results = parse_results(args.folder / "results.txt")
        estimate = parse_log(args.log)
        paths = parse_paths(args.folder / "estimate.txt")
        depths = parse_checks(args.folder / "paths.txt")
        (cells, area), macros = parse_cells(args.folder / "cells.txt")
    except ReportError as error:
        print(f"synthesis summary: {error}", file=sys.stderr)
        return 1

    if cells != results["cells"] or cells != estimate["cells"]:
        print(f"synthesis summary: cell counts disagree ({cells}, {results['cells']}, "
              f"{estimate['cells']})", file=sys.stderr)
        return 1

    print(f"cells                {cells}")
    print(f"registers            {results['registers']}")
    print(f"area                 {area:.1f} um2")
    print(f"macros               {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name:<18} {count}")
    print(f"period               {estimate['period']:.0f} ps")
    print(f"slack, estimate      {estimate['slack']:.0f} ps")
    print(f"slack, ideal clock   {results['worst slack']:.0f} ps")
    print()
    print(f"{'slack':>8} {'depth':>5}  start -> end")
    for item in paths[:args.paths]:
        depth = depths.get((instance(item["start"]), item["end"]))
        depth = "-" if depth is None else str(depth)
        print(f"{item['slack']:8.0f} {depth:>5}  {item['start']} -> {item['end']}")

    if estimate["slack"] < 0:
        print(f"synthesis summary: the clock of {estimate['period']:.0f} ps is missed by "
              f"{-estimate['slack']:.0f} ps", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
