#!/usr/bin/env python3
"""Gives the modules of a hierarchical netlist their plain RTL names."""

import argparse
import re
import sys

# The flow names each uniquified module after its RTL module and the first
# instance it was made for, as an escaped identifier such as
# \fm_vpipe$fm_top.g_cluster[1].u_cluster.g_core[1].u_vector.u_mul
ESCAPED = re.compile(r"\\([A-Za-z_][A-Za-z0-9_]*)\$([^\s]+)")


def plain_names(escaped):
    by_module = {}
    for module, path in escaped:
        by_module.setdefault(module, []).append(path)
    names = {}
    for module, paths in by_module.items():
        if len(paths) == 1:
            names[(module, paths[0])] = module
            continue
        # Variants of one RTL module take the instance name that tells them apart
        depth = 1
        while True:
            tails = ["_".join(path.split(".")[-depth:]) for path in paths]
            if len(set(tails)) == len(tails) or depth > 16:
                break
            depth += 1
        for path, tail in zip(paths, tails):
            names[(module, path)] = module + "_" + re.sub(r"[^A-Za-z0-9_]", "_", tail).strip("_")
    taken = {}
    for key, name in names.items():
        if name in taken:
            sys.exit(f"module_names: {name} would name both {taken[name]} and {key}")
        taken[name] = key
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--list", help="file for the old and new name of every renamed module")
    args = parser.parse_args()

    declared = []
    with open(args.netlist) as netlist:
        for line in netlist:
            if line.startswith("module \\"):
                match = ESCAPED.match(line, len("module "))
                if match:
                    declared.append((match.group(1), match.group(2)))
    names = plain_names(declared)

    def replace(match):
        return names.get((match.group(1), match.group(2)), match.group(0))

    with open(args.netlist) as netlist, open(args.output, "w") as output:
        for line in netlist:
            if "$" in line:
                line = ESCAPED.sub(replace, line)
            output.write(line)

    if args.list:
        with open(args.list, "w") as listing:
            for (module, path), name in sorted(names.items(), key=lambda item: item[1]):
                listing.write(f"{name} {module}${path}\n")


if __name__ == "__main__":
    main()
