#!/usr/bin/env python3
"""Counts the flop bits of one cluster on each clock domain and writes the table."""

import argparse
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile

BUILDS = {
    "large": {"CLUSTERS": 4, "CORES": 4, "LANES": 4, "BANKS": 32, "BANK_WORDS": 1024,
              "L2_BYTES": 512 * 1024, "MESH_X": 2},
    "small": {"CLUSTERS": 2, "CORES": 2, "LANES": 2, "BANKS": 16, "BANK_WORDS": 512,
              "L2_BYTES": 128 * 1024, "MESH_X": 2},
}

ROOT_DOMAIN = "i_clk"
MACRO_MODELS = "syn/gls/fm_macro_models.sv"
# File lists outside the cluster, which do not change its flops
OUTSIDE_CLUSTER = ("mesh/mesh.f", "memtile/memtile.f", "top/top.f")
HASH_PREFIX = "# source-sha256: "


def cluster_sources(file_list):
    """The RTL files that fm_cluster elaborates from, in file-list order."""
    base = os.path.dirname(file_list)
    sources = []
    with open(file_list) as handle:
        for line in handle:
            entry = line.strip()
            if not entry or entry.startswith("//"):
                continue
            if entry.startswith("-F "):
                nested = entry[3:].strip()
                if nested in OUTSIDE_CLUSTER:
                    continue
                sources += cluster_sources(os.path.join(base, nested))
            else:
                sources.append(os.path.normpath(os.path.join(base, entry)))
    return sources


def source_hash(file_list):
    digest = hashlib.sha256()
    for path in cluster_sources(file_list) + [MACRO_MODELS]:
        digest.update(path.encode() + b"\0")
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def check(table_path, file_list):
    """Fails when the table was generated from other RTL than the files here."""
    expected = source_hash(file_list)
    with open(table_path) as table:
        for line in table:
            if line.startswith(HASH_PREFIX):
                found = line[len(HASH_PREFIX):].strip()
                if found != expected:
                    sys.exit(f"gating_bits: {table_path} was generated from other RTL; rerun make gating-bits")
                print(f"gating_bits: {table_path} matches the cluster RTL")
                return
    sys.exit(f"gating_bits: {table_path} has no source hash")


def run_yosys(file_list, build, script, work):
    netlist = os.path.join(work, f"{build}.json")
    params = " ".join(f"-G {name}={value}" for name, value in BUILDS[build].items())
    # The RAM wrappers pick their macros as in synthesis, and the script turns
    # the macro models into black boxes, so only our own flops are counted
    commands = (f"read_slang -D FM_ASAP7_MACROS --keep-hierarchy -F {file_list} {MACRO_MODELS} "
                f"--top fm_cluster {params}; script {script}; write_json {netlist}")
    env = dict(os.environ, TMPDIR="/tmp")
    subprocess.run(["yosys", "-q", "-p", commands], check=True, env=env)
    with open(netlist) as handle:
        return json.load(handle)


def parameter(cell, name):
    value = cell["parameters"][name]
    return int(value, 2) if isinstance(value, str) else int(value)


def count_domains(netlist):
    module = netlist["modules"]["fm_cluster"]
    clock_bits = module["ports"][ROOT_DOMAIN]["bits"]
    drivers = {clock_bits[0]: ROOT_DOMAIN}
    gates = {}

    # Every gate output is a clock domain, parented by the domain on its input
    for name, cell in module["cells"].items():
        if cell["type"].startswith("fm_clock_gate"):
            drivers[cell["connections"]["o_clk"][0]] = name
            gates[name] = cell["connections"]["i_clk"][0]

    bits = {domain: 0 for domain in drivers.values()}
    unknown = []

    def add(clock, count, cell_name):
        domain = drivers.get(clock)
        if domain is None:
            unknown.append(cell_name)
        else:
            bits[domain] += count

    for name, cell in module["cells"].items():
        kind = cell["type"]
        if kind == "$mem_v2":
            # An array without write ports is a constant table, not storage
            width = parameter(cell, "WIDTH")
            if parameter(cell, "WR_PORTS") > 0:
                add(cell["connections"]["WR_CLK"][0], width * parameter(cell, "SIZE"), name)
            read_ports = parameter(cell, "RD_PORTS")
            clocked = parameter(cell, "RD_CLK_ENABLE")
            for port in range(read_ports):
                if clocked >> port & 1:
                    add(cell["connections"]["RD_CLK"][port], width, name)
        elif re.match(r"^\$_?.*dff", kind):
            add(cell["connections"]["CLK"][0], parameter(cell, "WIDTH"), name)

    if unknown:
        sys.exit("gating_bits: flops on an unknown clock: " + ", ".join(sorted(unknown)[:10]))

    parents = {name: drivers.get(clock) for name, clock in gates.items()}
    if None in parents.values():
        sys.exit("gating_bits: a clock gate is driven by an unknown clock")
    return bits, parents, len(unknown)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--file-list", default="rtl/fm.f")
    parser.add_argument("--script", default=os.path.join(os.path.dirname(__file__), "gating_bits.ys"))
    parser.add_argument("--builds", nargs="+", default=sorted(BUILDS))
    parser.add_argument("--work", default=None, help="keeps the netlists here")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--check", action="store_true", help="only compare the table's source hash")
    args = parser.parse_args()

    if args.check:
        check(args.output, args.file_list)
        return

    rows = []
    with tempfile.TemporaryDirectory() as scratch:
        work = args.work or scratch
        os.makedirs(work, exist_ok=True)
        for build in args.builds:
            bits, parents, unassigned = count_domains(run_yosys(args.file_list, build, args.script, work))
            for domain in sorted(bits, key=lambda name: (name != ROOT_DOMAIN, name)):
                rows.append((build, domain, parents.get(domain, "-"), bits[domain]))
            rows.append((build, "unassigned", "-", unassigned))

    with open(args.output, "w") as table:
        table.write("# Generated by syn/gating_bits.py (make gating-bits) from rtl/fm.f, do not edit.\n")
        table.write("# Flop bits of one fm_cluster per clock domain: i_clk is always on, every other\n")
        table.write("# domain is the output of the named clock gate.\n")
        table.write(HASH_PREFIX + source_hash(args.file_list) + "\n")
        table.write("build\tdomain\tparent\tbits\n")
        for row in rows:
            table.write("\t".join(str(field) for field in row) + "\n")


if __name__ == "__main__":
    main()
