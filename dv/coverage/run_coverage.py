#!/usr/bin/env python3
import argparse
import csv
import fnmatch
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import read_list  # noqa: E402

CONFIG = os.path.join("dv", "coverage", "coverage.vlt")
EXCLUSIONS = os.path.join("dv", "coverage", "exclusions.csv")
DESIGN_LISTS = (os.path.join("rtl", "bd_l2.f"), os.path.join("rtl", "bd_l2_reduced.f"))
# the label of an excluded line, at its end: "// coverage: LABEL"
LABEL = re.compile(r"//\s*coverage:\s*(\S.*?)\s*$")
CHECK_PAST = os.path.join("dv", "coverage", "check_past.py")
BUILD_PREFIXES = ("+define+", "+incdir+", "+libext+")
VERILATOR_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--coverage-line", "--coverage-user", "--skip-identical",
                   "--top-module", "tb"]


def split_files(path):
    build, plusargs = [], []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line:
                continue
            if line.startswith("+") and not line.startswith(BUILD_PREFIXES):
                plusargs.extend(line.split())
            else:
                build.append(line)
    return build, plusargs


def source_size(lines):
    size = 0
    for line in lines:
        words = line.split()
        if words[0] == "-f":
            with open(os.path.join(ROOT, words[1])) as handle:
                size += source_size([item.split("//", 1)[0].strip() for item in handle
                                     if item.split("//", 1)[0].strip()])
        elif not words[0].startswith(("-", "+")):
            size += os.path.getsize(os.path.join(ROOT, words[0]))
    return size


def list_sources(path):
    sources = []
    with open(path) as handle:
        words = [word for line in handle for word in line.split("//", 1)[0].split()]
    for index, word in enumerate(words):
        if word in ("-f", "-F"):
            sources += list_sources(words[index + 1])
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] not in ("-f", "-F")):
            sources.append(os.path.normpath(word))
    return sources


def resolve_exclusions():
    """Finds the line of each exclusion of exclusions.csv by its label, and
    checks that the code on it matches the exclusion's pattern, that no label
    in rtl/ lacks an exclusion, and that no file rule of coverage.vlt names a
    file of the design. Returns the coverage_off lines and the errors."""
    rules, errors, named = [], [], set()
    with open(EXCLUSIONS) as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        path, label = row["file"], row["label"]
        named.add((path, label))
        if not os.path.exists(path):
            errors.append(f"{EXCLUSIONS}: {path} does not exist")
            continue
        with open(path) as handle:
            text = handle.read().splitlines()
        hits = [number for number, line in enumerate(text, 1)
                if (match := LABEL.search(line)) and match.group(1) == label]
        if len(hits) != 1:
            errors.append(f"{EXCLUSIONS}: the label '{label}' is on {len(hits)} lines of {path}, "
                          "not on one")
            continue
        code = text[hits[0] - 1].split("//", 1)[0].strip()
        if not re.search(row["pattern"], code):
            errors.append(f"{EXCLUSIONS}: {path}:{hits[0]}, labelled '{label}', holds '{code}', "
                          f"which does not match /{row['pattern']}/")
            continue
        print(f"excluded {path}:{hits[0]} ({label}): {code}")
        rules.append(f'coverage_off -file "*{path}" -lines {hits[0]}')
    for base, _, names in os.walk("rtl"):
        for name in sorted(names):
            path = os.path.join(base, name)
            with open(path, errors="replace") as handle:
                for number, line in enumerate(handle, 1):
                    match = LABEL.search(line)
                    if match and (path, match.group(1)) not in named:
                        errors.append(f"{path}:{number}: the label '{match.group(1)}' is in no "
                                      f"exclusion of {EXCLUSIONS}")
    design = sorted({source for path in DESIGN_LISTS for source in list_sources(path)})
    with open(CONFIG) as handle:
        for number, line in enumerate(handle, 1):
            words = shlex.split(line.split("//", 1)[0])
            if not words or words[0] != "coverage_off":
                continue
            if "-lines" in words or "-file" not in words:
                errors.append(f"{CONFIG}:{number}: a line exclusion belongs in {EXCLUSIONS}")
                continue
            pattern = words[words.index("-file") + 1]
            caught = [source for source in design if fnmatch.fnmatch(source, pattern)]
            if caught:
                errors.append(f"{CONFIG}:{number}: \"{pattern}\" leaves out design files: "
                              + " ".join(caught[:5]))
    return rules, errors


def write_config(path, rules):
    with open(CONFIG) as handle:
        text = handle.read()
    with open(path, "w") as handle:
        handle.write(text + f"\n// from {EXCLUSIONS}\n" + "".join(rule + "\n" for rule in rules))


def plan(tests):
    groups = {}
    runs = []
    for test in tests:
        if test["nocoverage"]:
            print(f"not in the coverage build: {test['name']} (doc/coverage.rst)")
            continue
        if test["fault"]:
            print(f"not in the coverage build: {test['name']} fault {test['fault']}, a planted fault")
            continue
        folder = os.path.join("dv", "tests", test["name"])
        files = os.path.join(folder, "files.f")
        if not os.path.exists(os.path.join(ROOT, files)):
            raise SystemExit(f"missing {files}")
        build, plusargs = split_files(files)
        cfiles = sorted(glob.glob(os.path.join(folder, "*.c"), root_dir=ROOT)) + test["cfiles"]
        build += ["+define+" + define for define in test["defines"]]
        key = (tuple(build), tuple(cfiles))
        group = groups.setdefault(key, {"build": build, "cfiles": cfiles, "tests": []})
        group["tests"].append(test["name"])
        group["size"] = source_size(build)
        for seed in test["seeds"]:
            runs.append({"test": test, "seed": seed, "group": group,
                         "plusargs": plusargs + test["plusargs"]})

    # a build shared by several tests is named after the file list it includes
    for group in groups.values():
        nested = [line.split()[1] for line in group["build"] if line.startswith("-f ")]
        if len(group["tests"]) > 1 and len(nested) == 1:
            group["name"] = os.path.basename(os.path.dirname(nested[0]))
        else:
            group["name"] = group["tests"][0]
    names = [group["name"] for group in groups.values()]
    if len(set(names)) != len(names):
        raise SystemExit("two builds would share a folder: " + " ".join(sorted(names)))
    return list(groups.values()), runs


def write_makefile(path, out, groups, runs, verilator, config):
    lines = [".DEFAULT_GOAL := all", ""]
    targets = []

    for group in groups:
        folder = os.path.join(out, group["name"])
        os.makedirs(os.path.join(folder, "runs"), exist_ok=True)
        with open(os.path.join(folder, "build.f"), "w") as handle:
            handle.write("\n".join(group["build"]) + "\n")
        command = [verilator] + VERILATOR_FLAGS + [config,
            "-Mdir", os.path.join(folder, "obj"), "-f", os.path.join(folder, "build.f")]
        command += group["cfiles"]
        check = [sys.executable, CHECK_PAST, os.path.join(folder, "obj")]
        verilate, compile = f"verilate-{group['name']}", f"compile-{group['name']}"
        lines += [
            f".PHONY: {verilate} {compile}",
            f"{verilate}:",
            f"\t@echo 'verilate {group['name']}'",
            f"\t@{shlex.join(command)} > {folder}/verilate.log 2>&1",
            f"\t@{shlex.join(check)} >> {folder}/verilate.log 2>&1",
            f"{compile}: {verilate}",
            f"\t@echo 'compile {group['name']}'",
            f"\t+@$(MAKE) -C {folder}/obj -f Vtb.mk OPT_FAST=-O1 Vtb > {folder}/compile.log 2>&1",
            ""]
        group["compile"] = compile
        binary = os.path.join(folder, "obj", "Vtb")
        group["binary"] = binary

    # the largest builds go first so that the unit tests fill the spare slots
    for run in sorted(runs, key=lambda item: -item["group"]["size"]):
        group = run["group"]
        stem = os.path.join(out, group["name"], "runs", f"{run['test']['name']}.{run['seed']}")
        run["log"], run["data"], run["status"] = stem + ".log", stem + ".dat", stem + ".rc"
        arguments = [f"+seed={run['seed']}", f"+verilator+seed+{run['seed']}"]
        if run["test"].get("randinit"):
            arguments.append("+verilator+rand+reset+2")
        arguments += run["plusargs"] + [f"+verilator+coverage+file+{run['data']}"]
        command = ["timeout", str(run["test"]["timeout"]), group["binary"]] + arguments
        lines += [
            f"{run['status']}: {group['compile']}",
            f"\t@echo 'run {run['test']['name']} seed {run['seed']}'",
            f"\t@rm -f {run['data']} {run['status']}",
            f"\t-@{shlex.join(command)} > {run['log']} 2>&1; echo $$? > {run['status']}",
            ""]
        targets.append(run["status"])

    lines.insert(0, "all: " + " ".join(targets))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def build_error(folder):
    for name in ("verilate.log", "compile.log"):
        log = os.path.join(folder, name)
        if not os.path.exists(log):
            continue
        text = open(log, errors="replace").read().splitlines()
        errors = [line for line in text if line.startswith("%Error") or " error: " in line]
        if errors:
            return f"{log}:\n    " + "\n    ".join(errors[:10])
    return f"no model was built, see {folder}"


def check_run(run):
    if not os.path.exists(run["status"]):
        return False, "did not run"
    code = open(run["status"]).read().strip()
    text = open(run["log"], errors="replace").read()
    if code == "124":
        return False, f"time-out after {run['test']['timeout']} s"
    if code != "0":
        return False, f"exit {code}"
    if "PASS" not in text:
        return False, "no PASS line"
    if "FAIL" in text:
        return False, "FAIL in log"
    if not os.path.exists(run["data"]):
        return False, "no coverage data written"
    return True, ""


def changed_sources(since):
    changed = []
    for folder in ("rtl", "dv"):
        for base, _, names in os.walk(folder):
            changed += [os.path.join(base, name) for name in names
                        if name.endswith((".sv", ".svh", ".v", ".c", ".h", ".f", ".vlt"))
                        and os.path.getmtime(os.path.join(base, name)) > since]
    return sorted(changed)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join("dv", "tests", "tests.txt"))
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", default=os.path.join("build", "coverage"))
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--exclusions-only", action="store_true",
                        help="only find and check the exclusions")
    args = parser.parse_args()
    os.chdir(ROOT)
    start = time.time()

    # an exclusion that has lost its line must not leave out another one
    rules, errors = resolve_exclusions()
    for error in errors:
        print("ERROR " + error)
    if errors or args.exclusions_only:
        stale = os.path.join(args.out, "merged.dat")
        if errors and os.path.exists(stale):
            os.remove(stale)
        return 1 if errors else 0

    for tool in (args.verilator, args.verilator_coverage, args.make, "timeout"):
        if not shutil.which(tool):
            raise SystemExit(f"{tool} is not installed")

    tests = read_list(args.list)
    if args.only:
        names = set(args.only.split(","))
        tests = [test for test in tests if test["name"] in names]
    if not tests:
        raise SystemExit("no tests selected")
    groups, runs = plan(tests)
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    config = os.path.join(args.out, "coverage.vlt")
    write_config(config, rules)
    makefile = os.path.join(args.out, "runs.mk")
    write_makefile(makefile, args.out, groups, runs, args.verilator, config)

    # results of an earlier call must not stand in for a build or run that fails now
    stale = [group["binary"] for group in groups]
    stale += [run[key] for run in runs for key in ("status", "data")]
    for path in stale:
        if os.path.exists(path):
            os.remove(path)
    print(f"{len(groups)} builds, {len(runs)} runs, {args.jobs} jobs", flush=True)

    # make keeps going past a failed build so that every other test still runs
    subprocess.run([args.make, "-k", "-j", str(args.jobs), "-f", makefile], env=dict(
        os.environ, MAKEFLAGS=""))

    failed = []
    for group in groups:
        if not os.path.exists(group["binary"]):
            failed.append(f"build {group['name']}: {build_error(os.path.dirname(os.path.dirname(group['binary'])))}")
    passed_data = []
    for run in runs:
        if not os.path.exists(run["group"]["binary"]):
            continue
        ok, reason = check_run(run)
        name = f"{run['test']['name']} seed {run['seed']}"
        if ok:
            passed_data.append(run["data"])
            print(f"PASS  {name}")
        elif run["test"]["known"]:
            print(f"KNOWN {name}: {reason} ({run['log']})")
        else:
            failed.append(f"{name}: {reason} ({run['log']})")
            print(f"FAIL  {name}: {reason} ({run['log']})")

    # coverage of failing runs is left out of the merge
    if passed_data:
        result = subprocess.run([args.verilator_coverage, "--write", merged] + passed_data)
        if result.returncode != 0 or not os.path.exists(merged):
            failed.append("merge of the coverage data failed")
    else:
        failed.append("no run passed, so there is no coverage data")

    # a model built from sources that were edited meanwhile can mix old and new files
    changed = changed_sources(start)
    if changed:
        failed.append("sources changed during the run: " + " ".join(changed))

    print(f"{len(passed_data)} runs merged into {merged} in {time.time() - start:.0f} s")
    for line in failed:
        print("ERROR " + line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
