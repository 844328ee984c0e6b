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
THROUGH_END = re.compile(
    r"^Endpoint (?P<end>\S+), slack (?P<slack>[-\d.]+), from (?P<start>\S+)$"
)
THROUGH_NONE = "no path is found"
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


def parse_through(path):
    lines = [line for line in read_lines(path) if line.strip()]
    if [line.strip() for line in lines] == [THROUGH_NONE]:
        return []
    paths = []
    for line in lines:
        row = THROUGH_END.match(line)
        if not row:
            raise ReportError(f"{path}: cannot read '{line}'")
        paths.append({"start": row["start"], "end": row["end"], "slack": float(row["slack"])})
    return sorted(paths, key=lambda item: item["slack"])


def parse_through_worst(path, through):
    lines = [line.strip() for line in read_lines(path) if line.strip()]
    if lines == [THROUGH_NONE]:
        if through:
            raise ReportError(f"{path}: no path, but {len(through)} in the list")
        return None
    if not through:
        raise ReportError(f"{path}: a path, but none in the list")
    depths = parse_checks(path)
    if len(depths) != 1:
        raise ReportError(f"{path}: expected one path, found {len(depths)}")
    (start, end), depth = next(iter(depths.items()))
    found = [item for item in through if (item["start"], item["end"]) == (start, end)]
    if not found or found[0]["slack"] > through[0]["slack"]:
        raise ReportError(f"{path}: the path from {start} to {end} is not the worst of the list")
    # of paths with equal slack, the one shown in full goes first
    through.remove(found[0])
    through.insert(0, found[0])
    return depth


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
    parser.add_argument("--no-through-paths", action="store_true",
                        help="fail on any path from an input port to an output port")
    args = parser.parse_args()

    try:
        results = parse_results(args.folder / "results.txt")
        estimate = parse_log(args.log)
        paths = parse_paths(args.folder / "estimate.txt")
        depths = parse_checks(args.folder / "paths.txt")
        (cells, area), macros = parse_cells(args.folder / "cells.txt")
        through = parse_through(args.folder / "through.txt")
        through_depth = parse_through_worst(args.folder / "through_worst.txt", through)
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

    print()
    if not through:
        print("input to output      none")
    else:
        print(f"input to output      {len(through)} outputs reached, slack by ideal clock")
        shown = through[:args.paths] if args.no_through_paths else through[:1]
        print(f"{'slack':>8} {'depth':>5}  start -> end")
        for number, item in enumerate(shown):
            depth = str(through_depth) if number == 0 else "-"
            print(f"{item['slack']:8.0f} {depth:>5}  {item['start']} -> {item['end']}")

    status = 0
    if estimate["slack"] < 0:
        print(f"synthesis summary: the clock of {estimate['period']:.0f} ps is missed by "
              f"{-estimate['slack']:.0f} ps", file=sys.stderr)
        status = 2
    if through and args.no_through_paths:
        worst = through[0]
        print(f"synthesis summary: this unit must have no path from an input to an output, "
              f"but {len(through)} outputs have one, the worst from {worst['start']} to "
              f"{worst['end']} (slack {worst['slack']:.0f} ps, depth {through_depth})",
              file=sys.stderr)
        status = 3
    return status


if __name__ == "__main__":
    sys.exit(main())
