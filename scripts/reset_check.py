#!/usr/bin/env python3
"""Fail on flops without reset in a synthesized netlist unless their array is allowlisted."""

import argparse
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

import copy_proof

# Yosys names each mapped flop after its RTL signal and its generic cell type
MODULE = re.compile(r"^module\s+\\?([^\s(]+)\s*\(")
FLOP_TYPE = re.compile(r"^(?:ASYNC_)?DFF\w*_ASAP7_\w+$")
NAME = re.compile(r"^(.+?)\$_(S?DFF[A-Z]*_[A-Z0-9]+)_$")
UNRESET = {"DFF_P", "DFF_N", "DFFE_PP", "DFFE_PN", "DFFE_NP", "DFFE_NN"}


def strip_indices(name):
    return re.sub(r"\[[0-9]+\]", "", name)


def read_allowlist(path):
    """Entries are a module, an array's path inside it and the reason."""
    allowed = {}
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            errors.append(f"RESET {path}:{number} needs a module, an array and a reason")
            continue
        allowed[(fields[0], fields[1])] = fields[2]
    return allowed, errors


def read_rtl_instances(rtlil, top):
    """Path and module of every RTL instance under top, from the elaborated design.

    The slang front end names each module after its first instance (kt_inv$kt_top.u_inv), so
    the module is the part before the dollar sign.
    """
    children = defaultdict(list)
    module = None
    with rtlil.open() as text:
        for line in text:
            if line.startswith("module "):
                module = line.split()[1].lstrip("\\")
            elif module and line.startswith("  cell "):
                fields = line.split()
                children[module].append((fields[1].lstrip("\\"), fields[2].lstrip("\\")))
    if top not in children:
        raise ValueError(f"module {top} is not in {rtlil}")
    instances = []
    stack = [("", top)]
    while stack:
        path, module = stack.pop()
        instances.append((path, module.split("$")[0]))
        for kind, name in children[module]:
            if kind in children:
                stack.append((f"{path}.{name}" if path else name, kind))
    return instances


def read_netlist(netlist):
    """Flops of every netlist module and the module instances inside it."""
    modules = {}
    name = None
    lines = []
    with netlist.open() as text:
        for line in text:
            start = MODULE.match(line)
            if start:
                name = start.group(1)
                lines = []
            elif name is not None and line.startswith("endmodule"):
                modules[name] = copy_proof.parse_module(lines, with_pins=FLOP_TYPE.match)
                name = None
            elif name is not None:
                lines.append(line)
    for name, cells in modules.items():
        modules[name] = {
            "flops": [cell for cell in cells if FLOP_TYPE.match(cell["type"])],
            "children": [(cell["type"], cell["name"]) for cell in cells if cell["type"] in modules],
        }
    return modules


def prove_copies(args, modules, unnamed):
    count = sum(len(cells) for cells in unnamed.values())
    if args.libs is None or not args.libs.is_file():
        return [f"RESET {count} flops without an RTL name, and no liberty files to prove them"]
    lib_files = [Path(name) for name in args.libs.read_text().split()]
    missing = [str(path) for path in lib_files if not path.is_file()]
    if not lib_files or missing:
        return [f"RESET liberty files missing for the copy proof: {missing or args.libs}"]
    gates, flops = copy_proof.read_cells(lib_files)

    lines = defaultdict(list)
    module = None
    with args.netlist.open() as text:
        for line in text:
            start = MODULE.match(line)
            if start:
                module = start.group(1) if start.group(1) in unnamed else None
            if module:
                lines[module].append(line.rstrip("\n"))
                if line.startswith("endmodule"):
                    module = None

    errors = []
    with args.proof_log.open("w") as log:
        for name, cells in sorted(unnamed.items()):
            print(f"RESET module {name} has {len(cells)} flops without an RTL name")
            named = []
            for flop in modules[name]["flops"]:
                rtl_name = NAME.match(flop["name"])
                if rtl_name and rtl_name.group(2) not in UNRESET:
                    named.append(flop["name"])
            errors += copy_proof.prove_module(name, lines[name], [cell["name"] for cell in cells],
                                              named, lib_files, gates, flops, set(modules), log)
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("rtlil", type=Path, help="the elaborated design that Yosys started from")
    parser.add_argument("top")
    parser.add_argument("allowlist", type=Path)
    parser.add_argument("--libs", type=Path, help="file that lists the liberty files")
    parser.add_argument("--proof-log", type=Path, default=Path("reset_copies.log"))
    args = parser.parse_args()
    for path in (args.netlist, args.rtlil, args.allowlist):
        if not path.is_file() or path.stat().st_size == 0:
            print(f"RESET {path} is missing or empty")
            return 1

    allowed, errors = read_allowlist(args.allowlist)
    try:
        instances = read_rtl_instances(args.rtlil, args.top)
    except ValueError as error:
        print(f"RESET {error}")
        return 1
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        print(f"RESET module {args.top} is not in {args.netlist}")
        return 1

    # An entry allows its array in every instance of its module in this design
    present = {module for _, module in instances}
    arrays = {}
    for path, module in instances:
        for (entry_module, array), _ in allowed.items():
            if entry_module == module:
                full = strip_indices(f"{path}.{array}" if path else array)
                arrays[full] = (entry_module, array)

    # Bits per array by its path from the top, and flops whose name no longer tells their kind
    unreset = Counter()
    unnamed = defaultdict(list)
    flops = 0
    stack = [("", args.top)]
    while stack:
        path, name = stack.pop()
        module = modules[name]
        for kind, instance in module["children"]:
            stack.append((f"{path}.{instance}" if path else instance, kind))
        for flop in module["flops"]:
            flops += 1
            rtl_name = NAME.match(flop["name"])
            if not rtl_name:
                unnamed[name].append(flop)
            elif rtl_name.group(2) in UNRESET:
                full = rtl_name.group(1)
                unreset[strip_indices(f"{path}.{full}" if path else full)] += 1
    if flops == 0:
        print(f"RESET no flops found in {args.netlist}")
        return 1

    # A flop without an RTL name passes only when it is proved to copy a named reset flop
    if unnamed:
        errors += prove_copies(args, modules, unnamed)
    else:
        args.proof_log.write_text("No flop without an RTL name, so nothing to prove.\n")

    for name, bits in sorted(unreset.items()):
        if name not in arrays:
            errors.append(f"RESET {name} has {bits} flops without reset and is not in "
                          f"{args.allowlist}")
    used = {arrays[name] for name in unreset if name in arrays}
    for entry in sorted(set(allowed) - used):
        if entry[0] in present:
            print(f"RESET note: {' '.join(entry)} is allowlisted but has no flop without reset here")
    absent = sum(1 for entry in allowed if entry[0] not in present)

    for error in errors:
        print(error)
    total = sum(unreset.values())
    print(f"RESET {flops} flops, {total} without reset in {len(unreset)} arrays, "
          f"{len(allowed) - absent} of {len(allowed)} entries apply to {args.top}, "
          f"{len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
