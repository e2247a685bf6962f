#!/usr/bin/env python3
# Mutant draw

import argparse
import collections
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HEADER = """\
# Mutation table
#
# Every row is a deliberate test bug. run_mutants.py applies a row to a copy of
# the repository in the build folder, never to rtl/, and runs the row's test on
# that copy. Rows are drawn by draw_mutants.py and are never edited, except for
# the test, ci and waiver columns. A row leaves the table only if it does not
# build or its line is gone.
#
# class   control (if and case conditions, state updates, valid/ready
#         handshakes) or other
# old     the line as drawn, without its indentation
# new     the line with one operator changed
# test    the test that is expected to kill the mutant
# ci      yes when the row runs in make mutants
# waiver  empty, or why a survivor is accepted (at most two rows)
"""
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "ci", "waiver"]

# Module files that are no units of their own
SKIPPED_FILES = {
    "amb_pkg.sv",
    "amb_ram_1p.sv",
    "amb_ram_2p.sv",
}

# Fault operators, in the order in which they are tried on a line
OPERATORS = [
    ("== to !=", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("!= to ==", re.compile(r"!=(?!=)"), "=="),
    ("&& to ||", re.compile(r"&&"), "||"),
    ("|| to &&", re.compile(r"\|\|"), "&&"),
    ("< to <=", re.compile(r"(?<![<])<(?![<=-])"), "<="),
    ("> to >=", re.compile(r"(?<![-=>])>(?![>=])"), ">="),
    ("+ 1 to - 1", re.compile(r"(?<!\+)\+(?=\s*(?:\d*'[sS]?[bBdDhH])?0*1\b(?!'))"), "-"),
    ("drop ! or ~", re.compile(r"!(?!=)|~(?![&|^])"), ""),
    ("1'b1 to 1'b0", re.compile(r"\b1'b1\b"), "1'b0"),
    ("& to |", re.compile(r"(?<![&~])&(?![&=])"), "|"),
    ("| to &", re.compile(r"(?<![|~])\|(?![|=]|->)"), "&"),
]

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "genvar", "input", "output", "inout", "parameter", "localparam", "typedef",
    "import", "export", "module", "endmodule", "package", "endpackage", "function",
    "endfunction", "task", "endtask", "struct", "union", "enum", "interface",
    "modport", "var", "automatic", "static", "const",
}
STATEMENT_WORDS = {
    "assign", "if", "else", "case", "casez", "casex", "unique", "unique0",
    "priority", "default", "begin", "end", "return", "for", "foreach", "while",
    "always", "always_ff", "always_comb", "always_latch", "generate", "endgenerate",
    "endcase",
}
ASSERTION_WORDS = re.compile(
    r"\b(assert|assume|cover|restrict|property|endproperty|sequence|endsequence)\b")
SYSTEM_TASKS = re.compile(r"\$(error|fatal|warning|info|display|write|finish|stop)\b")
TYPED_DECLARATION = re.compile(
    r"^\s*([A-Za-z_]\w*)(::[A-Za-z_]\w*)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*"
    r"(\s*\[[^\]]*\])*\s*(=|;|,)")
HANDSHAKE = re.compile(r"\b\w*(valid|ready|_req|_ack|grant)\w*\b")
STATE_UPDATE = re.compile(r"^\s*\w*state\w*(\s*\[[^\]]*\])*\s*(<=|=)")
CONDITION = re.compile(r"\b(if|case|casez|casex)\s*\(")


def mask_line(text, in_block):
    """Blank out comments and strings, keeping every column in place."""
    masked = []
    index = 0
    while index < len(text):
        if in_block:
            end = text.find("*/", index)
            stop = len(text) if end < 0 else end + 2
            masked.append(" " * (stop - index))
            index = stop
            in_block = end < 0
        elif text.startswith("//", index):
            masked.append(" " * (len(text) - index))
            break
        elif text.startswith("/*", index):
            in_block = True
            masked.append("  ")
            index += 2
        elif text[index] == '"':
            end = index + 1
            while end < len(text) and text[end] != '"':
                end += 2 if text[end] == "\\" else 1
            stop = min(end + 1, len(text))
            masked.append(" " * (stop - index))
            index = stop
        else:
            masked.append(text[index])
            index += 1
    return "".join(masked), in_block


def candidate_lines(path):
    """Yield (line number, text, class, operator, new text) for each mutable line."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")

    in_block = False
    conditional_depth = 0
    in_header = False
    header_depth = 0
    in_statement = None
    brace_depth = 0
    for number, text in enumerate(lines, 1):
        code, in_block = mask_line(text, in_block)
        stripped = code.strip()
        words = re.findall(r"[A-Za-z_]\w*", stripped)
        first = words[0] if words else ""

        # Skip preprocessor regions
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            conditional_depth += 1
            continue
        if re.match(r"`endif\b", stripped):
            conditional_depth = max(0, conditional_depth - 1)
            continue
        if conditional_depth or stripped.startswith("`"):
            continue

        # Skip module headers up to the closing parenthesis
        if first == "module":
            in_header = True
            header_depth = 0
        if in_header:
            header_depth += stripped.count("(") - stripped.count(")")
            if ";" in stripped and header_depth <= 0:
                in_header = False
            continue

        # Skip declarations, assertions and type bodies that run over lines
        if in_statement:
            if in_statement == "brace":
                brace_depth += stripped.count("{") - stripped.count("}")
                if brace_depth <= 0 and ";" in stripped:
                    in_statement = None
            elif ";" in stripped:
                in_statement = None
            continue
        if first in DECLARATION_WORDS or ASSERTION_WORDS.search(stripped):
            if first == "typedef" and "{" in stripped:
                brace_depth = stripped.count("{") - stripped.count("}")
                if brace_depth > 0 or ";" not in stripped:
                    in_statement = "brace"
            elif first in ("function", "task"):
                pass
            elif ";" not in stripped and first not in ("endfunction", "endtask"):
                in_statement = "statement"
            continue
        if SYSTEM_TASKS.search(stripped) or first in ("for", "foreach", "while"):
            continue
        if first not in STATEMENT_WORDS and TYPED_DECLARATION.match(code):
            continue
        if not stripped:
            continue

        # Pick the first operator of the list that the line holds
        for name, pattern, replacement in OPERATORS:
            match = pattern.search(code)
            if match:
                new = text[: match.start()] + replacement + text[match.end():]
                break
        else:
            continue

        control = bool(
            CONDITION.search(code) or STATE_UPDATE.match(code) or HANDSHAKE.search(code))
        yield number, text.strip(), "control" if control else "other", name, new.strip()


def seeded_bytes(path, seed, size=1 << 16):
    """Write a fixed stream of bytes for shuf --random-source."""
    with open(path, "wb") as handle:
        counter = 0
        while counter * 32 < size:
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
            counter += 1


def shuffle(items, count, seed, work):
    source = os.path.join(work, f"random-{seed}.bin")
    seeded_bytes(source, seed)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def parse_target(text):
    """Split FILE or FILE:FIRST-LAST[,FIRST-LAST...] into the file and its line ranges."""
    path, _, spans = text.partition(":")
    ranges = []
    for span in filter(None, spans.split(",")):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not match:
            raise ValueError(f"{text}: {span!r} is no line or line range")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            raise ValueError(f"{text}: range {span} runs backwards")
        ranges.append((first, last))
    return path, ranges


def current_line(root, row):
    """Find the line that a row of the table now stands on, as run_mutants.py follows it."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path) or not row.get("line", "").isdigit():
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index + 1
    matches = [number for number, line in enumerate(lines, 1) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutation table.")
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    parser.add_argument("--out", default="mutants/table.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("files", nargs="*",
                        help="RTL files, each optionally restricted to line ranges as "
                        "FILE:FIRST-LAST[,FIRST-LAST...] (default: every unit in rtl/)")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    out = os.path.join(root, options.out) if not os.path.isabs(options.out) else options.out
    if options.count % 2:
        print("draw: the count must be even, half control and half other")
        return 1

    # Keep the drawn rows of an existing table
    existing = []
    if os.path.exists(out):
        if not options.append:
            print(f"draw: {options.out} exists; later draws only add rows (--append)")
            return 1
        existing = read_table(out)

    # Skip the lines that existing rows stand on now, after edits may have moved them
    taken = set()
    for row in existing:
        number = current_line(root, row)
        if number is not None:
            taken.add((row["file"], str(number)))

    # Collect the candidate lines of every unit, or of the files and ranges given
    try:
        targets = [parse_target(text) for text in options.files]
    except ValueError as error:
        print(f"draw: {error}")
        return 1
    if not targets:
        targets = [(os.path.join("rtl", name), [])
                   for name in sorted(os.listdir(os.path.join(root, "rtl")))
                   if name.endswith(".sv") and name not in SKIPPED_FILES]
    pools = {"control": [], "other": []}
    details = {}
    for relative, ranges in targets:
        relative = os.path.relpath(os.path.join(root, relative), root)
        if not os.path.isfile(os.path.join(root, relative)):
            print(f"draw: {relative} does not exist")
            return 1
        # Skip a line whose text stands more than once, because the run could not follow it
        with open(os.path.join(root, relative), encoding="utf-8") as handle:
            texts = collections.Counter(line.strip() for line in handle.read().split("\n"))
        count = 0
        for number, old, kind, operator, new in candidate_lines(os.path.join(root, relative)):
            if ranges and not any(first <= number <= last for first, last in ranges):
                continue
            if texts[old] > 1:
                continue
            if (relative, str(number)) in taken or f"{relative}:{number}" in details:
                continue
            key = f"{relative}:{number}"
            pools[kind].append(key)
            details[key] = (relative, number, kind, old, new, operator)
            count += 1
        where = f" in lines {','.join(f'{a}-{b}' for a, b in ranges)}" if ranges else ""
        print(f"draw: {relative}: {count} candidate lines{where}")
    for kind, pool in pools.items():
        print(f"draw: {len(pool)} {kind} lines in all")

    # Draw each half with shuf from a fixed random source
    half = options.count // 2
    drawn = []
    with tempfile.TemporaryDirectory() as work:
        for kind in ("control", "other"):
            pool = sorted(pools[kind])
            if len(pool) < half:
                print(f"draw: only {len(pool)} {kind} lines, {half} needed")
                return 1
            drawn += shuffle(pool, half, f"{options.seed}:{kind}:{len(existing)}", work)

    # Number the new rows after the existing ones
    numbers = [int(row["id"][1:]) for row in existing if row["id"][1:].isdigit()]
    next_id = max(numbers, default=0) + 1
    rows = []
    for key in drawn:
        relative, number, kind, old, new, operator = details[key]
        if "\t" in old:
            print(f"draw: {key} holds a tab")
            return 1
        rows.append([f"m{next_id:02d}", relative, str(number), kind, old, new, "", "no", ""])
        print(f"draw: m{next_id:02d} {key} {kind} ({operator})")
        next_id += 1

    # Write the table, or add to it
    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out, "a" if existing else "w", encoding="utf-8") as handle:
        if not existing:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw: {len(rows)} rows written to {os.path.relpath(out, root)} (seed {options.seed})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
