# March microcode and op streams

from dataclasses import dataclass

PAUSE_BIT = 1 << 19
LAST_BIT = 1 << 18
DOWN_BIT = 1 << 17
STORE_SIZE = 24
ALGO_NAMES = {0: "MATS+", 1: "March C-", 2: "March SS", 3: "March SS-R"}
DEFAULT_PAUSE = 0x100

# Cycles the model places between elements. Only retention faults look at time,
# and their thresholds leave a wide margin against the real transition cost.
TRANSITION_CYCLES = 2


@dataclass(frozen=True)
class Element:
    pause: bool
    last: bool
    down: bool
    ops: tuple
    count: int


@dataclass(frozen=True)
class Op:
    kind: str
    element: int
    index: int
    address: int
    x: int
    y: int
    time: int
    cycles: int = 0


def element_word(ops, down=False, last=False):
    word = (LAST_BIT if last else 0) | (DOWN_BIT if down else 0)
    word |= len(ops) << 14
    for index, (write, invert) in enumerate(ops):
        word |= ((write << 1) | invert) << (2 * index)
    return word


def pause_word(count=0, last=False):
    return PAUSE_BIT | (LAST_BIT if last else 0) | (count & 0xFFFF)


def decode(word):
    pause = bool(word & PAUSE_BIT)
    last = bool(word & LAST_BIT)
    if pause:
        return Element(True, last, False, (), word & 0xFFFF)
    count = (word >> 14) & 7
    count = min(max(count, 1), 6)
    ops = tuple(((word >> (2 * j + 1)) & 1, (word >> (2 * j)) & 1) for j in range(count))
    return Element(False, last, bool(word & DOWN_BIT), ops, 0)


# Built-in algorithms
def _parse(text):
    ops = []
    for token in text.split(","):
        token = token.strip()
        ops.append((1 if token[0] == "w" else 0, 1 if "~" in token else 0))
    return ops


def _program(elements):
    words = []
    for index, (direction, text) in enumerate(elements):
        last = index == len(elements) - 1
        if direction == "p":
            words.append(pause_word(0, last))
        else:
            words.append(element_word(_parse(text), direction == "d", last))
    return words


_MARCH_SS = [
    ("u", "wD"),
    ("u", "rD,rD,wD,rD,w~D"),
    ("u", "r~D,r~D,w~D,r~D,wD"),
    ("d", "rD,rD,wD,rD,w~D"),
    ("d", "r~D,r~D,w~D,r~D,wD"),
    ("u", "rD"),
]

BUILTIN = {
    0: _program([("u", "wD"), ("u", "rD,w~D"), ("d", "r~D,wD")]),
    1: _program([("u", "wD"), ("u", "rD,w~D"), ("u", "r~D,wD"), ("d", "rD,w~D"),
                 ("d", "r~D,wD"), ("u", "rD")]),
    2: _program(_MARCH_SS),
    3: _program(_MARCH_SS[:5] + [("p", ""), ("u", "rD,w~D"), ("p", ""), ("u", "r~D")]),
}


def program_elements(algo, store=None):
    """Executed elements as (element index, Element)."""
    if algo in BUILTIN:
        words, start, limit = BUILTIN[algo], 0, len(BUILTIN[algo]) - 1
    elif 32 <= algo < 32 + STORE_SIZE:
        words, start, limit = list(store or [0] * STORE_SIZE), algo - 32, STORE_SIZE - 1
    else:
        raise ValueError("invalid ALGO %d" % algo)
    elements = []
    position = start
    while True:
        element = decode(words[position])
        elements.append((position - start, element))
        if element.last or position == limit:
            return elements
        position += 1


def ops_per_address(elements):
    return sum(len(element.ops) for _, element in elements if not element.pause)


def normal_elements(elements):
    return sum(1 for _, element in elements if not element.pause)


def time_bound(shape, elements):
    return ops_per_address(elements) * shape.words + 8 * (normal_elements(elements) + 1)


def op_stream(shape, algo, order=0, background=0, pause=DEFAULT_PAUSE, pause_shift=0,
              store=None):
    """Reads, writes and pauses of one batch in issue order."""
    stream = []
    time = 0
    for element_index, element in program_elements(algo, store):
        if element.pause:
            cycles = (element.count or pause) << pause_shift
            stream.append(Op("P", element_index, 0, 0, 0, 0, time, cycles))
            time += cycles + TRANSITION_CYCLES
            continue
        counts = range(shape.words - 1, -1, -1) if element.down else range(shape.words)
        for count in counts:
            address = shape.address_of(count, order)
            for op_index, (write, invert) in enumerate(element.ops):
                x, y = shape.class_values(address, background, invert)
                stream.append(Op("W" if write else "R", element_index, op_index, address,
                                 x, y, time))
                time += 1
        time += TRANSITION_CYCLES
    return stream
