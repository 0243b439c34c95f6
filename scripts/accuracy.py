#!/usr/bin/env python3
"""Run every point of the accuracy campaign and print its table."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bench  # noqa: E402

SIGNALS = ["e1", "e5a"]
LEVELS = [30, 40, 50]
CHANNELS = ["one", "two"]
DISCRIMINATORS = ["eml", "hrc"]
FIELDS = re.compile(
    r"^ACCURACY (\S+) hw_rmse=(\S+) model_rmse=(\S+) ratio=(\S+) cn0=(\S+) cn0_ref=(\S+) "
    r"cn0_error=(\S+) model_cn0=(\S+) hw_bias=(\S+) model_bias=(\S+) difference=(\S+) "
    r"records=(\d+) dumps=(\d+) result=(PASS|FAIL)$")


def run_point(binary, root, log_dir, test, seed, timeout):
    """Run one simulation. Returns (test, rows, problem, seconds)."""
    log_path = os.path.join(log_dir, f"{test}_{seed}.log")
    command = [binary, f"+test={test}", f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{os.path.join(log_dir, f'{test}_{seed}.dat')}"]
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout)
        except subprocess.TimeoutExpired:
            return test, [], f"timeout after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start

    rows = []
    with open(log_path, errors="replace") as log:
        lines = [text.strip() for text in log]
    for text in lines:
        if text.startswith("ACCURACY "):
            match = FIELDS.match(text)
            if not match:
                return test, [], f"unparsed line '{text[:80]}'", seconds
            rows.append(match.groups())
    expected = {f"{test}_{name}" for name in DISCRIMINATORS}
    if {row[0] for row in rows} != expected:
        return test, rows, f"missing figures (log: {os.path.relpath(log_path)})", seconds

    # A point that misses its target stops the run with an error of its own;
    # any other error means that the figures cannot be trusted.
    misses = sum(1 for row in rows if row[-1] == "FAIL")
    errors = [text for text in lines if text.startswith("ERROR:")]
    other = [text for text in errors if "misses its target" not in text]
    if other or (result.returncode != 0 and not misses):
        reason = other[0] if other else f"exit code {result.returncode}"
        return test, rows, f"{reason[:100]} (log: {os.path.relpath(log_path)})", seconds
    return test, rows, "", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/accuracy")
    parser.add_argument("--cache")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--points", nargs="*", help="only these points, e.g. e1_40_one")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    mdir = os.path.join(os.path.abspath(options.build), "accuracy")
    cores = bench.Cores(options.jobs)
    cache = options.cache or os.path.join(os.path.abspath(options.build), "ccache")
    ok, message = bench.build(root, "accuracy", mdir, cores, cache)
    print(f"{'BUILD' if ok else 'FAIL '} accuracy: {message}", flush=True)
    if not ok:
        return 2

    tests = [f"{signal}_{level}_{channel}" for signal in SIGNALS for level in LEVELS
             for channel in CHANNELS]
    if options.points:
        tests = [test for test in tests if test in options.points]
    binary = os.path.join(mdir, "Vtb_accuracy")
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        results = list(pool.map(
            lambda test: run_point(binary, root, mdir, test, options.seed, options.timeout),
            tests))

    header = (f"{'point':<18} {'hw RMSE':>9} {'model RMSE':>10} {'ratio':>6} {'hw-model':>9} "
              f"{'C/N0':>6} {'ref':>6} {'error':>6}  result")
    print(header)
    print("-" * len(header))
    unmeasured = 0
    misses = 0
    for test, rows, problem, seconds in results:
        for row in sorted(rows):
            name, hw_rmse, model_rmse, ratio, cn0, reference, error = row[:7]
            difference = row[10]
            print(f"{name:<18} {float(hw_rmse):>9.5f} {float(model_rmse):>10.5f} "
                  f"{float(ratio):>6.3f} {float(difference):>9.5f} {float(cn0):>6.2f} "
                  f"{float(reference):>6.2f} {float(error):>+6.2f}  {row[-1]}")
            misses += row[-1] == "FAIL"
        if problem:
            unmeasured += 1
            print(f"{test:<18} not measured: {problem}")
    print(f"{sum(len(rows) for _, rows, _, _ in results)} points, {misses} missed, "
          f"{unmeasured} runs not measured, seed {options.seed}")
    if unmeasured:
        return 2
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
