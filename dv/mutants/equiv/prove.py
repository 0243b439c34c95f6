#!/usr/bin/env python3
"""Prove a surviving mutant equivalent: the row's file and its mutated copy
go into the mutant's miter, which sby checks with PDR or, for the miters
listed in INDUCTION, with k-induction."""

import argparse
import os
import re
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
    "m41": ("smtbmc bitwuzla", 3),
    "m42": ("smtbmc bitwuzla", 3),
    "m63": ("smtbmc bitwuzla", 2),
}

# Miters shared by more than one mutant, by default <id>_miter
MITERS = {
    "m41": "window_miter",
    "m42": "window_miter",
}

# A fault in a file too large for a miter is taken with the register that
# holds it alone: the always_ff block around the row's line, from the
# original and the mutated file, goes into a module of the given ports and
# parameters, named <id>_register and <id>_register_mutant
REGISTERS = {
    "m63": """  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg        = BZ_CFG_DEFAULT,
    localparam int unsigned BlockShift = $clog2(Cfg.samples_per_block)
) (
    input  logic      clk_i,
    input  logic      rst_n,
    input  logic      beat_valid,
    input  bz_beat_t  beat,
    output bz_index_t acq_block_q
);
""",
}

# Case statements that yosys turns into ROMs are mapped to logic, because
# k-induction would otherwise start each copy's ROM from free contents
MAP_ROMS = {"m41", "m42"}

# Packages and submodules that a miter needs beside the design package
EXTRA_FILES = {
    "m46": ["rtl/acq/bz_acq_pkg.sv", "rtl/common/bz_ram_sp.sv"],
    "m55": ["rtl/acq/bz_acq_pkg.sv", "rtl/acq/bz_acq_peak_list.sv", "rtl/acq/bz_acq_div_seq.sv",
            "rtl/acq/bz_acq_mul_seq.sv"],
    "m41": ["rtl/acq/bz_acq_pkg.sv", "rtl/host/bz_host_handoff.sv", "rtl/acq/bz_acq_lfsr_jump.sv"],
    "m42": ["rtl/acq/bz_acq_pkg.sv", "rtl/host/bz_host_handoff.sv", "rtl/acq/bz_acq_lfsr_jump.sv"],
    "m63": ["rtl/acq/bz_acq_pkg.sv", "rtl/acq/bz_acq_mul_seq.sv", "rtl/acq/bz_acq_div_seq.sv",
            "rtl/acq/bz_acq_handoff.sv"],
}


def register_block(text, row):
    """The always_ff block that holds the row's line, or None."""
    lines = text.splitlines(keepends=True)
    index = run.locate(lines, row)
    if index is None:
        return None
    start = index
    while start >= 0 and not lines[start].lstrip().startswith("always_ff"):
        start -= 1
    if start < 0:
        return None
    depth = 0
    for end in range(start, len(lines)):
        depth += len(re.findall(r"\bbegin\b", lines[end])) - len(re.findall(r"\bend\b", lines[end]))
        if depth == 0 and end > start:
            return "".join(lines[start:end + 1]) if end >= index else None
    return None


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
    top = MITERS.get(identifier, f"{identifier}_miter")
    miter = os.path.join(HERE, f"{top}.sv")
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
    if identifier in REGISTERS:
        with open(original) as handle:
            original_text = handle.read()
        original = os.path.join(work, f"{identifier}_register.sv")
        mutated = os.path.join(work, f"{identifier}_register_mutant.sv")
        mutated_row = dict(row, old=row["new"])
        for path, source, name, where in ((original, original_text, "", row),
                                          (mutated, text, "_mutant", mutated_row)):
            block = register_block(source, where)
            if block is None:
                sys.exit(f"{identifier}: no always_ff block around {row['file']}:{row['line']}")
            with open(path, "w") as handle:
                handle.write(f"module {identifier}_register{name}\n{REGISTERS[identifier]}\n"
                             f"{block}\nendmodule\n")
    elif text.count(f"module {module}\n") != 1:
        sys.exit(f"{identifier}: module {module} not found once in {row['file']}")
    else:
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
                     + f" --top {top}\n")
        handle.write(f"prep -top {top}\n")
        if identifier in MAP_ROMS:
            handle.write("memory_map\nopt_clean\n")
        handle.write("\n[files]\n")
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
