#!/usr/bin/env python3
"""Build every Verilator bench named in dv/*/tests.list and run its tests."""

import argparse
import glob
import heapq
import os
import re
import select
import shutil
import subprocess
import sys
import threading
import time

# The generated C++ is cut into files and functions of bounded size, so that
# the compile spreads over the cores and no single file holds up a build.
SPLIT_STATEMENTS = 20000
SPLIT_FUNCTION_STATEMENTS = 2000

# Verilator cannot cut a coroutine, so a testbench's initial process, with
# every task it calls inlined, stays one function of up to 20 MB. gcc needs
# many minutes for it at -O1 and about a minute at -O0, and that code only
# drives the test, so such a file is compiled like the run-once code, at -O0.
OPTIMIZE_FAST = "-O1"
OPTIMIZE_SLOW = "-O0"
HUGE_FILE_BYTES = 4_000_000
FUNCTION_START = re.compile(r"^(\w+) \w+\(.*\) \{$")


# A line of a bench's log that reports an error, and the wider set of lines
# that report a failure in a run's or a check's log
ERROR_WORDS = r"ERROR:|%Error|%Fatal"
ERROR_LINE = re.compile(rf"(\[\d+\]\s*)?({ERROR_WORDS})")
FAILURE_LINE = re.compile(rf"(\[\d+\]\s*)?({ERROR_WORDS}|FAIL\b|Traceback)")


def split_known(text):
    """Split a list line into its words and the pattern after the word
    "known", or None when the line has no such word."""
    match = re.search(r"(^|\s)known(\s+(.*))?$", text)
    if match is None:
        return text.split(), None
    return text[:match.start()].split(), (match.group(3) or "").strip()


def known_pattern(text):
    """Compile the pattern of a known line, or raise ValueError."""
    if not text:
        raise ValueError("known without the failure it expects")
    try:
        return re.compile(text)
    except re.error as error:
        raise ValueError(f"bad pattern ({error})") from error


def known_failure(status, log_path, pattern):
    """Whether a known run or check ended in the failure that its line names.

    It must have failed, not timed out or failed to start, and its log must
    hold at least one failure line, every one of which matches the pattern.
    Any other outcome, such as a new assertion, a watchdog, a crash without
    a message or a pass, fails it, and so does a run whose bench was never
    built, which has no log."""
    if status != "fail" or log_path is None:
        return False
    try:
        with open(log_path, errors="replace") as log:
            failures = [text.strip() for text in log if FAILURE_LINE.match(text.strip())]
    except OSError:
        return False
    return bool(failures) and all(pattern.search(text) for text in failures)


def known_reason(status, reason, entry):
    """Reason of a failed run or check, given its known line (pattern,
    place) or None. A known run that passes fails, because its line and the
    README's known issue no longer hold."""
    if entry is None:
        return reason
    if status == "pass":
        return f"passed, so its known line {entry[1]} is stale"
    return f"{reason}, not the known failure"


def read_tests(root, known=None, list_name="tests.list"):
    """Return (runs, problems) from the tests.list files under dv/, or from
    the long.list files of the runs kept outside CI.

    A line may end in the word "known" and a regular expression: the run is a
    known failure, listed in the README's known issues, and every failure
    line of its log must match the expression. Its runs are left out unless
    a dict is passed in `known`, which then maps them to their patterns and
    list lines ("dv/top_acq/tests.list:2")."""
    runs = []
    problems = []
    for path in sorted(glob.glob(os.path.join(root, "dv", "*", list_name))):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.split("#", 1)[0].strip()
                if not text:
                    continue
                fields, pattern = split_known(text)
                relative = os.path.relpath(path, root)
                if len(fields) != 3 or not fields[2].isdigit():
                    problems.append(f"{relative}:{number}: malformed line '{text}'")
                    continue
                if pattern is not None:
                    if known is None:
                        continue
                    try:
                        known[tuple(fields)] = (known_pattern(pattern), f"{relative}:{number}")
                    except ValueError as error:
                        problems.append(f"{relative}:{number}: {error}")
                        continue
                runs.append(tuple(fields))
    return runs, problems


def read_checks(root, known):
    """Return (checks, problems) from dv/checks.list, the Python checks that
    run beside the benches. Each line names a script and its arguments, and
    may end in "known" and a pattern as a run does. A check is a tuple of
    those words."""
    checks = []
    problems = []
    path = os.path.join(root, "dv", "checks.list")
    if not os.path.isfile(path):
        return checks, problems
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields, pattern = split_known(text.split("#", 1)[0].strip())
            if not fields and pattern is None:
                continue
            if not fields or not fields[0].endswith(".py") or \
                    not os.path.isfile(os.path.join(root, fields[0])):
                problems.append(f"dv/checks.list:{number}: bad line '{text.strip()}'")
                continue
            if pattern is not None:
                try:
                    known[tuple(fields)] = (known_pattern(pattern), f"dv/checks.list:{number}")
                except ValueError as error:
                    problems.append(f"dv/checks.list:{number}: {error}")
                    continue
            checks.append(tuple(fields))
    return checks, problems


def run_process(command, timeout=None, **options):
    """Run a command like subprocess.run and return (exit code, CPU seconds),
    the user and system time of the command and of the children it waited for.
    Raises subprocess.TimeoutExpired after timeout seconds, with the command killed."""
    process = subprocess.Popen(command, **options)
    deadline = None if timeout is None else time.monotonic() + timeout
    pause = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if deadline is not None and time.monotonic() > deadline:
            process.kill()
            os.wait4(process.pid, 0)
            process.returncode = -9
            raise subprocess.TimeoutExpired(command, timeout)
        time.sleep(pause)
        pause = min(0.2, pause * 2)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def check_name(check):
    return os.path.splitext(os.path.basename(check[0]))[0]


def check_label(check):
    return " ".join((check_name(check),) + check[1:])


def run_check(root, check, timeout, log_path):
    """Run one check. Returns (status, reason, seconds); it passes on exit code 0."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run([sys.executable, *check], cwd=root, stdout=log,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout", f"timeout after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    if result.returncode != 0:
        return "fail", f"exit code {result.returncode}", seconds
    return "pass", "", seconds


class Parts(dict):
    """Part of each test, with the part named by "*" for every test not listed."""

    default = None

    def get(self, test, fallback=None):
        return dict.get(self, test, self.default if self.default else fallback)

    def names(self):
        """Part names in the order of their list."""
        listed = list(dict.fromkeys(self.values()))
        return listed + [self.default] if self.default and self.default not in listed else listed


def read_parts(root, bench):
    """Return {test: part} from dv/<bench>/parts.list, or None if the bench has none.

    Each line names a part and the tests built into it. A part is built as a
    model of its own with TB_PART and TB_PART_<PART> defined, so that its
    testbench holds only those tests in its initial process, or builds a
    configuration of its own. A part named like regs+sync defines the
    TB_PART_<PART> of each name. A part may name "*" among its tests, and
    then takes every test that no line names."""
    path = os.path.join(root, "dv", bench, "parts.list")
    if not os.path.isfile(path):
        return None
    parts = Parts()
    relative = os.path.relpath(path, root)
    with open(path) as handle:
        for text in handle:
            fields = text.split("#", 1)[0].split()
            for test in fields[1:]:
                if test == "*":
                    if parts.default is not None:
                        raise ValueError(f"{relative}: two parts take the other tests")
                    parts.default = fields[0]
                    continue
                if test in parts:
                    raise ValueError(f"{relative}: {test} is in two parts")
                parts[test] = fields[0]
    return parts


class TimeRecord:
    """Build and run times of the last run, kept beside the models so that the
    next run starts the longest builds and runs first."""

    def __init__(self, build_dir):
        self.path = os.path.join(build_dir, "times.tsv")
        self.seconds = {}
        if os.path.isfile(self.path):
            with open(self.path) as handle:
                for text in handle:
                    fields = text.split()
                    if len(fields) >= 2:
                        try:
                            self.seconds[tuple(fields[:-1])] = float(fields[-1])
                        except ValueError:
                            pass

    def get(self, key, default=None):
        return self.seconds.get(tuple(key), default)

    def set(self, key, seconds):
        self.seconds[tuple(key)] = seconds

    def save(self):
        with open(self.path, "w") as handle:
            for key, seconds in sorted(self.seconds.items()):
                handle.write(" ".join(key) + f" {seconds:.1f}\n")


class Cores:
    """Core tokens shared by compile jobs and test runs.

    The tokens sit in a pipe that GNU make reads as its jobserver, so each
    bench's compile takes whatever cores are free and hands them back job by
    job. A make holds one token of ours for its first job."""

    def __init__(self, count):
        self.count = max(1, count)
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * self.count)
        self.lock = threading.Condition()
        self.waiting = []
        self.order = 0

    def take(self, priority=0.0):
        """Wait for a token. Of our own threads, the one of highest priority
        (then the first to ask) reads the pipe, so that a long run is not held
        up by the start of short builds. A make's own jobs read it directly."""
        with self.lock:
            self.order += 1
            entry = (-priority, self.order)
            heapq.heappush(self.waiting, entry)
            while self.waiting[0] != entry:
                self.lock.wait()
        # make switches the pipe to non-blocking reads, so wait with select
        while True:
            select.select([self.read_fd], [], [])
            try:
                if os.read(self.read_fd, 1):
                    break
            except BlockingIOError:
                pass
        with self.lock:
            heapq.heappop(self.waiting)
            self.lock.notify_all()

    def give(self):
        while True:
            try:
                os.write(self.write_fd, b"+")
                return
            except BlockingIOError:
                select.select([], [self.write_fd], [])

    def make_env(self, env):
        env["MAKEFLAGS"] = f"-j{self.count} --jobserver-auth={self.read_fd},{self.write_fd}"
        return env


def cache_env(env, cache_dir):
    """Compile through ccache, if installed, with its store in cache_dir.

    The mutant trees differ in path only, so paths are left out of the hash,
    and the timestamps of freshly generated headers are not held against a hit."""
    if not cache_dir or not shutil.which("ccache"):
        return env
    env["OBJCACHE"] = "ccache"
    env["CCACHE_DIR"] = os.path.abspath(cache_dir)
    env["CCACHE_NOHASHDIR"] = "1"
    env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    env["CCACHE_MAXSIZE"] = "20G"
    env.setdefault("CCACHE_TEMPDIR", os.path.join(os.path.abspath(cache_dir), "tmp"))
    return env


def longest_function_kind(path):
    """Return type of the longest function in a generated file."""
    longest = (0, "")
    kind, start = "", 0
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle):
            match = FUNCTION_START.match(text)
            if match:
                longest = max(longest, (number - start, kind))
                kind, start = match.group(1), number
        longest = max(longest, (number - start, kind))
    return longest[1]


def write_makefile(mdir, bench):
    """Makefile around Verilator's, with our optimization levels."""
    prefix = f"Vtb_{bench}"
    lines = [
        f"include {prefix}.mk",
        f"OPT_FAST = {OPTIMIZE_FAST}",
        f"OPT_SLOW = {OPTIMIZE_SLOW}",
        f"OPT_GLOBAL = {OPTIMIZE_FAST}",
    ]
    for path in sorted(glob.glob(os.path.join(mdir, f"{prefix}_*.cpp"))):
        if os.path.getsize(path) < HUGE_FILE_BYTES or path.endswith("__Slow.cpp"):
            continue
        if longest_function_kind(path) != "VlCoroutine":
            continue
        target = os.path.basename(path)[:-len(".cpp")] + ".o"
        lines.append(f"{target}: OPT_FAST = $(OPT_SLOW)")
        lines.append(f"{target}: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)")
        lines.append(f"{target}: {prefix}__pch.h.slow.gch")
    path = os.path.join(mdir, "bench.mk")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def build(root, bench, mdir, cores, cache_dir=None, part=None, priority=0.0):
    """Verilate and compile one bench, or one part of it. Returns (ok, message)."""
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

    # Elaboration checks stay errors, although other warnings do not stop a bench
    verilate = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
        "-Werror-USERERROR", "-Werror-USERFATAL",
        "--coverage-line", "--coverage-user",
        "--x-assign", "unique", "--x-initial", "unique",
        "--output-split", str(SPLIT_STATEMENTS),
        "--output-split-cfuncs", str(SPLIT_FUNCTION_STATEMENTS),
        "--output-groups", "0",
        "-Irtl/pkg",
        "-f", "rtl/bz_gnss.f",
        "-f", "dv/ram_models/files.f",
        "-f", f"dv/{bench}/files.f",
        "--top-module", f"tb_{bench}",
        "-Mdir", mdir,
    ]
    if part:
        verilate += ["+define+TB_PART"]
        verilate += [f"+define+TB_PART_{name.upper()}" for name in part.split("+")]
    compile_command = ["make", "-C", mdir, "-f", "bench.mk", f"Vtb_{bench}"]
    env = cache_env(cores.make_env(dict(os.environ)), cache_dir)

    cores.take(priority)
    try:
        with open(log_path, "w") as log:
            start = time.monotonic()
            log.write(" ".join(verilate) + "\n")
            log.flush()
            returncode, verilate_cpu = run_process(verilate, cwd=root, stdout=log,
                                                   stderr=subprocess.STDOUT,
                                                   stdin=subprocess.DEVNULL)
            verilated = time.monotonic()
            compile_cpu = 0.0
            if returncode == 0:
                write_makefile(mdir, bench)
                log.write(" ".join(compile_command) + "\n")
                log.flush()
                returncode, compile_cpu = run_process(
                    compile_command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                    stdin=subprocess.DEVNULL, env=env, pass_fds=(cores.read_fd, cores.write_fd))
            compiled = time.monotonic()
    finally:
        cores.give()
    binary = os.path.join(mdir, f"Vtb_{bench}")
    if returncode != 0 or not os.path.isfile(binary):
        return False, f"build failed (log: {os.path.relpath(log_path)})"
    return True, (f"built in {compiled - start:.0f} s (verilate {verilated - start:.0f} s, "
                  f"compile {compiled - verilated:.0f} s), CPU {verilate_cpu + compile_cpu:.0f} s "
                  f"(verilate {verilate_cpu:.0f} s)")


def model_size(mdir):
    """Bytes of generated C++, a measure of how slowly a bench runs."""
    return sum(os.path.getsize(path) for path in glob.glob(os.path.join(mdir, "*.cpp")))


def run(root, mdir, bench, test, seed, timeout, log_path, plusargs=(), usage=None):
    """Run one test. Returns (status, reason, seconds), and puts the CPU
    seconds of the run in usage["cpu"] when a dict is passed.

    The status is "pass", "fail" (the test itself failed, the watchdog
    included), "timeout" or "error" (the binary could not start). The
    coverage data goes beside the log, under the same name."""
    binary = os.path.join(mdir, f"Vtb_{bench}")
    coverage = os.path.splitext(log_path)[0] + ".dat"
    if os.path.exists(coverage):
        os.remove(coverage)
    command = [
        binary, f"+test={test}", f"+seed={seed}",
        "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
        f"+verilator+coverage+file+{coverage}", *plusargs,
    ]
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            returncode, cpu = run_process(command, timeout, cwd=root, stdout=log,
                                          stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
        except subprocess.TimeoutExpired:
            return "timeout", f"timeout after {timeout} s", time.monotonic() - start
        except OSError as error:
            return "error", f"cannot start ({error.strerror})", time.monotonic() - start
    seconds = time.monotonic() - start
    if usage is not None:
        usage["cpu"] = cpu

    with open(log_path, errors="replace") as log:
        lines = [text.strip() for text in log]
    expected = f"TEST PASSED {bench} {test} seed={seed}"
    errors = [text for text in lines if ERROR_LINE.match(text)]
    if returncode != 0:
        return "fail", f"exit code {returncode}", seconds
    if errors:
        return "fail", errors[0][:100], seconds
    if expected not in lines:
        return "fail", "no TEST PASSED line", seconds
    return "pass", "", seconds


class Scheduler:
    """Builds benches and runs their tests on a shared set of cores.

    Every bench starts building at once, the one whose build and longest run
    took longest last time first. A bench's runs join the queue as soon as its
    own build is done, and the queue hands out the runs that took longest last
    time first. Runs without a time go ahead of those, the largest model
    first, in the order of its list."""

    def __init__(self, cores):
        self.cores = cores
        self.lock = threading.Condition()
        self.queue = []
        self.pending_builds = 0
        self.active = 0
        self.order = 0

    def add_build(self, work, on_done):
        """Run work() on its own thread, then on_done(result), which may add runs."""
        with self.lock:
            self.pending_builds += 1

        def body():
            result = work()
            with self.lock:
                on_done(result)
                self.pending_builds -= 1
                self.lock.notify_all()

        threading.Thread(target=body, daemon=True).start()

    def add_run(self, priority, expected, work):
        """Queue work(), which runs holding one core, highest priority (a tuple)
        first. It asks for its core with its expected seconds. Call with the
        lock held."""
        self.order += 1
        heapq.heappush(self.queue, (tuple(-key for key in priority), self.order, expected, work))
        self.lock.notify_all()

    def wait(self):
        """Hand out queued runs until every build is done and every run has ended."""
        while True:
            with self.lock:
                while not self.queue and (self.pending_builds or self.active):
                    self.lock.wait()
                if not self.queue:
                    return
                expected = self.queue[0][2]
            self.cores.take(expected)
            with self.lock:
                _, _, _, work = heapq.heappop(self.queue)
                self.active += 1
            threading.Thread(target=self._run, args=(work,), daemon=True).start()

    def _run(self, work):
        try:
            work()
        finally:
            self.cores.give()
            with self.lock:
                self.active -= 1
                self.lock.notify_all()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--benches", nargs="*", help="only these benches")
    parser.add_argument("--tests", nargs="*", help="only these tests")
    parser.add_argument("--cache", help="ccache store, by default inside the build folder")
    parser.add_argument("--list", default="tests.list",
                        help="run list in each bench folder, long.list for the runs outside CI")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    build_dir = os.path.abspath(options.build)
    known = {}
    runs, problems = read_tests(root, known, options.list)
    if options.benches is not None:
        runs = [fields for fields in runs if fields[0] in options.benches]
    if options.tests is not None:
        runs = [fields for fields in runs if fields[1] in options.tests]
    # Checks run in a whole run of the CI list, or when --tests names them
    checks = []
    if options.list == "tests.list" and options.benches is None:
        checks, check_problems = read_checks(root, known)
        problems += check_problems
        if options.tests is not None:
            checks = [check for check in checks if check_name(check) in options.tests]
    for problem in problems:
        print(f"FAIL  {problem}", flush=True)

    # Keep a merged copy of the run list beside the results
    os.makedirs(build_dir, exist_ok=True)
    with open(os.path.join(build_dir, "tests.list"), "w") as merged:
        merged.writelines(" ".join(fields) + "\n" for fields in runs)

    cores = Cores(options.jobs)
    scheduler = Scheduler(cores)
    cache_dir = options.cache or os.path.join(build_dir, "ccache")
    record = TimeRecord(build_dir)
    counts = {"passed": 0, "failed": len(problems), "known": 0}

    # Outcome of each run, which the coverage and mutant stages read
    results_path = os.path.join(build_dir, "results.tsv")
    if os.path.exists(results_path):
        os.remove(results_path)
    start = time.monotonic()

    def report(fields, status, reason, seconds, cpu=None, log_path=None):
        bench, test, seed = fields
        label = f"{bench} {test} seed={seed}"
        cpu_text = "" if cpu is None else f", CPU {cpu:.1f} s"
        with scheduler.lock:
            if seconds > 0 and status != "error":
                record.set(fields, seconds)
                record.save()
            with open(results_path, "a") as results:
                results.write(f"{bench}\t{test}\t{seed}\t{status}\t{seconds:.1f}\n")
            entry = known.get(fields)
            if status == "pass" and entry is None:
                counts["passed"] += 1
                print(f"PASS  {label} ({seconds:.1f} s{cpu_text})", flush=True)
            elif entry is not None and known_failure(status, log_path, entry[0]):
                counts["known"] += 1
                print(f"KNOWN {label}: {reason} (known issue, not counted)", flush=True)
            else:
                counts["failed"] += 1
                print(f"FAIL  {label}: {known_reason(status, reason, entry)} "
                      f"({seconds:.1f} s{cpu_text})", flush=True)

    def report_check(check, status, reason, seconds, log_path):
        name = check_label(check)
        with scheduler.lock:
            record.set(("check",) + tuple(name.split()), seconds)
            record.save()
            entry = known.get(check)
            if status == "pass" and entry is None:
                counts["passed"] += 1
                print(f"PASS  check {name} ({seconds:.1f} s)", flush=True)
            elif entry is not None and known_failure(status, log_path, entry[0]):
                counts["known"] += 1
                print(f"KNOWN check {name}: {reason} (known issue, not counted)", flush=True)
            else:
                counts["failed"] += 1
                print(f"FAIL  check {name}: {known_reason(status, reason, entry)} "
                      f"({seconds:.1f} s, log: {os.path.relpath(log_path)})", flush=True)

    def label(key):
        bench, part = key
        return f"{bench}/{part}" if part else bench

    # One model per bench, or per part of a bench that is built in parts
    models = {}
    part_order = {}
    for bench in sorted({fields[0] for fields in runs}):
        try:
            parts = read_parts(root, bench)
            if parts is not None:
                for index, part in enumerate(parts.names()):
                    part_order[(bench, part)] = index
        except ValueError as error:
            for fields in runs:
                if fields[0] == bench:
                    report(fields, "fail", str(error), 0.0)
            continue
        for fields in runs:
            if fields[0] != bench:
                continue
            part = parts.get(fields[1]) if parts is not None else None
            if parts is not None and part is None:
                report(fields, "fail", f"in no part of dv/{bench}/parts.list", 0.0)
                continue
            models.setdefault((bench, part), []).append(fields)

    def queue_runs(bench, part, mdir, result, seconds):
        ok, message = result
        elapsed = time.monotonic() - start
        name = label((bench, part))
        print(f"{'BUILD' if ok else 'FAIL '} {name}: {message}, done at {elapsed:.0f} s",
              flush=True)
        if ok:
            record.set((name, "build"), seconds)
        size = model_size(mdir) if ok else 0
        for fields in models[(bench, part)]:
            if not ok:
                report(fields, "fail", f"bench not built ({message})", 0.0)
                continue
            _, test, seed = fields
            log_path = os.path.join(mdir, f"{test}_{seed}.log")

            def work(fields=fields, test=test, seed=seed, log_path=log_path):
                usage = {}
                try:
                    outcome = run(root, mdir, bench, test, seed, options.timeout, log_path,
                                  usage=usage)
                except Exception as error:  # a script fault fails the run, never skips it
                    outcome = ("error", f"bench script: {error!r}", 0.0)
                report(fields, *outcome, usage.get("cpu"), log_path)

            last = record.get(fields)
            scheduler.add_run((last is None, last or 0.0, size), last or 0.0, work)

    # A build asks for its first core with the time of its build and longest
    # run, or ahead of every run when that is not known
    def timed_build(bench, part, mdir):
        began = time.monotonic()
        last = record.get((label((bench, part)), "build"))
        if last is None:
            priority = float("inf")
        else:
            priority = last + max(record.get(fields, 0.0) for fields in models[(bench, part)])
        result = build(root, bench, mdir, cores, cache_dir, part, priority)
        return result, time.monotonic() - began

    # The model whose build and longest run took longest last time starts
    # first. Without times for every model, the largest testbench starts
    # first, and the parts of a bench in the order of their list.
    def testbench_bytes(bench):
        paths = glob.glob(os.path.join(root, "dv", bench, "*.sv*"))
        return sum(os.path.getsize(path) for path in paths)

    timed = all(record.get((label(key), "build")) is not None for key in models)

    def build_order(key):
        if timed:
            longest = max(record.get(fields, 0.0) for fields in models[key])
            return (-(record.get((label(key), "build")) + longest), label(key))
        return (-testbench_bytes(key[0]), key[0], part_order.get(key, 0))

    for bench, part in sorted(models, key=build_order):
        mdir = os.path.join(build_dir, bench, part) if part else os.path.join(build_dir, bench)
        scheduler.add_build(
            lambda bench=bench, part=part, mdir=mdir: timed_build(bench, part, mdir),
            lambda outcome, bench=bench, part=part, mdir=mdir: queue_runs(
                bench, part, mdir, *outcome))

    # A check holds one core, like a run
    os.makedirs(os.path.join(build_dir, "checks"), exist_ok=True)
    for check in checks:
        name = check_label(check)
        log_path = os.path.join(build_dir, "checks", re.sub(r"[^\w.]+", "_", name) + ".log")

        def check_work(check=check, log_path=log_path):
            try:
                outcome = run_check(root, check, options.timeout, log_path)
            except Exception as error:  # a script fault fails the check, never skips it
                outcome = ("error", f"bench script: {error!r}", 0.0)
            report_check(check, *outcome, log_path)

        last = record.get(("check",) + tuple(name.split()))
        with scheduler.lock:
            scheduler.add_run((last is None, last or 0.0, 0), last or 0.0, check_work)
    scheduler.wait()
    record.save()

    if not runs and not checks:
        print("FAIL  no test runs listed in dv/*/tests.list")
        counts["failed"] += 1
    if counts["known"]:
        print(f"{counts['known']} known failures, listed in the README's known issues")
    print(f"test stage took {time.monotonic() - start:.0f} s on {cores.count} cores")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
