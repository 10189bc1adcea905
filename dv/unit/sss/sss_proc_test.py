#!/usr/bin/env python3
"""SSB burst processor unit test against a NumPy evaluation of the pxo_sss page."""

import argparse
import math
import os
import sys

import numpy as np
from py3gpp import nrPBCHDMRS, nrPBCHDMRSIndices, nrPSS, nrSSS

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
import unit_run  # noqa: E402
from unit_run import CheckError  # noqa: E402

SIM_TIMEOUT = 1200


def rnd(value, shift):
    return (int(value) + (1 << (shift - 1))) >> shift


def sat(value, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, int(value)))


# Sequences from the formulas of TS 38.211 section 7.4.2 and 5.2.1, written out here
def mseq(seed, taps):
    x = list(seed)
    for i in range(127 - 7):
        x.append(sum(x[i + t] for t in taps) % 2)
    return x


PSS_X = mseq([0, 1, 1, 0, 1, 1, 1], (4, 0))
SSS_X0 = mseq([1, 0, 0, 0, 0, 0, 0], (4, 0))
SSS_X1 = mseq([1, 0, 0, 0, 0, 0, 0], (1, 0))


def pss(u):
    return [1 - 2 * PSS_X[(m + 43 * u) % 127] for m in range(127)]


def sss(n1, u):
    m0 = 15 * (n1 // 112) + 5 * u
    m1 = n1 % 112
    return [(1 - 2 * SSS_X0[(m + m0) % 127]) * (1 - 2 * SSS_X1[(m + m1) % 127]) for m in range(127)]


def gold(cinit, length):
    x1 = [1] + [0] * 30
    x2 = [(cinit >> k) & 1 for k in range(31)]
    for n in range(1600 + length):
        x1.append((x1[n + 3] + x1[n]) % 2)
        x2.append((x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) % 2)
    return [(x1[n + 1600] + x2[n + 1600]) % 2 for n in range(length)]


def dmrs_positions(v):
    pos = [(1, v + 4 * i) for i in range(60)]
    pos += [(2, v + 4 * i) for i in range(12)]
    pos += [(2, 192 + v + 4 * i) for i in range(12)]
    pos += [(3, v + 4 * i) for i in range(60)]
    return pos


def effective_backoff(backoff, fft_code):
    """B that pxo_ctl forms from TIMING.BACKOFF, 1 to 9N/128."""
    return min(max(backoff, 1), 36 << fft_code)


def sincos(phase):
    """Table value (C, S) of a 12-bit phase, quarter table and quadrant map."""
    angle = 2.0 * math.pi * (phase % 1024) / 4096
    c = math.floor(32767 * math.cos(angle) + 0.5)
    s = math.floor(32767 * math.sin(angle) + 0.5)
    return [(c, s), (-s, c), (-c, -s), (s, -c)][phase >> 10]


def rotate(y, phase):
    """Y (C + jS) rounded to 17 bits, the back-off rotation of a PBCH DMRS RE."""
    c, s = sincos(phase)
    yr, yi = int(y.real), int(y.imag)
    return rnd(yr * c - yi * s, 15), rnd(yi * c + yr * s, 15)


def cordic(zr, zi):
    x, y, theta = zr, zi, 0
    if x < 0:
        x, y, theta = -x, -y, 32768
    for i in range(14):
        step = math.floor(65536 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5)
        if y >= 0:
            x, y, theta = x + (y >> i), y - (x >> i), theta + step
        else:
            x, y, theta = x - (y >> i), y + (x >> i), theta - step
    phi = theta % 65536
    return phi - 65536 if phi >= 32768 else phi


class Reference:
    """The page's burst processing and accumulation over bursts."""

    def __init__(self):
        self.s_acc = None
        self.t_acc = None
        self.z = None
        self.v = None
        self.n_prev = None
        self.i_prev = None
        self.sss_table = {}

    def burst(self, grid, u, first=False, half=False, backoff=1, fft_code=3, rotation=True):
        # SSS over the PSS channel
        d = pss(u)
        g = []
        for m in range(127):
            total_re = 0
            total_im = 0
            for a in range(4):
                yp = grid[0][56 + m][a] * d[m]
                ys = grid[2][56 + m][a]
                total_re += int(ys.real) * int(yp.real) + int(ys.imag) * int(yp.imag)
                total_im += int(ys.imag) * int(yp.real) - int(ys.real) * int(yp.imag)
            g.append((sat(rnd(total_re, 15), 20), sat(rnd(total_im, 15), 20)))
        g_re = np.array([v[0] for v in g], dtype=np.int64)
        g_im = np.array([v[1] for v in g], dtype=np.int64)
        x_all = []
        s_burst = []
        for n1 in range(336):
            key = (n1, u)
            if key not in self.sss_table:
                self.sss_table[key] = np.array(sss(n1, u), dtype=np.int64)
            s = self.sss_table[key]
            xr = int((s * g_re).sum())
            xi = int((s * g_im).sum())
            x_all.append((xr, xi))
            s_burst.append(min(xr * xr + xi * xi, (1 << 40) - 1))
        if self.s_acc is None or first:
            self.s_acc = s_burst
        else:
            self.s_acc = [min(a + b, (1 << 40) - 1) for a, b in zip(self.s_acc, s_burst)]
        n_b = max(range(336), key=lambda n: (self.s_acc[n], -n))

        # PBCH DMRS over the eight SSB-index hypotheses
        n_id = 3 * n_b + u
        positions = dmrs_positions(n_id % 4)
        step = (backoff << (5 - fft_code)) % 4096
        rotated = {}
        for m, (l, k) in enumerate(positions):
            phase = ((m % 6) * step) % 4096
            for a in range(4):
                y = grid[l][k][a]
                rotated[m, a] = rotate(y, phase) if rotation else (int(y.real), int(y.imag))
        t_burst = []
        for i in range(8):
            cinit = (1 << 11) * (i + 1) * (n_id // 4 + 1) + (1 << 6) * (i + 1) + n_id % 4
            c = gold(cinit, 288)
            total = 0
            for block in range(24):
                for a in range(4):
                    wr = 0
                    wi = 0
                    for m in range(6 * block, 6 * block + 6):
                        s0 = 1 - 2 * c[2 * m]
                        s1 = 1 - 2 * c[2 * m + 1]
                        yr, yi = rotated[m, a]
                        wr += yr * s0 + yi * s1
                        wi += yi * s0 - yr * s1
                    total += rnd(wr * wr + wi * wi, 16)
            t_burst.append(total)
        restart = self.n_prev is None or n_b != self.n_prev
        xb = x_all[n_b]
        if restart:
            self.t_acc = t_burst
            self.z = xb
        else:
            self.t_acc = [min(a + b, (1 << 32) - 1) for a, b in zip(self.t_acc, t_burst)]
            self.z = (sat(self.z[0] + xb[0], 32), sat(self.z[1] + xb[1], 32))
        ssb = max(range(8), key=lambda i: (self.t_acc[i], -i))

        # Coarse phase over one symbol, PSS channel against the DMRS of symbol 1
        cinit = (1 << 11) * (ssb + 1) * (n_id // 4 + 1) + (1 << 6) * (ssb + 1) + n_id % 4
        c = gold(cinit, 120)
        vr = 0
        vi = 0
        for m in range(60):
            _, k = positions[m]
            if not 56 <= k <= 182:
                continue
            total_re = 0
            total_im = 0
            for a in range(4):
                yp = grid[0][k][a] * d[k - 56]
                yd = grid[1][k][a]
                total_re += int(yd.real) * int(yp.real) + int(yd.imag) * int(yp.imag)
                total_im += int(yd.imag) * int(yp.real) - int(yd.real) * int(yp.imag)
            pr, pi = sat(rnd(total_re, 15), 20), sat(rnd(total_im, 15), 20)
            s0 = 1 - 2 * c[2 * m]
            s1 = 1 - 2 * c[2 * m + 1]
            vr += pr * s0 + pi * s1
            vi += pi * s0 - pr * s1
        if restart or ssb != self.i_prev:
            self.v = (vr, vi)
        else:
            self.v = (sat(self.v[0] + vr, 32), sat(self.v[1] + vi, 32))
        self.n_prev = n_b
        self.i_prev = ssb
        phi = cordic(*self.z)
        psi = cordic(*self.v)
        if half:
            # Phase steps of the 15 kHz NCO shift over two symbols and one
            phi = (phi + 4608 + 32768) % 65536 - 32768
            psi = (psi + 35072 + 32768) % 65536 - 32768
        error = (psi - (phi >> 1)) % 65536
        error = error - 65536 if error >= 32768 else error
        branch = 0 if abs(error) < 16384 else (1 if phi < 0 else -1)
        frac = ((phi * 14015 + (1 << 15)) >> 16) + 14015 * branch
        sss_pass = int(21 * self.s_acc[n_b] > sum(self.s_acc))
        pbch_pass = int(16 * self.t_acc[ssb] > 3 * sum(self.t_acc))
        return (n_b, ssb, self.s_acc[n_b], self.t_acc[ssb], frac, sss_pass, pbch_pass)


# SSB grids from py3gpp with a flat channel per antenna, a timing slope, the slope of the window
# back-off, CFO phase and noise
def make_grid(rng, pci, ssb_idx, snr_db, level, cfo_hz, delay, half=False, backoff=0, fft=4096):
    grid = np.zeros((4, 240), dtype=complex)
    grid[0, 56:183] = nrPSS(pci)
    grid[2, 56:183] = nrSSS(pci)
    dmrs = nrPBCHDMRS(pci, ssb_idx)
    idx = nrPBCHDMRSIndices(pci)
    for value, linear in zip(dmrs, idx):
        grid[linear // 240, linear % 240] = value
    data_mask = np.abs(grid) == 0
    data_mask[0, :] = False
    data_mask[2, 48:192] = False
    data_mask[2, 56:183] = False
    qpsk = (rng.choice([-1, 1], grid.shape) + 1j * rng.choice([-1, 1], grid.shape)) / math.sqrt(2)
    grid[data_mask] = qpsk[data_mask]
    out = np.zeros((4, 240, 4), dtype=complex)
    k = np.arange(240)
    for a in range(4):
        h = (rng.normal() + 1j * rng.normal()) / math.sqrt(2)
        slope = np.exp(-2j * np.pi * k * (delay / 4096 + backoff / fft))
        for l in range(4):
            phase = np.exp(2j * np.pi * cfo_hz * l * (4096 + 288) / (4096 * 30e3))
            if half:
                # Each symbol's phase starts at its useful part, so a continuous 15 kHz shift
                # turns symbol l by -15 kHz times its start time
                phase *= np.exp(-2j * np.pi * 15e3 * l * (4096 + 288) / (4096 * 30e3))
            noise = (rng.normal(size=240) + 1j * rng.normal(size=240)) * 10 ** (-snr_db / 20) / math.sqrt(2)
            out[l, :, a] = h * slope * phase * grid[l] + noise
    out *= level / np.sqrt(np.mean(np.abs(out) ** 2))
    return np.round(out.real).clip(-32767, 32767) + 1j * np.round(out.imag).clip(-32767, 32767)


def word(value):
    return (int(value.real) & 0xFFFF) | ((int(value.imag) & 0xFFFF) << 16)


def run(args):
    rng = np.random.default_rng(args.seed)
    plans = [
        dict(pci=3 * 101 + 1, ssb=5, snr=0, level=3000, cfo=2500, delay=7, slot=40, center=400),
        dict(pci=3 * 101 + 1, ssb=5, snr=-3, level=2000, cfo=2500, delay=7, slot=80, center=400),
        dict(pci=3 * 7 + 1, ssb=2, snr=25, level=20000, cfo=-4000, delay=-3, slot=120, center=400),
        dict(pci=3 * 7 + 1, ssb=2, snr=10, level=8000, cfo=-4000, delay=-3, slot=160, center=400),
        dict(pci=3 * 7 + 1, ssb=2, snr=-6, level=1000, cfo=-4000, delay=-3, slot=200, center=400),
        # Beyond the 7,007 Hz of the two-symbol phase, on either side
        dict(pci=3 * 40 + 2, ssb=6, snr=0, level=3000, cfo=7300, delay=2, slot=240, center=400,
             first=True),
        dict(pci=3 * 40 + 2, ssb=6, snr=0, level=3000, cfo=7300, delay=2, slot=280, center=400),
        dict(pci=3 * 90, ssb=1, snr=5, level=3000, cfo=-7400, delay=0, slot=320, center=400,
             first=True),
        # An SSB half a subcarrier off the grid, after the 15 kHz shift of the NCO
        dict(pci=3 * 33 + 1, ssb=4, snr=3, level=3000, cfo=3100, delay=1, slot=360, center=401,
             first=True, half=True),
        dict(pci=3 * 33 + 1, ssb=4, snr=3, level=3000, cfo=3100, delay=1, slot=400, center=401,
             half=True),
        dict(pci=3 * 12, ssb=0, snr=3, level=3000, cfo=-6800, delay=-2, slot=440, center=402,
             first=True, half=True),
        # Window back-off at half the cyclic prefix, FFT sizes 512 and 4,096
        dict(pci=3 * 77 + 2, ssb=3, snr=0, level=3000, cfo=1200, delay=0, slot=480, center=300,
             first=True, fft_code=0, backoff=18),
        dict(pci=3 * 77 + 2, ssb=3, snr=-3, level=2000, cfo=1200, delay=0, slot=520, center=300,
             fft_code=0, backoff=18),
        dict(pci=3 * 150, ssb=7, snr=-3, level=2000, cfo=-2200, delay=3, slot=560, center=1800,
             first=True, fft_code=3, backoff=144),
        dict(pci=3 * 150, ssb=7, snr=0, level=3000, cfo=-2200, delay=3, slot=600, center=1800,
             fft_code=3, backoff=144),
        # Smaller back-offs at FFT sizes 1,024 and 2,048, and the whole cyclic prefix at 512
        dict(pci=3 * 201 + 1, ssb=1, snr=0, level=3000, cfo=500, delay=1, slot=640, center=600,
             first=True, fft_code=1, backoff=20),
        dict(pci=3 * 300 + 2, ssb=6, snr=3, level=3000, cfo=-900, delay=-1, slot=680, center=900,
             first=True, fft_code=2, backoff=9),
        dict(pci=3 * 5, ssb=4, snr=3, level=3000, cfo=300, delay=0, slot=720, center=300,
             first=True, fft_code=0, backoff=36),
    ]
    os.makedirs(args.work, exist_ok=True)
    stim = os.path.join(args.work, "stim.txt")
    out = os.path.join(args.work, "out.txt")
    reference = Reference()
    old_reference = Reference()
    old_misses = []
    expected = []
    print("generating bursts and reference results")
    with open(stim, "w") as handle:
        for number, plan in enumerate(plans):
            if number == 2:
                # A burst dropped while it waits leaves the accumulated metrics alone
                handle.write("drop 90\n")
                expected.append(("dropped", 90))
            u = plan["pci"] % 3
            half = plan.get("half", False)
            fft_code = plan.get("fft_code", 3)
            backoff = effective_backoff(plan.get("backoff", 0), fft_code)
            grid = make_grid(rng, plan["pci"], plan["ssb"], plan["snr"], plan["level"], plan["cfo"],
                             plan["delay"], half, backoff, 512 << fft_code)
            delay = int(rng.integers(0, 50))
            first = number == 0 or plan.get("first", False)
            handle.write(f"burst {plan['slot']} {int(first)} {u} {plan['center']} {delay} "
                         f"{int(half)} {fft_code} {backoff}\n")
            for l in range(4):
                for k in range(240):
                    handle.write(" ".join(f"{word(grid[l, k, a]):08x}" for a in range(4)) + "\n")
            result = reference.burst(grid, u, first, half, backoff, fft_code)
            expected.append(result)
            old = old_reference.burst(grid, u, first, half, backoff, fft_code, rotation=False)
            print(f"burst {number}: PCI {plan['pci']} SSB {plan['ssb']}, FFT {512 << fft_code} "
                  f"back-off {backoff}, reference N_ID(1) {result[0]} SSB {result[1]} fractional "
                  f"CFO {result[4]} Hz, SSB {old[1]} without the rotation")
            if 2 * backoff == 36 << fft_code and old[1] != plan["ssb"]:
                old_misses.append(number)
    print(f"running {args.sim}")
    unit_run.run_captured([args.sim, f"+stim={stim}", f"+out={out}"] + args.plusargs, SIM_TIMEOUT)
    got = []
    with open(out) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "dropped":
                got.append(("dropped", int(fields[1])))
            elif fields[0] == "result":
                got.append(tuple(int(f) for f in fields[1:]))
            else:
                raise CheckError(f"unparsed output line: {line.strip()}")
    failures = 0
    if len(got) != len(expected):
        raise CheckError(f"{len(got)} results for {len(expected)} bursts")
    for number, (g, e) in enumerate(zip(got, expected)):
        if g != e:
            print(f"FAIL burst {number}: got {g}, expected {e}")
            failures += 1
        else:
            print(f"burst {number}: result {g} matches")
    # The back-off cases must tell the page's rule from the unrotated sums
    half_cp = [n for n, plan in enumerate(plans)
               if 2 * effective_backoff(plan.get("backoff", 0), plan.get("fft_code", 3))
               == 36 << plan.get("fft_code", 3)]
    print(f"without the rotation the SSB index is wrong in {len(old_misses)} of {len(half_cp)} "
          f"bursts at half the cyclic prefix")
    if len(old_misses) != len(half_cp):
        print("FAIL a burst at half the cyclic prefix does not need the rotation")
        failures += 1

    # The last burst of each cell carries it strongly enough to win
    results = [e for e in expected if e[0] != "dropped"]
    for index, plan in enumerate(plans):
        if index + 1 < len(plans) and plans[index + 1]["pci"] == plan["pci"]:
            continue
        last = results[index]
        if (3 * last[0] + plan["pci"] % 3, last[1]) != (plan["pci"], plan["ssb"]):
            print(f"FAIL the reference did not find PCI {plan['pci']} and SSB {plan['ssb']}")
            failures += 1
        if abs(last[4] - plan["cfo"]) > 300:
            print(f"FAIL fractional CFO {last[4]} Hz, applied {plan['cfo']} Hz")
            failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default=os.environ.get("PXO_TEST", "sss_proc_unit"))
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()
    return unit_run.finish(args.name, run, args, "checks failed")


if __name__ == "__main__":
    sys.exit(main())
