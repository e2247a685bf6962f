"""Case files of decoder windows."""

import numpy as np

from .calib import MAX_ANC, MAX_DATA, TIME_ENTRIES, CalTable
from .decoder import Layer, Shape


def hex_of(values, width):
    number = 0
    for index, value in enumerate(values):
        number |= int(value) << (index * width)
    return f"{number:x}"


def values_of(text, width, count):
    number = int(text, 16)
    return np.array([(number >> (index * width)) & ((1 << width) - 1) for index in range(count)],
                    dtype=np.uint8)


def write_case(handle, name, d, t, layers, shape, table, cluster_cap, note=""):
    """One case: a window of flag codes, its shape, cluster cap and calibration table."""
    if note:
        handle.write(f"# {note}\n")
    handle.write(f"case {name} {d} {t} {shape.layers} {int(shape.bottom_open)} {int(shape.top_open)} "
                 f"{cluster_cap}\n")
    handle.write(f"table {hex_of(table.x_data, 4)} {hex_of(table.z_data, 4)} {hex_of(table.time, 4)}\n")
    for number in range(shape.layers):
        layer = layers[number]
        handle.write(f"layer {number} {hex_of(layer.events, 1)} {hex_of(layer.time_weight, 2)} "
                     f"{hex_of(layer.space_weight, 2)}\n")
    handle.write("end\n")


def read_cases(path):
    """Cases of a file as dicts of name, d, t, layers, shape, table and cluster_cap."""
    cases = []
    case = None
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            where = f"{path}:{number}"
            if fields[0] == "case" and case is None and len(fields) == 8:
                d, t, count, bottom, top, cap = (int(value) for value in fields[2:])
                case = {"name": fields[1], "d": d, "t": t, "shape": Shape(count, bool(bottom), bool(top)),
                        "cluster_cap": cap, "layers": [], "table": None}
            elif fields[0] == "table" and case is not None and len(fields) == 4:
                case["table"] = CalTable(values_of(fields[1], 4, MAX_DATA), values_of(fields[2], 4, MAX_DATA),
                                         values_of(fields[3], 4, TIME_ENTRIES))
            elif fields[0] == "layer" and case is not None and len(fields) == 5:
                if int(fields[1]) != len(case["layers"]):
                    raise ValueError(f"{where}: layer {fields[1]} out of order")
                n_data = case["d"] * case["d"]
                n_anc = (n_data - 1) // 2
                case["layers"].append(Layer(values_of(fields[2], 1, MAX_ANC)[:n_anc],
                                            values_of(fields[3], 2, MAX_ANC)[:n_anc],
                                            values_of(fields[4], 2, MAX_DATA)[:n_data]))
            elif fields[0] == "end" and case is not None:
                if case["table"] is None or len(case["layers"]) != case["shape"].layers:
                    raise ValueError(f"{where}: case {case['name']} is incomplete")
                cases.append(case)
                case = None
            else:
                raise ValueError(f"{where}: cannot parse {line.strip()!r}")
    if case is not None:
        raise ValueError(f"{path}: case {case['name']} has no end")
    return cases
