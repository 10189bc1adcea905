#!/usr/bin/env python3
"""FFT model against numpy.fft within the bounds of the FFT page."""

import numpy as np

from checks import Checks
from pxo_model.common import RE_W, TWIDDLE_IM, TWIDDLE_RE, FFT_SIZES, sat
from pxo_model.fft import block_exponent, error_bounds, fft_double, fft_symbol


def metadata(x_re, x_im):
    peak = int(max(np.abs(x_re).max(), np.abs(x_im).max()))
    energy = int((x_re * x_re + x_im * x_im).sum())
    return peak, energy


FULL_SCALE = (1 << (RE_W - 1)) - 1
LIMIT = FULL_SCALE + 0.5


def run_symbol(t, label, x_re, x_im, noise_like):
    n = x_re.shape[-1]
    peak, energy = metadata(x_re, x_im)
    out = fft_symbol(x_re, x_im, peak, energy)
    exact = fft_double(x_re, x_im, out.exponent)
    got = out.bins_re + 1j * out.bins_im

    # Exponent rule and output level window
    s_in, shift, e = block_exponent(peak, energy)
    t.check(out.exponent == e and out.shift == shift, "%s: exponent" % label)
    if energy:
        level = energy / 4.0 ** (e + 1)
        t.check(shift in range(5, 14), "%s: shift %d outside 5 to 13" % (label, shift))
        t.check(2 ** 15 <= level < 2 ** 17, "%s: level %g outside the window" % (label, level))

    # Widths of every stage
    for s, largest in out.stage_max.items():
        t.check(largest < 2 ** (19 + s), "%s: stage %d reaches %d" % (label, s, largest))

    # Hard bound for every non-saturated component, saturation rule for the others
    power = np.mean(np.abs(exact) ** 2, axis=-1)
    hard, rms2 = error_bounds(n, s_in, shift, x_re, x_im, power)
    internal = hard - 0.5
    saturated = out.saturated
    for part, ref in ((got.real, exact.real), (got.imag, exact.imag)):
        err = np.abs(part - ref)
        ok = ~saturated
        t.check((err[ok] <= np.repeat(hard[:, None], n, 1)[ok]).all(),
                "%s: error %.3f above the hard bound" % (label, err[ok].max()))
        must = np.abs(ref) > LIMIT + internal[:, None]
        must_not = (np.abs(exact.real) < LIMIT - internal[:, None]) & \
            (np.abs(exact.imag) < LIMIT - internal[:, None])
        t.check(saturated[must].all(), "%s: a component above full scale did not saturate" % label)
        t.check(not (saturated & must_not).any(), "%s: a component below full scale saturated" % label)

    # RMS bound for noise-like symbols
    if noise_like:
        clean = ~saturated
        for a in range(x_re.shape[0]):
            mean_err = np.mean(np.abs(got[a] - exact[a])[clean[a]] ** 2)
            t.check(mean_err <= rms2[a], "%s: antenna %d RMS error %.4f above %.4f"
                    % (label, a, mean_err, rms2[a]))

    # Independent saturation count
    v = exact
    count = int(((np.abs(v.real) > LIMIT + internal[:, None])
                 | (np.abs(v.imag) > LIMIT + internal[:, None])).sum())
    t.check(out.sat_count >= count, "%s: saturation count %d below %d" % (label, out.sat_count, count))
    return out


def main():
    t = Checks("model_fft")
    rng = np.random.default_rng(7)

    # Twiddle table identity of the FFT page
    e = np.arange(3072)
    t.check((TWIDDLE_RE == np.floor(2 ** 14 * np.cos(2 * np.pi * e / 4096) + 0.5)).all(), "twiddle re")
    t.check((TWIDDLE_IM == -np.floor(2 ** 14 * np.sin(2 * np.pi * e / 4096) + 0.5)).all(), "twiddle im")

    for n in FFT_SIZES:
        print("fft %d: noise, tones, impulse, single-RB, zero" % n)

        # Noise at several levels
        for amplitude in (3, 100, 3000, 32767):
            x_re = rng.integers(-amplitude, amplitude + 1, (4, n))
            x_im = rng.integers(-amplitude, amplitude + 1, (4, n))
            run_symbol(t, "N=%d noise %d" % (n, amplitude), x_re, x_im, True)

        # Tones on and between bins, one antenna only
        for freq in (3.0, 17.5, n / 2 - 1.25):
            phase = 2 * np.pi * freq * np.arange(n) / n
            x_re = np.zeros((4, n), dtype=np.int64)
            x_im = np.zeros((4, n), dtype=np.int64)
            x_re[1] = np.rint(20000 * np.cos(phase))
            x_im[1] = np.rint(20000 * np.sin(phase))
            out = run_symbol(t, "N=%d tone %g" % (n, freq), x_re, x_im, False)
            print("  tone %g: exponent %d, %d saturated" % (freq, out.exponent, out.sat_count))

        # Full-scale impulse and a zero symbol
        x_re = np.zeros((4, n), dtype=np.int64)
        x_im = np.zeros((4, n), dtype=np.int64)
        x_re[0, 0] = 32767
        x_im[0, 0] = -32767
        run_symbol(t, "N=%d impulse" % n, x_re, x_im, False)
        zero = fft_symbol(np.zeros((4, n), dtype=np.int64), np.zeros((4, n), dtype=np.int64), 0, 0)
        t.check((zero.s_in, zero.shift, zero.exponent) == (14, 5, -9), "zero symbol exponent")
        t.check(not zero.out_re.any() and not zero.out_im.any(), "zero symbol output")

        # One RB of 256QAM-like values on antenna 0 only
        grid = np.zeros(n, dtype=np.complex128)
        levels = np.array([-15, -13, -11, -9, -7, -5, -3, -1, 1, 3, 5, 7, 9, 11, 13, 15])
        grid[5:17] = rng.choice(levels, 12) + 1j * rng.choice(levels, 12)
        grid[5] = 15 + 15j
        wave = np.fft.ifft(grid)
        wave *= 20000 / np.abs(wave).max()
        x_re = np.zeros((4, n), dtype=np.int64)
        x_im = np.zeros((4, n), dtype=np.int64)
        x_re[0] = np.rint(wave.real)
        x_im[0] = np.rint(wave.imag)
        out = run_symbol(t, "N=%d one RB" % n, x_re, x_im, False)
        t.check(out.sat_count == 0, "N=%d one RB saturated %d REs" % (n, out.sat_count))
        corner = np.abs(out.bins_re[0]).max() / (FULL_SCALE + 1)
        print("  one RB on one antenna: largest component %.1f dBFS" % (20 * np.log10(corner)))

    # The saturation must act when the energy is understated
    n = 512
    x_re = np.zeros((4, n), dtype=np.int64)
    x_im = np.zeros((4, n), dtype=np.int64)
    x_re[0] = 30000
    out = fft_symbol(x_re, x_im, 30000, 30000 ** 2)
    t.check(out.sat_count >= 1 and out.bins_re[0, 0] == FULL_SCALE, "understated energy saturates")
    t.check(sat(np.array([-40000]), 16)[0] == -32767, "sat is symmetric")
    t.done()


if __name__ == "__main__":
    main()
