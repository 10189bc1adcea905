#!/usr/bin/env python3
"""Dispatch rules and completion records of the interface page."""

from checks import Checks
from pxo_model.case import Descriptor
import random

from pxo_model.records import (STATUS_LATE, STATUS_OK, Push, SlotGrid, dispatch, llr_checksum,
                               llr_sum_block, record_line, record_words, slot_after)

SPAN = 548


def grid(first_slot, count, start=1000, slot_vectors=7680):
    """A grid of ``count`` slots with symbol spans of SPAN vectors (symbol 0 a little longer)."""
    g = SlotGrid()
    for k in range(count):
        s0 = start + k * slot_vectors
        slot = (first_slot + k) % 20480
        g.slots.append((s0, slot))
        pos = s0
        for sym in range(14):
            span = SPAN + (8 if sym == 0 else 0)
            g.symbols[(slot, sym)] = (pos, pos + span)
            pos += span
    return g


def desc(slot, mask=(1 << 2) | (1 << 11)):
    return Descriptor(abs_slot=slot, dmrs_sym_mask=mask, layers=2, tag=slot & 0xFF)


def outcome_list(pushes, g):
    return [(o.dispatched, o.vector) for o in dispatch(pushes, g, SPAN)]


def check_slot_compare(t):
    t.check(slot_after(1, 0) and slot_after(0, 20479) and slot_after(10239, 0), "later slots")
    t.check(not slot_after(10240, 0) and not slot_after(0, 0) and not slot_after(20479, 0),
            "earlier or equal slots")
    print("slots: half-range rule at 1, 10,239, 10,240 and the wrap")


def check_dispatch(t):
    g = grid(20479, 3)
    s0, s1, s2 = (start for start, _ in g.slots)

    # Pushed before enable: early, equal, past, and head-of-line blocking
    pushes = [Push(desc(20470), 0), Push(desc(20479), 1), Push(desc(1), 2), Push(desc(0), 3)]
    got = outcome_list(pushes, g)
    t.check(got == [(False, s0), (True, s0), (True, s2), (False, s2)],
            "pushes before enable: %s" % got)

    # Pushes for the slot in progress around the cut-off
    sym2 = g.symbols[(0, 2)]
    pushes = [Push(desc(0), 0, s1 + 100), Push(desc(0), 1, sym2[1] + 3 * SPAN + 10)]
    got = outcome_list(pushes, g)
    t.check(got == [(True, s1 + 100), (False, sym2[1] + 3 * SPAN + 10)], "cut-off: %s" % got)
    for vector in (sym2[0] - SPAN + 1, sym2[1] + 3 * SPAN - 1):
        try:
            dispatch([Push(desc(0), 0, vector)], g, SPAN)
            t.check(False, "a push at vector %d near the DMRS symbol was accepted" % vector)
        except ValueError:
            t.check(True, "")

    # First DMRS symbol 0: dispatched at its slot start, refused inside the slot
    got = outcome_list([Push(desc(0, mask=1), 0)], g)
    t.check(got == [(True, s1)], "DMRS at symbol 0 pushed before enable: %s" % got)

    # A push within the margin of a slot start is refused
    for bad in ([Push(desc(0), 0, s1 - 10)], [Push(desc(5), 0)]):
        try:
            dispatch(bad, g, SPAN)
            t.check(False, "timing-dependent or hanging push accepted")
        except ValueError:
            t.check(True, "")

    # More than eight descriptors over two neighbouring slots
    outcomes = dispatch([Push(desc(20479), k) for k in range(4)]
                        + [Push(desc(0), k) for k in range(4, 8)], g, SPAN)
    t.check(all(o.dispatched for o in outcomes), "eight descriptors over two slots dispatched")
    try:
        dispatch([Push(desc(20479), k) for k in range(5)] + [Push(desc(0), k) for k in range(5, 9)],
                 g, SPAN)
        t.check(False, "nine descriptors in flight accepted")
    except ValueError:
        t.check(True, "")
    print("dispatch: early, equal, past, blocking, cut-off and table limits")


def check_records(t):
    d = Descriptor(abs_slot=20479, tag=0xAB, layers=3)
    words = record_words(d, 0x1234, STATUS_OK, llr_count=0x12345, re_count=0xFFFF,
                         fft_sat_count=70000, clamp_count=9, sinr_sum=(1, 2, 3, 1 << 33))
    t.check(words[0] == 0xAB | 0 << 8 | 3 << 12 | 20479 << 16, "word 0 %08x" % words[0])
    t.check(words[1] == 0x12345 and words[2] == 0xFFFF | 0xFFFF << 16 and words[3] == 9,
            "counts")
    t.check(words[5:9] == [1, 2, 3, 0xFFFFFFFF] and words[9] == 0x1234 and words[10:] == [0] * 6,
            "SINR sums, sequence and reserved words")
    late = record_words(d, 7, STATUS_LATE)
    t.check(late[0] == 0xAB | 1 << 8 | 3 << 12 | 20479 << 16 and late[1:9] == [0] * 8,
            "LATE record")
    t.check(record_line(late).split() == ["req"] + ["%08x" % w for w in late], "record line")
    print("records: fields, saturation, LATE record and line format")


def check_llr_sums(t):
    # Compare the vectorized checksum with the byte recursion on Python integers
    rng = random.Random(7)
    for length in (0, 1, 15, 16, 17, 1000, 40000):
        llrs = [rng.randint(-127, 127) for _ in range(length)]
        h = 0
        for value in llrs:
            h = (h * 0x100000001B3 + (value & 0xFF) + 1) % (1 << 64)
        t.check(llr_checksum(llrs) == h, "checksum of %d LLRs" % length)
    llrs = [rng.randint(-127, 127) for _ in range(64)]
    swapped = list(llrs)
    swapped[3], swapped[40] = swapped[40], swapped[3]
    if llrs[3] != llrs[40]:
        t.check(llr_checksum(llrs) != llr_checksum(swapped), "checksum sees two LLRs swapped")
    line = llr_sum_block(0x1A, 20479, llrs)
    t.check(line == ["sum 1a 20479 64 req %016x" % llr_checksum(llrs)], "sum line %s" % line)
    print("records: LLR checksum against the byte recursion, sum line format")


def main():
    t = Checks("model_back_records")
    check_slot_compare(t)
    check_dispatch(t)
    check_records(t)
    check_llr_sums(t)
    t.done()


if __name__ == "__main__":
    main()
