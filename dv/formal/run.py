#!/usr/bin/env python3
"""Run the SymbiYosys proofs listed in PROOFS, one line per proof, and end
with the count of passed and failed proofs. With --fault, each named proof
runs once more on a copy of its unit with the fault of FAULTS planted, and
passes only if the proof then fails."""

import argparse
import os
import resource
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# A proof still running after this many seconds fails
TIMEOUT = 1200

# Proof name (its .sby file), the unit and its size, and the engine
PROOFS = [
    ("sched_slots", "bz_sched_seq, 3 slots", "k-induction, depth 4"),
    ("sched_queue", "bz_sched_seq, 4-entry queue, 2-block ring", "k-induction, depth 2"),
    ("update_table", "bz_update_table, 2 slices of 2 slots", "k-induction, depth 4"),
    ("block_buf", "bz_block_buf, 4 blocks", "k-induction, depth 3"),
    ("block_count", "bz_si_block_form, full size", "k-induction, depth 3"),
    ("dma", "bz_dma_burst, 3 rings of 2 to 4 records", "k-induction, depth 3"),
    ("async_fifo_gray", "bz_async_fifo, depth 4", "PDR"),
    ("async_fifo_fill", "bz_async_fifo, depth 4", "PDR"),
    ("async_fifo_clear", "bz_async_fifo, depth 4, late synchronizer bits", "PDR"),
]

# A fault for each proof: the file, its text, the text planted instead and,
# for a k-induction proof, the depth and engine of the bounded check from
# reset that must find it. The deep checks take abc bmc3, which is far faster
# there than smtbmc, but its trace conversion breaks on the DMA harness.
FAULTS = {
    "sched_slots": ("rtl/chan_sched/bz_sched_seq.sv",
                    "assign next_in_round = in_round_q && (pipe_slot_q + 1'b1 != LastSlot);",
                    "assign next_in_round = in_round_q && (pipe_slot_q != LastSlot);",
                    (140, "abc bmc3")),
    "sched_queue": ("rtl/chan_sched/bz_sched_seq.sv",
                    "overflow_q    <= 1'b1;",
                    "overflow_q    <= 1'b0;", (12, "smtbmc bitwuzla")),
    "update_table": ("rtl/chan_sched/bz_update_table.sv",
                     "assign store = arrival_q && !arrival_late;",
                     "assign store = arrival_q;", (12, "smtbmc yices")),
    "block_buf": ("rtl/block_buf/bz_block_buf.sv",
                  "desc_o.slot <= ((block_state_q == BLOCK_HELD) && !desc_i.erased) ? current_slot_q : '0;",
                  "desc_o.slot <= ((block_state_q == BLOCK_HELD) && !desc_i.erased) ? head_q : '0;",
                  (70, "abc bmc3")),
    # The block count harness may start from any count, not only from reset
    "block_count": ("rtl/sample_in/bz_si_block_form.sv",
                    "assign low_carry = part_sum[PartBits] && upper_ones_q;",
                    "assign low_carry = part_sum[PartBits];", (4, "smtbmc yices")),
    "dma": ("rtl/dma/bz_dma_burst.sv",
            "if (page_room < beats_wide) begin",
            "if (page_room < beats_wide - 1'b1) begin", (12, "smtbmc bitwuzla")),
    "async_fifo_gray": ("rtl/common/bz_async_fifo.sv",
                        "wr_gray_q   <= to_gray(wr_binary_q + 1'b1);",
                        "wr_gray_q   <= wr_binary_q + 1'b1;", None),
    "async_fifo_fill": ("rtl/common/bz_async_fifo.sv",
                        "assign wr_full = wr_gray_q == {~wr_read_gray[PointerBits-1-:2], "
                        "wr_read_gray[PointerBits-3:0]};",
                        "assign wr_full = wr_gray_q == {~wr_read_gray[PointerBits-1], "
                        "wr_read_gray[PointerBits-2:0]};", None),
    "async_fifo_clear": ("rtl/common/bz_async_fifo.sv",
                         "assign wr_open = wr_done && wr_far_idle && (&wr_far_idle_q);",
                         "assign wr_open = wr_done && wr_far_idle && wr_far_idle_q[0];", None),
}


def child_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def plant(name, build):
    """Copy the proof's script with the faulty unit in place of its own."""
    path, old, new, check = FAULTS[name]
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read()
    if text.count(old) != 1:
        return None
    copy = os.path.join(build, "faults", name, os.path.basename(path))
    os.makedirs(os.path.dirname(copy), exist_ok=True)
    with open(copy, "w") as handle:
        handle.write(text.replace(old, new))
    with open(os.path.join(HERE, f"{name}.sby")) as handle:
        script = handle.read()
    script = script.replace(os.path.join("..", "..", path), copy)
    if check is not None:
        depth, engine = check
        lines = [line for line in script.splitlines()
                 if not line.startswith(("mode ", "depth ", "smtbmc "))]
        lines.insert(lines.index("[options]") + 1, f"mode bmc\ndepth {depth}")
        lines.insert(lines.index("[engines]") + 1, engine)
        script = "\n".join(lines) + "\n"
    faulty = os.path.join(build, "faults", name, f"{name}.sby")
    with open(faulty, "w") as handle:
        handle.write(script)
    return faulty


def prove(name, unit, bound, build, fault=False):
    script = f"{name}.sby"
    work = os.path.join(build, name)
    if fault:
        script = plant(name, build)
        work = os.path.join(build, "faults", name, "work")
        if script is None:
            print(f"FAIL  {name}: the planted fault's text is not in {FAULTS[name][0]} once",
                  flush=True)
            return False
        if FAULTS[name][3] is not None:
            bound = f"bounded check from reset, depth {FAULTS[name][3][0]}"
        if os.path.exists(work):
            shutil.rmtree(work)
    start = time.monotonic()
    cpu_before = child_seconds()
    # sby is started in its own session, so a proof that overruns is stopped
    # with every solver it started
    process = subprocess.Popen(["sby", "-f", "-d", work, script], cwd=HERE, text=True,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        output, _ = process.communicate()
        output += f"\nstopped after {TIMEOUT} s\n"
    wall = time.monotonic() - start
    cpu = child_seconds() - cpu_before
    os.makedirs(work, exist_ok=True)
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(output)
    done = [line for line in output.splitlines() if " DONE (" in line]
    outcome = done[-1].split(" DONE ")[-1].strip("()").split(",")[0] if done else "no result"
    if fault:
        # A planted fault must give a counterexample, not an error or an undecided proof
        passed = outcome == "FAIL"
        label = f"{name} with {FAULTS[name][0]} faulty"
    else:
        passed = process.returncode == 0 and outcome == "PASS"
        label = name
    status = "PASS" if passed else "FAIL"
    print(f"{status}  {label}: {unit}, {bound}, sby {outcome}, {wall:.0f} s wall, {cpu:.0f} s CPU"
          + ("" if passed else f" (log {work}/run.log)"), flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--fault", action="store_true",
                        help="run on the planted faults, each of which must make its proof fail")
    parser.add_argument("names", nargs="*", help="proofs to run, all when none is given")
    arguments = parser.parse_args()
    known = {proof[0] for proof in PROOFS}
    unknown = [name for name in arguments.names if name not in known]
    if unknown:
        sys.exit(f"no such proof: {' '.join(unknown)}")
    chosen = [proof for proof in PROOFS if not arguments.names or proof[0] in arguments.names]
    build = os.path.abspath(arguments.build)
    os.makedirs(build, exist_ok=True)
    results = [prove(name, unit, bound, build, arguments.fault) for name, unit, bound in chosen]
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
