#!/usr/bin/env python3
# Register map of the software header

import argparse
import os
import re
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
HEADER = os.path.join(ROOT, "sw", "amb_qec_regs.h")

DEFINE = re.compile(r"^#define\s+(AMB_QEC_\w+)\s+(0x[0-9A-Fa-f]+|[0-9]+)u(?:\s*/\*\s*(\w+)\s*\*/)?\s*$")


def read_header(path):
    """Return every constant of the header and the access noted beside each offset."""
    values = {}
    access = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) < 3 or words[0] != "#define" or "(" in words[1]:
                continue
            match = DEFINE.match(line.strip())
            if not match:
                sys.exit(f"gen: {path}:{number}: cannot read {line.strip()!r}")
            name, text, note = match.groups()
            values[name] = int(text, 0)
            if name.startswith("AMB_QEC_REG_"):
                if not note:
                    sys.exit(f"gen: {path}:{number}: offset {name} has no access note")
                access[name[len("AMB_QEC_REG_"):]] = note
            elif note:
                access[name[len("AMB_QEC_"):]] = note
    return values, access


def table_words(values, access, block):
    """Words of a calibration table block, eight 4-bit entries to a word."""
    base = f"{block}_BASE"
    if base not in access:
        return []
    needed = [f"AMB_QEC_{block}_WORDS", f"AMB_QEC_{block}_ENTRIES", "AMB_QEC_TABLE_ENTRY_MASK",
              "AMB_QEC_TABLE_WORD_RESET"]
    missing = [name for name in needed if name not in values]
    if missing:
        sys.exit(f"gen: {block} has a base but no {', '.join(missing)}")
    words = []
    entry_mask = values["AMB_QEC_TABLE_ENTRY_MASK"]
    entries = values[f"AMB_QEC_{block}_ENTRIES"]
    for word in range(values[f"AMB_QEC_{block}_WORDS"]):
        mask = 0
        for k in range(min(8, entries - 8 * word)):
            mask |= entry_mask << (4 * k)
        offset = values[f"AMB_QEC_{base}"] + 4 * word
        reset = values["AMB_QEC_TABLE_WORD_RESET"] & mask
        words.append(f"reg {offset:03x} {block}[{word}] {access[base]} {reset:08x} {mask:08x}\n")
    return words


def field_mask(values, register):
    """Union of the field masks that the header gives for a register."""
    if register == "STALL_DEPTH" or register.startswith("THROTTLE_"):
        return values["AMB_QEC_RISE_MASK"] | values["AMB_QEC_RELEASE_MASK"]
    if register.startswith("GRANT_SPACING_"):
        return values["AMB_QEC_GRANT_SPACING_MASK"]
    if register in ("IRQ_STATUS", "IRQ_ENABLE"):
        return values["AMB_QEC_IRQ_ALL"]
    mask = 0
    found = False
    for name, value in values.items():
        if name.startswith(f"AMB_QEC_{register}_") and name.endswith("MASK"):
            mask |= value
            found = True
    return mask if found else None


def reset_value(values, register):
    if register == "ID":
        return values.get("AMB_QEC_ID_VALUE")
    return values.get(f"AMB_QEC_{register}_RESET")


def main():
    parser = argparse.ArgumentParser(description="Write the header's register map for tb_regs.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--header", default=HEADER)
    options = parser.parse_args()
    values, access = read_header(options.header)
    blocks = [name[:-len("_BASE")] for name in access if name.endswith("_BASE")]
    with open(options.out, "w", encoding="utf-8") as handle:
        for block in blocks:
            handle.writelines(table_words(values, access, block))
        for register, note in access.items():
            if register.endswith("_BASE"):
                continue
            offset = values[f"AMB_QEC_REG_{register}"]
            reset = reset_value(values, register)
            mask = field_mask(values, register)
            handle.write("reg {:03x} {} {} {} {}\n".format(
                offset, register, note,
                "-" if reset is None else f"{reset:08x}",
                "-" if mask is None else f"{mask:08x}"))
    print(f"gen: {len(access) - len(blocks)} registers and {len(blocks)} table blocks "
          f"from {os.path.relpath(options.header, ROOT)}")


if __name__ == "__main__":
    main()
