# In-field test model

import os
import random
import sys
import time
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import detect
import rom
from memory import Memory
from shapes import S32, S72, SHAPES, T128

# Transparent March C-
# Elements 0 to 4 are the prediction pass and elements 5 to 9 the test pass. The
# prediction pass has the reads of the test pass alone.
PASS_ELEMENTS = 5
ELEMENTS = 2 * PASS_ELEMENTS
DOWN = (False, False, True, True, False)
TEST_OPS = (2, 2, 2, 2, 1)
COMPLEMENT_READS = (1, 3)
ORDER = 0
OPS_PER_ADDRESS = PASS_ELEMENTS + sum(TEST_OPS)
SIGNATURE_SEED = 0

# Elements of the test pass that run on to the end of element 6 or 8 after a stop
RUN_ON = {5: 6, 6: 6, 7: 8, 8: 8}

# Outcomes and their IFT_STATUS.OUTCOME codes
PASS = "PASS"
FAIL = "FAIL"
NOT_GRANTED = "NOT_GRANTED"
PREEMPTED = "PREEMPTED"
ABORTED = "ABORTED"
LOST = "LOST"
NOT_RUN = "NOT_RUN"
CODES = {PASS: 1, FAIL: 2, NOT_GRANTED: 3, PREEMPTED: 4, ABORTED: 5, LOST: 6, NOT_RUN: 7}

# Causes of a stop
PREEMPT = "preempt"
ABORT = "abort"
HOLD = "hold"
CAUSES = (PREEMPT, ABORT, HOLD)


def time_bound(shape):
    return OPS_PER_ADDRESS * shape.words + 8 * (ELEMENTS + 1)


def latency_bound(shape):
    return 4 * shape.words + 32


ROM_TIME_BOUND = rom.TIME_BOUND
ROM_LATENCY_BOUND = 32


# Read bits and signature
def parity(word):
    return bin(word).count("1") & 1


def read_bits(word, complement=False):
    """Bits of one read in the order the signature register takes them.

    Parity comes first and bit 0 second. With complement set, bit 0 is inverted
    as for a read of the complemented word, whose parity is the same because
    every word width is even.
    """
    return parity(word), (word & 1) ^ complement


def signature_step(misr, bits):
    for bit in bits:
        misr = rom.misr_update(misr, bit)
    return misr


# Op sequence
@dataclass(frozen=True)
class Op:
    position: int
    element: int
    count: int
    address: int
    index: int
    write: bool
    read: int
    complement: bool

    @property
    def step(self):
        """Element of the pass, 0 to 4."""
        return self.element % PASS_ELEMENTS


_SEQUENCES = {}


def sequence(shape):
    """Ops of one in-field test of an SRAM in issue order."""
    if shape.name in _SEQUENCES:
        return _SEQUENCES[shape.name]
    ops = []
    for element in range(ELEMENTS):
        step = element % PASS_ELEMENTS
        testing = element >= PASS_ELEMENTS
        counts = range(shape.words - 1, -1, -1) if DOWN[step] else range(shape.words)
        for rank, count in enumerate(counts):
            address = shape.address_of(count, ORDER)
            for index in range(TEST_OPS[step] if testing else 1):
                write = index == 1
                ops.append(Op(len(ops), element, count, address, index, write,
                              -1 if write else step * shape.words + rank,
                              testing and step in COMPLEMENT_READS and not write))
    _SEQUENCES[shape.name] = tuple(ops)
    return _SEQUENCES[shape.name]


def element_start(shape, element):
    if element < PASS_ELEMENTS:
        return element * shape.words
    step = element - PASS_ELEMENTS
    return PASS_ELEMENTS * shape.words + 2 * step * shape.words


def element_end(shape, element):
    if element + 1 < ELEMENTS:
        return element_start(shape, element + 1) - 1
    return OPS_PER_ADDRESS * shape.words - 1


def position_of(shape, element, count, index=0):
    """Position of an op named by element, address count and op index."""
    rank = shape.words - 1 - count if DOWN[element % PASS_ELEMENTS] else count
    width = 1 if element < PASS_ELEMENTS else TEST_OPS[element % PASS_ELEMENTS]
    return element_start(shape, element) + rank * width + index


def signature_bits(shape):
    return 2 * PASS_ELEMENTS * shape.words


# Stops
def lost_window(shape, stages):
    """First and last issue position at which a hold ends the test LOST."""
    return element_start(shape, 5) + 1, element_end(shape, 8) + stages - 1


def stop_end(shape, stop, cause, stages=1):
    """Last op issued and outcome for a stop seen while the op at position stop is
    in the controller's issue register.

    From the first op of element 5 to the end of element 8 a preemption or
    abort runs on to the end of element 6 or 8, where every word holds its fill
    again. Elsewhere the test ends before the op. A hold always ends before the
    op, and inside the window of lost_window with the memory partly inverted.
    A hold also drops the ops of the stages - 1 cycles before it, which are
    still on the spine, as the end of the LOST window implies. Every op is
    issued in the cycle after the one before it.
    """
    element = sequence(shape)[stop].element
    if cause == HOLD:
        first, last = lost_window(shape, stages)
        return max(stop - stages, -1), LOST if first <= stop <= last else ABORTED
    outcome = PREEMPTED if cause == PREEMPT else ABORTED
    if element in RUN_ON:
        return element_end(shape, RUN_ON[element]), outcome
    return stop - 1, outcome


# Full run
@dataclass
class Result:
    outcome: str
    predicted: int
    actual: int
    words: list
    last: int
    changed: bool
    start: list


def run(shape, contents, faults=(), stop=None, cause=PREEMPT, stages=1):
    """In-field test of a memory filled with contents, stopped at op stop if given."""
    memory = Memory(shape, faults)
    memory.load(dict(enumerate(contents)))
    start = [memory.stored(address) for address in range(shape.words)]
    ops = sequence(shape)
    mask = shape.word_mask
    last, outcome = len(ops) - 1, None
    if stop is not None and stop < len(ops):
        last, outcome = stop_end(shape, stop, cause, stages)

    predicted = actual = SIGNATURE_SEED
    returned = {}
    changed = False
    for op in ops[:last + 1]:
        if op.write:
            memory.write(op.address, ~returned[op.address] & mask, op.position)
            continue
        word = memory.read(op.address, op.position)
        returned[op.address] = word
        changed |= word != contents[op.address] ^ (mask if op.complement else 0)
        if op.element < PASS_ELEMENTS:
            predicted = signature_step(predicted,
                                       read_bits(word, op.step in COMPLEMENT_READS))
        else:
            actual = signature_step(actual, read_bits(word))

    if outcome is None:
        outcome = PASS if predicted == actual else FAIL
    words = [memory.stored(address) for address in range(shape.words)]
    return Result(outcome, predicted, actual, words, last, changed, start)


# Detection run over the words a fault involves
_INDEXES = {}


def address_index(shape):
    if shape.name not in _INDEXES:
        index = {}
        for op in sequence(shape):
            index.setdefault(op.address, []).append(op)
        _INDEXES[shape.name] = index
    return _INDEXES[shape.name]


def involved(shape, fault):
    """Addresses to simulate for a single fault.

    The first address of the sequence is added because its write is the first
    one, and a state coupling fault forces its victim from the first write on.
    """
    return sorted(fault.addresses() | {sequence(shape)[0].address})


@dataclass
class Detection:
    errors: dict
    changed: bool
    length: int

    @property
    def difference(self):
        """Predicted XOR actual signature."""
        return error_signature(self.errors, self.length)


def error_signature(errors, length):
    """Signature of an error stream given as {bit position: 1}, by linearity."""
    return rom.error_signature(errors, length)


def detection_run(shape, fault, words):
    """Signature error stream of one fault, words giving the fill of each simulated address."""
    memory = Memory(shape, [fault])
    memory.load(words)
    index = address_index(shape)
    ops = sorted((op for address in words for op in index[address]),
                 key=lambda op: op.position)
    mask = shape.word_mask
    predicted = {}
    actual = {}
    returned = {}
    changed = False
    for op in ops:
        if op.write:
            memory.write(op.address, ~returned[op.address] & mask, op.position)
            continue
        word = memory.read(op.address, op.position)
        returned[op.address] = word
        changed |= word != words[op.address] ^ (mask if op.complement else 0)
        if op.element < PASS_ELEMENTS:
            predicted[op.read] = read_bits(word, op.step in COMPLEMENT_READS)
        else:
            actual[op.read] = read_bits(word)
    errors = {}
    for read, bits in predicted.items():
        for offset, (expected, found) in enumerate(zip(bits, actual[read])):
            if expected != found:
                errors[2 * read + offset] = 1
    return Detection(errors, changed, signature_bits(shape))


# Detection figure
DETECT_SEED = 20262
RANDOM_PER_CLASS = 1000
MISSES_PRINTED = 12
APART_PRINTED = 2
TARGET = 0.99
COVERED = ("SAF", "TF", "CFIN-inter", "CFID-inter", "AFNONE", "AFMAP", "AFMULTI", "RDF",
           "IRF")
APART = {"DRDF": "deceptive read destructive, needs two reads in a row",
         "CFST-inter": "state coupling, depends on the contents",
         "CFIN-intra": "coupling inside one word",
         "CFID-intra": "coupling inside one word, depends on the contents",
         "CFST-intra": "state coupling inside one word, depends on the contents",
         "DRF": "retention, TMC- has no pause"}


def measure(shape, rng):
    faults = [detect.random_fault(shape, name, rng) for name in detect.CLASSES
              for _ in range(RANDOM_PER_CLASS)]
    faults += detect.exhaustive_faults(shape)
    counts = {name: [0, 0, 0, 0] for name in detect.CLASSES}
    misses = []
    for fault in faults:
        words = {address: rng.getrandbits(shape.bits) for address in involved(shape, fault)}
        outcome = detection_run(shape, fault, words)
        found = outcome.difference != 0
        row = counts[detect.fault_class(fault)]
        row[0] += 1
        row[1] += found
        row[2] += outcome.changed and not found
        row[3] += bool(outcome.errors) and not found
        if not found:
            misses.append((fault, outcome))
    return counts, misses


def miss_text(fault, outcome):
    if outcome.errors:
        reason = "signature aliases"
    elif outcome.changed:
        reason = "read changed, both passes agree"
    else:
        reason = "no read changed"
    return "%-10s %s, %s" % (detect.fault_class(fault), fault.line(0)[len("fault 0 "):], reason)


def report():
    """Print the in-field detection figure; return True when a shape is under the target."""
    rng = random.Random(DETECT_SEED)
    started = time.time()
    print("transparent March C- with signature prediction, order %d, seed %d, %d random "
          "faults per class plus exhaustive corner sets, random contents"
          % (ORDER, DETECT_SEED, RANDOM_PER_CLASS), flush=True)
    summary = []
    for shape in SHAPES:
        counts, misses = measure(shape, rng)
        print("\n%s in-field test" % shape.name)
        print("  %-11s %6s %8s %8s %8s %8s" % ("class", "faults", "detected", "percent",
                                               "aliasing", "MISR"))
        for name in COVERED + tuple(APART):
            total, found, aliased, misr = counts[name]
            note = "  apart: " + APART[name] if name in APART else ""
            print("  %-11s %6d %8d %7.3f%% %8d %8d%s" % (name, total, found, 100.0 * found / total,
                                                       aliased, misr, note))
        covered = [(fault, outcome) for fault, outcome in misses
                   if detect.fault_class(fault) in COVERED]
        for fault, outcome in covered[:MISSES_PRINTED]:
            print("  miss: " + miss_text(fault, outcome))
        if len(covered) > MISSES_PRINTED:
            print("  and %d more misses in covered classes" % (len(covered) - MISSES_PRINTED))
        for name in APART:
            examples = [miss for miss in misses if detect.fault_class(miss[0]) == name]
            for fault, outcome in examples[:APART_PRINTED]:
                print("  apart, miss: " + miss_text(fault, outcome))
        total = sum(counts[name][0] for name in COVERED)
        found = sum(counts[name][1] for name in COVERED)
        summary.append((shape.name, found, total))

    print()
    below = False
    for name, found, total in summary:
        fraction = found / total
        below |= fraction < TARGET
        print("%-5s in-field, covered classes %d of %d, %.3f%% (target %.0f%%)"
              % (name, found, total, 100 * fraction, 100 * TARGET))
    print("R32   in-field test is the ROM read run with its signature check, figure below")
    print("in-field run time %.1f s" % (time.time() - started))
    return below


# Contents of the testbench fill
MASK64 = (1 << 64) - 1


def splitmix(state):
    state = (state + 0x9E3779B97F4A7C15) & MASK64
    value = state
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    return state, value ^ (value >> 31)


def fill(shape, seed):
    """Words of the fill, address 0 first, from 64-bit SplitMix64 values taken low first."""
    state = seed & MASK64
    words = []
    for _ in range(shape.words):
        word = 0
        for chunk in range((shape.bits + 63) // 64):
            state, value = splitmix(state)
            word |= value << (64 * chunk)
        words.append(word & shape.word_mask)
    return words


def digest(shape, words):
    """31*h + chunk modulo 2^32 over the 32-bit chunks of each word, low chunk first."""
    value = 0
    for word in words:
        for chunk in range((shape.bits + 31) // 32):
            value = (31 * value + ((word >> (32 * chunk)) & 0xFFFFFFFF)) & 0xFFFFFFFF
    return value


# Expected file of the top-level tests
CASE_FILE = "infield_cases.txt"
CASE_SEED = 2613
DRAWS = 64

# Memories of the reduced build and the stage count of their cluster
MEMORIES = ((S72, 0, 2), (T128, 1, 4), (S32, 2, 1))
ROM_MEMORY = 3
ROM_STAGES = 3


def stop_points(shape, stages):
    """Named stops of the fault-free cases: (name, cause, position)."""
    middle = shape.words // 2
    first, last = lost_window(shape, stages)
    return [("preempt_e0_first", PREEMPT, 0),
            ("preempt_e2", PREEMPT, position_of(shape, 2, middle)),
            ("preempt_e4_last", PREEMPT, element_end(shape, 4)),
            ("preempt_e5_read", PREEMPT, position_of(shape, 5, middle)),
            ("preempt_e5_write", PREEMPT, position_of(shape, 5, middle, 1)),
            ("preempt_e6", PREEMPT, position_of(shape, 6, 3)),
            ("preempt_e7_first", PREEMPT, element_start(shape, 7)),
            ("preempt_e8", PREEMPT, position_of(shape, 8, middle, 1)),
            ("preempt_e9", PREEMPT, position_of(shape, 9, middle)),
            ("abort_e1", ABORT, position_of(shape, 1, middle)),
            ("abort_e6_last", ABORT, element_end(shape, 6)),
            ("abort_e7", ABORT, position_of(shape, 7, middle)),
            ("hold_e3", HOLD, position_of(shape, 3, middle)),
            ("hold_e5_first_read", HOLD, first - 1),
            ("hold_e5", HOLD, position_of(shape, 5, shape.words // 8, 1)),
            ("hold_e8", HOLD, position_of(shape, 8, middle)),
            ("hold_e9_after", HOLD, last + 1 + shape.words // 4)]


def op_fields(shape, position):
    op = sequence(shape)[position]
    digits = (shape.address_bits + 3) // 4
    return "%d %d %d %d %0*x" % (position, op.element, op.count, op.index, digits, op.address)


def case_lines(name, shape, memory, stages, seed, faults=(), stop=None, cause=PREEMPT):
    fill_words = fill(shape, seed)
    result = run(shape, fill_words, faults, stop, cause, stages)
    lines = ["case %s %d %d %s %d" % (name, memory, seed, result.outcome,
                                      CODES[result.outcome])]
    lines += [fault.line(memory) for fault in faults]
    if stop is not None:
        lines.append("stop %s %s" % (cause, op_fields(shape, stop)))
    lines.append("last " + (op_fields(shape, result.last) if result.last >= 0 else "-1"))
    if result.outcome in (PASS, FAIL):
        lines.append("sig %08x %08x" % (result.predicted, result.actual))
    if result.outcome != LOST:
        digits = (shape.bits + 3) // 4
        width = (shape.address_bits + 3) // 4

        # Compare with the words held at the grant, stuck cells included
        changed = [(address, word) for address, (word, original)
                   in enumerate(zip(result.words, result.start)) if word != original]
        lines.append("words %08x %d" % (digest(shape, result.words), len(changed)))
        lines += ["word %0*x %0*x" % (width, address, digits, word) for address, word in changed]
    lines.append("end")
    return result, lines


def fault_cases(shape, memory, stages, rng):
    """A failing fault of every covered class and an escaping one of two classes apart."""
    lines = []
    wanted = [(name, FAIL) for name in COVERED] + [("DRDF", PASS), ("CFID-intra", PASS)]
    for name, outcome in wanted:
        for _ in range(DRAWS):
            fault = detect.random_fault(shape, name, rng)
            seed = rng.getrandbits(32)
            result, text = case_lines("%s_%s" % ("fail" if outcome == FAIL else "escape",
                                                 name.lower().replace("-", "_")),
                                      shape, memory, stages, seed, [fault])
            if result.outcome == outcome:
                lines += text
                break
        else:
            raise ValueError("no %s fault of %s gives %s" % (name, shape.name, outcome))
    return lines


def rom_lines(rng):
    image = rom.make_image()
    good = rom.signature(rom.read_values(image))
    cell = rom.changing_fault(image, rom.CELL, rng)
    decoder = rom.changing_fault(image, rom.DECOR, rng)
    middle = len(rom.READS) // 2
    lines = []
    for name, faults, stop, cause in (("rom_pass", (), None, PREEMPT),
                                      ("rom_fail_cell", (cell,), None, PREEMPT),
                                      ("rom_fail_decor", (decoder,), None, PREEMPT),
                                      ("rom_preempt", (), middle, PREEMPT),
                                      ("rom_abort", (cell,), 5, ABORT),
                                      ("rom_hold", (), middle + 7, HOLD)):
        if stop is None:
            outcome = PASS if rom.run(image, faults).signature == good else FAIL
            last = len(rom.READS) - 1
        else:
            outcome = PREEMPTED if cause == PREEMPT else ABORTED
            last = stop - (ROM_STAGES if cause == HOLD else 1)
        lines.append("case %s %d 0 %s %d" % (name, ROM_MEMORY, outcome, CODES[outcome]))
        lines += [fault.line() for fault in faults]
        if stop is not None:
            read = rom.READS[stop]
            lines.append("stop %s %d %d %d 0 %03x" % (cause, stop, read.element, read.count,
                                                      read.address))
        read = rom.READS[last]
        lines.append("last %d %d %d 0 %03x" % (last, read.element, read.count, read.address))
        lines.append("end")
    return lines


def case_text(banner):
    rng = random.Random(CASE_SEED)
    lines = [banner,
             "# in-field test cases of the reduced build, faults and fill seeds drawn with "
             "seed %d" % CASE_SEED,
             "# memory MEMORY SHAPE STAGES BOUND LATENCY LOST_FIRST LOST_LAST",
             "# case NAME MEMORY SEED OUTCOME CODE, then fault or rfault lines,",
             "#   stop CAUSE POSITION ELEMENT COUNT OP ADDRESS, last POSITION ELEMENT COUNT OP "
             "ADDRESS,",
             "#   sig PREDICTED ACTUAL, words DIGEST CHANGED, word ADDRESS DATA, end"]
    for shape, memory, stages in MEMORIES:
        first, last = lost_window(shape, stages)
        lines.append("memory %d %s %d %d %d %d %d" % (memory, shape.name, stages,
                                                     time_bound(shape), latency_bound(shape),
                                                     first, last))
    lines.append("memory %d R32 %d %d %d -1 -1" % (ROM_MEMORY, ROM_STAGES, ROM_TIME_BOUND,
                                                   ROM_LATENCY_BOUND))

    for shape, memory, stages in MEMORIES:
        prefix = shape.name.lower() + "_"
        lines += case_lines(prefix + "pass", shape, memory, stages, rng.getrandbits(32))[1]
        for text in fault_cases(shape, memory, stages, rng):
            lines.append(text.replace("case ", "case " + prefix, 1)
                         if text.startswith("case ") else text)
        for name, cause, stop in stop_points(shape, stages):
            lines += case_lines(prefix + name, shape, memory, stages, rng.getrandbits(32),
                                stop=stop, cause=cause)[1]
        saf = detect.random_fault(shape, "SAF", rng)
        lines += case_lines(prefix + "preempt_e6_saf", shape, memory, stages,
                            rng.getrandbits(32), [saf], position_of(shape, 6, 5), PREEMPT)[1]
    lines += rom_lines(rng)
    return "\n".join(lines) + "\n"


def cases(banner):
    return {CASE_FILE: case_text(banner)}
