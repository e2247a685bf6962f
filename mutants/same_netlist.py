#!/usr/bin/env python3
# Netlist identity of a mutant

import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "mutants"))

from run_mutants import apply_row, read_table  # noqa: E402

FILELISTS = ["rtl/amb_qec.f"]


def sources(tree):
    files = []
    for filelist in FILELISTS:
        folder = os.path.dirname(os.path.join(tree, filelist))
        with open(os.path.join(tree, filelist), encoding="utf-8") as handle:
            for line in handle:
                name = re.sub(r"//.*", "", line).strip()
                if name.endswith(".sv"):
                    files.append(os.path.join(folder, name))
    return files


def netlist(tree, top, work, name):
    """Elaborate and optimize one module with Yosys; return its cells and wires without attributes."""
    script = os.path.join(work, f"{name}.ys")
    output = os.path.join(work, f"{name}.il")
    with open(script, "w", encoding="utf-8") as handle:
        handle.write(f"read_slang -DSYNTHESIS {' '.join(sources(tree))} --top {top}\n")
        handle.write(f"hierarchy -top {top}\nproc\nflatten\nopt -full\nopt_clean -purge\n")
        handle.write(f"rename -enumerate -pattern n%\nwrite_rtlil {output}\n")
    print(f"same netlist: elaborating {top} of the {name} tree", flush=True)
    subprocess.run(["yosys", "-q", "-l", os.path.join(work, f"{name}.log"), script],
                   check=True, env=dict(os.environ, TMPDIR="/tmp"))
    with open(output, encoding="utf-8") as handle:
        return [line for line in handle if not line.lstrip().startswith("attribute ")]


def main():
    parser = argparse.ArgumentParser(
        description="Show that a mutation row elaborates to the same netlist as the original RTL.")
    parser.add_argument("row", help="row id, such as m71")
    parser.add_argument("--table", default=os.path.join(ROOT, "mutants", "table.tsv"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "same_netlist"))
    options = parser.parse_args()

    rows = {row["id"]: row for row in read_table(options.table)}
    if options.row not in rows:
        print(f"same netlist: no row {options.row}")
        return 1
    row = rows[options.row]
    top = os.path.splitext(os.path.basename(row["file"]))[0]

    # Copy the RTL and apply the row to the copy
    work = os.path.abspath(os.path.join(options.work, options.row))
    shutil.rmtree(work, ignore_errors=True)
    tree = os.path.join(work, "tree")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    problem = apply_row(tree, row)
    if problem:
        print(f"same netlist: {problem}")
        return 1

    original = netlist(ROOT, top, work, "original")
    mutant = netlist(tree, top, work, "mutant")
    if original != mutant:
        print(f"same netlist: {options.row} gives a different netlist of {top}, FAIL")
        return 1
    print(f"same netlist: {options.row} gives the same netlist of {top} as the original, "
          f"{len(original)} lines, PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
