#!/usr/bin/env python3
"""Draw and run one-line RTL mutants."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
MAX_WAIVERS = 2
BUILD = "build"
# Wall seconds for one mutant's test with its build. A loaded machine
# stretches a top-level harness build to several times its CPU time.
TIMEOUT = 2400
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# The one seed and the build configuration of a mutant's first pass, and the
# configuration that the rows of top-level tests run on
SEED = 1
CONFIG = "small"

# Units, their RTL files and the test that must catch their mutants. A test
# written TARGET:NAME runs only the top-level test NAME of that target.
UNITS = {
    "core": (["rtl/core"], "test-core"),
    "icache": (["rtl/icache"], "test-icache"),
    "vector": (["rtl/vector/fm_v"], "test-vector"),
    "vfpu": (["rtl/vector/fm_vfpu", "rtl/vector/fm_vfadd", "rtl/vector/fm_fp_pkg"], "test-vfpu"),
    "nlu": (["rtl/vector/fm_nlu"], "test-nlu"),
    "tcdm": (["rtl/cluster/fm_tcdm"], "test-tcdm"),
    "dma": (["rtl/cluster/fm_dma"], "test-dma"),
    "ebp": (["rtl/cluster/fm_ebp"], "test-ebp"),
    "router": (["rtl/mesh/fm_router"], "test-router"),
    "memtile": (["rtl/memtile"], "test-memtile"),
    "power": (["rtl/cluster/fm_power", "rtl/common/fm_clock_gate"], "test-power"),
    "debug": (["rtl/top/fm_debug"], "test-debug"),
    "counters": (["rtl/core/fm_core_csr"], "test-counters"),
    "vlsu": (["rtl/vector/fm_vlsu"], "test-vector"),
    "ni": (["rtl/cluster/fm_ni"], "test-memtile"),
    "link": (["rtl/mesh/fm_link"], "test-memtile"),
    "l2": (["rtl/memtile/fm_l2", "rtl/memtile/fm_packet_mux"], "test-memtile"),
    "axi": (["rtl/memtile/fm_axi_bridge"], "test-memtile"),
    "common": (["rtl/common/fm_fifo", "rtl/common/fm_gated_fifo", "rtl/common/fm_rr_arbiter"], "test-memtile"),
    "cluster": (["rtl/cluster/fm_cluster_periph", "rtl/cluster/fm_cluster_demux"], f"test-top-{CONFIG}:traffic"),
    "apb": (["rtl/top/fm_apb_regs"], f"test-top-{CONFIG}:apb_registers"),
}

# Units that take only part of their files: the lines that match
LINE_FILTERS = {
    "counters": re.compile(r"cycle|instret|hpm|count|inhibit|event", re.IGNORECASE),
}

# A mutant first runs its unit test on one seed of one configuration, which
# kills most of them at a fraction of the cost. Only a mutant that survives
# that pass runs the whole test its row names, so a kill on the first pass is
# a kill of the whole test too. Each target names its seed variable, and its
# configuration variable where the bench has two configurations.
FIRST_PASS = {
    "test-core": ("CORE_SEEDS", None),
    "test-csr": ("CSR_SEEDS", None),
    "test-counters": ("CSR_SEEDS", None),
    "test-vector": ("VECTOR_SEEDS", "VECTOR_CONFIGS"),
    "test-nlu": ("NLU_RTL_SEEDS", None),
    "test-vfpu": ("VFPU_SEEDS", None),
    "test-tcdm": ("TCDM_SEEDS", "TCDM_CONFIGS"),
    "test-dma": ("CLUSTER_SEEDS", None),
    "test-ebp": ("CLUSTER_SEEDS", None),
    "test-icache": ("CLUSTER_SEEDS", None),
    "test-router": ("MESH_SEEDS", None),
    "test-memtile": ("MESH_SEEDS", None),
    "test-power": ("POWER_SEEDS", None),
    "test-debug": ("DEBUG_SEEDS", "DEBUG_CONFIGS"),
}

# Fault operators, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\S) \+ (?=\S)", " - "),
    (r"(?<=\S) - (?=\S)", " + "),
    (r"(?<![<>=!]) >= ", " > "),
    (r"(?<![<>=!-]) > ", " >= "),
    (r"<<", ">>"),
    (r">>", "<<"),
    (r"(?<![&|])&(?![&|])", "|"),
    (r"(?<![&|])\|(?![&|])", "&"),
    (r"\^", "|"),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|gnt|grant|req|stall|busy|full|empty|"
                           r"count|credit|head|tail|last|done|fault|err)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|"
                  r"logic|genvar|function|endfunction|assert|assume|cover|property|endproperty|"
                  r"\$|initial|end\b|begin\b|default\b)")


def first_pass(target):
    """Make arguments that narrow the target to its first pass."""
    seeds, configs = FIRST_PASS[target]
    arguments = [f"{configs}={CONFIG}"] if configs else []
    return arguments + [f"{seeds}={SEED}"]


def unit_files(unit):
    prefixes, _ = UNITS[unit]
    files = []
    for prefix in prefixes:
        folder = os.path.dirname(prefix) if not os.path.isdir(os.path.join(ROOT, prefix)) else prefix
        stem = os.path.basename(prefix) if folder != prefix else ""
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            if name.endswith(".sv") and name.startswith(stem):
                files.append(os.path.join(folder, name))
    return files


def candidate_lines(path, line_filter=None):
    """Lines of logic outside assertion blocks that an operator applies to."""
    lines = []
    in_checks = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if text.strip().startswith("`endif"):
                    in_checks = False
                continue
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP.match(code):
                continue
            if line_filter and not line_filter.search(code):
                continue
            if any(apply_operator(code, op)[0] for op in OPERATORS):
                lines.append((number, code))
    return lines


def apply_operator(code, operator):
    pattern, replacement = operator
    # Never touch the non-blocking assignment itself
    head, sep, tail = code.partition("<=")
    if sep and re.match(r"^\s*[\w\[\]\.:]+\s*$", head):
        new_tail, count = re.subn(pattern, replacement, tail, count=1)
        return (count > 0), head + sep + new_tail
    new_code, count = re.subn(pattern, replacement, code, count=1)
    return (count > 0), new_code


def shuffled(items, build):
    """Order items with shuf and a fixed random source."""
    # Fixed random source: the AES keystream of a fixed passphrase, as the shuf manual suggests
    source = os.path.join(ROOT, build, "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    if not os.path.exists(source):
        subprocess.run("openssl enc -aes-256-ctr -pass pass:fumitory-mcc -nosalt -pbkdf2 "
                       "</dev/zero 2>/dev/null | head -c 1048576 > " + source, shell=True,
                       check=True)
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", "--random-source=" + source], input=text, text=True,
                            capture_output=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def added_lines(path, since):
    """Numbers of the lines of path that are new or changed since the given revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT, text=True,
                          capture_output=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for unit in args.units:
        control, data = [], []
        for path in unit_files(unit):
            fresh = added_lines(path, args.since) if args.since else None
            for number, code in candidate_lines(path, LINE_FILTERS.get(unit)):
                if (path, str(number)) in taken or (fresh is not None and number not in fresh):
                    continue
                key = f"{path}:{number}"
                (control if CONTROL_WORDS.search(code) else data).append(key)
        picked = shuffled(control, args.build)[:args.control] + shuffled(data, args.build)[:args.data]
        for key in picked:
            path, number = key.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.readlines()[int(number) - 1].rstrip("\n")
            code = text.split("//")[0].rstrip()
            operators = shuffled([str(index) for index in range(len(OPERATORS))], args.build)
            for index in operators:
                changed, new_code = apply_operator(code, OPERATORS[int(index)])
                if changed:
                    break
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                         "kind": kind, "old": code.strip(), "new": new_code.strip(),
                         "test": UNITS[unit][1]})
            next_id += 1
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")


def run_one(row, build, make="make"):
    """Apply one mutant to a copy of the tree and run its test. Returns the verdict."""
    work = os.path.join(ROOT, build, "mutants")
    copy = os.path.join(work, row["id"])

    # The copy builds in a folder of the same name, and leaves out this build
    # folder, which holds the copy, and the default one, which may hold a
    # whole build of the tree
    relative = os.path.relpath(os.path.join(ROOT, build), ROOT)
    skipped = {".git", BUILD}
    if relative.split(os.sep)[0] == os.pardir:
        copy_folder = os.path.basename(os.path.normpath(build))
    else:
        copy_folder = relative
        skipped.add(relative.split(os.sep)[0])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns(*skipped))
    try:
        path = os.path.join(copy, row["file"])
        with open(path) as handle:
            lines = handle.readlines()
        number = int(row["line"]) - 1
        if number >= len(lines) or row["old"] not in lines[number]:
            # Edits above the line move it: follow it when its text is still unique
            places = [index for index, text in enumerate(lines) if row["old"] in text]
            if len(places) != 1:
                return "line is gone"
            number = places[0]
        lines[number] = lines[number].replace(row["old"], row["new"], 1)
        with open(path, "w") as handle:
            handle.writelines(lines)
        lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                               "-F", "rtl/fm.f", "--top-module",
                               os.path.splitext(os.path.basename(row["file"]))[0]], cwd=copy,
                              capture_output=True, text=True)
        if lint.returncode != 0:
            return "does not build"

        # Programs and the reference model do not depend on the RTL. Copies
        # keep their times, so the copied files are up to date and are not
        # built again.
        for folder in ("sw", os.path.join("core", "cases"), "refmodel", os.path.join("harness", "random")):
            built = os.path.join(ROOT, build, folder)
            if os.path.isdir(built):
                shutil.copytree(built, os.path.join(copy, copy_folder, folder),
                                ignore=shutil.ignore_patterns("tests"))

        target, _, case = row["test"].partition(":")
        arguments = [target]
        name = target[len("test-"):]
        if case:
            arguments.append(f"TOP_TESTS_{target.rsplit('-', 1)[1]}={case}")
            name = "top"
        log = os.path.join(work, row["id"] + ".log")
        if os.path.exists(log):
            os.remove(log)
        verdict = "survived"
        for narrowing in ([first_pass(target)] if target in FIRST_PASS else []) + [[]]:
            verdict = run_test(copy, copy_folder, make, arguments + narrowing, name, log)
            if verdict != "survived":
                break
        return verdict
    finally:
        shutil.rmtree(copy, ignore_errors=True)


def run_test(copy, build, make, arguments, name, log):
    """Run one make target in the mutant's copy and read its verdict from the closing line."""
    # The test runs in a session of its own, so that a time-out stops
    # the simulators and compilers under it too
    with open(log, "a") as handle:
        handle.write(f"mutants: make {' '.join(arguments)}\n")
        handle.flush()
        process = subprocess.Popen(make.split() + ["-C", copy] + arguments + [f"BUILD={build}", "JOBS=1"],
                                   stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timed out"
    if status == 0:
        return "survived"

    # Only a test that ran and counted a failure kills. A build error
    # ends without the closing line, and failures that the suite lists as
    # known issues were there before the mutant.
    with open(log, errors="replace") as handle:
        text = handle.read().rsplit("mutants: make ", 1)[-1]
    closing = re.findall(r"^" + re.escape(name) + r": \d+ passed, (\d+) failed$", text, re.MULTILINE)
    known = re.findall(r"^" + re.escape(name) + r": (\d+) of the failures are known issues", text,
                       re.MULTILINE)
    if closing and int(closing[-1]) > (int(known[-1]) if known else 0):
        return "killed"
    return "ended without a test result"


def selected_rows(args):
    rows = [row for row in read_table() if row["unit"] in args.units]
    if getattr(args, "ids", None):
        rows = [row for row in rows if row["id"] in args.ids]
    return rows


def read_waivers():
    with open(WAIVERS) as handle:
        return {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}


def summarize(rows, verdicts):
    """Print a line per mutant, the kill count and the closing count. Returns the exit status.

    A waived survivor is neither a kill nor a failure: it is counted on its own."""
    waived = read_waivers()
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    killed = 0
    excused = 0
    for row, verdict in zip(rows, verdicts):
        if verdict == "survived" and row["id"] in waived:
            verdict = "survived, waived: " + waived[row["id"]]
            excused += 1
        killed += verdict == "killed"
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}")
    failed = len(rows) - killed - excused
    print(f"mutants: {killed} killed, {excused} survived under a waiver, {failed} neither")
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def verdict_path(build, mutant):
    return os.path.join(ROOT, build, "mutants", mutant + ".verdict")


def run(args):
    rows = selected_rows(args)
    if not rows:
        print("mutants: no rows for " + " ".join(args.units))
        return 1
    os.makedirs(os.path.join(ROOT, args.build, "mutants"), exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, args.build), rows))
    return summarize(rows, verdicts)


def list_ids(args):
    """Mutant IDs of the units, in the order the units are given, with their tests if asked."""
    rows = selected_rows(args)
    rows.sort(key=lambda row: args.units.index(row["unit"]))
    print(" ".join(row["id"] + ("=" + row["test"] if args.tests else "") for row in rows))
    return 0


def dry_run():
    """True under make -n, which still runs this recipe because it names $(MAKE)."""
    flags = os.environ.get("MAKEFLAGS", "").split()
    return bool(flags) and not flags[0].startswith("-") and "n" in flags[0]


def run_single(args):
    """Run one mutant and leave its verdict in the build folder for report."""
    if dry_run():
        print(f"mutants: would run {args.id}")
        return 0
    rows = [row for row in read_table() if row["id"] == args.id]
    path = verdict_path(args.build, args.id)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    if os.path.exists(path):
        os.remove(path)
    if len(rows) != 1:
        print(f"mutants: {args.id} is not in the table once")
        return 1
    started = time.monotonic()
    verdict = run_one(rows[0], args.build, args.make)
    with open(path, "w") as handle:
        handle.write(verdict + "\n")
    row = rows[0]
    print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict} "
          f"({time.monotonic() - started:.0f} s)")
    return 0


def report(args):
    rows = selected_rows(args)
    if not rows:
        print("mutants: no rows for " + " ".join(args.units))
        return 1
    verdicts = []
    for row in rows:
        path = verdict_path(args.build, row["id"])
        if os.path.exists(path):
            with open(path) as handle:
                verdicts.append(handle.read().strip() or "no verdict")
        else:
            verdicts.append("no verdict")
    return summarize(rows, verdicts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--control", type=int, default=2)
    draw_parser.add_argument("--data", type=int, default=2)
    draw_parser.add_argument("--build", default=BUILD)
    # Draw only from lines added or changed since this revision
    draw_parser.add_argument("--since")
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default=BUILD)
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    list_parser = sub.add_parser("list")
    list_parser.add_argument("--tests", action="store_true")
    list_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    one_parser = sub.add_parser("run-one")
    one_parser.add_argument("--build", default=BUILD)
    one_parser.add_argument("--make", default="make")
    one_parser.add_argument("id")
    report_parser = sub.add_parser("report")
    report_parser.add_argument("--build", default=BUILD)
    report_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    commands = {"run": run, "list": list_ids, "run-one": run_single, "report": report}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
