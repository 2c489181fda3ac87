#!/usr/bin/env python3
"""Merges the per-instance modules of an RTLIL design that are identical up to auto-generated names."""

import argparse
import hashlib
import re
import sys

# Auto-generated identifiers carry a number after a dollar sign
AUTO_NUMBER = re.compile(r"\$(\d+)")


def parse(lines):
    """Splits the design into a header and modules, each with its leading attributes."""
    header, modules, order = [], {}, []
    pending = []
    name, body = None, None
    for line in lines:
        if name is None:
            if line.startswith("attribute "):
                pending.append(line)
            elif line.startswith("module "):
                name = line.split()[1]
                body = pending + [line]
                pending = []
            elif line.startswith("autoidx ") or line.startswith("#") or not line.strip():
                header.append(line)
            else:
                sys.exit(f"elab_dedup: unexpected line outside a module: {line.rstrip()}")
        else:
            body.append(line)
            if line.rstrip() == "end":
                modules[name] = body
                order.append(name)
                name, body = None, None
    if name is not None or pending:
        sys.exit("elab_dedup: the design ends inside a module")
    return header, modules, order


def children(body, modules):
    found = []
    for line in body:
        stripped = line.lstrip()
        if stripped.startswith("cell "):
            kind = stripped.split()[1]
            if kind in modules:
                found.append(kind)
    return found


def retyped(line, canonical):
    """The line with a cell's submodule type replaced by the first module of its class."""
    stripped = line.lstrip()
    if stripped.startswith("cell "):
        fields = stripped.split()
        if fields[1] in canonical and canonical[fields[1]] != fields[1]:
            fields[1] = canonical[fields[1]]
            return line[:len(line) - len(stripped)] + " ".join(fields) + "\n"
    return line


def normalized(body, name, canonical):
    """The module text with its own name, its submodule types and its auto numbers replaced."""
    numbers = {}

    def renumber(match):
        return "$" + str(numbers.setdefault(match.group(1), len(numbers)))

    text = []
    for line in body:
        if line.lstrip().startswith("module "):
            line = "module <self>\n"
        else:
            line = retyped(line, canonical)
        text.append(AUTO_NUMBER.sub(renumber, line))
    return "".join(text)


def classes(modules, order):
    """Maps every module to the first module of its class of equal netlists."""
    # Children before parents, so that a parent compares its children by class
    visited, postorder = set(), []
    for root in order:
        stack = [(root, False)]
        while stack:
            name, expanded = stack.pop()
            if expanded:
                postorder.append(name)
                continue
            if name in visited:
                continue
            visited.add(name)
            stack.append((name, True))
            stack.extend((child, False) for child in children(modules[name], modules) if child not in visited)

    canonical, first_of_class = {}, {}
    for name in postorder:
        # A black box (a library cell or a macro) is known only by its name
        if any(line.strip() == "attribute \\blackbox 1" for line in modules[name]):
            canonical[name] = name
            continue
        digest = hashlib.sha256(normalized(modules[name], name, canonical).encode()).hexdigest()
        canonical[name] = first_of_class.setdefault(digest, name)
    return canonical


def write_merged(handle, header, modules, order, canonical):
    """Writes the first module of each class, with submodule types pointing at first modules."""
    handle.writelines(header)
    for name in order:
        if canonical[name] != name:
            continue
        handle.writelines(retyped(line, canonical) for line in modules[name])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("input")
    parser.add_argument("output")
    args = parser.parse_args()

    with open(args.input) as handle:
        header, modules, order = parse(handle)
    canonical = classes(modules, order)
    with open(args.output, "w") as handle:
        write_merged(handle, header, modules, order, canonical)
    kept = sum(1 for name in order if canonical[name] == name)
    print(f"elab_dedup: {len(order)} modules, {kept} distinct")


if __name__ == "__main__":
    main()
