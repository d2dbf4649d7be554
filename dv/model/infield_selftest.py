# In-field model self-checks

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import detect
import infield
from infield import ABORT, HOLD, PREEMPT
from memory import Fault
from shapes import S32, S72, SHAPES, T128, Shape

SEED = 6161
POLYNOMIAL = (1 << 32) | (1 << 22) | (1 << 2) | (1 << 1) | 1
SAMPLED_FAULTS = 40
SAMPLED_STOPS = 24

# Small memories for the sweeps over every stop point, one per address layout
SMALL = (Shape("small S32", 2, 16, 8, 4, 2, 2, 4, 0, 0),
         Shape("small S72", 0, 32, 6, 5, 3, 2, 4, 0, 0))

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("  FAIL: " + message)


def section(title):
    print(title, flush=True)


def random_fill(shape, rng):
    return [rng.getrandbits(shape.bits) for _ in range(shape.words)]


# Serial signature as a polynomial remainder
def gf2_mod(value, modulus):
    degree = modulus.bit_length() - 1
    while value.bit_length() - 1 >= degree:
        value ^= modulus << (value.bit_length() - 1 - degree)
    return value


def division_signature(bits):
    """Remainder of sum(b_j * x^(n-1-j)) divided by the polynomial."""
    dividend = 0
    for bit in bits:
        dividend = (dividend << 1) | bit
    return gf2_mod(dividend, POLYNOMIAL)


def test_signature(rng):
    section("serial signature against polynomial division, read bit order")
    for length in (1, 31, 32, 33, 200, 4096):
        bits = [rng.getrandbits(1) for _ in range(length)]
        misr = infield.SIGNATURE_SEED
        for first, second in zip(bits[0::2], bits[1::2]):
            misr = infield.signature_step(misr, (first, second))
        if length % 2:
            misr = infield.signature_step(misr, (bits[-1],))
        check(misr == division_signature(bits), "signature of %d bits" % length)
    for shape in SHAPES:
        for _ in range(50):
            word = rng.getrandbits(shape.bits)
            check(infield.read_bits(word) == (bin(word).count("1") % 2, word & 1),
                  "%s read bits are parity then bit 0" % shape.name)
            check(infield.read_bits(word, True) == infield.read_bits(~word & shape.word_mask),
                  "%s complement flag matches a read of the complement" % shape.name)


def test_sequence():
    section("op sequence of both passes")
    for shape in SHAPES + SMALL:
        ops = infield.sequence(shape)
        words = shape.words
        check(len(ops) == 14 * words, "%s has 14 ops per address" % shape.name)
        check(infield.time_bound(shape) == 14 * words + 88, "%s test-time bound" % shape.name)
        check(sum(1 for op in ops if op.write) == 4 * words, "%s writes" % shape.name)
        reads = [op for op in ops if not op.write]
        prediction = [op for op in reads if op.element < 5]
        testing = [op for op in reads if op.element >= 5]
        check(sorted(op.read for op in prediction) == list(range(5 * words)),
              "%s prediction read indices" % shape.name)
        check([(op.read, op.address) for op in prediction]
              == [(op.read, op.address) for op in testing],
              "%s both passes read the same addresses in the same order" % shape.name)
        fast_row = [shape.address_of(count, 0) for count in range(words)]
        for element in range(10):
            addresses = [op.address for op in ops if op.element == element and op.index == 0]
            expected = fast_row[::-1] if element % 5 in (2, 3) else fast_row
            check(addresses == expected, "%s element %d order" % (shape.name, element))
        check(all(infield.position_of(shape, op.element, op.count, op.index) == op.position
                  for op in ops), "%s op positions" % shape.name)
        for element in range(10):
            start = infield.element_start(shape, element)
            end = infield.element_end(shape, element)
            check(ops[start].element == element and ops[end].element == element
                  and (end + 1 == len(ops) or ops[end + 1].element == element + 1),
                  "%s element %d bounds" % (shape.name, element))
        check(all(op.write == (op.index == 1) for op in ops), "%s read before each write"
              % shape.name)
        check([op.complement for op in testing]
              == [op.element in (6, 8) for op in testing],
              "%s elements 6 and 8 read the complement" % shape.name)


def expected_signature(shape, fill):
    """Fault-free signature from the fill alone, in the fast-row order."""
    misr = 0
    for step in range(5):
        counts = range(shape.words - 1, -1, -1) if step in (2, 3) else range(shape.words)
        for count in counts:
            word = fill[shape.address_of(count, 0)]
            if step in (1, 3):
                word = ~word & shape.word_mask
            misr = infield.signature_step(misr, (bin(word).count("1") & 1, word & 1))
    return misr


def test_fault_free(rng):
    section("fault-free memories pass and keep their contents")
    for shape in SHAPES + SMALL:
        for fill in (random_fill(shape, rng), infield.fill(shape, rng.getrandbits(64)),
                     [0] * shape.words):
            result = infield.run(shape, fill)
            check(result.outcome == infield.PASS, "%s passes" % shape.name)
            check(result.predicted == result.actual == expected_signature(shape, fill),
                  "%s signatures against the fill" % shape.name)
            check(result.words == fill, "%s contents restored" % shape.name)
            check(result.last == 14 * shape.words - 1 and not result.changed,
                  "%s every op issued, no read changed" % shape.name)


def test_detection_run(rng):
    section("detection over the involved words against full runs")
    for shape, count in ((S32, SAMPLED_FAULTS), (T128, SAMPLED_FAULTS // 2),
                         (S72, SAMPLED_FAULTS // 8)):
        for name in detect.CLASSES:
            for _ in range(count // 4 + 1):
                fault = detect.random_fault(shape, name, rng)
                words = {address: rng.getrandbits(shape.bits)
                         for address in infield.involved(shape, fault)}
                fill = random_fill(shape, rng)
                for address, word in words.items():
                    fill[address] = word
                quick = infield.detection_run(shape, fault, words)
                full = infield.run(shape, fill, [fault])
                check(quick.difference == full.predicted ^ full.actual,
                      "%s %s signature difference" % (shape.name, fault.line(0)))
                check((full.outcome == infield.FAIL) == (quick.difference != 0),
                      "%s %s outcome" % (shape.name, fault.line(0)))
                check(quick.changed == full.changed,
                      "%s %s changed reads" % (shape.name, fault.line(0)))

    # Content dependence: a deceptive read destructive fault shows only when the
    # prediction pass finds the cell at its value
    for value in (0, 1):
        for stored in (0, 1):
            fault = Fault("DRDF", 5, 3, value)
            fill = [0] * S32.words
            fill[5] = stored << 3
            result = infield.run(S32, fill, [fault])
            expected = infield.FAIL if stored == value else infield.PASS
            check(result.outcome == expected,
                  "DRDF value %d on a cell holding %d gives %s" % (value, stored, expected))
    fill = random_fill(S32, rng)
    for bit in range(S32.bits):
        for value in (0, 1):
            result = infield.run(S32, fill, [Fault("SAF", 17, bit, value)])
            check(result.outcome == infield.FAIL, "SAF bit %d value %d fails" % (bit, value))


def hold_contents(shape, fill, stop):
    """Contents after a hold in elements 5 to 8, from the element and rank alone."""
    op = infield.sequence(shape)[stop]
    mask = shape.word_mask
    before = (op.element - 5) % 2
    counts = range(shape.words - 1, -1, -1) if op.element in (7, 8) else range(shape.words)
    rank = {shape.address_of(count, 0): index for index, count in enumerate(counts)}
    position = rank[op.address]
    return [word ^ (mask if before ^ (rank[address] < position) else 0)
            for address, word in enumerate(fill)]


def check_stop(shape, fill, stop, cause, stages):
    ops = infield.sequence(shape)
    element = ops[stop].element
    result = infield.run(shape, fill, stop=stop, cause=cause, stages=stages)
    label = "%s stop at %d (element %d) by %s" % (shape.name, stop, element, cause)
    in_test = 5 <= element <= 8
    if cause == HOLD:
        # The window opens with the first write of element 5 in the issue register
        # and closes stages - 1 ops after the last write of element 8
        writes = [op.position for op in ops if op.write]
        lost = writes[0] <= stop <= writes[-1] + stages - 1
        check(result.outcome == (infield.LOST if lost else infield.ABORTED), label + " outcome")

        # The ops of the stages - 1 cycles before the hold are dropped on the spine
        dropped = max(stop - stages + 1, 0)
        check(result.last == dropped - 1, label + " ends at once, spine ops dropped")
        expected = hold_contents(shape, fill, dropped) if 5 <= ops[dropped].element <= 8 else fill
        check(result.words == expected, label + " contents")
        return
    check(result.outcome == (infield.PREEMPTED if cause == PREEMPT else infield.ABORTED),
          label + " outcome")
    check(result.words == fill, label + " contents restored")
    if in_test:
        through = 6 if element <= 6 else 8
        check(result.last == infield.element_end(shape, through),
              label + " runs on to the end of element %d" % through)
        check(result.last - stop + 1 <= 4 * shape.words, label + " runs on for at most 4W ops")
    else:
        check(result.last == stop - 1, label + " ends at the next op")


def test_stops(rng):
    section("contents and outcome at every stop point of the small memories")
    for shape in SMALL:
        fill = random_fill(shape, rng)
        for stop in range(14 * shape.words):
            for cause in (PREEMPT, ABORT, HOLD):
                check_stop(shape, fill, stop, cause, 1 + stop % 4)

    section("stop points at element edges and sampled ops of each shape")
    for shape in SHAPES:
        fill = random_fill(shape, rng)
        stops = set()
        for element in range(10):
            start = infield.element_start(shape, element)
            end = infield.element_end(shape, element)
            stops |= {start, start + 1, end, (start + end) // 2}
        stops |= {rng.randrange(14 * shape.words) for _ in range(SAMPLED_STOPS)}
        if shape is S72:
            stops = set(sorted(stops)[::3])
        for stop in sorted(stops):
            check_stop(shape, fill, stop, rng.choice((PREEMPT, ABORT, HOLD)), rng.randrange(1, 5))


def test_fill():
    section("fill generator and digest")
    check(infield.splitmix(0) == (0x9E3779B97F4A7C15, 0xE220A8397B1DCDAF),
          "first SplitMix64 value of seed 0")
    words = infield.fill(S72, 0)
    check(words[0] == (0xE220A8397B1DCDAF | (infield.splitmix(0x9E3779B97F4A7C15)[1] << 64))
          & S72.word_mask, "S72 word 0 takes two values, low first")
    check(all(word >> S72.bits == 0 for word in words), "S72 fill fits the word")
    check(infield.fill(S32, 7) != infield.fill(S32, 8), "seeds give different fills")
    for shape in SHAPES:
        fill = infield.fill(shape, 99)
        base = infield.digest(shape, fill)
        for address in (0, shape.words - 1):
            for bit in (0, shape.bits - 1):
                changed = list(fill)
                changed[address] ^= 1 << bit
                check(infield.digest(shape, changed) != base,
                      "%s digest sees bit %d of word %d" % (shape.name, bit, address))


def main():
    rng = random.Random(SEED)
    print("in-field model self-checks, seed %d" % SEED)
    test_signature(rng)
    test_sequence()
    test_fault_free(rng)
    test_detection_run(rng)
    test_stops(rng)
    test_fill()
    if failures:
        print("FAIL: %d in-field self-checks failed" % len(failures))
        return 1
    print("PASS: every in-field self-check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
