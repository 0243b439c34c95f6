#!/usr/bin/env python3
"""Prove a surviving mutant equivalent: the row's file and its mutated copy
go into the mutant's miter, which sby checks with PDR or, for the miters
listed in INDUCTION, with k-induction."""

import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.dirname(HERE))

import run  # noqa: E402

# A miter that asserts every flop equal to its copy is inductive by itself,
# so a short induction proves it. PDR would learn each pair of flops as
# clauses of its own, which takes hours for the loop registers. The base case
# runs as deep as the induction, long enough for an APB access to answer, so
# a fault that does show at the ports gives a trace from reset.
INDUCTION = {
    "m23": ("smtbmc bitwuzla", 6),
    "m46": ("smtbmc bitwuzla", 3),
    "m55": ("smtbmc bitwuzla", 3),
}

# Packages and submodules that a miter needs beside the design package
EXTRA_FILES = {
    "m46": ["rtl/acq/bz_acq_pkg.sv", "rtl/common/bz_ram_sp.sv"],
    "m55": ["rtl/acq/bz_acq_pkg.sv", "rtl/acq/bz_acq_peak_list.sv", "rtl/acq/bz_acq_div_seq.sv",
            "rtl/acq/bz_acq_mul_seq.sv"],
}


def read_row(identifier):
    with open(os.path.join(os.path.dirname(HERE), "mutants.tsv")) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    header = rows[0]
    for fields in rows[1:]:
        row = dict(zip(header, fields))
        if row.get("id") == identifier:
            return row
    sys.exit(f"{identifier}: no such mutant")


def prove(identifier, build, new_text=None):
    row = read_row(identifier)
    if new_text is not None:
        row = dict(row, new=new_text)
    miter = os.path.join(HERE, f"{identifier}_miter.sv")
    if not os.path.isfile(miter):
        sys.exit(f"{identifier}: no miter")
    work = os.path.join(build, identifier)
    if os.path.exists(work):
        shutil.rmtree(work)
    tree = os.path.join(work, "tree")
    os.makedirs(os.path.join(tree, os.path.dirname(row["file"])))
    original = os.path.join(ROOT, row["file"])
    shutil.copy(original, os.path.join(tree, row["file"]))
    problem = run.apply(tree, row)
    if problem:
        sys.exit(f"{identifier}: {problem}")

    # The mutated module takes its own name so that both copies fit one design
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(tree, row["file"])) as handle:
        text = handle.read()
    if text.count(f"module {module}\n") != 1:
        sys.exit(f"{identifier}: module {module} not found once in {row['file']}")
    mutated = os.path.join(work, f"{module}_mutant.sv")
    with open(mutated, "w") as handle:
        handle.write(text.replace(f"module {module}\n", f"module {module}_mutant\n"))

    package = os.path.join(ROOT, "rtl", "pkg", "bz_pkg.sv")
    extra = [os.path.join(ROOT, path) for path in EXTRA_FILES.get(identifier, [])]
    files = [package] + extra + [original, mutated, miter]
    script = os.path.join(work, f"{identifier}.sby")
    with open(script, "w") as handle:
        if identifier in INDUCTION:
            engine, depth = INDUCTION[identifier]
            handle.write(f"[options]\nmode prove\ndepth {depth}\n\n[engines]\n{engine}\n")
        else:
            handle.write("[options]\nmode prove\n\n[engines]\nabc pdr\n")
        handle.write("\n[script]\n")
        handle.write("read_slang -D SYNTHESIS " + " ".join(os.path.basename(f) for f in files)
                     + f" --top {identifier}_miter\n")
        handle.write(f"prep -top {identifier}_miter\n\n[files]\n")
        handle.write("\n".join(files) + "\n")
    result = subprocess.run(["sby", "-f", script], cwd=work, capture_output=True, text=True)
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = "PASS" if result.returncode == 0 and "DONE (PASS" in result.stdout else "FAIL"
    print(f"{status}  {identifier} {row['file']}:{row['line']} (log {work}/sby.log)")
    return status == "PASS"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "equiv"))
    parser.add_argument("--new", help="put this text on the row's line instead of the row's own, "
                        "to see the proof fail on an edit that is not equivalent")
    parser.add_argument("ids", nargs="+")
    arguments = parser.parse_args()
    results = [prove(identifier, os.path.abspath(arguments.build), arguments.new)
               for identifier in arguments.ids]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
