# Repair phase of one memory

import itertools
from dataclasses import dataclass, field

import diag
import march
import repair
from fuse import Spare
from memory import Fault, Memory, Repair
from repair import COLUMN, ROW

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


# Segments as lists of spares, rows first, and as the analysis model's segments
def key_of(shape, spare):
    return (ROW, spare) if spare < shape.spare_rows else (COLUMN, spare - shape.spare_rows)


def index_of(shape, key):
    return key[1] if key[0] == ROW else shape.spare_rows + key[1]


def to_segment(shape, spares):
    own = [repair.Spare(s.valid, s.pending, s.test, s.address) for s in spares]
    return repair.Segment(tuple(own[:shape.spare_rows]), tuple(own[shape.spare_rows:]))


def from_segment(shape, segment):
    return [Spare(s.valid, s.pending, s.test, s.address) for s in segment.rows + segment.columns]


def test_mapping(shape, spares):
    return from_segment(shape, repair.test_map(to_segment(shape, spares)))


def spare_records(shape, spares, cells):
    return repair.attribute(shape, to_segment(shape, spares), cells)


def to_repair(shape, segment):
    rows = tuple((s.valid, s.address) for s in segment[:shape.spare_rows])
    columns = tuple((s.valid, s.address) for s in segment[shape.spare_rows:])
    return Repair(rows, columns)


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
                result[other] = Spare(0, 0, result[other].test, line)
                superseded.add(other)
        result[spare] = Spare(1, 1, 0, line)
    return result, superseded


# Redundancy analysis as the specification orders it
def analyse(shape, segment, cam, records):
    """First covering order and first accepted assignment, as {spare: line}."""
    keys = [key_of(shape, s) for s in range(len(segment))]
    used = {key_of(shape, s): spare.address for s, spare in enumerate(segment) if spare.valid}
    available = [key for key in keys if key not in used and key not in records.bad]
    available_rows = [key for key in available if key[0] == ROW]
    available_columns = [key for key in available if key[0] == COLUMN]
    must_rows = sorted(cam.must_rows)
    must_columns = sorted(cam.must_columns)
    if len(must_rows) > len(available_rows) or len(must_columns) > len(available_columns):
        return None
    cells = [(row, io) for row, ios in cam.entries.items() if row not in cam.must_rows
             for io in sorted(ios) if io not in cam.must_columns]
    kinds = "R" * (len(available_rows) - len(must_rows)) + "C" * (
        len(available_columns) - len(must_columns))
    orders = sorted(set(itertools.permutations(kinds)),
                    key=lambda order: ["RC".index(kind) for kind in order])
    for order in orders:
        chosen_rows, chosen_columns = list(must_rows), list(must_columns)
        spares = list(order)
        covered = True
        for row, io in cells:
            if row in chosen_rows or io in chosen_columns:
                continue
            if not spares:
                covered = False
                break
            if spares.pop(0) == "R":
                chosen_rows.append(row)
            else:
                chosen_columns.append(io)
        if not covered:
            continue
        row_lines, column_lines = sorted(chosen_rows), sorted(chosen_columns)
        for row_keys in itertools.permutations(available_rows, len(row_lines)):
            for column_keys in itertools.permutations(available_columns, len(column_lines)):
                new = dict(zip(row_keys, row_lines))
                new.update(zip(column_keys, column_lines))
                if repair.constraints_hold(used, records, new):
                    return {index_of(shape, key): line for key, line in new.items()}
    return None


@dataclass
class Outcome:
    result: int
    outcome: int
    segment: list
    cells: list
    records: repair.Records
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
    records = repair.Records()
    if not all(spare.valid for spare in segment):
        memory.repair = to_repair(shape, test_mapping(shape, segment))
        cells, count = run_pass(memory, stream)
        sub_runs += count
        records = spare_records(shape, segment, cells)

    # Main pass
    memory.repair = to_repair(shape, segment)
    cells, count = run_pass(memory, stream)
    sub_runs += count
    cam, _ = repair.cam_run(shape, cells)
    distinct = sorted(set(cells))
    found = repair.search(shape, to_segment(shape, segment), records, distinct)
    outcome = Outcome(0, 0, segment, distinct, records, sub_runs=sub_runs,
                      repairable=found is not None)
    if cam.overflow:
        outcome.result, outcome.outcome = UNREPAIRABLE, OUTCOME_OVERFLOW
    elif cam.empty():
        outcome.result, outcome.outcome = NOT_REPRODUCED, OUTCOME_NOT_REPRODUCED
    else:
        assignment = analyse(shape, segment, cam, records)
        if assignment is None:
            outcome.result, outcome.outcome = UNREPAIRABLE, OUTCOME_NO_COVER
        else:
            after, superseded = after_repair(shape, segment, assignment)
            tentative = [Spare(s.valid, s.pending, s.test, s.address) for s in after]
            for spare in assignment:
                tentative[spare] = Spare(1, 0, 1, assignment[spare])
            _check_analysis(shape, segment, records, distinct, tentative, assignment, superseded)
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


def _check_analysis(shape, segment, records, cells, tentative, assignment, superseded):
    """The ordered analysis must give a repair that the repair rules accept."""
    def mask(spares):
        return sum(1 << spare_bit(s, shape.spare_rows) for s in spares)

    errors = repair.check_result(
        shape, to_segment(shape, segment), records, cells, True, to_segment(shape, tentative),
        mask(assignment), records.bad_mask(), mask(superseded))
    if errors:
        raise ValueError("analysis model breaks the repair rules: " + "; ".join(errors))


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
