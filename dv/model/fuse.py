# Fuse records

from dataclasses import dataclass, field

import diag

FUSE_BITS = 2048
WORDS = 64
INDEX_BITS = 6
LONGEST = 45
COLUMN_BITS = 7
READ_LATENCY = 4
FLAG_BITS = 3


@dataclass
class Spare:
    valid: int = 0
    pending: int = 0
    test: int = 0
    address: int = 0

    def field(self):
        return self.address | (self.valid << 12) | (self.pending << 13) | (self.test << 14)


def blank_segment(shape):
    return [Spare() for _ in range(shape.spare_rows + shape.spare_columns)]


def address_bits(shape, spare):
    return shape.row_bits if spare < shape.spare_rows else COLUMN_BITS


def record_length(shape, mask):
    spares = shape.spare_rows + shape.spare_columns
    return 2 + INDEX_BITS + spares + sum(address_bits(shape, s) for s in range(spares)
                                        if mask >> s & 1) + 1


@dataclass
class Decoded:
    records: list = field(default_factory=list)
    end: int = 0
    skipped: int = 0
    bad_index: int = 0
    passed_over: int = 0


def _bits(value, width):
    return [(value >> n) & 1 for n in range(width)]


def _value(bits):
    return sum(bit << n for n, bit in enumerate(bits))


def encode(shape, index, spares):
    """Bits of a committed record naming spares {spare: address}, START first."""
    count = shape.spare_rows + shape.spare_columns
    mask = sum(1 << s for s in spares)
    body = _bits(index, INDEX_BITS) + _bits(mask, count)
    for spare in range(count):
        if spare in spares:
            body += _bits(spares[spare], address_bits(shape, spare))
    parity = 1 - sum(body) % 2
    return [1, 1] + body + [parity]


def decode(build, bits):
    """Records (index, {spare: address}) in array order, with the append point."""
    result = Decoded()
    position = 0
    while position < len(bits):
        if not bits[position]:
            position += 1
            continue
        start = position
        if start + 1 >= len(bits) or not bits[start + 1]:
            result.skipped = 1
            result.passed_over += 1
            position = start + LONGEST
            result.end = min(position, len(bits))
            continue
        index = _value(bits[start + 2:start + 2 + INDEX_BITS])
        shape = _repairable_shape(build, index)
        if shape is None:
            result.bad_index = 1
            result.passed_over += 1
            position = start + LONGEST
            result.end = min(position, len(bits))
            continue
        count = shape.spare_rows + shape.spare_columns
        cursor = start + 2 + INDEX_BITS
        mask = _value(bits[cursor:cursor + count])
        cursor += count
        spares = {}
        for spare in range(count):
            if mask >> spare & 1:
                width = address_bits(shape, spare)
                spares[spare] = _value(bits[cursor:cursor + width])
                cursor += width
        covered = bits[start + 2:cursor + 1]
        position = cursor + 1
        result.end = min(position, len(bits))
        if position > len(bits) or sum(covered) % 2 != 1:
            result.skipped = 1
            result.passed_over += 1
            continue
        result.records.append((index, spares))
    return result


def _repairable_shape(build, index):
    try:
        shape = diag.shape_of(build, index)
    except ValueError:
        return None
    return shape if shape.spare_rows + shape.spare_columns else None


def apply_record(shape, segment, spares):
    for spare, address in sorted(spares.items()):
        rows = range(shape.spare_rows) if spare < shape.spare_rows else range(
            shape.spare_rows, shape.spare_rows + shape.spare_columns)
        for other in rows:
            if other != spare and segment[other].valid and segment[other].address == address:
                segment[other] = Spare(0, 0, 0, address)
        segment[spare] = Spare(1, 0, 0, address)


def merged(build, bits):
    """Segments of every repairable memory after a power-on load of the array."""
    segments = {}
    for cluster in diag.cluster_members(build):
        for index in cluster:
            shape = diag.shape_of(build, index)
            if shape.spare_rows + shape.spare_columns:
                segments[index] = blank_segment(shape)
    decoded = decode(build, bits)
    for index, spares in decoded.records:
        apply_record(diag.shape_of(build, index), segments[index], spares)
    return segments, decoded


@dataclass
class Programming:
    bits: list
    pulses: list
    used: int
    no_room: int = 0
    records: list = field(default_factory=list)
    commits: set = field(default_factory=set)


def program(build, bits, segments):
    """Array after a programming of the VALID and PENDING spares of every segment."""
    decoded = decode(build, bits)
    append = decoded.end
    pieces = []
    for index in sorted(segments):
        shape = diag.shape_of(build, index)
        spares = {s: spare.address for s, spare in enumerate(segments[index])
                  if spare.valid and spare.pending}
        if spares:
            pieces.append((index, spares, encode(shape, index, spares)))
    total = sum(len(piece[2]) for piece in pieces)
    if append + total > FUSE_BITS:
        return Programming(list(bits), [], append, 1)
    after = list(bits)
    pulses = []
    commits = set()
    position = append
    for index, spares, record in pieces:
        # START, the other ones in ascending order, then COMMIT
        ones = [position] + [position + n for n in range(2, len(record)) if record[n]]
        ones.append(position + 1)
        commits.add(position + 1)
        for bit in ones:
            if after[bit]:
                raise ValueError("bit %d is already blown" % bit)
            after[bit] = 1
        pulses += ones
        position += len(record)
    return Programming(after, pulses, position, 0,
                       [(index, spares) for index, spares, _ in pieces], commits)


def segment_length(shape):
    return sum(FLAG_BITS + address_bits(shape, s)
               for s in range(shape.spare_rows + shape.spare_columns))


def clearing_pass(build, index):
    """Cycles of the clearing pass of the repair chain that holds memory INDEX."""
    cluster = next(members for members in diag.cluster_members(build) if index in members)
    return len(cluster) * segment_length(diag.shape_of(build, index))


def load_bound(build, bits, latency=READ_LATENCY):
    """Cycles from the synchronized rst_n release to func_rst_n,
    64*(T + 4) + A*(3*L + 24) + 64*S + 64 + C, for the A applied and S skipped records
    and the longest clearing pass C of a chain that receives one."""
    decoded = decode(build, bits)
    clearing = max([clearing_pass(build, index) for index, _ in decoded.records], default=0)
    return (WORDS * (latency + 4) + sum(3 * segment_length(diag.shape_of(build, index)) + 24
                                        for index, _ in decoded.records)
            + 64 * decoded.passed_over + 64 + clearing)


def clear_pending(segments, records):
    for index, spares in records:
        for spare in spares:
            segments[index][spare].pending = 0


def blank():
    return [0] * FUSE_BITS


def ones(bits):
    return [n for n, bit in enumerate(bits) if bit]
