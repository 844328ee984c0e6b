#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COUNTED = ("line", "branch")
COVER_POINTS = ("user", "covergroup")
KNOWN_TYPES = COUNTED + COVER_POINTS + ("toggle", "expr", "fsm_state", "fsm_arc")
KEY_ORDER = ("f", "l", "n", "t", "page", "o", "S", "h")


class ReportError(Exception):
    pass


def read_data(path):
    if not os.path.exists(path):
        raise ReportError(f"no coverage data at {path}")
    records = []
    with open(path, errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{path}: first line is not '{HEADER}'")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        match = RECORD.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line[:80]}'")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: field without a value")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: no '{key}' field")
        if fields["t"] not in KNOWN_TYPES:
            raise ReportError(f"{path}:{number}: unknown coverage type {fields['t']}")
        if not fields["l"].isdigit():
            raise ReportError(f"{path}:{number}: line '{fields['l']}' is not a number")
        fields["count"] = int(match.group(2))
        records.append(fields)
    if not records:
        raise ReportError(f"{path}: no coverage points")
    return records


def source_path(name):
    path = os.path.normpath(os.path.join(ROOT, name))
    return os.path.relpath(path, ROOT)


def expand_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ReportError(f"cannot read the line list '{text}'")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def is_rtl(path):
    return path.startswith("rtl/") and not path.endswith("_chk.sv")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


# the same source point reached from several tops and instances is one point
def aggregate(records):
    points = {}
    for fields in records:
        path = source_path(fields["f"])
        key = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
               fields.get("h", "") if fields["t"] == "covergroup" else "")
        point = points.get(key)
        if point is None:
            point = points[key] = {
                "file": path, "line": int(fields["l"]), "column": fields.get("n", ""),
                "type": fields["t"], "kind": fields.get("o") or fields.get("bin", ""), "count": 0, "lines": set(),
                "page": fields.get("page", ""), "scope": fields.get("h", "")}
        point["count"] += fields["count"]
        point["lines"] |= expand_lines(fields.get("S", ""))
    return list(points.values())


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not all(fields):
                raise ReportError(f"{path}:{number}: expected 'file | lines or /pattern/ | reason'")
            name, where, reason = fields
            if not os.path.exists(os.path.join(ROOT, name)):
                raise ReportError(f"{path}:{number}: no file {name}")
            rule = {"file": name, "where": where, "reason": reason, "origin": f"{path}:{number}",
                    "points": [], "hit": []}
            if where.startswith("/") and where.endswith("/") and len(where) > 2:
                rule["pattern"] = re.compile(where[1:-1])
            elif re.fullmatch(r"\d+(-\d+)?", where):
                first, _, last = where.partition("-")
                rule["range"] = (int(first), int(last or first))
            else:
                raise ReportError(f"{path}:{number}: '{where}' is neither a line range nor /pattern/")
            rules.append(rule)
    return rules


class Sources:
    def __init__(self):
        self.files = {}

    def line(self, path, number):
        if path not in self.files:
            with open(os.path.join(ROOT, path), errors="replace") as handle:
                self.files[path] = handle.read().splitlines()
        lines = self.files[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""


def excluded_by(point, rules, sources):
    for rule in rules:
        if rule["file"] != point["file"]:
            continue
        if "range" in rule:
            first, last = rule["range"]
            if first <= point["line"] <= last:
                return rule
        elif rule["pattern"].search(sources.line(point["file"], point["line"])):
            return rule
    return None


def write_data(path, points):
    with open(path, "w") as handle:
        handle.write(HEADER + "\n")
        for point in points:
            lines = sorted(point["lines"])
            fields = {"f": point["file"], "l": str(point["line"]), "n": point["column"],
                      "t": point["type"], "page": point["page"], "o": point["kind"],
                      "S": ",".join(str(line) for line in lines), "h": point["page"].split("/")[-1]}
            text = "".join(f"\x01{key}\x02{fields[key]}" for key in KEY_ORDER if fields[key])
            handle.write(f"C '{text}' {point['count']}\n")


def tool_summary(tool, path):
    result = subprocess.run([tool, "--report", "summary", path], capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"{tool} --report summary failed: {result.stderr.strip()}")
    totals = {}
    for kind in COUNTED:
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)", result.stdout,
                          re.MULTILINE)
        if not match:
            raise ReportError(f"no '{kind}' total in the output of {tool} --report summary")
        totals[kind] = (int(match.group(1)), int(match.group(2)))
    return totals


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()
    os.chdir(ROOT)

    points = aggregate(read_data(args.data))
    rules = read_exclusions(args.exclusions)
    sources = Sources()
    counted, cover_points = [], []
    for point in points:
        if point["type"] in COVER_POINTS:
            cover_points.append(point)
        elif point["type"] in COUNTED and is_rtl(point["file"]):
            rule = excluded_by(point, rules, sources)
            if rule is None:
                counted.append(point)
                continue
            rule["points"].append(point)
            if point["count"]:
                rule["hit"].append(point)
    if not counted:
        raise ReportError("the data has no line or branch points in rtl/")

    # totals by unit and by file
    totals = {}
    for point in counted:
        for scope in (("unit", unit_of(point["file"])), ("file", point["file"]), ("all", "")):
            entry = totals.setdefault(scope, {kind: [0, 0] for kind in COUNTED})
            entry[point["type"]][1] += 1
            entry[point["type"]][0] += point["count"] > 0

    os.makedirs(args.out, exist_ok=True)
    filtered = os.path.join(args.out, "rtl.dat")
    write_data(filtered, counted)
    checked = tool_summary(args.verilator_coverage, filtered)
    errors = []
    for kind in COUNTED:
        if tuple(totals[("all", "")][kind]) != checked[kind]:
            errors.append(f"{kind} totals {totals[('all', '')][kind]} differ from "
                          f"verilator_coverage {checked[kind]}")

    annotate = os.path.join(args.out, "annotate")
    result = subprocess.run([args.verilator_coverage, "--annotate", annotate, "--annotate-all",
                             filtered], capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isdir(annotate):
        errors.append(f"verilator_coverage --annotate failed: {result.stderr.strip()}")

    # summary
    report = ["Line and branch coverage of the RTL", "",
              f"{'unit':<12} {'line':>7} {'points':>13} {'branch':>7} {'points':>13} {'excluded':>8}"]
    excluded_by_unit = {}
    for rule in rules:
        for point in rule["points"]:
            unit = unit_of(point["file"])
            excluded_by_unit[unit] = excluded_by_unit.get(unit, 0) + 1
    units = sorted(name for scope, name in totals if scope == "unit")
    for name in units + ["overall"]:
        entry = totals[("all", "")] if name == "overall" else totals[("unit", name)]
        line, branch = entry["line"], entry["branch"]
        excluded = sum(excluded_by_unit.values()) if name == "overall" else excluded_by_unit.get(name, 0)
        report.append(f"{name:<12} {percent(*line):>7} {line[0]:>6}/{line[1]:<6} "
                      f"{percent(*branch):>7} {branch[0]:>6}/{branch[1]:<6} {excluded:>8}")

    report += ["", "Files with the most uncovered points"]
    missed = []
    for (scope, name), entry in totals.items():
        if scope == "file":
            gaps = sum(entry[kind][1] - entry[kind][0] for kind in COUNTED)
            if gaps:
                missed.append((gaps, name))
    for gaps, name in sorted(missed, reverse=True)[:15]:
        report.append(f"  {gaps:5} {name}")

    listed = set()
    for name in ("rtl/bd_l2.f", "rtl/bd_l2_reduced.f"):
        with open(name) as handle:
            listed |= {line.strip() for line in handle if line.strip().startswith("rtl/")}
    modules = {path for path in listed if is_rtl(path)
               and re.search(r"^\s*module\b", open(path).read(), re.MULTILINE)}
    silent = sorted(path for path in modules if ("file", path) not in totals
                    and not any(point["file"] == path for rule in rules for point in rule["points"]))
    report += ["", "RTL modules with no line or branch points"]
    report += [f"  {path}" for path in silent] or ["  none"]

    report += ["", "Exclusions"]
    for rule in rules:
        count = len(rule["points"])
        noun = "point" if count == 1 else "points"
        report.append(f"  {rule['file']} {rule['where']}: {count} {noun}, {rule['reason']}")
        if not rule["points"]:
            errors.append(f"{rule['origin']}: the exclusion matches no point")
        for point in rule["hit"]:
            errors.append(f"{rule['origin']}: excluded point {point['file']}:{point['line']} "
                          f"({point['kind']}) was hit {point['count']} times")
    if not rules:
        report.append("  none")

    report += ["", "Cover points"]
    for point in sorted(cover_points, key=lambda item: (item["file"], item["line"], item["kind"])):
        report.append(f"  {point['count']:8} {point['file']}:{point['line']} {point['type']} "
                      f"{point['kind']} {point['scope']}")
        if point["count"] == 0:
            errors.append(f"cover point {point['file']}:{point['line']} {point['kind']} was never hit")
    if not cover_points:
        report.append("  none declared in the testbench, checkers or RTL")

    # uncovered points by file
    uncovered = []
    by_file = {}
    for point in counted:
        if point["count"] == 0:
            by_file.setdefault(point["file"], []).append(point)
    for path in sorted(by_file):
        uncovered.append(path)
        for point in sorted(by_file[path], key=lambda item: (item["line"], item["column"])):
            lines = sorted(point["lines"]) or [point["line"]]
            span = f"{lines[0]}" if len(lines) == 1 else f"{lines[0]}-{lines[-1]}"
            text = sources.line(path, point["line"]).strip()
            uncovered.append(f"  {span:<11} {point['type']:<6} {point['kind']:<10} {text}")
        uncovered.append("")
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered))

    overall = totals[("all", "")]
    report.append("")
    for kind in COUNTED:
        hit, total = overall[kind]
        if 100.0 * hit < args.min * total:
            errors.append(f"{kind} coverage {100.0 * hit / total:.1f}% is under {args.min:g}%")
    report += [f"ERROR {error}" for error in errors]
    report.append("coverage check " + ("failed" if errors else "passed"))
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"uncovered lines in {os.path.join(args.out, 'uncovered.txt')}, "
          f"annotated sources in {annotate}")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"ERROR {error}")
        print("coverage check failed")
        sys.exit(1)
