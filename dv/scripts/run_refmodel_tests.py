#!/usr/bin/env python3
"""Run test programs on the reference model and compare them against QEMU."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

SCRIPTS = pathlib.Path(__file__).resolve().parent
VLEN = {"large": 256, "small": 128}
QEMU = "qemu-system-riscv32"
# A bare RV32I with exactly the core's extensions, machine and user modes only
QEMU_CPU = ("rv32i,m=true,a=true,c=true,zicsr=true,zifencei=true,zve32x=true,vlen={vlen},elen=32,"
            "pmp=true,u=true,s=false")
QEMU_TIMEOUT = 120
MODEL_TIMEOUT = 300


# A tag line near the top of each source, such as
# "# fm-test: qemu=compare cores=1 builds=large,small", sets how it runs.
# qemu=compare matches commit logs up to fm_exit, qemu=exit only needs QEMU to
# end with code 0, and qemu=none runs the model alone. irq takes the runner's
# hart:bit:step:level events and error its base:size error ranges, both
# comma separated.
def read_tags(source):
    tags = {"qemu": "none", "cores": "1", "builds": "large", "irq": "", "error": ""}
    with open(source) as text:
        for line in text.readlines()[:5]:
            match = re.search(r"fm-test:(.*)$", line)
            if match:
                for token in match.group(1).split():
                    key, _, value = token.partition("=")
                    tags[key] = value
    return tags


def run(command, log_path, timeout):
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def run_case(case, args):
    source, name = case
    tags = read_tags(source)
    failures = []
    work = pathlib.Path(args.work) / name
    work.mkdir(parents=True, exist_ok=True)
    elf = pathlib.Path(args.sw) / f"{name}.elf"
    qemu_elf = pathlib.Path(args.sw) / f"{name}.qemu.elf"
    if not elf.exists():
        return name, [f"{elf} was not built"]

    for build in tags["builds"].split(","):
        # Model run
        model_log = work / f"model.{build}.commits"
        command = [args.model, "--build", build, "--cores", tags["cores"], "--log", str(model_log)]
        for event in filter(None, tags["irq"].split(",")):
            command += ["--irq", event]
        for error_range in filter(None, tags["error"].split(",")):
            command += ["--error-range", error_range]
        command.append(str(elf))
        status = run(command, work / f"model.{build}.out", MODEL_TIMEOUT)
        if status != 0:
            failures.append(f"model ({build}) ended with {'a timeout' if status is None else f'status {status}'}")
            continue

        if tags["qemu"] == "none":
            continue
        if shutil.which(QEMU) is None:
            failures.append(f"{QEMU} is not installed")
            continue

        # QEMU run and comparison
        qemu_log = work / f"qemu.{build}.log"
        debug = "in_asm,cpu,int,nochain" + (",vpu" if tags["qemu"] == "compare" else "")
        command = [QEMU, "-M", "virt", "-bios", "none", "-display", "none", "-monitor", "none", "-serial", "none",
                   "-cpu", QEMU_CPU.format(vlen=VLEN[build]),
                   "-accel", "tcg,one-insn-per-tb=on", "-kernel", str(qemu_elf)]
        if tags["qemu"] == "compare":
            command += ["-d", debug, "-D", str(qemu_log)]
        status = run(command, work / f"qemu.{build}.out", QEMU_TIMEOUT)
        if status != 0:
            failures.append(f"QEMU ({build}) ended with {'a timeout' if status is None else f'status {status}'}")
            continue
        if tags["qemu"] != "compare":
            continue
        qemu_commits = work / f"qemu.{build}.commits"
        trace = subprocess.run([sys.executable, str(SCRIPTS / "qemu_trace.py"), str(qemu_log), "--elf",
                                str(qemu_elf), "-o", str(qemu_commits)], capture_output=True, text=True)
        if trace.returncode != 0:
            failures.append(f"qemu_trace ({build}): {trace.stderr.strip() or trace.stdout.strip()}")
            continue
        compare = subprocess.run([sys.executable, str(SCRIPTS / "compare_commits.py"), str(qemu_commits),
                                  str(model_log), "--elf", str(elf), "--no-vector-stores"],
                                 capture_output=True, text=True)
        if compare.returncode != 0:
            failures.append(f"differs from QEMU ({build}):\n{compare.stdout.rstrip()}")
        elif not args.keep:
            qemu_log.unlink()
    return name, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dirs", nargs="+", help="folders of test sources")
    parser.add_argument("--cases-root", default="dv/tests/cases")
    parser.add_argument("--model", required=True, help="fm_model_run binary")
    parser.add_argument("--sw", required=True, help="folder of built programs")
    parser.add_argument("--work", required=True, help="folder for logs")
    parser.add_argument("--jobs", "-j", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep QEMU logs of passing tests")
    parser.add_argument("--build-status", type=int, default=0, help="exit status of the program build")
    args = parser.parse_args()

    # A failed or impossible program build counts as a failure of its own
    setup_failures = []
    if shutil.which("riscv64-unknown-elf-gcc") is None:
        setup_failures.append("riscv64-unknown-elf-gcc is not installed")
    if args.build_status != 0:
        setup_failures.append(f"the program build ended with status {args.build_status}")

    cases = []
    root = pathlib.Path(args.cases_root)
    for folder in args.dirs:
        for source in sorted(pathlib.Path(folder).rglob("*")):
            if source.suffix in (".S", ".c"):
                cases.append((source, str(source.relative_to(root).with_suffix(""))))
    if not cases:
        print("refmodel: no test programs found")
        print("refmodel: 0 passed, 1 failed")
        return 1
    if not os.access(args.model, os.X_OK):
        print(f"refmodel: {args.model} is missing")
        print(f"refmodel: 0 passed, {len(cases)} failed")
        return 1

    passed = 0
    failed = len(setup_failures)
    for failure in setup_failures:
        print(f"FAIL setup: {failure}")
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
    print(f"refmodel: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
