#!/usr/bin/env python3
"""Runs the self-checking tests listed in dv/tests/tests.txt in parallel. An
entry with fault=ID runs its test on a copy of the RTL with that planted fault
of dv/mutants/checks.csv, and passes only when the test fails with the message
of the fault's row (dv/mutants/run_mutants.py)."""
import argparse
import concurrent.futures
import glob
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
import run_mutants  # noqa: E402


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            test = {"name": words[0], "seeds": [1], "known": False, "defines": [],
                    "plusargs": [], "timeout": 600, "cfiles": [], "randinit": False,
                    "nocoverage": False, "fault": ""}
            for word in words[1:]:
                key, _, value = word.partition("=")
                if key == "seeds":
                    test["seeds"] = [int(seed) for seed in value.split(",")]
                elif key == "known":
                    test["known"] = True
                elif key == "nocoverage":
                    test["nocoverage"] = True
                elif key == "randinit":
                    test["randinit"] = True
                elif key == "define":
                    test["defines"].append(value)
                elif key == "plusarg":
                    test["plusargs"].append("+" + value)
                elif key == "timeout":
                    test["timeout"] = int(value)
                elif key == "c":
                    test["cfiles"].append(value)
                elif key == "fault":
                    test["fault"] = value
                else:
                    raise SystemExit(f"{path}: unknown field {word}")
            tests.append(test)
    return tests


def test_name(test):
    return test["name"] + (f" fault {test['fault']}" if test["fault"] else "")


def run_fault(template, test, seed, log_dir):
    checks = run_mutants.read_checks()
    if test["fault"] not in checks:
        return test, seed, False, f"no fault {test['fault']} in dv/mutants/checks.csv", 0.0
    row = dict(checks[test["fault"]], test=test["name"])
    work = os.path.join(log_dir, "faults", f"{test['fault']}.{seed}")
    start = time.time()
    _, verdict, log = run_mutants.run_check(row, template, test["timeout"], work, seed)
    elapsed = time.time() - start
    if verdict == "caught":
        return test, seed, True, f"failed with /{row['expect']}/ ({log})", elapsed
    return test, seed, False, f"{verdict}: the run did not fail with /{row['expect']}/ ({log})", elapsed


def run_one(template, test, seed, log_dir):
    if test["fault"]:
        return run_fault(template, test, seed, log_dir)
    folder = os.path.join("dv", "tests", test["name"])
    files = os.path.join(folder, "files.f")
    if not os.path.exists(os.path.join(ROOT, files)):
        return test, seed, False, f"missing {files}", 0.0
    cfiles = sorted(glob.glob(os.path.join(folder, "*.c"), root_dir=ROOT)) + test["cfiles"]
    if test["randinit"]:
        extra = os.environ.get("SIM_RANDOM_INIT")
        if not extra:
            return test, seed, False, "SIM_RANDOM_INIT is not set (see tools/tools.mk)", 0.0
        template = template + " " + extra
    command = template.format(
        top="tb", seed=seed, files=files, cfiles=" ".join(cfiles),
        defines=" ".join("+define+" + d for d in test["defines"]),
        plusargs=" ".join(test["plusargs"]))
    log = os.path.join(log_dir, f"{test['name']}.{seed}.log")
    start = time.time()
    try:
        with open(log, "w") as out:
            result = subprocess.run(shlex.split(command), cwd=ROOT, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=test["timeout"])
        code = result.returncode
        reason = f"exit {code}"
    except subprocess.TimeoutExpired:
        code = -1
        reason = f"time-out after {test['timeout']} s"
    elapsed = time.time() - start
    text = open(log, errors="replace").read()
    passed = code == 0 and "PASS" in text and "FAIL" not in text
    if code == 0 and not passed:
        reason = "no PASS line" if "PASS" not in text else "FAIL in log"
    metrics = [line.strip() for line in text.splitlines() if line.strip().startswith("METRIC ")]
    if passed:
        reason = " ".join(metrics)
    return test, seed, passed, reason + f" ({log})", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.txt"))
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--logs", default=os.path.join(ROOT, "build", "test"))
    args = parser.parse_args()
    template = os.environ.get("SIM_CMD")
    if not template:
        raise SystemExit("SIM_CMD is not set (see tools/tools.mk)")
    os.makedirs(args.logs, exist_ok=True)
    tests = read_list(args.list)
    if args.only:
        names = set(args.only.split(","))
        tests = [test for test in tests if test["name"] in names]
    jobs = [(test, seed) for test in tests for seed in test["seeds"]]
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, template, test, seed, args.logs) for test, seed in jobs]
        for future in concurrent.futures.as_completed(futures):
            test, seed, ok, reason, elapsed = future.result()
            name = f"{test_name(test)} seed {seed}"
            if ok:
                passed += 1
                print(f"PASS  {name} {elapsed:.0f}s {reason}", flush=True)
            elif test["known"]:
                known += 1
                print(f"KNOWN {name} {elapsed:.0f}s {reason}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name} {elapsed:.0f}s {reason}", flush=True)
    if known:
        print(f"{known} known-issue runs failed, as listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
