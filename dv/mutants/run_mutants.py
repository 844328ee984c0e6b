#!/usr/bin/env python3
"""Applies each deliberate test bug of dv/mutants/mutants.csv to a copy of the
RTL and runs the test named in its row. A mutant is killed when that test
fails; a build error or a wall-clock time-out is not a kill.

With --checks it applies the planted faults of dv/mutants/checks.csv instead,
and each passes only when its test fails with the message of its row, which
shows that the checker that prints it still fires. dv/run_tests.py runs the
same checks as entries of the test list."""
import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
CHECKS = os.path.join(ROOT, "dv", "mutants", "checks.csv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "units_in_ci.txt")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.txt")
# how the simulator reports a design that does not build (see tools/tools.mk)
BUILD_ERROR = os.environ.get("SIM_BUILD_ERROR", "")


def flatten(path, copy_rtl, out, seen):
    base = os.path.join(ROOT, path)
    with open(base) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word.startswith("//") or word.startswith("#"):
            index += 1
            continue
        if word in ("-f", "-F"):
            flatten(words[index + 1], copy_rtl, out, seen)
            index += 2
            continue
        if word.startswith("rtl/"):
            word = os.path.join(copy_rtl, word[len("rtl/"):])
        elif word.startswith("-Irtl"):
            word = "-I" + os.path.join(copy_rtl, word[len("-Irtl/"):] if word.startswith("-Irtl/") else "")
        elif word.startswith("+incdir+rtl"):
            word = "+incdir+" + copy_rtl + word[len("+incdir+rtl"):]
        elif not word.startswith(("-", "+")) and os.path.exists(os.path.join(ROOT, word)):
            word = os.path.join(ROOT, word)
        out.append(word)
        index += 1


def apply(row, work):
    copy_rtl = os.path.join(work, "rtl")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), copy_rtl)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # the line has moved: take the copy of its text nearest to where it was
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if not matches:
            return None
        number = min(matches, key=lambda i: abs(i - number))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return copy_rtl


def run(row, template, timeout, work=None, seed=1):
    work = work or os.path.join(ROOT, "build", "mutants", row["id"])
    copy_rtl = apply(row, work)
    if copy_rtl is None:
        return row, "gone", "line not found"
    test = row["test"]
    words = []
    flatten(os.path.join("dv", "tests", test, "files.f"), copy_rtl, words, set())
    files = os.path.join(work, "files.f")
    with open(files, "w") as handle:
        handle.write("\n".join(words) + "\n")
    cfiles = " ".join(sorted(glob.glob(os.path.join(ROOT, "dv", "tests", test, "*.c"))))
    plusfile = os.path.join(ROOT, "dv", "tests", test, "plusargs")
    plusargs = open(plusfile).read().strip() if os.path.exists(plusfile) else ""
    command = template.format(top="tb", seed=seed, files=files, cfiles=cfiles, defines="",
                              plusargs=plusargs)
    log = os.path.join(work, "run.log")
    try:
        with open(log, "w") as out:
            code = subprocess.run(shlex.split(command), cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return row, "timeout", log
    text = open(log, errors="replace").read()
    if code == 0 and "PASS" in text and "FAIL" not in text:
        return row, "survived", log
    if BUILD_ERROR and re.search(BUILD_ERROR, text, re.M):
        return row, "build", log
    return row, "killed", log


def read_checks():
    with open(CHECKS) as handle:
        return {row["id"]: row for row in csv.DictReader(handle)}


def run_check(row, template, timeout, work=None, seed=1):
    """Runs a planted fault of checks.csv. It is caught when the test fails
    and its log holds the row's message; any other failure is a miss."""
    row, verdict, log = run(row, template, timeout, work, seed)
    if verdict == "killed":
        text = open(log, errors="replace").read()
        verdict = "caught" if re.search(row["expect"], text) else "missed"
    return row, verdict, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ci", action="store_true", help="only units listed in units_in_ci.txt")
    parser.add_argument("--checks", action="store_true", help="the planted faults of checks.csv")
    parser.add_argument("--only", default="")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    template = os.environ.get("SIM_CMD")
    if not template or not BUILD_ERROR:
        raise SystemExit("SIM_CMD and SIM_BUILD_ERROR must be set (see tools/tools.mk)")
    if args.checks:
        return run_checks(args, template)
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle))
    if args.ci:
        enabled = set(open(ENABLED).read().split()) if os.path.exists(ENABLED) else set()
        rows = [row for row in rows if row["unit"] in enabled]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    waived = set()
    if os.path.exists(WAIVED):
        waived = {line.split()[0] for line in open(WAIVED) if line.strip() and not line.startswith("#")}
    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        for row, verdict, detail in pool.map(lambda r: run(r, template, args.timeout), rows):
            label = f"{row['id']} {row['unit']} {row['file']}:{row['line']} [{row['test']}]"
            if verdict == "killed":
                killed += 1
                print(f"KILLED   {label}")
            elif verdict == "survived" and row["id"] in waived:
                killed += 1
                print(f"WAIVED   {label} (see waived.txt)")
            else:
                failed += 1
                print(f"{verdict.upper():8} {label} {detail}")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def run_checks(args, template):
    rows = list(read_checks().values())
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    caught = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        for row, verdict, detail in pool.map(lambda r: run_check(r, template, args.timeout), rows):
            label = f"{row['id']} {row['unit']} {row['file']}:{row['line']} [{row['test']}]"
            if verdict == "caught":
                caught += 1
                print(f"CAUGHT   {label}")
            else:
                failed += 1
                print(f"{verdict.upper():8} {label} {detail}")
    print(f"{caught} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
