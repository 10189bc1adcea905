"""Ring halves of the resource-element buffer across renumberings of the slot counter.

The rule is that of the interface page's slot numbering. A slot start that takes a renumbered
value X marks both halves stale, unless both are clean and (X - c) mod 20,480 lies in 1 to
8,191, with c the slot in progress. Any other slot start marks clean the half of the slot that
just ended, which is taken to have run whole (datapath enabled throughout). A descriptor whose
slot falls in a stale half is retired LATE at its slot start.

A half whose state the caller does not know is None. It stays unknown until a start decides
it, and a status asked of an unknown half raises ``ValueError``.
"""

from .common import ABS_SLOT_MOD

SHORT_STEP = 8191


def half_states(starts, halves=(None, None)):
    """State of the half of each slot start, in order.

    starts: [(number, renumbered)] for consecutive slot starts, where ``renumbered`` is True
    when the start takes a value loaded by a renumbering since the start before it. The first
    entry is the slot in progress when the tracking begins, and ``halves`` (even, odd) is the
    state then, True for stale, False for clean.

    Returns [(number, stale)] for every start after the first, ``stale`` being True, False or
    None for the half of that slot just after its start.
    """
    state = list(halves)
    out = []
    previous = starts[0][0]
    for number, renumbered in starts[1:]:
        if renumbered:
            step = (number - previous) % ABS_SLOT_MOD
            short = 1 <= step <= SHORT_STEP
            if not short or True in state:
                state = [True, True]
            elif None in state:
                state = [None, None]
        else:
            state[previous % 2] = False
        out.append((number, state[number % 2]))
        previous = number
    return out


def dispatch_status(stale, number):
    """OK or LATE for a descriptor that reaches the head at the start of its slot."""
    if stale is None:
        raise ValueError("the ring half of slot %d has no defined state here" % number)
    return "LATE" if stale else "OK"
