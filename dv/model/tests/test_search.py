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
from search_wave import search_waveform, true_pss_at
from pxo_model.search import (SearchConfig, cordic_angle, fir_taps, pbch_dmrs,
                              pbch_dmrs_positions, pss_sequence, pss_waveform, search,
                              sss_sequence)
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


def check_not_found(t):
    n_fft = 512
    cfg = SearchConfig(n_fft=n_fft, n_rb=40, ssb_center=200, period=0, bursts=4)
    rng = np.random.default_rng(9)
    length = 3 * 30 * n_fft * 5
    re = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    im = np.rint(rng.standard_normal((4, length)) * 2000).astype(np.int64)
    for exact in (True, False):
        r = search(re, im, cfg, exact=exact)
        print("noise %s: state %s" % ("model" if exact else "twin", r.state))
        t.check(r.state == "NOT_FOUND", "noise alone gives %s" % r.state)


def main():
    t = Checks("model_search")
    check_sequences(t)
    check_tables(t)
    check_found(t, 1, 501, 3, 23_400.0, 20_000, 10.0, 0)
    check_found(t, 2, 17, 6, -34_000.0, 61_111, 0.0, 1000)
    check_found(t, 3, 1007, 0, 4_000.0, 3_000, -3.0, 77)
    check_not_found(t)
    t.done()


if __name__ == "__main__":
    main()
