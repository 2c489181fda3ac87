#!/usr/bin/env python3
"""Merge the coverage data of make test, apply the exclusions and check the targets."""

import argparse
import collections
import fnmatch
import pathlib
import re
import shutil
import subprocess
import sys

TARGET = 90.0
SIMULATION_ONLY = "ifndef SYNTHESIS"

# Units of the report, first match wins
UNITS = [
    ("core", r"rtl/core/"),
    ("vector sequencer", r"rtl/vector/fm_(vector|vector_pkg|vseq|vsb|valu_ctrl|vbank_arbiter|vpipe)\.sv"),
    ("vector lane", r"rtl/vector/fm_(vlane|valu_element|vmul|vreduce)\.sv"),
    ("non-linear unit", r"rtl/vector/fm_nlu|rtl/pkg/fm_nlu_tables_pkg"),
    ("vector load-store unit", r"rtl/vector/fm_vlsu"),
    ("vector floating-point unit", r"rtl/vector/fm_(vfpu|vfadd|fp_pkg)"),
    ("shared memory", r"rtl/cluster/fm_tcdm"),
    ("instruction cache", r"rtl/icache/"),
    ("event, barrier and power", r"rtl/cluster/fm_(ebp|power)\.sv"),
    ("DMA", r"rtl/cluster/fm_dma"),
    ("cluster and network interface", r"rtl/cluster/"),
    ("mesh router", r"rtl/mesh/"),
    ("memory tile", r"rtl/memtile/"),
    ("debug", r"rtl/top/fm_debug"),
    ("top and host registers", r"rtl/top/"),
    ("common", r"rtl/(common|pkg)/"),
]


def fail(message):
    print(f"coverage: {message}")
    print("coverage: 0 passed, 1 failed")
    sys.exit(1)


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    """Sums the counts of every point over instances and models."""
    points = collections.Counter()
    user = collections.Counter()
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            fail(f"{path}:{number} is not a coverage point")
        fields = parse_key(match.group(1))
        kind = fields.get("t", "")
        source = fields.get("f", "")
        count = int(match.group(2))
        if kind == "user":
            user[fields.get("o", "")] += count
            continue
        if kind not in ("line", "branch"):
            continue
        start = source.find("rtl/")
        if start < 0:
            continue
        points[(source[start:], int(fields.get("l", 0)), int(fields.get("n", 0)), kind, fields.get("o", ""))] += count
    return points, user


def read_exclusions(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        columns = line.split("\t")
        if len(columns) != 4 or not columns[3].strip():
            fail(f"{path}:{number} needs file, lines, kind and a reason, separated by tabs")
        source, lines, kind, reason = columns
        if kind not in ("line", "branch", "all"):
            fail(f"{path}:{number} has kind {kind}, not line, branch or all")
        if lines == SIMULATION_ONLY:
            first, last = 0, 0
        elif re.fullmatch(r"\d+(-\d+)?", lines):
            first, _, last = lines.partition("-")
            first, last = int(first), int(last or first)
        else:
            fail(f"{path}:{number} has lines {lines}, not N, N-M or {SIMULATION_ONLY}")
        rows.append({"file": source, "lines": lines, "first": first, "last": last, "kind": kind,
                     "reason": reason, "where": f"{path.name}:{number}", "matched": 0})
    return rows


def simulation_only(source, cache={}):
    """Lines between `ifndef SYNTHESIS and its `else or `endif."""
    if source not in cache:
        lines = set()
        depth = 0
        for number, text in enumerate(pathlib.Path(source).read_text().splitlines(), 1):
            word = text.strip().split(" ")[0]
            if depth == 0:
                if text.strip() == "`ifndef SYNTHESIS":
                    depth = 1
                continue
            if word in ("`ifdef", "`ifndef"):
                depth += 1
            elif word == "`endif" or (word == "`else" and depth == 1):
                depth = depth - 1 if word == "`endif" else 0
            if depth:
                lines.add(number)
        cache[source] = lines
    return cache[source]


def excluded(point, exclusions):
    source, line, _, kind, _ = point
    for row in exclusions:
        if not fnmatch.fnmatch(source, row["file"]) or row["kind"] not in (kind, "all"):
            continue
        if row["lines"] == SIMULATION_ONLY:
            hit = line in simulation_only(source)
        else:
            hit = row["first"] <= line <= row["last"]
        if hit:
            row["matched"] += 1
            return True
    return False


def unit_of(source):
    for name, pattern in UNITS:
        if re.search(pattern, source):
            return name
    return "other"


def read_goals(path):
    goals = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        columns = line.split("\t")
        if len(columns) != 3:
            fail(f"{path}:{number} needs source, point and goal, separated by tabs")
        source, name, goal = columns
        if source not in ("sv", "harness") or not (goal == "recorded" or goal.isdigit()):
            fail(f"{path}:{number} has source {source} and goal {goal}")
        goals.append((source, name, goal))
    return goals


def read_harness_counts(folders):
    counts = collections.Counter()
    for folder in folders:
        files = sorted(pathlib.Path(folder).glob("*.txt"))
        if not files:
            fail(f"no cover counts in {folder}")
        for path in files:
            for number, line in enumerate(path.read_text().splitlines(), 1):
                columns = line.split()
                if len(columns) != 4 or not columns[3].isdigit():
                    fail(f"{path}:{number} is not a cover count")
                name, count = columns[2], int(columns[3])
                counts[name] = max(counts[name], count) if name.endswith("_max") else counts[name] + count
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the runs' coverage data files")
    parser.add_argument("--groups", required=True, help="subfolders that must hold data, separated by spaces")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True, help="cover points and their goals")
    parser.add_argument("--harness", action="append", default=[], help="folder of harness cover counts")
    parser.add_argument("--work", required=True, help="folder for the merged data and the report")
    parser.add_argument("--known", help="known-failures list; its coverage lines name missed checks")
    args = parser.parse_args()

    tool = shutil.which("verilator_coverage")
    if tool is None:
        fail("verilator_coverage is not installed")
    data = pathlib.Path(args.data)
    files = []
    for group in args.groups.split():
        found = sorted((data / group).glob("*.dat"))
        if not found:
            fail(f"no coverage data in {data / group}")
        files += found

    # Merge with Verilator's own tool, and annotate the sources for reading the gaps
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    merged = work / "merged.dat"
    command = [tool, "--write", str(merged)] + [str(path) for path in files]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0 or not merged.exists():
        fail("verilator_coverage could not merge the data")
    subprocess.run([tool, "--annotate", str(work / "annotated"), "--annotate-min", "1", str(merged)],
                   stdout=subprocess.DEVNULL)

    points, user = read_points(merged)
    exclusions = read_exclusions(pathlib.Path(args.exclusions))
    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    misses = collections.defaultdict(list)
    for point, count in sorted(points.items()):
        unit = unit_of(point[0])
        if excluded(point, exclusions):
            totals[unit]["excluded"] += 1
            continue
        totals[unit][point[3]][1] += 1
        if count:
            totals[unit][point[3]][0] += 1
        else:
            misses[unit].append(point)

    # A missed check listed as "coverage all NAME reason" is counted as failed
    # but does not fail the run, as for the tests
    known_names = set()
    if args.known:
        for text in pathlib.Path(args.known).read_text().splitlines():
            fields = text.split()
            if len(fields) >= 3 and fields[0] == "coverage" and fields[1] == "all":
                known_names.add(fields[2])
    passed = 0
    failed = 0
    known = 0

    def check(ok, name):
        nonlocal passed, failed, known
        if ok:
            passed += 1
            return ""
        failed += 1
        if name in known_names:
            known += 1
            return f"  below target (known: {name})"
        return f"  below target ({name})"

    # Lines and branches per unit and in total
    print(f"coverage: {len(files)} data files, {len(points)} line and branch points in rtl/")
    print(f"{'Unit':32} {'Lines':>18} {'Branches':>18} {'Excluded':>9}")
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for unit in [name for name, _ in UNITS] + ["other"]:
        if unit not in totals:
            continue
        entry = totals[unit]
        for kind in ("line", "branch"):
            total[kind][0] += entry[kind][0]
            total[kind][1] += entry[kind][1]
        total["excluded"] += entry["excluded"]
        lines = percent(*entry["line"])
        branches = percent(*entry["branch"])
        key = unit.replace(",", "").replace(" ", "_")
        verdict = check(lines >= TARGET, f"line:{key}") + check(branches >= TARGET, f"branch:{key}")
        print(f"{unit:32} {entry['line'][0]:6}/{entry['line'][1]:<6} {lines:5.1f}% "
              f"{entry['branch'][0]:6}/{entry['branch'][1]:<6} {branches:5.1f}% {entry['excluded']:9}{verdict}")
    lines = percent(*total["line"])
    branches = percent(*total["branch"])
    verdict = check(lines >= TARGET, "line:total") + check(branches >= TARGET, "branch:total")
    print(f"{'total':32} {total['line'][0]:6}/{total['line'][1]:<6} {lines:5.1f}% "
          f"{total['branch'][0]:6}/{total['branch'][1]:<6} {branches:5.1f}% {total['excluded']:9}{verdict}")

    # Every exclusion must still name a point
    for row in exclusions:
        if not row["matched"]:
            print(f"coverage: exclusion {row['where']} ({row['file']} {row['first']}) matches no point")
            check(False, "exclusion")

    # Cover points
    goals = read_goals(pathlib.Path(args.points))
    harness = read_harness_counts(args.harness)
    listed = {name for source, name, _ in goals if source == "sv"}
    for name in sorted(set(user) - listed):
        print(f"coverage: cover point {name} is not in {pathlib.Path(args.points).name}")
        check(False, "unlisted")
    for source, name, goal in goals:
        counts = user if source == "sv" else harness
        if name not in counts:
            seen = "missing"
            ok = goal == "recorded"
        else:
            seen = counts[name]
            ok = goal == "recorded" or seen >= int(goal)
        note = "" if goal == "recorded" else check(ok, f"cover:{name}")
        print(f"cover {source:7} {name:44} {str(seen):>10}  goal {goal}{note}")

    # Uncovered points, for the gap list
    with open(work / "misses.txt", "w") as report:
        for unit, entries in misses.items():
            for source, line, column, kind, comment in entries:
                report.write(f"{unit}\t{source}:{line}:{column}\t{kind}\t{comment}\n")
    print(f"coverage: uncovered points in {work / 'misses.txt'}, annotated sources in {work / 'annotated'}")
    print(f"coverage: {passed} passed, {failed} failed")
    if known:
        print(f"coverage: {known} of the failures are known issues in {args.known}")
    return 1 if failed > known else 0


if __name__ == "__main__":
    sys.exit(main())
