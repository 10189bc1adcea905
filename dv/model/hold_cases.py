#!/usr/bin/env python3
"""Make an end-to-end case directory with the LLR sink held over more than two slots."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from back_cases import BackCase, build, pdsch  # noqa: E402
from pxo_model.case import write_case  # noqa: E402
from pxo_model.common import slot_vectors  # noqa: E402
from pxo_model.records import STATUS_OVERRUN  # noqa: E402
from pxo_model.wavegen import Channel  # noqa: E402

# Beats that the block holds while the sink is stalled (interface page, Buffer lifetime and
# overruns)
HELD_BEATS = 34
LLRS_PER_BEAT = 16

# The sink is raised this many vectors after the last sample of symbol 13 of slot s + 2. At
# FFT 512 a symbol is written about 1,330 clocks after its last sample (1,024 beats of four
# antennas and the FFT latency of 293), so 1,000 vectors at a pace of 3 leave more than twice
# that.
RELEASE_MARGIN = 1000

# Record fields of an OVERRUN descriptor that the interface page leaves open: FFT saturations
# (word 2 high half), clamped sets (word 3) and the SINR sums (words 5 to 8)
OVERRUN_MASK = [0xFFFFFFFF, 0xFFFFFFFF, 0x0000FFFF, 0xFFFF0000, 0xFFFFFFFF, 0, 0, 0, 0,
                0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF]

REG_IRQ_STATUS = 0x010
REG_OVERRUN_CNT = 0x0EC
IRQ_REB_OVERRUN = 1 << 2


def qpsk(rb_start, rb_count, sym_count, cdm_no_data=2):
    """One layer of QPSK from symbol 2 with DMRS type 1 at symbol 2 and a wideband PRG."""
    return pdsch(rb_start, rb_count, layers=1, qam=0, sym_start=2, sym_count=sym_count,
                 dmrs_sym_mask=1 << 2, cdm_no_data=cdm_no_data, prg_size=2)


def beats(llrs):
    return max(1, -(-llrs // LLRS_PER_BEAT))


def fits(earlier, llrs):
    """Whether a descriptor of ``llrs`` LLRs after descriptors of ``earlier`` LLR counts, all
    streamed since the hold began, fits in the held beats. The interface page counts the
    descriptor's whole beats and the buffer page only its full beats, so a descriptor fits only
    when both readings agree, and the cases avoid counts where they differ."""
    before = sum(beats(n) for n in earlier)
    whole = before + beats(llrs) <= HELD_BEATS
    full = before + llrs // LLRS_PER_BEAT <= HELD_BEATS
    if whole != full:
        raise ValueError("a descriptor of %d LLRs after %d beats lies where the two pages "
                         "disagree" % (llrs, before))
    return whole


def hold_case(name, descs, notes, llr_scale):
    """Slot s carries ``descs``, slots s + 1 to s + 3 carry no PDSCH. The sink is held from
    before enable until RELEASE_MARGIN vectors after symbol 13 of slot s + 2. ``llr_scale``
    keeps the LLRs off the clip, so that a wrong LLR rarely matches by chance."""
    params = BackCase(name=name, n_fft=512, slots=[descs, [], [], []],
                      channel=Channel(delay_spread_ns=100.0, doppler_hz=100.0, snr_db=30.0),
                      sink=("hold",), notes=notes, llr_scale=llr_scale)
    return params


def _three():
    return hold_case("e2e_hold_three", [qpsk(0, 1, 7), qpsk(2, 2, 4), qpsk(5, 1, 3, 1)],
                     ["three descriptors of one layer of QPSK in slot s: 144, 144 and 60 LLRs "
                      "(9, 9 and 4 beats, 22 in all)"], 0x10)


def _boundary():
    return hold_case("e2e_hold_boundary",
                     [qpsk(0, 1, 7), qpsk(2, 2, 4), qpsk(5, 1, 3, 1), qpsk(7, 2, 5),
                      qpsk(10, 1, 3)],
                     ["five descriptors of one layer of QPSK in slot s: 144, 144, 60, 192 and "
                      "48 LLRs (9, 9, 4, 12 and 3 beats), the first four fill the 34 held beats "
                      "exactly and the fifth does not fit"], 0x10)


def _measure():
    return hold_case("e2e_hold_measure", [qpsk(0, 4, 12, 1)],
                     ["one descriptor of one layer of QPSK on 4 RBs over symbols 2 to 13, "
                      "1,104 LLRs (69 beats), so that the held beats are counted from the "
                      "leading LLRs that match the model"], 0x4)


CASE_TYPES = {
    "e2e_hold_three": _three,
    "e2e_hold_boundary": _boundary,
    "e2e_hold_measure": _measure,
}

# Cases whose OVERRUN descriptor has its leading LLRs counted against the model
MEASURED_TYPES = ("e2e_hold_measure",)


def release(case, params, progress):
    """Raise the sink after symbol 13 of slot s + 2 is written, then wait for the end of slot
    s + 3, long after every record has been written. Returns the end command, taken off."""
    commands = case.scenario.commands
    if commands[-1][0] != "end":
        raise ValueError("the scenario does not end with end")
    per_slot = slot_vectors(params.n_fft)
    vector = params.grid_offset + 3 * per_slot + RELEASE_MARGIN
    check = params.grid_offset + 4 * per_slot - 64
    end = commands.pop()
    case.scenario.wait(vector, comment="symbol 13 of slot s + 2 written")
    case.scenario.add("sink", "ready")
    case.scenario.wait(check, comment="end of slot s + 3")
    progress("hold: sink held from before enable until vector %d" % vector)
    return end


def mark_overruns(case, back, lead, progress):
    """Expect OVERRUN for every descriptor of slot s that does not fit, with its record masked
    where the page leaves the fields open and its LLRs compared by count. With ``lead`` (the
    lowest and highest count) the leading LLRs of such a descriptor are counted against the
    model instead. Returns the number of OVERRUN descriptors."""
    earlier = []
    overrun_seqs = set()
    llr_lines = case.expect_llr
    out = []
    index = 0
    for slot in back.slots:
        header = llr_lines[index].split()
        count = int(header[3])
        lines = 1 + (count + LLRS_PER_BEAT - 1) // LLRS_PER_BEAT
        block = llr_lines[index:index + lines]
        index += lines
        ok = fits(earlier, count)
        progress("hold: tag %02x, %d LLRs (%d beats), %d beats before it: %s"
                 % (slot.desc.tag, count, beats(count), sum(beats(n) for n in earlier),
                    "fits, OK" if ok else "does not fit, OVERRUN"))
        earlier.append(count)
        if ok:
            out.extend(block)
            continue
        overrun_seqs.add(slot.seq)
        if lead is not None:
            out.append(" ".join(["lead"] + header[1:] + ["%d" % n for n in lead]))
            out.extend(block[1:])
        else:
            out.append(" ".join(["count"] + header[1:]))
    if index != len(llr_lines):
        raise ValueError("expect_llr.txt has %d lines past the dispatched descriptors"
                         % (len(llr_lines) - index))
    case.expect_llr = out

    records = []
    for seq, line in enumerate(case.expect_records):
        if seq in overrun_seqs:
            words = [int(w, 16) for w in line.split()[1:]]
            words[0] = (words[0] & ~0xF00) | STATUS_OVERRUN << 8
            records.append("mask " + " ".join("%08x" % m for m in OVERRUN_MASK))
            line = "req " + " ".join("%08x" % w for w in words)
        records.append(line)
    case.expect_records = records
    return len(overrun_seqs)


def lead_limits(desc):
    """Lowest and highest count of leading LLRs made before the overwrite: at least the 34
    whole beats, and short of the RE that would end a descriptor of 35 full beats."""
    per_re = desc.qm * desc.layers
    low = HELD_BEATS * LLRS_PER_BEAT
    high = ((HELD_BEATS + 1) * LLRS_PER_BEAT // per_re - 1) * per_re
    return low, high


def make(case_type, seed, progress=print):
    params = CASE_TYPES[case_type]()
    case, summary = build(params, seed, progress=progress)
    back = summary["back"]
    end = release(case, params, progress)
    lead = None
    if case_type in MEASURED_TYPES:
        lead = lead_limits(back.slots[0].desc)
        if back.slots[0].eq.llr_count <= lead[1] + LLRS_PER_BEAT:
            raise ValueError("the measured descriptor has only %d LLRs"
                             % back.slots[0].eq.llr_count)
        progress("hold: leading LLRs made before the overwrite expected from %d to %d" % lead)
    overruns = mark_overruns(case, back, lead, progress)

    # REB_OVERRUN is raised exactly when a descriptor overruns. OVERRUN_CNT counts slots, and
    # with one OVERRUN descriptor that is one under any reading.
    case.scenario.reg(REG_IRQ_STATUS, IRQ_REB_OVERRUN if overruns else 0, IRQ_REB_OVERRUN,
                      comment="IRQ_STATUS.REB_OVERRUN")
    if overruns <= 1:
        case.scenario.reg(REG_OVERRUN_CNT, overruns, comment="OVERRUN_CNT")
    case.scenario.commands.append(end)
    case.scenario.timeline()
    return case, back


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_type", nargs="?", help="case type, see --list")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="case directory to write")
    parser.add_argument("--list", action="store_true", help="list the case types")
    args = parser.parse_args()
    if args.list or not args.case_type:
        for name in CASE_TYPES:
            print(name)
        return 0
    if args.case_type not in CASE_TYPES:
        parser.error("unknown case type %s" % args.case_type)
    if not args.out:
        parser.error("--out is required")
    start = time.time()
    print("hold_cases: %s seed %d into %s" % (args.case_type, args.seed, args.out))
    case, back = make(args.case_type, args.seed)
    write_case(args.out, case)
    print("hold_cases: %s done in %.1f s, %d slots dispatched, %d records"
          % (args.case_type, time.time() - start, len(back.slots), len(back.record_lines)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
