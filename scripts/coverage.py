#!/usr/bin/env python3
"""Merge the test runs' coverage data and check the shipped RTL's lines,
branches and cover points against the limits."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bench  # noqa: E402

LIMIT = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"(\w+)\s*:\s*cover\s+property\b")


def read_exclusions(path):
    """Rows of file pattern, source text pattern and reason."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 3 or not all(field.strip() for field in fields):
                sys.exit(f"FAIL  {path}:{number}: needs a file, a text and a reason")
            rows.append((fields[0], re.compile(fields[1]), fields[2], number))
    return rows


def data_files(root, build_dir):
    """Coverage file of every run of the last test stage. A run without its
    file fails the stage, except a known failure, which may have none."""
    known = {}
    bench.read_tests(root, known)
    results = {}
    path = os.path.join(build_dir, "results.tsv")
    if os.path.isfile(path):
        with open(path) as handle:
            for text in handle:
                fields = text.split("\t")
                results[tuple(fields[:3])] = fields[3]
    files, problems = [], []
    with open(os.path.join(build_dir, "tests.list")) as handle:
        runs = [tuple(text.split()) for text in handle if text.strip()]
    for run in runs:
        name, test, seed = run
        # A bench built in parts keeps each part's runs in a folder of its own
        found = glob.glob(os.path.join(build_dir, name, "**", f"{test}_{seed}.dat"), recursive=True)
        data = found[0] if found else os.path.join(build_dir, name, f"{test}_{seed}.dat")
        if os.path.isfile(data) and results.get(run) == "pass":
            files.append(data)
        elif run in known:
            files += [data] if os.path.isfile(data) else []
        else:
            problems.append(f"{name} {test} seed={seed}: {results.get(run, 'no result')}, "
                            f"{'data' if os.path.isfile(data) else 'no data'}")
    return files, problems


def parse(path):
    """Yield (keys, count) for every point of a coverage file."""
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                sys.exit(f"FAIL  {path}:{number}: unparsed line '{text[:80]}'")
            keys = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                keys[name] = value
            yield keys, int(match.group(2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    options = parser.parse_args()
    root = os.getcwd()
    os.makedirs(options.out, exist_ok=True)

    files, problems = data_files(root, options.build)
    for problem in problems:
        print(f"FAIL  coverage data of {problem}")
    if not files:
        print("FAIL  no coverage data")
        return 1
    merged = os.path.join(options.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)

    # Points of the shipped RTL, merged over instances and configurations. A
    # line counts as hit when a point that holds it was hit.
    exclusions = read_exclusions(options.exclusions)
    used = collections.Counter()
    sources = {}
    points = {}
    lines = {}
    for keys, count in parse(merged):
        path = keys.get("f", "")
        if not path.startswith("rtl/"):
            continue
        if path not in sources:
            with open(path, errors="replace") as handle:
                sources[path] = handle.read().splitlines()
        text = sources[path][int(keys["l"]) - 1].strip()
        excluded = [row for row in exclusions
                    if fnmatch.fnmatch(path, row[0]) and row[1].search(text)]
        for row in excluded:
            used[row[3]] += 1
        # The same source point has another number in each configuration
        key = (path, int(keys["l"]), keys["t"], keys.get("o", ""), keys.get("S", ""))
        if excluded:
            continue
        points[key] = points.get(key, 0) + count
        if keys["t"] in ("line", "branch"):
            # The lines of a point are a list of lines and ranges, "12,14-16"
            for span in keys.get("S", keys["l"]).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    lines[(path, line)] = lines.get((path, line), False) or count > 0
    for pattern, text, _, number in exclusions:
        if not used[number]:
            problems.append(f"exclusion {number} ({pattern} {text.pattern}) matches nothing")

    # Lines and branches per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), hit in lines.items():
        for unit in (path.split("/")[1], "all"):
            units[unit][0] += hit
            units[unit][1] += 1
    for (path, _, kind, _, _), count in points.items():
        if kind == "branch":
            for unit in (path.split("/")[1], "all"):
                units[unit][2] += count > 0
                units[unit][3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    print(f"{'unit':12} {'lines':>16} {'branches':>16}")
    for unit in sorted(units, key=lambda name: (name == "all", name)):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        print(f"{unit:12} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%")
    total = units["all"]
    for name, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if percent(hit, count) < LIMIT:
            problems.append(f"{name} {percent(hit, count):.1f}%, limit {LIMIT:.0f}%")

    # Uncovered lines by file, largest first
    missed = collections.defaultdict(list)
    for (path, line), hit in sorted(lines.items()):
        if not hit:
            missed[path].append(line)
    with open(os.path.join(options.out, "uncovered.txt"), "w") as handle:
        for path in sorted(missed, key=lambda name: -len(missed[name])):
            handle.write(f"{path} {len(missed[path])}: {' '.join(map(str, missed[path]))}\n")
    for path in sorted(missed, key=lambda name: -len(missed[name]))[:5]:
        print(f"uncovered {len(missed[path]):4} lines in {path}")
    print(f"every uncovered line by file in {os.path.join(options.out, 'uncovered.txt')}")

    # Every cover property of the RTL must be hit
    checks = 2
    failed_limits = sum("%, limit" in problem for problem in problems)
    user = collections.Counter()
    for (path, _, kind, label, _), count in points.items():
        if kind == "user":
            user[(path, label)] += count
    missed_points = []
    for path in sorted(glob.glob("rtl/*/*.sv")):
        with open(path) as handle:
            text = handle.read()
        for match in COVER_LABEL.finditer(text):
            label = match.group(1)
            line = text.count("\n", 0, match.start()) + 1
            checks += 1
            if (path, label) not in user:
                missed_points.append(f"cover point {label} ({path}:{line}) not in the data")
            elif user[(path, label)] == 0:
                missed_points.append(f"cover point {label} ({path}:{line}) not hit")
            else:
                print(f"PASS  cover point {label}: {user[(path, label)]} hits")
    problems += missed_points

    for problem in problems:
        print(f"FAIL  {problem}")
    print(f"{checks - failed_limits - len(missed_points)} passed, {len(problems)} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
