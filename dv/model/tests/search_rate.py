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
from pxo_model.search import PERIODS_MS, RESTARTS_RESET, SearchConfig, search, start_vector
from pxo_model.wavegen import Channel, Tdd

N_FFT = 512
N_RB = 40
SSB_CENTER = 200
PERIOD = 0
BURSTS = 4
SNR_DB = -3.0
TARGET = 0.99
CHANNELS = {"awgn": None,
            "fading": Channel(profile="exp", delay_spread_ns=300.0, doppler_hz=100.0)}

# The cell also carries one layer of PDSCH on every other RE and a terminal's own uplink in the
# uplink symbols of DDDSU, 20 dB above the downlink. SSB index 7 would reach the guard symbols
# of the special slot, so that input draws 0 to 6.
INPUTS = ("awgn", "fading", "traffic")
TRAFFIC = Tdd(pattern="DDDSU", uplink="self", uplink_db=20.0)


def search_length(n0, period, bursts=BURSTS, restarts=RESTARTS_RESET):
    """Vectors for a search that uses every allowed round and its slot alignment."""
    return n0 + ((restarts + 1) * (bursts + 3) + 2) * period + 6 * N_FFT


def one_search(job):
    channel_name, index, seed = job
    rng = np.random.default_rng(seed)
    pci = int(rng.integers(0, 1008))
    ssb_index = int(rng.integers(0, 7 if channel_name == "traffic" else 8))
    cfo = float(rng.uniform(-35_000, 35_000))
    period = 30 * N_FFT * PERIODS_MS[PERIOD]
    hf_start = int(rng.integers(0, period))
    start_count = int(rng.integers(0, 4 * N_FFT))
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, period=PERIOD,
                       bursts=BURSTS, start_count=start_count)

    # Enough vectors for every round the search may take
    n0 = start_vector(N_FFT, start_count)
    length = search_length(n0, period)
    re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, pci, ssb_index, PERIOD, hf_start, length,
                             cfo_hz=cfo, channel=CHANNELS.get(channel_name), snr_db=SNR_DB,
                             seed=seed, traffic=TRAFFIC if channel_name == "traffic" else None)
    out = []
    for exact in (True, False):
        r = search(re, im, cfg, exact=exact)
        state = r.state if not r.reason else "%s (%s)" % (r.state, r.reason)
        state += " " + "/".join(x["bursts"] for x in r.rounds)
        state += " restarts %d" % r.restarts
        ok = r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index
        out.append((state, ok, r.cfo_hz - cfo if ok else None))
    return channel_name, index, seed, pci, ssb_index, cfo, out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--searches", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--inputs", default=",".join(INPUTS),
                        help="inputs to run, of %s" % ", ".join(INPUTS))
    parser.add_argument("--first", type=int, default=0,
                        help="index of the first search, to split a run in parts")
    args = parser.parse_args()
    print("search rate: searches %d to %d per channel, FFT %d, %d bursts of %d ms, SNR %.1f dB"
          % (args.first, args.first + args.searches - 1, N_FFT, BURSTS, PERIODS_MS[PERIOD],
             SNR_DB))
    names = args.inputs.split(",")
    jobs = [(name, k, args.seed + 2 * k + (name == "fading") + 100_000 * (name == "traffic"))
            for k in range(args.first, args.first + args.searches) for name in names]
    correct = {name: [0, 0] for name in names}
    errors = {name: ([], []) for name in names}
    done = {name: 0 for name in names}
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
                                             for n in names), flush=True)
    failed = False
    for name in names:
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
    if args.searches < 200 or set(names) != set(INPUTS):
        print("FAIL model_search_rate: %d searches on %s, the target needs 200 on each of %s"
              % (args.searches, ", ".join(names), ", ".join(INPUTS)))
        sys.exit(1)
    if failed:
        print("FAIL model_search_rate: below %.0f%%" % (100 * TARGET))
        sys.exit(1)
    print("PASS model_search_rate")


if __name__ == "__main__":
    main()
