# Reference model self-checks

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import itertools

import diag
import fuse
import gen_repair
import march
import repair
import regmap
import repair_phase
import rom
import secded
from memory import Fault, Memory, Repair, run_stream
from repair import COLUMN, ROW, FaultMap, Records, Spare
from shapes import R32, S32, S72, SHAPES, T128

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


def test_builds():
    section("clusters of the builds")
    for build, clusters in diag.BUILDS.items():
        members = diag.cluster_members(build)
        check(sum(len(m) for m in members) == sum(count for _, count in clusters),
              "%s build memory count" % build)
        check(all(diag.shape_of(build, index) is clusters[c][0]
                  for c, indices in enumerate(members) for index in indices),
              "%s build memory shapes" % build)
    check([shape for shape, _ in diag.BUILDS["reduced"]] == [S72, T128, S32, R32],
          "reduced build holds S72, T128, S32 and R32")
    check(diag.sram_memories("reduced") == [0, 1, 2]
          and diag.sram_controllers("reduced") == [0, 1, 2],
          "the March scenarios of the reduced build leave the ROM out")

    # The R32 addresses must match the ROM model's read order
    check(R32.words == rom.WORDS and R32.bits == rom.BITS and R32.row_bits == rom.ROW_BITS,
          "R32 size against the ROM model")
    check(all(R32.address_of(count, 0) == rom.fast_row_address(count)
              for count in range(R32.words)),
          "R32 fast-row order against the ROM model")
    check(all(R32.split(address) == rom.split(address) for address in range(R32.words)),
          "R32 address fields against the ROM model")

    # BUILD register fields: NUM_CLUSTERS 2:0, MEMORIES 10:4, FULL 16, INFIELD 17, SHAPES from 18
    row = next(r for r in regmap.rows_for("reduced") if r[1] == "BUILD")
    check(row[3] == 4 | 4 << 4 | 1 << 16 | 1 << 17 | 0 << 18 | 1 << 20 | 2 << 22 | 3 << 24,
          "BUILD of the reduced Full build")

    # In-field registers at words 0x038 to 0x03F only in a build with in-field test
    for build, lean, expected in (("reduced", False, 8), ("default", False, 0), ("reduced", True, 0)):
        words = [r[0] for r in regmap.rows_for(build, lean) if r[1].startswith("IFT_")]
        check(len(words) == expected and all(0x038 <= word <= 0x03F for word in words),
              "in-field registers of the %s %s build" % (build, "Lean" if lean else "Full"))
    resets = {r[1]: r[3] for r in regmap.rows_for("reduced")}
    check([resets["CTRL%d.CFG" % c] for c in range(4)] == [0, 0, 0, 4],
          "CFG resets to ROM read on the R32 controller alone")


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


def test_segments():
    section("repair segments and test mappings")
    for shape, width, lsbs in ((S72, 44, [0, 12, 24, 34]), (T128, 31, [0, 11, 21])):
        check(repair.segment_width(shape) == width, "%s segment width" % shape.name)
        check([lsb for _, lsb, _ in repair.fields(shape)] == lsbs,
              "%s field positions" % shape.name)
        for value in (0, (1 << width) - 1, 0x123456789A & ((1 << width) - 1)):
            check(repair.encode(shape, repair.decode(shape, value)) == value,
                  "%s segment %x round trip" % (shape.name, value))
    check(repair.encode(S72, repair.test_map(repair.blank(S72))) == 0x0340500D005,
          "S72 blank segment maps rows 0 and 1 and I/Os 0 and 1")
    segment = repair.blank(S72).with_spare((ROW, 1), Spare(1, 1, 0, 0))
    segment = segment.with_spare((COLUMN, 0), Spare(1, 0, 0, 1))
    segment = segment.with_spare((ROW, 0), Spare(0, 0, 0, 300))
    mapped = repair.test_map(segment)
    check(mapped.rows == (Spare(1, 0, 1, 1), Spare(1, 1, 0, 0))
          and mapped.columns == (Spare(1, 0, 0, 1), Spare(1, 0, 1, 0)),
          "unused spares take the lowest lines that used spares leave")
    check(repair.unused_keys(mapped) == [], "every spare in service during the spare pass")


def test_records():
    section("spare pass attribution")
    # Spare rows on rows 0 and 1, spare columns on I/Os 0 and 1, spare column 1 used
    segment = repair.blank(S72).with_spare((COLUMN, 1), Spare(1, 1, 0, 50))
    cells = [(0, 7), (0, 7), (1, 9), (1, 12), (1, 30), (0, 50), (5, 0), (6, 0), (7, 0),
             (99, 50), (99, 40), (200, 1)]
    records = repair.attribute(S72, segment, cells)
    check(records.crossing.get((ROW, 0)) == {7}, "crossing I/O of spare row 0")
    check((ROW, 1) in records.bad, "a third crossing I/O makes spare row 1 bad")
    check(records.forbidden == {(0, 1)}, "spare row 0 meets used spare column 1")
    check((COLUMN, 0) in records.bad, "a third crossing row makes spare column 0 bad")
    check((COLUMN, 1) not in records.crossing, "a used spare records no crossing")
    check(records.bad_mask() == 0b0110, "bad mask")
    records = repair.attribute(T128, repair.blank(T128), [(5, 0), (6, 0), (0, 3)])
    check((COLUMN, 0) in records.bad and records.crossing.get((ROW, 0)) == {3},
          "T128 spare column bad at its second crossing row")


def test_cam():
    section("fail CAM")
    cam, at = repair.cam_run(S72, [(77, 5), (77, 40), (77, 5), (77, 66)])
    check(at < 0 and cam.must_rows == {77} and cam.entries[77] == set(),
          "cells of one row in separate reads make it must-repair")
    cells = [(row, 9) for row in range(512)] * 2
    cam, at = repair.cam_run(S72, cells)
    check(at < 0 and cam.must_columns == {9} and not cam.entries,
          "a dead column back to back becomes one must-repair column")
    cam, at = repair.cam_run(S72, [(row, io) for row, io in zip(range(10, 17), range(7))])
    check(at == 6, "seven scattered cells overflow the five row entries at the seventh")
    cam, at = repair.cam_run(T128, [(3, 1), (4, 2), (5, 3), (6, 4)])
    check(at == 3, "T128 has three row entries")
    cam, at = repair.cam_run(S72, [(row, io) for io in (1, 2, 3) for row in (4, 5, 6)])
    check(at == 8, "a third must-repair column overflows")
    cam, at = repair.cam_run(S72, [(row, io) for row in (4, 5, 6) for io in (1, 2, 3)])
    check(at == 8 and not cam.must_columns, "a third must-repair row overflows")
    check(repair.cam_run(S72, [])[0].empty(), "a CAM without cells is empty")

    # Repairable maps fit in any arrival order
    rng = random.Random(SEED)
    maps = 0
    for shape in (S72, T128):
        for _ in range(150):
            builder = gen_repair.random_builder(shape, rng)
            cells = builder.faults.stream(shape, builder.segment)
            if not cells:
                continue
            records = repair.attribute(shape, builder.segment, [])
            if repair.search(shape, builder.segment, records, cells) is None:
                continue
            maps += 1
            for _ in range(4):
                rng.shuffle(cells)
                check(repair.cam_run(shape, cells)[1] < 0,
                      "%s repairable map %s overflows in a shuffled order"
                      % (shape.name, builder.tags))
    check(maps > 200, "enough shuffled maps")


def brute_force(segment, records, cells, rows, ios):
    """Every spare at every line or idle, checked rule by rule."""
    available = [key for key in segment.keys()
                 if not segment.spare(key).valid and key not in records.bad]
    choices = [[None] + list(rows if key[0] == ROW else ios) for key in available]
    for lines in itertools.product(*choices):
        new = {key: line for key, line in zip(available, lines) if line is not None}
        new_rows = [line for key, line in new.items() if key[0] == ROW]
        new_ios = [line for key, line in new.items() if key[0] == COLUMN]
        if len(set(new_rows)) < len(new_rows) or len(set(new_ios)) < len(new_ios):
            continue
        if any(row not in new_rows and io not in new_ios for row, io in cells):
            continue
        service = dict(new)
        for key in segment.keys():
            spare = segment.spare(key)
            if spare.valid and spare.address not in (new_rows if key[0] == ROW else new_ios):
                service[key] = spare.address
        served_rows = {line for key, line in service.items() if key[0] == ROW}
        served_ios = {line for key, line in service.items() if key[0] == COLUMN}
        if any(not records.crossing.get(key, set()) <= (served_ios if key[0] == ROW
                                                        else served_rows) for key in new):
            continue
        if any((ROW, k) in service and (COLUMN, j) in service for k, j in records.forbidden):
            continue
        return True
    return False


def test_search():
    section("exhaustive repair search")
    rng = random.Random(SEED + 1)
    rows, ios = range(6), range(5)
    agree = {True: 0, False: 0}
    for _ in range(400):
        segment = repair.blank(S72)
        for key in segment.keys():
            if rng.random() < 0.25:
                segment = segment.with_spare(key, Spare(1, rng.randrange(2), 0,
                                                        rng.choice(rows if key[0] == ROW else ios)))
        records = Records()
        for key in repair.unused_keys(segment):
            roll = rng.random()
            if roll < 0.1:
                records.bad.add(key)
            elif roll < 0.5:
                lines = ios if key[0] == ROW else rows
                records.crossing[key] = set(rng.sample(lines, rng.randint(1, 2)))
        records.forbidden = {(k, j) for k in range(2) for j in range(2) if rng.random() < 0.15}
        cells = {(rng.choice(rows), rng.choice(ios)) for _ in range(rng.randint(1, 6))}
        expected = brute_force(segment, records, cells, rows, ios)
        found = repair.search(S72, segment, records, cells)
        agree[expected] += 1
        check((found is not None) == expected, "search finds %s, brute force %s"
              % (found, expected))
        if found is not None:
            result = repair.apply_repair(segment, found)
            check(not repair.check_result(
                S72, segment, records, cells, 1, result, repair.mask_of(k for k, _ in found.new),
                records.bad_mask(), repair.mask_of(found.superseded)),
                "search result passes the result check")
    check(agree[True] > 50 and agree[False] > 50, "both verdicts drawn: %s" % agree)


def hand_map(faults, shape=S72, segment=None):
    segment = segment or repair.blank(shape)
    spare_cells = faults.stream(shape, repair.test_map(segment))
    records = repair.attribute(shape, segment, spare_cells)
    cells = faults.stream(shape, segment)
    return segment, records, cells


def test_hand_maps():
    section("design review maps")
    segment, records, cells = hand_map(gen_repair.crossing_case())
    check(records.crossing == {(ROW, 0): {7}, (ROW, 1): {9}} and not records.bad
          and not records.forbidden, "crossing case records")
    found = repair.search(S72, segment, records, cells)
    check(found is not None and dict(found.new) == {(ROW, 1): 300, (COLUMN, 0): 9, (COLUMN, 1): 12},
          "crossing case repaired only with spare row 1 on row 300: %s" % (found,))
    only_row0 = Records({(ROW, 0): {7}}, {(ROW, 1)}, set())
    check(repair.search(S72, segment, only_row0, cells) is None,
          "crossing case without spare row 1 is unrepairable")

    faults = FaultMap()
    for select, io in enumerate((5, 40, 66)):
        faults.main[(77, io, select)] = 0
    segment, records, cells = hand_map(faults)
    check(len(cells) == 6 and {row for row, _ in cells} == {77}, "three words fail twice each")
    found = repair.search(S72, segment, records, cells)
    check(found is not None and [key[0] for key, _ in found.new] == [ROW],
          "three cells in three words of one row take one spare row")

    faults = FaultMap()
    faults.sense_amps[23] = 0
    faults.word_lines[400] = 1
    for shape in (S72, T128):
        segment, records, cells = hand_map(faults, shape)
        found = repair.search(shape, segment, records, cells)
        check(found is not None and sorted(key[0] for key, _ in found.new) == [ROW, COLUMN],
              "%s dead sense amplifier and word line take a row and a column" % shape.name)
        check(records.crossing.get((ROW, 0)) == {23}, "%s spare row crosses the dead sense "
              "amplifier" % shape.name)

    # A failing used spare row is superseded on its own row
    faults = FaultMap()
    faults.word_lines[90] = 0
    faults.spare_row_cells[(0, 33, 1)] = 1
    segment = repair.blank(S72).with_spare((ROW, 0), Spare(1, 1, 0, 90))
    segment, records, cells = hand_map(faults, S72, segment)
    check(set(cells) == {(90, 33)}, "the used spare row fails at its own row")
    records.bad |= {(COLUMN, 0), (COLUMN, 1)}
    found = repair.search(S72, segment, records, cells)
    result = repair.apply_repair(segment, found) if found else None
    check(found is not None and result.rows[0] == Spare(0, 0, 0, 90)
          and result.rows[1] == Spare(1, 0, 1, 90), "new spare row supersedes the used one")


def test_fail_stream():
    section("fail streams")
    faults = FaultMap()
    faults.main[(10, 3, 0)] = 0
    faults.main[(20, 3, 2)] = 1
    faults.main[(5, 70, 1)] = 0
    cells = faults.stream(S72, repair.blank(S72))
    check(cells == [(20, 3), (10, 3), (20, 3), (10, 3), (20, 3), (5, 70), (5, 70)],
          "stuck-at cells under March C-, I/O-major in read order: %s" % cells)
    faults = FaultMap()
    faults.sense_amps[8] = 0
    cells = faults.stream(T128, repair.blank(T128))
    check(len(cells) == 2 * 512 and cells[:4] == [(0, 8), (1, 8), (3, 8), (2, 8)],
          "T128 dead column in twisted row order")
    check(repair.expand(repair.compress(cells)) == cells and len(repair.compress(cells)) == 4,
          "a twisted sweep compresses to one record per element and select")
    segment = repair.test_map(repair.blank(S72))
    faults = FaultMap()
    faults.main[(0, 40, 0)] = 0
    check(faults.stream(S72, segment) == [], "a main cell under a test-mapped row is hidden")


def test_fuse_records():
    section("fuse records, programming and the merged solution")
    rng = random.Random(SEED + 1)
    check(len(fuse.encode(S72, 0, {0: 511, 1: 511, 2: 127, 3: 127})) == fuse.LONGEST,
          "the longest record is 45 bits")
    for _ in range(200):
        segments = {0: fuse.blank_segment(S72), 1: fuse.blank_segment(T128)}
        for index, shape in ((0, S72), (1, T128)):
            for spare, segment_spare in enumerate(segments[index]):
                if rng.random() < 0.5:
                    width = shape.row_bits if spare < shape.spare_rows else fuse.COLUMN_BITS
                    segments[index][spare] = fuse.Spare(1, 1, 0, rng.getrandbits(width))
        expected = {index: [(s.valid, s.address) for s in spares]
                    for index, spares in segments.items()}
        result = fuse.program("reduced", fuse.blank(), segments)
        merged, decoded = fuse.merged("reduced", result.bits)
        check(decoded.end == result.used and not decoded.skipped and not decoded.bad_index,
              "a fresh programming decodes cleanly")
        check(all([(s.valid, s.address if s.valid else 0) for s in merged[index]]
                  == [(v, a if v else 0) for v, a in expected[index]] for index in expected),
              "decoded records equal the programmed spares")
        check(sorted(result.pulses) == fuse.ones(result.bits), "every one is blown once")

    # A later record overrides an earlier one on the same line
    bits = fuse.encode(S72, 0, {2: 9}) + fuse.encode(S72, 0, {3: 9, 0: 4})
    merged, _ = fuse.merged("reduced", bits + [0] * (fuse.FUSE_BITS - len(bits)))
    check([(s.valid, s.address) for s in merged[0]] == [(1, 4), (0, 0), (0, 9), (1, 9)],
          "a later record supersedes a column on the same I/O")

    # Torn, bad-parity and impossible records
    torn = [1, 0] + [1] * 10
    bad = fuse.encode(T128, 1, {0: 3})
    bad[-1] ^= 1
    impossible = fuse.encode(T128, 2, {0: 3})
    good = fuse.encode(T128, 1, {1: 5})
    bits = torn + [0] * 33 + bad + impossible + [0] * (45 - len(impossible)) + good
    decoded = fuse.decode("reduced", bits + [0] * (fuse.FUSE_BITS - len(bits)))
    check(decoded.records == [(1, {1: 5})] and decoded.skipped and decoded.bad_index,
          "torn, bad-parity and impossible records skipped")
    check(decoded.end == len(bits), "append point after the last record")


def test_repair_phase():
    section("repair phase of the top-level model")
    config = repair_phase.stream_of(S72, diag.ControllerConfig())
    memory = repair_phase.SpareMemory(S72, [Fault("SAF", 0x10, 3, 1)])
    cells, runs = repair_phase.run_pass(memory, config)
    check(cells and set(cells) == {(4, 3)} and runs == 9 + 8, "one stuck cell, one failing group")
    outcome = repair_phase.repair_memory(memory, fuse.blank_segment(S72), diag.ControllerConfig())
    check(outcome.result == repair_phase.REPAIRED and outcome.new == {0},
          "a single cell takes spare row 0")
    check(repair_phase.repair_bound(S72, diag.ControllerConfig(), 1)
          == 5 * 2048 + 8 * 5 + 6 * (2 * 44 + 8) + 256, "bound of one MATS+ run")

    # Second mapping of a blank segment
    blank = fuse.blank_segment(S72)
    first, moved = repair_phase.second_mapping(S72, blank)
    check([s.address for s in first] == [0, 1, 0, 1] and [s.address for s in moved] == [2, 3, 2, 3],
          "second mapping moves each test-mapped spare to the next free line")
    check(repair_phase.second_mapping_groups(S72, blank, first, moved) == {0},
          "second mapping covers the group of the spare columns")
    used = [fuse.Spare(1, 0, 0, 2)] + blank[1:]
    first, moved = repair_phase.second_mapping(S72, used)
    check(first[1].address == 0 and moved[1].address == 1, "used spare rows keep their lines")

    # Spare cells hidden by the first mapping's crossings
    stream = repair_phase.stream_of(S72, diag.ControllerConfig())
    memory = repair_phase.SpareMemory(S72, [repair_phase.spare_fault("SRSAF", 0, 1, 1)])
    records, runs = repair_phase.spare_pass(memory, blank, stream)
    check(records.crossing.get((0, 0)) == {1} and runs == 9 + 1 + 8,
          "spare row cell at a first-mapping spare column I/O read in the second mapping")
    memory = repair_phase.SpareMemory(S72, [repair_phase.spare_fault("SCSAF", 1, 0, 1)])
    records, runs = repair_phase.spare_pass(memory, blank, stream)
    check(records.crossing.get((1, 1)) == {0}, "spare column cell at a first-mapping spare row "
          "read in the second mapping")

    # Power-on load bound
    check(fuse.load_bound("reduced", fuse.blank()) == 576, "power-on load bound of a blank array")
    bits = fuse.encode(S72, 0, {0: 5}) + fuse.encode(T128, 1, {2: 9})
    image = bits + [0] * (fuse.FUSE_BITS - len(bits))
    check(fuse.load_bound("reduced", image) == 576 + 156 + 117 + 44,
          "power-on load bound of two records, one memory per chain")
    check(fuse.load_bound("default", fuse.blank()) == 576, "power-on load bound of a blank default array")
    for shape, index, expected in ((S72, 0, 576 + 156 + 8 * 44), (S72, 15, 576 + 156 + 8 * 44),
                                   (T128, 16, 576 + 117 + 16 * 31)):
        bits = fuse.encode(shape, index, {0: 5})
        image = bits + [0] * (fuse.FUSE_BITS - len(bits))
        check(fuse.load_bound("default", image) == expected,
              "power-on load bound of one %s record for memory %d" % (shape.name, index))
    bits = fuse.encode(S72, 0, {0: 5}) + fuse.encode(T128, 16, {2: 9})
    image = bits + [0] * (fuse.FUSE_BITS - len(bits))
    check(fuse.load_bound("default", image) == 576 + 156 + 117 + 16 * 31,
          "power-on load bound of an S72 and a T128 record, the longer clearing pass")


def main():
    rng = random.Random(SEED)
    for test in (test_secded, test_shapes, test_builds, test_streams, test_fault_free,
                 test_detection, test_semantics, test_segments, test_records, test_cam,
                 test_search, test_hand_maps, test_fail_stream, test_fuse_records,
                 test_repair_phase):
        test(rng) if test is test_secded else test()
    if failures:
        print("FAIL: %d model self-checks failed" % len(failures))
        return 1
    print("PASS: every model self-check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
