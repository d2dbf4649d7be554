# Repair phase of one memory

import itertools
from dataclasses import dataclass, field

import diag
import march
from fuse import Spare
from memory import Fault, Memory, Repair

REPAIRED, UNREPAIRABLE, NOT_REPRODUCED, ABORTED = 3, 4, 10, 5
OUTCOME_REPAIRED, OUTCOME_OVERFLOW, OUTCOME_NO_COVER = 1, 2, 3
OUTCOME_VERIFY_FAIL, OUTCOME_NOT_REPRODUCED, OUTCOME_ABORTED = 4, 5, 6
GROUP = 8
SPARE_KINDS = ("SRSAF", "SCSAF", "SAIO")
CHAIN_CONSTANT = 256


def groups(shape):
    return (shape.bits + GROUP - 1) // GROUP


class SpareMemory(Memory):
    """Memory whose spare cells can be stuck.

    SRSAF: spare row ADDR, data bit BIT, column select OTHER_ADDR stuck at VALUE.
    SCSAF: spare column ADDR, row key BIT (a physical row, or rows + k for spare
    row k), column select OTHER_ADDR stuck at VALUE.
    SAIO: dead sense amplifier, data bit BIT reads VALUE on every row, spare rows
    included, unless a spare column holds the bit.
    """

    def __init__(self, shape, faults=(), repair=None):
        self.spare_stuck_rows = {}
        self.spare_stuck_columns = {}
        self.dead_ios = {}
        main = []
        rows = shape.words // shape.mux
        for fault in faults:
            if fault.kind == "SRSAF":
                self.spare_stuck_rows[(fault.address, fault.other_address, fault.bit)] = fault.value
            elif fault.kind == "SCSAF":
                key = (("main", fault.bit) if fault.bit < rows
                       else ("spare", fault.bit - rows))
                self.spare_stuck_columns[(fault.address, key, fault.other_address)] = fault.value
            elif fault.kind == "SAIO":
                self.dead_ios[fault.bit] = fault.value
            else:
                main.append(fault)
        super().__init__(shape, main, repair)
        self.spare_faults = [fault for fault in faults if fault.kind in SPARE_KINDS]
        self._force_spares()

    def _force_spares(self):
        for (spare, select, bit), value in self.spare_stuck_rows.items():
            word = self.spare_rows.get((spare, select), 0)
            self.spare_rows[(spare, select)] = (word & ~(1 << bit)) | (value << bit)
        for key, value in self.spare_stuck_columns.items():
            self.spare_columns[key] = value

    def _write_raw(self, address, word):
        super()._write_raw(address, word)
        self._force_spares()

    def read(self, address, time=0):
        word = super().read(address, time)
        for bit, value in self.dead_ios.items():
            if self._column_spare(bit) is None:
                word = (word & ~(1 << bit)) | (value << bit)
        return word

    def spare_addresses(self):
        """Addresses whose reads can meet a stuck spare cell under the current repair."""
        shape = self.shape
        if self.dead_ios:
            return set(range(shape.words))
        addresses = set()
        rows_served = {index: row for index, (valid, row) in enumerate(self.repair.rows)
                       if valid}
        columns_on = any(valid for valid, _ in self.repair.columns)
        for (spare, select, _), _ in self.spare_stuck_rows.items():
            if spare in rows_served:
                addresses |= row_addresses(shape, rows_served[spare], select)
        if columns_on:
            for (_, key, select), _ in self.spare_stuck_columns.items():
                if key[0] == "main":
                    addresses |= row_addresses(shape, key[1], select)
                elif key[1] in rows_served:
                    addresses |= row_addresses(shape, rows_served[key[1]], select)
        return addresses


def row_addresses(shape, physical, select):
    return {shape.compose(row, select) for row in range(shape.words // shape.mux)
            if shape.physical_row(row) == physical}


def stream_of(shape, config):
    return diag.stream_for(shape, config.algo, config.order, config.background, config.pause,
                           config.pause_shift, None)


def sub_run(memory, stream, iosel):
    """Failing reads of one run compared on iosel, as (position, difference)."""
    involved = memory.involved_addresses() | memory.spare_addresses()
    positions = [p for p, op in enumerate(stream) if op.kind != "P" and op.address in involved]
    fails = []
    shape = memory.shape
    for position in positions:
        op = stream[position]
        word = shape.expand(op.x, op.y)
        if op.kind == "W":
            memory.write(op.address, word, op.time)
            continue
        difference = (memory.read(op.address, op.time) ^ word) & iosel
        if difference:
            fails.append((position, difference))
    return fails


def run_pass(memory, stream):
    """Fail cells of a pass in arrival order, and its number of sub-runs."""
    shape = memory.shape
    failing_groups = []
    for group in range(groups(shape)):
        mask = ((1 << GROUP) - 1) << (GROUP * group) & shape.word_mask
        if sub_run(memory, stream, mask):
            failing_groups.append(group)
    cells = []
    for group in failing_groups:
        for io in range(GROUP * group, min(GROUP * group + GROUP, shape.bits)):
            for position, _ in sub_run(memory, stream, 1 << io):
                row, _ = shape.split(stream[position].address)
                cells.append((shape.physical_row(row), io))
    return cells, groups(shape) + GROUP * len(failing_groups)


# Fail CAM
@dataclass
class Cam:
    rows_max: int
    columns_max: int
    entries: list = field(default_factory=list)
    columns: list = field(default_factory=list)
    overflow: bool = False

    def __post_init__(self):
        self.entries = [None] * (self.rows_max + self.rows_max * self.columns_max)

    def must_rows(self):
        return [entry["row"] for entry in self.entries if entry and entry["must"]]

    def take(self, row, io):
        if self.overflow or row in self.must_rows() or io in self.columns:
            return
        slot = next((n for n, entry in enumerate(self.entries) if entry and entry["row"] == row),
                    None)
        holders = {entry["row"] for entry in self.entries if entry and io in entry["ios"]}
        holders.add(row)
        if len(holders) > self.rows_max:
            self.columns.append(io)
            if len(self.columns) > self.columns_max:
                self.overflow = True
                return
            for n, entry in enumerate(self.entries):
                if entry and io in entry["ios"]:
                    entry["ios"].remove(io)
                    if not entry["ios"] and not entry["must"]:
                        self.entries[n] = None
            return
        if slot is not None:
            entry = self.entries[slot]
            if io not in entry["ios"]:
                entry["ios"].append(io)
            if len(entry["ios"]) > self.columns_max:
                entry["must"] = True
                entry["ios"] = []
                if len(self.must_rows()) > self.rows_max:
                    self.overflow = True
            return
        free = next((n for n, entry in enumerate(self.entries) if entry is None), None)
        if free is None:
            self.overflow = True
            return
        self.entries[free] = {"row": row, "ios": [io], "must": False}

    def empty(self):
        return not self.columns and not any(self.entries)

    def remaining_cells(self):
        return [(entry["row"], io) for entry in self.entries if entry and not entry["must"]
                for io in entry["ios"]]


# Spare records of the spare pass
@dataclass
class Records:
    crossing_ios: dict = field(default_factory=dict)
    crossing_rows: dict = field(default_factory=dict)
    forbidden: set = field(default_factory=set)
    bad: set = field(default_factory=set)


def test_mapping(shape, segment):
    """Segment of the spare pass: unused spares mapped to the lowest free lines."""
    mapped = [Spare(s.valid, s.pending, s.test, s.address) for s in segment]
    rows = shape.spare_rows
    used_rows = {s.address for s in segment[:rows] if s.valid}
    used_ios = {s.address for s in segment[rows:] if s.valid}
    line = 0
    for k in range(rows):
        if not segment[k].valid:
            while line in used_rows:
                line += 1
            mapped[k] = Spare(1, 0, 1, line)
            line += 1
    line = 0
    for j in range(rows, len(segment)):
        if not segment[j].valid:
            while line in used_ios:
                line += 1
            mapped[j] = Spare(1, 0, 1, line)
            line += 1
    return mapped


def serving(shape, segment, kind, line):
    """Lowest spare of a kind in service on a line, or None."""
    spares = range(shape.spare_rows) if kind == "row" else range(shape.spare_rows, len(segment))
    for s in spares:
        if segment[s].valid and segment[s].address == line:
            return s
    return None


def attribute(shape, mapped, cells):
    records = Records()
    for row, io in cells:
        k = serving(shape, mapped, "row", row)
        j = serving(shape, mapped, "column", io)
        if k is not None and j is not None:
            records.forbidden.add((k, j))
        elif k is not None and mapped[k].test:
            records.crossing_ios.setdefault(k, [])
            if io not in records.crossing_ios[k]:
                records.crossing_ios[k].append(io)
                if len(records.crossing_ios[k]) > shape.spare_columns:
                    records.bad.add(k)
        elif j is not None and mapped[j].test:
            records.crossing_rows.setdefault(j, [])
            if row not in records.crossing_rows[j]:
                records.crossing_rows[j].append(row)
                if len(records.crossing_rows[j]) > shape.spare_rows:
                    records.bad.add(j)
    return records


def to_repair(shape, segment):
    rows = tuple((s.valid, s.address) for s in segment[:shape.spare_rows])
    columns = tuple((s.valid, s.address) for s in segment[shape.spare_rows:])
    return Repair(rows, columns)


# Validity of a repair
def accepted(shape, segment_after, new, records):
    rows = shape.spare_rows
    in_service = [s for s, spare in enumerate(segment_after) if spare.valid]
    for s in new:
        if s < rows:
            for io in records.crossing_ios.get(s, ()):
                if serving(shape, segment_after, "column", io) is None:
                    return False
        else:
            for row in records.crossing_rows.get(s, ()):
                if serving(shape, segment_after, "row", row) is None:
                    return False
    for k, j in records.forbidden:
        if k in in_service and j in in_service:
            return False
    return True


def after_repair(shape, segment, assignment):
    """Segment with new spares {spare: line} and the spares they supersede."""
    result = [Spare(s.valid, s.pending, s.test, s.address) for s in segment]
    superseded = set()
    for spare, line in assignment.items():
        kind = "row" if spare < shape.spare_rows else "column"
        spares = range(shape.spare_rows) if kind == "row" else range(shape.spare_rows,
                                                                       len(segment))
        for other in spares:
            if other not in assignment and result[other].valid and result[other].address == line:
                result[other] = Spare()
                superseded.add(other)
        result[spare] = Spare(1, 1, 0, line)
    return result, superseded


def covers(shape, segment, cells):
    return all(serving(shape, segment, "row", row) is not None
               or serving(shape, segment, "column", io) is not None for row, io in cells)


# Redundancy analysis as the specification orders it
def analyse(shape, segment, cam, records):
    rows = shape.spare_rows
    available_rows = [k for k in range(rows) if not segment[k].valid and k not in records.bad]
    available_columns = [j for j in range(rows, len(segment))
                         if not segment[j].valid and j not in records.bad]
    must_rows = sorted(cam.must_rows())
    must_columns = sorted(cam.columns)
    if len(must_rows) > len(available_rows) or len(must_columns) > len(available_columns):
        return None
    free_rows = len(available_rows) - len(must_rows)
    free_columns = len(available_columns) - len(must_columns)
    cells = [(row, io) for row, io in cam.remaining_cells()
             if row not in must_rows and io not in must_columns]
    orders = sorted(set(itertools.permutations("R" * free_rows + "C" * free_columns)),
                    key=lambda order: ["RC".index(kind) for kind in order])
    for order in orders:
        chosen_rows, chosen_columns = list(must_rows), list(must_columns)
        spares = list(order)
        ok = True
        for row, io in cells:
            if row in chosen_rows or io in chosen_columns:
                continue
            if not spares:
                ok = False
                break
            kind = spares.pop(0)
            if kind == "R":
                chosen_rows.append(row)
            else:
                chosen_columns.append(io)
        if not ok:
            continue
        lines_rows = sorted(chosen_rows)
        lines_columns = sorted(chosen_columns)
        for row_spares in itertools.permutations(available_rows, len(lines_rows)):
            for column_spares in itertools.permutations(available_columns, len(lines_columns)):
                assignment = dict(zip(row_spares, lines_rows))
                assignment.update(zip(column_spares, lines_columns))
                after, superseded = after_repair(shape, segment, assignment)
                if accepted(shape, after, assignment, records):
                    return assignment, after, superseded
    return None


def exhaustive(shape, segment, cells, records):
    """Any valid repair of the fail cells with the available spares, or None."""
    rows = shape.spare_rows
    available_rows = [k for k in range(rows) if not segment[k].valid and k not in records.bad]
    available_columns = [j for j in range(rows, len(segment))
                         if not segment[j].valid and j not in records.bad]
    candidate_rows = sorted({row for row, _ in cells})
    candidate_columns = sorted({io for _, io in cells})
    for row_count in range(len(available_rows) + 1):
        for column_count in range(len(available_columns) + 1):
            for lines_rows in itertools.combinations(candidate_rows, row_count):
                for lines_columns in itertools.combinations(candidate_columns, column_count):
                    remaining = [(r, i) for r, i in cells
                                 if r not in lines_rows and i not in lines_columns]
                    if any(serving(shape, segment, "row", r) is None
                           and serving(shape, segment, "column", i) is None
                           for r, i in remaining):
                        continue
                    for row_spares in itertools.permutations(available_rows, row_count):
                        for column_spares in itertools.permutations(available_columns,
                                                                    column_count):
                            assignment = dict(zip(row_spares, lines_rows))
                            assignment.update(zip(column_spares, lines_columns))
                            after, _ = after_repair(shape, segment, assignment)
                            if covers(shape, after, cells) and accepted(shape, after,
                                                                       assignment, records):
                                return assignment
    return None


@dataclass
class Outcome:
    result: int
    outcome: int
    segment: list
    cells: list
    records: Records
    new: set = field(default_factory=set)
    superseded: set = field(default_factory=set)
    sub_runs: int = 0
    repairable: bool = False
    bound: int = 0


def spare_bit(spare, rows):
    """REPAIR_STATUS mask bit: rows at 0 and 1, columns at 2 and 3."""
    return spare if spare < rows else 2 + spare - rows


def repair_memory(memory, segment, config):
    """Model of one memory's repair phase. The memory's state carries on."""
    shape = memory.shape
    stream = stream_of(shape, config)
    sub_runs = 0

    # Spare pass
    records = Records()
    if not all(spare.valid for spare in segment):
        mapped = test_mapping(shape, segment)
        memory.repair = to_repair(shape, mapped)
        cells, count = run_pass(memory, stream)
        sub_runs += count
        records = attribute(shape, mapped, cells)

    # Main pass
    memory.repair = to_repair(shape, segment)
    cells, count = run_pass(memory, stream)
    sub_runs += count
    cam = Cam(shape.spare_rows, shape.spare_columns)
    for row, io in cells:
        cam.take(row, io)
    distinct = sorted(set(cells))
    repairable = exhaustive(shape, segment, distinct, records) is not None
    outcome = Outcome(0, 0, segment, distinct, records, sub_runs=sub_runs,
                      repairable=repairable)
    if cam.overflow:
        outcome.result, outcome.outcome = UNREPAIRABLE, OUTCOME_OVERFLOW
    elif cam.empty():
        outcome.result, outcome.outcome = NOT_REPRODUCED, OUTCOME_NOT_REPRODUCED
    else:
        found = analyse(shape, segment, cam, records)
        if found is None:
            outcome.result, outcome.outcome = UNREPAIRABLE, OUTCOME_NO_COVER
        else:
            assignment, after, superseded = found
            tentative = [Spare(s.valid, s.pending, s.test, s.address) for s in after]
            for spare in assignment:
                tentative[spare] = Spare(1, 0, 1, assignment[spare])
            memory.repair = to_repair(shape, tentative)
            if sub_run(memory, stream, shape.word_mask):
                memory.repair = to_repair(shape, segment)
                outcome.result, outcome.outcome = UNREPAIRABLE, OUTCOME_VERIFY_FAIL
            else:
                outcome.result, outcome.outcome = REPAIRED, OUTCOME_REPAIRED
                outcome.segment = after
                outcome.new = set(assignment)
                outcome.superseded = superseded
    memory.repair = to_repair(shape, outcome.segment)
    outcome.bound = repair_bound(shape, config, outcome.sub_runs + 1)
    return outcome


def repair_bound(shape, config, runs):
    elements = march.program_elements(config.algo)
    pauses = sum((element.count or config.pause) << config.pause_shift
                 for _, element in elements if element.pause)
    return runs * (march.ops_per_address(elements) * shape.words
                   + 8 * (march.normal_elements(elements) + 1) + pauses) + CHAIN_CONSTANT


def batch_fails(memory, config):
    """Whether the memory fails its pass/fail batch, run in place."""
    stream = stream_of(memory.shape, config)
    return bool(sub_run(memory, stream, memory.shape.word_mask))


def spare_fault(kind, spare, bit_or_row, value, select=0):
    return Fault(kind, spare, bit_or_row, value, 0, select, 0, 0)
