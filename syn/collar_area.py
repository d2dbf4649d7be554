#!/usr/bin/env python3
"""Area per collar of the Full reduced build beside the default build"""

import argparse
import re
import sys

import area_report
from area_report import ParseError

# Collar module of each shape, in the order of the shape codes
SHAPES = [
    ("S72", "wm_collar_s72"),
    ("T128", "wm_collar_t128"),
    ("S32", "wm_collar_s32"),
    ("R32", "wm_collar_r32"),
]
SHAPE_W = 2
MEMS_W = 5
ROM_SHAPE = "R32"

LITERAL = re.compile(r"^(?:(\d+)?'([hHdDbB]))?([0-9a-fA-F_]+)$")


def literal_value(text):
    match = LITERAL.match(text)
    if not match:
        raise ParseError(f"cannot read the parameter value {text}")
    base = {"h": 16, "d": 10, "b": 2}[(match.group(2) or "d").lower()]
    return int(match.group(3).replace("_", ""), base)


def read_params(path):
    params = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith(("#", "//")):
                continue
            name, equals, value = line.partition("=")
            if not equals or not name.strip().isidentifier():
                raise ParseError(f"{path}:{number}: cannot parse: {line}")
            params[name.strip()] = value.strip()
    return params


def expected_collars(params, path):
    """Count the collars of each shape that the build's cluster parameters ask for."""
    for name in ("NUM_CLUSTERS", "CL_SHAPE", "CL_MEMS"):
        if name not in params:
            raise ParseError(f"{path}: no {name}")
    clusters = literal_value(params["NUM_CLUSTERS"])
    shapes = literal_value(params["CL_SHAPE"])
    mems = literal_value(params["CL_MEMS"])
    counts = {module: 0 for _, module in SHAPES}
    for cluster in range(clusters):
        shape = (shapes >> (cluster * SHAPE_W)) & ((1 << SHAPE_W) - 1)
        counts[SHAPES[shape][1]] += (mems >> (cluster * MEMS_W)) & ((1 << MEMS_W) - 1)
    return clusters, counts


def collar_figures(stat_path, top):
    """Return the total area, and per collar module its count, mean, min, max, SECDED each
    and the summed areas of its parts."""
    modules, design_area = area_report.load_modules(stat_path, top)
    _, _, _, _, collar_area = area_report.walk(modules, top)
    figures = {}
    for module, entries in collar_area.items():
        count = sum(instances for instances, _, _ in entries)
        if not count:
            continue
        logic = [own for _, own, _ in entries]
        summed = sum(instances * own for instances, own, _ in entries)
        secded = sum(instances * ecc for instances, _, ecc in entries)
        figures[module] = [count, summed / count, min(logic), max(logic), secded / count,
                           collar_parts(modules, module)]
    return design_area, figures


def collar_parts(modules, collar):
    """Sum the area of each collar instance's own cells and of each submodule, per collar."""
    parts = {}
    instances = 0
    for name, data in modules.items():
        if area_report.base_name(name) != collar:
            continue
        instances += 1
        own = float(data["area"])
        for cell, cells in data["num_cells_by_type"].items():
            child = cell.lstrip("\\")
            if child in modules:
                area = cells * float(modules[child]["area"])
                own -= area
                base = area_report.base_name(child)
                parts[base] = parts.get(base, 0.0) + area
        parts["own cells"] = parts.get("own cells", 0.0) + own
    return {part: area / instances for part, area in parts.items()}


def cell(figure):
    if figure is None:
        return f"{'none':>7s} {'':>9s} {'':>11s}"
    count, mean, _, _, secded, _ = figure
    ecc = f"{secded:11.2f}" if secded else f"{'':>11s}"
    return f"{count:7d} {mean:9.2f} {ecc}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="Yosys stat -json -liberty output of the reduced run")
    parser.add_argument("--params", required=True, help="parameter file of the reduced build")
    parser.add_argument("--default", help="the same output of the default build's run")
    parser.add_argument("--top", default="wm_mbist_full")
    args = parser.parse_args()

    clusters, expected = expected_collars(read_params(args.params), args.params)
    total, reduced = collar_figures(args.stat, args.top)
    default = None
    if args.default:
        default_total, default = collar_figures(args.default, args.top)

    # Table of both runs
    print(f"collar: per collar, runs that keep the hierarchy, Full reduced build"
          f" ({clusters} clusters, {total:.2f} um2)"
          + (f" and Full default build ({default_total:.2f} um2)" if default is not None else ""))
    print("collar: SECDED is the encoder and decoder pair of an S72 collar, listed apart")
    header = f"{'collars':>7s} {'um2 each':>9s} {'SECDED each':>11s}"
    print((f"collar:   {'':21s} {'reduced build':29s}"
           + (f" | {'default build':29s}" if default is not None else "")).rstrip())
    print(f"collar:   {'shape':5s} {'module':15s} {header}" + (f" | {header}" if default is not None else ""))
    status = 0
    for shape, module in SHAPES:
        line = f"collar:   {shape:5s} {module:15s} {cell(reduced.get(module))}"
        if default is not None:
            line += f" | {cell(default.get(module))}"
        print(line.rstrip())

    # Parts and spread of the reduced build's collars
    for shape, module in SHAPES:
        figure = reduced.get(module)
        if not figure:
            continue
        parts = ", ".join(f"{part} {area:.2f}" for part, area in
                          sorted(figure[5].items(), key=lambda item: -item[1]))
        print(f"collar: {shape} collar of the reduced build, um2 each: {parts}")
        if figure[2] != figure[3]:
            print(f"collar: {shape} collars of the reduced build range from {figure[2]:.2f}"
                  f" to {figure[3]:.2f} um2")

    # Check the counts against the parameters
    for shape, module in SHAPES:
        built = reduced[module][0] if module in reduced else 0
        if built != expected[module]:
            print(f"collar: the reduced build holds {built} {module} collars,"
                  f" its parameters ask for {expected[module]}")
            status = 1
    rom = dict(SHAPES)[ROM_SHAPE]
    if rom not in reduced:
        print(f"collar: the reduced build holds no {rom}, so the ROM collar area is missing")
        status = 1
    else:
        print(f"collar: ROM collar ({rom}) {reduced[rom][1]:.2f} um2 each in the reduced build")
    if default is not None:
        for shape, module in SHAPES:
            if shape != ROM_SHAPE and module not in default:
                print(f"collar: the default build holds no {module}")
                status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ParseError, ValueError) as error:
        print(f"collar: {error}", file=sys.stderr)
        sys.exit(1)
