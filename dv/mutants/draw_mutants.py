#!/usr/bin/env python3
"""Draws the one-line RTL faults once and writes dv/mutants/mutants.csv.

Lines are drawn with shuf from every unit's RTL, half from control logic and
half from the datapath, and each line takes the first operator of a fixed list
that applies to it. When one kind runs short, the other makes up the count.
The table is written only if it does not exist, and later draws only add rows.
A unit added later gets its share with --units.
"""
import argparse
import csv
import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
SEED_TEXT = "bundaberg-l2 mutants"

UNITS = {
    "ingress": ["rtl/io/bd_core_ingress.sv"],
    "egress": ["rtl/io/bd_core_egress.sv"],
    "fabric": ["rtl/io/bd_fab_in.sv", "rtl/io/bd_fab_out.sv"],
    "bank": "rtl/bank/bd_bank*.sv",
    "tracker": "rtl/trk/bd_trk*.sv",
    "rac": "rtl/rac/bd_rac*.sv",
    "wbb": ["rtl/wbb/bd_wbb.sv"],
    "fwd": "rtl/fwd/bd_fwd*.sv",
    "regs": "rtl/regs/bd_*.sv",
    "ecc": "rtl/ecc/bd_secded_*.sv",
    "snp_data": ["rtl/trk/bd_snp_data.sv"],
}

# operator list, first match wins
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),
    (r"\b1'b1\b", "1'b0"),
    (r"\b1'b0\b", "1'b1"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![|&])\|(?![|])", "&"),
    (r"\^", "|"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|busy|pending|lock|grant|wait|full|empty|count)\b")


def unit_files(pattern):
    import glob
    if isinstance(pattern, list):
        return [p for p in pattern if os.path.exists(os.path.join(ROOT, p))]
    return sorted(p for p in glob.glob(pattern, root_dir=ROOT) if not p.endswith("_chk.sv") and not p.endswith("_bind.sv"))


def candidates(units):
    rows = []
    for unit in units:
        pattern = UNITS[unit]
        for path in unit_files(pattern):
            in_assert = False
            with open(os.path.join(ROOT, path)) as handle:
                for number, line in enumerate(handle, 1):
                    text = line.split("//", 1)[0]
                    stripped = text.strip()
                    if not stripped or stripped.startswith(("import", "localparam", "parameter", "input", "output", "logic", "typedef", "module", "end", "`")):
                        continue
                    if "assert" in stripped or "$" in stripped or stripped.startswith("for ") or "genvar" in stripped:
                        continue
                    mutation = mutate(text)
                    if mutation is None:
                        continue
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    rows.append((unit, path, number, line.rstrip("\n"), mutation, kind))
    return rows


def mutate(text):
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def shuffled(items):
    seed_file = os.path.join(ROOT, "build", "mutant_seed")
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write((SEED_TEXT * 4096).encode())
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "--random-source", seed_file], input=lines, capture_output=True, text=True, check=True).stdout
    return [items[int(index)] for index in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("count", nargs="?", type=int, default=30)
    parser.add_argument("--units", default=",".join(UNITS), help="units to draw from, by name")
    args = parser.parse_args()
    units = args.units.split(",")
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        raise SystemExit(f"unknown units: {' '.join(unknown)}")
    count = args.count
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in existing}
    pool = [row for row in candidates(units) if (row[1], str(row[2])) not in taken]
    control = [row for row in shuffled(pool) if row[5] == "control"]
    data = [row for row in shuffled(pool) if row[5] == "data"]
    # spread over units: round-robin by unit inside each kind
    def spread(rows, wanted):
        by_unit = {}
        for row in rows:
            by_unit.setdefault(row[0], []).append(row)
        picked = []
        while len(picked) < wanted and any(by_unit.values()):
            for unit in list(by_unit):
                if by_unit[unit] and len(picked) < wanted:
                    picked.append(by_unit[unit].pop(0))
        return picked
    picked = spread(control, count // 2) + spread(data, count - count // 2)
    if len(picked) < count:
        rest = [row for row in control + data if row not in picked]
        picked += spread(rest, count - len(picked))
    fields = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
    start = max((int(row["id"][1:]) for row in existing), default=0)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for offset, (unit, path, number, old, new, kind) in enumerate(picked):
            writer.writerow({"id": f"m{start + offset + 1:02d}", "unit": unit, "kind": kind, "file": path,
                             "line": number, "old": old.strip(), "new": new.strip(),
                             "test": test_for(unit, path)})
    print(f"{len(picked)} rows added to {os.path.relpath(TABLE, ROOT)}")


DEFAULT_TEST = {
    "ingress": "io_core_ingress", "egress": "io_core_egress", "fabric": "io_fab_in",
    "bank": "bank", "tracker": "tracker", "rac": "rac", "wbb": "wbb", "fwd": "fwd",
    "regs": "regs", "ecc": "ecc", "snp_data": "snp_data",
}

def test_for(unit, path):
    if path.endswith("bd_fab_out.sv"):
        return "io_fab_out"
    if path.endswith("bd_data_array.sv"):
        return "data_array"
    return DEFAULT_TEST[unit]


if __name__ == "__main__":
    main()
