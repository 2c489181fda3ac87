#!/usr/bin/env python3
"""Run test programs on the scalar-core testbench and compare with QEMU.

Every program runs on each seed. A program passes when the testbench ends
with PASS on every seed and, for programs tagged ``qemu=compare``, the commit
log of the first seed matches QEMU's up to fm_exit. Tags are read from the
program's first lines, as for the reference model, plus ``core-args=...``
for testbench plusargs (comma separated) and ``qemu-map=from:to:size,...``
for windows that the QEMU build of a program keeps at another address.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

SCRIPTS = pathlib.Path(__file__).resolve().parents[2] / "scripts"
QEMU = "qemu-system-riscv32"
sys.path.insert(0, str(SCRIPTS))
from run_refmodel_tests import QEMU_CPU  # noqa: E402
SIM_TIMEOUT = 120
QEMU_TIMEOUT = 120


def read_tags(source):
    tags = {"qemu": "none", "core-args": "", "irq": "", "error": "", "qemu-map": ""}
    with open(source) as text:
        for line in text.readlines()[:5]:
            match = re.search(r"fm-test:(.*)$", line)
            if match:
                for token in match.group(1).split():
                    key, _, value = token.partition("=")
                    tags[key] = value
    return tags


def make_image(elf, image):
    binary = image.with_suffix(".bin")
    subprocess.run(["riscv64-unknown-elf-objcopy", "-O", "binary", "--only-section=.text*",
                    "--only-section=.rodata*", "--only-section=.data*", str(elf), str(binary)], check=True)
    data = binary.read_bytes()
    data += bytes((-len(data)) % 4)
    with open(image, "w") as out:
        for offset in range(0, len(data), 4):
            out.write(f"{int.from_bytes(data[offset:offset + 4], 'little'):08x}\n")


def map_windows(path, windows):
    """Show addresses and register values in the QEMU stand-in windows at their real place."""
    def replace(match):
        value = int(match.group(2), 16)
        for source, target, size in windows:
            if source <= value < source + size:
                value = value - source + target
                break
        return f"{match.group(1)}0x{value:08x}"

    pattern = re.compile(r"((?:^| )(?:x\d+|mem) )0x([0-9a-f]{8})")
    lines = [pattern.sub(replace, line) for line in path.read_text().splitlines()]
    path.write_text("\n".join(lines) + "\n")


def drop_vector_registers(path):
    """Leave vector register writes out of QEMU's log, since the testbench's vector stub has none."""
    lines = [re.sub(r" v\d+ 0x[0-9a-f]+", "", line) for line in path.read_text().splitlines()]
    path.write_text("\n".join(lines) + "\n")


def run(command, log_path, timeout):
    with open(log_path, "w") as log:
        try:
            return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def run_case(case, args):
    source, name = case
    tags = read_tags(source)
    work = pathlib.Path(args.work) / name
    work.mkdir(parents=True, exist_ok=True)
    elf = pathlib.Path(args.sw) / f"{name}.elf"
    if not elf.exists():
        return name, [f"{elf} was not built"]
    failures = []
    image = work / "image.hex"
    make_image(elf, image)
    extra = [f"+{arg}" for arg in tags["core-args"].split(",") if arg]
    if tags["error"]:
        base, size = tags["error"].split(":")
        extra += [f"+error_base={int(base, 0):x}", f"+error_size={int(size, 0):x}"]
    for event in filter(None, tags["irq"].split(",")):
        _, bit, step, level = event.split(":")
        extra += [f"+irq_bit={bit}", f"+irq_step={step}", f"+irq_level={level}"]

    for seed in args.seeds:
        log = work / f"rtl.{seed}.commits"
        command = [args.sim, f"+image={image}", f"+log={log}", f"+seed={seed}",
                   f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + extra
        if args.coverage:
            command.append(f"+verilator+coverage+file+{args.coverage}/{name.replace('/', '.')}.{seed}.dat")
        status = run(command, work / f"rtl.{seed}.out", SIM_TIMEOUT)
        output = (work / f"rtl.{seed}.out").read_text(errors="replace")
        if status is None:
            failures.append(f"seed {seed}: simulation timed out")
        elif status != 0 or "tb_core: PASS" not in output:
            lines = [line for line in output.splitlines() if "tb_core" in line or "Assertion" in line or "Error" in line]
            failures.append(f"seed {seed}: " + "; ".join(lines[-3:]))

    if tags["qemu"] == "compare" and not failures:
        windows = [tuple(int(field, 0) for field in window.split(":"))
                   for window in tags["qemu-map"].split(",") if window]
        failures += compare_with_qemu(name, work, work / f"rtl.{args.seeds[0]}.commits", windows, args)
    return name, failures


def compare_with_qemu(name, work, rtl_log, windows, args):
    if shutil.which(QEMU) is None:
        return [f"{QEMU} is not installed"]
    qemu_elf = pathlib.Path(args.sw) / f"{name}.qemu.elf"
    elf = pathlib.Path(args.sw) / f"{name}.elf"
    qemu_log = work / "qemu.log"
    command = [QEMU, "-M", "virt", "-bios", "none", "-display", "none", "-monitor", "none", "-serial", "none",
               "-cpu", QEMU_CPU.format(vlen=256), "-accel", "tcg,one-insn-per-tb=on",
               "-kernel", str(qemu_elf), "-d", "in_asm,cpu,int,nochain,vpu", "-D", str(qemu_log)]
    status = run(command, work / "qemu.out", QEMU_TIMEOUT)
    if status != 0:
        return [f"QEMU ended with {'a timeout' if status is None else f'status {status}'}"]
    qemu_commits = work / "qemu.commits"
    trace = subprocess.run([sys.executable, str(SCRIPTS / "qemu_trace.py"), str(qemu_log), "--elf", str(qemu_elf),
                            "-o", str(qemu_commits)], capture_output=True, text=True)
    if trace.returncode != 0:
        return [f"qemu_trace: {trace.stderr.strip() or trace.stdout.strip()}"]
    if windows:
        map_windows(qemu_commits, windows)
    drop_vector_registers(qemu_commits)
    compare = subprocess.run([sys.executable, str(SCRIPTS / "compare_commits.py"), str(qemu_commits), str(rtl_log),
                              "--elf", str(elf), "--no-vector-stores"], capture_output=True, text=True)
    if compare.returncode != 0:
        return ["differs from QEMU:\n" + compare.stdout.rstrip()]
    qemu_log.unlink()
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dirs", nargs="+", help="folders or files of test sources")
    parser.add_argument("--cases-root", action="append",
                        help="folders that case names are relative to (default dv/tests/cases)")
    parser.add_argument("--sim", required=True, help="testbench binary")
    parser.add_argument("--sw", required=True, help="folder of built programs")
    parser.add_argument("--work", required=True, help="folder for logs")
    parser.add_argument("--seeds", type=lambda text: [int(seed) for seed in text.split(",")], default=[1, 2])
    parser.add_argument("--jobs", "-j", type=int, default=2)
    parser.add_argument("--coverage", help="folder for the coverage data of each run")
    args = parser.parse_args()
    if args.coverage:
        pathlib.Path(args.coverage).mkdir(parents=True, exist_ok=True)

    roots = [pathlib.Path(root).resolve() for root in args.cases_root or ["dv/tests/cases"]]
    cases = []
    for folder in args.dirs:
        path = pathlib.Path(folder)
        for source in [path] if path.is_file() else sorted(path.rglob("*")):
            if source.suffix in (".S", ".c"):
                root = next((root for root in roots if root in source.resolve().parents), None)
                if root is None:
                    print(f"core: {source} is outside every --cases-root")
                    print("core: 0 passed, 1 failed")
                    return 1
                cases.append((source, str(source.resolve().relative_to(root).with_suffix(""))))
    if not cases:
        print("core: no test programs found")
        print("core: 0 passed, 1 failed")
        return 1

    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, failures in pool.map(lambda case: run_case(case, args), cases):
            if failures:
                failed += 1
                print(f"FAIL {name}")
                for failure in failures:
                    print("  " + failure.replace("\n", "\n  "))
            else:
                passed += 1
                print(f"PASS {name}")
    print(f"core: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
