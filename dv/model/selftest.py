# Reference model self-checks

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import march
import secded
from memory import Fault, Memory, Repair, run_stream
from shapes import S32, S72, SHAPES, T128

SEED = 4242
failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("  FAIL: " + message)


def section(title):
    print(title)


def test_secded(rng):
    section("SECDED columns, round trips, single and double flips")
    columns = secded.COLUMNS
    check(len(set(columns)) == 64 and all(secded.weight(h) % 2 for h in columns),
          "columns distinct and of odd weight")
    check((columns[0], columns[1], columns[55]) == (0x07, 0x0B, 0xE0), "weight-3 columns")
    check(list(columns[56:]) == [0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F],
          "weight-5 columns")
    check(all(secded.weight(h) != 1 for h in columns), "no data column equals a check column")
    for k in range(8):
        covered = sum(1 for h in columns if (h >> k) & 1)
        check(covered == 26, "check bit %d covers %d data bits" % (k, covered))

    # Rebuild the parity-check rows over the whole codeword
    rows = []
    for k in range(8):
        row = 1 << (64 + k)
        for bit, h in enumerate(columns):
            if (h >> k) & 1:
                row |= 1 << bit
        rows.append(row)

    def clean(codeword):
        return all(bin(codeword & row).count("1") % 2 == 0 for row in rows)

    for _ in range(2000):
        data = rng.getrandbits(64)
        codeword = secded.encode(data)
        check(codeword & secded.DATA_MASK == data, "data bits in place %016x" % data)
        check(clean(codeword), "parity rows of %016x" % data)
        check(secded.decode(codeword) == (data, 0, 0), "round trip %016x" % data)
    for data in (0, secded.DATA_MASK, rng.getrandbits(64), rng.getrandbits(64)):
        codeword = secded.encode(data)
        for position in range(72):
            check(secded.decode(codeword ^ (1 << position)) == (data, 1, 0),
                  "single flip %d of %016x" % (position, data))
        for first in range(72):
            for second in range(first + 1, 72):
                received = codeword ^ (1 << first) ^ (1 << second)
                check(secded.decode(received) == (received & secded.DATA_MASK, 0, 1),
                      "double flip %d %d of %016x" % (first, second, data))

    # Classify every syndrome once
    counts = {"clean": 0, "data": 0, "check": 0, "ded": 0}
    for pattern in range(256):
        _, sec, ded = secded.decode(pattern << 64)
        if pattern == 0:
            counts["clean"] += 1
        elif ded:
            counts["ded"] += 1
        elif secded.weight(pattern) == 1:
            counts["check"] += 1
        else:
            counts["data"] += 1
    check(counts == {"clean": 1, "data": 64, "check": 8, "ded": 183},
          "syndrome classes %s" % counts)


def test_shapes():
    section("scramble, class masks and orders")
    expected_masks = {"S72": int("AA" * 9, 16), "T128": int("CC" * 16, 16), "S32": 0xF0F0F0F0}
    for shape in SHAPES:
        check(shape.class_mask == expected_masks[shape.name], "%s class mask" % shape.name)
        columns = set()
        for address in range(shape.words):
            row, select = shape.split(address)
            check(shape.compose(row, select) == address, "%s compose %x" % (shape.name, address))
            for bit in range(shape.bits):
                column = shape.physical_column(bit, select)
                check(column % 2 == (select & 1) ^ shape.bit_class(bit),
                      "%s column parity %x %d" % (shape.name, address, bit))
                columns.add((shape.physical_row(row), column))
        check(len(columns) == shape.words * shape.bits, "%s cells unique" % shape.name)
        rows = {shape.physical_row(row) for row in range(1 << shape.row_bits)}
        check(len(rows) == shape.words // shape.mux, "%s physical rows" % shape.name)
        for order in range(4):
            addresses = [shape.address_of(count, order) for count in range(shape.words)]
            check(sorted(addresses) == list(range(shape.words)),
                  "%s order %d is a permutation" % (shape.name, order))
        check([shape.address_of(n, 2) for n in range(4)]
              == [0, shape.words - 1, 1, shape.words - 2], "%s complement order" % shape.name)
        check(shape.address_of(1, 0) == shape.compose(1, 0), "%s fast-row" % shape.name)
        check(shape.address_of(1, 1) == shape.compose(0, 1), "%s fast-column" % shape.name)


def test_streams():
    section("op counts and element structure")
    expected = {0: (5, 3), 1: (10, 6), 2: (22, 6), 3: (24, 7)}
    for shape in SHAPES:
        for algo, (k, count) in expected.items():
            stream = march.op_stream(shape, algo, 1, 3)
            operations = [op for op in stream if op.kind != "P"]
            check(len(operations) == k * shape.words, "%s ALGO %d ops" % (shape.name, algo))
            elements = march.program_elements(algo)
            check(march.normal_elements(elements) == count, "ALGO %d elements" % algo)
            for element, decoded in elements:
                if decoded.pause:
                    continue
                addresses = [op.address for op in operations
                             if op.element == element and op.index == 0]
                check(sorted(addresses) == list(range(shape.words)),
                      "%s ALGO %d element %d addresses" % (shape.name, algo, element))
    check(len(march.program_elements(3)) == 9, "March SS-R has nine elements")
    store = [0] * march.STORE_SIZE
    store[22] = march.element_word([(1, 0)])
    check([index for index, _ in march.program_elements(54, store)] == [0, 1],
          "store program ends after element 23")
    check(len(march.decode(7 << 14).ops) == 6 and len(march.decode(0).ops) == 1, "NOPS limits")


def test_fault_free():
    section("fault-free memories pass every algorithm")
    for shape in SHAPES:
        for algo in march.BUILTIN:
            for order, background in ((0, 0), (1, 1), (2, 2), (3, 3)):
                if shape is S72 and (order, background) != (2, 1):
                    continue
                stream = march.op_stream(shape, algo, order, background, 4, 0)
                fails = run_stream(Memory(shape), stream, full=True)
                check(not fails, "%s ALGO %d order %d background %d fault-free"
                      % (shape.name, algo, order, background))


def detected(shape, algo, fault, background=1):
    pause = 0x100 << 5
    stream = march.op_stream(shape, algo, 0, background, pause, 0)
    return bool(run_stream(Memory(shape, [fault]), stream))


def test_detection():
    section("fault classes against their algorithms")
    shape = S32
    drf = 16 * shape.words
    cases = [
        (Fault("SAF", 0x21, 4, 1), 0, True),
        (Fault("TF", 0x21, 4, 1), 0, True),
        (Fault("TF", 0x21, 4, 0), 1, True),
        (Fault("CFIN", 0x40, 1, 0, 1, 0x41, 2), 1, True),
        (Fault("CFID", 0x40, 1, 0, 1, 0x3F, 2), 1, True),
        (Fault("CFID", 0x3F, 1, 1, 0, 0x40, 2), 1, True),
        (Fault("CFST", 0x50, 1, 1, 0, 0x90, 7), 1, True),
        (Fault("AFNONE", 0x12), 0, True),
        (Fault("AFMAP", 0x12, 0, 0, 0, 0x13), 0, True),
        (Fault("AFMULTI", 0x12, 0, 0, 0, 0x80), 1, True),
        (Fault("RDF", 0x33, 9, 0), 0, True),
        (Fault("IRF", 0x33, 9, 1), 0, True),
        (Fault("DRDF", 0x33, 9, 0), 0, False),
        (Fault("DRDF", 0x33, 9, 0), 1, False),
        (Fault("DRDF", 0x33, 9, 0), 2, True),
        (Fault("DRF", 0x33, 9, 1, 0, 0, 0, drf), 2, False),
        (Fault("DRF", 0x33, 9, 1, 0, 0, 0, drf), 3, True),
        (Fault("DRF", 0x33, 9, 0, 0, 0, 0, drf), 3, True),
    ]
    for fault, algo, expected in cases:
        check(detected(shape, algo, fault) == expected, "%s by %s expected %s"
              % (fault.line(0), march.ALGO_NAMES[algo], expected))


def test_semantics():
    section("memory semantics and repair")
    memory = Memory(S32, [Fault("CFIN", 0x10, 3, 0, 1, 0x10, 2)])
    memory.write(0x10, 0, 1)
    memory.write(0x10, 0xC, 2)
    check(memory.read(0x10, 3) == 0x4, "intra-word inversion after the write")
    memory = Memory(S32, [Fault("AFMULTI", 0x1, 0, 0, 0, 0x2)])
    memory.write(0x2, 0xF0, 0)
    memory.write(0x1, 0x3C, 1)
    check(memory.read(0x2, 2) == 0x3C, "multi-cell write reaches both words")
    memory.write(0x2, 0x0F, 3)
    check(memory.read(0x1, 4) == 0x0C, "multi-cell read returns the AND")
    memory = Memory(S32, [Fault("DRDF", 0x5, 0, 1)])
    memory.write(0x5, 1, 0)
    check(memory.read(0x5, 1) == 1 and memory.read(0x5, 2) == 0, "deceptive read")
    memory = Memory(S32, [Fault("DRF", 0x5, 0, 1, 0, 0, 0, 100)])
    memory.write(0x5, 1, 0)
    check(memory.read(0x5, 99) == 1 and memory.read(0x5, 100) == 0, "retention threshold")

    row, _ = T128.split(0x123)
    physical = T128.physical_row(row)
    faults = [Fault("SAF", 0x123, 5, 1)]
    memory = Memory(T128, faults, Repair(rows=((1, physical),)))
    memory.write(0x123, 0, 0)
    check(memory.read(0x123, 1) == 0, "row repair hides a main-row fault")
    check(memory.main.get(0x123, 0) & (1 << 5), "main row keeps the stuck cell")
    memory = Memory(S72, faults=[Fault("SAF", 0x7, 70, 1)],
                    repair=Repair(columns=((0, 0), (1, 70))))
    memory.write(0x7, 0, 0)
    check(memory.read(0x7, 1) == 0, "column repair hides a main-column fault")
    memory = Memory(S72, repair=Repair(rows=((1, 3), (1, 3)), columns=((1, 9), (0, 0))))
    memory.write(S72.compose(3, 1), 1 << 9, 0)
    check(memory.spare_rows.get((0, 1), None) == 0, "lower spare row wins")
    check(memory.spare_columns.get((0, ("spare", 0), 1)) == 1, "spare column of a spare row")


def main():
    rng = random.Random(SEED)
    for test in (test_secded, test_shapes, test_streams, test_fault_free, test_detection,
                 test_semantics):
        test(rng) if test is test_secded else test()
    if failures:
        print("FAIL: %d model self-checks failed" % len(failures))
        return 1
    print("PASS: every model self-check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
