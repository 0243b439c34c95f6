"""Plant several mutants in one copy of the design behind a run-time selector.

A mutant whose fault sits in an if condition or in the right-hand side of
an assignment is planted as a conditional on bz_mutant_pkg::sel, which the
run sets with +mutant=<number>. Selector 0 leaves the copy as the source,
and selector n gives exactly the faulty line of row mn. Any other line is
left to a copy of its own."""

import os
import re

PACKAGE = "dv/mutants/bz_mutant_pkg.sv"
CONDITION = re.compile(r"^(?P<head>(?:end\s+else\s+)?if\s*)\((?P<body>.*)$")
# A named block after an if is a generate block, whose condition must stay
# constant, so such a line keeps a copy of its own
TAIL = re.compile(r"^\s*(?:begin\s*(?://.*)?)?$")


def matching_paren(text, start):
    """Index of the parenthesis that closes the one at start, or -1."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def split_condition(text):
    """(head, condition, tail) of an if line, or None."""
    match = CONDITION.match(text)
    if not match:
        return None
    start = match.start("body") - 1
    end = matching_paren(text, start)
    if end < 0 or not TAIL.match(text[end + 1:]):
        return None
    return text[:start + 1], text[start + 1:end], text[end:]


def split_assignment(text):
    """(left side with operator, right side, tail) of an assignment, or None."""
    code, _, comment = text.partition("//")
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = code[index - 1] if index else ""
            after = code[index + 1] if index + 1 < len(code) else ""
            if after == "=" or before in "=!>":
                return None
            if before == "<" and index >= 2 and code[index - 2] == "<":
                return None
            head = code[:index + 1]
            body = code[index + 1:].rstrip()
            if not body.endswith(";"):
                return None
            tail = ";" + (" //" + comment if comment else "")
            return head, body[:-1].strip(), tail
    return None


def muxed(old, faults):
    """The line that gives each (number, new) of faults when the selector is
    that number and old otherwise, or None when the faults cannot be put
    behind a selector."""
    for split in (split_condition, split_assignment):
        base = split(old)
        if base is None:
            continue
        head, body, tail = base
        expression = f"({body})"
        for number, new in reversed(faults):
            parts = split(new)
            if parts is None or parts[0].strip() != head.strip() or \
                    parts[2].strip() != tail.strip():
                return None
            expression = f"((bz_mutant_pkg::sel == {number}) ? ({parts[1]}) : {expression})"
        return f"{head}{expression}{tail}"
    return None


def number_of(row):
    return int(row["id"][1:])


def plant(tree, rows, locate):
    """Plant the rows that fit a selector into tree. locate(lines, row) gives
    a row's line index or None. Returns (planted rows, rows left over)."""
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    planted, left = [], []
    for relative, file_rows in by_file.items():
        path = os.path.join(tree, relative)
        if not os.path.isfile(path):
            left += file_rows
            continue
        with open(path) as handle:
            lines = handle.readlines()
        by_line = {}
        for row in file_rows:
            index = locate(lines, row)
            if index is None:
                left.append(row)
            else:
                by_line.setdefault(index, []).append(row)
        for index, line_rows in by_line.items():
            text = lines[index]
            indent = text[: len(text) - len(text.lstrip())]
            faults = [(number_of(row), row["new"]) for row in line_rows]
            new = muxed(text.strip(), faults)
            if new is None:
                left += line_rows
                continue
            lines[index] = indent + new + "\n"
            planted += line_rows
        with open(path, "w") as handle:
            handle.writelines(lines)
    if planted:
        file_list = os.path.join(tree, "rtl", "bz_gnss.f")
        with open(file_list) as handle:
            listed = handle.read()
        with open(file_list, "w") as handle:
            handle.write(PACKAGE + "\n" + listed)
    return planted, left
