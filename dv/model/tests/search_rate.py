#!/usr/bin/env python3
"""Correct PCI and SSB index over random searches, bit-true model beside its twin."""

import os

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import math
import multiprocessing
import sys

import numpy as np

import checks  # noqa: F401  (sets the module path)
from search_wave import search_waveform
from pxo_model.search import PERIODS_MS, SearchConfig, search, start_vector
from pxo_model.wavegen import Channel

N_FFT = 512
N_RB = 40
SSB_CENTER = 200
PERIOD = 0
BURSTS = 4
SNR_DB = -3.0
TARGET = 0.99
CHANNELS = {"awgn": None,
            "fading": Channel(profile="exp", delay_spread_ns=300.0, doppler_hz=100.0)}


def one_search(job):
    channel_name, index, seed = job
    rng = np.random.default_rng(seed)
    pci = int(rng.integers(0, 1008))
    ssb_index = int(rng.integers(0, 8))
    cfo = float(rng.uniform(-35_000, 35_000))
    period = 30 * N_FFT * PERIODS_MS[PERIOD]
    hf_start = int(rng.integers(0, period))
    start_count = int(rng.integers(0, 4 * N_FFT))
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, period=PERIOD,
                       bursts=BURSTS, start_count=start_count)

    # Enough vectors for an acquisition at the last chance and every confirmation
    n0 = start_vector(N_FFT, start_count)
    length = n0 + (BURSTS + 1) * period + 6 * N_FFT
    re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, pci, ssb_index, PERIOD, hf_start, length,
                             cfo_hz=cfo, channel=CHANNELS[channel_name], snr_db=SNR_DB,
                             seed=seed)
    out = []
    for exact in (True, False):
        r = search(re, im, cfg, exact=exact)
        state = r.state if not r.reason else "%s (%s)" % (r.state, r.reason)
        state += " " + "".join(e["outcome"][0] for e in r.burst_log)
        ok = r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index
        out.append((state, ok, r.cfo_hz - cfo if ok else None))
    return channel_name, index, seed, pci, ssb_index, cfo, out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--searches", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--first", type=int, default=0,
                        help="index of the first search, to split a run in parts")
    args = parser.parse_args()
    print("search rate: searches %d to %d per channel, FFT %d, %d bursts of %d ms, SNR %.1f dB"
          % (args.first, args.first + args.searches - 1, N_FFT, BURSTS, PERIODS_MS[PERIOD],
             SNR_DB))
    jobs = [(name, k, args.seed + 2 * k + (name == "fading"))
            for k in range(args.first, args.first + args.searches) for name in CHANNELS]
    correct = {name: [0, 0] for name in CHANNELS}
    errors = {name: ([], []) for name in CHANNELS}
    done = {name: 0 for name in CHANNELS}
    with multiprocessing.Pool(args.jobs) as pool:
        for name, index, seed, pci, ssb, cfo, out in pool.imap_unordered(one_search, jobs):
            done[name] += 1
            for k, (state, ok, error) in enumerate(out):
                correct[name][k] += ok
                if ok:
                    errors[name][k].append(error)
            print("search %s %d seed %d PCI %d SSB %d CFO %.0f: model %s %s, twin %s %s, "
                  "CFO error %s" % (name, index, seed, pci, ssb, cfo, out[0][0],
                                    "ok" if out[0][1] else "wrong", out[1][0],
                                    "ok" if out[1][1] else "wrong",
                                    "%.0f Hz" % out[0][2] if out[0][1] else "none"), flush=True)
            if sum(done.values()) % 20 == 0:
                print("so far: " + ", ".join("%s model %d/%d twin %d/%d"
                                             % (n, correct[n][0], done[n], correct[n][1], done[n])
                                             for n in CHANNELS), flush=True)
    failed = False
    for name in CHANNELS:
        model = correct[name][0] / done[name]
        twin = correct[name][1] / done[name]
        print("result %s: model %d/%d (%.1f%%), twin %d/%d (%.1f%%), target %.0f%%"
              % (name, correct[name][0], done[name], 100 * model, correct[name][1], done[name],
                 100 * twin, 100 * TARGET))
        failed |= model < TARGET
        for k, label in enumerate(("model", "twin")):
            e = np.abs(np.array(errors[name][k]))
            if e.size:
                print("CFO error %s %s: rms %.0f Hz, largest %.0f Hz, %d above 1 kHz (no target)"
                      % (name, label, math.sqrt(float(np.mean(e ** 2))), e.max(),
                         int((e > 1000).sum())))
    if args.searches < 200:
        print("FAIL model_search_rate: %d searches per channel, the target needs 200"
              % args.searches)
        sys.exit(1)
    if failed:
        print("FAIL model_search_rate: below %.0f%%" % (100 * TARGET))
        sys.exit(1)
    print("PASS model_search_rate")


if __name__ == "__main__":
    main()
