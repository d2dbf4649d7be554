# Fault-injected memory

from dataclasses import dataclass

KINDS = ("SAF", "TF", "CFIN", "CFID", "CFST", "AFNONE", "AFMAP", "AFMULTI",
         "RDF", "DRDF", "IRF", "DRF")
CELL_KINDS = ("SAF", "TF", "RDF", "DRDF", "IRF", "DRF")
COUPLING_KINDS = ("CFIN", "CFID", "CFST")
DECODER_KINDS = ("AFNONE", "AFMAP", "AFMULTI")


@dataclass(frozen=True)
class Fault:
    kind: str
    address: int
    bit: int = 0
    value: int = 0
    trigger: int = 0
    other_address: int = 0
    other_bit: int = 0
    time: int = 0

    def line(self, memory_index):
        return "fault %d %s %x %d %d %d %x %d %d" % (
            memory_index, self.kind, self.address, self.bit, self.value, self.trigger,
            self.other_address, self.other_bit, self.time)

    def addresses(self):
        if self.kind in COUPLING_KINDS or self.kind in ("AFMAP", "AFMULTI"):
            return {self.address, self.other_address}
        return {self.address}


def parse_fault(fields):
    """Fields after 'fault MEM'."""
    kind = fields[0]
    if kind not in KINDS:
        raise ValueError("unknown fault kind %s" % kind)
    return Fault(kind, int(fields[1], 16), int(fields[2]), int(fields[3]), int(fields[4]),
                 int(fields[5], 16), int(fields[6]), int(fields[7]))


@dataclass
class Repair:
    rows: tuple = ()
    columns: tuple = ()


class Memory:
    def __init__(self, shape, faults=(), repair=None):
        self.shape = shape
        self.faults = list(faults)
        self.repair = repair or Repair()
        self.main = {}
        self.spare_rows = {}
        self.spare_columns = {}
        self.written = {}
        self.cell_faults = {}
        self.aggressors = {}
        self.decoder = {}
        self.stuck = {}
        for fault in self.faults:
            if fault.kind in DECODER_KINDS:
                self.decoder.setdefault(fault.address, fault)
            elif fault.kind in COUPLING_KINDS:
                self.aggressors.setdefault(fault.other_address, []).append(fault)
            else:
                self.cell_faults.setdefault(fault.address, []).append(fault)
            if fault.kind == "SAF":
                self.stuck[(fault.address, fault.bit)] = fault.value
        for (address, bit), value in self.stuck.items():
            word = self.main.get(address, 0)
            self.main[address] = (word & ~(1 << bit)) | (value << bit)

    def load(self, words):
        """Place words straight into the cells of their addresses, as a backdoor fill."""
        for address, word in words.items():
            self._write_raw(address, word & self.shape.word_mask)
        for (address, bit), value in self.stuck.items():
            if address in words:
                word = self._raw(address)
                self._write_raw(address, (word & ~(1 << bit)) | (value << bit))

    def stored(self, address):
        """Word held in the cells of an address, read past the decoder and the read faults."""
        return self._raw(address)

    def involved_addresses(self):
        addresses = set()
        for fault in self.faults:
            addresses |= fault.addresses()
        return addresses

    # Cell location
    def _row_spare(self, address):
        row, _ = self.shape.split(address)
        physical = self.shape.physical_row(row)
        for index, (valid, spare_row) in enumerate(self.repair.rows):
            if valid and spare_row == physical:
                return index
        return None

    def _column_spare(self, bit):
        for index, (valid, io) in enumerate(self.repair.columns):
            if valid and io == bit:
                return index
        return None

    def _main_cell(self, address, bit):
        return self._row_spare(address) is None and self._column_spare(bit) is None

    def _raw(self, address):
        _, select = self.shape.split(address)
        spare = self._row_spare(address)
        if spare is None:
            word = self.main.get(address, 0)
            row_key = ("main", self.shape.physical_row(self.shape.split(address)[0]))
        else:
            word = self.spare_rows.get((spare, select), 0)
            row_key = ("spare", spare)
        for index, (valid, io) in enumerate(self.repair.columns):
            if valid and self._column_spare(io) == index:
                bit = self.spare_columns.get((index, row_key, select), 0)
                word = (word & ~(1 << io)) | (bit << io)
        return word

    def _write_raw(self, address, word):
        _, select = self.shape.split(address)
        spare = self._row_spare(address)
        if spare is None:
            row_key = ("main", self.shape.physical_row(self.shape.split(address)[0]))
        else:
            row_key = ("spare", spare)
        # Replaced columns keep their old row cells
        if spare is None:
            kept = self.main.get(address, 0)
        else:
            kept = self.spare_rows.get((spare, select), 0)
        stored = word
        for index, (valid, io) in enumerate(self.repair.columns):
            if valid and self._column_spare(io) == index:
                self.spare_columns[(index, row_key, select)] = (word >> io) & 1
                stored = (stored & ~(1 << io)) | (kept & (1 << io))
        if spare is None:
            self.main[address] = stored
        else:
            self.spare_rows[(spare, select)] = stored

    def cell(self, address, bit):
        return (self._raw(address) >> bit) & 1

    def _store_cell(self, address, bit, value):
        if not self._main_cell(address, bit):
            return
        if self.stuck.get((address, bit), value) != value:
            return
        word = self._raw(address)
        self._write_raw(address, (word & ~(1 << bit)) | (value << bit))

    # Address decoder
    def targets(self, address):
        fault = self.decoder.get(address)
        if fault is None or self._row_spare(address) is not None:
            return (address,)
        if fault.kind == "AFNONE":
            return ()
        if fault.kind == "AFMAP":
            return (fault.other_address,)
        return (address, fault.other_address)

    # Write
    def write(self, address, data, time=0):
        transitions = {}
        for target in self.targets(address):
            old = self._raw(target)
            new = data
            for fault in self.cell_faults.get(target, ()):
                if not self._main_cell(target, fault.bit):
                    continue
                mask = 1 << fault.bit
                if fault.kind == "TF":
                    old_bit = (old >> fault.bit) & 1
                    new_bit = (new >> fault.bit) & 1
                    if old_bit != new_bit and new_bit == fault.value:
                        new = (new & ~mask) | (old & mask)
                elif fault.kind == "SAF":
                    new = (new & ~mask) | (fault.value << fault.bit)
            self._write_raw(target, new)
            self.written[target] = time
            for fault in self.aggressors.get(target, ()):
                if self._main_cell(target, fault.other_bit):
                    before = (old >> fault.other_bit) & 1
                    after = (new >> fault.other_bit) & 1
                    transitions[(target, fault.other_bit)] = (before, after)

        for fault in self.faults:
            if fault.kind not in ("CFIN", "CFID"):
                continue
            change = transitions.get((fault.other_address, fault.other_bit))
            if change is None or change[0] == change[1] or change[1] != fault.trigger:
                continue
            if fault.kind == "CFIN":
                self._store_cell(fault.address, fault.bit, 1 - self.cell(fault.address, fault.bit))
            else:
                self._store_cell(fault.address, fault.bit, fault.value)

        for fault in self.faults:
            if fault.kind == "CFST" and self.cell(fault.other_address,
                                                  fault.other_bit) == fault.trigger:
                self._store_cell(fault.address, fault.bit, fault.value)

    # Read
    def read(self, address, time=0):
        targets = self.targets(address)
        if not targets:
            return 0
        result = self.shape.word_mask
        for target in targets:
            result &= self._read_word(target, time)
        return result

    def _read_word(self, address, time):
        faults = [fault for fault in self.cell_faults.get(address, ())
                  if self._main_cell(address, fault.bit)]
        for fault in faults:
            if fault.kind == "DRF" and address in self.written:
                if (self.cell(address, fault.bit) == fault.value
                        and time - self.written[address] >= fault.time):
                    self._store_cell(address, fault.bit, 1 - fault.value)
        word = self._raw(address)
        returned = word
        for fault in faults:
            mask = 1 << fault.bit
            if (word >> fault.bit) & 1 != fault.value:
                continue
            if fault.kind == "RDF":
                self._store_cell(address, fault.bit, 1 - fault.value)
                returned ^= mask
            elif fault.kind == "DRDF":
                self._store_cell(address, fault.bit, 1 - fault.value)
            elif fault.kind == "IRF":
                returned ^= mask
        return returned


def address_index(stream):
    """Positions of the reads and writes of every address."""
    index = {}
    for position, op in enumerate(stream):
        if op.kind != "P":
            index.setdefault(op.address, []).append(position)
    return index


def run_stream(memory, stream, full=False, index=None):
    """Failing reads as (position, returned word, expected word)."""
    shape = memory.shape
    if full:
        positions = range(len(stream))
    elif index is not None:
        positions = sorted(p for address in memory.involved_addresses()
                           for p in index.get(address, ()))
    else:
        involved = memory.involved_addresses()
        positions = [p for p, op in enumerate(stream) if op.kind != "P" and op.address in involved]
    fails = []
    for position in positions:
        op = stream[position]
        if op.kind == "P":
            continue
        word = shape.expand(op.x, op.y)
        if op.kind == "W":
            memory.write(op.address, word, op.time)
            continue
        returned = memory.read(op.address, op.time)
        if returned != word:
            fails.append((position, returned, word))
    return fails
