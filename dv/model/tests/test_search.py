#!/usr/bin/env python3
"""Search model against py3gpp sequences and a waveform with a known cell."""

import os

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import math

import numpy as np
from py3gpp import nrPBCHDMRS, nrPBCHDMRSIndices, nrPSS, nrSSS

from checks import Checks
from search_wave import return_waveform, search_waveform, true_pss_at
from pxo_model.fram import FramConfig, grid
from pxo_model.search import (STATE_CODES, SearchConfig, SearchResult, active_exclusions,
                              backoff_rotation, cordic_angle, delta_vectors, fir_taps,
                              pbch_dmrs, pbch_dmrs_positions, pss_sequence, pss_waveform,
                              reject, search, sss_sequence, start_vector)
from pxo_model.slots import dispatch_status, half_states
from pxo_model.wavegen import Channel


def check_sequences(t):
    for u in range(3):
        t.check(np.array_equal(pss_sequence(u), np.asarray(nrPSS(u)).ravel()),
                "PSS of N_ID2 %d differs from py3gpp" % u)
    for pci in range(1008):
        t.check(np.array_equal(sss_sequence(pci // 3, pci % 3), np.asarray(nrSSS(pci)).ravel()),
                "SSS of PCI %d differs from py3gpp" % pci)
    print("sequences: PSS and the 1,008 SSS match py3gpp")
    for pci in (0, 1, 2, 3, 17, 500, 1007):
        index = np.asarray(nrPBCHDMRSIndices(pci), dtype=np.int64).ravel()
        pos = pbch_dmrs_positions(pci)
        t.check(np.array_equal(pos[:, 0] * 240 + pos[:, 1], index),
                "PBCH DMRS positions of PCI %d differ from py3gpp" % pci)
        for i in range(8):
            ref = np.asarray(nrPBCHDMRS(pci, i)).ravel()
            t.check(np.allclose(pbch_dmrs(pci, i) / math.sqrt(2), ref, atol=1e-12),
                    "PBCH DMRS of PCI %d SSB %d differs from py3gpp" % (pci, i))
    print("sequences: PBCH DMRS values and positions match py3gpp")


def check_tables(t):
    for n_fft in (512, 1024, 2048, 4096):
        h, gain_bits = fir_taps(n_fft)
        t.check(h.size == n_fft // 16 and np.array_equal(h, h[::-1]), "FIR %d not symmetric" % n_fft)
        t.check(int(h.max()) < 1 << 15, "FIR %d coefficient above 2^15" % n_fft)
        t.check(abs(int(h.sum()) - (1 << gain_bits)) <= h.size, "FIR %d gain" % n_fft)
    q = np.stack([pss_waveform(u) for u in range(3)])
    largest = int(max(np.abs(q.real).max(), np.abs(q.imag).max()))
    mean = float((np.abs(q) ** 2).mean())
    print("tables: largest PSS component %d, mean power %.1f" % (largest, mean))
    t.check(largest == 111, "largest PSS component %d, the page gives 111" % largest)
    t.check(abs(mean - 4572) < 50, "mean PSS power %.1f, the page gives about 4,572" % mean)
    rng = np.random.default_rng(5)
    worst = 0.0
    for _ in range(2000):
        angle = rng.uniform(-math.pi, math.pi)
        radius = rng.uniform(1e3, 2e9)
        phi = cordic_angle(int(radius * math.cos(angle)), int(radius * math.sin(angle)))
        error = (phi / 65536 - angle / (2 * math.pi) + 0.5) % 1 - 0.5
        worst = max(worst, abs(error) * 65536)
    print("cordic: worst error %.2f x 2^-16 turn" % worst)
    t.check(worst < 8, "CORDIC error %.2f x 2^-16 turn" % worst)


def check_backoff_rotation(t):
    # Compare the rotation with cosines and sines of the exact back-off angle
    worst = 0
    for n_fft in (512, 1024, 2048, 4096):
        cp = 9 * n_fft // 128
        for backoff in range(0, cp + 3):
            b = min(max(backoff, 1), cp)
            big_c, big_s = backoff_rotation(n_fft, backoff)
            turns = 4 * np.arange(6) * b / n_fft
            want_c = np.floor(32767 * np.cos(2 * np.pi * turns) + 0.5)
            want_s = np.floor(32767 * np.sin(2 * np.pi * turns) + 0.5)
            error = int(max(np.abs(big_c - want_c).max(), np.abs(big_s - want_s).max()))
            worst = max(worst, error)
            twin = backoff_rotation(n_fft, backoff, exact=False)
            t.check(np.allclose(twin, np.exp(2j * np.pi * turns)),
                    "twin rotation at FFT %d BACKOFF %d" % (n_fft, backoff))
            t.check(int(big_c[0]) == 32767 and int(big_s[0]) == 0,
                    "first RE of a block not at (32767, 0), FFT %d BACKOFF %d" % (n_fft, backoff))
    print("backoff rotation: largest difference from 32767 exp(j 2 pi 4jB/N) is %d LSB" % worst)
    t.check(worst == 0, "back-off rotation differs from the exact angle by %d LSB" % worst)


def check_found(t, seed, pci, ssb_index, cfo_hz, hf_start, snr_db, start_count):
    n_fft, n_rb, center, period = 512, 40, 200, 0
    cfg = SearchConfig(n_fft=n_fft, n_rb=n_rb, ssb_center=center, period=period, bursts=4,
                       start_count=start_count)
    length = 6 * 30 * n_fft * 5 + 4 * n_fft
    re, im = search_waveform(n_fft, n_rb, center, pci, ssb_index, period, hf_start, length,
                             cfo_hz=cfo_hz, channel=Channel(profile="flat"), snr_db=snr_db,
                             seed=seed)
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        print("found %s seed %d: state %s PCI %d (%d) SSB %d (%d) CFO %.0f (%.0f) T_OFF %d"
              % (name, seed, r.state, r.pci, pci, r.ssb_index, ssb_index, r.cfo_hz, cfo_hz,
                 r.t_off))
        t.check(r.state == "FOUND", "%s seed %d: state %s" % (name, seed, r.state))
        t.check(r.pci == pci and r.ssb_index == ssb_index,
                "%s seed %d: PCI %d SSB %d" % (name, seed, r.pci, r.ssb_index))
        t.check(abs(r.cfo_hz - cfo_hz) < 300, "%s seed %d: CFO %.0f" % (name, seed, r.cfo_hz))
        truth = true_pss_at(n_fft, ssb_index, hf_start, period, r.pss_at - 100)
        d = n_fft // 128
        t.check(abs(r.pss_at - truth) <= 2 * d,
                "%s seed %d: PSS at %d, true %d" % (name, seed, r.pss_at, truth))
        t_off = (truth - r.n0 - (truth - hf_start) % (150 * n_fft)) % (150 * n_fft)
        t.check(abs((r.t_off - t_off + 75 * n_fft) % (150 * n_fft) - 75 * n_fft) <= 2 * d,
                "%s seed %d: T_OFF %d, true %d" % (name, seed, r.t_off, t_off))
        if exact:
            regs = r.registers()
            t.check(regs["SRCH_PCI"] & 0x3FF == pci, "register PCI")
            t.check(regs["SRCH_SSS_METRIC"] > 0, "seed %d at %.0f dB: SRCH_SSS_METRIC reads zero"
                    % (seed, snr_db))
            print("found model seed %d: SRCH_SSS_METRIC 0x%x at %.0f dB"
                  % (seed, regs["SRCH_SSS_METRIC"], snr_db))


def check_boundary_restart(t):
    # A restart at the first vector of a natural span renames that span
    n_fft = 512
    natural = grid(FramConfig(n_fft=n_fft, grid_offset=300), 3 * 15 * n_fft)
    start = next(e["start"] for e in natural if e["sym"] == 0 and e["slot_index"] == 1)
    entries = grid(FramConfig(n_fft=n_fft, grid_offset=300, restarts=[(start, 6)]),
                   3 * 15 * n_fft)
    first = next(e for e in entries if e["start"] == start)
    t.check(first["sym"] == 6, "restart at a span start gives symbol %d" % first["sym"])
    zeros = [e["start"] for e in entries if e["sym"] == 0]
    t.check(start not in zeros, "restart into symbol 6 at a slot boundary starts a slot")
    print("grid: restart into symbol 6 at the natural start of slot 1, symbol %d" % first["sym"])


def alignment_case(seed=4, bursts=3, omit=(), sss=True):
    n_fft, n_rb, center, period = 512, 40, 200, 0
    pci, ssb_index, hf_start = 222, 5, 31_234
    f0_phase = 0x2468ACE1
    cfg = SearchConfig(n_fft=n_fft, n_rb=n_rb, ssb_center=center, period=period, bursts=bursts,
                       start_count=5000, grid_offset=1777, abs_slot=20_470,
                       srch_frame=(1 << 16) | 1000, f0_phase=f0_phase, backoff=4)
    length = 8 * 30 * n_fft * 5 + 4 * n_fft
    re, im = search_waveform(n_fft, n_rb, center, pci, ssb_index, period, hf_start, length,
                             cfo_hz=-12_345.0, snr_db=0.0, seed=seed, f0_phase=f0_phase,
                             omit=omit, sss=sss)
    return cfg, re, im, pci, ssb_index, hf_start


def check_alignment(t, case):
    cfg, re, im, pci, ssb_index, hf_start = case
    n_fft = cfg.n_fft
    d = n_fft // 128
    cp = 9 * n_fft // 128
    period = 30 * n_fft * 5
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        t.check(r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index,
                "%s alignment case: %s PCI %d SSB %d" % (name, r.state, r.pci, r.ssb_index))
        t.check(abs(r.cfo_hz + 12_345) < 300, "%s: CFO %.0f with F0_PHASE" % (name, r.cfo_hz))
        if r.state != "FOUND":
            continue

        # The slot after the reference slot, from the waveform's own timing
        truth = true_pss_at(n_fft, ssb_index, hf_start, 0, r.pss_at + period - 100)
        next_slot = truth - delta_vectors(n_fft, ssb_index) + (ssb_index // 2 + 1) * 15 * n_fft
        after = [(s, n) for s, n in r.slots if s > r.align_at]
        t.check(len(after) >= 4, "%s: %d slots after the final restart" % (name, len(after)))
        t.check(abs(after[0][0] - next_slot) <= 2 * d, "%s: first aligned slot at %d, true %d"
                % (name, after[0][0], next_slot))
        reference = 20 * 1000 + 10 + ssb_index // 2
        numbers = [n for _, n in after]
        t.check(numbers == [(reference + 1 + k) % 20480 for k in range(len(after))],
                "%s: aligned slot numbers %s, reference %d" % (name, numbers[:4], reference))
        t.check(r.slot_number(after[2][0], srch_frame=7) == 20 * 7 + ssb_index // 2 + 3,
                "%s: slot number after a SRCH_FRAME write" % name)
        t.check(r.align_at == r.references[-1] + period - cp
                and r.grid_loads[-1] == (r.align_at, 2 + 6 * (ssb_index % 2)),
                "%s: final restart %s" % (name, r.grid_loads[-1]))

        # Provisional numbers count on from ABS_SLOT and wrap
        before = [n for s, n in r.slots if s <= r.align_at]
        t.check(before[0] == 20_470 and all((b - a) % 20480 == 1
                                            for a, b in zip(before, before[1:])),
                "%s: provisional slot numbers %s" % (name, before[:3]))
        t.check(all(b["slot"] in before for b in r.bursts), "%s: burst slots" % name)

        # Registers and status
        regs = r.registers()
        t.check(regs["SRCH_STATUS"] == STATE_CODES["FOUND"] | 3 << 4,
                "%s: SRCH_STATUS 0x%x" % (name, regs["SRCH_STATUS"]))
        t.check(regs["SRCH_CTRL"] == 3 << 2 | 3 << 4 | 4 << 12,
                "%s: SRCH_CTRL 0x%x" % (name, regs["SRCH_CTRL"]))
        t.check(regs["SRCH_FRAME"] == (1 << 16) | 1000 and regs["SRCH_START"] == r.n0
                and regs["SRCH_ACQ_AT"] == r.acq["pss_at"], "%s: window registers" % name)
        states = [v & 7 for _, v in r.status_history]
        t.check(states == [1, 2, 2, 2, 2, 3] and [v for _, v in r.status_history][-1] == regs[
            "SRCH_STATUS"], "%s: status history %s" % (name, r.status_history))
        first, last = r.irq_window
        t.check(first == r.align_at and last > first, "%s: IRQ window %s"
                % (name, r.irq_window))
        print("alignment %s: PCI %d SSB %d, restart at %d, first slot %d at %d (true %d), "
              "IRQ after vector %d" % (name, r.pci, r.ssb_index, r.align_at, after[0][1],
                                       after[0][0], next_slot, first))
    return r


def check_stops(t, case):
    cfg, re, im, pci, ssb_index, hf_start = case
    full = search(re, im, cfg)
    acq_tick = full.acq["tick_at"]
    between = (acq_tick + full.burst_log[0]["at"]) // 2
    second = full.detections[1]["tick_at"] if len(full.detections) > 1 else None

    # Aborted between the acceptance and the first confirmation
    cfg.abort_at = between
    r = search(re, im, cfg)
    regs = r.registers()
    print("abort: state %s, bursts seen %d, loads %s" % (r.state, r.bursts_seen, r.grid_loads))
    t.check(r.state == "ABORTED" and r.irq_window is None, "abort: %s" % r.state)
    t.check(regs["SRCH_STATUS"] == STATE_CODES["ABORTED"],
            "abort: SRCH_STATUS 0x%x" % regs["SRCH_STATUS"])
    t.check(all(regs[k] == 0 for k in ("SRCH_PCI", "SRCH_CFO", "SRCH_T_OFF", "SRCH_PSS_AT")),
            "abort: result registers %s" % regs)
    t.check(r.grid_loads == full.grid_loads[:1] and r.nco_loads == full.nco_loads[:2],
            "abort: loads %s" % r.grid_loads)

    # Aborted while the search waits for the slot alignment
    cfg.abort_at = full.align_at - 5000
    r = search(re, im, cfg)
    t.check(r.state == "ABORTED" and r.grid_loads == full.grid_loads and not r.slots
            and r.registers()["SRCH_STATUS"] == 5 | 3 << 4 and r.registers()["SRCH_PCI"] == 0,
            "abort before the alignment: %s, loads %s" % (r.state, r.grid_loads))
    print("abort before the alignment: state %s, final restart %s kept"
          % (r.state, r.grid_loads[-1]))

    # Aborted before the acquisition
    cfg.abort_at = acq_tick - 5000
    r = search(re, im, cfg)
    t.check(r.state == "ABORTED" and r.acq is None and r.registers()["SRCH_ACQ_AT"] == 0
            and r.registers()["SRCH_STATUS"] == 5, "early abort: %s" % r.state)

    # A stop too close to an event has no defined outcome
    cfg.abort_at = acq_tick + 1
    try:
        search(re, im, cfg)
        t.check(False, "an abort one vector after the acquisition gave an outcome")
    except ValueError as error:
        print("abort next to the acquisition refused: %s" % error)
    cfg.abort_at = None

    # A rate error ends NOT_FOUND with the flag and SEARCH_DONE
    cfg.rate_error_at = between
    r = search(re, im, cfg)
    regs = r.registers()
    print("rate error: state %s, status 0x%x, IRQ %s" % (r.state, regs["SRCH_STATUS"],
                                                        r.irq_window))
    t.check(r.state == "NOT_FOUND" and regs["SRCH_STATUS"] == 4 | 1 << 8
            and r.irq_window[0] == cfg.rate_error_at and regs["SRCH_PCI"] == 0,
            "rate error: %s 0x%x" % (r.state, regs["SRCH_STATUS"]))
    cfg.rate_error_at = None
    t.check(second is not None, "the alignment case has a second detection")


def check_skip(t):
    # The burst after the first confirmation is left out and skipped
    cfg, re, im, pci, ssb_index, hf_start = alignment_case(bursts=4)
    full = search(re, im, cfg)
    period = 30 * cfg.n_fft * 5
    first = true_pss_at(cfg.n_fft, ssb_index, hf_start, 0, 0)
    while first - (9 + 2 * 137) * cfg.n_fft // 128 - delta_vectors(cfg.n_fft, ssb_index) \
            + (ssb_index // 2) * 15 * cfg.n_fft < 0:
        first += period
    acquired = round((full.acq["p_hat"] - first) / period)
    cfg, re, im, pci, ssb_index, hf_start = alignment_case(bursts=4, omit=(acquired + 1,))
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        outcomes = [e["outcome"] for e in r.burst_log]
        print("skip %s: %s, bursts %s, PCI %d SSB %d" % (name, r.state, outcomes, r.pci,
                                                         r.ssb_index))
        t.check(outcomes == ["first", "missed", "processed", "processed"], "%s: bursts %s"
                % (name, outcomes))
        t.check(r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index,
                "%s: skip gives %s PCI %d SSB %d" % (name, r.state, r.pci, r.ssb_index))
        t.check(r.references[1] == r.references[0] + period and r.bursts_seen == 3
                and len(r.grid_loads) == 5, "%s: missed burst reference %s, loads %s"
                % (name, r.references, r.grid_loads))
        t.check(r.registers()["SRCH_STATUS"] == 3 | 3 << 4, "%s: status" % name)

    # Without an SSS and without restarts the check ends the search after the last burst
    cfg, re, im, pci, ssb_index, hf_start = alignment_case(bursts=3, sss=False)
    cfg.restarts = 0
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        regs = r.registers()
        print("no SSS %s: %s, %s, IRQ %s" % (name, r.state, r.reason, r.irq_window))
        t.check(r.state == "NOT_FOUND" and "check failed" in r.reason and regs["SRCH_PCI"] == 0
                and regs["SRCH_STATUS"] == 4 | 3 << 4 and r.irq_window[0] == r.bursts[-1]["written"]
                and r.align_at is None, "%s: no SSS gives %s %s" % (name, r.state, r.reason))


def check_rounds(t):
    # Without an SSS the round fails, and the cell is excluded in the next round
    n_fft = 512
    period = 30 * n_fft * 5
    d = n_fft // 128
    cfg, re, im, pci, ssb_index, hf_start = alignment_case(bursts=3, sss=False)
    cfg.restarts = 1
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        regs = r.registers()
        print("rounds %s: %s (%s), rounds %s, list %s, start vectors %s"
              % (name, r.state, r.reason, [x["reason"] for x in r.rounds], r.exclusions,
                 r.pss_starts))
        t.check(r.state == "NOT_FOUND"
                and r.reason == "no detection in the acquisition window of round 1"
                and len(r.rounds) == 2 and "check failed" in r.rounds[0]["reason"]
                and r.rounds[1]["acq_at"] is None,
                "%s: a round without SSS then %s (%s)" % (name, r.state, r.reason))
        t.check(r.exclusions == [dict(x=r.references[-1], u=r.acq["u"], strikes=1, round=0,
                                      written=1)]
                and r.round_exclusions == [[], [(r.references[-1], r.acq["u"])]],
                "%s: exclusion list %s" % (name, r.exclusions))
        n_1 = r.pss_starts[0]
        t.check(regs["SRCH_STATUS"] == 4 | 1 << 12 and regs["SRCH_PCI"] == 0
                and regs["SRCH_SSS_METRIC"] == 0 and regs["SRCH_START"] == n_1
                and regs["SRCH_ACQ_AT"] == r.acq["pss_at"],
                "%s: SRCH_STATUS 0x%x, SRCH_START %d" % (name, regs["SRCH_STATUS"],
                                                        regs["SRCH_START"]))
        t.check(n_1 % n_fft == 0 and (n_1, r.nco_loads[0][1]) in r.nco_loads[1:]
                and r.irq_window[0] == n_1 + period + 383 * d,
                "%s: second round from %d, NCO loads %s, IRQ %s"
                % (name, n_1, r.nco_loads, r.irq_window))
        states = [(v & 7, v >> 12 & 15) for _, v in r.status_history]
        t.check(states[:5] == [(1, 0), (2, 0), (2, 0), (2, 0), (2, 0)] and states[5] == (1, 1)
                and states[-1] == (4, 1), "%s: status history %s" % (name, states))

    # A stronger lone SSB of one cell is accepted and its bursts missed, then a second cell is
    # found in the next round
    first = start_vector(n_fft, 800) + 2500
    re, im = return_waveform(n_fft, 24, 150, 0, first, 100, 203, 3, 4500, 6 * period + 40_000,
                             cfo_hz=8_000.0, snr_db=6.0, seed=21)
    cfg = SearchConfig(n_fft=n_fft, n_rb=24, ssb_center=150, period=0, bursts=2,
                       start_count=800, backoff=4)
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        regs = r.registers()
        print("return %s: %s PCI %d SSB %d, rounds %s, restarts %d, start vectors %s, "
              "SSS metric 0x%x" % (name, r.state, r.pci, r.ssb_index, r.rounds, r.restarts,
                                   r.pss_starts, regs["SRCH_SSS_METRIC"]))
        t.check(r.state == "FOUND" and r.pci == 203 and r.ssb_index == 3 and r.restarts == 1
                and r.rounds[0]["reason"] == "no burst processed" and not r.ambiguous,
                "%s: return then %s PCI %d, ambiguous %s" % (name, r.state, r.pci, r.ambiguous))
        t.check(abs(r.rounds[0]["acq_at"] - first) <= 2 * d and r.rounds[0]["u"] == 100 % 3
                and r.acq["u"] == 203 % 3,
                "%s: first acceptance at %d, true %d" % (name, r.rounds[0]["acq_at"], first))
        t.check(regs["SRCH_STATUS"] == 3 | 2 << 4 | 1 << 12
                and regs["SRCH_START"] == r.pss_starts[0]
                and regs["SRCH_ACQ_AT"] == r.acq["pss_at"]
                and regs["SRCH_SSS_METRIC"] == (int(r.sss_metric) >> 8) & 0xFFFFFFFF,
                "%s: registers %s" % (name, regs))


def check_branch_lmax4(t):
    # A residual of 7.3 kHz after the hypothesis, beyond the SSS-to-PSS phase alone, and a
    # band of four SSBs whose PBCH DMRS names the second half-frame
    n_fft, n_rb, center = 512, 40, 200
    for cfo_hz, lmax4, period in ((7_300.0, 0, 0), (-22_200.0, 0, 0), (-3_000.0, 1, 1)):
        cfg = SearchConfig(n_fft=n_fft, n_rb=n_rb, ssb_center=center, period=period, bursts=3,
                           start_count=300, lmax4=lmax4)
        ssb_index = 3 if lmax4 else 2
        dmrs_index = ssb_index + 4 if lmax4 else None
        t_period = 30 * n_fft * (5, 10)[period]
        length = 5 * t_period + 6 * n_fft
        re, im = search_waveform(n_fft, n_rb, center, 77, ssb_index, period, 9_876, length,
                                 cfo_hz=cfo_hz, snr_db=10.0, seed=8, dmrs_index=dmrs_index)
        for exact in (True, False):
            name = "model" if exact else "twin"
            r = search(re, im, cfg, exact=exact)
            regs = r.registers()
            print("branch %s: CFO %.0f reported %.0f (h %d, fractional %.0f), LMAX4 %d SSB %d "
                  "half-frame %d" % (name, cfo_hz, r.cfo_hz, r.cfo_hyp, r.cfo_frac, lmax4,
                                     r.ssb_index, r.half_frame))
            t.check(r.state == "FOUND" and r.pci == 77 and r.ssb_index == ssb_index,
                    "%s: %s PCI %d SSB %d" % (name, r.state, r.pci, r.ssb_index))
            t.check(abs(r.cfo_hz - cfo_hz) < 300, "%s: CFO %.0f for %.0f" % (name, r.cfo_hz,
                                                                          cfo_hz))
            t.check(r.half_frame == lmax4 and (regs["SRCH_PCI"] >> 19) & 1 == lmax4
                    and (regs["SRCH_CTRL"] >> 11) & 1 == lmax4 and r.hypothesis
                    == (dmrs_index if lmax4 else ssb_index),
                    "%s: half-frame %d, SRCH_PCI 0x%x" % (name, r.half_frame, regs["SRCH_PCI"]))


def check_not_found(t):
    # Every round of noise alone closes an empty window, the last one ends the search
    n_fft = 512
    d = n_fft // 128
    period = 30 * n_fft * 5
    cfg = SearchConfig(n_fft=n_fft, n_rb=40, ssb_center=200, period=0, bursts=4)
    rng = np.random.default_rng(9)
    length = 6 * period
    re = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    im = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        regs = r.registers()
        starts = [r.n0] + r.pss_starts
        print("noise %s: state %s (%s), start vectors %s" % (name, r.state, r.reason, starts))
        t.check(r.state == "NOT_FOUND" and r.restarts == 4 and not r.exclusions
                and r.reason == "no detection in the acquisition window of round 4"
                and all(x["acq_at"] is None for x in r.rounds) and len(r.rounds) == 5,
                "%s: noise alone gives %s (%s), rounds %s" % (name, r.state, r.reason, r.rounds))
        t.check(all(b == start_vector(n_fft, a + period + 383 * d + 1)
                    for a, b in zip(starts, starts[1:])),
                "%s: noise alone, start vectors %s" % (name, starts))
        t.check(r.irq_window[0] == starts[-1] + period + 383 * d and r.bursts_seen == 0
                and regs["SRCH_STATUS"] == 4 | 4 << 12 and regs["SRCH_START"] == starts[-1]
                and regs["SRCH_ACQ_AT"] == 0 and regs["SRCH_ACQ_METRIC"] == 0,
                "%s: noise alone, IRQ %s, status 0x%x" % (name, r.irq_window,
                                                         regs["SRCH_STATUS"]))
        states = [(v & 7, v >> 12 & 15) for _, v in r.status_history]
        t.check(states == [(1, 0), (1, 1), (1, 2), (1, 3), (1, 4), (4, 4)],
                "%s: noise alone, status history %s" % (name, states))

    # Without restarts the first empty window ends the search
    cfg.restarts = 0
    r = search(re, im, cfg)
    t.check(r.state == "NOT_FOUND" and r.restarts == 0 and not r.pss_starts
            and r.irq_window[0] == r.n0 + period + 383 * d
            and r.registers()["SRCH_STATUS"] == 4, "noise without restarts: %s, IRQ %s"
            % (r.state, r.irq_window))


def check_exclusion_order(t):
    # Strikes and replacements of the list over eight rejections of one search
    period = 30 * 512 * 5
    d = 4
    r = SearchResult(state="ACQUIRE", n0=0)
    steps = [
        (100_000, 0, [(100_000, 0, 1)]),
        (100_000 + period + 2 * d, 0, [(100_000 + period + 2 * d, 0, 2)]),
        (130_000, 1, [(100_000 + period + 2 * d, 0, 2), (130_000, 1, 1)]),
        (150_000, 2, [(100_000 + period + 2 * d, 0, 2), (130_000, 1, 1), (150_000, 2, 1)]),
        (170_000, 0, [(100_000 + period + 2 * d, 0, 2), (130_000, 1, 1), (150_000, 2, 1),
                      (170_000, 0, 1)]),
        # Full: over the oldest-written entry of one strike, entry 1
        (190_000, 1, [(100_000 + period + 2 * d, 0, 2), (190_000, 1, 1), (150_000, 2, 1),
                      (170_000, 0, 1)]),
        (150_000 + 2 * period - 8 * d, 2, [(100_000 + period + 2 * d, 0, 2), (190_000, 1, 1),
                                            (150_000 + 2 * period - 8 * d, 2, 2),
                                            (170_000, 0, 1)]),
        # Entry 3 is now the oldest of one strike, entry 0 of two strikes is kept
        (210_000, 2, [(100_000 + period + 2 * d, 0, 2), (190_000, 1, 1),
                      (150_000 + 2 * period - 8 * d, 2, 2), (210_000, 2, 1)]),
        (190_000 + period, 1, [(100_000 + period + 2 * d, 0, 2), (190_000 + period, 1, 2),
                               (150_000 + 2 * period - 8 * d, 2, 2), (210_000, 2, 1)]),
        (210_000 - period - 8 * d, 2, [(100_000 + period + 2 * d, 0, 2), (190_000 + period, 1, 2),
                                       (150_000 + 2 * period - 8 * d, 2, 2),
                                       (210_000 - period - 8 * d, 2, 2)]),
        # All four of two strikes: over the oldest-written, entry 0
        (250_000, 0, [(250_000, 0, 1), (190_000 + period, 1, 2),
                      (150_000 + 2 * period - 8 * d, 2, 2), (210_000 - period - 8 * d, 2, 2)]),
    ]
    for k, (x, u, want) in enumerate(steps):
        r.restarts = k
        reject(r, x, u, period, d)
        got = [(e["x"], e["u"], e["strikes"]) for e in r.exclusions]
        t.check(got == want, "exclusion list after rejection %d: %s, the page gives %s"
                % (k, got, want))
    r.restarts = len(steps)
    in_force = active_exclusions(r)
    t.check(in_force == [(x, u) for x, u, _ in steps[-1][2]],
            "entries in force after the last rejection: %s" % in_force)
    r.restarts += 1
    t.check(len(active_exclusions(r)) == 3, "one-strike entry still in force two rounds on")
    print("exclusion list: strikes and replacements over %d rejections as the page orders them"
          % len(steps))


def check_empty_window(t):
    # The only burst of the first window is left out, and the next round finds the cell
    n_fft = 512
    d = n_fft // 128
    period = 30 * n_fft * 5
    cfg, re, im, pci, ssb_index, hf_start = alignment_case(bursts=3, omit=(0,))
    for exact in (True, False):
        name = "model" if exact else "twin"
        r = search(re, im, cfg, exact=exact)
        regs = r.registers()
        print("empty window %s: %s PCI %d SSB %d, rounds %s, start vectors %s"
              % (name, r.state, r.pci, r.ssb_index, [x["reason"] for x in r.rounds],
                 r.pss_starts))
        t.check(r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index
                and r.restarts == 1 and not r.exclusions and not r.ambiguous
                and r.round_exclusions == [[], []]
                and r.rounds[0]["acq_at"] is None and r.rounds[1]["reason"] == "passed",
                "%s: empty window then %s PCI %d, rounds %s" % (name, r.state, r.pci, r.rounds))
        n_1 = start_vector(n_fft, r.n0 + period + 383 * d + 1)
        t.check(r.pss_starts == [n_1] and regs["SRCH_START"] == n_1
                and (n_1, r.nco_loads[0][1]) in r.nco_loads[1:]
                and regs["SRCH_STATUS"] == 3 | 3 << 4 | 1 << 12
                and regs["SRCH_ACQ_AT"] == r.acq["pss_at"] and regs["SRCH_SSS_METRIC"] > 0,
                "%s: empty window, registers %s" % (name, regs))
        states = [(v & 7, v >> 12 & 15) for _, v in r.status_history]
        t.check(states == [(1, 0), (1, 1), (2, 1), (2, 1), (2, 1), (2, 1), (3, 1)],
                "%s: empty window, status history %s" % (name, states))


def check_ring_halves(t):
    clean = (False, False)

    # A long step marks both halves stale, so two slots are LATE and the third is processed
    out = half_states([(303, False), (10303, True), (10304, False), (10305, False)], clean)
    t.check([dispatch_status(s, n) for n, s in out] == ["LATE", "LATE", "OK"],
            "ring halves after a step of 10,000: %s" % out)

    # A step forward of 1 to 8,191 over clean halves costs nothing, 8,192 does
    for step, late in ((1, False), (8191, False), (8192, True), (0, True)):
        out = half_states([(20470, False), ((20470 + step) % 20480, True)], clean)
        t.check(out[0][1] == late, "ring halves after a step of %d: %s" % (step, out))

    # A short step while a half is still stale from the last renumbering
    out = half_states([(5, False), (10005, True), (10006, True), (10007, False), (10008, False)],
                      clean)
    t.check([s for _, s in out] == [True, True, True, False],
            "short step over a stale half: %s" % out)

    # Unknown halves: a long step decides them, a short one leaves them unknown
    out = half_states([(4111, False), (14002, True), (14003, False), (14004, False)])
    t.check([s for _, s in out] == [True, True, False], "long step from unknown halves: %s" % out)
    out = half_states([(4111, False), (4112, True)])
    try:
        dispatch_status(out[0][1], out[0][0])
        t.check(False, "a short step from unknown halves gave a status")
    except ValueError:
        t.check(True, "a short step from unknown halves has no status")
    print("ring halves: the slot numbering rule on seven sequences")


def main():
    t = Checks("model_search")
    check_ring_halves(t)
    check_sequences(t)
    check_tables(t)
    check_backoff_rotation(t)
    check_found(t, 1, 501, 3, 23_400.0, 20_000, 10.0, 0)
    check_found(t, 2, 17, 6, -34_000.0, 61_111, 0.0, 1000)
    check_found(t, 3, 1007, 0, 4_000.0, 3_000, -3.0, 77)
    check_not_found(t)
    check_branch_lmax4(t)
    check_boundary_restart(t)
    case = alignment_case()
    check_alignment(t, case)
    check_stops(t, case)
    check_skip(t)
    check_rounds(t)
    check_exclusion_order(t)
    check_empty_window(t)
    t.done()


if __name__ == "__main__":
    main()
