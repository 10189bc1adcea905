#!/usr/bin/env python3
"""False alarms of the PSS detector and the search target at several SRCH_THR factors."""

import os

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import hashlib
import math
import multiprocessing
import sys

import numpy as np
from scipy.stats import chi2

import checks  # noqa: F401  (sets the module path)
import search_rate
from search_wave import search_waveform
import pxo_model.search as srch
from pxo_model.common import SC_PER_RB, sample_rate, slot_vectors
from pxo_model.search import PERIODS_MS, SearchConfig, delta_vectors, search, start_vector
from pxo_model.wavegen import Channel, Tdd, fading_gains, ofdm_modulate, qam_map

N_FFT = search_rate.N_FFT
N_RB = search_rate.N_RB
SSB_CENTER = search_rate.SSB_CENTER
PERIOD = search_rate.PERIOD
BURSTS = search_rate.BURSTS
D = N_FFT // 128
T = 30 * N_FFT * PERIODS_MS[PERIOD]
FS = sample_rate(N_FFT)

# Candidate factors of SRCH_THR, and the finer ladder where noise alone gives detections
CANDIDATES = (0x0900, 0x0A00, srch.THR_RESET, 0x0C00)
LADDER = (0x0500, 0x0580, 0x0600, 0x0680, 0x0700, 0x0800) + CANDIDATES
LADDER = tuple(sorted(set(LADDER)))

# Inputs without an SSB, each at the length of one four-burst search
FADING = Channel(profile="exp", delay_spread_ns=300.0, doppler_hz=100.0)
FLAT = Channel(profile="flat", doppler_hz=100.0)
INPUTS = {
    "noise": dict(),
    "traffic": dict(snr_db=10.0),
    "traffic_low": dict(snr_db=-3.0),
    "one_layer": dict(snr_db=10.0, layers=1),
    "one_layer_flat": dict(snr_db=10.0, layers=1, channel=FLAT),
    "tdd_gaps": dict(snr_db=20.0, tdd=Tdd(pattern="DDDSU", uplink_db=None)),
    "tdd_uplink_noise": dict(snr_db=10.0, tdd=Tdd(pattern="DDDSU", uplink="noise",
                                                   uplink_db=20.0)),
    "tdd_uplink": dict(snr_db=10.0, tdd=Tdd(pattern="DDDSU", uplink="self", uplink_db=20.0)),
}


# Reuse the correlation of one input across the factors
class MetricCache:
    def __init__(self):
        self.store = {}
        self.inner = srch.pss_metrics

    def __call__(self, y, exact=True, sequences=(0, 1, 2)):
        key = (hashlib.sha1(np.ascontiguousarray(y).tobytes()).hexdigest(), exact,
               tuple(sequences))
        if key not in self.store:
            if len(self.store) > 4:
                self.store.clear()
            self.store[key] = self.inner(y, exact, sequences)
        return self.store[key]


CACHE = MetricCache()
srch.pss_metrics = CACHE


def quantize(rx, backoff_db=15.0):
    rms = math.sqrt(np.mean(np.abs(rx) ** 2))
    scale = 2 ** 15 * 10 ** (-backoff_db / 20) / rms
    re = np.clip(np.rint(rx.real * scale), -32767, 32767).astype(np.int64)
    im = np.clip(np.rint(rx.imag * scale), -32767, 32767).astype(np.int64)
    return re, im


def traffic_input(length, rng, snr_db, tdd=None, layers=4, channel=FADING):
    """64QAM downlink on every RE of the carrier, through the channel."""
    per_slot = slot_vectors(N_FFT)
    n_sc = SC_PER_RB * N_RB
    slots = -(-length // per_slot) + 1
    first = int(rng.integers(0, 20))
    delays, gains = fading_gains(channel, N_FFT, layers,
                                 [k * per_slot / FS for k in range(slots)], rng)
    depth = int(delays.max())
    offset = int(rng.integers(0, per_slot))
    rx = np.zeros((4, slots * per_slot + depth), dtype=np.complex128)
    uplink = []
    for k in range(slots):
        bits = rng.integers(0, 2, (layers * 14 * n_sc, 6))
        grid = qam_map(bits, 6).reshape(layers, 14, n_sc) / math.sqrt(layers)
        if tdd is not None:
            tdd.apply(grid, first + k)
        tx = ofdm_modulate(grid, N_FFT, first + k)
        lo = k * per_slot
        for a in range(4):
            for t, delay in enumerate(delays):
                rx[a, lo + delay:lo + delay + per_slot] += gains[a, :, t, k] @ tx
    sigma = math.sqrt(10 ** (-snr_db / 10) / N_FFT / 2)
    rx += sigma * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))
    if tdd is not None and tdd.uplink_db is not None:
        power = float(np.mean(np.abs(rx) ** 2))
        for k in range(slots):
            part = tdd.uplink_content(N_FFT, N_RB, 4, first + k, power, rng)
            if part is not None:
                lo = k * per_slot
                hi = min(rx.shape[1], lo + part.shape[1])
                rx[:, lo:hi] += part[:, :hi - lo]
    return quantize(rx[:, offset:offset + length])


def make_input(kind, seed, length):
    rng = np.random.default_rng(seed)
    spec = INPUTS[kind]
    if kind == "noise":
        rx = rng.standard_normal((4, length)) + 1j * rng.standard_normal((4, length))
        return quantize(rx)
    return traffic_input(length, rng, spec["snr_db"], spec.get("tdd"), spec.get("layers", 4),
                         spec.get("channel", FADING))


def detections_at(candidate, window, factor, armed):
    """Best samples of the detections with the first-detection rule held at one factor."""
    above = np.flatnonzero(4096 * candidate[armed:] > factor * window[armed:]) + armed
    out = []
    position = armed
    count = candidate.size
    while True:
        later = above[above >= position]
        if later.size == 0:
            return out
        best = int(later[0])
        while True:
            stretch = candidate[best + 1:min(count, best + 128)]
            larger = np.flatnonzero(stretch > candidate[best])
            if larger.size == 0:
                break
            best = best + 1 + int(larger[0])
        if best + 127 >= count:
            return out
        out.append(best)
        position = best + 128


def alarm_job(job):
    kind, index, seed = job
    start_count = int(np.random.default_rng(seed + 7).integers(0, 4 * N_FFT))
    n0 = start_vector(N_FFT, start_count)
    length = search_rate.search_length(n0, T)
    re, im = make_input(kind, seed, length)

    # Candidate and window energy of every decimated sample
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, period=PERIOD,
                       bursts=BURSTS, start_count=start_count)
    x = srch.ingress_loaded(re, im, cfg, [], True)
    y = srch.decimate(srch.ssb_shift(x, cfg, n0, True), N_FFT, True)
    metric, power = srch.pss_metrics(y, True)
    count = metric.shape[0]
    candidate = metric.reshape(count, -1).max(axis=1)
    energy = np.concatenate([[0], np.cumsum(power.astype(np.int64))])
    j = np.arange(count)
    window = energy[j + 1] - energy[np.maximum(j - 127, 0)]
    armed = 256
    ratio = 4096.0 * metric[armed:].astype(np.float64) / window[armed:, None, None]

    # Detections at the held factor, and the first one inside the acquisition window
    deadline = 2 * T // D
    ladder = {}
    for factor in LADDER:
        best = detections_at(candidate, window, factor, armed)
        ladder[factor] = (len(best), bool(best) and best[0] + 127 <= deadline)

    # Whole searches at the candidate factors
    outcomes = {}
    for factor in CANDIDATES:
        cfg.thr = factor
        r = search(re, im, cfg, exact=True)
        late = r.end_at is not None and r.end_at > n0 + 2 * T + tick_slack()
        outcomes[factor] = (r.state, r.reason, late, r.pci if r.state == "FOUND" else None)
    seconds = (count - armed) * D / FS
    return (kind, index, seed, seconds, float(ratio.mean()), float(ratio.max()),
            ladder, outcomes)


def tick_slack():
    return srch.tick_vectors(N_FFT, srch.TICK_LATENCY)


def true_pss(hf_start, ssb_index, at):
    """Distance from ``at`` to the nearest PSS of the cell, in vectors."""
    first = hf_start + delta_vectors(N_FFT, ssb_index)
    k = round((at - first) / T)
    return at - (first + k * T)


def target_job(job):
    channel_name, index, seed = job
    rng = np.random.default_rng(seed)
    pci = int(rng.integers(0, 1008))
    ssb_index = int(rng.integers(0, 8))
    cfo = float(rng.uniform(-35_000, 35_000))
    hf_start = int(rng.integers(0, T))
    start_count = int(rng.integers(0, 4 * N_FFT))
    cfg = SearchConfig(n_fft=N_FFT, n_rb=N_RB, ssb_center=SSB_CENTER, period=PERIOD,
                       bursts=BURSTS, start_count=start_count)
    n0 = start_vector(N_FFT, start_count)
    length = search_rate.search_length(n0, T)
    re, im = search_waveform(N_FFT, N_RB, SSB_CENTER, pci, ssb_index, PERIOD, hf_start, length,
                             cfo_hz=cfo, channel=search_rate.CHANNELS[channel_name],
                             snr_db=search_rate.SNR_DB, seed=seed)
    out = {}
    for factor in CANDIDATES:
        cfg.thr = factor
        r = search(re, im, cfg, exact=True)
        ok = r.state == "FOUND" and r.pci == pci and r.ssb_index == ssb_index
        false_acq = r.acq is not None and abs(true_pss(hf_start, ssb_index,
                                                       r.acq["pss_at"])) > 8 * D
        out[factor] = (ok, r.state, r.reason, false_acq,
                       None if r.acq is None else (r.acq["pss_at"] - n0) // T)
    return channel_name, index, seed, out


def run_alarm(args, pool):
    print("false alarms: %d inputs of each kind, %d vectors each, factors %s"
          % (args.inputs, search_rate.search_length(start_vector(N_FFT, 0), T),
             ", ".join("0x%04X" % f for f in LADDER)), flush=True)
    jobs = [(kind, k, args.seed + 1000 * n + k) for n, kind in enumerate(INPUTS)
            for k in range(args.inputs)]
    totals = {kind: dict(seconds=0.0, means=[], peak=0.0, inputs=0,
                         detections={f: 0 for f in LADDER}, acquired={f: 0 for f in LADDER},
                         found={f: 0 for f in CANDIDATES}, late={f: 0 for f in CANDIDATES})
              for kind in INPUTS}
    for kind, index, seed, seconds, mean, peak, ladder, outcomes in \
            pool.imap_unordered(alarm_job, jobs):
        t = totals[kind]
        t["inputs"] += 1
        t["seconds"] += seconds
        t["means"].append(mean)
        t["peak"] = max(t["peak"], peak)
        for factor, (count, acquired) in ladder.items():
            t["detections"][factor] += count
            t["acquired"][factor] += acquired
        for factor, (state, reason, late, pci) in outcomes.items():
            t["found"][factor] += state == "FOUND"
            t["late"][factor] += late
        print("input %s %d seed %d: mean %.1f, largest %.0f, detections %s; searches %s"
              % (kind, index, seed, mean, peak,
                 " ".join("%X:%d" % (f, c) for f, (c, _) in ladder.items()),
                 " ".join("%X:%s%s" % (f, s, " late" if late else "")
                          for f, (s, _, late, _) in outcomes.items())), flush=True)

    # Rates, and the chi-square law of eight degrees of freedom at the measured mean
    failed = False
    print("per-metric law: 2^12 M / W = mean x chi2(8) / 8 on noise alone")
    for kind, t in totals.items():
        mean = float(np.mean(t["means"]))
        print("result %s: %d inputs, %.3f s after arming, mean of 2^12 M / W %.1f, "
              "largest %.0f" % (kind, t["inputs"], t["seconds"], mean, t["peak"]))
        for factor in LADDER:
            count = t["detections"][factor]
            rate = count / t["seconds"]
            bound = 3.0 / t["seconds"] if count == 0 else None
            single = chi2.sf(8.0 * factor / mean, 8)
            law = 15 * single * FS / D
            text = ("  factor 0x%04X: %d detections, %s per s measured, %.3g per s by the law, "
                    "%d of %d searches acquire on it inside 2T"
                    % (factor, count, "%.3g" % rate if bound is None else "below %.3g" % bound,
                       law, t["acquired"][factor], t["inputs"]))
            if factor in CANDIDATES:
                text += ", FOUND %d, longer %d" % (t["found"][factor], t["late"][factor])
                failed |= t["found"][factor] > 0
            print(text)
    return failed


def run_target(args, pool):
    print("search target: %d searches per channel at factors %s, bit-true model"
          % (args.searches, ", ".join("0x%04X" % f for f in CANDIDATES)), flush=True)
    jobs = [(name, k, args.seed_target + 2 * k + (name == "fading"))
            for k in range(args.searches) for name in search_rate.CHANNELS]
    correct = {name: {f: 0 for f in CANDIDATES} for name in search_rate.CHANNELS}
    false_acq = {name: {f: 0 for f in CANDIDATES} for name in search_rate.CHANNELS}
    wrong = {name: {f: 0 for f in CANDIDATES} for name in search_rate.CHANNELS}
    done = {name: 0 for name in search_rate.CHANNELS}
    for name, index, seed, out in pool.imap_unordered(target_job, jobs):
        done[name] += 1
        for factor, (ok, state, reason, fa, period) in out.items():
            correct[name][factor] += ok
            false_acq[name][factor] += fa
            wrong[name][factor] += state == "FOUND" and not ok
        print("search %s %d seed %d: %s" % (
            name, index, seed, " ".join(
                "%X:%s%s%s" % (f, "ok" if ok else state, " false-acq" if fa else "",
                               "" if period is None else " acq-period %d" % period)
                for f, (ok, state, reason, fa, period) in out.items())), flush=True)
    failed = False
    for name in search_rate.CHANNELS:
        for factor in CANDIDATES:
            share = correct[name][factor] / done[name]
            print("result %s factor 0x%04X: %d/%d (%.1f%%) correct, %d false acquisitions, "
                  "%d FOUND wrong, target %.0f%%"
                  % (name, factor, correct[name][factor], done[name], 100 * share,
                     false_acq[name][factor], wrong[name][factor], 100 * search_rate.TARGET))
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--part", choices=("alarm", "target", "all"), default="all")
    parser.add_argument("--inputs", type=int, default=24, help="inputs of each kind")
    parser.add_argument("--searches", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=5000)
    parser.add_argument("--seed-target", type=int, default=1000)
    args = parser.parse_args()
    failed = False
    with multiprocessing.Pool(args.jobs) as pool:
        if args.part in ("target", "all"):
            failed |= run_target(args, pool)
        if args.part in ("alarm", "all"):
            failed |= run_alarm(args, pool)
    name = os.environ.get("PXO_TEST", "model_search_threshold")
    if failed:
        print("FAIL %s: a search without a cell ended FOUND" % name)
        sys.exit(1)
    print("PASS %s" % name)


if __name__ == "__main__":
    main()
