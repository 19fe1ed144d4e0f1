#!/usr/bin/env python3
"""Fail on flops without reset in a synthesized netlist unless their array is allowlisted."""

import re
import sys
from collections import Counter
from pathlib import Path

# Yosys names each mapped flop after its RTL signal and its generic cell type
MODULE = re.compile(r"^module\s+\\?([^\s$(]+)")
CELL = re.compile(r"^\s+(?:ASYNC_)?DFF\w*_ASAP7_\w+\s+(\S+)")
NAME = re.compile(r"^\\?(.+?)\$_(S?DFF[A-Z]*_[A-Z0-9]+)_$")
UNRESET = {"DFF_P", "DFF_N", "DFFE_PP", "DFFE_PN", "DFFE_NP", "DFFE_NN"}


def read_allowlist(path):
    allowed = {}
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            errors.append(f"RESET {path}:{number} names {fields[0]} without a reason")
            continue
        allowed[fields[0]] = fields[1]
    return allowed, errors


def main():
    if len(sys.argv) != 3:
        print("usage: reset_check.py NETLIST ALLOWLIST")
        return 1
    netlist, allowlist = Path(sys.argv[1]), Path(sys.argv[2])
    for path in (netlist, allowlist):
        if not path.is_file() or path.stat().st_size == 0:
            print(f"RESET {path} is missing or empty")
            return 1

    allowed, errors = read_allowlist(allowlist)

    # Count bits per array, and flops whose name no longer tells their kind
    unreset = Counter()
    unnamed = Counter()
    flops = 0
    module = ""
    with netlist.open() as text:
        for line in text:
            start = MODULE.match(line)
            if start:
                module = start.group(1)
            cell = CELL.match(line)
            if not cell:
                continue
            flops += 1
            name = NAME.match(cell.group(1))
            if not name:
                unnamed[module] += 1
            elif name.group(2) in UNRESET:
                unreset[re.sub(r"\[[0-9]+\]", "", name.group(1))] += 1
    if flops == 0:
        print(f"RESET no flops found in {netlist}")
        return 1

    # A flop without an RTL name cannot be checked, so it counts as an error
    for name, bits in sorted(unnamed.items()):
        errors.append(f"RESET module {name} has {bits} flops without an RTL name")

    for name, bits in sorted(unreset.items()):
        if name not in allowed:
            errors.append(f"RESET {name} has {bits} flops without reset and is not in {allowlist}")
    for name in sorted(set(allowed) - set(unreset)):
        print(f"RESET note: {name} is allowlisted but has no flop without reset here")

    for error in errors:
        print(error)
    total = sum(unreset.values())
    print(f"RESET {flops} flops, {total} without reset in {len(unreset)} arrays, "
          f"{len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
