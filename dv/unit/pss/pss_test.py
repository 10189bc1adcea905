#!/usr/bin/env python3
"""PSS detector unit test against a direct NumPy evaluation of the unit page."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import unit_run  # noqa: E402
from unit_run import CheckError  # noqa: E402

SIZE_CODES = {512: 0, 1024: 1, 2048: 2, 4096: 3}
SIM_TIMEOUT = 1800
START_LEAD = 32
ARM = 256
WINDOW = 128
PEAK_BACK = 131
THR_SHIFT = 12


# Arithmetic of the microarchitecture page, on int64 arrays
def rnd(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    limit = (1 << (width - 1)) - 1
    return np.clip(value, -limit, limit)


# Reference tables from the page's formulas
def sincos_table():
    index = np.arange(1024)
    cos = np.floor(32767 * np.cos(2 * np.pi * index / 4096) + 0.5).astype(np.int64)
    sin = np.floor(32767 * np.sin(2 * np.pi * index / 4096) + 0.5).astype(np.int64)
    return cos, sin


def decimation_filter(fft):
    decim = fft // 128
    length = 8 * decim
    i = np.arange(length)
    window = 0.54 - 0.46 * np.cos(2 * np.pi * i / (length - 1))
    cutoff = 23 * (4096 // fft) / 1024
    shape = window * np.sinc(2 * cutoff * (i - (length - 1) / 2))
    gain = 19 - int(math.log2(4096 // fft))
    return np.floor((1 << gain) * shape / shape.sum() + 0.5).astype(np.int64), gain


def pss_d(n_id2):
    x = np.zeros(127, dtype=np.int64)
    x[:7] = [0, 1, 1, 0, 1, 1, 1]
    for i in range(120):
        x[i + 7] = (x[i + 4] + x[i]) % 2
    m = (np.arange(127) + 43 * n_id2) % 127
    return 1 - 2 * x[m]


def pss_reference(n_id2):
    n = np.arange(128)
    sc = np.arange(127) - 63
    wave = (pss_d(n_id2)[None, :] * np.exp(2j * np.pi * np.outer(n, sc) / 128)).sum(axis=1)
    re = np.floor(6 * wave.real + 0.5).astype(np.int64)
    im = np.floor(6 * wave.imag + 0.5).astype(np.int64)
    return re, im


# Evaluate the page for one case
# Evaluate the front of the page for one run: metrics M[j][u][h] and window energies W[j]
def front(case, vectors, offset, n0):
    fft = case["fft"]
    step = 4096 // fft
    decim = fft // 128
    x = vectors[offset:]
    count = x.shape[0]

    # Shift to DC
    shift = case["ssb_center"] - 1 - 6 * case["n_rb"]
    phase_step = (shift * step) % 4096
    k = (np.arange(count, dtype=np.int64) * phase_step) % 4096
    cos_t, sin_t = sincos_table()
    c = cos_t[k % 1024]
    s = sin_t[k % 1024]
    quadrant = k >> 10
    big_c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    big_s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    xr = x.real.astype(np.int64)
    xi = x.imag.astype(np.int64)
    vr = sat(rnd(xr * big_c[:, None] + xi * big_s[:, None], 15), 16)
    vi = sat(rnd(xi * big_c[:, None] - xr * big_s[:, None], 15), 16)

    # Filter and decimate
    taps, gain = decimation_filter(fft)
    samples = (count - 1) // decim + 1
    yr = np.zeros((samples, 4), dtype=np.int64)
    yi = np.zeros((samples, 4), dtype=np.int64)
    for a in range(4):
        full_r = np.convolve(vr[:, a], taps)
        full_i = np.convolve(vi[:, a], taps)
        idx = np.arange(samples) * decim
        yr[:, a] = sat(rnd(full_r[idx], gain - 1), 16)
        yi[:, a] = sat(rnd(full_i[idx], gain - 1), 16)

    # Partial sums over the 128-sample windows
    pad_r = np.vstack([np.zeros((127, 4), dtype=np.int64), yr])
    pad_i = np.vstack([np.zeros((127, 4), dtype=np.int64), yi])
    metric = np.zeros((samples, 3, 5), dtype=np.int64)
    for u in range(3):
        qr, qi = pss_reference(u)
        for a in range(4):
            win_r = np.lib.stride_tricks.sliding_window_view(pad_r[:, a], 128)
            win_i = np.lib.stride_tricks.sliding_window_view(pad_i[:, a], 128)
            parts = []
            for p in range(4):
                sl = slice(32 * p, 32 * p + 32)
                pr = win_r[:, sl] @ qr[sl] + win_i[:, sl] @ qi[sl]
                pi = win_i[:, sl] @ qr[sl] - win_r[:, sl] @ qi[sl]
                parts.append((pr, pi))
            for hi, h in enumerate(range(-2, 3)):
                cr = np.zeros(samples, dtype=np.int64)
                ci = np.zeros(samples, dtype=np.int64)
                for p in range(4):
                    r = (-h * p) % 8
                    zr, zi = parts[p]
                    if r % 2:
                        zr, zi = rnd((zr - zi) * 23170, 15), rnd((zr + zi) * 23170, 15)
                        r -= 1
                    for _ in range(r // 2):
                        zr, zi = -zi, zr
                    cr += zr
                    ci += zi
                zq_r = sat(rnd(cr, 8), 20)
                zq_i = sat(rnd(ci, 8), 20)
                metric[:, u, hi] += zq_r * zq_r + zq_i * zq_i

    # Energy of the 128 correlated samples
    power = (yr * yr + yi * yi).sum(axis=1)
    window = np.convolve(power, np.ones(128, dtype=np.int64))[:samples]
    return metric, window


def start_of(case, count):
    """Start vector n0 (modulo 2^32) and its offset into the sent vectors, for a run that rises
    after `count` sent vectors."""
    fft = case["fft"]
    ahead = case["preload"] + count + START_LEAD
    n0 = -(-ahead // fft) * fft
    return n0 % (1 << 32), n0 - case["preload"]


def excluded(case, n0, j, u):
    """The page's exclusion rule for the metric of sequence u at sample j."""
    decim = case["fft"] // 128
    v = (n0 + (j - PEAK_BACK) * decim) % (1 << 32)
    for valid, n_id2, start in case["excl"]:
        if valid and n_id2 == u and (v - start) % (1 << 32) <= 16 * decim:
            return True
    return False


def detect(case, n0, metric, window, narrow_from=None, narrow_id=None):
    """Candidates, ticks and peak windows of one run. From sample narrow_from on only narrow_id
    is allowed and the factor is floor(THR / 2); a window open then keeps its best."""
    decim = case["fft"] // 128
    configured = [u for u in range(3) if case["sel"] == 3 or case["sel"] == u]
    ticks = []
    dets = []
    best = None
    for j in range(metric.shape[0]):
        narrowed = narrow_from is not None and j >= narrow_from
        allowed = [narrow_id] if narrowed else configured
        factor = case["thr"] // 2 if narrowed else case["thr"]
        cand = None
        for u in allowed:
            if excluded(case, n0, j, u):
                continue
            for hi in range(5):
                if cand is None or metric[j, u, hi] > cand[0]:
                    cand = (int(metric[j, u, hi]), u, hi - 2)
        shown = cand if cand is not None else (0, 0, 0)
        ticks.append(((n0 + j * decim) % (1 << 32),) + shown)
        if best is None:
            if (cand is not None and j >= ARM
                    and (cand[0] << THR_SHIFT) > int(window[j]) * factor):
                best = (cand, j, int(window[j]))
        elif cand is not None and cand[0] > best[0][0]:
            best = (cand, j, int(window[j]))
        elif j == best[1] + WINDOW - 1:
            (m, u, h), jpk, level = best
            dets.append(dict(at=(n0 + (jpk - PEAK_BACK) * decim) % (1 << 32), u=u, h=h, metric=m,
                             level=level, peak=jpk, report=j))
            best = None
    return ticks, dets


def det_tuple(det):
    return (det["at"], det["u"], det["h"], det["metric"], det["level"])


def ratio(metric, window, j, u):
    return (int(metric[j, u].max()) << THR_SHIFT) / max(int(window[j]), 1)


# Build a stimulus of OFDM symbols with PSS symbols, CFO and noise. A PSS plan entry is u or
# (u, amplitude); each extra entry (u, amplitude, vector) adds a PSS symbol whose useful part
# starts at that vector.
def make_case(rng, fft, n_rb, ssb_center, pss_plan, cfo_hz, snr_db, level, symbols, quiet=0,
              extra=()):
    n_sc = 12 * n_rb
    cp = 9 * fft // 128
    grid_bins = (np.arange(n_sc) - n_sc // 2) % fft
    ssb_low = ssb_center - 120
    stream = []
    gains = rng.normal(size=4) + 1j * rng.normal(size=4)
    for sym in range(symbols):
        data = (rng.choice([-1, 1], n_sc) + 1j * rng.choice([-1, 1], n_sc)) / math.sqrt(2)
        ssb = np.arange(ssb_low, ssb_low + 240)
        data[ssb] = 0
        if sym < quiet:
            data[:] = 0
        if sym in pss_plan:
            u, amp = pss_plan[sym] if isinstance(pss_plan[sym], tuple) else (pss_plan[sym], 2.0)
            data[ssb_low + 56:ssb_low + 183] = pss_d(u) * amp
        spectrum = np.zeros(fft, dtype=complex)
        spectrum[grid_bins] = data
        body = np.fft.ifft(spectrum) * math.sqrt(fft)
        stream.append(np.concatenate([body[-cp:], body]))
    wave = np.concatenate(stream)
    for u, amp, at in extra:
        data = np.zeros(n_sc, dtype=complex)
        data[ssb_low + 56:ssb_low + 183] = pss_d(u) * amp
        spectrum = np.zeros(fft, dtype=complex)
        spectrum[grid_bins] = data
        body = np.fft.ifft(spectrum) * math.sqrt(fft)
        wave[at - cp:at + fft] += np.concatenate([body[-cp:], body])
    t = np.arange(wave.size)
    wave = wave * np.exp(2j * np.pi * cfo_hz * t / (fft * 30e3))
    out = np.zeros((wave.size, 4), dtype=complex)
    noise_scale = 10 ** (-snr_db / 20) / math.sqrt(2)
    for a in range(4):
        noise = noise_scale * (rng.normal(size=wave.size) + 1j * rng.normal(size=wave.size))
        out[:, a] = gains[a] * wave + noise
    out *= level / np.sqrt(np.mean(np.abs(out) ** 2))
    re = np.clip(np.round(out.real), -32768, 32767)
    im = np.clip(np.round(out.imag), -32768, 32767)
    return re + 1j * im


def pss_vector(fft, sym):
    """Sent-vector index of the first useful sample of symbol sym."""
    cp = 9 * fft // 128
    return sym * (fft + cp) + cp


def base_case(plan, ssb_center):
    return dict(name=plan.get("name", ""), fft=plan["fft"], n_rb=plan["n_rb"],
                ssb_center=ssb_center, sel=plan["sel"], thr=plan["thr"], run_at=plan["run_at"],
                pace=3 * (4096 // plan["fft"]), pss=plan["pss"],
                only_pss=plan.get("only_pss", False), preload=0, rerun_at=None, accept=None,
                excl=[(0, 0, 0)] * 4)


# Cases of the first landing: one run each, no accept and no exclusion
def plain_cases(rng):
    plans = [
        dict(fft=512, n_rb=24, sel=3, thr=0x0B00, cfo=17e3, snr=10, level=2000,
             pss={4: 0, 8: 0}, run_at=37),
        dict(fft=1024, n_rb=51, sel=1, thr=0x0B00, cfo=-31e3, snr=0, level=1500,
             pss={4: 1, 9: 0}, run_at=5),
        dict(fft=2048, n_rb=106, sel=3, thr=0x0B00, cfo=8e3, snr=-3, level=3000,
             pss={3: 2, 7: 2}, run_at=100),
        dict(fft=4096, n_rb=273, sel=3, thr=0x0800, cfo=-14e3, snr=5, level=2500,
             pss={4: 1, 8: 2}, run_at=1),
        dict(fft=512, n_rb=24, sel=2, thr=0x0B00, cfo=34e3, snr=20, level=30000,
             pss={3: 2, 6: 0}, run_at=90),
        # Noise alone, then traffic 20 dB stronger: only the PSS may be detected
        dict(fft=1024, n_rb=51, sel=3, thr=0x0B00, cfo=3e3, snr=20, level=3000,
             pss={8: 1}, run_at=12, quiet=5, only_pss=True),
    ]
    out = []
    for number, plan in enumerate(plans):
        n_sc = 12 * plan["n_rb"]
        ssb_center = int(rng.integers(120, n_sc - 120 + 1))
        vectors = make_case(rng, plan["fft"], plan["n_rb"], ssb_center, plan["pss"], plan["cfo"],
                            plan["snr"], plan["level"], 11, plan.get("quiet", 0))
        case = base_case(plan, ssb_center)
        case["name"] = f"plain {number}"
        out.append((case, vectors))
    return out


# Search cases: accept, exclusion and a new run. Each builds its stimulus from its own seed so
# that a weak PSS can be scaled to a chosen level over the same noise.
def generate(seed, number, plan, ssb_center, extra=(), weak_amp=None):
    rng = np.random.default_rng([seed, number])
    pss = dict(plan["pss"])
    if weak_amp is not None:
        pss[plan["weak"][0]] = (plan["weak"][1], weak_amp)
    return make_case(rng, plan["fft"], plan["n_rb"], ssb_center, pss, plan["cfo"], plan["snr"],
                     plan["level"], plan.get("symbols", 11), extra=extra)


def tune_weak(seed, number, plan, case, run_count, extra=()):
    """Scale the weak PSS so that its peak ratio 2^12 M / W lies between 0.6 THR and 0.9 THR,
    above the narrowed factor and below the full one."""
    fft = case["fft"]
    decim = fft // 128
    sym, u = plan["weak"]
    for amp in np.arange(0.3, 2.01, 0.05):
        vectors = generate(seed, number, plan, case["ssb_center"], extra, amp)
        n0, offset = start_of(case, run_count)
        metric, window = front(case, vectors, offset, n0)
        centre = (pss_vector(fft, sym) - offset) // decim + PEAK_BACK
        peak = max(ratio(metric, window, j, u) for j in range(centre - 6, centre + 7))
        if 0.6 * case["thr"] < peak < 0.9 * case["thr"]:
            return vectors, peak
    raise CheckError(f"{case['name']}: no amplitude puts the weak PSS between 0.6 and 0.9 THR")


def tune_edge(seed, number, plan, case, run_count, extra=()):
    """Scale the weak PSS by bisection so that its largest ratio lies just below an odd THR,
    (THR - 1) W < 2^12 M <= THR W, where a factor taken as 2 floor(THR / 2) would pass it."""
    fft = case["fft"]
    decim = fft // 128
    sym, u = plan["weak"]
    thr = case["thr"]
    if thr % 2 == 0:
        raise CheckError(f"{case['name']}: THR must be odd")

    def peak(amp):
        vectors = generate(seed, number, plan, case["ssb_center"], extra, amp)
        n0, offset = start_of(case, run_count)
        metric, window = front(case, vectors, offset, n0)
        centre = (pss_vector(fft, sym) - offset) // decim + PEAK_BACK
        j = max(range(centre - 6, centre + 7), key=lambda k: ratio(metric, window, k, u))
        return vectors, int(metric[j, u].max()) << THR_SHIFT, int(window[j])

    low, high = 0.3, 2.0
    for _ in range(60):
        amp = (low + high) / 2
        vectors, scaled, level = peak(amp)
        if scaled > thr * level:
            high = amp
        elif scaled <= (thr - 1) * level:
            low = amp
        else:
            return vectors, scaled / level
    raise CheckError(f"{case['name']}: no amplitude puts the weak PSS just below THR")


def search_cases(seed):
    out = []

    # (a) Two sequences detected while no timing is accepted
    plan = dict(fft=512, n_rb=24, sel=3, thr=0x0B00, cfo=-9e3, snr=10, level=2500,
                pss={3: 0, 6: 2, 9: 1}, run_at=20)
    case = base_case(plan, 140)
    case["name"] = "no narrowing before an accept"
    case["expect"] = "sequences"
    out.append((case, generate(seed, 1, plan, 140)))

    # (b) Accept of N_ID(2) 0 while the window of a sequence-1 PSS is open, one cycle before
    # the next tick. Later a strong sequence-1 PSS is not detected and a weak sequence-0 PSS is.
    plan = dict(fft=512, n_rb=24, sel=3, thr=0x4001, cfo=12e3, snr=0, level=2500,
                pss={3: 1, 5: 0, 7: 1}, weak=(9, 0), run_at=3)
    case = base_case(plan, 150)
    case["name"] = "accept narrows to one sequence at half the factor"
    case["accept"] = dict(id=0, det=0, after_peak=30, delay=94)
    case["expect"] = "accept"
    vectors, peak = tune_weak(seed, 2, plan, case, plan["run_at"])
    case["weak_ratio"] = peak
    out.append((case, vectors))

    # (c) A source of sequence 2 excluded at two images, each followed 50 samples later by a
    # weaker cell PSS of the same sequence
    plan = dict(fft=1024, n_rb=51, sel=3, thr=0x0B00, cfo=5e3, snr=10, level=2500,
                pss={3: (2, 2.0), 8: (2, 2.0)}, run_at=50)
    decim = plan["fft"] // 128
    extra = [(2, 2.8, pss_vector(plan["fft"], s) - 50 * decim) for s in (3, 8)]
    case = base_case(plan, 300)
    case["name"] = "excluded recurring source followed by a cell"
    case["expect"] = "exclusion"
    case["sources"] = [e[2] for e in extra]
    case["cells"] = [pss_vector(plan["fft"], s) for s in (3, 8)]
    out.append((case, generate(seed, 3, plan, 300, extra)))

    # (d) The same with one image, the run preloaded so that the window of the source crosses
    # the wrap of the 32-bit vector index
    plan = dict(fft=512, n_rb=24, sel=3, thr=0x0B00, cfo=-20e3, snr=10, level=2500,
                pss={5: (1, 2.0)}, run_at=7)
    decim = plan["fft"] // 128
    extra = [(1, 2.8, pss_vector(plan["fft"], 5) - 60 * decim)]
    case = base_case(plan, 130)
    case["name"] = "exclusion window across the wrap of the vector index"
    case["expect"] = "exclusion"
    case["sources"] = [extra[0][2]]
    case["cells"] = [pss_vector(plan["fft"], 5)]
    case["preload"] = (1 << 32) - extra[0][2] - 3 * decim
    case["wrap"] = True
    out.append((case, generate(seed, 4, plan, 130, extra)))

    # (e) Accept of sequence 1 in the cycle of the next tick, then a new run: two sequences
    # at the full factor again, and a weak PSS just below it is not detected
    plan = dict(fft=512, n_rb=24, sel=3, thr=0x4001, cfo=-3e3, snr=0, level=2500,
                pss={3: 1, 5: 0, 9: 2, 11: 0}, weak=(13, 1), run_at=9, symbols=15)
    case = base_case(plan, 160)
    case["name"] = "a new run after an accept starts again"
    case["accept"] = dict(id=1, det=0, after_peak=127, delay=95)
    case["rerun_at"] = pss_vector(plan["fft"], 6)
    case["expect"] = "rerun"
    vectors, peak = tune_edge(seed, 5, plan, case, case["rerun_at"])
    case["weak_ratio"] = peak
    out.append((case, vectors))
    return out


def plan_accept(case, vectors):
    """Tick of the accept: after_peak samples after the peak of the chosen detection of the
    first run, which the accept cannot change."""
    if case["accept"] is None:
        return
    n0, offset = start_of(case, case["run_at"])
    metric, window = front(case, vectors, offset, n0)
    _, dets = detect(case, n0, metric, window)
    acc = case["accept"]
    if len(dets) <= acc["det"]:
        raise CheckError(f"{case['name']}: no detection to accept")
    j_a = dets[acc["det"]]["peak"] + acc["after_peak"]
    acc["j"] = j_a
    acc["tick"] = (n0 + j_a * (case["fft"] // 128)) % (1 << 32)


def plan_exclusion(case, vectors):
    """Exclusion entries around the detections of the sources, found without the entries."""
    if case.get("expect") != "exclusion":
        return
    n0, offset = start_of(case, case["run_at"])
    metric, window = front(case, vectors, offset, n0)
    _, dets = detect(case, n0, metric, window)
    decim = case["fft"] // 128
    entries = []
    for source, cell in zip(case["sources"], case["cells"]):
        at_source = (source + case["preload"]) % (1 << 32)
        at_cell = (cell + case["preload"]) % (1 << 32)
        hits = [d for d in dets if abs(((d["at"] - at_source + (1 << 31)) % (1 << 32))
                                       - (1 << 31)) <= 2 * decim]
        cells = [d for d in dets if abs(((d["at"] - at_cell + (1 << 31)) % (1 << 32))
                                        - (1 << 31)) <= 2 * decim]
        if len(hits) != 1 or cells:
            raise CheckError(f"{case['name']}: without the exclusion the source must hide the "
                             f"cell, got {[d['at'] for d in dets]}")
        entries.append((1, hits[0]["u"], (hits[0]["at"] - 8 * decim) % (1 << 32)))
    # A valid entry of another sequence and an invalid one of the same over the cells, which
    # exclude nothing
    u = entries[0][1]
    entries.append((1, (u + 1) % 3, (case["cells"][0] + case["preload"] - 8 * decim) % (1 << 32)))
    while len(entries) < 4:
        entries.append((0, u, (case["cells"][-1] + case["preload"] - 8 * decim) % (1 << 32)))
    case["excl"] = entries[:4]
    case["unexcluded"] = [det_tuple(d) for d in dets]
    if case.get("wrap") and not entries[0][2] > (1 << 32) - 16 * decim:
        raise CheckError(f"{case['name']}: the window at {entries[0][2]} does not cross the wrap")


def cases(seed):
    rng = np.random.default_rng(seed)
    out = plain_cases(rng) + search_cases(seed)
    for case, vectors in out:
        plan_exclusion(case, vectors)
        plan_accept(case, vectors)
    return out


def word(value):
    return (int(value.real) & 0xFFFF) | ((int(value.imag) & 0xFFFF) << 16)


def write_stimulus(path, all_cases):
    with open(path, "w") as handle:
        for case, vectors in all_cases:
            acc = case["accept"]
            handle.write(f"case {SIZE_CODES[case['fft']]} {case['n_rb']} {case['ssb_center']} "
                         f"{case['sel']} {case['thr']} {case['pace']} {case['run_at']}\n")
            rerun = -1 if case["rerun_at"] is None else case["rerun_at"]
            if acc is None:
                handle.write(f"preload {case['preload']:08x} rerun {rerun} accept 0 0 0 0\n")
            else:
                handle.write(f"preload {case['preload']:08x} rerun {rerun} accept 1 "
                             f"{acc['tick']:08x} {acc['delay']} {acc['id']}\n")
            for valid, n_id2, start in case["excl"]:
                handle.write(f"excl {valid} {n_id2} {start:08x}\n")
            for row in vectors:
                handle.write("vec " + " ".join(f"{word(v):08x}" for v in row) + "\n")
            handle.write("end\n")


def read_output(path):
    runs = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "case":
                runs.append(dict(segments=[], accepts=[], rate=0, orphans=0))
            elif fields[0] == "start":
                runs[-1]["segments"].append(dict(start=int(fields[1]), ticks=[], cycles=[],
                                                 dets=[]))
            elif fields[0] in ("tick", "det") and not runs[-1]["segments"]:
                runs[-1]["orphans"] += 1
            elif fields[0] == "tick":
                values = tuple(int(f) for f in fields[1:])
                runs[-1]["segments"][-1]["ticks"].append(values[:4])
                runs[-1]["segments"][-1]["cycles"].append(values[4])
            elif fields[0] == "det":
                runs[-1]["segments"][-1]["dets"].append(tuple(int(f) for f in fields[1:]))
            elif fields[0] == "accept":
                runs[-1]["accepts"].append((int(fields[1]), int(fields[2])))
            elif fields[0] == "rate":
                runs[-1]["rate"] += 1
            else:
                raise CheckError(f"unparsed output line: {line.strip()}")
    return runs


def compare_segment(problems, label, got, n0, ticks, dets, cut=None):
    """Compare one run. A run stopped by a new one (cut) is compared up to its last tick."""
    if got["start"] != n0:
        problems.append(f"{label}: start {got['start']}, expected {n0}")
    want_ticks = ticks
    want_dets = dets
    if cut is not None:
        seen = len(got["ticks"])
        if not cut - 3 <= seen <= cut + 1:
            problems.append(f"{label}: {seen} ticks before the new run, expected about {cut}")
        want_ticks = ticks[:seen]
        want_dets = [d for d in dets if d["report"] < seen]
    if len(got["ticks"]) != len(want_ticks):
        problems.append(f"{label}: {len(got['ticks'])} ticks, expected {len(want_ticks)}")
    for j, (tick, want) in enumerate(zip(got["ticks"], want_ticks)):
        if tick != want:
            problems.append(f"{label}: first tick mismatch at j = {j}: got {tick}, expected {want}")
            break
    if got["dets"] != [det_tuple(d) for d in want_dets]:
        problems.append(f"{label}: detections {got['dets']}, expected "
                        f"{[det_tuple(d) for d in want_dets]}")
    return want_dets


def near(at, want, decim):
    return abs(((at - want + (1 << 31)) % (1 << 32)) - (1 << 31)) <= 2 * decim


def check_case(case, vectors, run):
    """Problems of one case, against the reference built from the page."""
    problems = []
    fft = case["fft"]
    decim = fft // 128
    segments = run["segments"]
    want_runs = 1 if case["rerun_at"] is None else 2
    if len(segments) != want_runs:
        return [f"{len(segments)} runs started, expected {want_runs}"], []
    if run["orphans"]:
        problems.append(f"{run['orphans']} ticks or detections before the start")
    if run["rate"]:
        problems.append(f"{run['rate']} rate errors at the real sample rate")

    # Narrowing from the first tick that leaves after the cycle of the accept
    narrow_from = None
    acc = case["accept"]
    if acc is not None:
        if len(run["accepts"]) != 1 or run["accepts"][0][0] != acc["id"]:
            return problems + [f"accepts {run['accepts']}, expected one of {acc['id']}"], []
        cycle = run["accepts"][0][1]
        later = [j for j, c in enumerate(segments[0]["cycles"]) if c > cycle]
        if not later:
            return problems + ["no tick after the accept"], []
        narrow_from = later[0]
        print(f"  accept after tick j = {acc['j']}, delay {acc['delay']} cycles: narrowed "
              f"from j = {narrow_from}")
    elif run["accepts"]:
        problems.append(f"unexpected accepts {run['accepts']}")

    all_dets = []
    n0, offset = start_of(case, case["run_at"])
    metric, window = front(case, vectors, offset, n0)
    ticks, dets = detect(case, n0, metric, window, narrow_from, acc["id"] if acc else None)
    cut = None
    if case["rerun_at"] is not None:
        cut = (case["rerun_at"] - offset) // decim
    all_dets.append(compare_segment(problems, "run 1", segments[0], n0, ticks, dets, cut))
    if case["rerun_at"] is not None:
        n0_2, offset_2 = start_of(case, case["rerun_at"])
        metric_2, window_2 = front(case, vectors, offset_2, n0_2)
        ticks_2, dets_2 = detect(case, n0_2, metric_2, window_2)
        all_dets.append(compare_segment(problems, "run 2", segments[1], n0_2, ticks_2, dets_2))
        case["run2"] = (n0_2, offset_2, metric_2, window_2)

    # Confirm that the reference exercises the rule the case is for
    first = all_dets[0]
    kind = case.get("expect")
    if kind == "sequences":
        if len({d["u"] for d in first}) < 2:
            problems.append("the reference detects fewer than two sequences")
    elif kind == "accept":
        kept = [d for d in first if d["peak"] < narrow_from <= d["report"]]
        if not kept or kept[0]["u"] == acc["id"]:
            problems.append("no window of another sequence is open at the accept")
        later = [d for d in first if d["peak"] >= narrow_from]
        if any(d["u"] != acc["id"] for d in later):
            problems.append("the reference detects another sequence after the accept")
        weak = pss_vector(fft, 9)
        weak_dets = [d for d in later if near(d["at"], weak, decim)]
        if not weak_dets or not ((weak_dets[0]["metric"] << THR_SHIFT)
                                 <= case["thr"] * weak_dets[0]["level"]):
            problems.append("the weak PSS is not detected between the two factors")
        centre = (pss_vector(fft, 7) - offset) // decim + PEAK_BACK
        if not any(ratio(metric, window, j, 1) > case["thr"]
                   for j in range(centre - 6, centre + 7)):
            problems.append("the sequence-1 PSS after the accept would not pass the factor")
    elif kind == "exclusion":
        for cell in case["cells"]:
            if not any(near(d["at"], (cell + case["preload"]) % (1 << 32), decim) for d in first):
                problems.append(f"the reference does not detect the cell at vector {cell}")
        for valid, n_id2, start in case["excl"]:
            for d in first:
                if valid and d["u"] == n_id2 and (d["at"] - start) % (1 << 32) <= 16 * decim:
                    problems.append(f"the reference detects {d['at']} inside an exclusion window")
    elif kind == "rerun":
        second = all_dets[1]
        if len({d["u"] for d in second}) < 2:
            problems.append("the reference detects fewer than two sequences in the new run")
        n0_2, offset_2, _, _ = case["run2"]
        weak = pss_vector(fft, 13)
        if any(near(d["at"], (weak - offset_2 + n0_2) % (1 << 32), decim) for d in second):
            problems.append("the weak PSS is detected in the new run at the full factor")
    return problems, all_dets


def check(all_cases, runs):
    if len(runs) != len(all_cases):
        raise CheckError(f"{len(runs)} cases in the output, {len(all_cases)} sent")
    failures = 0
    for number, ((case, vectors), run) in enumerate(zip(all_cases, runs)):
        label = f"case {number} (N = {case['fft']}, {case['name']})"
        print(f"{label}: checking")
        problems, all_dets = check_case(case, vectors, run)
        if all_dets and not any(all_dets):
            problems.append("the reference found no PSS, so the case checks no detection")
        if case["only_pss"] and run["segments"]:
            # Every detection must be a planned PSS, one symbol of N + CP apart
            period = case["fft"] + 9 * case["fft"] // 128
            starts = [sym * period + 9 * case["fft"] // 128 for sym in case["pss"]]
            for det in run["segments"][0]["dets"]:
                if not any(abs(det[0] - want) <= case["fft"] // 16 for want in starts):
                    problems.append(f"detection at vector {det[0]} is not at a PSS")
        if problems:
            failures += 1
            for problem in problems:
                print(f"FAIL {label}: {problem}")
        else:
            for index, dets in enumerate(all_dets):
                print(f"  run {index + 1}: start {run['segments'][index]['start']}, "
                      f"{len(run['segments'][index]['ticks'])} ticks and {len(dets)} detections "
                      f"match")
                for det in dets:
                    print(f"    detection at vector {det['at']}, N_ID(2) {det['u']}, "
                          f"hypothesis {det['h']}")
            if "weak_ratio" in case:
                print(f"  weak PSS at 2^12 M / W = {case['weak_ratio']:.3f}, THR {case['thr']}")
    return failures


def run(args):
    os.makedirs(args.work, exist_ok=True)
    stim = os.path.join(args.work, "stim.txt")
    out = os.path.join(args.work, "out.txt")
    print("generating stimulus")
    all_cases = cases(args.seed)
    write_stimulus(stim, all_cases)
    print(f"running {args.sim}")
    command = [args.sim, f"+stim={stim}", f"+out={out}"] + args.plusargs
    unit_run.run_captured(command, SIM_TIMEOUT)
    print("comparing with the reference")
    return check(all_cases, read_output(out))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="Verilator binary of the testbench")
    parser.add_argument("--work", required=True, help="run directory")
    parser.add_argument("--seed", type=int, default=1, help="stimulus seed")
    parser.add_argument("--name", default=os.environ.get("PXO_TEST", "pss_unit"))
    parser.add_argument("plusargs", nargs="*", help="extra simulator arguments")
    args = parser.parse_args()
    return unit_run.finish(args.name, run, args, "cases failed")


if __name__ == "__main__":
    sys.exit(main())
