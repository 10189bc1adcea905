#!/usr/bin/env python3
"""Searches on inputs without a cell that end FOUND, at the reset SRCH_THR and MAX_RESTARTS."""

import os

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import multiprocessing
import sys
import time

import numpy as np

import checks  # noqa: F401  (sets the module path)
import search_rate
import search_threshold
import pxo_model.search as srch
from pxo_model.search import PERIODS_MS, SearchConfig, search, start_vector

# Use the plain correlation, the threshold sweep's cache serves repeated factors only
srch.pss_metrics = search_threshold.CACHE.inner

N_FFT = search_rate.N_FFT
T = 30 * N_FFT * PERIODS_MS[search_rate.PERIOD]

# Inputs without a cell: noise, one layer on a flat and on the 300 ns channel, and TDD with a
# terminal's own uplink
KINDS = ("noise", "one_layer_flat", "one_layer", "tdd_uplink")
LIMIT = 1


def one_search(job):
    kind, index, seed = job
    start = time.time()
    start_count = int(np.random.default_rng(seed + 7).integers(0, 4 * N_FFT))
    n0 = start_vector(N_FFT, start_count)
    length = search_rate.search_length(n0, T)
    re, im = search_threshold.make_input(kind, seed, length)
    cfg = SearchConfig(n_fft=N_FFT, n_rb=search_rate.N_RB, ssb_center=search_rate.SSB_CENTER,
                       period=search_rate.PERIOD, bursts=search_rate.BURSTS,
                       start_count=start_count)
    r = search(re, im, cfg, exact=True)
    rounds = "/".join(x["bursts"] or "-" for x in r.rounds)
    return (kind, index, seed, r.state, r.reason, r.restarts, len(r.exclusions), rounds,
            r.pci if r.state == "FOUND" else None, time.time() - start)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--searches", type=int, default=1000, help="searches of each kind")
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=70_000)
    args = parser.parse_args()
    print("search false alarms: searches %d to %d of each of %s, FFT %d, %d bursts of %d ms, "
          "SRCH_THR 0x%04X, MAX_RESTARTS %d"
          % (args.first, args.first + args.searches - 1, ", ".join(KINDS), N_FFT,
             search_rate.BURSTS, PERIODS_MS[search_rate.PERIOD], srch.THR_RESET,
             srch.RESTARTS_RESET), flush=True)

    # Interleave the kinds so that a run stopped early covers each of them
    jobs = [(kind, k, args.seed + 10_000 * n + k)
            for k in range(args.first, args.first + args.searches)
            for n, kind in enumerate(KINDS)]
    done = {kind: 0 for kind in KINDS}
    found = {kind: 0 for kind in KINDS}
    restarted = {kind: 0 for kind in KINDS}
    incomplete = {kind: 0 for kind in KINDS}
    with multiprocessing.Pool(args.jobs) as pool:
        for kind, index, seed, state, reason, restarts, excluded, rounds, pci, seconds in \
                pool.imap_unordered(one_search, jobs):
            done[kind] += 1
            found[kind] += state == "FOUND"
            restarted[kind] += restarts > 0
            incomplete[kind] += state not in ("FOUND", "NOT_FOUND")
            print("search %s %d seed %d: %s (%s), rounds %s, restarts %d, exclusion entries %d%s, %.0f s"
                  % (kind, index, seed, state, reason, rounds or "none", restarts, excluded,
                     "" if pci is None else ", PCI %d" % pci, seconds), flush=True)
            if sum(done.values()) % 20 == 0:
                print("so far: " + ", ".join("%s %d FOUND of %d" % (k, found[k], done[k])
                                             for k in KINDS), flush=True)
    failed = False
    for kind in KINDS:
        print("result %s: %d of %d searches FOUND, %d returned to acquisition, %d incomplete, "
              "target at most %d in 1,000" % (kind, found[kind], done[kind], restarted[kind],
                                              incomplete[kind], LIMIT))
        failed |= found[kind] > LIMIT * done[kind] / 1000 or incomplete[kind] > 0
    if args.searches < 1000:
        print("FAIL model_search_false: %d searches of each kind, the target needs 1,000"
              % args.searches)
        sys.exit(1)
    if failed:
        print("FAIL model_search_false: more than %d in 1,000 searches FOUND, or a search "
              "incomplete" % LIMIT)
        sys.exit(1)
    print("PASS model_search_false")


if __name__ == "__main__":
    main()
