#!/usr/bin/env python3
"""Area report of the default build of one variant"""

import argparse
import fnmatch
import json
import re
import sys
from collections import defaultdict

import macro_area

# Allowance table, in um2. A row counts the modules named, the modules inside them, and
# nothing else. The remaining top-level logic is the last row.
ALLOWANCES = [
    ("48 collars, test mux, compare, isolation, readout mask, pipeline flops", 2100,
     ["wm_collar_s72", "wm_collar_t128", "wm_collar_s32", "wm_collar_r32"]),
    ("16 SECDED encoder and decoder pairs with their INTEST multiplexers", 1000,
     ["wm_secded_enc", "wm_secded_dec"]),
    ("spines and return lines", 100, ["wm_spine"]),
    ("four controllers with FIFO, fetch and program store", 1170,
     ["wm_ctrl", "wm_prog_store"]),
    ("TAP, 1500 network, wrappers, WBR cells, INTEST registers", 320,
     ["wm_tap", "wm_wsp_net", "wm_wrapper"]),
    ("register map, APB, scheduler", 600,
     ["wm_apb", "wm_reg_xing", "wm_regmap", "wm_sched"]),
    ("three fail CAMs with spare records, three BIRA engines", 700,
     ["wm_fail_cam", "wm_spare_rec", "wm_bira", "wm_bira_order", "wm_repair_an"]),
    ("repair chains", 430, ["wm_repair_chain", "wm_repair_seg"]),
    ("fuse controller", 180, ["wm_fuse*"]),
]
GLUE_LABEL = "top-level synchronizers and glue"
GLUE_ALLOWANCE = 100

UNITS = [unit for _, _, units in ALLOWANCES for unit in units]
COLLARS = ["wm_collar_s72", "wm_collar_t128", "wm_collar_s32", "wm_collar_r32"]
SECDED = ["wm_secded_enc", "wm_secded_dec"]
TOP_LEVEL = "top level"


class ParseError(Exception):
    pass


def base_name(module):
    return module.lstrip("\\").split("$", 1)[0]


def is_unit(base, patterns=UNITS):
    return any(fnmatch.fnmatchcase(base, pattern) for pattern in patterns)


def load_modules(stat_path, top):
    with open(stat_path) as stat_file:
        try:
            stat = json.load(stat_file)
        except json.JSONDecodeError as error:
            raise ParseError(f"{stat_path}: {error}") from error
    modules = stat.get("modules")
    design = stat.get("design")
    if not modules or not design:
        raise ParseError(f"{stat_path}: no modules or design section")
    by_name = {name.lstrip("\\"): data for name, data in modules.items()}
    if top not in by_name:
        raise ParseError(f"{stat_path}: top module {top} not found")
    for name, data in by_name.items():
        if "num_cells_by_type" not in data:
            raise ParseError(f"{stat_path}: module {name} has no cell list")
        # Yosys leaves out the area of a module without cells, such as an address
        # generator that a ROM cluster reduces to wires
        if "area" not in data:
            if data.get("num_cells") != 0 or data["num_cells_by_type"]:
                raise ParseError(f"{stat_path}: module {name} has no area")
            data["area"] = 0.0
    return by_name, float(design["area"])


def walk(modules, top):
    """Sum each module's own cell area into its nearest enclosing unit.

    Yosys reports a module's area including its submodules, so the own area
    is what remains after the submodules are taken off.
    """
    unit_area = defaultdict(float)
    unit_count = defaultdict(int)
    unit_parts = defaultdict(lambda: defaultdict(float))
    other_area = defaultdict(float)
    collar_area = defaultdict(list)

    def visit(name, count, unit, collar):
        data = modules[name]
        base = base_name(name)
        if is_unit(base):
            unit = base
            unit_count[base] += count
        if base in COLLARS:
            collar = [count, 0.0, 0.0]
            collar_area[base].append(collar)
        own = float(data["area"])
        for cell, cells in data["num_cells_by_type"].items():
            child = cell.lstrip("\\")
            if child in modules:
                own -= cells * float(modules[child]["area"])
        if unit:
            unit_area[unit] += count * own
            unit_parts[unit][base] += count * own
        else:
            other_area[base] += count * own
        if collar:
            collar[2 if unit in SECDED else 1] += own * count / collar[0]
        for cell, cells in data["num_cells_by_type"].items():
            child = cell.lstrip("\\")
            if child in modules:
                visit(child, count * cells, unit, collar)

    visit(top, 1, None, None)
    return unit_area, unit_count, unit_parts, other_area, collar_area


FLAT_AREA_LINE = re.compile(r"^\s*Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)\s*$")


def read_flat_area(path, top):
    """Return the cell area of the flattened netlist from the layout flow's synthesis report."""
    area = None
    with open(path) as stat_file:
        for line in stat_file:
            match = FLAT_AREA_LINE.match(line)
            if match and match.group(1) == top:
                area = float(match.group(2))
    if area is None:
        raise ParseError(f"{path}: no chip area line for {top}")
    return area


def units_of(units, unit_count):
    return sorted(name for name in unit_count if unit_count[name] and is_unit(name, units))


LABELS = ("unbuffered", "buffered")
AREA_LABELS = ("unbuffered", "designed", "buffered")

# Timed corner of each check: setup at the slow corner, hold at both
TIMED = (("WC", "setup"), ("WC", "hold"), ("BC", "hold"))

# Checks that every build has paths for, so a missing result fails. Path delay
# holds the maximum-delay crossings, which have no hold check.
REQUIRED = {
    "clk": TIMED,
    "tck": TIMED,
    "path_delay": (("WC", "setup"),),
    "asynchronous": TIMED,
}

# The asynchronous group carries recovery and removal in the setup and hold checks
CHECK_NAMES = {("asynchronous", "setup"): "recovery", ("asynchronous", "hold"): "removal"}


def check_name(group, check):
    return CHECK_NAMES.get((group, check), check)


def read_summary(path):
    """Read the summary that sta.tcl writes for the netlists."""
    summary = {"check": None, "ports": None, "missing": [], "area": {}, "hold_buffers": None,
               "slack": {}}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            timed = (len(fields) >= 5 and fields[1] in LABELS
                     and (fields[2], fields[4]) in TIMED)
            try:
                if kind == "check" and len(fields) == 2:
                    summary["check"] = int(fields[1])
                elif kind == "ports" and len(fields) == 3:
                    summary["ports"] = (int(fields[1]), int(fields[2]))
                elif kind == "port_missing" and len(fields) == 4:
                    summary["missing"].append(" ".join(fields[1:]))
                elif kind == "area" and len(fields) == 4 and fields[1] in AREA_LABELS:
                    summary["area"][fields[1]] = (float(fields[2]), int(fields[3]))
                elif kind == "hold_buffers" and len(fields) == 3:
                    summary["hold_buffers"] = (int(fields[1]), float(fields[2]))
                elif kind == "slack" and timed and len(fields) == 6 and fields[5] == "none":
                    summary["slack"][(fields[1], fields[2], fields[3], fields[4])] = None
                elif kind == "slack" and timed and len(fields) == 10:
                    summary["slack"][(fields[1], fields[2], fields[3], fields[4])] = (
                        float(fields[5]), float(fields[6]), int(fields[7]), fields[8], fields[9])
                else:
                    raise ParseError(f"{path}:{number}: cannot parse: {line.strip()}")
            except ValueError as error:
                raise ParseError(f"{path}:{number}: bad number: {line.strip()}") from error
    if summary["check"] is None:
        raise ParseError(f"{path}: no constraint check result")
    if summary["ports"] is None:
        raise ParseError(f"{path}: no port delay check result")
    if len(summary["missing"]) != summary["ports"][1]:
        raise ParseError(f"{path}: {summary['ports'][1]} ports without delays counted,"
                         f" {len(summary['missing'])} listed")
    for label in AREA_LABELS:
        if label not in summary["area"]:
            raise ParseError(f"{path}: no area of the {label} netlist")
    if summary["hold_buffers"] is None:
        raise ParseError(f"{path}: no hold buffer count")

    # Every group needs a line for each label and timed check
    groups = {group for _, _, group, _ in summary["slack"]}
    for group in groups:
        for label in LABELS:
            for corner, check in TIMED:
                if (label, corner, group, check) not in summary["slack"]:
                    raise ParseError(f"{path}: no {check_name(group, check)} line for"
                                     f" {group} at {corner}, {label}")
    return summary


def group_order(group):
    order = ("clk", "tck", "path_delay", "asynchronous", "gated_clock")
    return (order.index(group) if group in order else len(order), group)


def report_netlists(summary, variant, synthesized):
    """Print the areas of the flattened netlist before and after each repair."""
    name = "Full" if variant == "full" else "Lean"
    area_before, cells_before = summary["area"]["unbuffered"]
    area_designed, cells_designed = summary["area"]["designed"]
    area_after, cells_after = summary["area"]["buffered"]
    hold_count, hold_area = summary["hold_buffers"]
    print(f"summary: {name} default, flattened netlist of the layout flow's synthesis,"
          f" {cells_before} cells, {synthesized:.2f} um2 (OpenROAD sums {area_before:.2f} um2)")
    print(f"summary: {name} default after repair_design, {cells_designed} cells,"
          f" {area_designed:.2f} um2 ({cells_designed - cells_before:+d} cells,"
          f" {area_designed - area_before:+.2f} um2)")
    print(f"summary: {name} default after the hold repair, {cells_after} cells,"
          f" {area_after:.2f} um2 ({cells_after - cells_designed:+d} cells,"
          f" {area_after - area_designed:+.2f} um2; {hold_count} hold buffers,"
          f" {hold_area:.2f} um2)")
    return area_after


def report_timing(summary):
    """Print the slack table and fail on negative or missing slack of the buffered netlist."""
    slack = summary["slack"]
    groups = sorted({group for _, _, group, _ in slack} | set(REQUIRED), key=group_order)
    print("timing: wires without load, ideal clocks, so hold is checked before clock tree"
          " synthesis; the asynchronous group holds recovery (setup) and removal (hold)")
    print(f"timing:   {'group':13s} {'check':8s} {'corner':6s} {'worst, ps':>10s} {'TNS, ps':>12s}"
          f" {'failing':>8s} | {'unbuffered':>10s} {'TNS, ps':>12s} {'failing':>8s}")
    for group in groups:
        for corner, check in TIMED:
            cells = []
            for label in ("buffered", "unbuffered"):
                value = slack.get((label, corner, group, check))
                if value is None:
                    cells.append(f"{'none':>10s} {'':>12s} {'':>8s}")
                else:
                    cells.append(f"{value[0]:10.1f} {value[1]:12.1f} {value[2]:8d}")
            print(f"timing:   {group:13s} {check_name(group, check):8s} {corner:6s}"
                  f" {cells[0]} | {cells[1]}")

    status = 0
    for group in groups:
        for corner, check in TIMED:
            value = slack.get(("buffered", corner, group, check))
            name = check_name(group, check)
            if value is None:
                if (corner, check) in REQUIRED.get(group, ()):
                    print(f"timing: FAIL no {name} path in group {group} at {corner}"
                          " after buffering")
                    status = 1
                continue
            state = "met" if value[0] >= 0 else "FAIL"
            print(f"timing: worst {group} {name} at {corner} after buffering {value[0]:.1f} ps"
                  f" {state}: {value[3]} -> {value[4]}")
            if value[0] < 0:
                print(f"timing: FAIL negative {name} slack in group {group} at {corner}:"
                      f" TNS {value[1]:.1f} ps over {value[2]} endpoints, see sta_failing.txt")
                status = 1
    if status:
        print("timing: the buffered netlist fails timing")
    else:
        print("timing: no negative slack after buffering")

    ports, missing = summary["ports"]
    print(f"timing: {ports - missing} of {ports} data ports carry minimum and maximum delays")
    for line in summary["missing"]:
        print(f"timing:   missing on {line}")
    if missing:
        status = 1
    if summary["check"]:
        print(f"timing: constraint check reported {summary['check']} lines, see sta_check.txt")
        status = 1
    return status


def report(modules, design_area, top, summary_path, variant, synthesized):
    summary = read_summary(summary_path)
    unit_area, unit_count, unit_parts, other_area, collar_area = walk(modules, top)
    total = sum(unit_area.values()) + sum(other_area.values())
    if abs(total - design_area) > 0.01:
        raise ParseError(f"unit areas sum to {total:.2f} um2,"
                         f" stat reports {design_area:.2f} um2")

    # Area per unit
    print("area: per unit, from the run that keeps the hierarchy, summed over instances")
    print(f"area:   {'unit':16s} {'instances':>9s} {'um2':>10s} {'um2 each':>10s}")
    for unit in sorted(unit_count, key=lambda name: UNITS.index(
            next(pattern for pattern in UNITS if is_unit(name, [pattern])))):
        count = unit_count[unit]
        area = unit_area.get(unit, 0.0)
        print(f"area:   {unit:16s} {count:9d} {area:10.2f} {area / count:10.2f}")
        parts = unit_parts.get(unit, {})
        for part, part_area in sorted(parts.items(), key=lambda item: -item[1]):
            if part != unit:
                print(f"area:     {part:24s} {part_area:10.2f}")
    for base, area in sorted(other_area.items()):
        print(f"area:   {base:16s} {TOP_LEVEL:>9s} {area:10.2f}")

    # Area per collar of each shape
    print("area: per collar, from the run that keeps the hierarchy,"
          " SECDED encoder and decoder listed apart")
    for shape in COLLARS:
        entries = collar_area.get(shape, [])
        count = sum(instances for instances, _, _ in entries)
        if not count:
            print(f"area:   {shape:16s} not instantiated")
            continue
        logic = [own for _, own, _ in entries]
        secded = sum(instances * ecc for instances, _, ecc in entries)
        summed = sum(instances * own for instances, own, _ in entries)
        line = (f"area:   {shape:16s} {count:3d} x {summed / count:7.2f} um2"
                f" (min {min(logic):.2f}, max {max(logic):.2f})"
                f" = {summed:9.2f} um2")
        if secded:
            line += f", SECDED {secded / count:.2f} um2 each = {secded:.2f} um2"
        print(line)

    if variant == "lean":
        # The allowances and the area target are set for the Full variant only.
        print("summary: ------------------------------------------------------------")
        print(f"summary: Lean default, run that keeps the hierarchy {total:.2f} um2, no target")
        report_netlists(summary, variant, synthesized)
        return report_timing(summary)

    # Allowance table
    print("area: against the allowance table, from the run that keeps the hierarchy, um2")
    width = max(len(label) for label, _, _ in ALLOWANCES)
    missing = []
    for label, allowance, units in ALLOWANCES:
        built = units_of(units, unit_count)
        if not built:
            missing.append(label)
            print(f"area:   {label:{width}s} {'not built':>10s} {allowance:7,d}")
            continue
        area = sum(unit_area[unit] for unit in built)
        verdict = "ok" if area <= allowance else "MISS"
        print(f"area:   {label:{width}s} {area:10.2f} {allowance:7,d}  {verdict}")
    other = sum(other_area.values())
    verdict = "ok" if other <= GLUE_ALLOWANCE else "MISS"
    print(f"area:   {GLUE_LABEL:{width}s} {other:10.2f} {GLUE_ALLOWANCE:7,d}  {verdict}")
    print(f"area:   {'sum of the hierarchical run':{width}s} {total:10.2f}")

    # Closing summary, judged on the buffered flattened netlist
    macros = macro_area.macro_area()
    target = macro_area.TARGET_FRACTION * macros
    print("summary: ------------------------------------------------------------")
    print(f"summary: target {target:.2f} um2, 5% of the summed macro area {macros:.2f} um2")
    judged = report_netlists(summary, variant, synthesized)
    if missing:
        # Adding the missing units can only add area, so the total may still miss but never pass.
        verdict = "MISS" if judged > target else "not judged"
        print(f"summary: the netlist does not yet hold: {'; '.join(missing)}")
        print(f"summary: standard-cell area of the buffered, flattened Full default netlist"
              f" {judged:.2f} um2, total incomplete: {verdict}")
    else:
        verdict = "PASS" if judged <= target else "MISS"
        print(f"summary: standard-cell area of the buffered, flattened Full default netlist"
              f" {judged:.2f} um2 against {target:.2f} um2: {verdict}")
    return report_timing(summary)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="Yosys stat -json -liberty output of the hierarchical run")
    parser.add_argument("flat_stat", help="synthesis area report of the layout flow")
    parser.add_argument("summary", help="areas and slacks written by sta.tcl")
    parser.add_argument("--top", default="wm_mbist_full")
    parser.add_argument("--variant", choices=("full", "lean"), default="full")
    args = parser.parse_args()
    modules, design_area = load_modules(args.stat, args.top)
    synthesized = read_flat_area(args.flat_stat, args.top)
    return report(modules, design_area, args.top, args.summary, args.variant, synthesized)


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ParseError, RuntimeError, ValueError) as error:
        print(f"area: {error}", file=sys.stderr)
        sys.exit(1)
