#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the design and run its bench."""

import argparse
import concurrent.futures
import os
import shutil
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
sys.path.insert(0, HERE)

import bench  # noqa: E402
import draw  # noqa: E402


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))


def apply(tree, row):
    """Put the new text on the row's line. Returns an error or None."""
    path = os.path.join(tree, row["file"])
    if not os.path.isfile(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        index = number - 1
    elif len(found) == 1:
        index = found[0]
    else:
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def bench_tests(key):
    """Runs of a bench key: "bench" for all its tests, "bench:test,test" for some."""
    bench_name, _, subset = key.partition(":")
    wanted = set(subset.split(",")) if subset else None
    runs, _ = bench.read_tests(ROOT)
    return [(test, seed) for name, test, seed in runs
            if name == bench_name and (wanted is None or test in wanted)]


def bench_name(key):
    return key.partition(":")[0]


def read_waivers():
    """Survivors accepted as equivalent, at most two, each with a reason."""
    path = os.path.join(HERE, "waivers.tsv")
    waivers = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                identifier, _, reason = text.rstrip("\n").partition("\t")
                if not reason.strip():
                    sys.exit(f"waiver {identifier} has no reason")
                waivers[identifier] = reason.strip()
    if len(waivers) > 2:
        sys.exit("at most two mutants may be waived")
    return waivers


def run_tests(tree, mdir, bench_name, tests, timeouts, default, workers):
    """Run a bench's tests, stopping at the first failure. Returns (failure, seconds)."""
    failures = []
    seconds = {}

    def one(test_seed):
        if failures:
            return
        test, seed = test_seed
        log_path = os.path.join(mdir, f"{test}_{seed}.log")
        passed, reason, elapsed = bench.run(
            tree, mdir, bench_name, test, seed, timeouts.get(test_seed, default), log_path)
        seconds[test_seed] = elapsed
        if not passed:
            failures.append(f"{test} seed={seed}: {reason}")

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        list(pool.map(one, tests))
    return (failures[0] if failures else None), seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--units", nargs="*", help="only the rows of these units")
    options = parser.parse_args()
    build_dir = os.path.abspath(options.build)

    rows = draw.read_table()
    waivers = read_waivers()
    if options.units is not None:
        rows = [row for row in rows if row["unit"] in options.units]
    if not rows:
        print("FAIL  no mutants selected")
        print("0 passed, 1 failed")
        return 1

    benches = sorted({row["bench"] for row in rows})
    tests = {name: bench_tests(name) for name in benches}
    builds = len(benches) + len(rows)
    build_jobs = max(1, options.jobs // builds)
    run_workers = max(1, options.jobs // len(rows))

    # The unmutated design must pass its tests, or a kill means nothing.
    # Its run times also set the time-out of each mutant run.
    def baseline(name):
        folder = os.path.join(build_dir, "base_" + name.replace(":", "_").replace(",", "_"))
        tree = os.path.join(folder, "tree")
        mdir = os.path.join(folder, "obj")
        copy_tree(tree)
        if not tests[name]:
            return None, "no tests listed"
        ok, message = bench.build(tree, bench_name(name), mdir, build_jobs)
        if not ok:
            return None, message
        failure, seconds = run_tests(tree, mdir, bench_name(name), tests[name], {},
                                     options.timeout, options.jobs)
        if failure:
            return None, failure
        return {key: min(options.timeout, max(60, int(5 * value)))
                for key, value in seconds.items()}, ""

    # Mutants build while the baseline builds, and run once it has passed
    def mutant(row, base):
        folder = os.path.join(build_dir, row["id"])
        tree = os.path.join(folder, "tree")
        mdir = os.path.join(folder, "obj")
        copy_tree(tree)
        error = apply(tree, row)
        if error:
            return error, ""
        ok, message = bench.build(tree, bench_name(row["bench"]), mdir, build_jobs)
        if not ok:
            return "build error", message
        timeouts, _ = base.result()
        if timeouts is None:
            return "not run", "bench fails unmutated"
        failure, _ = run_tests(tree, mdir, bench_name(row["bench"]), tests[row["bench"]],
                               timeouts, options.timeout, run_workers)
        return ("killed", failure) if failure else ("survived", "")

    with concurrent.futures.ThreadPoolExecutor(max_workers=builds) as pool:
        bases = {name: pool.submit(baseline, name) for name in benches}
        futures = [pool.submit(mutant, row, bases[row["bench"]]) for row in rows]
        for name in benches:
            timeouts, detail = bases[name].result()
            if timeouts is None:
                print(f"FAIL  {name} unmutated: {detail}", flush=True)
            else:
                print(f"BASE  {name}: {len(tests[name])} tests pass unmutated", flush=True)

        killed = 0
        failed = 0
        results = []
        for row, future in zip(rows, futures):
            outcome, detail = future.result()
            if outcome == "survived" and row["id"] in waivers:
                outcome, detail = "waived", waivers[row["id"]]
            where = f"{row['file']}:{row['line']}"
            print(f"{outcome.upper():12} {row['id']} {row['unit']} {row['class']} {where} "
                  f"{detail}".rstrip(), flush=True)
            results.append((row["id"], row["unit"], where, outcome, detail))
            if outcome in ("killed", "waived"):
                killed += 1
            else:
                failed += 1

    with open(os.path.join(build_dir, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tline\toutcome\tdetail\n")
        for result in results:
            handle.write("\t".join(result) + "\n")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
