#!/usr/bin/env python3
"""Macro area of the Full default build"""

import os
import re
import sys

MEMORIES_PER_SHAPE = 16
TARGET_FRACTION = 0.05

# Served shape, platform macro it is scaled from, and the macro's own shape
SHAPES = [
    ("256x32 single-port", 256, 32, "fakeram7_256x32", 256, 32),
    ("2048x72 single-port", 2048, 72, "fakeram7_2048x39", 2048, 39),
    ("512x128 two-port", 512, 128, "fakeregfile_128x64", 128, 64),
]

# Figures of the specification, section Memory shapes, Area
SPEC_SUM = 141620.0
SPEC_TARGET = 7081.0

SIZE_LINE = re.compile(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;")


def lef_area(path):
    with open(path) as lef:
        for line in lef:
            match = SIZE_LINE.match(line)
            if match:
                return float(match.group(1)) * float(match.group(2))
    raise ValueError(f"no SIZE line in {path}")


def macro_area(lef_dir=None, verbose=False):
    if lef_dir is None:
        flow_home = os.environ.get("FLOW_HOME")
        if not flow_home:
            raise RuntimeError("FLOW_HOME is not set")
        lef_dir = os.path.join(flow_home, "platforms", "asap7", "lef")
    total = 0.0
    for label, words, bits, macro, macro_words, macro_bits in SHAPES:
        area = lef_area(os.path.join(lef_dir, macro + ".lef"))
        scale = (words * bits) / (macro_words * macro_bits)
        scaled = area * scale
        total += MEMORIES_PER_SHAPE * scaled
        if verbose:
            print(f"macro: {label:20s} from {macro:20s} {area:9.2f} um2"
                  f" x {scale:.4f} = {scaled:9.2f} um2,"
                  f" x {MEMORIES_PER_SHAPE} = {MEMORIES_PER_SHAPE * scaled:10.2f} um2")
    return total


def main():
    total = macro_area(verbose=True)
    target = TARGET_FRACTION * total
    print(f"macro: summed macro area {total:10.2f} um2,"
          f" specification gives {SPEC_SUM:,.0f} um2 (difference {total - SPEC_SUM:+.2f})")
    print(f"macro: area target {target:10.2f} um2,"
          f" specification gives {SPEC_TARGET:,.0f} um2"
          f" (difference {target - SPEC_TARGET:+.2f})")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, RuntimeError) as error:
        print(f"macro: {error}", file=sys.stderr)
        sys.exit(1)
