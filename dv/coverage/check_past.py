#!/usr/bin/env python3
# Verilator 5.052 keeps one history register for $past, $stable or the antecedent of
# |=> when the expression names a signal declared in a generate block, and fills it from
# the first instance only. The other instances then check their own values against that
# history, which gives false failures and hides real ones. A history written once from
# an expression without a generate index, such as a checker port, is the same for every
# instance and is accepted.
import argparse
import collections
import glob
import os
import re
import sys

SITE = "Assertion failed in %m: 'assert' failed"
CONDITION = "if (VL_UNLIKELY("
MESSAGE = re.compile(r'VL_WRITEF_NX\("([^"]*)",\d+, *\'M\', *vlSymsp->name\(\), *"([^"]+)"')
HISTORY = re.compile(r'\b(\w+__DOT___Vpast_\d+_\d+)\b')
WRITE = re.compile(r'(?:vlSelfRef|vlSelf)(?:\.|->)(\w+__DOT___Vpast_\d+_\d+)(\[\w+\])?\s*=\s*([^;]*);')
WRITE_WIDE = re.compile(r'VL_ASSIGN_W\(\d+, *(?:vlSelfRef|vlSelf)(?:\.|->)(\w+__DOT___Vpast_\d+_\d+), *([^;]*)\);')
GENERATE_INDEX = "__BRA__"


def scan(folder):
    readers = collections.defaultdict(set)
    writes = collections.defaultdict(list)
    blocks = 0
    sites = 0
    for path in sorted(glob.glob(os.path.join(folder, "*.cpp"))):
        if path.endswith("__Slow.cpp"):
            continue
        text = open(path, errors="replace").read()
        sites += text.count(SITE)
        for chunk in text.split(CONDITION)[1:]:
            condition, _, action = chunk.partition("VL_WRITEF_NX(")
            match = MESSAGE.match("VL_WRITEF_NX(" + action[:2000])
            if not match or SITE not in match.group(1):
                continue
            blocks += 1
            for history in set(HISTORY.findall(condition)):
                readers[history].add(match.group(2).rsplit(".", 1)[0])
        for match in WRITE.finditer(text):
            history, element, value = match.groups()
            if element in (None, "[0U]"):
                writes[history].append(value)
        for match in WRITE_WIDE.finditer(text):
            writes[match.group(1)].append(match.group(2))
    return blocks, sites, readers, writes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="Verilator's -Mdir")
    args = parser.parse_args()
    if not glob.glob(os.path.join(args.folder, "*.cpp")):
        print(f"%Error: no verilated C++ in {args.folder}")
        return 1

    blocks, sites, readers, writes = scan(args.folder)
    if blocks != sites:
        print(f"%Error: only {blocks} of {sites} assertion failure sites read in {args.folder}")
        return 1
    shared = []
    for history, scopes in sorted(readers.items()):
        if len(scopes) < 2:
            continue
        values = writes.get(history, [])
        if not values:
            shared.append((history, scopes, "never written"))
        elif len(values) < len(scopes) and any(GENERATE_INDEX in value for value in values):
            shared.append((history, scopes, f"written from {len(values)} of {len(scopes)} instances"))

    print(f"history check: {blocks} assertion instances, {len(readers)} histories read, "
          f"{len(shared)} shared by instances")
    for history, scopes, why in shared:
        first = sorted(scopes)[0]
        print(f"%Error: {history} is {why} but read by {len(scopes)}, such as {first}")
    return 1 if shared else 0


if __name__ == "__main__":
    sys.exit(main())
