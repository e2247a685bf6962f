#!/usr/bin/env python3
# Abstract of a hard block for the instance

import argparse
import re
import sys
from pathlib import Path


def fail(message):
    print(f"block_abstract: FAIL, {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser(
        description="Copy a block's abstract with its obstruction on one layer cut back to its power pins."
    )
    parser.add_argument("--layer", default="TopMetal2")
    parser.add_argument("source", type=Path)
    parser.add_argument("target", type=Path)
    args = parser.parse_args()

    if not args.source.is_file():
        fail(f"no abstract {args.source}")
    lines = args.source.read_text().splitlines(keepends=True)
    macros = [line.split()[1] for line in lines if re.match(r"^MACRO\s+\S+", line)]
    if len(macros) != 1:
        fail(f"{args.source} holds {len(macros)} macros, not one")
    print(f"block_abstract: {macros[0]} from {args.source}")

    # Find the extent of the power and ground pins on the layer
    x_min = x_max = None
    pin_use = None
    section = None
    layer = None
    for line in lines:
        words = line.split()
        if not words:
            continue
        if words[0] == "PIN":
            section, pin_use = "pin", None
        elif words[0] == "OBS":
            section = "obs"
        elif words[0] == "USE" and section == "pin":
            pin_use = words[1]
        elif words[0] == "LAYER":
            layer = words[1]
        elif words[0] == "RECT" and section == "pin" and pin_use in ("POWER", "GROUND") and layer == args.layer:
            x0, x1 = float(words[1]), float(words[3])
            x_min = x0 if x_min is None else min(x_min, x0)
            x_max = x1 if x_max is None else max(x_max, x1)
    if x_min is None:
        fail(f"no power or ground pin on {args.layer}")

    # Cut each obstruction on the layer to that extent
    out = []
    section = None
    layer = None
    cut = 0
    for line in lines:
        words = line.split()
        if words and words[0] == "OBS":
            section = "obs"
        elif words and words[0] == "END" and section == "obs" and len(words) == 1:
            section = None
        elif words and words[0] == "LAYER":
            layer = words[1]
        if section == "obs" and layer == args.layer and words and words[0] == "RECT":
            x0, y0, x1, y1 = (float(value) for value in words[1:5])
            x0, x1 = max(x0, x_min), min(x1, x_max)
            if x0 < x1:
                indent = line[: len(line) - len(line.lstrip())]
                out.append(f"{indent}RECT  {x0:g} {y0:g} {x1:g} {y1:g} ;\n")
            cut += 1
            continue
        out.append(line)
    if cut == 0:
        fail(f"no obstruction on {args.layer}")

    args.target.parent.mkdir(parents=True, exist_ok=True)
    args.target.write_text("".join(out))
    print(
        f"block_abstract: {cut} obstructions on {args.layer} cut to x {x_min:g} to {x_max:g} um, "
        f"the extent of the power pins there, in {args.target}"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
