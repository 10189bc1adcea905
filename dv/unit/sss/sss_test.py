#!/usr/bin/env python3
"""Search sequencer unit test: register window, sequence rules and results from the pages."""

import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from sss_proc_test import Reference, effective_backoff, make_grid  # noqa: E402

SIM_TIMEOUT = 1200
RE_W = 19
RE_FRAC_W = 3
CTRL, THR, STATUS, START, PCI, CFO, PARTS, T_OFF, PSS_AT, FRAME = (
    0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24)
SSS_METRIC, PBCH_METRIC, ACQ_AT, ACQ_METRIC = 0x28, 0x2C, 0x30, 0x34


class CheckError(Exception):
    pass


# REB values carry three fraction bits that the search floors away at its input
class Widener:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    def widen(self, grid):
        low_re = self.rng.integers(0, 1 << RE_FRAC_W, size=grid.shape)
        low_im = self.rng.integers(0, 1 << RE_FRAC_W, size=grid.shape)
        wide_re = grid.real.astype(np.int64) * (1 << RE_FRAC_W) + low_re
        wide_im = grid.imag.astype(np.int64) * (1 << RE_FRAC_W) + low_im
        return wide_re + 1j * wide_im


def narrow(grid):
    return (grid.real.astype(np.int64) >> RE_FRAC_W) + 1j * (grid.imag.astype(np.int64) >> RE_FRAC_W)


def re_word(value):
    mask = (1 << RE_W) - 1
    return (int(value.real) & mask) | ((int(value.imag) & mask) << RE_W)


def ctrl(start, n_id2, bursts, period, lmax4=0, restarts=0):
    return start | (n_id2 << 2) | (bursts << 4) | (period << 8) | (lmax4 << 11) | (restarts << 12)


def status(state, bursts_seen=0, rate_error=0, restarts=0):
    return state | (bursts_seen << 4) | (rate_error << 8) | (restarts << 12)


class Script:
    """Commands for the testbench and the log lines the pages predict."""

    def __init__(self):
        self.commands = []
        self.expected = []

    def cmd(self, text):
        self.commands.append(text)

    def expect(self, text):
        self.expected.append(text)

    def note(self, name):
        self.cmd(f"note {name}")
        self.expect(f"note {name}")

    def write(self, addr, value, refused):
        self.cmd(f"write {addr:x} {value & 0xFFFFFFFF:x}")
        self.expect(f"write {addr:x} {int(refused)}")

    def read(self, addr, value):
        self.cmd(f"read {addr:x}")
        self.expect(f"read {addr:x} {value & 0xFFFFFFFF}")


def found_case(script, rng, fft_code, name="found", pci=3 * 55 + 1, ssb=3, lmax4=0,
               plan=((40, 3), (None, None), (80, -5)), backoff=0, restarted=False):
    fft = 512 << fft_code
    decim = fft // 128
    cp = 9 * decim
    window = effective_backoff(backoff, fft_code)
    period = 150 * fft
    hyp, u = 2, pci % 3
    bursts = len(plan) + 1
    n0 = 2 * fft
    p0 = n0 + 9000
    restarts = int(restarted)
    script.note(name)
    script.cmd(f"backoff {backoff}")
    script.write(THR, 0x0B00, False)
    script.write(CTRL, ctrl(1, 3, bursts, 0, lmax4, restarts), False)
    script.read(STATUS, 1)
    script.write(THR, 0x0900, True)
    script.write(CTRL, ctrl(1, 3, bursts, 0, lmax4, restarts), True)
    script.cmd(f"start {n0}")
    script.cmd(f"tick {n0 + decim}")
    if restarted:
        # Miss every predicted burst of a first acquisition, then acquire in the next round
        other = (u + 1) % 3
        script.cmd(f"det {p0} {other} -1 77")
        script.expect(f"acq {p0} {other} -1")
        for b in range(1, bursts):
            script.cmd(f"tick {p0 + b * period + 272 * decim}")
        script.read(STATUS, status(1, restarts=1))
        n1 = (p0 + (bursts - 1) * period) // fft * fft + 40 * fft
        p0 = n1 + 9000
        n0 = n1
        script.cmd(f"start {n1}")
        script.cmd(f"tick {n1 + decim}")
    script.cmd(f"det {p0} {u} {hyp} 4660")
    script.expect(f"acq {p0} {u} {hyp}")
    reference = Reference()
    results = None
    reference_at = p0
    first = True
    confirmed_count = 1
    for slot, shift in plan:
        predicted = reference_at + period
        if slot is None:
            script.cmd(f"tick {predicted + 271 * decim}")
            script.cmd(f"tick {predicted + 272 * decim}")
            reference_at = predicted
            continue
        confirmed = predicted + shift * decim
        script.cmd(f"span 2 {predicted - cp} {slot}")
        grid = script.widener.widen(make_grid(rng, pci, ssb, 5, 4000, 1500, 3, backoff=window, fft=fft))
        script.cmd(f"burst {slot}")
        for l in range(4):
            for k in range(240):
                script.cmd(" ".join(f"{re_word(grid[l, k, a]):010x}" for a in range(4)))
        results = reference.burst(narrow(grid), u, backoff=window, fft_code=fft_code)
        script.cmd(f"det {confirmed} {u} {hyp} 1")
        script.expect(f"regrid {confirmed + 676 * decim} 7")
        script.expect(f"proc {slot} {int(first)}")
        script.cmd("waitproc")
        first = False
        reference_at = confirmed
        confirmed_count += 1
    n1, hypothesis, s_metric, t_metric, frac, sss_pass, pbch_pass = results
    if (3 * n1 + u, hypothesis, sss_pass, pbch_pass) != (pci, ssb, 1, 1):
        raise CheckError(f"reference found PCI {3 * n1 + u} SSB {hypothesis} checks {sss_pass} "
                         f"{pbch_pass}, "
                         f"sent {pci} {ssb}")
    ssb_found = hypothesis % 4 if lmax4 else hypothesis
    half = hypothesis // 4 if lmax4 else 0
    sym = 8 if ssb_found % 2 else 2
    last_at = reference_at
    final_at = last_at + period - cp
    script.expect(f"regrid {final_at} {sym}")
    script.expect(f"align {final_at} {hyp} {frac}")

    # The search runs until the framer reaches the final restart
    script.read(STATUS, status(2, confirmed_count, restarts=restarts))
    script.read(CTRL, ctrl(1, 3, bursts, 0, lmax4, restarts))
    script.read(PCI, 0)
    script.write(CTRL, ctrl(1, 3, 2, 0), True)
    script.write(FRAME, 100 | (1 << 16), False)
    script.cmd(f"span {sym} {final_at} 9")
    script.expect("done")
    script.expect(f"slot {20 * 100 + 10 + ssb_found // 2 + 1}")
    delta = (1920 * (ssb_found // 2) + (1107 if ssb_found % 2 else 285)) * decim
    t_off = (last_at - n0 - delta) % (150 * fft)
    script.read(STATUS, status(3, confirmed_count, restarts=restarts))
    script.read(START, n0)
    script.read(PCI, (3 * n1 + u) | (ssb_found << 16) | (half << 19) | (u << 20))
    script.read(CFO, 15000 * hyp + frac)
    script.read(PARTS, ((frac & 0xFFFF) << 16) | (hyp & 7))
    script.read(T_OFF, t_off)
    script.read(PSS_AT, last_at)
    script.read(SSS_METRIC, s_metric >> 8)
    script.read(PBCH_METRIC, t_metric)
    script.read(ACQ_AT, p0)
    script.read(ACQ_METRIC, 4660)
    script.read(CTRL, ctrl(0, 3, bursts, 0, lmax4, restarts))

    # Slot counter realigned by SRCH_FRAME, counting the slots since the restart
    script.cmd("slotstart")
    script.cmd("slotstart")
    script.write(FRAME, 1023, False)
    script.expect(f"slot {(20 * 1023 + ssb_found // 2 + 1 + 2) % 20480}")
    script.read(FRAME, 1023)
    return dict(pci=pci, ssb=ssb, cfo=15000 * hyp + frac)


def weak_case(script, rng, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft
    p0 = 5000
    script.note("sss_check")
    script.cmd("backoff 0")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"det {p0} 2 0 9")
    script.expect(f"acq {p0} 2 0")
    script.cmd(f"span 2 {p0 + period - 9 * decim} 50")
    grid = script.widener.widen(make_grid(rng, 3 * 20 + 2, 1, -30, 2000, 0, 0))
    script.cmd("burst 50")
    for l in range(4):
        for k in range(240):
            script.cmd(" ".join(f"{re_word(grid[l, k, a]):010x}" for a in range(4)))
    results = Reference().burst(narrow(grid), 2, backoff=1, fft_code=fft_code)
    if results[5] != 0:
        raise CheckError("the noise burst passes the SSS check in the reference")
    script.cmd(f"det {p0 + period} 2 0 9")
    script.expect(f"regrid {p0 + period + 676 * decim} 7")
    script.expect("proc 50 1")
    script.cmd("waitproc")
    script.expect("done")
    script.read(STATUS, 4 | (2 << 4))
    script.read(PCI, 0)


def pbch_noise_grid(rng, pci, ssb, fft_code):
    """A cell whose PSS and SSS are there but whose PBCH symbols carry only noise."""
    grid = make_grid(rng, pci, ssb, 10, 3000, 0, 0, backoff=effective_backoff(0, fft_code),
                     fft=512 << fft_code)
    noise = rng.normal(size=grid.shape) + 1j * rng.normal(size=grid.shape)
    noise = np.round(noise * 3000 / np.sqrt(2))
    pbch = np.zeros(grid.shape[:2], dtype=bool)
    pbch[1, :] = True
    pbch[3, :] = True
    pbch[2, :48] = True
    pbch[2, 192:] = True
    grid[pbch] = noise[pbch]
    return grid


def send_burst(script, slot, grid):
    script.cmd(f"burst {slot}")
    for l in range(4):
        for k in range(240):
            script.cmd(" ".join(f"{word(grid[l, k, a]):08x}" for a in range(4)))


def restart_cases(script, rng, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft
    cp = 9 * decim
    window = effective_backoff(0, fft_code)
    span = 8 * decim
    script.cmd("backoff 0")

    # A cell that passes the SSS share and fails the PBCH share ends without a cell
    script.note("pbch_check")
    grid = pbch_noise_grid(rng, 3 * 70 + 1, 2, fft_code)
    results = Reference().burst(grid, 1, backoff=window, fft_code=fft_code)
    if (results[0], results[5], results[6]) != (70, 1, 0):
        raise CheckError(f"the PBCH noise burst gives N_ID(1) {results[0]} and checks "
                         f"{results[5]} {results[6]} in the reference")
    p0 = 6000
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"det {p0} 1 0 9")
    script.expect(f"acq {p0} 1 0")
    script.cmd(f"span 2 {p0 + period - cp} 30")
    send_burst(script, 30, grid)
    script.cmd(f"det {p0 + period} 1 0 9")
    script.expect(f"regrid {p0 + period + 676 * decim} 7")
    script.expect("proc 30 1")
    script.cmd("waitproc")
    script.expect("done")
    script.read(STATUS, status(4, 2))
    script.read(PCI, 0)

    # The failed round returns to acquisition with its burst excluded, and the last round ends
    script.note("restart")
    n0 = 2 * fft
    p0 = n0 + 5000
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=1), False)
    script.read(CTRL, ctrl(1, 3, 2, 0, restarts=1))
    script.cmd(f"start {n0}")
    script.cmd(f"det {p0} 1 0 9")
    script.expect(f"acq {p0} 1 0")
    script.cmd(f"span 2 {p0 + period - cp} 40")
    grid = pbch_noise_grid(rng, 3 * 90 + 1, 5, fft_code)
    results = Reference().burst(grid, 1, backoff=window, fft_code=fft_code)
    if (results[5], results[6]) != (1, 0):
        raise CheckError(f"the PBCH noise burst gives checks {results[5]} {results[6]}")
    send_burst(script, 40, grid)
    rejected = p0 + period + 2 * decim
    script.cmd(f"det {rejected} 1 0 9")
    script.expect(f"regrid {rejected + 676 * decim} 7")
    script.expect("proc 40 1")
    script.cmd("open 1")
    script.cmd("waitproc")
    script.read(STATUS, status(1, restarts=1))
    script.cmd("checkrun")
    script.expect("run 0")
    script.cmd("open 0")
    script.cmd("checkrun")
    script.expect("run 1")
    n1 = (rejected // fft + 40) * fft
    script.cmd(f"start {n1}")
    script.read(START, n1)

    # The upper edge of the window around the next image is excluded, one vector later is not
    script.cmd(f"tick {rejected + period // 2}")
    script.cmd("open 1")
    script.cmd(f"det {rejected + period + span} 1 0 9")
    script.cmd("checkrun")
    script.expect("run 0")
    script.read(STATUS, status(1, restarts=1))
    script.cmd("open 0")
    script.cmd("checkrun")
    script.expect("run 1")
    script.cmd(f"start {n1 + 100 * fft}")
    acquired = rejected + period + span + 1
    script.cmd(f"det {acquired} 1 0 7")
    script.expect(f"acq {acquired} 1 0")
    script.read(STATUS, status(2, 1, restarts=1))
    script.read(ACQ_AT, acquired)
    script.read(ACQ_METRIC, 7)

    # A miss of the only predicted burst fails the last round
    script.cmd(f"tick {acquired + period + 271 * decim}")
    script.read(STATUS, status(2, 1, restarts=1))
    script.cmd(f"tick {acquired + period + 272 * decim}")
    script.expect("done")
    script.read(STATUS, status(4, 1, restarts=1))
    script.read(PCI, 0)

    # A round with every burst missed is rejected at once, and the acquisition deadline of the
    # next round counts from its first start vector, not from a restart after an exclusion
    script.note("restart_deadline")
    p0 = n0 + 9000
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=1), False)
    script.cmd(f"start {n0}")
    script.cmd(f"det {p0} 0 0 9")
    script.expect(f"acq {p0} 0 0")
    rejected = p0 + period
    script.cmd(f"tick {rejected + 272 * decim}")
    script.read(STATUS, status(1, restarts=1))
    n1 = (rejected // fft + 40) * fft
    script.cmd(f"start {n1}")
    script.cmd(f"tick {rejected + period // 2}")
    script.cmd(f"det {rejected + period - span} 0 0 9")
    script.read(STATUS, status(1, restarts=1))
    script.cmd(f"start {n1 + 50 * fft}")
    script.cmd(f"tick {n1 + 2 * period - decim}")
    script.read(STATUS, status(1, restarts=1))
    script.cmd(f"tick {n1 + 2 * period}")
    script.expect("done")
    script.read(STATUS, status(4, restarts=1))


def ticks(script, first, stop, step):
    for at in range(first, stop, step):
        script.cmd(f"tick {at}")


def exclusion_strike_case(script, fft_code, name, plan):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft
    step = period // 4

    # Each round: an excluded detection or none, then the detection it takes, as offsets in
    # decimated samples from the round's start vector
    script.note(name)
    n0 = 2 * fft
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=len(plan)), False)
    starts = [n0 + 4 * i * period for i in range(len(plan))]
    plan = [(None if e is None else e * decim, t * decim) for e, t in plan]
    for k, (excluded, taken) in enumerate(plan):
        start = starts[k]
        script.cmd(f"start {start}")
        at = start
        if excluded is not None:
            ticks(script, start, start + excluded - 300 * decim, step)
            script.cmd(f"det {start + excluded} 0 0 9")
            script.cmd("wait 3")
            script.read(STATUS, status(1, restarts=k))
            script.cmd(f"start {start + 32 * fft}")
            at = start + excluded + 300 * decim
        q = start + taken
        ticks(script, at, q - 300 * decim, step)
        script.cmd(f"det {q} 0 0 9")
        script.expect(f"acq {q} 0 0")
        if k == len(plan) - 1:
            script.read(STATUS, status(2, 1, restarts=k))
            script.cmd("clear")
            break
        miss = q + period + 272 * decim
        ticks(script, q + 300 * decim, miss, step)
        script.cmd(f"tick {miss}")
        script.read(STATUS, status(1, restarts=k + 1))
        ticks(script, miss + step, starts[k + 1], step)


def miss_cases(script, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft

    script.note("acquisition_timeout")
    script.write(CTRL, ctrl(1, 0, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"tick {2 * period - decim}")
    script.read(STATUS, 1)
    script.cmd(f"tick {2 * period}")
    script.expect("done")
    script.read(STATUS, 4)
    script.read(PCI, 0)

    script.note("confirm_timeout")
    p0 = 7000
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"det {p0} 0 -1 9")
    script.expect(f"acq {p0} 0 -1")
    script.cmd(f"span 2 {p0 + period - 9 * decim} 12")
    script.cmd(f"det {p0 + period} 2 0 9")
    script.cmd(f"det {p0 + period + 9 * decim} 0 0 9")
    script.cmd(f"tick {p0 + period + 271 * decim}")
    script.read(STATUS, 2 | (1 << 4))
    script.cmd(f"tick {p0 + period + 272 * decim}")
    script.expect("done")
    script.read(STATUS, 4 | (1 << 4))

    script.note("missing_span")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"det {p0} 1 0 9")
    script.expect(f"acq {p0} 1 0")
    script.cmd(f"span 2 {p0 + period - 9 * decim + 1} 12")
    script.cmd(f"det {p0 + period - 8 * decim} 1 0 9")
    script.expect(f"regrid {p0 + period - 8 * decim + 676 * decim} 7")
    script.expect("done")
    script.read(STATUS, 4 | (2 << 4))

    script.note("symbols_late")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"det {p0} 0 1 9")
    script.expect(f"acq {p0} 0 1")
    script.cmd(f"span 2 {p0 + period - 9 * decim} 44")
    script.cmd(f"det {p0 + period} 0 0 9")
    script.expect(f"regrid {p0 + period + 676 * decim} 7")
    script.expect("proc 44 1")
    script.cmd(f"tick {p0 + period + 2047 * decim}")
    script.read(STATUS, 2 | (2 << 4))
    script.cmd(f"tick {p0 + period + 2048 * decim}")
    script.expect("done")
    script.read(STATUS, 4 | (2 << 4))

    script.note("rate_error")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd("rate")
    script.expect("done")
    script.read(STATUS, 4 | (1 << 8))

    script.note("abort")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"det {p0} 1 1 9")
    script.expect(f"acq {p0} 1 1")
    script.cmd("clear")
    script.read(STATUS, 5 | (1 << 4))
    script.read(ACQ_AT, p0)
    script.read(PCI, 0)

    script.note("refusals")
    script.cmd("idle 0")
    script.write(CTRL, ctrl(1, 3, 2, 0), True)
    script.write(CTRL, ctrl(0, 2, 7, 1), False)
    script.read(CTRL, ctrl(0, 2, 7, 1))
    script.cmd("idle 1")
    script.write(CTRL, ctrl(0, 3, 1, 0), True)
    script.write(CTRL, ctrl(0, 3, 2, 6), True)
    script.write(STATUS, 0, True)
    script.write(0x38, 0, True)
    script.read(STATUS, 5 | (1 << 4))


def half_cases(script, fft_code):
    fft = 512 << fft_code
    period = 150 * fft

    # The detector starts only once the NCO load of the tracking unit has reached its vector
    script.note("start_wait")
    script.cmd("open 1")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("checkrun")
    script.expect("run 0")
    script.cmd("wait 5")
    script.cmd("checkrun")
    script.expect("run 0")
    script.read(STATUS, 1)
    script.write(CTRL, ctrl(1, 3, 2, 0), True)
    script.cmd("open 0")
    script.cmd("checkrun")
    script.expect("run 1")
    script.cmd("rate")
    script.expect("done")
    script.read(STATUS, 4 | (1 << 8))
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("checkrun")
    script.expect("run 1")
    script.cmd("rate")
    script.cmd("wait 3")
    script.expect("done")

    # With HALF a search without a cell ends at the first slot start from the unshift vector on
    script.note("half_not_found")
    script.cmd("half 1")
    script.write(CTRL, ctrl(1, 0, 2, 0), False)
    script.cmd("start 0")
    script.cmd(f"tick {2 * period}")
    script.cmd("wait 3")
    script.expect("unshift")
    script.cmd("checkrun")
    script.expect("run 0")
    script.read(STATUS, 1)
    e = 2 * period + 3 * fft
    script.cmd(f"span 0 {e + 7} 30")
    script.cmd(f"unshifted {e}")
    script.cmd(f"span 0 {e - 5} 30")
    script.cmd(f"span 3 {e + 11} 30")
    script.read(STATUS, 1)
    script.write(CTRL, ctrl(1, 0, 2, 0), True)
    script.cmd(f"span 0 {e + 600} 31")
    script.expect("done")
    script.read(STATUS, 4)
    script.read(PCI, 0)

    script.note("half_rate_error")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd("rate")
    script.expect("unshift")
    script.read(STATUS, 1 | (1 << 8))
    script.cmd(f"unshifted {4 * fft}")
    script.cmd(f"span 0 {4 * fft} 3")
    script.expect("done")
    script.read(STATUS, 4 | (1 << 8))

    # With HALF a return keeps the shift, and only the end of the last round takes it out
    script.note("half_restart")
    decim = fft // 128
    n0 = 2 * fft
    p0 = n0 + 4000
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=1), False)
    script.cmd(f"start {n0}")
    script.cmd(f"det {p0} 2 1 9")
    script.expect(f"acq {p0} 2 1")
    script.cmd(f"tick {p0 + period + 272 * decim}")
    script.cmd("wait 3")
    script.read(STATUS, status(1, restarts=1))
    script.cmd("checkrun")
    script.expect("run 1")
    n1 = (p0 + period) // fft * fft + 40 * fft
    p1 = n1 + 4000
    script.cmd(f"start {n1}")
    script.cmd(f"det {p1} 0 -2 9")
    script.expect(f"acq {p1} 0 -2")
    script.cmd(f"tick {p1 + period + 272 * decim}")
    script.expect("unshift")
    script.read(STATUS, status(2, 1, restarts=1))
    e = p1 + period + 300 * decim
    script.cmd(f"unshifted {e}")
    script.cmd(f"span 0 {e} 3")
    script.expect("done")
    script.read(STATUS, status(4, 1, restarts=1))
    script.cmd("half 0")


def run(args):
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.work, exist_ok=True)
    stim = os.path.join(args.work, "stim.txt")
    out = os.path.join(args.work, "out.txt")
    script = Script()
    script.widener = Widener(args.seed + 1)
    script.cmd("carrier 0 24 300")
    print("building the script")
    script.read(CTRL, 0x0000424C)
    # Half the cyclic prefix, and a register value above the whole prefix
    truth = found_case(script, rng, 0, backoff=18)
    found_case(script, rng, 0, name="found_lmax4", pci=3 * 200 + 2, ssb=6, lmax4=1,
               plan=((60, 1),), backoff=300)
    found_case(script, rng, 0, name="found_after_restart", pci=3 * 120 + 2, ssb=1,
               plan=((70, 2),), backoff=18, restarted=True)
    weak_case(script, rng, 0)
    restart_cases(script, rng, 0)
    # A first strike excludes the next round only, a second one for good
    exclusion_strike_case(script, 0, "exclusion_strikes",
                          [(None, 3000), (3000, 7000), (None, 3000), (3000, 7000)])
    # A second strike renews its entry, so a fifth timing replaces the entry written before it
    exclusion_strike_case(script, 0, "exclusion_oldest",
                          [(None, 3000), (3000, 7000), (None, 3000), (3000, 10000),
                           (3000, 13000), (3000, 16000), (3000, 5000)])
    miss_cases(script, 0)
    half_cases(script, 0)
    with open(stim, "w") as handle:
        handle.write("\n".join(script.commands) + "\n")
    print(f"running {args.sim}")
    result = subprocess.run([args.sim, f"+stim={stim}", f"+out={out}"] + args.plusargs,
                            timeout=SIM_TIMEOUT, capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    if result.returncode != 0:
        sys.stdout.write(result.stderr)
        raise CheckError(f"simulator exit code {result.returncode}")
    with open(out) as handle:
        got = [line.strip() for line in handle if line.strip()]
    failures = 0
    for index in range(max(len(got), len(script.expected))):
        g = got[index] if index < len(got) else "(nothing)"
        e = script.expected[index] if index < len(script.expected) else "(nothing)"
        if g != e:
            print(f"FAIL line {index}: got '{g}', expected '{e}'")
            failures += 1
            if failures > 10:
                break
    if not failures:
        print(f"{len(got)} log lines match, found PCI {truth['pci']} SSB {truth['ssb']} "
              f"CFO {truth['cfo']} Hz")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default=os.environ.get("PXO_TEST", "sss_unit"))
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    try:
        failures = run(args)
    except CheckError as error:
        print(f"FAIL {error}")
        return 1
    if failures:
        print(f"FAIL {args.name}: {failures} log lines differ")
        return 1
    print(f"PASS {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
