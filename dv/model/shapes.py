# Memory shapes and address generation

from dataclasses import dataclass

_CLASS_MASKS = {}


@dataclass(frozen=True)
class Shape:
    name: str
    code: int
    words: int
    bits: int
    address_bits: int
    row_bits: int
    column_bits: int
    mux: int
    spare_rows: int
    spare_columns: int

    # Address fields
    def split(self, address):
        if self.code == 0:
            select = ((address & 1) << 1) | ((address >> 1) & 1)
            return address >> 2, select
        if self.code == 1:
            return address & 0xFF, address >> 8
        return address >> self.column_bits, address & (self.mux - 1)

    def compose(self, row, select):
        if self.code == 0:
            return (row << 2) | ((select & 1) << 1) | ((select >> 1) & 1)
        if self.code == 1:
            return (select << 8) | row
        return (row << self.column_bits) | select

    def physical_row(self, row):
        if self.code == 1:
            return (row & 0xFE) | ((row ^ (row >> 1)) & 1)
        return row

    # Bit classes and columns
    def bit_class(self, bit):
        if self.code == 0:
            return bit & 1
        if self.code == 1:
            return (bit >> 1) & 1
        if self.code == 3:
            return 0
        return (bit >> 2) & 1

    @property
    def class_mask(self):
        if self.name not in _CLASS_MASKS:
            mask = 0
            for bit in range(self.bits):
                mask |= self.bit_class(bit) << bit
            _CLASS_MASKS[self.name] = mask
        return _CLASS_MASKS[self.name]

    @property
    def word_mask(self):
        return (1 << self.bits) - 1

    def physical_column(self, bit, select):
        if self.bit_class(bit):
            return self.mux * bit + (self.mux - 1 - select)
        return self.mux * bit + select

    def physical_cell(self, address, bit):
        row, select = self.split(address)
        return self.physical_row(row), self.physical_column(bit, select)

    # Address order
    def address_of(self, count, order):
        if order == 1:
            select = count & ((1 << self.column_bits) - 1)
            return self.compose(count >> self.column_bits, select)
        if order == 2:
            half = count >> 1
            if count & 1:
                return ~half & (self.words - 1)
            return half
        row = count & ((1 << self.row_bits) - 1)
        return self.compose(row, count >> self.row_bits)

    # Background class values
    def class_values(self, address, background, invert):
        row, select = self.split(address)
        p = self.physical_row(row) & 1
        q = select & 1
        if background == 1:
            x, y = p ^ q, 1 - (p ^ q)
        elif background == 2:
            x, y = p, p
        elif background == 3:
            x, y = q, 1 - q
        else:
            x, y = 0, 0
        if invert:
            x, y = 1 - x, 1 - y
        return x, y

    def expand(self, x, y):
        mask = self.class_mask
        return ((self.word_mask & ~mask) if x else 0) | (mask if y else 0)


S72 = Shape("S72", 0, 2048, 72, 11, 9, 2, 4, 2, 2)
T128 = Shape("T128", 1, 512, 128, 9, 8, 1, 2, 1, 2)
S32 = Shape("S32", 2, 256, 32, 8, 6, 2, 4, 0, 0)
R32 = Shape("R32", 3, 2048, 32, 11, 8, 3, 8, 0, 0)

# The March algorithms and the fault model cover the SRAM shapes. The ROM has its
# own model in rom.py, and R32 here only places it in a build.
SHAPES = (S72, T128, S32)
SHAPE_BY_NAME = {shape.name: shape for shape in SHAPES + (R32,)}
