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

import elab_dedup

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


def yosys(commands, log):
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as handle:
        subprocess.run(["yosys", "-q", "-p", commands], check=True, env=env, stdout=handle,
                       stderr=subprocess.STDOUT)


def is_gate(kind):
    return kind == "fm_clock_gate" or kind.startswith("fm_clock_gate$")


def run_yosys(file_list, build, script, work):
    """Elaborates one cluster and returns its netlist and the names of the black boxes."""
    params = " ".join(f"-G {name}={value}" for name, value in BUILDS[build].items())
    elaborated = os.path.join(work, f"{build}_elaborated.il")
    # The RAM wrappers pick their macros as in synthesis, and the macro models
    # become black boxes, so only our own flops are counted
    yosys(f"read_slang -D FM_ASAP7_MACROS --keep-hierarchy -F {file_list} {MACRO_MODELS} "
          f"--top fm_cluster {params}; blackbox fm_fakeram_1rw* fake*; hierarchy -top fm_cluster; "
          f"proc; opt_clean; write_rtlil {elaborated}", os.path.join(work, f"{build}_elaborate.log"))

    # Instances with equal netlists share the first module of their class
    with open(elaborated) as handle:
        header, modules, order = elab_dedup.parse(handle)
    canonical = elab_dedup.classes(modules, order)
    shared = os.path.join(work, f"{build}_shared.il")
    with open(shared, "w") as handle:
        elab_dedup.write_merged(handle, header, modules, order, canonical)
    blackboxes = {name[1:] for name in order if canonical[name] == name
                  and any(line.strip() == "attribute \\blackbox 1" for line in modules[name])}

    netlist = os.path.join(work, f"{build}.json")
    yosys(f"read_rtlil {shared}; script {script}; write_json {netlist}",
          os.path.join(work, f"{build}_count.log"))
    with open(netlist) as handle:
        design = json.load(handle)["modules"]
    return design, blackboxes


def parameter(cell, name):
    value = cell["parameters"][name]
    return int(value, 2) if isinstance(value, str) else int(value)


class Module:
    """The cells of one module class, with the driver of every net bit."""

    def __init__(self, netlist, blackboxes):
        self.ports = {port: info["bits"] for port, info in netlist["ports"].items()}
        self.outputs = [bit for port, info in netlist["ports"].items()
                        if info["direction"] != "input" for bit in info["bits"]]
        self.drivers = {}
        for port, info in netlist["ports"].items():
            if info["direction"] == "input":
                for index, bit in enumerate(info["bits"]):
                    self.drivers[bit] = ("input", port, index)

        # Cells as name, kind, input bits and counted bits. Memories are
        # split into their read ports, which the write ports serve.
        self.cells = []
        self.memories = {}
        self.children = {}
        self.gates = {}
        for cell_name, cell in netlist["cells"].items():
            kind = cell["type"]
            connections = cell["connections"]
            directions = cell.get("port_directions")
            if directions is None or set(directions) != set(connections):
                sys.exit(f"gating_bits: no port directions on {cell_name} ({kind})")
            outputs = [port for port in connections if directions[port] != "input"]
            if kind == "$mem_v2":
                self.add_memory(cell_name, cell)
                continue
            if not kind.startswith("$") and not is_gate(kind) and kind not in blackboxes:
                self.children[cell_name] = (kind, connections)
                for port in outputs:
                    for index, bit in enumerate(connections[port]):
                        self.drivers[bit] = ("child", cell_name, port, index)
                continue
            if is_gate(kind):
                self.gates[cell_name] = (len(self.cells), connections["i_clk"][0])
            counted = []
            if re.match(r"^\$_?.*dff", kind):
                counted = [(connections["CLK"][0], parameter(cell, "WIDTH"))]
            inputs = [bit for port in connections if directions[port] == "input"
                      for bit in connections[port]]
            index = len(self.cells)
            self.cells.append((cell_name, kind, inputs, counted, None))
            for port in outputs:
                for bit in connections[port]:
                    self.drivers[bit] = ("cell", index)

    def add_memory(self, cell_name, cell):
        connections = cell["connections"]
        width = parameter(cell, "WIDTH")
        address = parameter(cell, "ABITS")
        # An array without write ports is a constant table, not storage
        writes = []
        storage = []
        if parameter(cell, "WR_PORTS") > 0:
            writes = [bit for port in ("WR_CLK", "WR_EN", "WR_ADDR", "WR_DATA")
                      for bit in connections[port]]
            storage = [(connections["WR_CLK"][0], width * parameter(cell, "SIZE"))]
        self.memories[cell_name] = (writes, storage)
        clocked = parameter(cell, "RD_CLK_ENABLE")
        for port in range(parameter(cell, "RD_PORTS")):
            inputs = (connections["RD_ADDR"][port * address:(port + 1) * address]
                      + [connections[name][port] for name in ("RD_CLK", "RD_EN", "RD_ARST", "RD_SRST")])
            counted = [(connections["RD_CLK"][port], width)] if clocked >> port & 1 else []
            index = len(self.cells)
            self.cells.append((cell_name, "$mem_v2", inputs, counted, cell_name))
            for bit in connections["RD_DATA"][port * width:(port + 1) * width]:
                self.drivers[bit] = ("cell", index)


class Instance:
    def __init__(self, module, path, parent, connections):
        self.module = module
        self.path = path
        self.parent = parent
        self.connections = connections
        self.children = {}
        self.live_bits = set()
        self.live_cells = set()
        self.live_memories = set()
        self.clocks = {}

    def name(self, cell_name):
        return f"{self.path}.{cell_name}" if self.path else cell_name


def count_domains(design, blackboxes):
    modules = {}

    def module(name):
        if name not in modules:
            modules[name] = Module(design[name], blackboxes)
        return modules[name]

    root = Instance(module("fm_cluster"), "", None, {})
    instances = [root]
    for instance in instances:
        for cell_name, (kind, connections) in instance.module.children.items():
            if kind not in design:
                sys.exit(f"gating_bits: {instance.name(cell_name)} ({kind}) has no netlist")
            child = Instance(module(kind), instance.name(cell_name), instance, connections)
            instance.children[cell_name] = child
            instances.append(child)

    # Only logic that reaches an output of the cluster counts, as after
    # flattening and clean-up: ports a parent leaves open do not keep the
    # flops behind them
    pending = [(root, bit) for bit in root.module.outputs]
    while pending:
        instance, bit = pending.pop()
        if isinstance(bit, str) or bit in instance.live_bits:
            continue
        instance.live_bits.add(bit)
        driver = instance.module.drivers.get(bit)
        if driver is None:
            continue
        if driver[0] == "input":
            if instance.parent is not None:
                pending.append((instance.parent, instance.connections[driver[1]][driver[2]]))
        elif driver[0] == "child":
            child = instance.children[driver[1]]
            pending.append((child, child.module.ports[driver[2]][driver[3]]))
        elif driver[1] not in instance.live_cells:
            instance.live_cells.add(driver[1])
            _, _, inputs, _, memory = instance.module.cells[driver[1]]
            pending += [(instance, input_bit) for input_bit in inputs]
            if memory is not None and memory not in instance.live_memories:
                instance.live_memories.add(memory)
                pending += [(instance, input_bit) for input_bit in instance.module.memories[memory][0]]

    def domain(instance, bit):
        """The domain of a clock net: i_clk or the path of the gate that drives it."""
        if bit not in instance.clocks:
            instance.clocks[bit] = None
            local = instance.module
            driver = local.drivers.get(bit)
            found = None
            if driver is None:
                pass
            elif driver[0] == "cell":
                cell_name, kind = local.cells[driver[1]][:2]
                if is_gate(kind):
                    found = instance.name(cell_name)
            elif driver[0] == "child":
                child = instance.children[driver[1]]
                found = domain(child, child.module.ports[driver[2]][driver[3]])
            elif instance.parent is not None:
                found = domain(instance.parent, instance.connections[driver[1]][driver[2]])
            elif driver[1] == ROOT_DOMAIN:
                found = ROOT_DOMAIN
            instance.clocks[bit] = found
        return instance.clocks[bit]

    bits = {ROOT_DOMAIN: 0}
    parents = {}
    unknown = []
    for instance in instances:
        for cell_name, (index, clock) in instance.module.gates.items():
            if index in instance.live_cells:
                bits[instance.name(cell_name)] = 0
                parents[instance.name(cell_name)] = domain(instance, clock)
    for instance in instances:
        counted = []
        for index in sorted(instance.live_cells):
            cell_name, _, _, flops, _ = instance.module.cells[index]
            counted += [(clock, count, cell_name) for clock, count in flops]
        for cell_name in sorted(instance.live_memories):
            counted += [(clock, count, cell_name)
                        for clock, count in instance.module.memories[cell_name][1]]
        for clock, count, cell_name in counted:
            found = domain(instance, clock)
            if found is None:
                unknown.append(instance.name(cell_name))
            else:
                bits[found] += count

    if unknown:
        sys.exit("gating_bits: flops on an unknown clock: " + ", ".join(sorted(set(unknown))[:10]))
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
            bits, parents, unassigned = count_domains(*run_yosys(args.file_list, build, args.script, work))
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
