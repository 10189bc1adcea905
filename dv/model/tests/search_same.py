#!/usr/bin/env python3
"""Every output field of the search model on the statistics inputs, against a recorded run."""

import os

# Keep BLAS to one thread, the machine is shared
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import dataclasses
import hashlib
import json
import multiprocessing
import sys
import time

import numpy as np

import checks  # noqa: F401  (sets the module path)
import search_false
import search_rate
import search_threshold
from search_wave import search_waveform
from pxo_model.search import PERIODS_MS, SearchConfig, search, start_vector

RATE_KINDS = search_rate.INPUTS
FALSE_KINDS = search_false.KINDS


def canonical(value):
    """A JSON value that changes whenever any number of ``value`` changes."""
    if dataclasses.is_dataclass(value):
        return {f.name: canonical(getattr(value, f.name)) for f in dataclasses.fields(value)}
    if isinstance(value, dict):
        return {str(k): canonical(v) for k, v in sorted(value.items(), key=lambda kv: str(kv[0]))}
    if isinstance(value, (list, tuple)):
        return [canonical(v) for v in value]
    if isinstance(value, np.ndarray):
        return [str(value.dtype), list(value.shape), canonical(value.tolist())]
    if isinstance(value, (bool, np.bool_)):
        return bool(value)
    if isinstance(value, (int, np.integer)):
        return int(value)
    if isinstance(value, (float, np.floating)):
        return repr(float(value))
    if isinstance(value, (complex, np.complexfloating)):
        return [repr(float(value.real)), repr(float(value.imag))]
    if value is None or isinstance(value, str):
        return value
    raise TypeError("no canonical form for %r" % type(value))


def digests(result):
    """SHA-1 of every field of a SearchResult, and of its registers."""
    out = {}
    for f in dataclasses.fields(result):
        text = json.dumps(canonical(getattr(result, f.name)), sort_keys=True)
        out[f.name] = hashlib.sha1(text.encode()).hexdigest()
    out["registers()"] = hashlib.sha1(json.dumps(canonical(result.registers()),
                                                 sort_keys=True).encode()).hexdigest()
    return out


def combined(fields):
    """One digest of every field digest."""
    return hashlib.sha1(json.dumps(fields, sort_keys=True).encode()).hexdigest()


def rate_input(kind, seed):
    """Samples and configuration of search_rate's search for this seed."""
    rng = np.random.default_rng(seed)
    pci = int(rng.integers(0, 1008))
    ssb_index = int(rng.integers(0, 7 if kind == "traffic" else 8))
    cfo = float(rng.uniform(-35_000, 35_000))
    period = 30 * search_rate.N_FFT * PERIODS_MS[search_rate.PERIOD]
    hf_start = int(rng.integers(0, period))
    start_count = int(rng.integers(0, 4 * search_rate.N_FFT))
    cfg = SearchConfig(n_fft=search_rate.N_FFT, n_rb=search_rate.N_RB,
                       ssb_center=search_rate.SSB_CENTER, period=search_rate.PERIOD,
                       bursts=search_rate.BURSTS, start_count=start_count)
    n0 = start_vector(search_rate.N_FFT, start_count)
    re, im = search_waveform(search_rate.N_FFT, search_rate.N_RB, search_rate.SSB_CENTER, pci,
                             ssb_index, search_rate.PERIOD, hf_start,
                             search_rate.search_length(n0, period), cfo_hz=cfo,
                             channel=search_rate.CHANNELS.get(kind), snr_db=search_rate.SNR_DB,
                             seed=seed,
                             traffic=search_rate.TRAFFIC if kind == "traffic" else None)
    return re, im, cfg


def false_input(kind, seed):
    """Samples and configuration of search_false's search for this seed."""
    start_count = int(np.random.default_rng(seed + 7).integers(0, 4 * search_rate.N_FFT))
    n0 = start_vector(search_rate.N_FFT, start_count)
    re, im = search_threshold.make_input(kind, seed, search_rate.search_length(n0,
                                                                             search_false.T))
    cfg = SearchConfig(n_fft=search_rate.N_FFT, n_rb=search_rate.N_RB,
                       ssb_center=search_rate.SSB_CENTER, period=search_rate.PERIOD,
                       bursts=search_rate.BURSTS, start_count=start_count)
    return re, im, cfg


def seeds_of(kind, count):
    """The seeds that the statistics targets give their first searches of this kind."""
    if kind in RATE_KINDS:
        return [1000 + 2 * k + (kind == "fading") + 100_000 * (kind == "traffic")
                for k in range(count)]
    n = FALSE_KINDS.index(kind)
    return [70_000 + 10_000 * n + k for k in range(count)]


def one_job(job):
    kind, seed, inputs_only = job
    start = time.time()
    if kind in RATE_KINDS:
        re, im, cfg = rate_input(kind, seed)
        modes = (True, False)
    else:
        re, im, cfg = false_input(kind, seed)
        modes = (True,)
    samples = hashlib.sha1(np.ascontiguousarray(re).tobytes() + np.ascontiguousarray(im).tobytes())
    out = dict(input=dict(state="%d vectors" % re.shape[1], reason="",
                          fields=dict(samples=samples.hexdigest())))
    if inputs_only:
        modes = ()
    for exact in modes:
        r = search(re, im, cfg, exact=exact)
        out["model" if exact else "twin"] = dict(state=r.state, reason=r.reason,
                                                 fields=digests(r))
    return kind, seed, out, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=10, help="searches of each kind")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--kinds", default=",".join(RATE_KINDS + FALSE_KINDS))
    parser.add_argument("--record", help="write the digests to this file")
    parser.add_argument("--against", help="compare with the digests of this file")
    parser.add_argument("--inputs-only", action="store_true",
                        help="record or compare the input samples alone")
    parser.add_argument("--compact", action="store_true",
                        help="record one digest a search and mode, without the field digests")
    args = parser.parse_args()
    kinds = args.kinds.split(",")
    jobs = [(kind, seed, args.inputs_only) for kind in kinds
            for seed in seeds_of(kind, args.seeds)]
    print("search same: %d searches on %s" % (len(jobs), ", ".join(kinds)), flush=True)
    results = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for kind, seed, out, seconds in pool.imap_unordered(one_job, jobs):
            results["%s %d" % (kind, seed)] = out
            print("search %s seed %d: %s, %.1f s" % (
                kind, seed, ", ".join("%s %s" % (k, v["state"]) for k, v in out.items()),
                seconds), flush=True)
    for out in results.values():
        for entry in out.values():
            entry["digest"] = combined(entry["fields"])
            if args.compact:
                del entry["fields"]
    if args.record:
        with open(args.record, "w") as handle:
            json.dump(dict(generator="dv/model/tests/search_same.py --record",
                           searches=results), handle, indent=1, sort_keys=True)
        print("recorded %d searches in %s" % (len(results), args.record))
    if not args.against:
        if not args.record:
            print("FAIL model_search_same: nothing to compare against")
            sys.exit(1)
        return
    with open(args.against) as handle:
        recorded = json.load(handle)
    recorded = recorded.get("searches", recorded)
    differences = 0
    for key, out in sorted(results.items()):
        if key not in recorded:
            print("missing in the record: %s" % key)
            differences += 1
            continue
        for mode, entry in out.items():
            old = recorded[key].get(mode)
            if old is None and mode == "input":
                continue
            if old is None:
                print("%s %s: not in the record" % (key, mode))
                differences += 1
                continue
            if "fields" in old and "fields" in entry:
                changed = sorted(name for name in set(old["fields"]) | set(entry["fields"])
                                 if old["fields"].get(name) != entry["fields"].get(name))
            else:
                changed = [] if old.get("digest", combined(old.get("fields", {}))) \
                    == entry["digest"] else ["one or more"]
            if changed:
                differences += 1
                print("%s %s: fields differ: %s (was %s, now %s)" % (
                    key, mode, ", ".join(changed), old["state"], entry["state"]))
    print("compared %d searches, %d with a difference" % (len(results), differences))
    if differences:
        print("FAIL model_search_same")
        sys.exit(1)
    print("PASS model_search_same")


if __name__ == "__main__":
    main()
