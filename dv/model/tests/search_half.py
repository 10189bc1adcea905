#!/usr/bin/env python3
"""Search model: SSB_CENTER.HALF, the alignment load of the whole CFO and the start after an
open NCO load."""

import os

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

from checks import Checks
from search_wave import search_waveform
from pxo_model.common import nco_word, sample_rate
from pxo_model.search import (MASK32, PERIODS_MS, SearchConfig, delta_vectors, search,
                              search_grid, start_vector)

N_FFT = 512
N_RB = 24
SSB_CENTER = 150
PERIOD = 30 * N_FFT * PERIODS_MS[0]
STEP = (1 << 31) // N_FFT
NCO_HZ = 2000.0


def signed(word):
    return word - (1 << 32) if word >= 1 << 31 else word


def cell(t, name, half, cfo, seed, pci, ssb_index, bursts=3):
    """Found cell: PCI, SSB index, CFO and every NCO load against the waveform."""
    start_count = 800
    first = start_vector(N_FFT, start_count) + 2500
    hf_start = first - delta_vectors(N_FFT, ssb_index)
    length = first + (bursts + 1) * PERIOD + 4 * 15 * N_FFT
    re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, pci, ssb_index, 0, hf_start, length,
                             cfo_hz=cfo, snr_db=6.0, seed=seed, half=half)
    nco = nco_word(NCO_HZ, N_FFT)
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, start_count=start_count,
                       bursts=bursts, period=0, nco_freq=nco, ssb_half=int(half))
    per_hz = 2 ** 32 / sample_rate(N_FFT)
    for exact in (True, False):
        label = "%s %s" % (name, "model" if exact else "twin")
        r = search(re, im, cfg, exact=exact)
        t.check(r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index,
                "%s: %s PCI %d SSB %d, the cell is PCI %d SSB %d"
                % (label, r.state, r.pci, r.ssb_index, pci, ssb_index))
        t.check(abs(r.cfo_hz - (cfo - NCO_HZ)) < 300, "%s: CFO %d Hz against NCO_FREQ, true %.0f"
                % (label, r.cfo_hz, cfo - NCO_HZ))

        # Search start, acquisition and alignment loads
        loads = r.nco_loads
        t.check(len(loads) == 3, "%s: %d NCO loads" % (label, len(loads)))
        t.check(loads[0] == (r.n0, (nco + int(half) * STEP) & MASK32),
                "%s: start load %s" % (label, loads[0]))
        t.check(loads[1][1] == (nco + (r.cfo_hyp + int(half)) * STEP) & MASK32,
                "%s: acquisition load %s with h %d" % (label, loads[1], r.cfo_hyp))
        t.check(loads[2][0] == r.align_at, "%s: alignment load at %d, restart at %d"
                % (label, loads[2][0], r.align_at))
        want = nco + r.cfo_hz * per_hz
        t.check(abs(signed(loads[2][1]) - signed(int(round(want)) & MASK32)) <= 1
                and abs(r.fll_word / 4096.0 - (want % 2 ** 32)) < 1.0,
                "%s: alignment word %08x (%.3f with its fraction bits) does not remove "
                "%d Hz from NCO_FREQ (%.3f)" % (label, loads[2][1], r.fll_word / 4096.0,
                                                r.cfo_hz, want % 2 ** 32))
        print("%s: FOUND PCI %d SSB %d, CFO %d Hz (true %.0f), loads %s"
              % (label, r.pci, r.ssb_index, r.cfo_hz, cfo - NCO_HZ,
                 ", ".join("%d:%08x" % load for load in loads)))


def no_cell(t):
    """HALF on noise: the shift is taken out before NOT_FOUND, at the next symbol 0."""
    rng = np.random.default_rng(77)
    start_count = 800
    length = start_vector(N_FFT, start_count) + 3 * PERIOD
    re = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    im = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    nco = nco_word(NCO_HZ, N_FFT)
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, start_count=start_count,
                       bursts=2, period=0, nco_freq=nco, ssb_half=1, grid_offset=333,
                       restarts=0)
    r = search(re, im, cfg)
    deadline = r.n0 + PERIOD + 383 * (N_FFT // 128)
    t.check(r.state == "NOT_FOUND" and r.reason.startswith("no detection"), "noise: %s (%s)"
            % (r.state, r.reason))
    e_lo, e_hi, word = r.unshift
    t.check(word == nco and r.nco_loads == [(r.n0, (nco + STEP) & MASK32), (e_lo, nco)],
            "noise: loads %s, unshift %s" % (r.nco_loads, r.unshift))
    t.check(e_lo % N_FFT == 0 and e_hi % N_FFT == 0 and deadline + 32 <= e_lo <= e_hi
            <= deadline + 32 + 2 * N_FFT, "noise: unshift vector %d to %d, deadline %d"
            % (e_lo, e_hi, deadline))
    starts = [e["start"] for e in search_grid(cfg, [], [], length + 2 * 15 * N_FFT)
              if e["sym"] == 0]
    first = min(v for v in starts if v >= e_lo)
    t.check(r.irq_window[0] == first and r.irq_window[1] >= min(v for v in starts if v >= e_hi),
            "noise: SEARCH_DONE window %s, symbol 0 at or after the unshift at %d"
            % (r.irq_window, first))
    t.check(r.status_history[-1] == (first, r.status()), "noise: status history %s"
            % r.status_history)
    print("noise: NOT_FOUND at the slot start %d after the unshift load at %d to %d, "
          "deadline %d" % (first, e_lo, e_hi, deadline))


def open_load(t):
    """A START that meets an open NCO load starts with c = A + 1."""
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, start_count=800)
    t.check(cfg.start_count_run() == 800, "no open load")
    cfg.open_load_at = 700
    t.check(cfg.start_count_run() == 800, "a load whose vector is earlier than c")
    cfg.open_load_at = 1500
    t.check(cfg.start_count_run() == 1501, "open load at 1500")
    t.check(start_vector(N_FFT, cfg.start_count_run()) == 1536, "n0 after the open load")

    # The search still finds its cell with an FLL word in force before n0
    pci, ssb_index, cfo = 411, 3, -12_345.0
    first = 1536 + 2500
    hf_start = first - delta_vectors(N_FFT, ssb_index)
    length = first + 3 * PERIOD + 4 * 15 * N_FFT
    re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, pci, ssb_index, 0, hf_start, length,
                             cfo_hz=cfo, snr_db=6.0, seed=31)
    cfg.bursts = 2
    cfg.period = 0
    cfg.loads_before = [(1500, nco_word(-7_000.0, N_FFT))]
    r = search(re, im, cfg)
    t.check(r.n0 == 1536 and r.registers()["SRCH_START"] == 1536,
            "SRCH_START %d after an open load at 1500" % r.n0)
    t.check(r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index
            and abs(r.cfo_hz - cfo) < 300, "open load: %s PCI %d SSB %d CFO %d"
            % (r.state, r.pci, r.ssb_index, r.cfo_hz))
    print("open load: the search starts at n0 %d and finds PCI %d, CFO %d Hz"
          % (r.n0, r.pci, r.cfo_hz))


def main():
    t = Checks("model_search_half")
    cell(t, "half +11.2 kHz", True, 11_200.0, 21, 733, 6)
    cell(t, "half -29.9 kHz", True, -29_900.0, 22, 58, 1)
    cell(t, "grid +7.3 kHz", False, 7_300.0 + NCO_HZ, 23, 1001, 4)
    no_cell(t)
    open_load(t)
    t.done()


if __name__ == "__main__":
    main()
