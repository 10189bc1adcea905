"""Dispatch decisions, completion records and LLR stream framing."""

from dataclasses import dataclass, field

from .common import ABS_SLOT_MOD

SLOT_MARGIN = 64
INFLIGHT_DEPTH = 8

STATUS_OK = 0
STATUS_LATE = 1
STATUS_OVERRUN = 2
STATUS_INPUT_ERROR = 3


def slot_after(a, b):
    """Slot a is later than slot b under the half-range rule."""
    diff = (a - b) % ABS_SLOT_MOD
    return 1 <= diff <= ABS_SLOT_MOD // 2 - 1


@dataclass
class Push:
    """One accepted push: the descriptor, its sequence number and the vector of the push
    (None when it was pushed before the first enable)."""

    desc: object
    seq: int
    vector: int = None


@dataclass
class Outcome:
    """Dispatch decision of one push. ``vector`` is the decision instant in vectors."""

    push: Push
    dispatched: bool
    vector: float
    reason: str


@dataclass
class SlotGrid:
    """Slot and symbol timing of one enable segment, in vectors since the enable.

    slots: list of (start vector, abs_slot) in time order. symbols: dict (abs_slot, sym)
    -> (first vector, end vector) of the symbol span.
    """

    slots: list = field(default_factory=list)
    symbols: dict = field(default_factory=dict)

    def slot_at(self, vector):
        """abs_slot in progress at a vector, or None before the first slot start."""
        current = None
        for start, slot in self.slots:
            if start <= vector:
                current = slot
            else:
                break
        return current

    def start_of(self, abs_slot, after):
        """First start of slot ``abs_slot`` at or after vector ``after``, or None."""
        for start, slot in self.slots:
            if start >= after and slot == abs_slot:
                return start
        return None


def grid_from_front(front_symbols):
    """SlotGrid from the framer symbols of one segment (objects with abs_slot, sym, start, span)."""
    grid = SlotGrid()
    for fs in front_symbols:
        grid.symbols[(fs.abs_slot, fs.sym)] = (fs.start, fs.start + fs.span)
        if fs.sym == 0:
            grid.slots.append((fs.start, fs.abs_slot))
    grid.slots.sort()
    return grid


def dispatch(pushes, grid, symbol_vectors):
    """Dispatch or LATE for every push, in push order.

    A scenario whose outcome would depend on cycle timing is refused: a push within
    SLOT_MARGIN vectors of a slot start, a push for the slot in progress closer to its
    first DMRS symbol than the verification page allows, or more descriptors in flight
    than the eight-entry table holds.

    symbol_vectors: length of one symbol in vectors, the unit of the cut-off margins (a
    push for the slot in progress must lie one symbol before its first DMRS symbol
    begins, or three symbols after it ends).
    """
    outcomes = []
    free_at = float("-inf")
    if not grid.slots:
        raise ValueError("no slot starts in the waveform")
    first_start = grid.slots[0][0]
    for push in pushes:
        t = float("-inf") if push.vector is None else float(push.vector)
        if push.vector is not None:
            for start, _ in grid.slots:
                if abs(push.vector - start) < SLOT_MARGIN:
                    raise ValueError("push seq %d at vector %d is within %d vectors of a slot start"
                                     % (push.seq, push.vector, SLOT_MARGIN))
        t = max(t, free_at, first_start)
        h = push.desc.abs_slot
        c = grid.slot_at(t)
        at_start = any(start == t for start, _ in grid.slots)
        if at_start and h == c:
            # Decided at the slot start, before any symbol of the slot is written
            outcome = Outcome(push, True, t, "dispatched at its slot start")
        elif slot_after(h, c):
            start = grid.start_of(h, t)
            if start is None:
                raise ValueError("push seq %d waits for slot %d, which does not start in the "
                                 "waveform" % (push.seq, h))
            outcome = Outcome(push, True, start, "dispatched at its slot start")
        elif h != c:
            outcome = Outcome(push, False, t, "slot %d earlier than slot %d in progress" % (h, c))
        else:
            first_dmrs = min(l for l in range(14) if push.desc.dmrs_sym_mask >> l & 1)
            span = grid.symbols.get((c, first_dmrs))
            if span is None:
                raise ValueError("first DMRS symbol of slot %d is not in the waveform" % c)
            if t <= span[0] - symbol_vectors:
                outcome = Outcome(push, True, t, "dispatched before the cut-off")
            elif t >= span[1] + 3 * symbol_vectors:
                outcome = Outcome(push, False, t, "past the cut-off of slot %d" % c)
            else:
                raise ValueError("push seq %d for slot %d at vector %d is too close to its "
                                 "first DMRS symbol" % (push.seq, c, t))
        free_at = outcome.vector
        outcomes.append(outcome)

    # At most eight dispatched descriptors of two neighbouring slots share the table
    counts = {}
    for outcome in outcomes:
        if outcome.dispatched:
            slot = outcome.push.desc.abs_slot
            counts[slot] = counts.get(slot, 0) + 1
    for slot, count in counts.items():
        previous = counts.get((slot - 1) % ABS_SLOT_MOD, 0)
        if count + previous > INFLIGHT_DEPTH:
            raise ValueError("slots %d and %d dispatch %d descriptors, more than the in-flight "
                             "table holds" % ((slot - 1) % ABS_SLOT_MOD, slot, count + previous))
    return outcomes


def descriptor_errors(desc, n_rb):
    """Rules of the interface page's descriptor checks that a descriptor breaks (empty if none)."""
    errors = []
    if not 1 <= desc.layers <= 4:
        errors.append("layers %d" % desc.layers)
    if desc.rb_count < 1 or desc.rb_start + desc.rb_count > n_rb:
        errors.append("RBs %d + %d beyond %d" % (desc.rb_start, desc.rb_count, n_rb))
    if desc.sym_count < 1 or desc.sym_start + desc.sym_count > 14:
        errors.append("symbols %d + %d" % (desc.sym_start, desc.sym_count))
    pdsch = ((1 << desc.sym_count) - 1) << desc.sym_start
    if desc.dmrs_sym_mask == 0 or desc.dmrs_sym_mask & ~pdsch:
        errors.append("DMRS mask %04x outside the PDSCH symbols" % desc.dmrs_sym_mask)
    starts = []
    skip = False
    for sym in range(14):
        if skip:
            skip = False
        elif desc.dmrs_sym_mask >> sym & 1:
            starts.append(sym)
            skip = bool(desc.dmrs_double)
    if len(starts) > 4:
        errors.append("%d occasions" % len(starts))
    if desc.dmrs_double and any(s >= 13 or not desc.dmrs_sym_mask >> (s + 1) & 1 for s in starts):
        errors.append("double-symbol occasion without its second symbol")
    if not 1 <= desc.cdm_no_data <= (2 if desc.dmrs_type == 0 else 3):
        errors.append("cdm_no_data %d" % desc.cdm_no_data)
    used = desc.ports[:max(min(desc.layers, 4), 0)]
    for port in used:
        limit = 8 if desc.dmrs_type == 0 else 12
        group = (port % 4) // 2 if desc.dmrs_type == 0 else (port % 6) // 2
        cover = port >= (4 if desc.dmrs_type == 0 else 6)
        if port >= limit or group >= desc.cdm_no_data or (cover and not desc.dmrs_double):
            errors.append("port %d" % port)
    if len(set(used)) != len(used):
        errors.append("ports repeat")
    if desc.ref_rb + desc.rb_start < 0:
        errors.append("ref_rb + rb_start negative")
    if desc.prg_size not in (0, 1, 2):
        errors.append("prg_size %d reserved" % desc.prg_size)
    return errors


def record_words(desc, seq, status, llr_count=0, re_count=0, fft_sat_count=0, clamp_count=0,
                 sinr_sum=(0, 0, 0, 0), residual_cfo=0, timing_error=0):
    """The sixteen 32-bit words of ``comp_rec_t``."""
    words = [0] * 16
    words[0] = ((desc.tag & 0xFF) | (status & 0xF) << 8 | (desc.layers & 7) << 12
                | (desc.abs_slot & 0x7FFF) << 16)
    words[1] = llr_count & 0xFFFFFFFF
    words[2] = (re_count & 0xFFFF) | (min(fft_sat_count, 0xFFFF) & 0xFFFF) << 16
    words[3] = min(clamp_count, 0xFFFF)
    words[4] = (residual_cfo & 0xFFFF) | (timing_error & 0xFFFF) << 16
    for v in range(4):
        words[5 + v] = min(int(sinr_sum[v]), 0xFFFFFFFF)
    words[9] = seq & 0xFFFF
    return words


def late_record_words(desc, seq):
    return record_words(desc, seq, STATUS_LATE)


def record_line(words, flag="req"):
    return flag + " " + " ".join("%08x" % w for w in words)


def llr_block(tag, abs_slot, llrs, flag="req"):
    """Lines of one slot in ``expect_llr.txt``: the header, then one line per beat."""
    llrs = [int(x) for x in llrs]
    lines = ["slot %x %d %d %s" % (tag & 0xFF, abs_slot, len(llrs), flag)]
    for b in range(0, len(llrs), 16):
        chunk = llrs[b:b + 16]
        word = 0
        for i, value in enumerate(chunk):
            if not -127 <= value <= 127:
                raise ValueError("LLR %d outside -127 to 127" % value)
            word |= (value & 0xFF) << (8 * i)
        lines.append("%032x" % word)
    return lines


LLR_SUM_FACTOR = 0x100000001B3
LLR_SUM_MASK = (1 << 64) - 1


def llr_checksum(llrs):
    """Checksum of one slot's LLRs in stream order: h = h x 0x100000001B3 + (byte + 1) modulo
    2^64 over the bytes of the LLRs, from h = 0."""
    import numpy as np

    values = (np.asarray(llrs, dtype=np.int64) & 0xFF).astype(np.uint64) + np.uint64(1)
    n = values.shape[0]
    if n == 0:
        return 0
    powers = np.full(n, LLR_SUM_FACTOR, dtype=np.uint64)
    powers[0] = 1
    with np.errstate(over="ignore"):
        powers = np.cumprod(powers, dtype=np.uint64)[::-1]
        return int(np.sum(values * powers, dtype=np.uint64))


def llr_sum_block(tag, abs_slot, llrs, flag="req"):
    """The line of one slot in ``expect_llr.txt`` when the slot is compared by checksum."""
    import numpy as np

    llrs = np.asarray(llrs, dtype=np.int64)
    if llrs.size and (llrs.min() < -127 or llrs.max() > 127):
        raise ValueError("LLR outside -127 to 127")
    return ["sum %x %d %d %s %016x" % (tag & 0xFF, abs_slot, len(llrs), flag, llr_checksum(llrs))]


def parse_llr_blocks(lines):
    """(tag, abs_slot, llr_count, flag, beats) of every slot of ``expect_llr.txt`` lines."""
    blocks = []
    index = 0
    lines = [line.split("#", 1)[0].strip() for line in lines]
    lines = [line for line in lines if line]
    while index < len(lines):
        fields = lines[index].split()
        if len(fields) != 5 or fields[0] != "slot":
            raise ValueError("bad slot header: %s" % lines[index])
        count = int(fields[3])
        beats = (count + 15) // 16
        blocks.append((int(fields[1], 16), int(fields[2]), count, fields[4],
                       lines[index + 1:index + 1 + beats]))
        index += 1 + beats
    return blocks
