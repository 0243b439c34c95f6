#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the design and run its bench."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
sys.path.insert(0, HERE)

import bench  # noqa: E402
import draw  # noqa: E402
import plant  # noqa: E402


# A model with at least this many rows builds one shared copy for them,
# which costs one cold compile, against one rebuild per row from the cache
SHARED_ROWS = 3


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=shutil.ignore_patterns(".git", "build*", "__pycache__"))


def locate(lines, row):
    """Index of the row's line: its number if the text is still there, else
    the one line that holds the text, else None."""
    number = int(row["line"])
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    if len(found) == 1:
        return found[0]
    return None


def apply(tree, row):
    """Put the new text on the row's line. Returns an error or None."""
    path = os.path.join(tree, row["file"])
    if not os.path.isfile(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    if index is None:
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def elaboration_check(tree, row):
    """(line number, message) of the $error or $fatal in the generate block
    whose condition is the row's mutated line, or None when the line opens no
    such block."""
    with open(os.path.join(tree, row["file"])) as handle:
        lines = handle.readlines()
    index = locate(lines, dict(row, old=row["new"]))
    if index is None or not re.match(r"\s*if\s*\(.*\)\s*begin\s*:", lines[index]):
        return None
    depth = 0
    for number in range(index, len(lines)):
        text = lines[number]
        call = re.search(r"\$(error|fatal)\s*\(", text)
        if call and depth == 1:
            rest = text[call.end():] + "".join(lines[number + 1:number + 3])
            message = re.search(r'"([^"%]*)', rest)
            return number + 1, message.group(1).strip() if message else ""
        depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        if depth <= 0 and number > index:
            return None
    return None


def stopped_on_check(log_path, row, check):
    """True if Verilator stopped on the check's own message and on nothing
    else. Any other error, or a build that got as far as the compiler, is a
    build error and no kill."""
    if check is None or not os.path.isfile(log_path):
        return False
    number, message = check
    with open(log_path) as handle:
        log = handle.read().splitlines()
    errors = [text for text in log if text.startswith("%Error")]
    errors = [text for text in errors if not text.startswith("%Error: Exiting due to")]
    own = re.compile(r"%Error-USER(ERROR|FATAL): " + re.escape(row["file"]) + f":{number}:\\d+: "
                     + re.escape(message))
    return bool(errors) and all(own.match(text) for text in errors)


def bench_tests(key):
    """Runs of a bench key: "bench" for all its tests, "bench:test,test" for some.

    A mutant runs each test on its first listed seed only."""
    bench_name, _, subset = key.partition(":")
    wanted = subset.split(",") if subset else None
    runs, _ = bench.read_tests(ROOT)
    first = {}
    for name, test, seed in runs:
        if name == bench_name and (wanted is None or test in wanted):
            first.setdefault(test, seed)
    return list(first.items())


def bench_name(key):
    return key.partition(":")[0]


def model_of(key, runs):
    """(bench, part) of the model that a row builds. A bench built in parts
    builds only the part that holds the row's tests, and the whole bench
    when they sit in more than one part."""
    name = bench_name(key)
    parts = bench.read_parts(ROOT, name)
    if parts is None:
        return name, None
    held = {parts.get(test) for test, _ in runs}
    return name, held.pop() if len(held) == 1 else None


def model_label(model):
    name, part = model
    return f"{name}/{part}" if part else name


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


def read_proofs():
    """Survivors with an equivalence proof in equiv/, each with its reason.
    The proof is run again for every survivor that claims one."""
    path = os.path.join(HERE, "equiv", "proofs.tsv")
    proofs = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                identifier, _, reason = text.rstrip("\n").partition("\t")
                if not reason.strip():
                    sys.exit(f"proof {identifier} has no reason")
                proofs[identifier] = reason.strip()
    return proofs


def run_proof(identifier, build_dir):
    """True if the mutant's equivalence proof passes now."""
    command = [sys.executable, os.path.join(HERE, "equiv", "prove.py"),
               "--build", os.path.join(build_dir, "equiv"), identifier]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                timeout=1800)
    except subprocess.TimeoutExpired:
        return False, "proof timed out"
    last = (result.stdout.strip().splitlines() or [""])[-1]
    return result.returncode == 0, last


def read_known():
    """Survivors still without a test or a proof, listed in the README's known
    issues. They are reported but counted neither way."""
    path = os.path.join(HERE, "known.tsv")
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                identifier, _, reason = text.rstrip("\n").partition("\t")
                if not reason.strip():
                    sys.exit(f"known survivor {identifier} has no reason")
                known[identifier] = reason.strip()
    return known


def read_test_stage(build_dir):
    """Seconds of each run that passed in the test stage, or nothing if a
    source is newer than its results."""
    path = os.path.join(build_dir, "results.tsv")
    if not os.path.isfile(path):
        return {}
    made = os.path.getmtime(path)
    for folder in ("rtl", "dv"):
        for directory, _, names in os.walk(os.path.join(ROOT, folder)):
            if any(os.path.getmtime(os.path.join(directory, name)) > made for name in names):
                return {}
    passed = {}
    with open(path) as handle:
        for text in handle:
            fields = text.rstrip("\n").split("\t")
            if len(fields) == 5 and fields[3] == "pass":
                passed[tuple(fields[:3])] = float(fields[4])
    return passed


def run_tests(cores, tree, mdir, name, tests, timeouts, default, selector=None):
    """Run tests one after the other, each on one core, up to the first that
    does not pass. A selector picks the fault of a shared copy. Returns
    (status, detail, seconds by test)."""
    seconds = {}
    plusargs = () if selector is None else (f"+mutant={selector}",)
    prefix = "" if selector is None else f"m{selector:02d}_"
    for test, seed in tests:
        log_path = os.path.join(mdir, f"{prefix}{test}_{seed}.log")
        cores.take()
        try:
            status, reason, elapsed = bench.run(
                tree, mdir, name, test, seed, timeouts.get((test, seed), default), log_path,
                plusargs)
        finally:
            cores.give()
        seconds[(test, seed)] = elapsed
        if status != "pass":
            return status, f"{test} seed={seed}: {reason}", seconds
    return "pass", "", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--units", nargs="*", help="only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--skip-known", action="store_true",
                        help="leave out the known survivors, which count neither way")
    parser.add_argument("--prove-first", action="store_true",
                        help="take a row with an equivalence proof by its proof alone, and build "
                        "and run its tests only when the proof fails")
    parser.add_argument("--cache", help="ccache store, by default inside the build folder")
    parser.add_argument("--reuse", help="test stage's build folder, whose passing runs stand "
                        "for the unmutated ones when they are newer than every source")
    options = parser.parse_args()
    build_dir = os.path.abspath(options.build)
    os.makedirs(build_dir, exist_ok=True)

    rows = draw.read_table()
    waivers = read_waivers()
    known = read_known()
    proofs = read_proofs()
    if options.units is not None:
        rows = [row for row in rows if row["unit"] in options.units]
    if options.ids is not None:
        rows = [row for row in rows if row["id"] in options.ids]
    if options.skip_known:
        for row in rows:
            if row["id"] in known:
                print(f"SKIP  {row['id']} known survivor: {known[row['id']]}", flush=True)
        rows = [row for row in rows if row["id"] not in known]
    if not rows:
        print("FAIL  no mutants selected")
        print("0 passed, 1 failed")
        return 1

    cores = bench.Cores(options.jobs)
    start = time.monotonic()
    outcomes = {}

    # An equivalent mutant cannot be killed, so with --prove-first a row whose
    # proof passes needs no build, and only a row whose proof fails runs its
    # tests
    failed_proofs = {}
    pending = rows
    if options.prove_first:
        proved_rows = {}

        def prove_body(row):
            cores.take()
            try:
                proved_rows[row["id"]] = run_proof(row["id"], build_dir)
            finally:
                cores.give()

        threads = [threading.Thread(target=prove_body, args=(row,))
                   for row in rows if row["id"] in proofs]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        for identifier, (proved, message) in sorted(proved_rows.items()):
            if proved:
                outcomes[identifier] = ("proved", proofs[identifier])
            else:
                failed_proofs[identifier] = message
            print(f"{'PROOF' if proved else 'FAIL '} {identifier} "
                  f"{'proved' if proved else 'proof failed, its tests run'} "
                  f"at {time.monotonic() - start:.0f} s", flush=True)
        pending = [row for row in rows if row["id"] not in outcomes]

    # One unmutated build per model runs every test that its rows name
    tests = {row["bench"]: bench_tests(row["bench"]) for row in pending}
    models = {key: model_of(key, runs) for key, runs in tests.items()}
    needed = {}
    for key, runs in tests.items():
        for test_seed in runs:
            if test_seed not in needed.setdefault(models[key], []):
                needed[models[key]].append(test_seed)

    cache_dir = options.cache or os.path.join(build_dir, "ccache")
    bases = {}

    # The unmutated design must pass its tests, or a kill means nothing.
    # Its run times also set the time-out of each mutant run, and the
    # shortest tests run first, so that most mutants die early.
    def timeouts_of(results):
        return {key: min(options.timeout, max(60, int(5 * value)))
                for key, value in results.items()}

    reused = read_test_stage(options.reuse) if options.reuse else {}

    def baseline(model):
        name, part = model
        if all((name, test, seed) in reused for test, seed in needed[model]):
            print(f"BASE  {model_label(model)}: the test stage's runs stand for the unmutated "
                  "ones", flush=True)
            return timeouts_of({(test, seed): reused[(name, test, seed)]
                                for test, seed in needed[model]}), ""
        folder = os.path.join(build_dir, "base_" + model_label(model).replace("/", "_"))
        tree = os.path.join(folder, "tree")
        mdir = os.path.join(folder, "obj")
        copy_tree(tree)
        if not needed[model]:
            return None, "no tests listed"
        ok, message = bench.build(tree, name, mdir, cores, cache_dir, part)
        bases[model]["built"].set()
        print(f"{'BUILD' if ok else 'FAIL '} {model_label(model)} unmutated: {message}, "
              f"done at {time.monotonic() - start:.0f} s", flush=True)
        if not ok:
            return None, message
        results = {}
        failures = []

        def one(test_seed):
            test, seed = test_seed
            log_path = os.path.join(mdir, f"{test}_{seed}.log")
            cores.take()
            try:
                status, reason, elapsed = bench.run(tree, mdir, name, test, seed,
                                                    options.timeout, log_path)
            finally:
                cores.give()
            results[test_seed] = elapsed
            if status != "pass":
                failures.append(f"{test} seed={seed}: {reason}")

        threads = [threading.Thread(target=one, args=(test_seed,)) for test_seed in needed[model]]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        if failures:
            return None, failures[0]
        return timeouts_of(results), ""

    # Rows of one model that fit a selector share one copy of the design
    # with every fault planted behind bz_mutant_pkg::sel, so the model is
    # built once for all of them instead of once per row. The shared model
    # must pass a test with the selector at 0 before any of its rows runs.
    # A row that does not fit, or whose shared model fails, takes a copy of
    # its own.
    by_model = {}
    for row in pending:
        by_model.setdefault(models[row["bench"]], []).append(row)
    shared = {}

    def shared_body(model, model_rows):
        state = shared[model]
        try:
            state["result"] = shared_model(model, model_rows, state)
        except Exception as error:
            state["result"] = (None, f"crashed ({error})")
        state["planted"].set()
        state["done"].set()

    def shared_model(model, model_rows, state):
        name, part = model
        folder = os.path.join(build_dir, "shared_" + model_label(model).replace("/", "_"))
        tree = os.path.join(folder, "tree")
        mdir = os.path.join(folder, "obj")
        copy_tree(tree)
        planted, _ = plant.plant(tree, model_rows, locate)
        state["rows"] = {row["id"] for row in planted}
        state["planted"].set()
        if not planted:
            return None, "no row fits a selector"
        bases[model]["done"].wait()
        timeouts, detail = bases[model]["result"]
        if timeouts is None:
            return None, f"bench fails unmutated ({detail})"
        ok, message = bench.build(tree, name, mdir, cores, cache_dir, part)
        print(f"{'BUILD' if ok else 'FAIL '} {model_label(model)} with "
              f"{len(planted)} planted faults: {message}, "
              f"done at {time.monotonic() - start:.0f} s", flush=True)
        if not ok:
            return None, message
        guard = min((test_seed for row in planted for test_seed in tests[row["bench"]]),
                     key=lambda test_seed: timeouts.get(test_seed, 0))
        status, detail, _ = run_tests(cores, tree, mdir, name, [guard], timeouts,
                                      options.timeout, selector=0)
        if status != "pass":
            return None, f"selector 0 does not pass ({detail})"
        return (tree, mdir), ""

    def mutant(row, state):
        name, part = models[row["bench"]]
        model_state = shared.get(models[row["bench"]])
        if model_state is not None:
            model_state["planted"].wait()
        if model_state is not None and row["id"] in model_state["rows"]:
            model_state["done"].wait()
            built, detail = model_state["result"]
            if built is not None:
                state["done"].wait()
                timeouts, _ = state["result"]
                tree, mdir = built
                return run_row(row, tree, mdir, timeouts, plant.number_of(row))
            print(f"ALONE {row['id']}: the shared model failed ({detail})", flush=True)
        folder = os.path.join(build_dir, row["id"])
        tree = os.path.join(folder, "tree")
        mdir = os.path.join(folder, "obj")
        copy_tree(tree)
        error = apply(tree, row)
        if error:
            return error, ""
        state["built"].wait()
        ok, message = bench.build(tree, name, mdir, cores, cache_dir, part)
        if not ok:
            # A mutated elaboration check kills only by its own message
            check = elaboration_check(tree, row)
            if stopped_on_check(os.path.join(mdir, "build.log"), row, check):
                return "killed", f"elaboration stops at {row['file']}:{check[0]}: {check[1]}"
            return "build error", message
        state["done"].wait()
        timeouts, detail = state["result"]
        if timeouts is None:
            return "not run", f"bench fails unmutated ({detail})"
        return run_row(row, tree, mdir, timeouts, None)

    def run_row(row, tree, mdir, timeouts, selector):
        ordered = sorted(tests[row["bench"]], key=lambda test_seed: timeouts.get(test_seed, 0))
        status, detail, _ = run_tests(cores, tree, mdir, bench_name(row["bench"]),
                                      ordered, timeouts, options.timeout, selector)
        if status == "fail":
            return "killed", detail
        if status == "pass" and row["id"] in failed_proofs:
            return "survived", failed_proofs[row["id"]]
        if status == "pass" and row["id"] in proofs:
            # The proof runs on one of our cores as soon as the mutant survives
            cores.take()
            try:
                proved, message = run_proof(row["id"], build_dir)
            finally:
                cores.give()
            return ("proved", proofs[row["id"]]) if proved else ("survived", message)
        if status == "pass":
            return "survived", ""
        return status, detail

    def base_body(model):
        state = bases[model]
        try:
            state["result"] = baseline(model)
        except Exception as error:  # a crash must not hang the mutants waiting on it
            state["result"] = (None, f"crashed ({error})")
        state["built"].set()
        state["done"].set()

    for model in needed:
        bases[model] = {"built": threading.Event(), "done": threading.Event(), "result": None}

    # A mutant runs once the baseline has passed, since it needs its time-outs
    def mutant_body(row):
        state = bases[models[row["bench"]]]
        try:
            outcomes[row["id"]] = mutant(row, state)
        except Exception as error:
            outcomes[row["id"]] = ("crashed", str(error))
        outcome, detail = outcomes[row["id"]]
        print(f"{'DONE':5} {row['id']} {outcome} at {time.monotonic() - start:.0f} s", flush=True)

    for model, model_rows in by_model.items():
        if len(model_rows) >= SHARED_ROWS:
            shared[model] = {"planted": threading.Event(), "done": threading.Event(),
                             "rows": set(), "result": None}

    threads = [threading.Thread(target=base_body, args=(model,)) for model in needed]
    threads += [threading.Thread(target=shared_body, args=(model, by_model[model]))
                for model in shared]
    threads += [threading.Thread(target=mutant_body, args=(row,)) for row in pending]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    for model in needed:
        timeouts, detail = bases[model]["result"]
        if timeouts is None:
            print(f"FAIL  {model_label(model)} unmutated: {detail}", flush=True)
        else:
            print(f"BASE  {model_label(model)}: {len(needed[model])} tests pass unmutated",
                  flush=True)

    killed = 0
    failed = 0
    known_survivors = 0
    results = []
    for row in rows:
        outcome, detail = outcomes[row["id"]]
        if outcome == "survived" and row["id"] in waivers:
            outcome, detail = "waived", waivers[row["id"]]
        elif outcome == "survived" and row["id"] in known:
            outcome, detail = "known", known[row["id"]]
        where = f"{row['file']}:{row['line']}"
        print(f"{outcome.upper():12} {row['id']} {row['unit']} {row['class']} {where} "
              f"{detail}".rstrip(), flush=True)
        results.append((row["id"], row["unit"], where, outcome, detail))
        if outcome in ("killed", "waived", "proved"):
            killed += 1
        elif outcome == "known":
            known_survivors += 1
        else:
            failed += 1

    with open(os.path.join(build_dir, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tline\toutcome\tdetail\n")
        for result in results:
            handle.write("\t".join(result) + "\n")
    print(f"mutant stage took {time.monotonic() - start:.0f} s on {cores.count} cores")
    if known_survivors:
        print(f"{known_survivors} known survivors, listed in the README's known issues")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
