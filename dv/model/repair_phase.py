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
CHAIN_ACCESSES = 6
CHAIN_OVERHEAD = 8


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
                           config.pause_shift, config.store)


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


def run_pass(memory, stream, only=None):
    """Fail cells of a pass in arrival order, and its number of sub-runs.

    With only given, the group sub-runs cover just those groups."""
    shape = memory.shape
    chosen = range(groups(shape)) if only is None else sorted(only)
    failing_groups = []
    for group in chosen:
        mask = ((1 << GROUP) - 1) << (GROUP * group) & shape.word_mask
        if sub_run(memory, stream, mask):
            failing_groups.append(group)
    cells = []
    for group in failing_groups:
        for io in range(GROUP * group, min(GROUP * group + GROUP, shape.bits)):
            for position, _ in sub_run(memory, stream, 1 << io):
                row, _ = shape.split(stream[position].address)
                cells.append((shape.physical_row(row), io))
    return cells, len(chosen) + GROUP * len(failing_groups)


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


def second_mapping(shape, spares):
    """Step 3: every test-mapped spare moves to the next free line of its kind."""
    first = test_mapping(shape, spares)
    moved = [Spare(s.valid, s.pending, s.test, s.address) for s in first]
    for kinds in (range(shape.spare_rows), range(shape.spare_rows, len(spares))):
        taken = {spares[s].address for s in kinds if spares[s].valid}
        taken |= {first[s].address for s in kinds if not spares[s].valid}
        line = 0
        for s in kinds:
            if spares[s].valid:
                continue
            while line in taken:
                line += 1
            moved[s] = Spare(1, 0, 1, line)
            line += 1
    return first, moved


def second_mapping_groups(shape, spares, first, moved):
    """Groups holding a test-mapped spare column's I/O in either mapping."""
    return {mapping[s].address // GROUP for s in range(shape.spare_rows, len(spares))
            if not spares[s].valid for mapping in (first, moved)}


def attribute_mapped(shape, spares, mapped, cells, records):
    """Add the spare-pass cells of one mapping to the records."""
    row_server, column_server = repair.servers(to_segment(shape, mapped))
    tested = {key_of(shape, s) for s, spare in enumerate(spares) if not spare.valid}
    for row, io in cells:
        k = row_server.get(row)
        j = column_server.get(io)
        if k is not None and j is not None:
            records.forbidden.add((k, j))
        elif k is not None and (ROW, k) in tested:
            records.note_crossing((ROW, k), io, shape.spare_columns)
        elif j is not None and (COLUMN, j) in tested:
            records.note_crossing((COLUMN, j), row, shape.spare_rows)
    return records


def spare_pass(memory, segment, stream):
    """Both mappings of the spare pass: records and sub-runs."""
    shape = memory.shape
    records = repair.Records()
    sub_runs = 0
    unused = [s for s, spare in enumerate(segment) if not spare.valid]
    if not unused:
        return records, 0
    first, moved = second_mapping(shape, segment)
    memory.repair = to_repair(shape, first)
    cells, count = run_pass(memory, stream)
    sub_runs += count
    attribute_mapped(shape, segment, first, cells, records)
    rows_unused = any(s < shape.spare_rows for s in unused)
    columns_unused = any(s >= shape.spare_rows for s in unused)
    if rows_unused and columns_unused:
        memory.repair = to_repair(shape, moved)
        cells, count = run_pass(memory, stream,
                                second_mapping_groups(shape, segment, first, moved))
        sub_runs += count
        attribute_mapped(shape, segment, moved, cells, records)
    return records, sub_runs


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
                result[other] = Spare(0, 0, 0, line)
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
                served = serve(used, records, new, available)
                if served is not None:
                    return {index_of(shape, key): line for key, line in served.items()}
    return None


def uncovered_crossings(used, records, new, keys):
    """Crossing lines of the spares in keys that no spare in service serves, in order."""
    service, _ = repair.in_service(used, new)
    lines = {ROW: set(), COLUMN: set()}
    for key, line in service.items():
        lines[key[0]].add(line)
    missing = []
    for key in sorted(keys):
        other = COLUMN if key[0] == ROW else ROW
        for line in sorted(records.crossing.get(key, set())):
            if line not in lines[other] and (other, line) not in missing:
                missing.append((other, line))
    return missing


def serve(used, records, new, available, lines=None):
    """The assignment, with serving spares where its crossing lines need them, or None.

    Each uncovered crossing line of the assignment's own spares, in order, takes
    each free available spare of its kind in ascending index. The assignment
    with its serving spares must pass both checks, their own crossing lines and
    forbidden pairs included."""
    if repair.constraints_hold(used, records, new):
        return new
    if lines is None:
        lines = uncovered_crossings(used, records, new, new.keys())
    if not lines:
        return None
    kind, line = lines[0]
    for key in sorted(available):
        if key[0] != kind or key in new:
            continue
        trial = dict(new)
        trial[key] = line
        found = serve(used, records, trial, available, lines[1:])
        if found is not None:
            return found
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
    tentative: list = None
    memory: object = None


def spare_bit(spare, rows):
    """REPAIR_STATUS mask bit: rows at 0 and 1, columns at 2 and 3."""
    return spare if spare < rows else 2 + spare - rows


def tentative_segment(shape, segment, assignment, superseded):
    """Step 8: new spares VALID and TEST, superseded ones VALID clear and TEST set."""
    tentative = [Spare(s.valid, s.pending, s.test, s.address) for s in segment]
    for spare in superseded:
        tentative[spare] = Spare(0, segment[spare].pending, 1, segment[spare].address)
    for spare, line in assignment.items():
        tentative[spare] = Spare(1, 0, 1, line)
    return tentative


def with_faults(memory, extra):
    """A fresh memory with the old faults and extra ones. Every algorithm starts
    with a write of every word, so a rerun sees no difference in the old state."""
    faults = list(memory.faults) + list(memory.spare_faults) + list(extra)
    fresh = SpareMemory(memory.shape, faults)
    fresh.repair = memory.repair
    return fresh


def repair_memory(memory, segment, config, inject=()):
    """Model of one memory's repair phase. The memory's state carries on.

    inject lists faults that appear between the tentative write and the verify
    rerun, a genuinely new fail that only the rerun can see."""
    shape = memory.shape
    stream = stream_of(shape, config)
    sub_runs = 0

    # Spare pass, both mappings
    records, count = spare_pass(memory, segment, stream)
    sub_runs += count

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
            checked = [Spare(s.valid, s.pending, s.test, s.address) for s in after]
            for spare in assignment:
                checked[spare] = Spare(1, 0, 1, assignment[spare])
            _check_analysis(shape, segment, records, distinct, checked, assignment, superseded)
            outcome.tentative = tentative_segment(shape, segment, assignment, superseded)
            memory.repair = to_repair(shape, outcome.tentative)
            if inject:
                memory = with_faults(memory, inject)
            if sub_run(memory, stream, shape.word_mask):
                memory.repair = to_repair(shape, segment)
                outcome.result, outcome.outcome = UNREPAIRABLE, OUTCOME_VERIFY_FAIL
            else:
                outcome.result, outcome.outcome = REPAIRED, OUTCOME_REPAIRED
                outcome.segment = after
                outcome.new = set(assignment)
                outcome.superseded = superseded
    memory.repair = to_repair(shape, outcome.segment)
    outcome.memory = memory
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
    elements = march.program_elements(config.algo, config.store)
    pauses = sum((element.count or config.pause) << config.pause_shift
                 for _, element in elements if element.pause)
    return (runs * (march.ops_per_address(elements) * shape.words
                    + 8 * (march.normal_elements(elements) + 2) + pauses)
            + CHAIN_ACCESSES * access_bound(shape) + CHAIN_CONSTANT)


def access_bound(shape):
    """Cycles of one chain access, 2*L + 8."""
    return 2 * repair.segment_width(shape) + CHAIN_OVERHEAD


def pending_memories(segments):
    """Memories whose pending flag is set: a field with VALID and PENDING."""
    return sorted(index for index, segment in segments.items()
                  if any(spare.valid and spare.pending for spare in segment))


def batch_fails(memory, config):
    """Whether the memory fails its pass/fail batch, run in place."""
    stream = stream_of(memory.shape, config)
    return bool(sub_run(memory, stream, memory.shape.word_mask))


def spare_fault(kind, spare, bit_or_row, value, select=0):
    return Fault(kind, spare, bit_or_row, value, 0, select, 0, 0)
