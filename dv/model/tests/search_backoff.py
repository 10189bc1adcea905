#!/usr/bin/env python3
"""SSB index and PBCH metric with the FFT window backed off by half the cyclic prefix."""

import math
import os

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

from checks import Checks
from search_wave import search_waveform
from pxo_model.search import PERIODS_MS, SearchConfig, search, start_vector

N_FFT = 512
N_RB = 40
SSB_CENTER = 200
SNR_DB = -3.0
SEARCHES = 8
LOSS_DB = 0.5


def main():
    t = Checks("model_search_backoff")
    backoff = 9 * N_FFT // 256
    period = 30 * N_FFT * PERIODS_MS[0]
    print("backoff: %d searches on AWGN at %.1f dB, BACKOFF %d of a %d-sample CP"
          % (SEARCHES, SNR_DB, backoff, 9 * N_FFT // 128))
    wrong = []
    lossy = []
    for k in range(SEARCHES):
        seed = 5000 + k
        rng = np.random.default_rng(seed)
        pci = int(rng.integers(0, 1008))
        ssb_index = int(rng.integers(0, 8))
        cfo = float(rng.uniform(-35_000, 35_000))
        hf_start = int(rng.integers(0, period))
        start_count = int(rng.integers(0, 4 * N_FFT))
        length = start_vector(N_FFT, start_count) + 5 * period + 6 * N_FFT
        re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, pci, ssb_index, 0, hf_start, length,
                                 cfo_hz=cfo, snr_db=SNR_DB, seed=seed)
        cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, period=0, bursts=4,
                           start_count=start_count, backoff=backoff)

        # Reference metric of the same waveform with the smallest back-off
        cfg_one = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, period=0,
                               bursts=4, start_count=start_count, backoff=1)
        reference = search(re, im, cfg_one, exact=True)
        for exact in (True, False):
            r = search(re, im, cfg, exact=exact)
            ok = r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index
            loss = None
            if ok and reference.state == "FOUND" and r.pbch_metric > 0:
                loss = 10 * math.log10(float(reference.pbch_metric) / float(r.pbch_metric))
            print("search seed %d %s: %s PCI %d (%d) SSB %d (%d) %s, PBCH metric %.0f against "
                  "%.0f at BACKOFF 1, loss %s"
                  % (seed, "model" if exact else "twin", r.state, r.pci, pci, r.ssb_index,
                     ssb_index, "ok" if ok else "wrong", float(r.pbch_metric),
                     float(reference.pbch_metric),
                     "none" if loss is None else "%.2f dB" % loss), flush=True)
            if not ok:
                wrong.append((seed, exact))
            elif loss is None or loss > LOSS_DB:
                lossy.append((seed, exact, loss))
    t.check(not wrong, "%d of %d searches wrong with BACKOFF %d: %s"
            % (len(wrong), 2 * SEARCHES, backoff, wrong))
    t.check(not lossy, "%d searches lose more than %.1f dB of PBCH metric against BACKOFF 1: %s"
            % (len(lossy), LOSS_DB, lossy))
    t.done()


if __name__ == "__main__":
    main()
