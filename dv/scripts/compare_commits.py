#!/usr/bin/env python3
"""Compare two commit logs and report the first record that differs."""

import argparse
import re
import subprocess
import sys


def exit_address(elf):
    symbols = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True, capture_output=True, text=True)
    for line in symbols.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "fm_exit":
            return int(fields[0], 16)
    sys.exit(f"compare_commits: {elf} has no fm_exit symbol")


def load(path, stop_pc, drop_vector_stores):
    """Records up to the first one at stop_pc, and whether that point was reached."""
    records = []
    with open(path) as log:
        for line in log:
            line = line.strip()
            if not line:
                continue
            fields = line.split()
            pc = int(fields[2], 16)
            if stop_pc is not None and pc == stop_pc and "interrupt" not in fields:
                return records, True
            if drop_vector_stores:
                match = re.search(r"\(0x([0-9a-f]{8})\)", line)
                if match and int(match.group(1), 16) & 0x7F == 0x27:
                    line = re.sub(r" mem 0x[0-9a-f]+ 0x[0-9a-f]+", "", line)
            records.append(line)
    return records, stop_pc is None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("expected", help="reference commit log")
    parser.add_argument("actual", help="commit log under test")
    parser.add_argument("--elf", help="program; records from its fm_exit routine on are not compared")
    parser.add_argument("--stop-pc", type=lambda text: int(text, 0), help="compare only up to this pc")
    parser.add_argument("--no-vector-stores", action="store_true",
                        help="ignore store data of vector stores (QEMU logs do not show it)")
    parser.add_argument("--context", type=int, default=3, help="records shown before a difference")
    args = parser.parse_args()

    stop_pc = args.stop_pc
    if args.elf:
        stop_pc = exit_address(args.elf)
    expected, expected_done = load(args.expected, stop_pc, args.no_vector_stores)
    actual, actual_done = load(args.actual, stop_pc, args.no_vector_stores)

    for index, (want, got) in enumerate(zip(expected, actual)):
        if want != got:
            print(f"compare_commits: first difference at record {index}")
            for before in range(max(0, index - args.context), index):
                print(f"   {before}: {expected[before]}")
            print(f"  expected: {want}")
            print(f"  actual:   {got}")
            return 1
    if len(expected) != len(actual):
        index = min(len(expected), len(actual))
        print(f"compare_commits: logs differ in length at record {index} "
              f"({len(expected)} expected, {len(actual)} actual)")
        longer = expected if len(expected) > index else actual
        print(f"  next record: {longer[index]}")
        return 1
    if not (expected_done and actual_done):
        print("compare_commits: a log ends before the exit routine")
        return 1
    print(f"compare_commits: {len(expected)} records match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
