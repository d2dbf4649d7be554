# Fault detection of March SS-R, transparent March C- and ROM read

import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import march
import rom
from memory import Fault, Memory, address_index, run_stream
from shapes import SHAPES

SEED = 20261
RANDOM_PER_CLASS = 300
TARGET = 0.99
ALGO = 3
ORDER = 0
BACKGROUND = 1

CLASSES = ("SAF", "TF", "CFIN-inter", "CFIN-intra", "CFID-inter", "CFID-intra", "CFST-inter",
           "CFST-intra", "AFNONE", "AFMAP", "AFMULTI", "RDF", "DRDF", "IRF", "DRF")

# Idempotent and state coupling inside one word need the two cells to be written
# with opposite values. The backgrounds set only two bit classes, so same-class
# pairs are out of reach of any run, and these classes are reported apart.
UNCOVERED = ("CFID-intra", "CFST-intra")


def retention_time(shape):
    return 16 * shape.words


def pause_setting(shape):
    """PAUSE and PAUSE_SHIFT giving a pause of twice the retention time."""
    shift = (2 * retention_time(shape) // march.DEFAULT_PAUSE).bit_length() - 1
    return march.DEFAULT_PAUSE, shift


def random_fault(shape, name, rng):
    address = rng.randrange(shape.words)
    bit = rng.randrange(shape.bits)
    value = rng.randrange(2)
    trigger = rng.randrange(2)
    other = rng.randrange(shape.words - 1)
    other += other >= address
    if name.startswith("CF"):
        kind, where = name.split("-")
        if where == "intra":
            other_address = address
            other_bit = rng.randrange(shape.bits - 1)
            other_bit += other_bit >= bit
        else:
            other_address, other_bit = other, rng.randrange(shape.bits)
        return Fault(kind, address, bit, value, trigger, other_address, other_bit)
    if name in ("AFMAP", "AFMULTI"):
        return Fault(name, address, 0, 0, 0, other, 0)
    if name == "AFNONE":
        return Fault(name, address)
    if name == "DRF":
        return Fault(name, address, bit, value, 0, 0, 0, retention_time(shape))
    return Fault(name, address, bit, value)


def fault_class(fault):
    if fault.kind in ("CFIN", "CFID", "CFST"):
        return fault.kind + ("-intra" if fault.address == fault.other_address else "-inter")
    return fault.kind


def exhaustive_faults(shape):
    """Every cell fault on the corner words and couplings between them."""
    corners = (0, 1, shape.words // 2, shape.words - 1)
    faults = []
    for address in corners:
        for bit in range(shape.bits):
            for value in (0, 1):
                for kind in ("SAF", "TF", "RDF", "DRDF", "IRF"):
                    faults.append(Fault(kind, address, bit, value))
                faults.append(Fault("DRF", address, bit, value, 0, 0, 0, retention_time(shape)))
    edge_bits = (0, shape.bits - 1)
    for address in corners:
        faults.append(Fault("AFNONE", address))
        for other in corners:
            if other == address:
                continue
            faults.append(Fault("AFMAP", address, 0, 0, 0, other, 0))
            faults.append(Fault("AFMULTI", address, 0, 0, 0, other, 0))
        for other in corners:
            for bit in edge_bits:
                for other_bit in edge_bits:
                    if (address, bit) == (other, other_bit):
                        continue
                    for kind in ("CFIN", "CFID", "CFST"):
                        for trigger in (0, 1):
                            for value in ((0,) if kind == "CFIN" else (0, 1)):
                                faults.append(Fault(kind, address, bit, value, trigger,
                                                    other, other_bit))
    return faults


def measure(shape, rng):
    pause, shift = pause_setting(shape)
    stream = march.op_stream(shape, ALGO, ORDER, BACKGROUND, pause, shift)
    index = address_index(stream)
    faults = [random_fault(shape, name, rng) for name in CLASSES
              for _ in range(RANDOM_PER_CLASS)]
    faults += exhaustive_faults(shape)
    counts = {name: [0, 0] for name in CLASSES}
    misses = []
    for fault in faults:
        detected = bool(run_stream(Memory(shape, [fault]), stream, index=index))
        counts[fault_class(fault)][0] += 1
        counts[fault_class(fault)][1] += detected
        if not detected:
            misses.append(fault)
    return counts, misses


def main():
    rng = random.Random(SEED)
    started = time.time()
    failed = False
    print("March SS-R, order %d, background %d, seed %d, %d random faults per class plus "
          "exhaustive corner sets" % (ORDER, BACKGROUND, SEED, RANDOM_PER_CLASS))
    summary = []
    for shape in SHAPES:
        print("measuring %s" % shape.name, flush=True)
        counts, misses = measure(shape, rng)
        total = sum(counts[name][0] for name in CLASSES if name not in UNCOVERED)
        detected = sum(counts[name][1] for name in CLASSES if name not in UNCOVERED)
        every = sum(count for count, _ in counts.values())
        every_found = sum(found for _, found in counts.values())
        print("\n%s: %d faults, pause %d cycles, retention time %d cycles"
              % (shape.name, every, march.DEFAULT_PAUSE << pause_setting(shape)[1],
                 retention_time(shape)))
        for name in CLASSES:
            count, found = counts[name]
            note = "  outside the covered classes" if name in UNCOVERED else ""
            print("  %-11s %6d %6d  %7.3f%%%s" % (name, count, found, 100.0 * found / count, note))
        for fault in misses:
            print("  miss: " + fault.line(0)[len("fault 0 "):])
        fraction = detected / total
        summary.append((shape.name, detected, total, fraction, every_found, every))
        failed |= fraction < TARGET

    print()
    for name, detected, total, fraction, every_found, every in summary:
        print("%-5s covered classes %d of %d, %.3f%% (target %.0f%%), all classes %d of %d, "
              "%.3f%%" % (name, detected, total, 100 * fraction, 100 * TARGET, every_found,
                          every, 100.0 * every_found / every))

    # Imported here because the in-field model draws its faults from this module
    import infield

    print()
    infield_below = infield.report()

    print()
    rom_escapes = rom.detect()
    print("run time %.1f s" % (time.time() - started))
    if failed:
        print("FAIL: detection below target")
    if infield_below:
        print("FAIL: in-field detection below target")
    if rom_escapes:
        print("FAIL: %d ROM faults change a read value and escape" % rom_escapes)
    if not failed and not infield_below and not rom_escapes:
        print("PASS: detection target met, in-field target met, every ROM fault detected")
    return 1 if failed or infield_below or rom_escapes else 0


if __name__ == "__main__":
    sys.exit(main())
