#!/usr/bin/env python3
"""Build the full-size acquisition bench and run its SEARCH_CYCLES measurement."""

import argparse
import importlib.util
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BENCH = "top_acq_full"


def load_bench_script():
    spec = importlib.util.spec_from_file_location("bench", os.path.join(ROOT, "scripts", "bench.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/top_acq_full")
    parser.add_argument("--cache", help="ccache store, by default inside the build folder")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    bench = load_bench_script()
    build_dir = os.path.abspath(options.build)
    mdir = os.path.join(build_dir, BENCH)
    cache_dir = options.cache or os.path.join(build_dir, "ccache")
    cores = bench.Cores(options.jobs)

    ok, message = bench.build(ROOT, BENCH, mdir, cores, cache_dir)
    print(f"{'BUILD' if ok else 'FAIL '} {BENCH}: {message}", flush=True)
    if not ok:
        return 1

    log_path = os.path.join(mdir, f"search_cycles_{options.seed}.log")
    status, reason, seconds = bench.run(ROOT, mdir, BENCH, "search_cycles", str(options.seed),
                                        options.timeout, log_path)
    with open(log_path, errors="replace") as log:
        for text in log:
            if text.startswith("SEARCH_CYCLES") or text.startswith("job:"):
                print(text.rstrip())
    label = f"{BENCH} search_cycles seed={options.seed}"
    if status == "pass":
        print(f"PASS  {label} ({seconds:.1f} s)")
        return 0
    print(f"FAIL  {label}: {reason} ({seconds:.1f} s, log {os.path.relpath(log_path, ROOT)})")
    return 1


if __name__ == "__main__":
    sys.exit(main())
