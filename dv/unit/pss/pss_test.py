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
def reference(case, vectors):
    fft = case["fft"]
    step = 4096 // fft
    decim = fft // 128
    n0 = -(-(case["run_at"] + START_LEAD) // fft) * fft
    x = vectors[n0:]
    count = x.shape[0]

    # Shift to DC
    offset = case["ssb_center"] - 1 - 6 * case["n_rb"]
    phase_step = (offset * step) % 4096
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

    # Candidates, ticks and peak windows. After the first detection only its N_ID(2) is
    # allowed and the factor is halved, from the sample after its tick on.
    allowed = [u for u in range(3) if case["sel"] == 3 or case["sel"] == u]
    factor = case["thr"]
    ticks = []
    dets = []
    best = None
    for j in range(samples):
        cand = None
        for u in allowed:
            for hi in range(5):
                if cand is None or metric[j, u, hi] > cand[0]:
                    cand = (int(metric[j, u, hi]), u, hi - 2)
        ticks.append(((n0 + j * decim) % (1 << 32), cand[0], cand[1], cand[2]))
        if best is None:
            if j >= ARM and (cand[0] << THR_SHIFT) > int(window[j]) * factor:
                best = (cand, j, int(window[j]))
        elif cand[0] > best[0][0]:
            best = (cand, j, int(window[j]))
        elif j == best[1] + WINDOW - 1:
            (m, u, h), jpk, level = best
            dets.append(((n0 + (jpk - PEAK_BACK) * decim) % (1 << 32), u, h, m, level))
            best = None
            if len(dets) == 1:
                allowed = [u]
                factor = case["thr"] // 2
    return n0, ticks, dets


# Build a stimulus of OFDM symbols with PSS symbols, CFO and noise
def make_case(rng, fft, n_rb, ssb_center, pss_plan, cfo_hz, snr_db, level, symbols, quiet=0):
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
            data[ssb_low + 56:ssb_low + 183] = pss_d(pss_plan[sym]) * 2.0
        spectrum = np.zeros(fft, dtype=complex)
        spectrum[grid_bins] = data
        body = np.fft.ifft(spectrum) * math.sqrt(fft)
        stream.append(np.concatenate([body[-cp:], body]))
    wave = np.concatenate(stream)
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


def cases(seed):
    rng = np.random.default_rng(seed)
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
    for plan in plans:
        n_sc = 12 * plan["n_rb"]
        ssb_center = int(rng.integers(120, n_sc - 120 + 1))
        vectors = make_case(rng, plan["fft"], plan["n_rb"], ssb_center, plan["pss"], plan["cfo"],
                            plan["snr"], plan["level"], 11, plan.get("quiet", 0))
        case = dict(fft=plan["fft"], n_rb=plan["n_rb"], ssb_center=ssb_center, sel=plan["sel"],
                    thr=plan["thr"], run_at=plan["run_at"], pace=3 * (4096 // plan["fft"]),
                    pss=plan["pss"], only_pss=plan.get("only_pss", False))
        out.append((case, vectors))
    return out


def word(value):
    return (int(value.real) & 0xFFFF) | ((int(value.imag) & 0xFFFF) << 16)


def write_stimulus(path, all_cases):
    with open(path, "w") as handle:
        for case, vectors in all_cases:
            handle.write(f"case {SIZE_CODES[case['fft']]} {case['n_rb']} {case['ssb_center']} "
                         f"{case['sel']} {case['thr']} {case['pace']} {case['run_at']}\n")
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
                runs.append(dict(start=[], ticks=[], dets=[], rate=0))
            elif fields[0] == "start":
                runs[-1]["start"].append(int(fields[1]))
            elif fields[0] == "tick":
                runs[-1]["ticks"].append(tuple(int(f) for f in fields[1:]))
            elif fields[0] == "det":
                runs[-1]["dets"].append(tuple(int(f) for f in fields[1:]))
            elif fields[0] == "rate":
                runs[-1]["rate"] += 1
            else:
                raise CheckError(f"unparsed output line: {line.strip()}")
    return runs


def check(all_cases, runs):
    if len(runs) != len(all_cases):
        raise CheckError(f"{len(runs)} cases in the output, {len(all_cases)} sent")
    failures = 0
    for number, ((case, vectors), run) in enumerate(zip(all_cases, runs)):
        n0, ticks, dets = reference(case, vectors)
        label = f"case {number} (N = {case['fft']})"
        problems = []
        if run["start"] != [n0]:
            problems.append(f"start {run['start']}, expected [{n0}]")
        if run["rate"]:
            problems.append(f"{run['rate']} rate errors at the real sample rate")
        if len(run["ticks"]) != len(ticks):
            problems.append(f"{len(run['ticks'])} ticks, expected {len(ticks)}")
        for j, (got, want) in enumerate(zip(run["ticks"], ticks)):
            if got != want:
                problems.append(f"first tick mismatch at j = {j}: got {got}, expected {want}")
                break
        if run["dets"] != dets:
            problems.append(f"detections {run['dets']}, expected {dets}")
        if not dets:
            problems.append("the reference found no PSS, so the case checks no detection")
        if case["only_pss"]:
            # Every detection must be a planned PSS, one symbol of N + CP apart
            period = case["fft"] + 9 * case["fft"] // 128
            starts = [sym * period + 9 * case["fft"] // 128 for sym in case["pss"]]
            for det in run["dets"]:
                if not any(abs(det[0] - want) <= case["fft"] // 16 for want in starts):
                    problems.append(f"detection at vector {det[0]} is not at a PSS")
        if problems:
            failures += 1
            for problem in problems:
                print(f"FAIL {label}: {problem}")
        else:
            print(f"{label}: start {n0}, {len(ticks)} ticks and {len(dets)} detections match")
            for det in dets:
                print(f"  detection at vector {det[0]}, N_ID(2) {det[1]}, hypothesis {det[2]}")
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
