#!/usr/bin/env python3
"""Run the accuracy campaign over several seeds and print its pooled table."""

import argparse
import math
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
PILOT_TRACKERS = ["eml", "hrc"]
DATA_TRACKERS = ["1ms", "20ms"]
LONG_POINTS = ["e1_40_long", "e5a_30_long", "e5a_50_long"]
RATIO_LIMIT = 1.10
CN0_LIMIT = 1.0
PATH2_DELAY = 0.1
PATH2_AMPLITUDE = 0.5
SEGMENT = re.compile(
    r"^SEGMENT (\S+) (\d+) (\d+) (\S+) (\S+) (\S+) (\S+) (\S+) (\S+) (\S+)$")
FIELDS = re.compile(
    r"^ACCURACY (\S+) hw_rmse=(\S+) model_rmse=(\S+) ratio=(\S+) low=(\S+) high=(\S+) "
    r"segments=(\d+) cn0=(\S+) cn0_ref=(\S+) cn0_error=(\S+) model_cn0=(\S+) hw_bias=(\S+) "
    r"model_bias=(\S+) difference=(\S+) records=(\d+) dumps=(\d+) result=(PASS|FAIL)$")
T_TABLE = [12.706, 4.303, 3.182, 2.776, 2.571, 2.447, 2.365, 2.306, 2.262, 2.228,
           2.201, 2.179, 2.160, 2.145, 2.131, 2.120, 2.110, 2.101, 2.093, 2.086,
           2.080, 2.074, 2.069, 2.064, 2.060, 2.056, 2.052, 2.048, 2.045, 2.042]


def all_points():
    points = [f"{signal}_{level}_{channel}" for signal in SIGNALS for level in LEVELS
              for channel in CHANNELS]
    return points + LONG_POINTS + [f"ca_{level}_one" for level in LEVELS]


def trackers(point):
    if point.startswith("ca_"):
        return DATA_TRACKERS
    if point.startswith("e5a_") and point.endswith("_long"):
        return ["2ms", "4ms"]
    return PILOT_TRACKERS


def run_length(point):
    """Rough periods per run, from the records and settling of the bench."""
    slow = 80 if "_30_" in point else 40 if point.startswith("ca_") or point == "e1_40_long" else 20
    settle = 5 if point.startswith("ca_") else 3
    return (settle + 10) * slow


def student_t(freedom):
    """Upper 97.5% point of Student's t, as the bench takes it."""
    if freedom <= len(T_TABLE):
        return T_TABLE[freedom - 1]
    z = 1.959964
    return (z + (z ** 3 + z) / (4 * freedom)
            + (5 * z ** 5 + 16 * z ** 3 + 3 * z) / (96 * freedom ** 2))


def correlation(boc, offset):
    """Normalized correlation of the chip shape at an offset in chips."""
    x = abs(offset)
    if x >= 1:
        return 0.0
    if not boc:
        return 1 - x
    return 1 - 3 * x if x <= 0.5 else x - 1


def build(root, mdir, cores, cache_dir):
    """Verilate and compile the bench as bench.build does, without coverage.

    The campaign runs for the better part of an hour and needs no coverage,
    and the counters slow the simulation down."""
    os.makedirs(mdir, exist_ok=True)
    log_path = os.path.join(mdir, "build.log")
    verilate = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
        "--x-assign", "unique", "--x-initial", "unique",
        "--output-split", str(bench.SPLIT_STATEMENTS),
        "--output-split-cfuncs", str(bench.SPLIT_FUNCTION_STATEMENTS),
        "--output-groups", "0",
        "-Irtl/pkg", "-f", "rtl/bz_gnss.f", "-f", "dv/ram_models/files.f",
        "-f", "dv/accuracy/files.f", "--top-module", "tb_accuracy", "-Mdir", mdir,
    ]
    compile_command = ["make", "-C", mdir, "-f", "bench.mk", "Vtb_accuracy"]
    env = bench.cache_env(cores.make_env(dict(os.environ)), cache_dir)
    start = time.monotonic()
    cores.take(0.0)
    try:
        with open(log_path, "w") as log:
            log.write(" ".join(verilate) + "\n")
            log.flush()
            result = subprocess.run(verilate, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL)
            if result.returncode == 0:
                bench.write_makefile(mdir, "accuracy")
                log.write(" ".join(compile_command) + "\n")
                log.flush()
                result = subprocess.run(compile_command, cwd=root, stdout=log,
                                        stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                        env=env, pass_fds=(cores.read_fd, cores.write_fd))
    finally:
        cores.give()
    if result.returncode != 0 or not os.path.isfile(os.path.join(mdir, "Vtb_accuracy")):
        return False, f"build failed (log: {os.path.relpath(log_path)})"
    return True, f"built in {time.monotonic() - start:.0f} s"


def run_point(binary, root, log_dir, point, seed, timeout, extra):
    """Run one simulation. Returns (point, seed, segments, problem, seconds)."""
    log_path = os.path.join(log_dir, f"{point}_{seed}.log")
    command = [binary, f"+test={point}", f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"]
    command += extra
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout)
        except subprocess.TimeoutExpired:
            return point, seed, {}, f"timeout after {timeout} s", time.monotonic() - start
    return read_log(log_path, point, seed, result.returncode, time.monotonic() - start)


def read_log(log_path, point, seed, returncode, seconds):
    """Segments of one run from its log. returncode None means unknown."""
    if not os.path.isfile(log_path):
        return point, seed, {}, "no log", seconds

    segments = {f"{point}_{name}": [] for name in trackers(point)}
    reported = set()
    with open(log_path, errors="replace") as log:
        lines = [text.strip() for text in log]
    where = f"(log: {os.path.relpath(log_path)})"
    for text in lines:
        if text.startswith("SEGMENT "):
            match = SEGMENT.match(text)
            if not match or match.group(1) not in segments:
                return point, seed, {}, f"unparsed line '{text[:80]}' {where}", seconds
            values = [int(match.group(3))] + [float(value) for value in match.groups()[3:]]
            segments[match.group(1)].append(values)
        elif text.startswith("ACCURACY "):
            match = FIELDS.match(text)
            if not match:
                return point, seed, {}, f"unparsed line '{text[:80]}' {where}", seconds
            reported.add(match.group(1))
    if reported != set(segments) or not all(len(rows) >= 2 for rows in segments.values()):
        return point, seed, {}, f"missing figures {where}", seconds

    # A seed that misses on its own stops with an error of its own, which
    # the pooled figures decide on; any other error means that the figures
    # cannot be trusted.
    errors = [text for text in lines if text.startswith("ERROR:")]
    other = [text for text in errors if "misses its target" not in text]
    if returncode is None and not any(text.startswith(("TEST PASSED", "%Fatal", "[")) and
                                      ("PASSED" in text or "errors in accuracy" in text)
                                      for text in lines):
        return point, seed, {}, f"run did not end {where}", seconds
    if other or (returncode not in (0, None) and not errors):
        reason = other[0] if other else f"exit code {returncode}"
        return point, seed, {}, f"{reason[:100]} {where}", seconds
    return point, seed, segments, "", seconds


def pooled(name, rows):
    """Figures of one channel over the segments of every seed."""
    count = sum(row[0] for row in rows)
    hw_square = sum(row[1] for row in rows)
    model_square = sum(row[2] for row in rows)
    difference_square = sum(row[3] for row in rows)
    model_bias = sum(row[5] for row in rows) / count
    k = len(rows)
    ratio_square = hw_square / model_square
    spread = sum((row[1] - ratio_square * row[2]) ** 2 for row in rows)
    half_width = student_t(k - 1) * math.sqrt(k / (k - 1) * spread) / model_square

    point = name.rsplit("_", 1)[0]
    signal, level, channel = point.split("_")
    boc = signal == "e1"
    share_db = 0.0 if signal == "ca" else 10 * math.log10(2)
    period_db = 10 * math.log10(125e3 / 128)
    reference = float(level)
    if channel == "two":
        reference += 20 * math.log10(correlation(boc, model_bias)
                                     + PATH2_AMPLITUDE * correlation(boc, model_bias
                                                                     + PATH2_DELAY))
    cn0 = sum(row[6] for row in rows) / count + period_db + share_db
    model_cn0 = sum(row[7] for row in rows) / count + period_db + share_db
    ratio = math.sqrt(ratio_square)
    error = cn0 - reference
    return {
        "name": name,
        "hw_rmse": math.sqrt(hw_square / count),
        "model_rmse": math.sqrt(model_square / count),
        "ratio": ratio,
        "low": math.sqrt(max(0.0, ratio_square - half_width)),
        "high": math.sqrt(ratio_square + half_width),
        "difference": math.sqrt(difference_square / count),
        "cn0": cn0,
        "model_cn0": model_cn0,
        "reference": reference,
        "error": error,
        "segments": k,
        "records": count,
        "pass": ratio <= RATIO_LIMIT and abs(error) <= CN0_LIMIT,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/accuracy")
    parser.add_argument("--cache")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seeds", type=int, nargs="*", default=list(range(1, 4)))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--points", nargs="*", help="only these points, e.g. e1_40_one")
    parser.add_argument("--plusargs", nargs="*", default=[],
                        help="extra bench arguments, e.g. dp_table")
    parser.add_argument("--logs", action="store_true",
                        help="pool the logs of an earlier campaign instead of running")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    mdir = os.path.join(os.path.abspath(options.build), "accuracy")
    if not options.logs:
        cores = bench.Cores(options.jobs)
        cache = options.cache or os.path.join(os.path.abspath(options.build), "ccache")
        ok, message = build(root, mdir, cores, cache)
        print(f"{'BUILD' if ok else 'FAIL '} accuracy: {message}", flush=True)
        if not ok:
            return 2

    points = all_points()
    if options.points:
        unknown = set(options.points) - set(points)
        if unknown:
            print(f"unknown points: {' '.join(sorted(unknown))}")
            return 2
        points = [point for point in points if point in options.points]
    # Longest runs first, so that the pool ends evenly
    runs = [(point, seed) for point in sorted(points, key=run_length, reverse=True)
            for seed in options.seeds]
    binary = os.path.join(mdir, "Vtb_accuracy")
    extra = [f"+{argument}" for argument in options.plusargs]
    start = time.monotonic()
    if options.logs:
        results = [read_log(os.path.join(mdir, f"{point}_{seed}.log"), point, seed, None, 0.0)
                   for point, seed in runs]
    else:
        with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
            results = list(pool.map(
                lambda run: run_point(binary, root, mdir, run[0], run[1], options.timeout,
                                      extra), runs))
    wall = time.monotonic() - start

    collected = {}
    problems = []
    for point, seed, segments, problem, _ in results:
        if problem:
            problems.append(f"{point} seed {seed} not measured: {problem}")
            continue
        for name, rows in segments.items():
            collected.setdefault(name, []).extend(rows)

    header = (f"{'point':<16} {'hw RMSE':>8} {'model':>8} {'ratio':>6} {'95% interval':>13} "
              f"{'hw-model':>8} {'C/N0':>6} {'model':>6} {'ref':>6} {'error':>6} {'segs':>5}  result")
    print(header)
    print("-" * len(header))
    misses = []
    for point in points:
        for tracker in trackers(point):
            name = f"{point}_{tracker}"
            if name not in collected:
                print(f"{name:<16} not measured")
                continue
            figures = pooled(name, collected[name])
            result = "PASS" if figures["pass"] else "FAIL"
            print(f"{name:<16} {figures['hw_rmse']:>8.5f} {figures['model_rmse']:>8.5f} "
                  f"{figures['ratio']:>6.3f} {figures['low']:>6.3f}-{figures['high']:<6.3f} "
                  f"{figures['difference']:>8.5f} {figures['cn0']:>6.2f} "
                  f"{figures['model_cn0']:>6.2f} {figures['reference']:>6.2f} {figures['error']:>+6.2f} "
                  f"{figures['segments']:>5}  {result}")
            if not figures["pass"]:
                misses.append(figures)
    for problem in problems:
        print(problem)
    for figures in misses:
        print(f"miss: {figures['name']} ratio {figures['ratio']:.3f} "
              f"({figures['low']:.3f} to {figures['high']:.3f}), "
              f"C/N0 error {figures['error']:+.2f} dB, model RMSE {figures['model_rmse']:.5f} chip "
              f"and C/N0 error {figures['model_cn0'] - figures['reference']:+.2f} dB")
    cpu = sum(seconds for *_, seconds in results)
    print(f"{sum(len(trackers(point)) for point in points)} points, {len(misses)} missed, "
          f"{len(problems)} runs not measured, seeds {' '.join(map(str, options.seeds))}, "
          f"{wall / 60:.1f} min on {options.jobs} jobs ({cpu / 60:.0f} run-minutes)")
    if problems:
        return 2
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
