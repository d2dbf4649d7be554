#!/usr/bin/env python3
"""In-field additions of the Full reduced build"""

import argparse
import sys

import area_report
import collar_area
from area_report import ParseError

SRAM_SHAPES = [(shape, module) for shape, module in collar_area.SHAPES
               if shape != collar_area.ROM_SHAPE]
SEQUENCER = "u_core.g_infield.u_infield_seq"
REGMAP = "u_core.u_regmap"
REGMAP_FIELDS = "u_core.u_regmap.g_ift."
SPINE = "u_core.g_cl[{}].g_built.u_cluster.u_spine"
REGISTERS = ("wm_gated_reg", "wm_latch_reg", "wm_regmap_field")
EPSILON = 0.005


class Run:
    """Area of every instance of one hierarchical run, by instance path below the top."""

    def __init__(self, stat_path, top):
        modules, self.total = area_report.load_modules(stat_path, top)
        paths = {name: self.path_of(name, top, stat_path) for name in modules}
        self.instances = {}
        self.children = {}
        self.parent = {}
        for name, data in modules.items():
            path = paths[name]
            if path in self.instances:
                raise ParseError(f"{stat_path}: instance {path} listed twice")
            area = float(data["area"])
            own = area
            children = []
            for cell, cells in data["num_cells_by_type"].items():
                child = cell.lstrip("\\")
                if child in modules:
                    if cells != 1:
                        raise ParseError(f"{stat_path}: {name} holds {cells} copies of {child}")
                    own -= float(modules[child]["area"])
                    children.append(paths[child])
                    self.parent[paths[child]] = path
            self.instances[path] = (area_report.base_name(name), area, own)
            self.children[path] = children
        own_sum = sum(own for _, _, own in self.instances.values())
        if abs(own_sum - self.total) > 0.01:
            raise ParseError(f"{stat_path}: instance areas sum to {own_sum:.2f} um2,"
                             f" stat reports {self.total:.2f} um2")

    @staticmethod
    def path_of(name, top, stat_path):
        # Every module but the top is named after its one instance (module$top.path)
        path = name.split("$", 1)[1] if "$" in name else name
        if path == top:
            return ""
        if path.startswith(top + "."):
            return path[len(top) + 1:]
        raise ParseError(f"{stat_path}: module {name} carries no instance path")

    def area(self, path):
        entry = self.instances.get(path)
        return None if entry is None else entry[1]

    def of_module(self, module):
        return {path: entry for path, entry in self.instances.items() if entry[0] == module}

    def below(self, prefix, module):
        """Sum the areas of the outermost instances of a module under a path prefix."""
        paths = [path for path, entry in self.instances.items()
                 if path.startswith(prefix) and entry[0] == module]
        outer = [path for path in paths
                 if not any(path != other and path.startswith(other + ".") for other in paths)]
        return len(outer), sum(self.instances[path][1] for path in outer)

    def parts(self, path):
        """Split one instance into its own cells and its submodules, by module name."""
        parts = {"own cells": self.instances[path][2]}
        for child in self.children[path]:
            child_base, child_area, _ = self.instances[child]
            parts[child_base] = parts.get(child_base, 0.0) + child_area
        return parts

    def own_by_module(self):
        """Sum own cells per module, a register wrapper's cells with the module that holds it."""
        totals = {}
        for path, (_, _, own) in self.instances.items():
            owner = path
            while self.instances[owner][0] in REGISTERS:
                owner = self.parent[owner]
            module = self.instances[owner][0]
            totals[module] = totals.get(module, 0.0) + own
        return totals


def shapes_of_clusters(params):
    clusters = collar_area.literal_value(params["NUM_CLUSTERS"])
    shapes = collar_area.literal_value(params["CL_SHAPE"])
    width = collar_area.SHAPE_W
    return [collar_area.SHAPES[(shapes >> (cluster * width)) & ((1 << width) - 1)][0]
            for cluster in range(clusters)]


def signed(value):
    return f"{value:+9.2f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="Yosys stat -json -liberty output of the run at INFIELD 1")
    parser.add_argument("baseline", help="the same output of the run at INFIELD 0")
    parser.add_argument("--params", required=True, help="parameter file of the reduced build")
    parser.add_argument("--top", default="wm_mbist_full")
    args = parser.parse_args()

    params = collar_area.read_params(args.params)
    if params.get("INFIELD") != "1":
        raise ParseError(f"{args.params} does not set INFIELD=1")
    cluster_shapes = shapes_of_clusters(params)
    built = Run(args.stat, args.top)
    base = Run(args.baseline, args.top)
    status = 0

    # Totals of both runs
    print(f"infield: Full reduced build, runs that keep the hierarchy, {built.total:.2f} um2"
          f" at INFIELD 1 and {base.total:.2f} um2 at INFIELD 0,"
          f" in-field additions {built.total - base.total:+.2f} um2")
    print(f"infield:   {'':28s} {'INFIELD 1':>9s} {'INFIELD 0':>9s} {'added':>9s}")

    # Compare each collar shape, whole collar with its submodules
    for shape, module in SRAM_SHAPES + [(collar_area.ROM_SHAPE,
                                          dict(collar_area.SHAPES)[collar_area.ROM_SHAPE])]:
        with_infield = built.of_module(module)
        without = base.of_module(module)
        if not with_infield or not without or len(with_infield) != len(without):
            print(f"infield:   {shape} collar {module}: {len(with_infield)} instances at"
                  f" INFIELD 1, {len(without)} at INFIELD 0, no figure")
            status = 1
            continue
        count = len(with_infield)
        area_with = sum(entry[1] for entry in with_infield.values()) / count
        area_without = sum(entry[1] for entry in without.values()) / count
        print(f"infield:   {shape + ' collar, um2 each':28s} {area_with:9.2f} {area_without:9.2f}"
              f" {signed(area_with - area_without)}")
        if shape == collar_area.ROM_SHAPE:
            continue
        split_with, split_without = {}, {}
        for path in with_infield:
            for part, area in built.parts(path).items():
                split_with[part] = split_with.get(part, 0.0) + area / count
        for path in without:
            for part, area in base.parts(path).items():
                split_without[part] = split_without.get(part, 0.0) + area / count
        for part in sorted(set(split_with) | set(split_without)):
            before = split_without.get(part, 0.0)
            after = split_with.get(part, 0.0)
            if abs(after - before) > EPSILON:
                print(f"infield:     {part:26s} {after:9.2f} {before:9.2f} {signed(after - before)}")

    # Compare the spine of each cluster
    for cluster, shape in enumerate(cluster_shapes):
        path = SPINE.format(cluster)
        area_with = built.area(path)
        area_without = base.area(path)
        label = f"spine of cluster {cluster} ({shape})"
        if area_with is None or area_without is None:
            print(f"infield:   {label}: missing from the run at INFIELD"
                  f" {1 if area_with is None else 0}, no figure")
            status = 1
            continue
        print(f"infield:   {label:28s} {area_with:9.2f} {area_without:9.2f}"
              f" {signed(area_with - area_without)}")

    # Sequencer and its register fields
    sequencer = built.area(SEQUENCER)
    if sequencer is None or base.area(SEQUENCER) is not None:
        print("infield:   wm_infield_seq must be built at INFIELD 1 and absent at INFIELD 0,"
              " no figure")
        status = 1
    else:
        print(f"infield:   {'wm_infield_seq':28s} {sequencer:9.2f} {'':>9s} {signed(sequencer)}")
    fields, field_area = built.below(REGMAP_FIELDS, "wm_regmap_field")
    base_fields, _ = base.below(REGMAP_FIELDS, "wm_regmap_field")
    regmap_with = built.area(REGMAP)
    regmap_without = base.area(REGMAP)
    if not fields or base_fields or regmap_with is None or regmap_without is None:
        print(f"infield:   in-field register fields: {fields} at INFIELD 1, {base_fields} at"
              " INFIELD 0, no figure")
        status = 1
    else:
        rest = regmap_with - field_area - regmap_without
        print(f"infield:   {'register fields (' + str(fields) + ')':28s} {field_area:9.2f}"
              f" {'':>9s} {signed(field_area)}")
        print(f"infield:   {'rest of wm_regmap':28s} {regmap_with - field_area:9.2f}"
              f" {regmap_without:9.2f} {signed(rest)}")
        if sequencer is not None:
            print(f"infield: sequencer with its registers {sequencer + field_area + rest:.2f} um2:"
                  f" wm_infield_seq {sequencer:.2f} (with its count and both signature"
                  f" registers), the register fields of control, period, grant wait and"
                  f" eligible mask {field_area:.2f}, and the register map's other growth"
                  f" {rest:+.2f} (sticky fail bits, decode, read multiplexer, interrupts,"
                  f" arbitration)")

    # Spread the whole difference over modules by their own cells
    print("infield: additions by module, own cells summed over instances, register wrappers"
          " counted with the module that holds them, um2")
    own_with = built.own_by_module()
    own_without = base.own_by_module()
    summed = 0.0
    for module in sorted(set(own_with) | set(own_without),
                         key=lambda name: -(own_with.get(name, 0.0) - own_without.get(name, 0.0))):
        added = own_with.get(module, 0.0) - own_without.get(module, 0.0)
        summed += added
        if abs(added) > EPSILON:
            print(f"infield:   {module:28s} {own_with.get(module, 0.0):9.2f}"
                  f" {own_without.get(module, 0.0):9.2f} {signed(added)}")
    if abs(summed - (built.total - base.total)) > 0.01:
        print(f"infield: module additions sum to {summed:.2f} um2, the totals differ by"
              f" {built.total - base.total:.2f} um2")
        status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, KeyError, ParseError, ValueError) as error:
        print(f"infield: {error}", file=sys.stderr)
        sys.exit(1)
