#!/usr/bin/env python3
"""Search sequencer unit test: register window, sequence rules and results from the pages."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import unit_run  # noqa: E402
from unit_run import CheckError  # noqa: E402
from sss_proc_test import Reference, effective_backoff, make_grid  # noqa: E402

SIM_TIMEOUT = 1200
RE_W = 19
RE_FRAC_W = 3
CTRL, THR, STATUS, START, PCI, CFO, PARTS, T_OFF, PSS_AT, FRAME = (
    0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24)
SSS_METRIC, PBCH_METRIC, ACQ_AT, ACQ_METRIC = 0x28, 0x2C, 0x30, 0x34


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


MASK32 = 0xFFFFFFFF
LEVEL = 1 << 30


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class Exclusion:
    """The exclusion list as the Exclusion section of the pxo_sss page reads."""

    ENTRIES = 4

    def __init__(self, fft):
        self.decim = fft // 128
        self.period = 150 * fft
        self.clear()

    def clear(self):
        self.entries = [None] * self.ENTRIES
        self.writes = 0

    def tick(self, at):
        for entry in self.entries:
            if entry is not None and signed32(at - entry["w"]) >= self.period // 2 + 8 * self.decim:
                entry["w"] = (entry["w"] + self.period) & MASK32

    def matches(self, entry, x, u):
        offset = (x - entry["x"]) % self.period
        span = 8 * self.decim
        return entry["u"] == u and (offset <= span or offset >= self.period - span)

    def reject(self, x, u, round_index):
        hits = [i for i, e in enumerate(self.entries) if e is not None and self.matches(e, x, u)]
        if hits:
            index = hits[0]
            strikes, first_round = 2, self.entries[index]["round"]
        else:
            free = [i for i, e in enumerate(self.entries) if e is None]
            first = [i for i, e in enumerate(self.entries) if e is not None and e["s"] == 1]
            if free:
                index = free[0]
            elif first:
                index = min(first, key=lambda i: self.entries[i]["written"])
            else:
                index = min(range(self.ENTRIES), key=lambda i: self.entries[i]["written"])
            strikes, first_round = 1, round_index
        self.writes += 1
        self.entries[index] = dict(x=x & MASK32, u=u, s=strikes, round=first_round,
                                   w=(x - 8 * self.decim) & MASK32, written=self.writes)

    def applying(self, round_index):
        return [(i, e["u"], e["w"]) for i, e in enumerate(self.entries)
                if e is not None and (e["s"] == 2 or e["round"] + 1 == round_index)]


class Script:
    """Commands for the testbench and the log lines the pages predict."""

    def __init__(self, fft):
        self.commands = []
        self.expected = []
        self.fft = fft
        self.decim = fft // 128
        self.period = 150 * fft
        self.exclusion = Exclusion(fft)
        self.round = 0
        self.restart = None
        self.held = None
        self.held_final = None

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
        if addr == CTRL and value & 1 and not refused:
            self.exclusion.clear()
            self.round = 0
            self.restart = None
            self.held = None
            self.held_final = None

    def read(self, addr, value):
        self.cmd(f"read {addr:x}")
        self.expect(f"read {addr:x} {value & 0xFFFFFFFF}")

    def pass_tick(self, at):
        """A tick past the last grid restart of the search releases a held request."""
        self.exclusion.tick(at)
        if self.restart is None or signed32(at - self.restart) <= 0:
            return
        self.restart = None
        if self.held is not None:
            self.expect(f"regrid {self.held & MASK32} 7")
            self.restart, self.held = self.held, None
        elif self.held_final is not None:
            for line in self.held_final[1]:
                self.expect(line)
            self.restart, self.held_final = self.held_final[0], None

    def tick(self, at):
        self.cmd(f"tick {at & MASK32}")
        self.pass_tick(at)

    def det(self, at, u, hyp, metric=9 << 11, level=LEVEL):
        self.cmd(f"det {at & MASK32} {u} {hyp} {metric:x} {level:x}")
        self.pass_tick(at + 258 * self.decim)

    def confirm(self, at, u, hyp):
        """A confirming detection, whose grid restart waits while another one is open."""
        self.det(at, u, hyp)
        target = at + 676 * self.decim
        if self.restart is not None:
            self.held = target
        else:
            self.expect(f"regrid {target & MASK32} 7")
            self.restart = target

    def final(self, at, lines):
        if self.restart is not None or self.held is not None:
            self.held_final = (at, lines)
        else:
            for line in lines:
                self.expect(line)
            self.restart = at

    def drop_held(self):
        self.held = None
        self.held_final = None

    def reject(self, x, u):
        """A failed round with k < R: the list takes (x, u) and the next round begins."""
        self.exclusion.reject(x, u, self.round)
        self.round += 1
        self.drop_held()

    def empty_return(self):
        self.round += 1

    def check_exclusion(self):
        self.cmd("checkexcl")
        for index, u, w in self.exclusion.applying(self.round):
            self.expect(f"excl {index} {u} {w}")
        self.expect("excl end")

    def acquire(self, start, detections, closing_det=False, later_ticks=()):
        """Send a window's detections (at, u, hyp, metric, level) and its closing tick.

        The window closes at the first tick at or after start + T + 383D, and holds the
        detections whose tick comes before it. The best has the largest M / W, the earlier one
        winning a tie. With closing_det the last detection comes with the closing tick.
        Returns p^ and the accepted detection, or None for an empty window.
        """
        close = start + self.period + 383 * self.decim
        best = None
        for index, (at, u, hyp, metric, level) in enumerate(detections):
            # Space the detections as the detector does, at least 127 samples of 96 cycles
            if index:
                self.cmd("wait 100")
            self.det(at, u, hyp, metric, level)
            tick_at = at + 258 * self.decim
            if closing_det and index == len(detections) - 1:
                if signed32(tick_at - close) < 0:
                    raise CheckError("the closing detection comes before the closing tick")
                close = tick_at
                continue
            if signed32(tick_at - close) >= 0:
                raise CheckError("a window detection comes after the closing tick")
            if best is None or metric * best[4] > best[3] * level:
                best = (at, u, hyp, metric, level)
        if not closing_det:
            self.tick(close)
        for at in later_ticks:
            self.tick(at)
        # Let a compare that the closing tick met finish
        self.cmd("wait 60")
        if best is None:
            return None, None
        p_hat = best[0] + self.period
        if signed32(p_hat - close) < 0:
            p_hat = best[0] + 2 * self.period
        self.expect(f"acq {p_hat & MASK32} {best[1]} {best[2]}")
        self.expect(f"accept {best[1]}")
        self.restart = p_hat + 539 * self.decim
        return p_hat, best


def send_grid(script, slot, grid):
    script.cmd(f"burst {slot}")
    for l in range(4):
        for k in range(240):
            script.cmd(" ".join(f"{re_word(grid[l, k, a]):010x}" for a in range(4)))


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
    script.cmd(f"backoff {window}")
    script.write(THR, 0x0B00, False)
    script.write(CTRL, ctrl(1, 3, bursts, 0, lmax4, restarts), False)
    script.read(STATUS, 1)
    script.write(THR, 0x0900, True)
    script.write(CTRL, ctrl(1, 3, bursts, 0, lmax4, restarts), True)
    script.cmd(f"start {n0}")
    script.tick(n0 + decim)
    if restarted:
        # Miss every burst of a first acquisition, then acquire in the next round
        other = (u + 1) % 3
        p_hat, _ = script.acquire(n0, [(p0, other, -1, 77 << 11, LEVEL)])
        for b in range(bursts):
            script.tick(p_hat + b * period + 272 * decim)
        script.reject(p_hat + (bursts - 1) * period, other)
        script.read(STATUS, status(1, restarts=1))
        n1 = (p_hat + (bursts - 1) * period) // fft * fft + 40 * fft
        p0 = n1 + 9000
        n0 = n1
        script.cmd(f"start {n1}")
        script.tick(n1 + decim)
    p_hat, _ = script.acquire(n0, [(p0, u, hyp, 4660 << 11, LEVEL)])

    # Burst 0 is confirmed and restarts the grid, but is never processed. Its restart waits
    # for the first tick past the acquisition restart.
    script.confirm(p_hat, u, hyp)
    script.tick(p_hat + 539 * decim)
    script.tick(p_hat + 540 * decim)
    reference = Reference()
    results = None
    reference_at = p_hat
    first = True
    confirmed_count = 1
    for slot, shift in plan:
        predicted = reference_at + period
        if slot is None:
            script.tick(predicted + 271 * decim)
            script.tick(predicted + 272 * decim)
            reference_at = predicted
            continue
        confirmed = predicted + shift * decim
        if slot == "drop":
            # Confirmed without the span of its PSS symbol, so the burst is dropped
            script.confirm(confirmed, u, hyp)
            script.cmd("wait 200")
            reference_at = confirmed
            confirmed_count += 1
            continue
        script.cmd(f"span 2 {predicted - cp} {slot}")
        grid = script.widener.widen(make_grid(rng, pci, ssb, 5, 4000, 1500, 3, backoff=window, fft=fft))
        send_grid(script, slot, grid)
        results = reference.burst(narrow(grid), u, backoff=window, fft_code=fft_code)
        script.confirm(confirmed, u, hyp)
        script.expect(f"proc {slot} {int(first)}")
        script.cmd("waitproc")
        first = False
        reference_at = confirmed
        confirmed_count += 1
    n1, hypothesis, s_metric, t_metric, frac, sss_pass, pbch_pass = results
    if (3 * n1 + u, hypothesis, sss_pass, pbch_pass) != (pci, ssb, 1, 1):
        raise CheckError(f"reference found PCI {3 * n1 + u} SSB {hypothesis} checks {sss_pass} "
                         f"{pbch_pass}, sent {pci} {ssb}")
    ssb_found = hypothesis % 4 if lmax4 else hypothesis
    half = hypothesis // 4 if lmax4 else 0
    sym = 8 if ssb_found % 2 else 2
    last_at = reference_at
    final_at = last_at + period - cp
    script.final(final_at, [f"regrid {final_at} {sym}", f"align {final_at} {hyp} {frac}"])
    if script.restart is not None:
        # The final restart waits for a tick past the restart of the last burst
        script.read(STATUS, status(2, confirmed_count, restarts=restarts))
        script.tick(script.restart)
        script.tick(script.restart + decim)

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


def confirm_burst0(script, p_hat, u, hyp=0):
    script.confirm(p_hat, u, hyp)
    script.tick(p_hat + 539 * script.decim)
    script.tick(p_hat + 540 * script.decim)


def weak_case(script, rng, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft
    p0 = 5000
    script.note("sss_check")
    script.cmd(f"backoff {effective_backoff(0, fft_code)}")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    p_hat, _ = script.acquire(0, [(p0, 2, 0, 9 << 11, LEVEL)])
    confirm_burst0(script, p_hat, 2)
    script.cmd(f"span 2 {p_hat + period - 9 * decim} 50")
    grid = script.widener.widen(make_grid(rng, 3 * 20 + 2, 1, -30, 2000, 0, 0))
    send_grid(script, 50, grid)
    results = Reference().burst(narrow(grid), 2, backoff=1, fft_code=fft_code)
    if results[5] != 0:
        raise CheckError("the noise burst passes the SSS check in the reference")
    script.confirm(p_hat + period, 2, 0)
    script.expect("proc 50 1")
    script.cmd("waitproc")
    script.expect("done")
    script.read(STATUS, status(4, 2))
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


def restart_cases(script, rng, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft
    cp = 9 * decim
    window = effective_backoff(0, fft_code)
    script.cmd(f"backoff {window}")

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
    p_hat, _ = script.acquire(0, [(p0, 1, 0, 9 << 11, LEVEL)])
    confirm_burst0(script, p_hat, 1)
    script.cmd(f"span 2 {p_hat + period - cp} 30")
    send_grid(script, 30, script.widener.widen(grid))
    script.confirm(p_hat + period, 1, 0)
    script.expect("proc 30 1")
    script.cmd("waitproc")
    script.expect("done")
    script.read(STATUS, status(4, 2))
    script.read(PCI, 0)

    # A failed round writes the list, and the detector sees the window of the rejected burst,
    # moved on by T once a tick is half a period past it
    script.note("reject_list")
    n0 = 2 * fft
    p0 = n0 + 5000
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=1), False)
    script.read(CTRL, ctrl(1, 3, 2, 0, restarts=1))
    script.cmd(f"start {n0}")
    p_hat, _ = script.acquire(n0, [(p0, 1, 0, 9 << 11, LEVEL)])
    script.check_exclusion()
    confirm_burst0(script, p_hat, 1)
    script.cmd(f"span 2 {p_hat + period - cp} 40")
    grid = pbch_noise_grid(rng, 3 * 90 + 1, 5, fft_code)
    results = Reference().burst(grid, 1, backoff=window, fft_code=fft_code)
    if (results[5], results[6]) != (1, 0):
        raise CheckError(f"the PBCH noise burst gives checks {results[5]} {results[6]}")
    send_grid(script, 40, script.widener.widen(grid))
    rejected = p_hat + period + 2 * decim
    script.confirm(rejected, 1, 0)
    script.expect("proc 40 1")
    script.cmd("open 1")
    script.cmd("waitproc")
    script.reject(rejected, 1)
    script.read(STATUS, status(1, restarts=1))
    script.cmd("checkrun")
    script.expect("run 0")
    script.cmd("open 0")
    script.cmd("checkrun")
    script.expect("run 1")
    script.check_exclusion()
    n1 = (rejected // fft + 40) * fft
    script.cmd(f"start {n1}")
    script.read(START, n1)
    script.tick(rejected + period // 2 - 1)
    script.check_exclusion()
    script.tick(rejected + period // 2)
    script.check_exclusion()

    # The window holds a detection next to the excluded one, the only predicted bursts are
    # missed, and the last round ends without a cell
    acquired = rejected + period + 8 * decim + 1
    p_hat, _ = script.acquire(n1, [(acquired, 1, 0, 7 << 11, LEVEL)])
    script.check_exclusion()
    script.read(STATUS, status(2, 0, restarts=1))
    script.read(ACQ_AT, acquired)
    script.read(ACQ_METRIC, 7)
    script.tick(p_hat + 272 * decim)
    script.tick(p_hat + period + 271 * decim)
    script.read(STATUS, status(2, 0, restarts=1))
    script.tick(p_hat + period + 272 * decim)
    script.expect("done")
    script.read(STATUS, status(4, 0, restarts=1))
    script.read(PCI, 0)
    script.cmd("checkexcl")
    script.expect("excl end")


def window_cases(script, rng, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft
    n0 = 2 * fft

    def window(name, detections, closing_det=False, later_ticks=()):
        script.note(name)
        script.write(CTRL, ctrl(1, 3, 2, 0), False)
        script.cmd(f"start {n0}")
        p_hat, best = script.acquire(n0, detections, closing_det, later_ticks)
        script.read(STATUS, status(2))
        script.read(ACQ_AT, best[0])
        script.read(ACQ_METRIC, best[3] >> 11)
        script.cmd("clear")
        return p_hat, best

    # A weaker first detection gives way to a stronger one, and a tie keeps the earlier
    _, best = window("window_strongest", [
        (n0 + 1000 * decim, 0, 1, 1000 << 11, LEVEL),
        (n0 + 3000 * decim, 2, -1, 3000 << 11, LEVEL),
        (n0 + 5000 * decim, 1, 0, 6000 << 11, 2 * LEVEL),
        (n0 + 7000 * decim, 0, 2, 2000 << 11, LEVEL)])
    if best[0] != n0 + 3000 * decim:
        raise CheckError("the reading of the window does not keep the earlier of a tie")

    # Cross products one apart at the full widths
    m_b, w_b = (1 << 42) + 123457, (1 << 41) + 777
    m_c = pow(w_b, -1, m_b)
    w_c = (m_c * w_b - 1) // m_b
    if m_c * w_b - m_b * w_c != 1:
        raise CheckError("no pair one apart")
    window("window_wide_greater", [
        (n0 + 2000 * decim, 1, 0, m_b, w_b),
        (n0 + 4000 * decim, 2, 1, m_c, w_c)])
    window("window_wide_less", [
        (n0 + 2000 * decim, 2, 1, m_c, w_c),
        (n0 + 4000 * decim, 1, 0, m_b, w_b),
        (n0 + 6000 * decim, 0, 0, m_c * 2 - 1, w_c * 2)])

    # Random wide metrics and levels
    for index in range(6):
        count = int(rng.integers(2, 6))
        detections = []
        at = n0 + 130 * decim + int(rng.integers(0, 2000))
        for _ in range(count):
            metric = int(rng.integers(1 << 20, 1 << 43))
            level = int(rng.integers(1 << 10, 1 << 42))
            detections.append((at, int(rng.integers(0, 3)), int(rng.integers(-2, 3)), metric, level))
            at += (127 + int(rng.integers(0, 3000))) * decim
            if at + 258 * decim >= n0 + period + 383 * decim:
                break
        window(f"window_random_{index}", detections)

    # The first image not yet received, on both sides of the closing tick
    window("window_image_two", [(n0 + 382 * decim, 0, 0, 9 << 11, LEVEL)])
    window("window_image_one", [(n0 + 383 * decim, 0, 0, 9 << 11, LEVEL)])

    # The last detection before the closing tick is in the window, and the closing tick's is
    # not. The closing tick follows the stronger detection while its compare runs.
    last = n0 + period + 124 * decim
    window("window_last_in", [(n0 + 1000 * decim, 1, 0, 50 << 11, LEVEL),
                              (last, 2, 1, 90 << 11, LEVEL)])
    window("window_closing_out", [(n0 + 1000 * decim, 1, 0, 50 << 11, LEVEL),
                                  (last + decim, 2, 1, 90 << 11, LEVEL)], closing_det=True)

    # Two ticks meet a running compare, and the first one is the closing tick that p^ uses
    close = n0 + period + 383 * decim
    p_hat, _ = window("window_pending_close", [(n0 + 200 * decim, 1, 0, 50 << 11, LEVEL),
                                               (n0 + 383 * decim, 2, 1, 90 << 11, LEVEL)],
                      later_ticks=(close + decim,))
    if p_hat != n0 + 383 * decim + period:
        raise CheckError("the reading of the window takes p^ from the wrong tick")


def empty_cases(script, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft

    # An empty window returns to acquisition with the list unchanged, and the last one ends
    script.note("empty_window")
    n0 = 2 * fft
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=1), False)
    script.cmd(f"start {n0}")
    script.tick(n0 + 300 * decim)
    script.tick(n0 + period + 382 * decim)
    script.read(STATUS, status(1))
    script.cmd("open 1")
    script.tick(n0 + period + 383 * decim)
    script.empty_return()
    script.read(STATUS, status(1, restarts=1))
    script.cmd("checkrun")
    script.expect("run 0")
    script.cmd("open 0")
    script.cmd("checkrun")
    script.expect("run 1")
    script.check_exclusion()
    n1 = n0 + period + 400 * decim
    script.cmd(f"start {n1}")
    script.read(START, n1)
    script.tick(n1 + period + 383 * decim)
    script.expect("done")
    script.read(STATUS, status(4, restarts=1))
    script.read(ACQ_AT, 0)
    script.read(START, n1)

    # The round ends when burst B - 1 is missed, not before
    script.note("last_burst")
    p0 = n0 + 9000
    script.write(CTRL, ctrl(1, 3, 3, 0, restarts=1), False)
    script.cmd(f"start {n0}")
    p_hat, _ = script.acquire(n0, [(p0, 2, 0, 9 << 11, LEVEL)])
    script.tick(p_hat + 272 * decim)
    script.read(STATUS, status(2))
    script.tick(p_hat + period + 272 * decim)
    script.read(STATUS, status(2))
    script.tick(p_hat + 2 * period + 271 * decim)
    script.read(STATUS, status(2))
    script.tick(p_hat + 2 * period + 272 * decim)
    script.reject(p_hat + 2 * period, 2)
    script.read(STATUS, status(1, restarts=1))
    script.check_exclusion()
    n1 = (p_hat + 2 * period) // fft * fft + 40 * fft
    script.cmd(f"start {n1}")
    script.read(START, n1)
    script.tick(n1 + period + 383 * decim)
    script.expect("done")
    script.read(STATUS, status(4, restarts=1))
    script.read(ACQ_AT, p0)


def exclusion_case(script, fft_code, name, offsets):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft
    step = period // 4

    # Each round accepts one timing, misses both bursts and is rejected. A timing is an offset
    # in decimated samples from the round's start vector, or (j, shift), an image of the
    # rejection of round j moved by shift decimated samples.
    script.note(name)
    n0 = 2 * fft
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=len(offsets)), False)
    start = n0
    rejected = []
    for k, offset in enumerate(offsets):
        script.cmd(f"start {start}")
        script.tick(start + decim)
        script.check_exclusion()
        if isinstance(offset, tuple):
            base = rejected[offset[0]] + offset[1] * decim
            at = base + -(-(start + 200 * decim - base) // period) * period
        else:
            at = start + offset * decim
        for tick_at in range(start + step, at, step):
            script.tick(tick_at)
        p_hat, _ = script.acquire(start, [(at, 0, 0, 9 << 11, LEVEL)])
        script.check_exclusion()
        close = start + period + 383 * decim
        for tick_at in range(close + step, p_hat, step):
            script.tick(tick_at)
        script.tick(p_hat + 272 * decim)
        for tick_at in range(p_hat + step, p_hat + period, step):
            script.tick(tick_at)
        script.tick(p_hat + period + 272 * decim)
        script.reject(p_hat + period, 0)
        rejected.append(p_hat + period)
        script.read(STATUS, status(1, restarts=k + 1))
        script.check_exclusion()
        start = (p_hat + period) // fft * fft + 40 * fft
    script.cmd("clear")


def miss_cases(script, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
    period = 150 * fft

    script.note("acquisition_timeout")
    script.write(CTRL, ctrl(1, 0, 2, 0), False)
    script.cmd("start 0")
    script.tick(period + 382 * decim)
    script.read(STATUS, 1)
    script.tick(period + 383 * decim)
    script.expect("done")
    script.read(STATUS, 4)
    script.read(PCI, 0)

    script.note("confirm_timeout")
    p0 = 7000
    script.write(CTRL, ctrl(1, 3, 3, 0), False)
    script.cmd("start 0")
    p_hat, _ = script.acquire(0, [(p0, 0, -1, 9 << 11, LEVEL)])
    script.det(p_hat, 2, 0)
    script.tick(p_hat + 272 * decim)
    script.cmd(f"span 2 {p_hat + period - 9 * decim} 12")
    script.det(p_hat + period + 9 * decim, 0, 0)
    script.tick(p_hat + period + 271 * decim)
    script.read(STATUS, status(2))
    script.tick(p_hat + period + 272 * decim)
    script.det(p_hat + 2 * period - 9 * decim, 0, 0)
    script.tick(p_hat + 2 * period + 272 * decim)
    script.expect("done")
    script.read(STATUS, status(4))

    script.note("missing_span")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    p_hat, _ = script.acquire(0, [(p0, 1, 0, 9 << 11, LEVEL)])
    confirm_burst0(script, p_hat, 1)
    script.cmd(f"span 2 {p_hat + period - 9 * decim + 1} 12")
    script.confirm(p_hat + period - 8 * decim, 1, 0)
    script.expect("done")
    script.read(STATUS, status(4, 2))

    script.note("symbols_late")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    p_hat, _ = script.acquire(0, [(p0, 0, 1, 9 << 11, LEVEL)])
    confirm_burst0(script, p_hat, 0, 0)
    script.cmd(f"span 2 {p_hat + period - 9 * decim} 44")
    script.confirm(p_hat + period, 0, 0)
    script.expect("proc 44 1")
    script.tick(p_hat + period + 2047 * decim)
    script.read(STATUS, status(2, 2))
    script.tick(p_hat + period + 2048 * decim)
    script.expect("done")
    script.read(STATUS, status(4, 2))

    script.note("rate_error")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.cmd("rate")
    script.expect("done")
    script.read(STATUS, 4 | (1 << 8))

    script.note("abort")
    script.write(CTRL, ctrl(1, 3, 2, 0), False)
    script.cmd("start 0")
    script.acquire(0, [(p0, 1, 1, 9 << 11, LEVEL)])
    script.cmd("clear")
    script.read(STATUS, status(5))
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
    script.read(STATUS, status(5))


def half_cases(script, fft_code):
    fft = 512 << fft_code
    decim = fft // 128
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

    # With HALF an empty last window ends the search at the first slot start from the
    # unshift vector on
    script.note("half_not_found")
    script.cmd("half 1")
    script.write(CTRL, ctrl(1, 0, 2, 0), False)
    script.cmd("start 0")
    script.tick(period + 383 * decim)
    script.cmd("wait 3")
    script.expect("unshift")
    script.cmd("checkrun")
    script.expect("run 0")
    script.read(STATUS, 1)
    e = period + 400 * decim + 3 * fft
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
    n0 = 2 * fft
    p0 = n0 + 4000
    script.write(CTRL, ctrl(1, 3, 2, 0, restarts=1), False)
    script.cmd(f"start {n0}")
    p_hat, _ = script.acquire(n0, [(p0, 2, 1, 9 << 11, LEVEL)])
    script.tick(p_hat + 272 * decim)
    script.tick(p_hat + period + 272 * decim)
    script.cmd("wait 3")
    script.read(STATUS, status(1, restarts=1))
    script.cmd("checkrun")
    script.expect("run 1")
    n1 = (p_hat + period) // fft * fft + 40 * fft
    p1 = n1 + 4000
    script.cmd(f"start {n1}")
    p_hat, _ = script.acquire(n1, [(p1, 0, -2, 9 << 11, LEVEL)])
    script.tick(p_hat + 272 * decim)
    script.tick(p_hat + period + 272 * decim)
    script.expect("unshift")
    script.read(STATUS, status(2, 0, restarts=1))
    e = p_hat + period + 300 * decim
    script.cmd(f"unshifted {e}")
    script.cmd(f"span 0 {e} 3")
    script.expect("done")
    script.read(STATUS, status(4, 0, restarts=1))
    script.cmd("half 0")


def split_cases(lines):
    cases = {"setup": []}
    name = "setup"
    for line in lines:
        if line.startswith("note "):
            name = line[5:]
            cases[name] = []
        cases[name].append(line)
    return cases


def run(args):
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.work, exist_ok=True)
    stim = os.path.join(args.work, "stim.txt")
    out = os.path.join(args.work, "out.txt")
    script = Script(512)
    script.widener = Widener(args.seed + 1)
    script.cmd("carrier 0 24 300")
    print("building the script")
    script.read(CTRL, 0x0000424C)
    # Half the cyclic prefix, and the B of a register value above the whole prefix
    truth = found_case(script, rng, 0, backoff=18)
    found_case(script, rng, 0, name="found_lmax4", pci=3 * 200 + 2, ssb=6, lmax4=1,
               plan=((60, 1),), backoff=300)
    found_case(script, rng, 0, name="found_after_restart", pci=3 * 120 + 2, ssb=1,
               plan=((70, 2),), backoff=18, restarted=True)
    weak_case(script, rng, 0)
    restart_cases(script, rng, 0)
    window_cases(script, rng, 0)
    empty_cases(script, 0)
    found_case(script, rng, 0, name="final_after_drop", pci=3 * 33, ssb=2,
               plan=((50, 1), ("drop", -3)), backoff=18)
    # A first strike excludes the next round only, a second one for good, and a rejection in
    # two windows strikes the lower entry
    exclusion_case(script, 0, "exclusion_strikes",
                   [3000, (0, 12), (0, 6), 11000, (1, -4), 15000])
    # Five timings after a second strike replace the oldest first strikes and keep the second
    exclusion_case(script, 0, "exclusion_oldest",
                   [3000, 7000, (0, 2), 10000, 13000, 16000, 5000, 9000, 2000])
    # With four second strikes a new timing replaces the oldest of them
    exclusion_case(script, 0, "exclusion_full",
                   [3000, 6000, 9000, 12000, (0, 1), (1, -1), (2, 2), (3, 0), 15000, 4500])
    miss_cases(script, 0)
    half_cases(script, 0)
    with open(stim, "w") as handle:
        handle.write("\n".join(script.commands) + "\n")
    print(f"running {args.sim}")
    unit_run.run_captured([args.sim, f"+stim={stim}", f"+out={out}"] + args.plusargs, SIM_TIMEOUT)
    with open(out) as handle:
        got = [line.strip() for line in handle if line.strip()]
    failures = 0
    cases_got = split_cases(got)
    cases_expected = split_cases(script.expected)
    for name, lines in cases_expected.items():
        have = cases_got.get(name, [])
        for index in range(max(len(have), len(lines))):
            g = have[index] if index < len(have) else "(nothing)"
            e = lines[index] if index < len(lines) else "(nothing)"
            if g != e:
                print(f"FAIL case {name} line {index}: got '{g}', expected '{e}'")
                failures += 1
                break
        else:
            print(f"case {name}: {len(lines)} log lines match")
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
    return unit_run.finish(args.name, run, args, "log lines differ")


if __name__ == "__main__":
    sys.exit(main())
