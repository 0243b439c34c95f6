#!/usr/bin/env python3
"""Draw one unit's share of RTL mutants and append it to mutants.tsv."""

import argparse
import glob
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "bench"]

# Share of mutants and source files of each unit. The first eleven were drawn
# as one set of 30, and the later keys add their own shares to the table.
UNITS = {
    "sample_in": (5, ["rtl/sample_in/*.sv", "rtl/common/bz_async_fifo*.sv"]),
    "block_buf": (2, ["rtl/block_buf/*.sv"]),
    "chan_sched": (4, ["rtl/chan_sched/*.sv", "rtl/ctx_store/*.sv"]),
    "replica": (3, ["rtl/replica/*.sv"]),
    "corr_slice": (3, ["rtl/corr_slice/*.sv"]),
    "integ": (3, ["rtl/integ/*.sv"]),
    "loop_proc": (4, ["rtl/loop/*.sv"]),
    "sync": (2, ["rtl/sync/*.sv"]),
    "acq": (2, ["rtl/acq/*.sv"]),
    "meas": (1, ["rtl/meas/*.sv"]),
    "host": (1, ["rtl/host/*.sv", "rtl/dma/*.sv"]),
    "dma": (4, ["rtl/dma/bz_dma_burst.sv", "rtl/dma/bz_dma_regs.sv"]),
    "host_regs": (2, ["rtl/host/bz_host_regs.sv"]),
    "host_window": (4, ["rtl/host/bz_host_chan.sv", "rtl/host/bz_host_handoff.sv"]),
    "acq_lfsr_jump": (2, ["rtl/acq/bz_acq_lfsr_jump.sv"]),
    "acq_capture": (2, ["rtl/acq/bz_acq_capture.sv"]),
    "acq_fft": (3, ["rtl/acq/bz_acq_fft*.sv"]),
    "acq_search": (3, ["rtl/acq/bz_acq_search.sv"]),
    "acq_peak": (3, ["rtl/acq/bz_acq_peak*.sv"]),
    "acq_code_port": (2, ["rtl/acq/bz_acq_code_port.sv"]),
    "async_fifo": (2, ["rtl/common/bz_async_fifo*.sv"]),
    "host_irq": (2, ["rtl/host/bz_host_irq.sv"]),
    "top": (2, ["rtl/top/bz_gnss_top.sv"]),
}

SKIP_START = re.compile(
    r"^(?:(?:module|endmodule|package|endpackage|import|parameter|localparam|typedef|"
    r"input|output|inout|logic|wire|reg|bit|int|integer|genvar|function|endfunction|"
    r"task|endtask|generate|endgenerate|for|always_ff|always_comb|always_latch|always|"
    r"begin|end|endcase|else|default\s*:\s*begin|unique|case|casez)\b|\.|\)|`)"
)
NOT_RTL = re.compile(r"\b(assert|assume|cover|property|sequence|\$error|\$fatal|\$display)\b")
CONTROL = re.compile(
    r"\b(if|case)\b|state|enable|_en\b|en_|valid|ready|push|pop|full|empty|open|"
    r"clear|busy|req|ack|start|done|pending|==|!=|[^<]<[^<=]|>=|\?"
)
IDENT = r"[A-Za-z_][\w.$]*(?:\[[^\]]*\])*"
OPERAND_END = re.compile(r"[\w)\]']\s*$")


def statement_lines(path):
    """Yield (number, text) for each RTL statement line of a file."""
    in_block_comment = False
    skip_depth = 0
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if in_block_comment:
                if "*/" not in text:
                    continue
                text = text.split("*/", 1)[1]
                in_block_comment = False
            text = re.sub(r"/\*.*?\*/", "", text)
            if "/*" in text:
                text = text.split("/*", 1)[0]
                in_block_comment = True
            code = text.split("//", 1)[0].strip()

            # Assertions sit between `ifndef SYNTHESIS and its `endif
            if code.startswith("`ifndef SYNTHESIS"):
                skip_depth = 1
                continue
            if skip_depth:
                if code.startswith("`if"):
                    skip_depth += 1
                elif code.startswith("`endif"):
                    skip_depth -= 1
                continue

            if not code or NOT_RTL.search(code):
                continue

            # Reset branches are not logic under test
            if re.match(r"(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)", code):
                continue
            conditional = re.match(r"(end\s+)?(else\s+)?if\b", code)
            if SKIP_START.match(code) and not conditional:
                continue
            if not (conditional or re.search(r"(?<![=!<>])(<=|=)(?!=)", code)):
                continue
            yield number, raw.rstrip("\n")


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def regions(text):
    """Character ranges of a line that hold expressions, never the target."""
    found = []
    code_end = text.find("//")
    code_end = len(text) if code_end < 0 else code_end
    rest = 0
    match = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\(", text)
    if match:
        close = matching_paren(text, match.end() - 1)
        if close < 0:
            return found
        found.append((match.end(), close))
        rest = close + 1
    depth = 0
    for index in range(rest, code_end):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "=" and depth == 0:
            before = text[index - 1] if index else ""
            after = text[index + 1] if index + 1 < len(text) else ""
            if after == "=" or before in "=!>":
                continue
            end = text.find(";", index)
            found.append((index + 1, code_end if end < 0 else end))
            break
    return found


def mutations(text):
    """All one-line faults for a line as (operator, new text) pairs."""
    options = []
    spans = regions(text)
    selects = set()
    depth = 0
    for index, char in enumerate(text):
        depth += char == "["
        depth -= char == "]"
        if depth or char == "]":
            selects.add(index)

    # Bit selects are left alone, because a changed index rarely builds
    def inside(position):
        return position not in selects and any(start <= position < end for start, end in spans)

    def binary(position):
        return bool(OPERAND_END.search(text[:position]))

    swaps = [
        ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"),
        ("&&", "||"), ("||", "&&"),
    ]
    for old, new in swaps:
        for match in re.finditer(re.escape(old), text):
            if inside(match.start()):
                options.append((f"{old} to {new}", text[:match.start()] + new + text[match.end():]))

    singles = [("<", "<="), (">", ">="), ("&", "|"), ("|", "&"), ("^", "|"), ("+", "-"), ("-", "+")]
    for old, new in singles:
        pattern = r"(?<![<>=!&|^+\-'])" + re.escape(old) + r"(?![<>=&|^+\-:])"
        for match in re.finditer(pattern, text):
            if inside(match.start()) and binary(match.start()):
                options.append((f"{old} to {new}", text[:match.start()] + new + text[match.end():]))

    # Invert a condition
    match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", text)
    if match:
        close = matching_paren(text, match.end() - 1)
        if close > 0:
            condition = text[match.end():close]
            options.append(("invert condition",
                            text[:match.end()] + "!(" + condition + ")" + text[close:]))

    for match in re.finditer(r"(" + IDENT + r")(\s*\?)", text):
        if inside(match.start()):
            options.append(("invert condition",
                            text[:match.start()] + "!" + match.group(1) + text[match.end(1):]))

    # Drop an inversion
    for match in re.finditer(r"[!~](?![=&|^])\s*", text):
        if inside(match.start()):
            options.append(("drop inversion", text[:match.start()] + text[match.end():]))

    # Constant off by one, outside bit selects
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'.])'([01])\b|(?<![\w'.\[:])(\d+)(?![\w'.:\]])", text):
        if not inside(match.start()):
            continue
        if match.group(2):
            width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
            value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
            limit = (1 << int(width)) - 1
            value = value - 1 if value == limit else value + 1
            digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
            new = f"{width}'{base}{digits}"
        elif match.group(4):
            new = "'1" if match.group(4) == "0" else "'0"
            options.append(("constant flip", text[:match.start()] + new + text[match.end():]))
            continue
        else:
            new = str(int(match.group(5)) + 1)
        options.append(("constant off by one", text[:match.start()] + new + text[match.end():]))

    # Drop a term
    for match in re.finditer(r"\s*(\+|-|&&|\|\||&|\||\^)\s*(" + IDENT + r"|\d+'[bdh][0-9a-fA-F_]+)(?=\s*[;)])", text):
        if inside(match.start()) and binary(match.start()):
            options.append(("drop term", text[:match.start()] + text[match.end():]))

    return [option for option in options if option[1] != text]


def random_source(unit, path):
    """Fixed byte stream for shuf, so the draw is repeatable."""
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"bz-mutants-{unit}-{block}".encode()).digest())


def shuffled(lines, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
        capture_output=True, text=True, check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if fields[0] != "id":
                    rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line RTL fault that the mutant\n")
        handle.write("# run applies to a copy of the design, never to the source tree.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, choices=sorted(UNITS))
    parser.add_argument("--bench", required=True,
                        help="bench whose tests must catch the faults, or bench:test,test for some")
    options = parser.parse_args()

    rows = read_table()
    if any(row["unit"] == options.unit for row in rows):
        sys.exit(f"{options.unit} has already been drawn")

    share, patterns = UNITS[options.unit]
    files = sorted({path for pattern in patterns for path in glob.glob(os.path.join(ROOT, pattern))})
    if not files:
        sys.exit(f"no RTL files for {options.unit}")

    # A line that an earlier unit drew is not drawn again
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    candidates = {"control": [], "data": []}
    texts = {}
    for path in files:
        relative = os.path.relpath(path, ROOT)
        for number, text in statement_lines(path):
            if not mutations(text):
                continue
            key = f"{relative}:{number}"
            if key in taken:
                continue
            texts[key] = text
            kind = "control" if CONTROL.search(text.split("//", 1)[0]) else "data"
            candidates[kind].append(key)

    # Split the share evenly and give an odd one to the class that is behind
    controls = sum(row["class"] == "control" for row in rows)
    datas = len(rows) - controls
    wanted = {"control": share // 2, "data": share // 2}
    if share % 2:
        wanted["control" if controls <= datas else "data"] += 1

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "random")
        random_source(options.unit, source)
        for kind in ("control", "data"):
            picked = shuffled(sorted(candidates[kind]), source)[:wanted[kind]]
            if len(picked) < wanted[kind]:
                sys.exit(f"only {len(picked)} {kind} lines in {options.unit}")
            for key in picked:
                relative, number = key.rsplit(":", 1)
                text = texts[key]
                choices = mutations(text)
                operator, new = random.Random(key).choice(choices)
                rows.append({
                    "id": f"m{next_id:02d}", "unit": options.unit, "file": relative,
                    "line": number, "old": text.strip(), "new": new.strip(),
                    "class": kind, "bench": options.bench,
                })
                print(f"m{next_id:02d} {kind:7} {key}: {operator}")
                next_id += 1
    write_table(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
