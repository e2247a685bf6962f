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
    """Return every constant of the header, the access noted beside each offset and each array base."""
    values = {}
    access = {}
    arrays = {}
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
            elif name.endswith("_BASE") and note:
                arrays[name[len("AMB_QEC_"):-len("_BASE")]] = note
    return values, access, arrays


def array_words(values, array):
    """Offset, name, reset value and field mask of every word of a register array."""
    entries = values.get(f"AMB_QEC_{array}_ENTRIES")
    words = values.get(f"AMB_QEC_{array}_WORDS")
    if entries is None or words is None:
        sys.exit(f"gen: array {array} needs AMB_QEC_{array}_ENTRIES and AMB_QEC_{array}_WORDS")
    if words != (entries + 7) // 8:
        sys.exit(f"gen: array {array} has {words} words for {entries} entries")
    base = values[f"AMB_QEC_{array}_BASE"]
    rows = []
    for word in range(words):
        fields = min(8, entries - 8 * word)
        mask = (1 << (4 * fields)) - 1
        reset = values["AMB_QEC_TABLE_WORD_RESET"] & mask
        rows.append((base + 4 * word, f"{array}[{word}]", reset, mask))
    return rows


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
    options = parser.parse_args()
    values, access, arrays = read_header(HEADER)
    count = 0
    with open(options.out, "w", encoding="utf-8") as handle:
        for register, note in access.items():
            offset = values[f"AMB_QEC_REG_{register}"]
            reset = reset_value(values, register)
            mask = field_mask(values, register)
            handle.write("reg {:03x} {} {} {} {}\n".format(
                offset, register, note,
                "-" if reset is None else f"{reset:08x}",
                "-" if mask is None else f"{mask:08x}"))
            count += 1
        for array, note in arrays.items():
            for offset, name, reset, mask in array_words(values, array):
                handle.write(f"reg {offset:03x} {name} {note} {reset:08x} {mask:08x}\n")
                count += 1
    print(f"gen: {count} registers from {os.path.relpath(HEADER, ROOT)}")


if __name__ == "__main__":
    main()
