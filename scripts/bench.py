#!/usr/bin/env python3
"""Build every Verilator bench named in dv/*/tests.list and run its tests."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time


def read_tests(root, known=None):
    """Return (runs, problems) from the tests.list files under dv/.

    A line may end in the word "known": the run is a known failure, listed
    in the README's known issues. Its runs are left out unless a set is
    passed in `known`, which then receives them as well."""
    runs = []
    problems = []
    for path in sorted(glob.glob(os.path.join(root, "dv", "*", "tests.list"))):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.split("#", 1)[0].strip()
                if not text:
                    continue
                fields = text.split()
                relative = os.path.relpath(path, root)
                is_known = len(fields) == 4 and fields[3] == "known"
                if is_known:
                    fields = fields[:3]
                if len(fields) != 3 or not fields[2].isdigit():
                    problems.append(f"{relative}:{number}: malformed line '{text}'")
                    continue
                if is_known:
                    if known is None:
                        continue
                    known.add(tuple(fields))
                runs.append(tuple(fields))
    return runs, problems


def build(root, bench, mdir, jobs):
    """Verilate and compile one bench. Returns (ok, message)."""
    os.makedirs(mdir, exist_ok=True)
    log_path = os.path.join(mdir, "build.log")
    needed = [
        "rtl/bz_gnss.f",
        "dv/ram_models/files.f",
        f"dv/{bench}/files.f",
        f"dv/{bench}/tb_{bench}.sv",
    ]
    missing = [name for name in needed if not os.path.isfile(os.path.join(root, name))]
    if missing:
        return False, "missing " + ", ".join(missing)

    command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Irtl/pkg",
        "-f", "rtl/bz_gnss.f",
        "-f", "dv/ram_models/files.f",
        "-f", f"dv/{bench}/files.f",
        "--top-module", f"tb_{bench}",
        "-Mdir", mdir,
        "-CFLAGS", "-O1",
        "-j", str(jobs),
    ]
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT)
    binary = os.path.join(mdir, f"Vtb_{bench}")
    if result.returncode != 0 or not os.path.isfile(binary):
        return False, f"build failed (log: {os.path.relpath(log_path)})"
    return True, "built"


def run(root, mdir, bench, test, seed, timeout, log_path):
    """Run one test. Returns (ok, reason, seconds)."""
    binary = os.path.join(mdir, f"Vtb_{bench}")
    command = [
        binary, f"+test={test}", f"+seed={seed}",
        "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
    ]
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(
                command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, timeout=timeout,
            )
        except subprocess.TimeoutExpired:
            return False, f"timeout after {timeout} s", time.monotonic() - start
        except OSError as error:
            return False, f"cannot start ({error.strerror})", time.monotonic() - start
    seconds = time.monotonic() - start

    with open(log_path, errors="replace") as log:
        lines = [text.strip() for text in log]
    expected = f"TEST PASSED {bench} {test} seed={seed}"
    errors = [text for text in lines if re.match(r"(\[\d+\]\s*)?(ERROR:|%Error|%Fatal)", text)]
    if result.returncode != 0:
        return False, f"exit code {result.returncode}", seconds
    if errors:
        return False, errors[0][:100], seconds
    if expected not in lines:
        return False, "no TEST PASSED line", seconds
    return True, "", seconds


def build_all(root, benches, build_dir, cores):
    """Build the benches in parallel, sharing the cores among them."""
    jobs = max(1, cores // max(1, len(benches)))
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(benches))) as pool:
        futures = {
            pool.submit(build, root, bench, os.path.join(build_dir, bench), jobs): bench
            for bench in benches
        }
        for future in concurrent.futures.as_completed(futures):
            built[futures[future]] = future.result()
    return built


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300)
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    build_dir = os.path.abspath(options.build)
    known = set()
    runs, problems = read_tests(root, known)
    for problem in problems:
        print(f"FAIL  {problem}")

    # Keep a merged copy of the run list beside the results
    os.makedirs(build_dir, exist_ok=True)
    with open(os.path.join(build_dir, "tests.list"), "w") as merged:
        merged.writelines(" ".join(fields) + "\n" for fields in runs)

    benches = sorted({bench for bench, _, _ in runs})
    built = build_all(root, benches, build_dir, options.jobs)
    for bench in benches:
        ok, message = built[bench]
        print(f"{'BUILD' if ok else 'FAIL '} {bench}: {message}", flush=True)

    def one(fields):
        bench, test, seed = fields
        ok, message = built[bench]
        if not ok:
            return fields, False, f"bench not built ({message})", 0.0
        mdir = os.path.join(build_dir, bench)
        log_path = os.path.join(mdir, f"{test}_{seed}.log")
        return (fields, *run(root, mdir, bench, test, seed, options.timeout, log_path))

    passed = 0
    failed = len(problems)
    known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for fields, ok, reason, seconds in pool.map(one, runs):
            bench, test, seed = fields
            label = f"{bench} {test} seed={seed}"
            if ok:
                passed += 1
                print(f"PASS  {label} ({seconds:.1f} s)", flush=True)
            elif fields in known:
                known_failed += 1
                print(f"KNOWN {label}: {reason} (known issue, not counted)", flush=True)
            else:
                failed += 1
                print(f"FAIL  {label}: {reason}", flush=True)

    if not runs:
        print("FAIL  no test runs listed in dv/*/tests.list")
        failed += 1
    if known_failed:
        print(f"{known_failed} known failures, listed in the README's known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
